import os
from dataclasses import replace

from glg_env import TestFailure, part_line_addr
from glg_model import PartitionMode
from test_top import ALLOC, NO_ALLOC, lane_image

# register map
STATUS = 0x008
ARM = 0x00C
SCRUB_INTERVAL = 0x010
ECC_CTRL = 0x014
CLASS = 0x018
CLASS_ACTIVE = 0x01C
HANDOVER_STATUS = 0x034
ERR_STATUS = 0x040
ERR_IRQ_EN = 0x044
ARM_PORT = 1 << 16
SPLIT, CUBE0, CUBE1, CUBE2, CUBE3, BASE_ROW = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
SLOT_CTRL, WAY_MASK, WAY_RATIO, WAY_INTERVAL, SLOT0 = 0x020, 0x024, 0x028, 0x02C, 0x100
HANDOVER_BUSY_BIT = 16

SEEDS = (3, 17, 29)


def part_reg(part, offset):
    return 0x2000 + 0x800 * part + offset


def log2(x):
    return (x - 1).bit_length()


def cube_words(cube):
    cube0 = log2(cube.bins) | log2(cube.chirps) << 4 | cube.chans << 8 | (cube.elem == 8) << 20 | int(cube.compress) << 21
    cube1 = cube.r0 | log2(cube.rn) << 8 | cube.c0 << 16
    cube2 = cube.cn | cube.v0 << 16
    cube3 = cube.vn | cube.tile_r_log2 << 16 | cube.tile_c_log2 << 20 | cube.tile_v_log2 << 24
    return cube0, cube1, cube2, cube3


class Modes:
    """Shadow sets written over APB and armed, applied to the model at the frame start pulse."""

    def __init__(self, env):
        self.env = env
        self.parts = {}
        self.classes = None

    async def part(self, part, mode, ratio=None, table=None):
        apb = self.env.apb
        await apb.write_ok(part_reg(part, SPLIT), mode.split)
        for offset, word in zip((CUBE0, CUBE1, CUBE2, CUBE3), cube_words(mode.cube)):
            await apb.write_ok(part_reg(part, offset), word)
        await apb.write_ok(part_reg(part, BASE_ROW), mode.cube.base_row)
        await apb.write_ok(part_reg(part, WAY_MASK), mode.cpu_mask | mode.acc_mask << 16)
        if ratio is not None:
            enable, low, high, interval = ratio
            await apb.write_ok(part_reg(part, WAY_RATIO), int(enable) | low << 8 | high << 16)
            await apb.write_ok(part_reg(part, WAY_INTERVAL), interval)
        if table is not None:
            length, duration, entries = table
            await apb.write_ok(part_reg(part, SLOT_CTRL), (length - 1) | (duration - 1) << 8)
            for e, word in enumerate(entries):
                await apb.write_ok(part_reg(part, SLOT0 + 4 * e), word)
        await apb.write_ok(ARM, 1 << part)
        self.parts[part] = (mode, ratio)
        monitor = self.env.lookup_monitor
        if monitor is not None:
            if ratio is None:
                monitor.arm(part, mode.split, mode.cpu_mask, mode.acc_mask)
            else:
                enable, low, high, interval = ratio
                monitor.arm(part, mode.split, mode.cpu_mask, mode.acc_mask, (low, high, interval) if enable else None)

    async def port_classes(self, reserved=0, accel=0):
        await self.env.apb.write_ok(CLASS, reserved | accel << 16)
        await self.env.apb.write_ok(ARM, ARM_PORT)
        self.classes = (reserved, accel)

    async def frame(self):
        """Pulse frame start; requests issued after this returns decode with the new modes."""
        cycle, _ = await self.env.pulse("frame_start")
        self.applied()
        await self.env.clocks(3)
        return cycle

    def applied(self):
        """The armed sets as the model takes them at a frame start pulse."""
        env = self.env
        model = env.model
        for part, (mode, ratio) in self.parts.items():
            if ratio is None and mode.split > model.modes[part].split:
                model.begin_handover(part, model.modes[part], mode)
            else:
                model.apply_mode(part, mode, ratio)
        if self.classes is not None:
            reserved, accel = self.classes
            for p in range(env.build.ports):
                model.reserved[p] = bool(reserved >> p & 1)
                model.accel[p] = bool(accel >> p & 1)
        self.parts = {}
        self.classes = None


def cache_mode(split, cpu, acc, base=None):
    mode = PartitionMode() if base is None else base
    return replace(mode, split=split, cpu_mask=cpu, acc_mask=acc)


async def cache_modes(env, split=8, cpu=0x0F00, acc=0xF000, ratio=None, parts=None, accel=None):
    """Cache mode in the given partitions (all by default), applied at one frame start."""
    modes = Modes(env)
    for part in range(env.build.parts) if parts is None else parts:
        await modes.part(part, cache_mode(split, cpu, acc), ratio=ratio)
    if accel is not None:
        await modes.port_classes(accel=accel)
    await modes.frame()
    return modes


async def restart(env, seed):
    """Reset between seeds: the model forgets DRAM contents, so each seed uses fresh lines."""
    env.reseed(seed)
    await env.reset()
    await env.wait_init()


async def handover_done(env, part, limit=20000):
    start = env.cycle
    while env.cycle - start < limit:
        done = await env.apb.read_ok(HANDOVER_STATUS)
        if done >> part & 1:
            env.model.end_handover(part)
            await env.apb.write_ok(HANDOVER_STATUS, 1 << part)
            return env.cycle - start
        await env.clocks(16)
    raise TestFailure("hand-over of partition %d not done within %d cycles" % (part, limit))


def access(env, port, addr, cache=ALLOC, write=None, txid=0, rng=None):
    """A one-sector write of random data or a read, drawn at random unless write is given, from the
    test's generator unless rng is given."""
    rng = env.rng if rng is None else rng
    if write is None:
        write = rng.random() < 0.5
    if write:
        data = lane_image(rng)
        if env.model.decode(port, addr).dsec == int(os.environ.get("GLG_WATCH_SECTOR", "-1"), 0):
            env.dut._log.info("port %d writes 0x%064x to 0x%x at cycle %d, lookup %d", port, data, addr, env.cycle,
                              len(env.model.lookups))
        return env.ports[port].write(addr, [data], cache=cache, txid=txid)
    return env.ports[port].read(addr, cache=cache, txid=txid)


async def check_quiet(env):
    """Responses, then DRAM contents, DRAM timing and the lookup monitor's prediction once the DRAM
    pins are quiet."""
    await env.drain()
    await env.clocks(1000)
    await env.check_dram_contents()
    await env.check_dram_model()
    await env.check_lookups()


def zero_data(txn):
    return all(data == 0 for data, _, _ in txn.beats)


async def dram_load(env, ports, part, lines, count, rng):
    """Non-allocating reads to partition lines never cached, count of them to each channel of the
    partition, to keep both read queues busy. Every other read goes to the line of the same tag
    and slice-local set in the other slice. ports is a port, or one port per slice: one port
    issues a sector a cycle, which two channels drain as fast as it comes, so a queue that must
    build up needs a port of its own."""
    b = env.build
    ports = ports if isinstance(ports, tuple) else (ports, ports)
    txns = []
    for k in range(2 * count):
        line = rng.choice(lines)
        index = line % b.sets
        if k % 2:
            line += (index + b.slice_sets) % b.sets - index
        addr = part_line_addr(b, part, line, rng.randrange(4))
        port = ports[line % b.sets // b.slice_sets]
        txns.append(env.ports[port].read(addr, cache=NO_ALLOC, txid=k % 4))
    return txns

