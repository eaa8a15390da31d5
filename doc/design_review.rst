Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was worked through the plan later. Rows with C numbers come from a review of the plan for compressed DRAM cubes, held before their design work, rows with L numbers from the review of the plan for the lockstepped slot scheduler and arbiters, and rows with D numbers from the review of the plan for two DRAM channels per partition, held before its design work. Rows with W numbers were found during design and verification. Each row gives the failing case, its severity, the fix in the specification (or the reason for none), and the test or run that covers it.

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
     - ``dv/bank`` rmw_ordering; ``dv/top`` rmw_ordering
   * - R2
     - An atomic misses, and a later same-ID store to the same word joins the MSHR entry and is merged into the fill buffer at once, so the atomic then runs on the stored value.
     - serious
     - Targets take effect on the fill buffer in arrival order when the fill arrives.
     - ``dv/cache`` test_cached_ordering_cases
   * - R3
     - A write hit to line V waits in a quadrant queue while a miss chooses V as victim, reads it early and fills over the write, or a read of V misses and reads stale DRAM.
     - serious
     - The write-back entry is created at allocation, requests to V wait on it, and victim reads and fills queue behind hits to the row. Allocation stalls while the write-back buffer is full.
     - ``dv/cache`` test_cached_ordering_cases, test_cached_writeback_reuse; ``dv/top`` cache_fill_evict
   * - R4
     - A lone non-allocating write below the watermark and a read of the same sector wait on each other forever.
     - serious
     - A full-sector write is forwarded to the read, a partial one is promoted. Only reads that can issue count for drain and age decisions.
     - ``dv/dram`` test_read_after_write; ``dv/top`` cache_non_allocating
   * - R5
     - With three reserved owners every quadrant is free one cycle in four, and an RMW needing its write exactly G cycles after its read never finds the pair.
     - serious
     - The RMW writes on the first free cycle at or after b+G, ahead of other best-effort work on the quadrant.
     - ``dv/bank`` scrub_under_tables; ``dv/top_rsv`` be_rmw_under_tables
   * - R6
     - A chirp start that moves a per-cycle table's phase stretches one quadrant's grant gap from 4 to 7 cycles, and a sweep's lag never recovers.
     - serious
     - Table entries own rotating quadrant slots whose phase counts from reset and is never re-anchored.
     - ``dv/route/slot_sched`` chirp_phases, early_chirp_mid_slot; ``dv/top_rsv`` sweep_four_ports, anchor_and_switch
   * - R7
     - The booking window assumed a zero-cycle grant broadcast, and channel-major sweeps with V = 2, 3 or 7 reach a lag of 7 of 8 cycles.
     - serious
     - The look-ahead covers the broadcast pipeline and the window is 9 bank cycles. The booking algorithm of the reference model is run over every supported layout and order.
     - ``dv/analysis/booking_lag.py``; ``dv/top_rsv`` sweep_four_ports
   * - R8
     - One port's read and write book the same single-port quadrant on one cycle.
     - serious
     - One booked map per port, shared by reads and writes.
     - ``dv/rsv`` test_rw_one_slot, test_rw_two_slots, test_rw_one_slot_short_table; ``dv/top_rsv`` duplex_one_port
   * - R9
     - Without auto-precharge every random sector needs a PRE and an ACT, capping random reads at half the bus.
     - serious
     - Column commands close the row by auto-precharge when no queued request hits it. Realistic timing sets with worked-out ceilings.
     - ``dv/dram`` test_util_random_a, test_util_random_b (below target on both sets, see the known issues)
   * - R10
     - A dirty sector with a double-bit error is evicted with fresh check bits and comes back good, and scrub or RMW rewrites a double-bit error with fresh check bits.
     - serious
     - Poison is written back by RMW and scrub, carried on DRAM writes and returned as the DRAM read error. A partial write or atomic to a poisoned granule gets SLVERR.
     - ``dv/bank`` ecc_errors; ``dv/dram`` test_poison; ``dv/cache`` test_cached_poison; ``dv/top`` ecc_injection, cache_poison_writeback
   * - R11
     - With V = 192 and one channel per 8 x 8 tile, a channel-major DRAM stream opens about 48 rows per channel.
     - moderate
     - The tile shape is a layout register with power-of-two extents whose product is 64. The placement of two cubes still matters (W12).
     - ``dv/dram`` test_util_channel_major_a and _b, test_util_sweep_channel_a and _b, test_util_sweep_channel_824_a and _b
   * - R12
     - A table owning every cycle of a partition stalls fills, write-backs and every best-effort port whose reorder buffer fills behind them.
     - moderate
     - The behaviour is specified and flagged by a status bit. The latency target spreads reserved ports over partitions.
     - ``dv/top_rsv`` full_table_stalls_be
   * - R13
     - A clean walk lets a CPU write re-dirty a line the walk has passed, and the way changes owner dirty.
     - moderate
     - Class changes use the clean-and-invalidate walk.
     - ``dv/cache`` test_handover_class_change
   * - R14
     - Zero-fill through the RMW path reads uninitialized SRAM, logs ECC errors and drives error outputs to X.
     - moderate
     - Zero-fill uses whole-row writes with ECC checking off.
     - ``dv/bank`` zero_fill; ``dv/top`` reset_mid_traffic
   * - R15
     - A write issued just before reset never gets its data, and banks stay open while the scheduler assumes them closed.
     - moderate
     - The PHY adapter shares the reset, and the scheduler precharges every bank and restarts refresh before its first ACT.
     - ``dv/dram`` test_reset_mid_traffic
   * - R16
     - A frame start during a slot table update applies a mix of old and new entries for a whole frame.
     - moderate
     - Each shadow set is armed by software, and frame start applies only armed sets.
     - ``dv/regs`` test_frame_mid_update
   * - S1
     - A line has sector 0 valid and dirty and sector 1 invalid. A miss on sector 1 allocates an entry that fetches only sector 1, and a later access to sector 0 joins it and works on unfilled buffer data, so the fill destroys the only copy of sector 0.
     - serious
     - Only requests to sectors that are missing join the miss entry. Requests to valid sectors of the line are ordinary hits, and the fill writes only the sectors it fetched. The message model confirmed the original rule fails.
     - ``dv/cache`` test_cached_merge_limits; ``make model``
   * - S2
     - Two atomic adds to one DRAM word miss with no cache way to allocate, and each is built as a separate DRAM read and write, so one add is lost.
     - serious
     - Every atomic that misses takes a miss entry, even without a way to allocate. Its targets run on the fetched sector in arrival order, and a non-allocating one writes the whole sector to DRAM before the entry is freed.
     - ``dv/cache`` test_atomic_pairs; ``dv/top`` dram_atomics
   * - S3
     - A frame start in the middle of a burst moves the cube base, so the burst's beats are split between the old and the new layout.
     - moderate
     - Each burst decodes with the modes active at its address handshake. The registers keep the previous active set and a frame parity, and every burst carries the parity of its handshake.
     - ``dv/route/cube_map`` random_windows (epoch against both mode sets); ``dv/rsv`` test_random_long (parity flips)
   * - S4
     - With fixed masks, a CPU read of a line still in the write-back buffer is served from it only when accelerator traffic has slowed the drain, so CPU fills and evictions depend on accelerator traffic.
     - serious
     - A request to a line in the write-back buffer is an ordinary miss that allocates and evicts, and the write-back entry only supplies the fill data. The victim is the replacement choice alone, and the lookup waits if that way has a miss in flight.
     - ``dv/cache`` test_cached_writeback_reuse, test_cpu_isolation; ``make model``
   * - S5
     - With two channels in channel-major order, a quadrant needed twice in a row at a chirp boundary needs a booking window of 11 cycles.
     - serious
     - The range bits enter the skew swapped. The booking analysis over every layout, block extent and order then gives a worst lag of 8 against the 9-cycle window. With the original skew it confirmed lags of 9 and 10.
     - ``dv/analysis/booking_lag.py``; ``dv/top_rsv`` sweep_four_ports
   * - S6
     - Every cube of more than 64 channels is larger than a partition's scratchpad, so reserved ports could never sweep it.
     - serious
     - The scratchpad holds a block of the cube given by a start and an extent per axis. Coordinates are decoded relative to the block and only those outside it are DECERR.
     - ``dv/route/cube_map`` random_windows, cube_sweeps; ``dv/top_rsv`` sweep_four_ports (blocks of 192- and 256-channel cubes)
   * - C1
     - Scrub finds a double-bit error in half 1 of a cached compressed sector. With one poison flag per sector, a read of the clean block in half 0 gets SLVERR, and once the line is evicted the DRAM sector carries poison as a whole, so the clean block is lost for good.
     - serious
     - Poison moves per 16-byte half on the DRAM interface (two flags on write data and on the read error), in fills, write-backs and the partition's read response. A compressed beat looks only at its own half, and an uncompressed beat at both.
     - ``dv/top`` compressed_poison_half; ``dv/cache`` test_fill_half_error, test_writeback_half_poison; ``dv/dram`` test_poison_halves, test_read_error_half; ``dv/port`` test_comp_poison
   * - C2
     - A poisoned compressed cube is rewritten in chirp-major bursts with 8 x 8 x 1 tiles, so no beats pair and each block reaches DRAM as a masked 16-byte write. A masked write keeps the sector's poison, so every later read fails although every block was rewritten, and whether it does depends on AxCACHE and queue timing.
     - serious
     - A DRAM write whose mask covers a whole half sets that half's poison flag to its own, and only a write covering part of a half keeps the flag.
     - ``dv/top`` compressed_poison_half (single-beat rewrites, allocating and not); ``dv/cache`` test_rewrite_poisoned_half; ``dv/dram`` test_poison_halves, test_poison_half_orders
   * - C3
     - A DMA reads a compressed cube range-major without allocating. If each beat issued its own sector read, both halves of a sector would miss, and a 16-beat burst would cost 16 DRAM reads and 16 tag lookups, so compression would save no DRAM traffic on reads.
     - serious
     - Read beats pair like write beats, and one sector read serves both beats of a pair.
     - ``dv/top`` compressed_dram_traffic; ``dv/port`` test_comp_incr_sweeps
   * - C4
     - A half written through DRAM linear with an exponent field of 12 decodes to 19 bits, which a decoder truncates and a model may not.
     - minor
     - An exponent field above the largest legal value decodes as that value.
     - ``dv/bfp`` test_decoder_fields_above_emax; ``dv/top`` compressed_raw_linear
   * - C5
     - The rounding add of 32767 + 256 wraps in a 16-bit adder, and the value decodes to -32768.
     - minor
     - The mantissa is (x >>> e) + x[e - 1], computed in M + 1 bits and saturated to the largest M-bit value, which cannot wrap and needs no full-width add.
     - ``dv/bfp`` test_edge_blocks; ``dv/top`` compressed_error_bound
   * - C6
     - A pair returns one acknowledgement for two beats, and a refused beat gets no answer that the drain counts, so a hand-over drain that counts beats never ends.
     - minor
     - A pair counts as one sector request, whose response completes both beats, and a refused beat is complete when it is refused.
     - ``dv/top`` compressed_handover; ``dv/port`` test_comp_pairs_outstanding, test_comp_read_pairs_outstanding, test_comp_refused_beats
   * - L1
     - An upset sets one bit of port 1's grant window for quadrant 2 on a bank cycle that has no owner. Port 1 books it, the quadrant arbiters (main and copy agreeing) issue a best-effort write on the same cycle, and the bank writes the reserved row with mixed fields while every compared output matches. A flip in the crossbar's grant pipe does the same.
     - serious
     - Each quadrant checks every access after its zero-fill against the owner of its bank cycle. A reserved access by a port that is not the owner, and a best-effort access on an owned cycle, set the OWNER status of the partition, which has a self-test bit of its own.
     - ``dv/top_rsv`` ownership tests with one grant window bit and one grant pipe bit forced; ``dv/top`` self-test of OWNER; assertion no_owner_error in every top-level test
   * - L2
     - The copy of the slot scheduler rebuilds owns_any and the full-table flag from the active table. Every frame start that changes ownership then differs for two cycles between the copies, and delaying the whole table to the copy costs about 2,700 flops a partition.
     - serious
     - The table summary is a register in each copy, loaded from the active table in the cycle after that copy sees the frame start, with the check bit of every entry checked in that cycle. Frame starts at the block's input are at least four cycles apart, an input rule that the register checker and the scheduler checker assert.
     - ``dv/route/slot_sched`` frame_starts_four_apart; ``dv/top`` the frame start test of test_safety; ``make formal-lockstep_sched-prove``, which fails with frame starts two cycles apart
   * - L3
     - The copy leaves reset two cycles after the main copy, so for two cycles after every reset the compared phase differs and the alarm rises. With the pipes reset to the main copy's reset values, a one-cycle reset pulse fails the same way.
     - serious
     - A comparator compares only when ``rst_n`` was high in the current cycle and the two before it. The copy's own parity check of its table read is gated the same way.
     - ``dv/route/slot_sched`` resets_mid_run, resets_from_random_state; ``dv/bank`` resets_no_false_alarm; ``dv/route/xbar`` lockstep_upset; ``dv/top`` reset tests of test_safety, with the no-error assertions on
   * - L4
     - A response credit count or the scrub wait counter of a quadrant arbiter differs between the copies while the quadrant is idle, and shows only at a later pick, after a response FIFO has overfilled. k-induction finds a counterexample at every depth.
     - serious
     - Every decision-state flop is part of the compared vector, a field that is not reset only while its valid bit is set.
     - ``make formal-lockstep_sched-prove`` and ``make formal-lockstep_arb-prove`` (the arbiter proof fails with the read credit count left out of the vector); ``dv/bank`` upset_copy_rd_inflight
   * - L5
     - One select line of the 64:1 table read sticks, so index 5 reads entry 7, whose check bit is good, and the copy takes the same entry, so a port silently loses its grants.
     - minor
     - The check bit covers the entry's data and its entry number, and each copy checks the entry it reads against its own index. A fault that changes two select lines at once is not covered.
     - ``dv/route/slot_sched`` forced_select_line, corrupt_entry; ``dv/top`` the select line test of test_safety
   * - D1
     - At full size, four ports sweeping a DRAM cube in 8 x 8 x 1 tiles offer four sectors a cycle to eight channels, so no channel can be busier than 50%, and the plan measured the 85% tiled-stream target only on DRAM linear streams chosen to stay in one channel.
     - serious
     - The target stays measured per channel on the scheduler. At the top level, as many ports as channels (four reduced, eight at full size) sweep tiled cubes non-allocating, and each channel's utilization is measured against 85%. The same run shows whether the lanes, the response network and 64 outstanding sectors per port cover the DRAM latency.
     - ``dv/top`` channel_sweep_utilization in both builds; ``dv/dram`` utilization tests
   * - D2
     - With fixed disjoint masks, CPU port 4 misses on line A in slice 0 and then on line B in slice 1. With accelerator ports loading slice 0's lane, B allocates before A, so the port's sequence of fills and evictions changes although the sequence of each slice does not.
     - serious
     - The isolation target is stated and checked in the port's own request order, each request with the fill and the eviction it caused.
     - ``dv/top`` cpu_isolation_request_order
   * - D3
     - Channel 3 is disabled to load a timing set. A port streaming DRAM linear fills its 64 read slots with sectors of that channel and stops on every channel, and a split change whose walk finds a dirty sector of channel 3 never ends, so the leaving rows answer SLVERR and every later frame start defers the split.
     - serious
     - None in hardware, because a disabled channel must hold its requests. The specification states that every request, write-back and walk step needing a disabled channel waits for it, and that software disables a channel only while nothing in its DRAM space is in use.
     - ``dv/top`` channel_disabled
   * - D4
     - Allocating write streams, or read misses with dirty victims, cost two array accesses per DRAM sector, so two channels need all four array sectors a cycle, and with a reserved port owning one rotating slot they run at 75% of the two channels at most.
     - minor
     - The specification states the array bound.
     - ``dv/top_rsv`` alloc_writes_beside_reserved, which reports the rate
   * - D5
     - Earlier sections of the plan still described one channel per partition, and the Murphi models were to cover one slice, although the hand-over and ratio rules now cross slices.
     - minor
     - The unit, configuration, address map, best-effort path and budget tables give two slices and eight channels. The message model covers two slices of one set each that share a quadrant and its ways, and stays within five minutes.
     - ``make model``; ``make -f model/model.mk model-variants`` (five rejected cross-slice rules)
   * - W1
     - A non-allocating write to a line whose write-back entry has not yet queued the sector reaches DRAM first, and the older write-back then overwrites it.
     - serious
     - The write waits until the write-back entry has queued the sector. Found by the message model.
     - ``make model`` (rejected rule DRAIN_PASSES_WRITEBACK). No simulation test makes a non-allocating write to a line in the write-back buffer on purpose.
   * - W2
     - A queued DRAM write issues ahead of an older queued read of the same sector, so the read returns the newer data.
     - serious
     - A write to a sector with a queued read waits until that read has issued. Found by the message model.
     - ``dv/dram`` test_read_after_write
   * - W3
     - A fill that writes its valid bits through the tag pipeline needs a pipeline slot, and a lookup stalled on a full miss file then never lets it in.
     - serious
     - Valid bits are written when a miss allocates or joins, the miss entry masks them, and an entry retires without a pipeline slot. Found by the tag-pipeline model.
     - ``make model``; ``dv/cache`` test_mshr_limits
   * - W4
     - A port with one request stream for reads and writes moves half a sector a cycle each way under mixed traffic, below the stated port rate.
     - moderate
     - Each port has a read stream and a write stream. Between a port's reads and writes the order at one sector is free until the write's B response, as in AXI.
     - ``dv/port`` test_mixed_throughput; ``dv/route/xbar`` full_rate, shared_lane_mix
   * - W5
     - A pulse that cancels an earlier pending re-anchor cannot be honoured, because the owners of the earlier anchor's first bank cycle are already broadcast when it arrives.
     - moderate
     - Every pulse anchors entry 0 at its own cycle + 16, and a later pulse never cancels an earlier one.
     - ``dv/route/slot_sched`` early_chirp_mid_slot
   * - W6
     - Four tiled DRAM streams whose tiles share banks at different rows, or one bank group, reach 55% of the bus. An aged request switched a busy bank's row after every column.
     - moderate
     - Every row bit is folded into the bank hash and the bank-group bits are taken from the other half. An aged request forces a row switch only when no aged request hits the open row.
     - ``dv/dram`` test_util_tiled_a, test_util_tiled_b
   * - W7
     - A reserved write to a row of a way that the walk is cleaning is performed, and the walk then writes the row back to DRAM as the cached line. It cannot be refused at the partition, because its response time is fixed.
     - serious
     - The port refuses it when it books, with SLVERR at the reserved latency and no bank access. Every partition sends the ways it still holds for the cache to the ports, one cycle later, and they reach the ports before any sector decoded with the new modes can book.
     - ``dv/top_rsv`` rsv_handover_refused; assertion rsv_not_handover (``glg_be_arb_rsv_chk``)
   * - W8
     - A scratchpad write burst accepted before a frame start that shrinks the split is decoded with the old split but sends its sectors after the hand-over has ended (its data comes late, or it waits in the port or the crossbar). It then overwrites a line that the cache has filled into a joining way. Draining only the partition's lane queues misses these sectors.
     - serious
     - Each port counts the sectors of the bursts bound to each frame parity from the address handshake until they are done. A hand-over of any kind ends only when no port holds a sector bound before the latest frame start.
     - ``dv/top`` handover_drain_seed1 to handover_drain_seed3; ``dv/top_rsv`` rsv_drain_across_shrink; assertions on the counts
   * - W9
     - Under a table whose free cycles of a quadrant each follow a grant of a reserved port, that port rewrites an atomic's operand in the bank cycle before every free cycle. The atomic's result, registered a cycle ahead of its write, would miss each of these writes, so the atomic deferred its write to the next free cycle and never completed.
     - serious
     - The atomic writes on the first free cycle at least four after its read. A reserved write to an operand granule in the bank cycle just before is ordered after the atomic and keeps its data, and the atomic returns the value it operated on. An RMW therefore ends within G plus the longest owned run of its quadrant.
     - ``dv/bank`` atomic_progress, reserved_absorb; ``dv/top_rsv`` atomic_progress_under_rewrites
   * - W10
     - Reads that find ECC errors in several quadrants of a partition in one cycle, or back to back while a quadrant's earlier event waits, merge into one pending event, so ERR_COUNT_ECC_SINGLE and ERR_COUNT_ECC_DOUBLE count one event for two.
     - moderate
     - A partition reports the events of all its quadrants in one cycle as counts per class, with the address of the lowest quadrant, and the error block adds the counts. Nothing is queued or merged.
     - ``dv/bank`` ecc_counts; ``dv/regs`` test_errors, test_error_log_rules; ``dv/top`` ecc_injection
   * - W11
     - A non-allocating partial write to a poisoned DRAM sector stored the write's clean poison flag, so the sector read back good with its unwritten bytes bad.
     - serious
     - A DRAM write with a full mask sets the sector's poison to its flag, and a masked write keeps the poison and ORs its flag in. Such a write still gets OKAY, because it is acknowledged before the sector is read, and the sector stays poisoned until a full write. Merging it through a miss entry, as the non-allocating atomics are, would give SLVERR but cost a DRAM read per partial write, and was not needed to keep poison.
     - ``dv/dram`` test_poison; ``dv/top`` dram_poison_partial_write
   * - W12
     - Two cubes swept together, in chirp-major order in 4 x 4 x 4 tiles or channel-major in 8 x 2 x 4 tiles, share banks at different rows. Every visit of four sectors then needs its own activate, and set B reaches about 80% of the bus at half of the placements.
     - moderate
     - None in the bank mapping. Two cube bases whose difference folds to zero in the hash share every bank, and a chirp-major column uses all sixteen banks, so no fixed mapping avoids the case. The specification gives the range measured over ten placements per order and timing set. Listed in the known issues.
     - ``dv/dram`` test_util_sweep_range_a and _b, test_util_sweep_chirp_a and _b, test_util_sweep_channel_a and _b, test_util_sweep_channel_824_a and _b (test_util_sweep_chirp_b and test_util_sweep_channel_824_b expected to fail)
   * - W13
     - Back-to-back single-beat reserved reads leave five idle cycles before every AR, because the next address is only seen after the current handshake and its decode takes five cycles. Reserved bursts of fewer than six beats cannot run at one sector a cycle.
     - moderate
     - The read front decodes the sectors after each read burst ahead as one run, with the modes active at the time. An AR that starts in the next sector with a single beat or full-width INCR beats takes the next sectors of the run at its handshake and is accepted in the first cycle its sector 0 can be booked, from the cycle after it is first valid (W26). Any other AR drops the run and is decoded on its own, and a frame start drops it and decodes it again with the new modes. Writes run at the full rate, because AWs are queued ahead of their data.
     - ``dv/top_rsv`` single_beat_rates; ``dv/rsv`` test_single_beat_runs, test_continuing_burst_rates, test_jump_burst_waits, test_frame_start_lookahead, test_lookahead_decode_error, test_ar_rule_random; ``dv/port`` test_single_beat_duplex; assertions of the read front on the run
   * - W14
     - A frame start during a hand-over copied the armed split into the active set, so the ports decoded the scratchpad and SRAM cube windows with it while the cache kept the old split. Scratchpad writes landed in rows the cache still owned, and rows still in the scratchpad were DECERR. The cache also decided the deferral two cycles after the registers, so a hand-over ending, or a walk starting, in between gave the two sides different splits.
     - serious
     - The register block decides once, from HANDOVER_BUSY in the cycle the frame start reaches it. A frame start that meets a hand-over keeps the active split, holds the new one back and flags SPLIT_DEFERRED, and the next frame start without a hand-over applies it. The cache takes the active split as it stands and starts no walk between the frame start and its sampling of the new modes.
     - ``dv/top`` random_deferred_split_1 to random_deferred_split_3, frame_start_at_handover_end; ``dv/regs`` test_split_held_in_handover; assertions split_requested and split_in_force
   * - W15
     - A reserved read's sector 0 chose its bank cycle before a W beat of the same port in the same cycle, so WREADY depended on ARVALID, ARADDR and ARLEN through the read decode and the booking logic. At full size this input-to-output path missed the 2,500 ps clock by 479 ps, and it cannot be registered without moving the write's exact latency.
     - moderate
     - A W beat chooses before sector 0 of a read in the same cycle, and later sectors of a read still choose first. The read handshake is the cycle that the latency counts from, so the read loses nothing, and WREADY depends on registered state only. The path then moves to ARREADY, and W16 replaces this order.
     - ``dv/rsv`` (every test), ``dv/top_rsv`` duplex_one_port, single_beat_rates; ``make formal-rsv_book-prove``; ``make synth-unit-axi_port``
   * - W16
     - After W15, ARREADY depended on WVALID, because sector 0 of a read chose its bank cycle after any W beat of the same cycle. At full size this input-to-output path missed the 2,500 ps clock by 221.9 ps.
     - moderate
     - The order of one cycle comes from registered state. Sector 0 chooses after the W beat when that beat was already waiting (WVALID high without a handshake in the previous cycle) or ARVALID was low in the previous cycle, and first otherwise. Each ready leaves room for the side that chooses first whether or not that side is offered, so ARREADY depends on no W input and WREADY on no AR input, and the bank cycles follow the handshakes made. A W beat can be held for one cycle by a read head whose AR has gone, and an AR after a cycle with ARVALID low by a W beat that is not offered. Either then chooses the other way round in the next cycle, so neither channel can hold the other for longer. Letting sector 0 choose first whenever the W beat is not waiting would hold W beats behind the decoded-ahead read head of an idle AR channel (``dv/top_rsv`` burst_handoff). The AR's own fields reach ARREADY through the continuing-burst test, which W26 registers.
     - ``dv/rsv`` test_ar_rule_shared_quadrants and every other test; ``dv/top_rsv`` (every test); ``make formal-rsv_book-prove`` and ``-cover``; ``make synth-unit-axi_port``; a yosys select of the input cones of ``arready`` and ``wready`` on the flat wrappers
   * - W17
     - The DRAM scheduler made its whole issue decision in one cycle: the queues' oldest-entry and aged-request searches, the forced precharge of each bank, the column choice, the read or write mode and every bank timer update. At full size this missed the 2,500 ps clock by 1,307 ps over 1,508 end points.
     - serious
     - The aged-request search is registered, so a bank's hold and forced precharge use the previous cycle's queue state, while every command they allow is still checked against the current bank timers. Each queue forms its hold before the mode is chosen, picks are read by and-or over one-hot choices, and every timer load is formed before the command is known. No scheduling rule of the DRAM channel changed, and the utilization figures stay within a few tenths of a point.
     - ``dv/dram`` (every test); ``make synth-unit-dram_sched``
   * - W18
     - The reserved top-level tests measured the decode times of a reserved port from idle and handed them to the timing model, so a port that decoded more slowly would have set a slower expectation for itself. The decode time of a write's first beat was not specified.
     - moderate
     - The specification gives the first beat of a write on an idle port as takeable from the sixth cycle after its AW handshake, and the tests fail when either decode time measured from idle differs from the specification's value.
     - ``dv/top_rsv`` (every test that measures the decode times), ar_held_by_first_w_beat; ``dv/rsv`` test_ar_held_by_first_w_beat
   * - W19
     - A port's class changes while a reserved AR or AW is still waiting, or after a reserved AW was taken but before its W beats are given. The specification said only that accepted reserved bursts complete, so it was open whether the waiting request is reserved or best effort, which engine takes the late W beats, and from which cycle the new class takes addresses. A port that sent such beats to the best-effort engine, or answered a request twice or not at that class's latency, would not have been caught.
     - moderate
     - The class of a request is the port's class in its address handshake cycle. A frame start in cycle t changes the class of handshakes from t + 3. The port then takes no address until every burst of the old class has its response, and takes the new class from the later of t + 5 and the third cycle after the last old response. W beats keep the class of their AW. The RTL was not changed, and bound assertions check the handshake class, the drain, the switch cycle, the owner of every W beat and the dropped read run.
     - ``dv/top_rsv`` class_change_waiting_requests, class_change_write_straddle, class_change_reserved_reads, class_change_dropped, class_change_restored_at_switch; ``dv/top`` class_change_in_flight; assertions a_class_* and a_w_*_beat of the port checker
   * - W20
     - A frame start pulse in cycle t disables the ratio controller, and an interval ends with a lookup in cycle t + 1. The cache counted that lookup but dropped its decision, because the second stage of the decision was gated by the new enable, while the reference model kept it. After the controller was enabled again the two disagreed on the class ways and on the walk of the ways changing class. A frame start that changed the thresholds of an enabled controller also decided that interval with the new thresholds.
     - moderate
     - Each lookup is counted under the active ratio registers of its own cycle, and an interval is decided with the thresholds of its last lookup. A decision, once made, takes effect three cycles later even when the controller has been disabled in between, and it then becomes the kept ratio. The specification gives the outcome for every cycle of the pulse around the last lookup. Keeping the RTL as it was would have needed a rule that drops only an interval ending in cycle t + 1, one cycle before the new active set applies everywhere else, and it would have left the threshold case open.
     - ``dv/top`` ratio_decision_at_disable, ratio_interval_lowered and ratio_interval_zero; ``dv/model`` test_disable_keeps_every_decision_of_a_counted_interval, test_decision_uses_the_thresholds_of_its_last_lookup
   * - W21
     - The specification did not fix the first lookup that allocates in the ways of a walk or in the ways that a walk reaches, so the lookup monitor accepted the class ways from before a mask, split or ratio change for six cycles after it. A lookup that allocated in stale ways within that window, for example in a walked way whose set the walk had already passed, would not have been caught.
     - moderate
     - The specification gives the cycle in which each walk begins and the rule that a lookup leaving the compare stage in cycle x uses the class ways of cycle x - 1, with the first lookup in new ways for a frame start, a ratio decision and the end of a walk. The model follows these rules cycle by cycle, and the lookup monitor and the cache testbench compare the class ways of every lookup, and HANDOVER_BUSY in every cycle, with it. The RTL was not changed.
     - ``dv/top`` every test with the lookup monitor (random_mixed, random_modes and random_deferred_split runs, handover_drain_seed1 to 3, the cache tests of test_top, and the split, class change, atomic and ratio tests of test_modes); ``dv/cache`` (every test)
   * - W22
     - The message model and rule 12 of the protocol notes merged a write into a queued write to the same sector, while the DRAM scheduler queues every write in an entry of its own and the poison rules of the DRAM channel rest on that, so the model checked a queue that the RTL does not have.
     - moderate
     - The message model queues each write in its own entry, issued in age order, and forwards a read only from the youngest queued write of its sector. A variant in which writes to one sector pass each other is rejected by the model.
     - ``make model`` and its rejected variants; ``dv/dram`` test_read_after_write
   * - W23
     - The command fields and write data pins of the DRAM interface were registered without reset. In a run of the RTL from x, the write data, mask and poison pins stayed unknown after reset until the first write, where the PHY adapter outside the block can sample them. The command fields were known only because the queue picks are zero when nothing is picked, which a netlist need not keep. The reset check looked only at the valids.
     - moderate
     - The pin flops are reset, and they load zero in every cycle in which their valid is low, as the specification states. The reset check fails on an x in any bit of the DRAM pins.
     - ``make rtl-reset`` and ``make rtl-reset-fault``; ``make netlist-reset``; assertions ``a_row_pins_idle``, ``a_col_pins_idle`` and ``a_wdata_pins_idle`` in ``dv/dram`` and ``dv/top``
   * - W24
     - A port's class changes at a frame start in cycle t, and a second frame start restores the old class in the cycle of the last old-class response, so that the second change begins exactly when the first completes. The port switched back to the old engine in the cycle the register changed, while intake was already closed, and took addresses one cycle before the second change could begin (t' + 4 instead of t' + 5).
     - minor
     - The port switches its engine only when the wanted class has been stable for one cycle, which changes nothing when intake closes for a change and delays only a class that flips back while intake is already closed.
     - ``dv/top_rsv`` class_change_restored_at_switch
   * - W25
     - A frame start lowers the ratio controller's interval below the accelerator lookups already counted. The interval ended only at a count equal to the register, so the counter wrapped and the next decision came some 65,000 lookups later, while the reference model never decided again.
     - minor
     - An interval ends at the first lookup that brings the count to the interval or beyond. An interval of zero never ends and counts nothing, because a count kept running under it would wrap. The RTL compares with at-or-above, and the model follows the specification.
     - ``dv/model`` test_ratio_interval_lowered_below_count, test_ratio_interval_zero_never_ends; ``dv/top`` ratio_interval_lowered, ratio_interval_zero
   * - W26
     - After W16, ARREADY of a reserved port still depended on ARADDR, ARLEN, ARSIZE and ARBURST through the test of whether the AR continues the previous burst. Laid out alone at the reduced size, ``glg_port_rsv`` missed this input-to-output path by 133.0 ps after clock-tree synthesis, and two versions with fewer gates on it had failed the synthesis of the full-size port.
     - moderate
     - The continuing test is made in the first cycle an AR is valid and registered, and a continuing AR is accepted from the cycle after. ARREADY then comes from flops, with no ARVALID term, because AXI holds the AR stable until its handshake. Bursts of two or more beats still run at one sector a cycle, because the next AR is tested while the current burst books its second sector. Back-to-back single-beat reads drop to one sector every two cycles, and writes keep one beat a cycle.
     - ``dv/model`` test_reserved_ar_handshake_cycles, test_reserved_ar_at_open_burst_limit; ``dv/rsv`` (every test); ``dv/top_rsv`` single_beat_rates, the burst sweeps, mixed_ar_wait_bound, class_change_reserved_reads and every other test; assertion a_ar_not_first_cycle of the read front; synthesis of ``glg_port_rsv`` at the reduced size
   * - W27
     - With ARREADY registered (W26), the AR fields still reached ``map_rd_valid`` of a reserved port in the same cycle, through the test for a non-continuing AR that restarts the decode and discards the uncommitted sectors. Synthesized alone at the reduced size, ``glg_port_rsv`` failed this input-to-output path by 78.2 ps at WC before placement.
     - moderate
     - No change to the specification. The read front sends the cube map every sector it can decode within its credit, and a sector offered in the cycle that discards the uncommitted ones is left out of the sectors that travel beside the map. The cube map keeps no state, so the extra decode has no effect, and no AR signal reaches an output of the reserved engine in the cycle it arrives.
     - ``dv/rsv`` (every test); ``dv/top_rsv`` (every test); synthesis of ``glg_port_rsv`` at the reduced size
   * - W28
     - With a walk in each slice, slice 0 finishes walking a way that leaves the cache while slice 1 still waits on a miss in flight. A CPU miss in slice 0 then allocates in the walked way, and when the hand-over ends the way goes to the scratchpad holding that line. The message model found this case.
     - serious
     - Until the hand-over ends, neither slice allocates in a walked way, also after its own walk has ended.
     - ``dv/top`` handover_both_slices; the rejected rule ALLOC_AFTER_OWN_WALK of ``make -f model/model.mk model-variants``
   * - W29
     - A read miss allocates, its read is answered from the fill buffer, and the fill write waits in the quadrant's cache queue behind owned bank cycles. A frame start moves the way to the scratchpad, the walk step invalidates the clean line without a bank access, and the hand-over ends with the fill still queued, so the fill can overwrite a scratchpad write to that row. The end of a hand-over waited only for walk steps, write-backs and the drain of sectors bound before the frame start. The case exists with one slice too. The message model found it.
     - serious
     - The hand-over also waits until no hit, fill or victim read of a walked way is queued at a quadrant in either slice.
     - ``dv/top`` handover_queued_fill; the rejected rule END_WITH_QUEUED_FILL of ``make -f model/model.mk model-variants``
   * - W30
     - A REF to bank b, then ``rst_n`` low for one cycle. The start-up sequence waits the longer of t_ras and wl + 1 + t_wr (20 cycles in set A), precharges every bank and refreshes bank b again 46 cycles after its last REF, below t_rfcpb (56). The DRAM is not reset, so its timing holds across the block's reset.
     - serious
     - The start-up wait is the longest of t_ras, wl + 1 + t_wr and t_rfcpb, counted once the timing set is loaded after reset.
     - ``dv/dram`` test_reset_start_up_wait, test_reset_after_write, test_reset_after_activate, test_reset_after_refresh; ``dv/top`` dram_startup_after_reset, dram_timing_across_reset
   * - W31
     - The slice's compare stage forms the ratio controller's lookup and miss flags late in the cycle, and the controller needs most of a cycle to count them into its snapshot registers. Timed against one budget the path misses 400 MHz by 382 ps at the slow corner.
     - timing
     - Each slice registers the two flags, so a lookup is counted in the cycle after it leaves the compare stage and a ratio decision whose last lookup is in cycle c takes effect at c + 4.
     - ``make synth-unit-cache_ratio``, ``make budget-check``; ``dv/cache`` test_ratio_two_slices_boundary; ``dv/top`` ratio_decision_at_disable, ratio_walks_three_ratios
   * - W32
     - Four best-effort ports read tiles of one channel with 24 sectors outstanding each, and the current tiles of two of them lie in one bank at different rows. The scheduler serves one row at a time, and the waiting stream's reads, which the partition passes on in arrival order, fill the 32-entry read queue. The other two streams then have no row hit queued in another bank group, and the bus reaches 82.5% in set A against the 85% target.
     - performance
     - Each read carries its port to the scheduler. Once 28 reads wait, a port with 8 waiting reads is held at the crossbar's DRAM lane of that channel until one of them issues. The architecture's lanes take requests round-robin among the ports and are otherwise unchanged.
     - ``dv/top`` tiled_streams_bank_conflict_24 and the other tiled stream tests; ``dv/dram`` test_read_share_hold_exact, test_read_share_no_hold_below, test_read_share_forwarded, test_read_share_reset; ``dv/route/xbar`` held_read_waits, hold_spares_others
   * - W33
     - Four best-effort ports read tiles of one channel with 8 or 9 sectors outstanding each. Each stream reads one bank group for the 64 sectors of a tile, and while the tiles of three streams lie in one group, that group takes a column every other cycle. The fourth port, with at most 24 sectors in flight over a round trip of about 45 cycles, cannot fill the cycles between, and the bus falls to 68.2% in set A and 71.1% in set B at the worst placements. The read-queue share lowers about as many such placements below 85% as it lifts above.
     - performance
     - None in the RTL, because the bound comes from the ports' outstanding limits and the read round trip. A cap on the queued reads of each bank group, a share counting only reads that wait on another row, no share, a bank hash that folds the bank-in-group bits into the group, a column pick that prefers the bank each group served last, and an activate of the next tile's row ahead of a stream read in order were each measured on 50 placements per set, and none raised the mean or the worst placement. The share stays, for the placements where a waiting stream fills the queue. The DRAM section gives the figures of a sweep of 320 placements per set and the placements that miss.
     - ``dv/top`` tiled_streams_limit_9; ``make -C dv/top tiled-sweep`` (outside CI)
