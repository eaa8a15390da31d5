ADDR_W = 40
DATA_W = 256
STRB_W = DATA_W // 8
GRANULES = DATA_W // 32
TAG_W = 6
DRAM_TILE_LOG2 = 11
QUADS = 4
PORT_W = 4
SLOT_ENTRIES = 64
# a partition reports its ecc events of a cycle as counts, one event per quadrant at most
ECC_COUNT_W = 3
# a port counts its decode and slave error beats of a cycle
PORT_ERR_COUNT_W = 2
# lockstep groups: four per partition, three of the crossbar
SAFE_PART_GROUPS = 4
SAFE_XBAR_GROUPS = 3


# packed structs of glg_pkg as (name, width) pairs, fields from msb to lsb, a nested
# struct given as its own table
def width(fields):
    return sum(w if isinstance(w, int) else width(w) for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        if isinstance(w, int):
            value = values.get(name, 0)
            assert 0 <= value < (1 << w), (name, value)
        else:
            value = pack(w, values.get(name, {}))
            w = width(w)
        word = (word << w) | value
    return word


def unpack(fields, word):
    out = {}
    pos = width(fields)
    for name, w in fields:
        n = w if isinstance(w, int) else width(w)
        pos -= n
        chunk = (word >> pos) & ((1 << n) - 1)
        out[name] = chunk if isinstance(w, int) else unpack(w, chunk)
    return out


# unpacked arrays, element 0 in the low bits
def pack_array(elements, element_width):
    word = 0
    for i, e in enumerate(elements):
        word |= e << (i * element_width)
    return word


def element(vector, index, element_width):
    return (vector >> (index * element_width)) & ((1 << element_width) - 1)


def row_width(sets):
    return 4 + (sets - 1).bit_length()


# cube_cfg_t
def cube_fields(row_w):
    return (
        ("bins_log2", 4),
        ("chirps_log2", 4),
        ("chans", 9),
        ("elem8", 1),
        ("compress", 1),
        ("blk_r0", 8),
        ("blk_rn_log2", 4),
        ("blk_c0", 9),
        ("blk_cn", 10),
        ("blk_v0", 8),
        ("blk_vn", 9),
        ("base_row", row_w),
        ("dram_base", ADDR_W - DRAM_TILE_LOG2),
        ("tile_r_log2", 3),
        ("tile_c_log2", 3),
        ("tile_v_log2", 3),
    )


# part_cfg_t
def part_fields(row_w):
    return (
        ("split", 5),
        ("cube", cube_fields(row_w)),
        ("slot_len_m1", 6),
        ("slot_dur_m1", 8),
        ("ratio_en", 1),
        ("cpu_mask", 16),
        ("acc_mask", 16),
        ("thr_low", 8),
        ("thr_high", 8),
        ("interval", 16),
    )


# dram_timing_t
TIMING_FIELDS = tuple((n, 8) for n in (
    "t_rcd", "t_rp", "t_ras", "t_rc", "t_rrd_s", "t_rrd_l", "t_faw", "t_ccd_s",
    "t_ccd_l", "t_wtr_s", "t_wtr_l", "t_rtw", "t_wr", "t_rtp", "rl", "wl")) + (
    ("t_rfcpb", 10),
    ("t_refipb", 16),
    ("ref_postpone", 4),
    ("age_cap", 8),
    ("wr_high", 6),
    ("wr_low", 6),
)
TIMING_W = width(TIMING_FIELDS)

# event_t
EVENT_FIELDS = (
    ("decerr", PORT_ERR_COUNT_W),
    ("slverr", PORT_ERR_COUNT_W),
    ("ecc_single", ECC_COUNT_W),
    ("ecc_double", ECC_COUNT_W),
    ("dram_err", 1),
    ("rsv_conflict", 1),
    ("rsv_late", 1),
    ("rsv_nogrant", 1),
    ("addr", ADDR_W),
)
EVENT_W = width(EVENT_FIELDS)

# safe_test_t
SAFE_TEST_FIELDS = (
    ("valid", 1),
    ("mode", 2),
    ("group", 3),
    ("part", 2),
    ("quad", 2),
    ("index", 16),
)

# src_t
SRC_FIELDS = (
    ("internal", 1),
    ("port", PORT_W),
    ("tag", TAG_W),
)


# bank_cmd_t
def bank_cmd_fields(row_w):
    return (
        ("poison", GRANULES),
        ("op", 2),
        ("src", SRC_FIELDS),
        ("row", row_w),
        ("amo", 4),
        ("amo_dword", 1),
        ("strb", STRB_W),
        ("data", DATA_W),
    )


# rsv_req_t
def rsv_req_fields(row_w):
    return (
        ("write", 1),
        ("port", PORT_W),
        ("row", row_w),
        ("gmask", GRANULES),
        ("data", DATA_W),
    )


# slot_entry_t: check bit, a valid bit and a port per rotating slot
SLOT_FIELDS = (
    ("check", 1),
    ("valid", QUADS),
    ("owner", QUADS * PORT_W),
)
SLOT_W = width(SLOT_FIELDS)


def parity(word):
    return bin(word).count("1") & 1


def slot_entry(word):
    """A packed slot entry as four (valid, port) pairs, rotating slot 0 first."""
    fields = unpack(SLOT_FIELDS, word)
    return [(fields["valid"] >> v & 1, element(fields["owner"], v, PORT_W)) for v in range(QUADS)]


def pack_slot_entry(owners, number, bad_check=False):
    """owners holds a port or None per rotating slot. The check bit makes the entry and its
    6-bit entry number of even parity together."""
    valid = sum(1 << v for v, port in enumerate(owners) if port is not None)
    owner = pack_array([port or 0 for port in owners], PORT_W)
    check = parity(valid) ^ parity(owner) ^ parity(number) ^ int(bad_check)
    return pack(SLOT_FIELDS, {"check": check, "valid": valid, "owner": owner})


def slot_check_ok(word, number):
    return parity(word & ((1 << SLOT_W) - 1)) == parity(number & (SLOT_ENTRIES - 1))
