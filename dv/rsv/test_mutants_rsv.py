import cocotb

from test_rsv import OTHER, PORT, Bench, one_slot_table, sweep_reads


class IdleBench(Bench):
    """Checks that the engine never reports idle while a burst it accepted is unfinished."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.beats_accepted = 0
        self.beats_returned = 0
        self.responses_owed = 0
        self.last_address = -10
        self.idle_faults = []
        self.owed_cycles = 0

    def sample_cycle(self):
        dut = self.dut
        if self.in_reset:
            super().sample_cycle()
            return
        read = self.ar_cur if int(dut.arvalid.value) and int(dut.arready.value) else None
        write = self.aw_cur if int(dut.awvalid.value) and int(dut.awready.value) else None
        r_taken = int(dut.rvalid.value) and self.rready
        b_taken = int(dut.bvalid.value) and self.bready
        owed_before = self.beats_accepted - self.beats_returned + self.responses_owed
        super().sample_cycle()

        if read is not None:
            self.beats_accepted += read.length + 1
        if write is not None:
            self.responses_owed += 1
        if read is not None or write is not None:
            self.last_address = self.cycle
        self.beats_returned += r_taken
        self.responses_owed -= b_taken
        owed_after = self.beats_accepted - self.beats_returned + self.responses_owed

        # one cycle of allowance at each end of a transaction
        settled = self.cycle - self.last_address >= 2
        self.owed_cycles += bool(owed_before and owed_after)
        if owed_before and owed_after and settled and int(dut.idle.value):
            self.idle_faults.append(self.cycle)


@cocotb.test()
async def test_idle_while_starved(dut):
    """Idle stays low through the grant gaps of a starved table until every read beat is taken."""
    bench = IdleBench(dut, 62)
    # grant gaps longer than the booking window plus the read latency
    entries = [[PORT, OTHER, None, None]] + [[OTHER, None, OTHER, None]] * 15
    bench.slots.set_table(0, 16, 4, entries)
    one_slot_table(bench.slots, 1, slot=2)
    await bench.start()
    # reads alone, so that no write keeps the engine busy through the gaps
    for _ in range(2):
        sweep_reads(bench, 0, bench.rng.randrange(1024), 32, 16)
    await bench.drain()
    bench.finish()
    dut._log.info(f"{bench.owed_cycles} cycles with work outstanding, idle on {len(bench.idle_faults)}")
    assert bench.beats_accepted == bench.beats_returned, "read beats lost"
    assert not bench.idle_faults, \
        f"idle raised on {len(bench.idle_faults)} cycles with work outstanding, " \
        f"first at cycle {bench.idle_faults[0]}"
