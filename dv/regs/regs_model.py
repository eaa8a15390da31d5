"""Spec-side knowledge for the register tests: build sizes, packed layouts and value rules."""

import os

REDUCED = os.environ.get("GLG_BUILD", "reduced") == "reduced"
NUM_PORTS = 4 if REDUCED else 12
NUM_PARTS = 2 if REDUCED else 4
SETS = 16 if REDUCED else 1024
ROW_W = 4 + (SETS.bit_length() - 1)
SLOT_ENTRIES = 64
ADDR_W = 40
COUNT_MAX = 0xFFFF_FFFF

# packed structs of glg_pkg, fields from msb to lsb
CUBE_FIELDS = (
    ("bins_log2", 4),
    ("chirps_log2", 4),
    ("chans", 9),
    ("elem8", 1),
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
SLOT_W = 20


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


def event(**kw):
    return pack(EVENT_FIELDS, kw)


# register words to struct fields, from the register section of the specification
def part_from_regs(words):
    """words: dict short register name -> value; returns the part_cfg_t field dict."""
    c0, c1, c2, c3 = words["CUBE0"], words["CUBE1"], words["CUBE2"], words["CUBE3"]
    cube = {
        "bins_log2": c0 & 0xF,
        "chirps_log2": (c0 >> 4) & 0xF,
        "chans": (c0 >> 8) & 0x1FF,
        "elem8": (c0 >> 20) & 1,
        "blk_r0": c1 & 0xFF,
        "blk_rn_log2": (c1 >> 8) & 0xF,
        "blk_c0": (c1 >> 16) & 0x1FF,
        "blk_cn": c2 & 0x3FF,
        "blk_v0": (c2 >> 16) & 0xFF,
        "blk_vn": c3 & 0x1FF,
        "base_row": words["BASE_ROW"] & ((1 << ROW_W) - 1),
        "dram_base": (((words["DRAM_BASE_HI"] & 0xFF) << 32) | (words["DRAM_BASE_LO"] & 0xFFFFF800)) >> 11,
        "tile_r_log2": (c3 >> 16) & 7,
        "tile_c_log2": (c3 >> 20) & 7,
        "tile_v_log2": (c3 >> 24) & 7,
    }
    return {
        "split": words["SPLIT"] & 0x1F,
        "cube": cube,
        "slot_len_m1": words["SLOT_CTRL"] & 0x3F,
        "slot_dur_m1": (words["SLOT_CTRL"] >> 8) & 0xFF,
        "ratio_en": words["WAY_RATIO"] & 1,
        "cpu_mask": words["WAY_MASK"] & 0xFFFF,
        "acc_mask": words["WAY_MASK"] >> 16,
        "thr_low": (words["WAY_RATIO"] >> 8) & 0xFF,
        "thr_high": (words["WAY_RATIO"] >> 16) & 0xFF,
        "interval": words["WAY_INTERVAL"] & 0xFFFF,
    }


def timing_from_regs(t):
    """t: list of the six TIMING words; returns the dram_timing_t field dict."""
    names8 = [n for n, w in TIMING_FIELDS if w == 8][:16]
    out = {}
    for i, n in enumerate(names8):
        out[n] = (t[i // 4] >> (8 * (i % 4))) & 0xFF
    out["t_rfcpb"] = t[4] & 0x3FF
    out["ref_postpone"] = (t[4] >> 16) & 0xF
    out["age_cap"] = t[4] >> 24
    out["t_refipb"] = t[5] & 0xFFFF
    out["wr_high"] = (t[5] >> 16) & 0x3F
    out["wr_low"] = (t[5] >> 24) & 0x3F
    return out


def legal(short, value):
    """Whether a write leaving this value in a partition register is accepted."""
    if short == "SPLIT":
        ways = value & 0xFF
        return ways % 2 == 0 and ways <= 16
    if short == "CUBE0":
        return 7 <= (value & 0xF) <= 10 and 6 <= ((value >> 4) & 0xF) <= 9 and 1 <= ((value >> 8) & 0x1FF) <= 256
    if short == "CUBE3":
        return ((value >> 16) & 7) + ((value >> 20) & 7) + ((value >> 24) & 7) == 6
    return True


def random_legal(rng, short, mask):
    """A random value of a partition register that passes its checks."""
    if short == "SPLIT":
        return rng.randrange(0, 17, 2)
    if short == "CUBE0":
        return rng.randint(7, 10) | (rng.randint(6, 9) << 4) | (rng.randint(1, 256) << 8) | (rng.randint(0, 1) << 20)
    if short == "CUBE3":
        tr = rng.randint(0, 6)
        tc = rng.randint(0, 6 - tr)
        tv = 6 - tr - tc
        return rng.randint(0, 0x1FF) | (tr << 16) | (tc << 20) | (tv << 24)
    return rng.getrandbits(32) & mask


def merge(old, data, strb):
    out = old
    for b in range(4):
        if strb >> b & 1:
            out = (out & ~(0xFF << 8 * b)) | (data & (0xFF << 8 * b))
    return out


def sat_add(count, inc):
    return min(count + inc, COUNT_MAX)
