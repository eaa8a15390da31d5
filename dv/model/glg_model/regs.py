COUNT_MAX = 0xFFFF_FFFF
ERR_CLASSES = ("decerr", "slverr", "ecc_single", "ecc_double", "dram_err")
DL_CLASSES = ("rsv_conflict", "rsv_late", "rsv_nogrant")
DL_QUOTA_BIT = 3
PART_SOURCE = 16
CHAN_SOURCE = 24

# dram channel blocks, timing set a at reset
CHAN_BASE = 0x0400
CHAN_STRIDE = 0x20
CHAN_RESET_WORDS = (0x0000_0001, 0x1911_0808, 0x0108_0202, 0x0706_0202, 0x0509_030E, 0xA008_0038,
                    0x0818_0061)
RD, WR = 0, 1


def chan_reg(chan, offset=0):
    """APB address of a register of DRAM channel chan."""
    return CHAN_BASE + CHAN_STRIDE * chan + offset


def sat_add(count, increment):
    return min(count + increment, COUNT_MAX)


def merge(old, data, strb):
    """Register value after a write with byte strobes."""
    out = old
    for b in range(4):
        if strb >> b & 1:
            out = (out & ~(0xFF << 8 * b)) | (data & (0xFF << 8 * b))
    return out


def legal(short, value):
    """Whether a partition register may hold value; other writes get PSLVERR."""
    if short == "SPLIT":
        ways = value & 0xFF
        return ways % 2 == 0 and ways <= 16
    if short == "CUBE0":
        return (7 <= (value & 0xF) <= 10 and 6 <= (value >> 4 & 0xF) <= 9
                and 1 <= (value >> 8 & 0x1FF) <= 256)
    if short == "CUBE3":
        return (value >> 16 & 7) + (value >> 20 & 7) + (value >> 24 & 7) == 6
    return True


def random_legal(rng, short, mask):
    """A random value of a partition register that passes its checks."""
    if short == "SPLIT":
        return rng.randrange(0, 17, 2)
    if short == "CUBE0":
        return (rng.randint(7, 10) | rng.randint(6, 9) << 4 | rng.randint(1, 256) << 8
                | rng.randint(0, 1) << 20 | rng.randint(0, 1) << 21)
    if short == "CUBE3":
        tr = rng.randint(0, 6)
        tc = rng.randint(0, 6 - tr)
        tv = 6 - tr - tc
        return rng.randint(0, 0x1FF) | tr << 16 | tc << 20 | tv << 24
    return rng.getrandbits(32) & mask


def part_fields(words, row_w, addr_w=40):
    """Partition set fields from its register words (short name to value)."""
    c0, c1, c2, c3 = words["CUBE0"], words["CUBE1"], words["CUBE2"], words["CUBE3"]
    dram_base = (words["DRAM_BASE_HI"] & 0xFF) << 32 | words["DRAM_BASE_LO"] & 0xFFFFF800
    cube = {
        "bins_log2": c0 & 0xF,
        "chirps_log2": c0 >> 4 & 0xF,
        "chans": c0 >> 8 & 0x1FF,
        "elem8": c0 >> 20 & 1,
        "compress": c0 >> 21 & 1,
        "blk_r0": c1 & 0xFF,
        "blk_rn_log2": c1 >> 8 & 0xF,
        "blk_c0": c1 >> 16 & 0x1FF,
        "blk_cn": c2 & 0x3FF,
        "blk_v0": c2 >> 16 & 0xFF,
        "blk_vn": c3 & 0x1FF,
        "base_row": words["BASE_ROW"] & ((1 << row_w) - 1),
        "dram_base": (dram_base & ((1 << addr_w) - 1)) >> 11,
        "tile_r_log2": c3 >> 16 & 7,
        "tile_c_log2": c3 >> 20 & 7,
        "tile_v_log2": c3 >> 24 & 7,
    }
    return {
        "split": words["SPLIT"] & 0x1F,
        "cube": cube,
        "slot_len_m1": words["SLOT_CTRL"] & 0x3F,
        "slot_dur_m1": words["SLOT_CTRL"] >> 8 & 0xFF,
        "ratio_en": words["WAY_RATIO"] & 1,
        "cpu_mask": words["WAY_MASK"] & 0xFFFF,
        "acc_mask": words["WAY_MASK"] >> 16,
        "thr_low": words["WAY_RATIO"] >> 8 & 0xFF,
        "thr_high": words["WAY_RATIO"] >> 16 & 0xFF,
        "interval": words["WAY_INTERVAL"] & 0xFFFF,
    }


TIMING_BYTES = ("t_rcd", "t_rp", "t_ras", "t_rc", "t_rrd_s", "t_rrd_l", "t_faw", "t_ccd_s",
                "t_ccd_l", "t_wtr_s", "t_wtr_l", "t_rtw", "t_wr", "t_rtp", "rl", "wl")


def timing_fields(words):
    """DRAM timing fields from the six TIMING words of a channel."""
    out = {name: words[i // 4] >> (8 * (i % 4)) & 0xFF for i, name in enumerate(TIMING_BYTES)}
    out["t_rfcpb"] = words[4] & 0x3FF
    out["ref_postpone"] = words[4] >> 16 & 0xF
    out["age_cap"] = words[4] >> 24
    out["t_refipb"] = words[5] & 0xFFFF
    out["wr_high"] = words[5] >> 16 & 0x3F
    out["wr_low"] = words[5] >> 24 & 0x3F
    return out


def beat_bytes(addr, size):
    """Bytes a read beat counts: 2^size less the beat address modulo 2^size, so
    only the first beat of an unaligned INCR or WRAP burst, and every beat of
    an unaligned FIXED burst, count fewer. A write beat counts its strobes."""
    nbytes = 1 << min(size, 5)
    return nbytes - addr % nbytes


def strobe_bytes(strb):
    return bin(strb).count("1")


class TimeCapture:
    """CHIRP_TIME, FRAME_TIME and CHIRP_COUNT after each cycle's pulses."""

    def __init__(self):
        self.chirp_time = 0
        self.frame_time = 0
        self.chirp_count = 0

    def step(self, time_now, chirp, frame):
        if chirp:
            self.chirp_time = time_now
        if frame:
            self.frame_time = time_now
            self.chirp_count = int(chirp)
        elif chirp:
            self.chirp_count = sat_add(self.chirp_count, 1)


class StreamQuotas:
    """Per-stream byte counters and quota crossings, one step per cycle.

    step() takes the chirp start seen by the counters in that cycle (the pulse
    at the block input one cycle earlier) and the bytes each stream moved,
    nbytes[port][RD or WR]. A stream crosses its quota once per chirp.
    """

    def __init__(self, quotas):
        self.quotas = quotas
        ports = len(quotas)
        self.count = [[0, 0] for _ in range(ports)]
        self.above = [[False, False] for _ in range(ports)]
        self.status = [[0, 0] for _ in range(ports)]
        self.dl_quota = 0

    def step(self, chirp, nbytes):
        crossed = False
        for p, quota in enumerate(self.quotas):
            for d in (RD, WR):
                above = quota[d] != 0 and self.count[p][d] > quota[d]
                if above and not self.above[p][d]:
                    self.status[p][d] = 1
                    crossed = True
                self.above[p][d] = above and not chirp
                self.count[p][d] = nbytes[p][d] if chirp else sat_add(self.count[p][d], nbytes[p][d])
        if crossed:
            self.dl_quota = 1

    def clear(self, word):
        """W1C write of QUOTA_STATUS."""
        for p in range(len(self.quotas)):
            if word >> p & 1:
                self.status[p][RD] = 0
            if word >> (16 + p) & 1:
                self.status[p][WR] = 0

    def status_word(self):
        rd = sum(self.status[p][RD] << p for p in range(len(self.quotas)))
        wr = sum(self.status[p][WR] << p for p in range(len(self.quotas)))
        return rd | wr << 16


class ErrorLog:
    """ERR_STATUS, the first-error log, the error counters, DL_STATUS and the
    per-port conflict and late counters, one step per cycle.

    step() takes each source's event as a dict with a count per class of
    ERR_CLASSES (a partition can report up to one ECC event per quadrant), a
    bit per class of DL_CLASSES and the address: ports first (source p), then
    partitions (source 16 + k), then DRAM channels with their read errors
    (source 24 + c). The first source reporting in a cycle is the one logged.
    Counters lag one cycle behind status. A counter whose bit is set in
    count_clear is written in that step and restarts from the count it adds.
    """

    def __init__(self, ports):
        self.ports = ports
        self.status = 0
        self.dl = 0
        self.log_addr = 0
        self.log_source = 0
        self.count = [0] * len(ERR_CLASSES)
        self.pending = [0] * len(ERR_CLASSES)
        self.conflict = [0] * ports
        self.late = [0] * ports

    def step(self, port_events, part_events, clear=0, chan_events=(), count_clear=0):
        sources = list(enumerate(port_events))
        sources += [(PART_SOURCE + k, e) for k, e in enumerate(part_events)]
        sources += [(CHAN_SOURCE + c, e) for c, e in enumerate(chan_events)]
        new = 0
        increments = [0] * len(ERR_CLASSES)
        first = None
        for source, event in sources:
            bits = sum(int(event[c] > 0) << i for i, c in enumerate(ERR_CLASSES))
            new |= bits
            for i, c in enumerate(ERR_CLASSES):
                increments[i] += event[c]
            if bits and first is None:
                first = (source, event["addr"])
            for i, c in enumerate(DL_CLASSES):
                if event[c]:
                    self.dl |= 1 << i
        kept = self.status & ~clear
        if kept == 0 and first is not None:
            self.log_source, self.log_addr = first
        self.status = kept | new
        self.count = [i if count_clear >> n & 1 else sat_add(c, i)
                      for n, (c, i) in enumerate(zip(self.count, self.pending))]
        self.pending = increments
        for p, event in enumerate(port_events):
            self.conflict[p] = sat_add(self.conflict[p], event["rsv_conflict"])
            self.late[p] = sat_add(self.late[p], event["rsv_late"])

    def irq_error(self, enable, single_mask):
        effective = enable & ~(1 << ERR_CLASSES.index("ecc_single") if single_mask else 0)
        return int(self.status & effective != 0)

    def irq_deadline(self, enable, quota=0):
        return int((self.dl | quota << DL_QUOTA_BIT) & enable != 0)


class ShadowSets:
    """Shadow, active and previous register sets of every partition, and the
    port classes, as frame starts apply them.

    A set is its register words (short name to value) and its slot words.
    frame_start() takes the writes and ARM bits that belong to that frame
    start (first access cycle at or before the pulse cycle) as already made,
    and the HANDOVER_BUSY bits of the cycle after the pulse. A partition in
    hand-over keeps its active SPLIT and keeps a differing split back for a
    later frame start; frame_start() returns the SPLIT_DEFERRED bits.
    """

    PORT_ARM_BIT = 16

    def __init__(self, parts, reset_words, reset_slots):
        self.shadow = [(dict(reset_words), list(reset_slots)) for _ in range(parts)]
        self.active = [(dict(reset_words), list(reset_slots)) for _ in range(parts)]
        self.prev = [(dict(reset_words), list(reset_slots)) for _ in range(parts)]
        self.class_shadow = 0
        self.class_active = 0
        self.armed = 0
        self.parity = 0
        self.kept_split = [None] * parts

    def write(self, part, short, value):
        self.shadow[part][0][short] = value

    def write_slot(self, part, entry, value):
        self.shadow[part][1][entry] = value

    def write_set(self, part, words, slots):
        self.shadow[part][0].update(words)
        self.shadow[part][1][:] = slots

    def write_class(self, value):
        self.class_shadow = value

    def arm(self, word):
        self.armed |= word

    def frame_start(self, busy=0):
        deferred = 0
        for k in range(len(self.active)):
            self.prev[k] = self.active[k]
            split = self.active[k][0]["SPLIT"]
            wanted = self.kept_split[k] if self.kept_split[k] is not None else split
            words, slots = self.shadow[k] if self.armed >> k & 1 else self.active[k]
            if self.armed >> k & 1:
                wanted = words["SPLIT"]
            self.active[k] = (dict(words), list(slots))
            self.kept_split[k] = None
            if busy >> k & 1 and wanted != split:
                self.kept_split[k] = wanted
                deferred |= 1 << k
                wanted = split
            self.active[k][0]["SPLIT"] = wanted
        if self.armed >> self.PORT_ARM_BIT & 1:
            self.class_active = self.class_shadow
        self.armed = 0
        self.parity ^= 1
        return deferred


class HandoverStatus:
    """HANDOVER_STATUS: DONE bit k when a hand-over of partition k ends, and
    SPLIT_DEFERRED bit 8 + k when a frame start during it keeps a differing
    split. A pulse meeting a clearing write in one cycle wins."""

    DEFERRED_SHIFT = 8

    def __init__(self):
        self.status = 0

    def step(self, done=0, deferred=0, clear=0):
        self.status = (self.status & ~clear) | done | deferred << self.DEFERRED_SHIFT

    def irq(self, enable):
        return int(self.status & enable != 0)
