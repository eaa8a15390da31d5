Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was worked through the plan later. Each row gives the failing case, its severity, the fix now in the specification (or the reason for none), and the test or run that covers it. A cover marked "not built" names a test of the test plan whose unit does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A partial write to sector X reads at bank cycle b, and a same-ID full write to X issues at b+1 and is overwritten by the RMW's stale bytes at b+G. An atomic followed by a store fails the same way.
     - serious
     - From an RMW's read to its write the row is busy for every non-reserved access. Only reserved writes, which come from other ports, are absorbed.
     - PENDING
   * - R2
     - An atomic misses, and a later same-ID store to the same word joins the MSHR entry and is merged into the fill buffer at once, so the atomic then runs on the stored value.
     - serious
     - Targets take effect on the fill buffer in arrival order when the fill arrives.
     - not built (cache)
   * - R3
     - A write hit to line V waits in a quadrant queue while a miss chooses V as victim, reads it early and fills over the write, or a read of V misses and reads stale DRAM.
     - serious
     - The write-back entry is created at allocation, requests to V wait on it, and victim reads and fills queue behind hits to the row. Allocation stalls while the write-back buffer is full.
     - not built (cache)
   * - R4
     - A lone non-allocating write below the watermark and a read of the same sector wait on each other forever.
     - serious
     - A full-sector write is forwarded to the read, a partial one is promoted. Only reads that can issue count for drain and age decisions.
     - PENDING
   * - R5
     - With three reserved owners every quadrant is free one cycle in four, and an RMW needing its write exactly G cycles after its read never finds the pair.
     - serious
     - The RMW writes on the first free cycle at or after b+G, ahead of other best-effort work on the quadrant.
     - PENDING
   * - R6
     - A chirp start that moves a per-cycle table's phase stretches one quadrant's grant gap from 4 to 7 cycles, and a sweep's lag never recovers.
     - serious
     - Table entries own rotating quadrant slots whose phase counts from reset and is never re-anchored.
     - PENDING
   * - R7
     - The booking window assumed a zero-cycle grant broadcast, and channel-major sweeps with V = 2, 3 or 7 reach a lag of 7 of 8 cycles.
     - serious
     - The look-ahead covers the broadcast pipeline and the window is 9 bank cycles. The booking algorithm of the reference model is run over every supported layout and order.
     - PENDING
   * - R8
     - One port's read and write book the same single-port quadrant on one cycle.
     - serious
     - One booked map per port, shared by reads and writes.
     - PENDING
   * - R9
     - Without auto-precharge every random sector needs a PRE and an ACT, capping random reads at half the bus.
     - serious
     - Column commands close the row by auto-precharge when no queued request hits it. Realistic timing sets with worked-out ceilings.
     - PENDING
   * - R10
     - A dirty sector with a double-bit error is evicted with fresh check bits and comes back good, and scrub or RMW rewrites a double-bit error with fresh check bits.
     - serious
     - Poison is written back by RMW and scrub, carried on DRAM writes and returned as the DRAM read error. A partial write or atomic to a poisoned granule gets SLVERR.
     - PENDING
   * - R11
     - With V = 192 and one channel per 8 x 8 tile, a channel-major DRAM stream opens about 48 rows per channel.
     - moderate
     - The tile shape is a layout register with power-of-two extents whose product is 64.
     - PENDING
   * - R12
     - A table owning every cycle of a partition stalls fills, write-backs and every best-effort port whose reorder buffer fills behind them.
     - moderate
     - The behaviour is specified and flagged by a status bit. The latency target spreads reserved ports over partitions.
     - PENDING
   * - R13
     - A clean walk lets a CPU write re-dirty a line the walk has passed, and the way changes owner dirty.
     - moderate
     - Class changes use the clean-and-invalidate walk.
     - not built (hand-over)
   * - R14
     - Zero-fill through the RMW path reads uninitialized SRAM, logs ECC errors and drives error outputs to X.
     - moderate
     - Zero-fill uses whole-row writes with ECC checking off.
     - PENDING
   * - R15
     - A write issued just before reset never gets its data, and banks stay open while the scheduler assumes them closed.
     - moderate
     - The PHY adapter shares the reset, and the scheduler precharges every bank and restarts refresh before its first ACT.
     - PENDING
   * - R16
     - A frame start during a slot table update applies a mix of old and new entries for a whole frame.
     - moderate
     - Each shadow set is armed by software, and frame start applies only armed sets.
     - PENDING
   * - S1
     - A line has sector 0 valid and dirty and sector 1 invalid. A miss on sector 1 allocates an entry that fetches only sector 1, and a later access to sector 0 joins it and works on unfilled buffer data, so the fill destroys the only copy of sector 0.
     - serious
     - PENDING
     - not built (cache)
   * - S2
     - Two atomic adds to one DRAM word miss with no cache way to allocate, and each is built as a separate DRAM read and write, so one add is lost.
     - serious
     - PENDING
     - not built (cache)
   * - S3
     - A frame start in the middle of a burst moves the cube base, so the burst's beats are split between the old and the new layout.
     - moderate
     - Each burst decodes with the modes active at its address handshake. The registers keep the previous active set and a frame parity, and every burst carries the parity of its handshake.
     - PENDING
   * - S4
     - With fixed masks, a CPU read of a line still in the write-back buffer is served from it only when accelerator traffic has slowed the drain, so CPU fills and evictions depend on accelerator traffic.
     - serious
     - PENDING
     - not built (cache)
   * - S5
     - With two channels in channel-major order, a quadrant needed twice in a row at a chirp boundary needs a booking window of 11 cycles.
     - serious
     - The range bits enter the skew swapped. The booking analysis over every layout, block extent and order then gives a worst lag of 8 against the 9-cycle window. With the original skew it confirmed lags of 9 and 10.
     - ``dv/analysis/booking_lag.py``; PENDING
   * - S6
     - Every cube of more than 64 channels is larger than a partition's scratchpad, so reserved ports could never sweep it.
     - serious
     - The scratchpad holds a block of the cube given by a start and an extent per axis. Coordinates are decoded relative to the block and only those outside it are DECERR.
     - PENDING
