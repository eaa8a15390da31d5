import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from glg_model import bfp

RANDOM_BLOCKS = 20000
SIZES = (False, True)


def size_name(elem8):
    return "8-byte" if elem8 else "4-byte"


class Cycle:
    """Inputs of one clock cycle. A block of None leaves in_valid low, and a dec of None
    feeds the decoder from the encoder."""

    def __init__(self, block=None, elem8=False, rst=False, dec=None):
        self.block = block
        self.elem8 = elem8
        self.rst = rst
        self.dec = dec


def signed_width(x):
    return (~x if x < 0 else x).bit_length() + 1


def limits(elem8):
    f = bfp.fmt(elem8)
    return -(1 << (f.width - 1)), (1 << (f.width - 1)) - 1


def block_of(values, elem8):
    return bfp.from_components(values, elem8)


class CodecBench:
    def __init__(self, dut):
        self.dut = dut
        self.latency = None
        self.pipe = deque()
        self.encoded = 0
        self.decoded = 0
        self.bounded = 0
        self.valid_trace = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        self.drive(Cycle(rst=True))
        await RisingEdge(dut.clk)
        self.latency = int(dut.enc_latency.value)
        assert self.latency in (2, 3), f"encoder latency {self.latency}"
        self.pipe = deque([None] * self.latency)
        await self.run([Cycle(rst=True)] * 4)

    def drive(self, cycle):
        dut = self.dut
        dut.rst_n.value = 0 if cycle.rst else 1
        dut.enc_in_valid.value = 0 if cycle.block is None else 1
        dut.enc_in_elem8.value = int(cycle.elem8)
        dut.enc_in_block.value = 0 if cycle.block is None else int.from_bytes(cycle.block, "little")
        dut.dec_loop.value = 1 if cycle.dec is None else 0
        if cycle.dec is not None:
            half, elem8 = cycle.dec
            dut.dec_in_half.value = int.from_bytes(half, "little")
            dut.dec_in_elem8.value = int(elem8)

    async def run(self, cycles):
        for cycle in cycles:
            await FallingEdge(self.dut.clk)
            self.drive(cycle)
            await RisingEdge(self.dut.clk)
            if cycle.rst:
                self.pipe = deque([None] * self.latency)
            else:
                self.pipe.appendleft(None if cycle.block is None else (cycle.block, cycle.elem8))
                self.pipe.pop()
            await ReadOnly()
            self.check(cycle)

    def check(self, cycle):
        dut = self.dut
        expect = self.pipe[-1]
        valid = int(dut.enc_out_valid.value)
        self.valid_trace.append(valid)
        assert valid == (expect is not None), f"out_valid {valid}, expected {int(expect is not None)}"
        if expect is not None:
            block, elem8 = expect
            half = dut.enc_out_half.value.to_unsigned().to_bytes(bfp.HALF_BYTES, "little")
            assert int(dut.enc_out_elem8.value) == int(elem8)
            model = bfp.encode(block, elem8)
            assert half == model, (
                f"{size_name(elem8)} block {bfp.components(block, elem8)}: half {half.hex()}, "
                f"model {model.hex()}"
            )
            self.encoded += 1
        if cycle.dec is None:
            if expect is not None:
                self.check_decode(half, elem8)
                self.check_error(block, elem8)
        else:
            self.check_decode(*cycle.dec)

    def decoder_out(self):
        return self.dut.dec_out_block.value.to_unsigned().to_bytes(bfp.SECTOR_BYTES, "little")

    def check_decode(self, half, elem8):
        out = self.decoder_out()
        model = bfp.decode(half, elem8)
        assert out == model, (
            f"{size_name(elem8)} half {half.hex()}: block {bfp.components(out, elem8)}, "
            f"model {bfp.components(model, elem8)}"
        )
        self.decoded += 1

    def check_error(self, block, elem8):
        """The block back from the encoder and decoder against the one written, value by value."""
        f = bfp.fmt(elem8)
        written = bfp.components(block, elem8)
        returned = bfp.components(self.decoder_out(), elem8)
        exp = max(0, max(signed_width(x) for x in written) - f.mantissa)
        for x, y, bound in zip(written, returned, bfp.error_bounds(block, elem8)):
            error = abs(x - y)
            assert error <= bound, f"{size_name(elem8)} block {written}: {x} returned as {y}"
            assert error <= ((1 << exp) if exp else 0), f"{x} returned as {y} at exponent {exp}"
        self.bounded += 1

    def log(self):
        self.dut._log.info(
            "%d halves encoded, %d blocks decoded, %d blocks within the error bound",
            self.encoded,
            self.decoded,
            self.bounded,
        )


async def setup(dut):
    bench = CodecBench(dut)
    await bench.start()
    return bench


def flush(bench):
    return [Cycle()] * (bench.latency + 1)


def value_of_width(rng, width):
    """A value whose two's complement width is exactly width."""
    if width == 1:
        return rng.choice((0, -1))
    if rng.random() < 0.5:
        return rng.randint(1 << (width - 2), (1 << (width - 1)) - 1)
    return rng.randint(-(1 << (width - 1)), -(1 << (width - 2)) - 1)


def random_block(rng, elem8, width):
    """Components of at most width bits, at least one of exactly width bits, with half-way
    and near-saturating values mixed in."""
    f = bfp.fmt(elem8)
    exp = max(0, width - f.mantissa)
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    values = [rng.randint(low, high) for _ in range(f.count)]
    shape = rng.random()
    for j in range(f.count):
        if exp and shape < 0.3 and rng.random() < 0.5:
            values[j] = (values[j] & -(1 << exp)) | (1 << (exp - 1))
        elif exp and shape < 0.5 and rng.random() < 0.5:
            values[j] = high - rng.randrange(1 << exp)
        elif shape > 0.9:
            values[j] = rng.choice((0, -1, low, high))
    values[rng.randrange(f.count)] = value_of_width(rng, width)
    return block_of(values, elem8)


def edge_blocks(rng, elem8):
    f = bfp.fmt(elem8)
    n, mant, emax = f.count, f.mantissa, f.emax
    low, high = limits(elem8)
    top = (1 << (mant - 1)) - 1
    blocks = []

    # zero, extremes and lone values
    blocks.append([0] * n)
    blocks.append([low] * n)
    blocks.append([high] * n)
    blocks.append([low, high] * (n // 2))
    for j in range(n):
        blocks.append([low if k == j else 0 for k in range(n)])
        blocks.append([high if k == j else 0 for k in range(n)])
    blocks.append([low] + [rng.randint(-4, 4) for _ in range(n - 1)])
    blocks.append([high] + [rng.randint(-4, 4) for _ in range(n - 1)])

    # -1 and 0 mixtures
    blocks.append([-1] * n)
    blocks.append([-1, 0] * (n // 2))
    blocks.append([0, -1] * (n // 2))
    for _ in range(8):
        blocks.append([rng.choice((0, -1)) for _ in range(n)])
    blocks.append([-1] * (n - 1) + [1])
    blocks.append([0] * (n - 1) + [1])
    blocks.append([0] * (n - 1) + [-2])

    for exp in range(emax + 1):
        width = mant + exp
        lowest, highest = -(1 << (width - 1)), (1 << (width - 1)) - 1

        # the exponent reached exactly, from either sign
        blocks.append([highest] + [0] * (n - 1))
        blocks.append([lowest] + [0] * (n - 1))
        blocks.append([1 << (width - 2)] * n)
        blocks.append([-(1 << (width - 2)) - 1] + [rng.randint(lowest, highest) for _ in range(n - 1)])
        if exp == 0:
            continue

        # round up into saturation
        carry = (top << exp) | (1 << (exp - 1))
        blocks.append([carry] * n)
        blocks.append([carry | rng.randrange(1 << (exp - 1)) for _ in range(n)])
        blocks.append([carry, lowest] + [rng.randint(lowest, highest) for _ in range(n - 2)])
        blocks.append([highest, (top << exp) - 1] + [0] * (n - 2))

        # negative and positive half-way values
        halfway = [(m << exp) | (1 << (exp - 1)) for m in (-1, -2, -3, -top, -top - 1)]
        halfway += [(m << exp) | (1 << (exp - 1)) for m in (0, 1, top - 1)]
        halfway += [-(1 << (exp - 1)), (1 << exp) - 1]
        values = [lowest] + halfway
        values += [rng.choice(halfway) for _ in range(n - len(values))]
        blocks.append(values[:n])
        blocks.append([lowest] + [-(1 << (exp - 1))] * (n - 1))

    for values in blocks:
        assert len(values) == n and all(low <= x <= high for x in values), values
    return [block_of(values, elem8) for values in blocks]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_edge_blocks(dut):
    bench = await setup(dut)
    rng = random.Random(11)
    for elem8 in SIZES:
        blocks = edge_blocks(rng, elem8)
        await bench.run([Cycle(block, elem8) for block in blocks] + flush(bench))
        f = bfp.fmt(elem8)
        reached = {bfp.exponent(bfp.components(block, elem8), elem8) for block in blocks}
        assert reached == set(range(f.emax + 1)), f"exponents reached {sorted(reached)}"
        saturated = sum(
            any(bfp.mantissa(x, bfp.exponent(bfp.components(b, elem8), elem8), elem8)[1]
                for x in bfp.components(b, elem8))
            for b in blocks
        )
        assert saturated > f.emax, f"{saturated} saturating blocks"
        dut._log.info("%s: %d edge blocks, %d with saturation", size_name(elem8), len(blocks), saturated)
    bench.log()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_every_exponent(dut):
    bench = await setup(dut)
    rng = random.Random(12)
    for elem8 in SIZES:
        f = bfp.fmt(elem8)
        cycles = []
        for width in range(1, f.width + 1):
            cycles += [Cycle(random_block(rng, elem8, width), elem8) for _ in range(64)]
        await bench.run(cycles + flush(bench))
        reached = Counter(bfp.exponent(bfp.components(c.block, elem8), elem8) for c in cycles)
        assert sorted(reached) == list(range(f.emax + 1)), reached
    bench.log()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_decoder_fields_above_emax(dut):
    bench = await setup(dut)
    rng = random.Random(13)
    cycles = []
    for elem8 in SIZES:
        f = bfp.fmt(elem8)
        for field in range(f.emax + 1, 1 << f.exp_bits):
            for _ in range(32):
                bits = (rng.getrandbits(8 * bfp.HALF_BYTES) & -(1 << f.exp_bits)) | field
                cycles.append(Cycle(dec=(bits.to_bytes(bfp.HALF_BYTES, "little"), elem8)))
            # all-ones and all-zero mantissas at the clamped exponent
            ones = ((1 << (8 * bfp.HALF_BYTES)) - 1) & -(1 << f.exp_bits) | field
            cycles.append(Cycle(dec=(ones.to_bytes(bfp.HALF_BYTES, "little"), elem8)))
            cycles.append(Cycle(dec=(field.to_bytes(bfp.HALF_BYTES, "little"), elem8)))
    await bench.run(cycles)
    assert bench.decoded == len(cycles)
    bench.log()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_decoder_random_halves(dut):
    bench = await setup(dut)
    rng = random.Random(14)
    cycles = []
    for _ in range(4000):
        elem8 = rng.random() < 0.5
        half = rng.getrandbits(8 * bfp.HALF_BYTES).to_bytes(bfp.HALF_BYTES, "little")
        cycles.append(Cycle(dec=(half, elem8)))
    for elem8 in SIZES:
        f = bfp.fmt(elem8)
        for field in range(f.emax + 1):
            for _ in range(16):
                bits = (rng.getrandbits(8 * bfp.HALF_BYTES) & -(1 << f.exp_bits)) | field
                cycles.append(Cycle(dec=(bits.to_bytes(bfp.HALF_BYTES, "little"), elem8)))
    await bench.run(cycles)
    assert bench.decoded == len(cycles)
    bench.log()


async def random_stream(dut, elem8, seed):
    bench = await setup(dut)
    rng = random.Random(seed)
    f = bfp.fmt(elem8)
    cycles = [Cycle(random_block(rng, elem8, rng.randint(1, f.width)), elem8) for _ in range(RANDOM_BLOCKS)]
    await bench.run(cycles + flush(bench))
    assert bench.encoded == RANDOM_BLOCKS and bench.bounded == RANDOM_BLOCKS
    reached = Counter(bfp.exponent(bfp.components(c.block, elem8), elem8) for c in cycles)
    assert sorted(reached) == list(range(f.emax + 1)), reached
    dut._log.info("%s exponents: %s", size_name(elem8), dict(sorted(reached.items())))
    bench.log()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_blocks_4byte(dut):
    await random_stream(dut, False, 15)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_blocks_8byte(dut):
    await random_stream(dut, True, 16)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_alternating_sizes(dut):
    bench = await setup(dut)
    rng = random.Random(17)
    cycles = []
    for k in range(4000):
        elem8 = k % 2 == 1
        width = rng.randint(1, bfp.fmt(elem8).width)
        cycles.append(Cycle(random_block(rng, elem8, width), elem8))
    await bench.run(cycles + flush(bench))
    assert bench.encoded == len(cycles)
    bench.log()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_gaps(dut):
    bench = await setup(dut)
    rng = random.Random(18)
    cycles = []
    for _ in range(2000):
        elem8 = rng.random() < 0.5
        block = random_block(rng, elem8, rng.randint(1, bfp.fmt(elem8).width))
        cycles.append(Cycle(block if rng.random() < 0.6 else None, elem8))
    await bench.run(cycles + flush(bench))
    assert bench.encoded == sum(c.block is not None for c in cycles)
    bench.log()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_reset_mid_stream(dut):
    bench = await setup(dut)
    rng = random.Random(19)

    def blocks(count):
        out = []
        for _ in range(count):
            elem8 = rng.random() < 0.5
            out.append(Cycle(random_block(rng, elem8, rng.randint(1, bfp.fmt(elem8).width)), elem8))
        return out

    for length in (1, 2, 3, 5):
        await bench.run(blocks(20))
        assert all(bench.valid_trace[-bench.latency:]), "pipeline not full before reset"

        # blocks keep coming during reset and are dropped
        held = [Cycle(c.block, c.elem8, rst=True) for c in blocks(length)]
        start = len(bench.valid_trace)
        await bench.run(held)
        assert not any(bench.valid_trace[start:]), "out_valid during reset"

        # a block in the first cycle after reset comes out after the latency
        start = len(bench.valid_trace)
        await bench.run(blocks(20))
        trace = bench.valid_trace[start:]
        assert trace[: bench.latency - 1] == [0] * (bench.latency - 1)
        assert all(trace[bench.latency - 1 :])
    await bench.run(flush(bench))
    bench.log()
