from dataclasses import dataclass

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from glg_model import safety
from glg_model.regs import merge

# a fault is placed this far into its cycle, after the monitors of the cycle have sampled
FAULT_OFFSET_NS = 1


@dataclass
class Sample:
    cycle: int
    rst_n: int
    alarm: int
    irq: int
    groups: int
    time: int
    write: tuple | None


@dataclass
class Expected:
    x: int
    bits: int
    persistent: bool


class SafetyWatch:
    """safety_alarm, irq_error, the group reports into glg_regs and the APB writes of every cycle,
    checked against the SAFETY model replayed over the whole run. A fault expected at x must
    reach the registers in x + 2 and no earlier. After a fault in a state flop the copies can stay
    apart, so a persistent report may repeat from then until the next reset."""

    def __init__(self, dut, cycle, parts, widths=None):
        self.dut = dut
        self.cycle = cycle
        self.parts = parts
        self.widths = widths or {}
        self.trace = []
        self.expected = []
        self.tests = []
        self.regs = dut.u_mss.u_regs
        cocotb.start_soon(self._run())

    def groups(self):
        part = int(self.regs.part_safety.value)
        xbar = int(self.regs.xbar_safety.value)
        return part | xbar << safety.XBAR_STATUS_BIT

    def apb_write(self):
        dut = self.dut
        if not (int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value)):
            return None
        if int(dut.pready.value):
            return None
        return int(dut.paddr.value) & ~3, int(dut.pwdata.value), int(dut.pstrb.value)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            write = self.apb_write()
            sample = Sample(self.cycle(), int(dut.rst_n.value), int(dut.safety_alarm.value),
                            int(dut.irq_error.value), self.groups(), int(dut.time_now.value), write)
            self.trace.append(sample)
            if write is not None and write[0] == safety.SAFETY_TEST:
                self.tests.append((sample.cycle, write[1]))
                self.self_test(sample.cycle, write[1])

    def self_test(self, cycle, word):
        mode, group, part = word & 3, word >> 4 & 7, word >> 8 & 3
        index = word >> 16
        x = safety.self_test_cycle(cycle)
        if mode == safety.COMPARE and group in self.widths:
            bits = safety.compare_test_report(group, part, index, self.widths[group])
            if bits:
                self.expect(x, bits)
        elif mode == safety.TEST_PARITY:
            self.expect(x, 1 << safety.status_bit(safety.PARITY, part))

    def expect(self, x, bits, persistent=False):
        self.expected.append(Expected(x, bits, persistent))

    def writes(self, since, addresses=None):
        """(first access cycle, address, data) of the APB writes from cycle since."""
        return [(s.cycle, s.write[0], s.write[1]) for s in self.trace
                if s.cycle >= since and s.write is not None and (addresses is None or addresses(s.write[0]))]

    def first_report(self, bit, since):
        for s in self.trace:
            if s.cycle >= since and s.groups >> bit & 1:
                return s.cycle
        return None

    async def wait_report(self, bit, since, limit=2000):
        """The first report of bit from cycle since, waiting up to limit cycles, else None."""
        for _ in range(limit):
            report = self.first_report(bit, since)
            if report is not None:
                return report
            await RisingEdge(self.dut.clk)
        return None

    def replay(self, until):
        """The model over the trace up to cycle until, and the mismatches it finds there."""
        model = safety.SafetyRegs(self.parts)
        errors = []
        previous_time = 0
        reset_seen = []
        for s in self.trace:
            if s.cycle >= until:
                break
            if not s.rst_n:
                model.reset()
                reset_seen.append(s.cycle)
                previous_time = s.time
                continue
            exact, tolerated = 0, 0
            for e in self.expected:
                report = e.x + 2
                if s.cycle == report:
                    exact |= e.bits
                elif e.persistent and report < s.cycle and not any(report < r <= s.cycle for r in reset_seen):
                    tolerated |= e.bits
            seen = s.groups & ~tolerated
            if seen != exact & ~tolerated:
                errors.append("cycle %d: group reports 0x%05x, the model gives 0x%05x" % (s.cycle, seen, exact))
            if s.alarm != model.alarm:
                errors.append("cycle %d: safety_alarm %d, the model gives %d" % (s.cycle, s.alarm, model.alarm))
            if s.irq != model.irq:
                errors.append("cycle %d: irq_error %d, the model gives %d" % (s.cycle, s.irq, model.irq))
            kwargs = {}
            if s.write is not None:
                addr, data, strb = s.write
                if addr == safety.SAFETY_STATUS:
                    kwargs["clear"] = merge(0, data, strb)
                elif addr == safety.SAFETY_IRQ_EN:
                    kwargs["irq_en"] = merge(model.irq_en, data, strb)
                elif addr == safety.SAFETY_ALARM_EN:
                    kwargs["alarm_en"] = merge(model.alarm_en, data, strb)
            model.step(reports=exact | s.groups & tolerated, time=previous_time, **kwargs)
            previous_time = s.time
        return model, errors

    def check(self, what):
        _, errors = self.replay(self.cycle() + 1)
        if errors:
            raise AssertionError("%s: %d mismatches:\n%s" % (what, len(errors), "\n".join(errors[:12])))

    async def check_registers(self, apb, what):
        """SAFETY_STATUS, SAFETY_FIRST and SAFETY_TIME through APB against the model of the cycle of
        each read. A read must not meet a change of the register it reads."""
        errors = []
        for offset in (safety.SAFETY_STATUS, safety.SAFETY_FIRST, safety.SAFETY_TIME_LO, safety.SAFETY_TIME_HI,
                       safety.SAFETY_IRQ_EN, safety.SAFETY_ALARM_EN):
            await ReadOnly()
            first_access = self.cycle() + 2
            value = await apb.read_ok(offset)
            model, _ = self.replay(first_access)
            if value != model.read(offset):
                errors.append("0x%03x reads 0x%08x, the model gives 0x%08x" % (offset, value, model.read(offset)))
        if errors:
            raise AssertionError("%s: %s" % (what, "; ".join(errors)))


async def next_cycle(dut, cycle):
    """Waits into the next cycle and returns its number; the caller is then past the cycle's
    monitors, where a fault or write can be placed."""
    await ReadOnly()
    number = cycle() + 1
    await RisingEdge(dut.clk)
    await Timer(FAULT_OFFSET_NS, unit="ns")
    return number


async def upset(dut, cycle, handle, change, force=False):
    """A wrong value in one cycle e, returned. A flop takes the value by deposit and evolves from
    it. A signal driven by logic is forced for the cycle and released, which needs it marked
    forceable in the build. change maps the present value to the wrong one."""
    e = await next_cycle(dut, cycle)
    wrong = change(int(handle.value))
    if force:
        handle.value = Force(wrong)
        await RisingEdge(dut.clk)
        await Timer(FAULT_OFFSET_NS, unit="ns")
        handle.value = Release()
    else:
        handle.value = wrong
        await Timer(FAULT_OFFSET_NS, unit="ns")
        if int(handle.value) != wrong:
            raise AssertionError("deposit into %s did not hold in its cycle" % handle._path)
    return e


def flip(bit):
    return lambda value: value ^ 1 << bit
