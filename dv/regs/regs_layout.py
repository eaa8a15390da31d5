import os

REDUCED = os.environ.get("GLG_BUILD", "reduced") == "reduced"
NUM_PORTS = 4 if REDUCED else 12
NUM_PARTS = 2 if REDUCED else 4
NUM_CHANS = 2 * NUM_PARTS
SETS = 16 if REDUCED else 1024
ROW_W = 4 + (SETS.bit_length() - 1)
SLOT_ENTRIES = 64
ADDR_W = 40

# packed structs of glg_pkg, fields from msb to lsb
CUBE_FIELDS = (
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
    ("base_row", ROW_W),
    ("dram_base", ADDR_W - 11),
    ("tile_r_log2", 3),
    ("tile_c_log2", 3),
    ("tile_v_log2", 3),
)
PART_FIELDS = (
    ("split", 5),
    ("cube", CUBE_FIELDS),
    ("slot_len_m1", 6),
    ("slot_dur_m1", 8),
    ("ratio_en", 1),
    ("cpu_mask", 16),
    ("acc_mask", 16),
    ("thr_low", 8),
    ("thr_high", 8),
    ("interval", 16),
)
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
# a partition reports its ecc events of a cycle as counts, one event per quadrant at most
ECC_COUNT_W = 3
EVENT_FIELDS = (
    ("decerr", 1),
    ("slverr", 1),
    ("ecc_single", ECC_COUNT_W),
    ("ecc_double", ECC_COUNT_W),
    ("dram_err", 1),
    ("rsv_conflict", 1),
    ("rsv_late", 1),
    ("rsv_nogrant", 1),
    ("addr", ADDR_W),
)
EVENT_W = 6 + 2 * ECC_COUNT_W + ADDR_W
# slot_entry_t: check bit, four valid bits, four 4-bit owners
SLOT_W = 21

# lockstep groups: four per partition, three of the crossbar
SAFE_PART_GROUPS = 4
SAFE_XBAR_GROUPS = 3
SAFE_TEST_FIELDS = (
    ("valid", 1),
    ("mode", 2),
    ("group", 3),
    ("part", 2),
    ("quad", 2),
    ("index", 16),
)


def width(fields):
    return sum(w if isinstance(w, int) else width(w) for _, w in fields)


PART_W = width(PART_FIELDS)
TIMING_W = width(TIMING_FIELDS)


def unpack(fields, value):
    out = {}
    pos = width(fields)
    for name, w in fields:
        n = w if isinstance(w, int) else width(w)
        pos -= n
        chunk = (value >> pos) & ((1 << n) - 1)
        out[name] = chunk if isinstance(w, int) else unpack(w, chunk)
    return out


def pack(fields, values):
    out = 0
    for name, w in fields:
        n = w if isinstance(w, int) else width(w)
        v = values.get(name, 0)
        v = v if isinstance(w, int) else pack(w, v)
        out = (out << n) | (v & ((1 << n) - 1))
    return out


def element(vector, index, w):
    return (vector >> (index * w)) & ((1 << w) - 1)


def slot_entry(value):
    """Packed slot_entry_t as four (valid, port) pairs, rotating slot 0 first."""
    valid = value >> 16
    return [((valid >> v) & 1, (value >> (4 * v)) & 0xF) for v in range(4)]


def slot_check_ok(value, number):
    """The entry, its check bit and its 6-bit entry number have even parity together."""
    return (bin(value & ((1 << SLOT_W) - 1)).count("1") + bin(number & 0x3F).count("1")) % 2 == 0


def event(**kw):
    return pack(EVENT_FIELDS, kw)
