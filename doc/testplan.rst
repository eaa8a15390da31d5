Test plan
=========

The block is verified against one transaction-level reference model (``dv/model/glg_model``), written from the interface specification without reference to the RTL. Every testbench that predicts a result takes the prediction from it and keeps only its drivers and monitors.

.. list-table::
   :header-rows: 1

   * - module
     - predicts
     - observation it needs
     - used by
   * - ``model``
     - the value and response of every beat in every window (SRAM per partition by row and quadrant, DRAM space per channel by sector, a poison flag per 32-bit granule), compressed DRAM cubes with their pairs, encoded halves and poison per half (``bfp``, a bit-exact codec), atomics, the ECC events of accesses to SRAM granules with injected bit errors, the DRAM device contents and the stream byte count of a burst
     - accesses in the order they reach their sector
     - ``dv/top``, ``dv/top_rsv``
   * - ``cache``, ``cache_data``
     - per tag lookup: hit, sector miss or line miss, the victim way, the evicted dirty sectors and the fill, with true LRU for the CPU class, tree PLRU for the accelerator class, the ratio controller and the hand-over walks
     - the order of lookups and walk steps at the tag pipeline of each slice
     - ``dv/cache``, ``dv/top``
   * - ``bank``, ``ecc``
     - scratchpad array contents, SECDED codewords, ECC events with their first address, poison and RMW rewrites
     - the order of bank cycles in each quadrant
     - ``dv/bank``
   * - ``slots``, ``rsv_timing``, ``rsv_engine``
     - slot table owners of every bank cycle, reserved bookings, the cycle of every R and B beat and the conflict, late and no-grant events
     - the AR, W, R and B handshakes of each reserved port, cycle by cycle
     - ``dv/rsv``, ``dv/route/slot_sched``, ``dv/top_rsv``
   * - ``regs``
     - register value rules, shadow set application at frame start, chirp and frame time capture, chirp count, stream byte counters and quotas, the error log and counters, and both interrupts
     - the pulses, the bytes moved and the events of every cycle
     - ``dv/regs``
   * - ``safety``
     - the SAFETY registers, ``irq_error``'s safety cause and ``safety_alarm`` cycle by cycle, the cycle of each lockstep, parity or ownership report from the cycle of a fault or of a SAFETY_TEST write, the slot table check bit, the comparator enable after reset and the frame start rule
     - the cycle of each injected fault and the APB writes of every cycle
     - ``dv/top``

The cache model is tag-exact for both classes. A sector's valid bit is set at the lookup that allocates or joins for it, and a victim's dirty sectors are written back at the lookup that evicts it, so merged misses, joined targets and the write-back buffer need no state of their own once the lookup order is known. The cache testbench takes that order from a monitor of the compare stage. The top-level model treats each DRAM-space access as one lookup when it is made, which is the lookup order of one request stream. A directed top-level cache test therefore issues one transaction at a time, or gives each concurrent stream its own sets. The model performs the hand-over walk at once at the frame start that applies new modes, and the walk of a ratio decision after the data of the lookup that ends the interval. The mode-change tests wait for the address handshakes of the traffic in flight, and a few cycles for its lookups, before the frame start, so the walk follows those lookups. Traffic issued during a walk stays away from the lines of walked ways, whose outcome depends on the walk's progress. The random top-level tests, the cache tests of ``test_top``, the hand-over drain tests, and the split, class change, atomic and ratio walk tests of ``test_modes`` also feed a separate tag model of each partition from the lookup monitor. It takes each request at the DRAM-space lane into the cache and each walk step at the walk port of the tag pipeline, and feeds both to the model in the order in which they leave the compare stage, where they act. It reads the class ways of each lookup from the walk unit, and they must equal, with no tolerance, the ways that the model's mode timeline (``ModeTimeline``) gives for the cycle in which the lookup leaves the compare stage. The timeline follows the cycle rules of the specification for frame starts, ratio decisions and the ends of walks. It counts each lookup under the ratio registers of its cycle, lets a decision take effect three cycles after its last lookup, begins every walk in the cycle the specification gives and checks HANDOVER_BUSY against it in every cycle. Only the end of each hand-over is taken from the design, because it waits on DRAM and port traffic. The ``dv/cache`` testbench checks the class ways of every lookup and HANDOVER_BUSY against the same timeline. At every settling point the DRAM reads and writes of every sector are compared with the prediction, and each of these tests logs the compared share of its sector counts (a sector read, or written, in one interval between two checks) and fails below 100%. A full-sector write that misses still fetches its sector.

The bank model holds the one ordering rule of a reserved write against an atomic (``reserved_after_atomic``). A reserved write on the bank cycle before the atomic's write that covers an operand granule is ordered after the atomic, and the bank and top-level reserved benches both replay bank cycles by it.

The reserved port is predicted at two interfaces. ``rsv_timing`` follows a reserved port at the AXI pins for the top level, and ``rsv_engine`` follows the reserved engine at its own interface in ``dv/rsv``. Both book through the same booker on the same slot schedule, and only their cycle bookkeeping of beats and events is separate.

``make -C dv/model`` runs plain checks of the model against cases worked by hand from the specification: the LRU and tree PLRU victim order for given masks, the ratio thresholds and masks, a ratio kept while the controller is disabled, the cycle in which each kind of mode change begins its walk and the class ways of the lookups around it, the ratio kept by a frame start that disables the controller two cycles before to three cycles after an interval's last lookup, a decision taken with the thresholds of its last lookup, the walks of a split or class change with each dirty sector written back once, a walk without a step started again toward later modes, a line allocated behind the walk in a way that leaves the cache, SECDED codewords and decode including the poison code, slot anchoring and table switches, time capture, byte counts, quotas and the error log. It also runs cases of the lockstep checks worked by hand: the SAFETY_STATUS bit of every group, the check bit of a few entries and of a wrong entry read through one faulty select line, the report cycles of a fault in the main copy, in the copy and of a self-test, a report meeting a clearing write, the lowest bit winning the first-error record, the record held while a bit is set, the alarm enable cleared with the status set, the comparator enable after a one-cycle reset and the frame start rule.

The top-level testbench (``dv/top``) wraps ``glg_mss`` in ``tb_glg``, which splits the per-port AXI arrays into named signals and connects one DRAM device model per channel with the reset timing set (set A). Every port is driven through cocotbext-axi channel sources and sinks, with random valid gaps and random RREADY and BREADY backpressure on fixed seeds where the test allows. Every channel draws its backpressure from a generator of its own, and so does every stimulus stream that runs alongside others (each port of the random tests, the chirp and frame pulses, the accelerator ports of ``cpu_isolation`` and the best-effort load and reserved streams of ``dv/top_rsv``), each seeded from the test's seed. A seed therefore fixes every channel's backpressure cycle by cycle and every stream's sequence of requests, whatever the design's timing, and only the cycles at which a stream that waits for completions issues them follow the design. Each port checks per-ID order, RLAST, burst interleaving and every beat's response and data against the model, and a watchdog fails a test that completes nothing for 4,000 cycles. A DRAM monitor decodes every column command at the channel pins into a channel-local sector. The DRAM-space tests compare, per sector, the DRAM reads and writes with the model's fetches and write-backs, and every sector the model knows with the DRAM device contents read through its backdoor. The scheduler never merges writes, so the number of writes to every sector must equal the prediction exactly. A non-allocating atomic that misses takes a miss entry, which writes each sector it changes once, when the entry retires. Until then a later non-allocating atomic to the line joins the entry, and so does a non-allocating read or write to a sector that the entry fetches, and such a join adds no DRAM access of its own. Whether a request joined depends on when the entry retired, which the lookup order does not show, so the lookup monitor also follows the MSHR. It takes from the MSHR the retire of every entry opened without a way, and each such entry that the MSHR opens must be one that the model opened for the same line. A lookup that meets an entry while the MSHR applies it waits for the retire, so in the model a request joins exactly while the entry of its line has not retired, and an allocating lookup that passes a live entry of its line is an error. Where the model takes the lookups in issue order instead (the directed DRAM-space tests), the writes that the lookup monitor saw absorbed by a join are subtracted from its prediction. A queued full write answers a later read of its sector without a DRAM access, so a sector that was also written may show fewer reads than predicted, never more. Each test runs in its own simulator process with assertions on.

``make -C dv/top`` runs the reduced-build suite and fails if any test fails. ``make -C dv/top full`` runs the smoke test on the full build. Setting ``RTL_ROOT`` builds from a copy of the tree.

The bench's assertion holds ``safety_alarm`` low in every test run without the plusarg ``glg_faults``, except while every set SAFETY_STATUS bit is one that the register checker traces to a self-test. Every alarm enable is set from reset, so a SAFETY_STATUS bit set by any group, and with it the safety cause of ``irq_error``, would raise it. The plusarg turns off the checker assertions that hold every lockstep, parity and ownership error low, and it is passed only to the runs that upset a flop or force a signal (``lockstep_sched_faults``, ``lockstep_arb_faults``, ``lockstep_xbar_faults``, ``lockstep_active_table_upset`` and ``lockstep_table_parity`` in ``dv/top``, ``lockstep_grant_pipe_fault`` and ``lockstep_grant_window_fault`` in ``dv/top_rsv``), because such a fault also breaks other invariants of the unit it hits. The self-test runs keep every assertion on. Each checker takes the SAFETY_TEST request that reaches its unit and excuses only the report that the request injects (the group, partition, quadrant and bit index it names, in the cycle the specification gives, and nothing for an index beyond the vector), and the register checker excuses the status bit that this report sets until software clears it. An OWNER report is excused once per pending OWNER test of its partition, because the report does not name the quadrant. ``lockstep_fault_beside_self_test`` shows that the SCHED, ARB, XRRSP and OWNER exclusions are no wider than that, and no test shows it for XREQ, XWRSP and PARITY. A watch samples ``safety_alarm``, ``irq_error``, the group reports at the inputs of ``glg_regs`` and the APB writes in every cycle and replays the ``safety`` model over the whole run. Each fault is expected in the cycle x that the model gives from the cycle of the fault or of the SAFETY_TEST write, its report must reach ``glg_regs`` in x + 2 and no earlier, and every other cycle of the alarm and the interrupt must equal the model. A report may repeat after its first cycle until the next reset, because the two copies can stay apart after a fault in a state flop. SAFETY_STATUS, SAFETY_FIRST, SAFETY_TIME and the enables are read through APB after each fault and compared with the model, with ``time_now`` above 2^32. A flop is upset by a deposit into it, one nanosecond after the clock edge, so that it holds the wrong value for the rest of that cycle and evolves from it. A signal driven by logic is forced for the same span and released, which needs it marked forceable in ``dv/top/glg_faults.vlt``. For a fault in a copy the R and B handshakes of every port (cycle, ID, data and response) must equal those of the same traffic run after a reset without the fault. The random-state tests start the simulator with every flop at a random value (``+verilator+rand+reset+2``) and reset it for 1, 2, 3 or 20 cycles. The plusarg ``glg_random_state`` holds the assertions off until the cycle after that first reset, because Verilator may evaluate them once at time 0 on random sampled values.

Tests that race writes from several ports on one address check the outcome against every serialization that keeps each port's issue order, as the ordering rules allow. A read that follows a write of the same sector on one port waits for the write's B response. Other random traffic gives each port its own addresses.

The random tests (``test_random``) run every port at once on a small set of hot rows, lines and cube coordinates, so that reads race writes, partial writes and atomics meet in one row, misses merge and dirty lines are evicted. Their scoreboard does not depend on the lookup order. It keeps, per sector decoded by the model's address map, the bytes known at the last settling point and the writes since. A read byte must equal one of the writes that no write certainly ahead of the read follows, or the settled byte when no write is certainly ahead. A write is certainly ahead of a read when its B handshake came before the read was issued, and one write follows another when it is later in the same port's stream or was issued after the other's B handshake. Atomics go to bytes 8 to 15 of a third of the sectors, which plain writes never touch. Each contended word is checked against every serialization of its old values, and a read racing its atomics must return a value the word held at some point. At each settling point the traffic drains, every sector written is read back and checked, and the read values become known. A run ends by moving every way to the scratchpad, which writes back every dirty line, and then checks every known scratchpad sector through the ports and every known DRAM sector in the DRAM device. Traffic that crosses a frame start only uses addresses that decode alike in every mode it may meet, and rows that were ever cache ways are unknown until written. Scrub runs every 8 to 64 cycles, so its read-modify-writes meet those of partial writes and atomics. A run fails when it made no racing read, no contended atomic word or no DRAM sector to check.

In six of the nine runs the DRAM cube of one or both partitions is compressed, with 4- or 8-byte elements. Writes to a compressed cube are INCR, WRAP and FIXED bursts of full-sector beats of random blocks, so that neighbouring beats pair, with now and then a narrow burst, a partial beat or an atomic. Their responses and their pairing come from the model's sector grouping. The scoreboard keeps a compressed sector as the DRAM holds it. A written block is recorded as its encoded half from the model's codec, and every write that reaches such a sector covers each half whole or not at all, so a half always holds exactly one candidate. The race rule above selects the candidate halves as a whole: the racing blocks that no write certainly ahead follows, and the settled half when no write is certainly ahead. A compressed read beat must equal, on its lanes, the model's decode of one of them. In four runs DRAM linear traffic also reads and writes the compressed sectors, with whole-half strobes, so a half may hold bytes that are no encoded block, and a compressed read then returns their decode. A raw read of a compressed sector, the reads of the settling points included, must return one candidate half whole. Compressed sectors hold no atomic words. A run with a compressed cube also fails when it made no compressed read, no compressed read racing a write, no pair or no raw half to check.

Model analyses
--------------

.. list-table::
   :header-rows: 1

   * - analysis
     - checks
     - status
   * - ``dv/analysis/booking_lag.py``
     - Worst booking lag of four reserved ports, each owning one rotating slot, sweeping every block that fits the scratchpad in every order and start phase (VN 1 to 256, CN 1 to 512, RN 4 to 256). Fails when a lag reaches the 9-cycle window.
     - passes with the specified skew (worst lag 8); the plain skew fails (lag 10 at VN = 2, channel-major)

Unit tests
----------

Each unit testbench runs with ``make -C dv/<suite>`` (``dv/route/<unit>`` for the crossbar, the cube map and the slot scheduler) and is part of ``make test``. Expected values come from the reference model, except in ``dv/sram_asap7``, where the test keeps the memory contents itself, and for the SAFETY registers in ``dv/regs``, whose model is a small cycle model in the test, written from the register description. The cache bench feeds the cache model in the order of the compare-stage monitor, and the DRAM bench checks every command with the DRAM device model.

.. list-table::
   :header-rows: 1

   * - suite
     - tests
     - checks
   * - ``dv/bank``
     - ``zero_fill``, ``reset_in_traffic``
     - zero-fill after reset with clean check bits, then a reset in mid-traffic, a second zero-fill and traffic from the first free cycle
   * - ``dv/bank``
     - ``ecc_code``, ``ecc_errors``, ``ecc_counts``
     - stored check bits against the (39,32) equations, single-bit correction, double-bit poison, SLVERR for a partial write to a poisoned granule and clearing by a full write, and every ECC event counted with four quadrants at once and back to back
   * - ``dv/bank``
     - ``atomics``, ``rmw_ordering``, ``reserved_absorb``, ``atomic_progress``, ``scrub_under_tables``
     - every atomic opcode at 32 and 64 bits with edge operands, same-source partial then full write, atomic then store and store then atomic, reserved writes to a row with an RMW in flight ordered before it, atomics finishing while a reserved port rewrites their operand before every free cycle, and scrub, partial writes and atomics finishing under a three-owner table and long runs
   * - ``dv/bank``
     - ``random_traffic``, ``backpressure``, ``throughput``
     - random reads, writes, partial writes and atomics beside reserved traffic with backpressure, response queues held full without loss, and four sectors a cycle with no reserved owner
   * - ``dv/bank``
     - ``handover_refusals``
     - lane reads, writes and atomics to rows of ways in hand-over answered with SLVERR and zero read data and no bank access, alone against stopped response queues and between bank accesses of the same lane, and every row unchanged when the hand-over ends
   * - ``dv/cache``
     - ``test_uncached_directed``, ``test_uncached_random``, ``test_atomic_pairs``, ``test_uncached_dram_error``, ``test_uncached_reset``
     - a partition with no cache way: reads, full and partial writes and every atomic one at a time, random traffic from four ports on a few hot lines, two atomic adds to one DRAM word from two ports, a DRAM read error returned poisoned and kept by an atomic, and a reset in mid-traffic
   * - ``dv/cache``
     - ``test_cached_random``, ``test_cached_ordering_cases``, ``test_cached_writeback_reuse``, ``test_cached_atomics``, ``test_cached_poison``
     - split 4 with class masks: random traffic with evictions, merged misses, hits under misses and atomics, an atomic miss then a same-ID store, write hits queued ahead of their eviction, evicted lines read again at once, atomics on hits, on misses and with no way to allocate, and a poisoned fill seen by every later read
   * - ``dv/cache``
     - ``test_fill_half_error``, ``test_writeback_half_poison``, ``test_uncached_half_error``, ``test_rewrite_poisoned_half``
     - a fill with a read error on one half and hits of both halves after it, a write-back of a sector with a poisoned granule in one half and the DRAM model's flags after it, an uncached read with one half in error (zero data in that half only), and a 16-byte rewrite of a poisoned half, allocating and not, read back clean
   * - ``dv/cache``
     - ``test_mshr_limits``, ``test_cached_merge_limits``, ``test_lookup_rate``, ``test_response_backlog``
     - a full miss entry file and a full target list (both must be reached), eight targets on one miss with a ninth waiting and hits to the valid sectors meanwhile, one hit lookup a cycle, and read responses held back by the port up to the credit limit
   * - ``dv/cache``
     - ``test_cpu_isolation``, ``test_ratio_controller``
     - the fixed-mask isolation target, and the ratio decisions of the accelerator class with their walks
   * - ``dv/cache``
     - ``test_handover_grow``, ``test_handover_shrink``, ``test_handover_class_change``, ``test_handover_class_change_bound``, ``test_handover_frame_during_walk``, ``test_handover_walk_takes_turns``
     - a growing split with dirty lines and misses in flight and the leaving rows refused, a shrinking split that waits for scratchpad writes held in the port, write hits re-dirtying lines of moving ways, a class change that waits for sectors bound before its frame start, a frame start during a walk that keeps its split for the next one, and walk steps taking turns with lookups
   * - ``dv/cache``
     - ``test_cached_reset``, ``test_single_cycle_reset``
     - a reset in mid-traffic with lines cached, and a one-cycle reset that returns the active set to split 16 on the same edge
   * - ``dv/dram``
     - ``test_random_read_write``, ``test_read_after_write``, ``test_poison``
     - random reads and writes with full and partial masks on a few sectors, forwarding from a full write, promotion of a partial write, a lone write never blocked, writes and reads of one sector kept in order, and poison carried on write data and returned as the read error
   * - ``dv/dram``
     - ``test_poison_halves``, ``test_poison_half_orders``, ``test_poison_forward_half``, ``test_read_error_half``
     - poison per 16-byte half: writes covering a whole half, part of one and none, in both orders, forwarding of a full write with one poisoned half, and a read error injected on one half
   * - ``dv/dram``
     - ``test_refresh_saturated``, ``test_refresh_idle_on_time``, ``test_age_cap``, ``test_row_hits_at_tccd``, ``test_write_drain_under_reads``, ``test_reset_mid_traffic``
     - refresh deadlines under saturated queues, refresh on time on an idle channel, the age cap, row hits every ``t_ccd_l`` from ``t_rcd`` after the ACT, the watermark drain under a full read queue, and a reset in mid-traffic followed by the start-up sequence with the contents kept
   * - ``dv/dram``
     - ``test_reset_start_up_wait``, ``test_reset_after_write``, ``test_reset_after_activate``, ``test_reset_after_refresh``
     - the wait before the first start-up precharge in sets A and B and in sets where ``t_ras`` or write recovery is the longest term, and a one-cycle reset right after a WR without auto-precharge, an ACT or a REF, each checked by the DRAM model against the command before the reset
   * - ``dv/dram``
     - ``test_read_share_hold_exact``, ``test_read_share_no_hold_below``, ``test_read_share_forwarded``, ``test_read_share_reset``
     - the hold of each port against the waiting reads, rebuilt every edge from the handshakes and the RD commands at the pins, with reads of two rows in six banks from random ports; no hold below 28 waiting reads, below 8 of a port or for a port that only writes; forwarded reads left out and promoted ones counted; every hold cleared by a reset of one to five cycles
   * - ``dv/dram``
     - ``test_util_tiled_a`` to ``test_util_sweep_channel_824_b`` (14 tests)
     - the utilization figures of the DRAM channel section, four of them expected to fail
   * - ``dv/port``
     - ``test_first_access_after_init``, ``test_burst_types``, ``test_decerr_in_burst``, ``test_ids_order_and_passing``, ``test_outstanding_limit``, ``test_atomics``, ``test_sector_errors``, ``test_read_error_events``, ``test_reset_mid_traffic``, ``test_class_change``
     - no transfer before initialization ends, every burst type, size and alignment, DECERR beats in order inside bursts, per-ID order with other IDs passing, 64 sectors in flight each way and no more, well-formed and malformed atomics, partition errors and poison per beat, an error event with its beat address for every read beat answered SLVERR for a hand-over row, poison in either half or a DRAM read error, a reset in mid-traffic, and a class change that drains the best-effort engine
   * - ``dv/port``
     - ``test_throughput``, ``test_mixed_throughput``, ``test_single_beat_duplex``
     - one sector a cycle each way with no bubble between bursts, with reads and writes together, and with back-to-back single-beat bursts
   * - ``dv/port``
     - ``test_comp_incr_every_length``, ``test_comp_wrap_fixed``, ``test_comp_chirp_major_singles``, ``test_comp_refused_beats``, ``test_comp_atomics``, ``test_comp_pairs_outstanding``, ``test_comp_paired_rate``, ``test_comp_latency``, ``test_comp_random_mix``, ``test_comp_reset_mid_traffic``, ``test_comp_write_mode_binding``
     - compressed writes against the model's codec and the pairing rule worked from the specification: the sector requests (address, strobes, encoded data) of INCR bursts of 1 to 16 beats from even and odd sectors in four tile shapes and both element sizes, WRAP and FIXED bursts, chirp-major single beats, refused narrow and partial beats and atomics with their events, 64 pairs in flight, one W beat a cycle, the latency the encoder adds, a random mix, a reset in mid-traffic, and bursts bound to the COMPRESS bit and element size of their handshake across a frame start, each with the in-flight count back at zero
   * - ``dv/port``
     - ``test_comp_incr_sweeps``, ``test_comp_narrow``, ``test_comp_poison``, ``test_comp_read_pairs_outstanding``, ``test_comp_rate_and_latency``, ``test_comp_ids_out_of_order``, ``test_comp_read_reset``, ``test_comp_read_mode_binding``
     - compressed reads: request counts and decoded R data in every tile shape, element size and order, narrow INCR, WRAP and FIXED bursts from unaligned starts, every poison pattern of the two halves for pairs, single and uncompressed beats, 64 read pairs (128 beats) in flight, one R beat a cycle and the latency the decoder adds, responses out of order across IDs, a reset in mid-traffic, and bursts bound to the modes of their handshake across a frame start
   * - ``dv/bfp``
     - ``test_edge_blocks``, ``test_every_exponent``, ``test_decoder_fields_above_emax``, ``test_decoder_random_halves``, ``test_random_blocks_4byte``, ``test_random_blocks_8byte``, ``test_alternating_sizes``, ``test_gaps``, ``test_reset_mid_stream``
     - the encoder and decoder bit for bit against the model's codec, one block a cycle: edge blocks (zero, lone minimum, maximum at the top exponent, rounding into saturation, negative half-way values), every exponent of both element sizes, every exponent field above the largest, 20,000 random blocks of each element size, element sizes alternating every cycle, gaps, and resets in mid-stream; every decoded value is also held within the stated error computed by the test
   * - ``dv/rsv``
     - ``test_read_sweep_exact``, ``test_write_sweep_exact``, ``test_burst_handoff``, ``test_single_beat_runs``, ``test_single_beat_runs_random``, ``test_continuing_burst_rates``, ``test_jump_burst_waits``
     - every R beat and B response of the reserved engine at its exact cycle in sweeps, back-to-back bursts and runs of single beats, one sector a cycle for continuing bursts of two or more beats and one every two cycles for single beats, and the wait of a burst that jumps
   * - ``dv/rsv``
     - ``test_rw_one_slot``, ``test_rw_one_slot_short_table``, ``test_rw_two_slots``
     - one port reading and writing one partition through one rotating slot, through one slot of a one-cycle table, and full duplex through two
   * - ``dv/rsv``
     - ``test_errors_exact``, ``test_error_beats_counted``, ``test_backpressure_late``, ``test_starved_conflicts``, ``test_nogrant_slverr``, ``test_idle_while_starved``
     - errors at the reserved latency, one error event per refused or poisoned beat with reads and write beats refused in the same cycle, late cycles counted under RREADY and BREADY held low, conflicts under a table that grants part of the time, SLVERR for quadrants never granted, and the idle output held low through grant gaps
   * - ``dv/rsv``
     - ``test_chirp_reanchor``, ``test_frame_start_lookahead``, ``test_lookahead_decode_error``, ``test_ar_rule_random``, ``test_ar_rule_shared_quadrants``, ``test_random_long``, ``test_enable_and_reset``, ``test_reset_drops_run``
     - chirp starts at every phase, frame starts that move the block during decoded-ahead runs, runs into decode errors, the AR handshake cycle for random reads and for reads sharing a quadrant with writes, long random traffic with errors, poison, mode flips and enable drops, and resets in mid-traffic and mid-run
   * - ``dv/regs``
     - every test of ``test_regs.py`` (27)
     - the register map of the C header in both builds (``make -C dv/regs both``), access types, value checks, shadow sets and frame start, the check bits of the applied and reset slot tables, time capture, quotas, the error log and counters, the error and byte counters at saturation and restarted there, hand-over status and reset
   * - ``dv/regs``
     - ``test_safety_each_bit``, ``test_safety_status_cycle``, ``test_safety_random``, ``test_safety_first_rules``, ``test_safety_alarm_enable``, ``test_safety_test_register``
     - the SAFETY registers against a cycle model of the register description in the test: every status bit from its report, reports meeting clearing writes, the first-error record and its time, ``irq_error`` and ``safety_alarm`` checked in every cycle, the alarm enables and reset, and the self-test request of each SAFETY_TEST write
   * - ``dv/route/cube_map``
     - ``random_windows``, ``cube_sweeps``, ``window_edges``, ``reset_mid_stream``
     - decode of random addresses in every window, layout and order with mode changes, every sector of small cubes in all three orders, window bases, ends and gaps, and requests in flight at reset
   * - ``dv/route/slot_sched``
     - ``random_schedule``, ``chirp_phases``, ``early_chirp_mid_slot``, ``full_table_flag``, ``reset_mid_schedule``
     - grants of random tables, lengths, durations, chirp spacings and switches, Latin tables with chirp starts at every phase, early chirp starts in long slots, the full-table flag, and a reset in a busy table
   * - ``dv/route/xbar``
     - ``random_traffic``, ``full_rate``, ``hot_lane``, ``shared_lane_mix``, ``stalled_lane_loads``, ``response_full_rate``, ``reset_in_traffic``
     - every port to every lane under lane backpressure, one request a cycle per stream or an even share of a shared lane, round-robin on one hot lane, a port's read and write streams sharing a lane, a full lane output register, one response a cycle per source, and a reset under load
   * - ``dv/route/xbar``
     - ``held_read_waits``, ``hold_spares_others``
     - random read holds per channel and port, from one cycle to 150: no held read enters its lane, a held read stays at the head of its stream and is delivered once after the release; while a port is held at one lane its writes there, its reads elsewhere and the other ports' reads keep their rate and the lane never idles
   * - ``dv/sram_asap7``
     - ``random_access``
     - the ASAP7 RAM wrappers over the flow's macro models, one-port and 1R1W, with random reads and segment writes
   * - ``dv/model``
     - every check of ``test_glg_model.py`` (68)
     - the cases worked by hand that are listed above

Top-level tests
---------------

Status is that of the last run of the reduced build.

.. list-table::
   :header-rows: 1

   * - test
     - feature or review finding
     - checks
     - status
   * - ``smoke_scratchpad``
     - scratchpad decode and data path
     - single-sector writes and reads in every partition
     - passes (reduced and full)
   * - ``bursts_every_type``
     - burst split, narrow and unaligned transfers, per-ID order
     - random INCR, WRAP and FIXED bursts of every size, lengths 1 to 256, any alignment, several IDs per port, under backpressure
     - passes
   * - ``decode_errors``
     - address map, DECERR, error status and counters
     - every DECERR kind (above DRAM linear, gap below the scratchpad, partition past the build, past the split, cube order 3, cube bits above the fields, coordinate past the cube) and a burst whose last beats are DECERR
     - passes
   * - ``register_reset_values``
     - registers
     - reset values of global and partition registers, RO writes and unmapped addresses rejected, PSTRB, an illegal SPLIT rejected
     - passes
   * - ``atomics_contention``
     - atomics, arrival order, none lost
     - every opcode at 32 and 64 bits from every port on one word; the old values and the final value must fit one serialization; malformed atomics get SLVERR
     - passes
   * - ``rmw_ordering``
     - R1 (RMW overtaken by later requests)
     - same-ID partial write then full write to one sector, atomic then store, and every port writing its own bytes of one row
     - passes
   * - ``reset_mid_traffic``
     - reset, zero-fill, R14
     - reset under traffic, an access presented in the first cycle after reset, no error logged by the zero-fill, SRAM reads zero
     - passes
   * - ``four_quadrant_throughput``
     - partition bandwidth target
     - four best-effort ports on four quadrants of one partition; fails below 3.9 sectors a cycle over 200 cycles
     - passes
   * - ``burst_crossing_partition``
     - burst crossing a partition boundary (uncached)
     - an INCR burst over a 2 KiB DRAM chunk boundary (two channels) out of reset, when DRAM space is non-allocating, with the DRAM model's timing checks
     - passes
   * - ``ecc_injection``
     - SECDED, poison, R10 (scratchpad part)
     - single- and double-bit errors flipped in the SRAM array, poison kept through an RMW, SLVERR for a partial write and an atomic to a poisoned granule, a full-granule write clearing it, the first error address, and ECC counters equal to the model's event counts after FIXED bursts that repeat one quadrant every cycle and INCR bursts from three ports over all quadrants of both partitions
     - passes
   * - ``cache_fill_evict``
     - cache hits, sector and line misses, true LRU, write-back exactly once
     - split 8 with four CPU ways; one port fills, hits, misses a sector, evicts dirty and clean lines and reloads an evicted line in one set
     - passes
   * - ``cache_non_allocating``
     - AxCACHE allocation control
     - non-allocating hit and partial write hit, non-allocating misses with byte masks straight to DRAM, an allocating fill after a non-allocating write
     - passes
   * - ``dram_atomics``
     - atomics in DRAM space
     - every opcode with allocating and non-allocating misses and hits, a non-allocating atomic to a missing sector of a resident line, and atomic adds from every port on one cached word fitting one serialization
     - passes
   * - ``cached_burst_crossing_channel``
     - burst crossing a channel boundary in cache mode
     - allocating and non-allocating INCR bursts, full and narrow, over a 2 KiB chunk boundary, so over two channels and two caches
     - passes
   * - ``dram_read_error``
     - DRAM read error, poison fill
     - a read error set through the DRAM model backdoor; an allocating read fills poison that later reads see until a full write, uncached reads return SLVERR with RUSER[0], DRAM_ERR status and count
     - passes
   * - ``uncached_dram_error_events``
     - error events of a DRAM read error
     - uncached reads of DRAM sectors with a read error on one half: ERR_STATUS with SLVERR and DRAM_ERR, ERR_COUNT_SLVERR and ERR_COUNT_DRAM_ERR one higher for each read, and the channel's address logged first
     - passes
   * - ``scratchpad_poison_read_events``
     - error events of reads of the poison code
     - reads of a scratchpad granule holding the poison code, which logs no ECC event: ERR_COUNT_SLVERR one higher for each read, with the beat address logged from port 0
     - passes
   * - ``cache_poison_writeback``
     - poison carried on write-back, R10
     - a double-bit error flipped into a dirty cached sector, the sector read poisoned, evicted with the DRAM poison flag and reloaded poisoned as a whole
     - passes
   * - ``handover_drain_seed1`` to ``handover_drain_seed3``
     - W8, split change with dirty lines and misses in flight, class change walk
     - a 16-beat scratchpad write burst whose data comes 300 cycles late and scratchpad reads, all bound before a frame start that shrinks the split from 8 to 4 ways and moves way 11 to the accelerator class, with hits on dirty lines of the walked way and misses in flight; later fills go into the joining ways; every response, and the DRAM contents after a final walk of every way, against the model, and every DRAM read and write per sector against the lookup monitor (456 sector counts a seed, every one compared); three seeds with random backpressure
     - passes
   * - ``split_grow_in_flight``
     - cache to scratchpad hand-over, corner case of the requirements
     - split 8 to 10 on three seeds with dirty lines in the leaving ways and allocating read and write misses in flight behind a busy DRAM read queue, some of them in the leaving ways; HANDOVER_BUSY, leaving rows answered SLVERR with zero data during the walk, CPU traffic during the walk, HANDOVER_STATUS.DONE, the rows usable as scratchpad after it, walked lines reloaded with their written-back data; every response, every DRAM read and write per sector and the DRAM contents against the model, and every DRAM read and write per sector against the lookup monitor as well
     - passes
   * - ``split_shrink_in_flight``
     - scratchpad to cache hand-over
     - split 12 to 8 on three seeds with scratchpad read and write bursts to the joining rows accepted just before the frame start; the bursts complete with the old split, later bursts to those rows are DECERR, hits and non-allocating misses run during the hand-over, and lines filled into the joining ways after it keep their data; every DRAM read and write per sector against the model and the lookup monitor
     - passes
   * - ``class_change_in_flight``
     - port class change
     - port 1 becomes reserved and then best-effort again, with bursts of the old class in flight each time and best-effort traffic on the other ports; first R beat exactly 16 cycles after AR and B exactly 12 cycles after the last W for every burst accepted while reserved; DRAM space, atomics and partial granules refused while reserved and served while best-effort; every DRAM read and write per sector against the model and the lookup monitor
     - passes
   * - ``frame_start_mid_burst``
     - mode binding of a burst
     - a frame start between the first and last beat of 128-beat read and write bursts, once changing the split (16 to 8, beats past the new split still served) and once moving the SRAM cube base row (0 to 64 and back); bursts after the frame start use the new layout
     - passes
   * - ``frame_start_at_handover_end``
     - split in force around the end of a hand-over
     - a walk from split 8 to 10 with 12 armed during it, and a second frame start whose next cycle falls two cycles before to two cycles after the first cycle without HANDOVER_BUSY; SPLIT_DEFERRED, the active SPLIT and a read of a row of way 10 against the rule, and a kept split applied by the next unarmed frame start
     - passes
   * - ``atomic_joins_miss``
     - atomic to a sector with a miss outstanding, corner case of the requirements
     - every opcode at 32 and 64 bits from one port to a sector whose line miss (a read or a partial write of another port) is held in flight by a busy DRAM read queue, and from another port to a second sector of the line; old values, final values and DRAM traffic against the model
     - passes
   * - ``atomics_one_dram_word``
     - atomics from several ports to one DRAM word
     - three atomics from every port (add, unsigned min and max, swap, compare-and-swap) to one word of a line not in the cache, allocating and non-allocating, 32 and 64 bits, on both channels; the old values and the final value must fit one serialization, and every non-allocating miss entry writes its sector to DRAM once
     - passes
   * - ``ratio_walks_three_ratios``
     - ratio controller
     - intervals of 32 accelerator lookups with 2, 8 and 16 misses move the ratio from 1:1 to 1:7, 1:3 and back to 1:1; CPU fills between the intervals, the walks of the ways that change class and the PLRU victims of the accelerator class checked at the DRAM pins, against the model and the lookup monitor, and in the DRAM contents
     - passes
   * - ``ratio_decision_at_disable``
     - a ratio decision pending when a frame start disables the controller
     - six intervals of eight accelerator lookups with two line misses, each under thresholds that make its decision differ from the kept ratio, and a frame start that disables the controller, placed from the AR handshake of the interval's last lookup so that the pulse comes one cycle before to four cycles after that lookup leaves the compare stage; dirty CPU and accelerator lines in the ways that change class; after each frame start, and again after the controller is enabled with the kept ratio, the class ways against the model, the active SPLIT, WAY_MASK, WAY_RATIO and WAY_INTERVAL against the armed values, and CPU and accelerator allocations in the new ways; the walks' write-backs at the DRAM pins through the lookup monitor, and the DRAM contents after every way has left the cache. The model's own cache counts each lookup when it is issued, so DRAM traffic is compared with the lookup monitor alone.
     - passes
   * - ``ratio_interval_lowered``
     - a ratio interval lowered by a frame start below the lookups already counted, and an interval of zero
     - with thresholds 32 and 96, 120 accelerator lookups in an interval of 200, then a frame start that keeps the controller enabled and sets the interval to 40, 121 or 120 (three runs). The next accelerator lookup must end the interval, with HANDOVER_BUSY from the fifth cycle after it leaves the compare stage, and after the first run a full interval of 40 ends at its 40th lookup. Each decision differs from the ratio before it, and the ways that change class hold dirty lines. No decision and no HANDOVER_BUSY come before the last lookup, nor in 300 lookups in an interval of zero. Also checked: the active SPLIT, WAY_MASK, WAY_RATIO and WAY_INTERVAL after every frame start, the class ways after every walk and of every lookup through the lookup monitor, the walks' write-backs at the DRAM pins, and the DRAM contents and traffic after every way has left the cache
     - passes
   * - ``ratio_interval_zero``
     - lookups counted in an interval of zero
     - 300 accelerator lookups in an interval of zero, then a frame start that sets an interval of 40, whose 40th accelerator lookup must end it and no earlier one, with the checks of ``ratio_interval_lowered``
     - passes
   * - ``cpu_isolation``
     - the fixed-mask isolation target
     - with split 8 and masks 0x0F00 and 0xF000, one CPU port makes 160 allocating reads and writes in two sets, once alone and once while an accelerator port allocates in the same sets and another writes there without allocating; the ordered fills and the write-backs of the CPU port's lines seen at the DRAM pins must equal the model's prediction and be the same in both runs, on three seeds. A line is never used again after its eviction, so no fill is answered from a queued write-back. Write-backs are compared as a set, because the DRAM scheduler may reorder posted writes to different sectors. A control run with the CPU ways shared with the accelerator class must show a different sequence, so the comparison is known to see interference.
     - passes
   * - ``time_capture``
     - chirp and frame time capture, chirp count
     - 64-bit times captured at chirp and frame starts read over APB, a LO read then a pulse then a HI read returning one capture, chirp count after a frame start and after chirp and frame starts in one cycle
     - passes
   * - ``random_mixed_1`` to ``random_mixed_3``
     - ordering rules under contention, cache transparency, atomics, decode errors
     - four ports with random valid gaps and ready backpressure issue random INCR, WRAP and FIXED bursts, narrow and unaligned, with random and partial-granule strobes and random AxCACHE, over the scratchpad, the SRAM and DRAM cube windows in all three orders and DRAM linear space, with atomics of every opcode and size, malformed atomics and decode errors, in split 8 with chirp starts; every response, every read byte under the race rule, every contended atomic word, final scratchpad and DRAM contents and DRAM timing, and at every settling point the DRAM reads and writes of each sector against the tag model fed from the lookup monitor (3,778 to 4,144 sector counts a run, every one compared, writes exact). Run 2 compresses the cube of partition 1 (4-byte elements) and adds DRAM linear traffic to its sectors, and run 3 compresses the cube of partition 0 (8-byte elements); every compressed read beat against the decode of one candidate block and every raw half against one candidate half
     - passes
   * - ``random_modes_1`` to ``random_modes_3``
     - hand-over and ratio walks with traffic
     - the traffic of ``random_mixed`` across frame starts that grow and shrink the split, change the way masks and port classes and enable or disable the ratio controller with a short interval, and half of them followed by a second frame start while the hand-over runs; the checks of ``random_mixed``, the active split after every frame start, SPLIT_DEFERRED only for a differing split, and a deferred split applied when armed again; at every settling point the DRAM reads and writes of every sector against the lookup monitor, walk steps included (4,380 to 4,560 sector counts a run, every one compared, writes exact). Run 1 compresses the cube of partition 0 with DRAM linear traffic to its sectors, and run 2 both cubes (4- and 8-byte elements), checked as in ``random_mixed``
     - passes
   * - ``random_deferred_split_1`` to ``random_deferred_split_3``
     - a frame start during a hand-over with a differing split
     - the traffic of ``random_modes`` with every frame start followed by a second one whose split differs, then the active SPLIT against the kept split, traffic and reads of the rows between the two splits while the old split is kept, and the deferred split armed again at a third frame start; the checks of ``random_modes`` (5,773 to 8,166 sector counts a run, every one compared, writes exact). Runs 2 and 3 compress the cube of partition 1 (8-byte elements) and both cubes, each with DRAM linear traffic to the compressed sectors
     - passes
   * - ``stream_bytes_quota``
     - stream byte counters and quotas, deadline interrupt
     - random INCR, WRAP and FIXED bursts, narrow and unaligned, with random write strobes on every port over three chirps; RD_BYTES and WR_BYTES against the counting rule after every step, QUOTA_STATUS, DL_STATUS.QUOTA and ``irq_deadline`` against the quotas, W1C clearing, counters restarting at a chirp start
     - passes
   * - ``scrub_under_traffic``
     - background scrub, SECDED, error interrupt
     - a single-bit error (data or check bit) flipped in an SRAM word while every port runs random bursts on other rows; the scrub must correct the array word, count exactly one single-bit event, log the granule address with the partition as source and raise ``irq_error``, which SINGLE_MASK and a W1C clear lower
     - passes
   * - ``reset_with_dram_in_flight``
     - reset in mid-traffic, R15
     - reset of the cached configuration with dirty lines, allocating and non-allocating misses and DRAM commands in flight, then a DRAM read, a DRAM write and a scratchpad write presented in the first cycle after reset; responses, DRAM contents of the sectors written after reset and the DRAM model's timing checks
     - passes
   * - ``dram_poison_partial_write``
     - poison kept through masked DRAM writes, W11
     - non-allocating partial writes to a sector written poisoned and to one with a DRAM read error, acknowledged OKAY and merged, then uncached and allocating reads that return poisoned, and a full write that clears the error
     - passes
   * - ``sector_hit_during_miss``, ``noalloc_atomic_race``, ``refetch_from_writeback``, ``read_then_write_dram``, ``noalloc_write_to_writeback``, ``tag_bypass_back_to_back``, ``join_at_retire``, ``target_list_full``, ``victim_in_flight``, ``two_writes_one_sector``
     - counterexamples of the partition protocol models
     - the stimulus and expected outcome of each row of the directed tests of the protocol models, in two runs without and with backpressure; every response, the DRAM reads and writes per sector against the model and the lookup monitor, and the DRAM contents
     - pass
   * - ``noalloc_write_behind_atomic``
     - a non-allocating write joining a non-allocating atomic miss, the deadlock that ``SPLIT_NOALLOC_ATOMIC`` reaches in ``partition_msgs_ops``
     - the stimulus of the protocol notes in each slice of partition 0 without backpressure and of partition 1 with it; the atomic's old value, the order of the write's B response after the DRAM read data, one DRAM read and one write of the sector after the data, and a later read, each against the model and the lookup monitor; the DRAM contents and the DRAM model's timing checks once the pins are quiet, and the stall limit for a hang
     - passes
   * - ``compressed_write_read_orders``
     - compressed DRAM cubes
     - cubes in six tile shapes and both element sizes written in each order window by INCR bursts of 1 to 16 beats from even and odd sectors, allocating and not, then read back in every order with random lengths, burst types and sizes; every beat against the model
     - passes
   * - ``compressed_error_bound``
     - block floating point, C5
     - blocks at the saturation edge and random ones written and read back, each value held within the error bound that the test computes from the written block itself, without the model's codec
     - passes
   * - ``compressed_raw_linear``
     - compressed cubes seen through DRAM linear, C4
     - the DRAM linear view of a compressed cube against the encoded halves at their specified addresses with the unused bits zero, and halves written through DRAM linear with exponent fields above the largest read through the cube window
     - passes
   * - ``compressed_misuse``
     - port rules of compressed cubes
     - narrow beats, partial strobes and atomics to a compressed cube answered SLVERR with nothing written, every refused beat counted as an error event, the other beats of the burst written
     - passes
   * - ``compressed_poison_half``
     - poison per half, C1, C2
     - one half poisoned by a DRAM read error and by a poisoned write-back, both blocks read before and after eviction (only the poisoned one SLVERR with RUSER[0] and zero data), then the poisoned block rewritten alone by single-beat bursts, allocating and not, and read back clean
     - passes
   * - ``compressed_handover``
     - hand-over drain with pairs, C6
     - a frame start moving ways out of the cache while compressed pairs and refused beats of one port are outstanding; the hand-over ends within a bound derived from the specification and every request is answered once
     - passes
   * - ``compressed_mode_change``
     - COMPRESS applied at frame start
     - COMPRESS toggled between bursts; bursts bound to the old modes complete with them, and the DRAM linear view shows plain and encoded data as written
     - passes
   * - ``compressed_reset_in_flight``
     - reset in mid-traffic
     - reset with compressed reads and writes in flight, an access in the first cycle after reset, and a clean write and read of the cube after it
     - passes
   * - ``compressed_rates``
     - one beat a cycle each way
     - a 256-beat paired write burst and two paired read sweeps on one port, twice, with every handshake counted: 256 beats in 256 cycles each
     - passes
   * - ``compressed_dram_traffic``
     - DRAM traffic of paired sweeps, C3
     - tag lookups and DRAM column commands per cube sector of paired writes and sweeps, allocating and not (at most one each per two cube sectors), and of chirp-major 8 x 8 x 1 bursts, which do not pair (one each); the lookup monitor compares every sector count with the model
     - passes

   * - ``lockstep_sched_faults``
     - lockstep slot scheduler
     - one bit of ``slot_index`` upset and a valid bit of ``grant`` forced for one cycle, in the copy and then in the main copy of partition 1, under traffic: the SCHED report (with the copy's PARITY report in the same cycle after a wrong index), status, first-error record, time, ``irq_error`` and ``safety_alarm`` at the cycles the model gives, every response arriving and matching the model, and for the copy every R and B handshake as in the run without the fault
     - passes
   * - ``lockstep_arb_faults``
     - lockstep quadrant arbiter
     - as above for ``rr_cache_first`` of quadrant 2 of partition 0 (ARB), the command valid of the copy and, in the main copy, the command valid as the compared vector carries it (the command itself would write the bank); ``rd_inflight`` one above the responses in flight in the copy alone
     - passes
   * - ``lockstep_xbar_faults``
     - lockstep crossbar arbiters
     - one mask bit upset in the copy and then in the main copy of a request lane arbiter (XREQ), a read response arbiter (XRRSP) and a write response arbiter (XWRSP)
     - passes
   * - ``lockstep_active_table_upset``
     - slot table check bit
     - a one-entry table read in every cycle: its check bit flipped in the active table of partition 0 and an owner bit in partition 1, each a PARITY report with x the cycle of the upset, repeated until the reset that follows
     - passes
   * - ``lockstep_table_parity``
     - L5, slot table check bit
     - each of the six select lines of the table read of partition 0 forced to the other value for one cycle: a PARITY report with x that cycle (main copy) and x two cycles later (copy), and nothing else
     - passes
   * - ``lockstep_frame_starts_four_apart``
     - L2, frame start input rule
     - frame starts exactly four cycles apart while back-to-back APB writes change slot entries of both partitions and arm them, under traffic: no lockstep error, and every active entry as the shadow set model applies it
     - passes (55 frame starts, 24 armed sets applied)
   * - ``lockstep_resets_mid_traffic``
     - L3, reset of the copies
     - resets of 1, 2, 3 and 20 cycles in mid-traffic, each followed by traffic: no lockstep error
     - passes
   * - ``lockstep_random_state_reset_1``, ``_2``, ``_3``, ``_20``
     - L3, reset from a random state
     - every flop random at the start, a first reset of 1, 2, 3 or 20 cycles, then traffic: no lockstep error
     - passes
   * - ``lockstep_self_test``
     - lockstep self-test
     - SAFETY_TEST under traffic: COMPARE of SCHED and ARB in each partition and of XREQ, XRRSP and XWRSP, PARITY of each partition, with the alarm enable set and then clear; OWNER of one quadrant in each partition, reported once at its next access (that cycle is not visible at the ports, so x is taken from the report and every later cycle from the model)
     - passes
   * - ``lockstep_self_test_every_bit``
     - lockstep self-test
     - COMPARE of every bit index of the XRRSP vector (its four comparators) and of the first index beyond it, which reports nothing
     - passes
   * - ``lockstep_fault_beside_self_test``
     - lockstep self-test, checker exclusions
     - without ``glg_faults``, three COMPARE self-tests, each with an upset of the same comparator's copy compared one cycle after it: SCHED of partition 1 (the copy's slot index), the part of quadrant 2 in ARB of partition 0 (``rr_cache_first``) and port 2's comparator in XRRSP (a mask bit), and then an OWNER self-test of quadrant 1 in partition 0 with that quadrant's error flop upset two cycles after the self-test's report. The reports, registers and alarm follow the model, and the run passes only if the checkers flag the upsets and nothing else (``a_no_sched_error``, ``a_no_parity_error``, ``lockstep_match``, ``arb_error_low``, ``a_no_lockstep_error``, ``no_owner_error``, ``a_no_safety_error`` and the bench's ``a_no_safety_alarm``), which the Makefile names for this test
     - passes

Two-channel tests
-----------------

The tests below are in ``dv/top/test_channels.py`` and run on the reduced build unless stated. The reference model keeps the DRAM image, the tag-exact cache model, the lookup monitor and the DRAM write counts per slice, and the DRAM contents check runs per channel. A test that did not reach its case fails. The lockstep tests of ``test_safety`` and of ``dv/top_rsv`` cover the six lanes per partition, the response sources of every channel and the two cache heads of each quadrant arbiter, with the compared vectors of the Lockstep checks section.

.. list-table::
   :header-rows: 1

   * - test
     - feature or review finding
     - checks
     - status
   * - ``chunk_crossing_burst``
     - DRAM linear fold, a burst crossing channels
     - INCR bursts under one ID that start in slice 0 of a partition, cross a 2 KiB chunk boundary into slice 1 and another into a chunk of the other partition, reads and writes, allocating and not, full and narrow beats; every beat and the per-ID order against the model, and the column commands on each channel decoded to the channel-local sectors of the fold
     - passes
   * - ``random_both_slices``
     - two slices per partition, random
     - every port at once on hot lines of both slices of every partition, with merged misses, evictions, atomics and compressed DRAM cubes whose tiles spread over every channel; the checks of the random tests, with the lookup monitor on both tag pipelines of every partition and every DRAM write counted per channel
     - passes
   * - ``handover_both_slices``
     - hand-over over both slices, W28
     - dirty lines and misses in flight in both slices when a frame start grows the split, as the protocol notes give; HANDOVER_BUSY, DONE and the refusal of the leaving rows until both walks end, no allocation in a walked way by the slice whose walk ended first, each dirty sector written back once
     - passes
   * - ``frame_start_one_walk_done``
     - split deferral during either walk
     - a frame start after one slice's walk has ended and before the other's, and one cycle before and after the end of the hand-over, as the protocol notes give; SPLIT_DEFERRED, the active SPLIT, and the walk of the new masks beginning in both slices in one cycle
     - passes
   * - ``ratio_decision_one_walk_done``
     - ratio decision during either walk
     - a ratio decision whose interval ends after one slice's walk has ended and before the hand-over ends, as the protocol notes give; the decision waits for the end, and the class ways of every lookup of both slices follow the mode timeline
     - passes
   * - ``handover_queued_fill``
     - end of a hand-over with a queued fill, W29
     - a fill of a walked way held in the quadrant's cache queue by a table that owns every slot of one entry, as the protocol notes give; HANDOVER_BUSY stays set until the fill is written, and the scratchpad write after the end survives
     - passes
   * - ``ratio_two_slices_boundary``
     - ratio controller counting both slices
     - accelerator lookups of both slices in the same cycles at an interval boundary, with the count one and two below the interval before such a cycle, so that intervals end with ``interval`` and ``interval`` + 1 lookups; every decision, its cycle and the class ways of both slices against the mode timeline
     - passes
   * - ``cpu_isolation_request_order``
     - D2, fixed-mask isolation in request order
     - with fixed masks, one CPU port's allocating requests to lines of both slices, once alone and once with accelerator ports loading slice 0's lane only; in the port's request order, each request with the fill and the eviction it caused is identical in both runs (from the lookup monitors and the DRAM pins)
     - passes
   * - ``atomic_miss_each_slice``
     - atomic to a sector with a miss outstanding, in each slice
     - in both slices of a partition at once, a read miss held in flight by queued reads to other rows of its DRAM bank, then every atomic opcode to its sector from another port; each atomic joins the miss and returns the value after the fill, one DRAM read per sector
     - passes
   * - ``dram_error_second_channel``
     - error events of a channel
     - a DRAM read error set through the backdoor of the model of channel 2k + 1, read by an allocating and by an uncached read; SLVERR with RUSER[0], ERR_STATUS.DRAM_ERR, ERR_ADDR the DRAM linear address of the sector and SOURCE 24 + c. Errors of two channels returned in one cycle add two to ERR_COUNT_DRAM_ERR and log the lower channel
     - passes; a port event in the same cycle as a channel event, which wins the log, could not be lined up at the block's ports and is checked in ``dv/regs``
   * - ``channel_disabled``
     - D3, disabled channel
     - one channel of a partition disabled after start-up at split 8 and a timing set written to it, while traffic to the other channel of the partition and to every other channel runs and completes; requests to the disabled channel's DRAM space, and a hand-over that needs it, wait and complete once it is enabled again; a TIMING write to an enabled channel gets PSLVERR
     - passes
   * - ``reset_all_channels_busy``
     - reset of every channel in mid-traffic
     - a reset while reads and writes are queued on every channel; each DRAM model checks the first commands of its channel after the reset (precharges, refreshes, then ACTs), an access of every channel's DRAM space in the first cycle after the reset completes, and DRAM sectors that no access in flight touched keep their contents
     - passes
   * - ``channel_sweep_utilization``
     - D1, DRAM utilization per channel at the top level
     - as many ports as channels sweep tiled DRAM cubes non-allocating, so that every channel is offered about a sector a cycle; each channel's data-bus utilization must reach 85%, on the reduced build and (``make -C dv/top full``) the full build
     - passes
   * - ``tiled_streams_set_a``, ``tiled_streams_set_b``
     - D1, DRAM utilization of one channel under four tiled streams at the top level
     - four best-effort ports each read tiles of one channel in sector order from a random chunk, in 16-beat non-allocating bursts with 8 to 24 sectors outstanding, at 20 placements in timing set A and 20 in set B; the channel's data-bus utilization must reach 85% at every placement
     - set A passes; set B is expected to fail (83.0% at its worst placement of 20, see the DRAM channel section of the specification)
   * - ``tiled_streams_sweep_a``, ``tiled_streams_sweep_b``
     - D1, the same streams at other start cycles
     - the streams of ``tiled_streams_set_a`` at 16 other placements in each set, each starting at a random cycle of a refresh rotation
     - set B passes; set A is expected to fail (84.4% at its worst placement)
   * - ``tiled_streams_bank_conflict_24``, ``tiled_streams_bank_conflict_9``
     - read-queue share per port
     - four tiled streams at three placements where two of them take turns at one bank at different rows, with 24 and with 9 sectors outstanding per port; each placement must reach 85%
     - 24 passes (it fails without the share, at 82.5%); 9 is expected to fail (74.9% at worst)
   * - ``tiled_streams_limit_9``
     - D1, four tiled streams with nine sectors outstanding per port
     - eight fixed placements (five in set A, three in set B), each after a reset of four cycles of its own, set B loaded into every channel after the zero-fill, the streams' first ARs 461 (set A) or 717 (set B) cycles after the reset; each placement must reach 85%
     - expected to fail (74.4% at worst, seven placements below 85%)
   * - ``tiled_streams_low_limit_a_0`` to ``_7``, ``tiled_streams_low_limit_b_0`` to ``_7``
     - D1, four tiled streams with 8 or 9 sectors outstanding per port, outside CI
     - 40 placements a test, each port's limit drawn from 8 and 9, each placement starting at a random cycle of a refresh rotation; ``make -C dv/top tiled-sweep`` runs them with ``tiled_streams_limit_9`` and prints the worst placement, the mean and the placements below 85% of each set
     - all expected to fail (68.2% at worst in set A, 71.1% in set B)
   * - ``random_reads_set_a``, ``random_reads_set_b``
     - D1, random sector reads at the top level
     - four best-effort ports read single random sectors of one channel, each with fewer than 60 reads outstanding; the bus must reach 50% over 20,000 cycles
     - both expected to fail, 47.0% (A) and 30.8% (B), against ceilings of 49.0% and 31.2%

Reserved-class tests
--------------------

``make -C dv/top_rsv`` runs the reduced-build reserved suite, and ``make -C dv/top_rsv full`` the full-build latency target. The reserved timing model (``rsv_timing.py``) predicts the cycle of every handshake, R beat and B response, and every conflict, late and no-grant count. In every test it also holds each AR handshake to the exact cycle of the Reserved class section, and fails an AR taken earlier or later. The W decode times of that section decide whether a W beat that chooses first holds a read's sector 0, so no AR is left to either of two cycles. The one exception is an AR held back at 31 open read bursts, which the specification bounds by a window. Every test passed in the last run.

.. list-table::
   :header-rows: 1

   * - test
     - feature or review finding
     - checks
   * - ``smoke_reserved``
     - reserved latency
     - writes and reads of one port at exactly 12 and 16 cycles
   * - ``sweep_four_ports``
     - R6, R7, S5, S6, the zero-conflict target
     - four ports sweep 37 layout and order cases (1 to 256 channels, both element sizes, blocks of larger cubes, the analysis's worst blocks) under chirp starts at every phase and spacing; zero conflicts, full-table flag
   * - ``burst_handoff``
     - back-to-back reserved bursts
     - bursts of 256 down to 1 beats follow each other with no idle cycle
   * - ``anchor_and_switch``
     - chirp start early and mid-slot, frame start switching tables
     - handshake and beat cycles around re-anchors and table switches
   * - ``reserved_errors``
     - reserved misuse
     - every disallowed access answered DECERR or SLVERR at the exact latency with no effect
   * - ``poisoned_reserved_read``
     - double-bit error on a reserved read
     - poisoned on time, single-bit corrected, counters
   * - ``ready_held_low``
     - late responses
     - RREADY and BREADY held low; late cycles counted, other ports exact
   * - ``conflicts_counted``
     - reserved conflicts
     - conflict cycles equal to the model
   * - ``duplex_one_port``
     - R8
     - one port reading and writing one partition with one and two rotating slots
   * - ``single_beat_rates``
     - port rate with single-beat bursts
     - one port with two rotating slots issues back-to-back single-beat reads of consecutive sectors and single-beat writes; one W handshake a cycle and one AR handshake every two cycles, the rate the specification gives for single-beat reads, each in the cycle the model gives, R exactly 16 and B exactly 12 cycles later, zero conflicts
   * - ``burst_sweep_range_major``, ``burst_sweep_chirp_major``, ``burst_sweep_channel_major``
     - one sector a cycle per port in sweeps, reserved AR handshake cycle
     - one port with one rotating slot sweeps three blocks of its order's SRAM cube window (both element sizes, 1 to 8 channels), each one address range read in INCR bursts of 2 to 8 beats drawn at random (shorter only at the end of the range), each continuing the last; every AR taken in the cycle the model gives, every beat's data and its latency of exactly 16 cycles plus its index, zero conflicts, and 1.00 read sector a cycle from the first AR handshake to the last sector's booking with RREADY held high
   * - ``ar_held_by_first_w_beat``
     - an AR met by the decoded first beat of a write that is not offered
     - 200 continuing single-beat reads, each after a cycle with ARVALID low, on a port that owns its rotating slot on half the bank cycles of partition 0, each meeting a single-beat write to the quadrant of its sector whose W beat the driver holds back until the AR is taken. The AR is first valid one cycle before, in or one cycle after the sixth cycle from the AW handshake, and must be taken in the cycle the model gives. From that sixth cycle the beat would hold sector 0 in the AR's first valid cycle, in which no AR is taken, so the test also fails if the beat meets fewer than 50 ARs there or any AR is taken in its first valid cycle
   * - ``lockstep_grant_pipe_fault``, ``lockstep_grant_window_fault``
     - L1, ownership check
     - one reserved port owning every seventh bank cycle of partition 0 reads a sweep. The grant pipe of the crossbar and the port's grant window are first matched against the model's slot owners to find the bank cycle each bit stands for. Then one bit is set for one cycle so that the port believes it owns a bank cycle that has no owner, on the quadrant its waiting sector needs. The port's model books that bank cycle too, and the OWNER report, status, record, time, ``irq_error`` and ``safety_alarm`` must follow the model with x that bank cycle, while every AR, R beat and datum stays exact. The grant pipe case passes. The window case fails: its reports follow the model, but the port checker (``a_rd_granted``) flags the booking, since ``glg_faults`` does not turn it off, and one R beat comes 8 cycles late, which the test allows.
   * - ``mixed_ar_wait_bound``
     - reserved AR handshake cycle and its bound
     - 600 read bursts in two partitions, about half continuing the last (INCR of 1 to 8 full-width beats, or a single beat of any size) and the rest jumping, or starting at the next sector as a FIXED, WRAP or narrow INCR burst, with random idle gaps and frame and chirp starts among them; every AR taken in the cycle the model gives, a continuing AR at most one cycle after the first cycle its sector 0 could be booked (it is taken from the cycle after it is first valid) and any other at most five cycles after it, every beat exact; then 400 single-beat reads under RREADY held low in three windows, each AR held at 31 open bursts taken no earlier than its own rule and no later than the rule of an AR that does not continue, late cycles counted
   * - ``class_change_reserved_reads``
     - port class change between reserved read bursts, the first AR after a port becomes reserved
     - port 0 becomes best effort by a frame start in the cycle after it took its last reserved AR, with 46 reserved beats of two 32-beat reads still due; those beats return exactly, a best-effort read issued during them is answered in order, and a partial-granule write, an atomic and a DRAM-space write are then served as best effort; the port becomes reserved again three times (by the class alone, by the class with a new slot table in the same frame start, and once more), and the first AR after each change starts in the sector after the last beat of the previous best-effort or reserved read (8, 1 and 4 beats); each must be taken as not continuing, at most five cycles after its first bookable cycle (5 in each run), and the 12 to 20 continuing bursts of 1 to 8 beats after it each in the first cycle its sector 0 can be booked from the cycle after it is first valid; every AR cycle, R beat and response as the model gives, CLASS_ACTIVE after each frame start, zero conflicts and late cycles
   * - ``class_change_waiting_requests``
     - port class change with requests waiting, in both directions
     - port 0 changes from reserved to best effort and back while three best-effort ports load both partitions and DRAM space. Each time, reads of 1 to 8 beats and writes of 1 to 4 beats with shared IDs are queued so that some are taken in the old class and some still wait at the frame start, and more arrive while the change drains. ARs wait behind reserved bursts, or behind 80 sectors of uncached DRAM reads when the port leaves best effort, and AWs behind 24 writes whose data comes only after the frame start. At least four requests, ARs and AWs among them, must be waiting. Every address handshake has the class of its cycle, none comes between cycle t + 3 and the first cycle of the new class, and that cycle follows the last response of the old class as specified. Requests of the reserved class are exact (R 16 cycles after AR, B 12 cycles after the last W, each AR in its specified cycle, the first after the change not continuing), best-effort ones match the model in data and per-ID order, and a waiting DRAM-space read that becomes reserved gets SLVERR at the reserved latency. Every accepted request gets one response and nothing else is returned, and the written sectors are read back.
   * - ``class_change_write_straddle``
     - W beats given across a class change
     - a reserved write gives four of its eight W beats before a frame start that makes the port best effort and four after it, and a best-effort write does the same across a change to reserved, each with a read arriving while the change drains. The reserved beats are booked as reserved with B exactly 12 cycles after the last, the best-effort write is answered as best effort, the new class starts only after each write's response, and the waiting reads are served in the new class
   * - ``class_change_dropped``
     - a class change dropped by a later frame start
     - a frame start in cycle t changes the class of port 0 while it has bursts open and requests waiting, and a second frame start in cycle t' restores the old class, while three best-effort ports load both partitions and DRAM space. From reserved, a read of 64 to 128 beats is booking with reads and writes waiting behind it, and t' is 10, 40 and 80 cycles after t and one cycle before the last reserved response c is taken. From best effort, 80 sectors of uncached DRAM reads are queued and t' is 10, 24 and 48 cycles after t. In each case t' + 3 is before s, so the change must be dropped: no address handshake from t + 3 to t' + 3, and the waiting requests (at least four, ARs and AWs among them) served in the old class. The first reserved AR after the drop, twice starting in the sector after the last reserved read and twice not, must be taken within the bounds of an AR held at 31 open read bursts with a = t' + 3. With t' one and twelve cycles after c the change completes, the best-effort requests taken from s drain, and the second frame start is a change back to reserved of its own. Every handshake has the class of its cycle, reserved responses are exact, best-effort ones match the model in data and per-ID order, every accepted request gets one response, the written sectors are read back, and CLASS_ACTIVE is read after both frame starts and between them where the gap leaves time
   * - ``class_change_restored_at_switch``
     - a restoring frame start in the cycle of the last reserved response
     - as ``class_change_dropped`` with t' = c, so t' + 3 is s. The change completes with no best-effort handshake, and the second frame start is a change back to reserved of its own that takes no address before t' + 5 and its first AR, not continuing, from t' + 10.
   * - ``four_ports_burst_sweep``
     - the zero-conflict target with bursts of two or more beats, one sector a cycle per port
     - four ports with one rotating slot each sweep the nine blocks of the three sweep tests at once, each starting a quarter further on and wrapping, in INCR bursts of 2 to 8 beats, under tables of 1 to 4 entries and chirp starts; zero conflicts, every AR cycle and beat exact, and 1.00 read sector a cycle per port over every run of continuing bursts
   * - ``be_rmw_under_tables``
     - R5
     - best-effort atomics, partial writes and scrub complete under three-owner and long-slot tables
   * - ``full_table_stalls_be``
     - R12
     - best effort stalls under a full table and resumes when it is replaced
   * - ``latency_under_load``
     - the exact-latency target, reduced build
     - 16,000 reserved sectors exact while two best-effort ports saturate, with cached DRAM misses
   * - ``no_grant_sectors``
     - no grant within the limit
     - sectors given up with SLVERR at the specified cycles, no-grant status and interrupt
   * - ``rsv_handover_refused``
     - W7
     - a reserved read and write to the last row of a way leaving the cache while the walk is still cleaning it; SLVERR at the exact cycles, and the dirty line of that row reaches DRAM with its cached data
   * - ``rsv_drain_across_shrink``
     - W8, reserved ports
     - a reserved write accepted before a frame start that shrinks the split, with its data 200 cycles later; the hand-over is still running when the data comes, and lines filled into the joining way read back intact
   * - ``atomic_progress_under_rewrites``
     - W9, atomics in arrival order
     - two best-effort ports run 48 atomics on one word while a reserved port rewrites its sector right before every free cycle of the quadrant; each atomic writes on the first free bank cycle four after its read, and its old value and the final sector match a replay in the specified order
   * - ``alloc_writes_beside_reserved``
     - D4, data-array bound on the DRAM-space rate
     - allocating cube writes on both channels of a partition, with dirty victims once the cache has filled, beside a reserved port that owns one rotating slot there; every reserved response exact, and the DRAM-space rate of the partition reported against the bound of 1.5 sectors a cycle, which it must not exceed
   * - ``reset_reserved_in_flight``
     - reset of one cycle in reserved traffic
     - ``rst_n`` low for exactly 1, 2 and 3 cycles while port 0, reserved, has 16-beat reads and 8-beat writes in flight and three best-effort ports have bursts open. A single-beat read and write presented on port 0 in the first cycle after each reset must not be taken before cycle ``ROWS`` (the zero-fill), the read returns zero with OKAY, the write gets OKAY and reads back, and CLASS reads 0. The port is then made reserved again, and its reserved traffic is exact and the best-effort traffic matches the model. No checker assertion may fire across the reset edge
   * - ``latency_under_full_load`` (full build)
     - the exact-latency target, with eight DRAM channels
     - 100,000 reserved sectors exact with eight best-effort ports loading scratchpad and cached DRAM space on all eight channels, refresh running

Review findings
---------------

.. list-table::
   :header-rows: 1

   * - finding
     - test
     - status
   * - R1 RMW overtaken
     - ``rmw_ordering``
     - passes
   * - R2 MSHR targets out of order
     - ``test_cached_ordering_cases`` in ``dv/cache``
     - passes
   * - R3 victim hand-off window
     - ``cache_fill_evict`` (reload of an evicted dirty line right after eviction)
     - passes
   * - R4 DRAM read behind a queued write
     - ``cache_non_allocating`` (non-allocating write then allocating read of one sector), ``cached_burst_crossing_channel``
     - passes
   * - R5 RMW starved by its write distance
     - ``be_rmw_under_tables`` in ``dv/top_rsv``
     - passes
   * - R6, R7 re-anchoring and booking window
     - ``dv/analysis/booking_lag.py``, ``sweep_four_ports`` and ``anchor_and_switch`` in ``dv/top_rsv``
     - passes
   * - R8 one port reading and writing one partition
     - ``duplex_one_port`` in ``dv/top_rsv``
     - passes
   * - R9 random-read target
     - DRAM unit testbench utilization runs (DRAM channel section of the specification)
     - below target, as the specification works out
   * - R10 poison lost
     - ``ecc_injection`` (scratchpad), ``dram_read_error`` (DRAM fill), ``cache_poison_writeback`` (eviction and reload of a poisoned dirty sector)
     - passes
   * - R11 channel-major DRAM streams
     - DRAM unit testbench, 8 x 2 x 4 tiles, and cube sweeps in three orders at ten placements
     - passes at unit level, except the set B placements of W12
   * - R12 fully reserved partition
     - ``full_table_stalls_be`` in ``dv/top_rsv``
     - passes
   * - R13 class change walk
     - ``test_handover_class_change`` in ``dv/cache``, ``handover_drain_seed1`` to ``handover_drain_seed3``
     - passes
   * - W7 reserved access to a way in hand-over
     - ``rsv_handover_refused`` in ``dv/top_rsv``
     - passes
   * - W8 sectors bound before a frame start reach a joining way
     - ``handover_drain_seed1`` to ``handover_drain_seed3``, ``rsv_drain_across_shrink`` in ``dv/top_rsv``; ``test_handover_shrink`` and ``test_handover_class_change_bound`` in ``dv/cache``
     - passes
   * - R14 zero-fill after reset
     - ``reset_mid_traffic``
     - passes
   * - R15 reset in mid-traffic and the DRAM
     - ``reset_mid_traffic`` (scratchpad traffic; the DRAM model checks the first commands after reset), ``reset_with_dram_in_flight``, ``reset_all_channels_busy``
     - passes
   * - R16 half-written shadow set
     - ``test_frame_mid_update`` in ``dv/regs``
     - passes
   * - L1 grants corrupted after the scheduler
     - ``lockstep_grant_pipe_fault``, ``lockstep_grant_window_fault`` in ``dv/top_rsv``
     - pipe passes, window fails on a checker (see the test)
   * - L2 table summary after a frame start
     - ``lockstep_frame_starts_four_apart``
     - passes
   * - L3 comparator running during reset
     - ``lockstep_resets_mid_traffic``, ``lockstep_random_state_reset_1`` to ``_20``
     - passes
   * - L4 hidden decision state
     - ``lockstep_arb_faults`` (credit and round-robin state upsets)
     - passes
   * - L5 wrong table entry with good parity
     - ``lockstep_table_parity``
     - passes
   * - D1 tiled-stream utilization at the top level
     - ``channel_sweep_utilization`` (both builds), ``tiled_streams_set_a``, ``tiled_streams_set_b``, ``tiled_streams_sweep_a``, ``tiled_streams_sweep_b``, ``tiled_streams_bank_conflict_24``, ``tiled_streams_bank_conflict_9``, ``tiled_streams_limit_9``; outside CI the sixteen ``tiled_streams_low_limit`` tests of ``make -C dv/top tiled-sweep``
     - ``channel_sweep_utilization``, ``tiled_streams_set_a``, ``tiled_streams_sweep_b`` and ``tiled_streams_bank_conflict_24`` pass, the others are expected to fail
   * - D2 CPU isolation in the port's request order
     - ``cpu_isolation_request_order``
     - passes
   * - D3 disabled channel
     - ``channel_disabled``
     - passes
   * - D4 data-array bound on the DRAM-space rate
     - ``alloc_writes_beside_reserved`` in ``dv/top_rsv``
     - passes
   * - D5 one-channel tables and models
     - ``make model`` (the two-slice message model within five minutes), ``make -f model/model.mk model-variants``
     - passes
   * - W28 allocation in a walked way after one slice's walk
     - ``handover_both_slices``
     - passes
   * - W29 fill still queued at the end of a hand-over
     - ``handover_queued_fill``
     - passes

Requirements and corner cases
-----------------------------

.. list-table::
   :header-rows: 1

   * - requirement or corner case
     - covering tests
   * - one response per accepted request, AXI order per ID
     - every top-level test (per-ID order, RLAST and burst interleaving checked on every beat), ``bursts_every_type``; ``test_ids_order_and_passing`` in ``dv/port``; per-ID order proof in ``dv/formal``
   * - reserved read at 16 cycles and write response at 12 cycles
     - the reserved-class suite, ``latency_under_full_load``; ``class_change_in_flight`` across class changes
   * - no best-effort access on a reserved slot
     - ``sweep_four_ports``, ``full_table_stalls_be``, ``be_rmw_under_tables``; slot exclusivity proof in ``dv/formal``
   * - dirty sector written back exactly once before its way changes owner or mode
     - ``cache_fill_evict``, ``split_grow_in_flight``, ``ratio_walks_three_ratios``; ``test_handover_grow``, ``test_handover_class_change`` and ``test_cached_writeback_reuse`` in ``dv/cache``
   * - atomics to one address in arrival order, none lost
     - ``atomics_contention``, ``dram_atomics``, ``atomic_joins_miss``, ``atomics_one_dram_word``, ``random_mixed_1`` to ``random_mixed_3``
   * - double-bit error returned poisoned, on time
     - ``ecc_injection``, ``poisoned_reserved_read``, ``dram_read_error``, ``cache_poison_writeback``
   * - modes applied only at a frame start, one burst one layout
     - ``frame_start_mid_burst``, ``split_grow_in_flight``, ``split_shrink_in_flight``, ``class_change_in_flight``, ``anchor_and_switch``; ``test_shadow_apply`` and ``test_frame_mid_update`` in ``dv/regs``
   * - cache-to-scratchpad switch with dirty lines and misses in flight
     - ``split_grow_in_flight``, ``handover_both_slices``, ``handover_queued_fill``
   * - scratchpad-to-cache switch with scratchpad bursts in flight
     - ``split_shrink_in_flight``; ``test_handover_shrink`` in ``dv/cache``
   * - a frame start during a hand-over (new masks applied, a differing split deferred and flagged)
     - ``random_modes_1`` to ``random_modes_3``, ``random_deferred_split_1`` to ``random_deferred_split_3``, ``frame_start_at_handover_end``, ``frame_start_one_walk_done``; ``test_handover_frame_during_walk`` in ``dv/cache``, ``test_handover_status`` and ``test_split_held_in_handover`` in ``dv/regs``
   * - port class change with traffic in flight
     - ``class_change_in_flight``, ``class_change_reserved_reads``, ``class_change_waiting_requests``, ``class_change_write_straddle``, ``class_change_dropped``, ``class_change_restored_at_switch``; ``test_class_change`` in ``dv/port``
   * - atomic to a sector with a miss outstanding
     - ``atomic_joins_miss``, ``atomic_miss_each_slice``; ``test_cached_atomics`` in ``dv/cache``
   * - chirp start arriving early, mid-slot
     - ``anchor_and_switch``; ``test_chirp_reanchor`` in ``dv/rsv``
   * - double-bit error on a reserved read
     - ``poisoned_reserved_read``
   * - burst crossing a partition boundary
     - ``burst_crossing_partition``, ``cached_burst_crossing_channel``, ``chunk_crossing_burst``
   * - ratio controller through its three ratios
     - ``ratio_walks_three_ratios``; ``test_ratio_controller`` in ``dv/cache``
   * - ratio controller counting the lookups of both slices, and a decision during either walk
     - ``ratio_two_slices_boundary``, ``ratio_decision_one_walk_done``
   * - a ratio decision pending when a frame start disables the controller
     - ``ratio_decision_at_disable``; the timeline checks of ``make -C dv/model``
   * - a ratio interval lowered below the lookups already counted, and an interval of zero
     - ``ratio_interval_lowered``, ``ratio_interval_zero``; the ratio checks of ``make -C dv/model``
   * - class ways of every lookup at a frame start, a ratio decision and the end of a walk
     - every top-level test with the lookup monitor; every test of ``dv/cache``
   * - tree PLRU of the accelerator class
     - ``ratio_walks_three_ratios``, ``cpu_isolation`` (accelerator allocations checked per sector at the DRAM pins)
   * - fixed-mask isolation target
     - ``cpu_isolation``, ``victim_in_flight``, ``cpu_isolation_request_order`` (both slices, in the port's request order); ``test_cpu_isolation`` in ``dv/cache``
   * - byte counters, quotas and the deadline interrupt
     - ``stream_bytes_quota``; ``test_quota`` and ``test_quota_chirp_boundary`` in ``dv/regs``
   * - chirp and frame time capture
     - ``time_capture``; ``test_time_capture`` in ``dv/regs``
   * - background scrub and the error interrupt
     - ``scrub_under_traffic``, ``be_rmw_under_tables``
   * - reset in mid-traffic and an access in the first cycle after it
     - ``reset_mid_traffic`` (scratchpad), ``reset_with_dram_in_flight`` (cache and DRAM), ``reset_all_channels_busy`` (every channel)
   * - address map, cube layout and XOR skew
     - ``decode_errors``, ``frame_start_mid_burst``, ``sweep_four_ports``; ``random_windows``, ``cube_sweeps`` and ``window_edges`` in ``dv/route/cube_map``
   * - DRAM timing, refresh and scheduling rules
     - the DRAM model's timing checks in every DRAM-space top-level test; ``test_refresh_saturated``, ``test_refresh_idle_on_time``, ``test_age_cap``, ``test_write_drain_under_reads``, ``test_read_after_write`` and the four ``test_reset_*`` start-up tests in ``dv/dram``
   * - DRAM poison and read errors
     - ``dram_read_error``, ``cache_poison_writeback``, ``dram_error_second_channel``; ``test_poison`` in ``dv/dram``
   * - MSHR merging, write-back buffer and lookup order
     - ``cache_fill_evict``, ``cache_non_allocating``, ``atomic_joins_miss``, ``target_list_full``, ``tag_bypass_back_to_back``, ``join_at_retire``, ``victim_in_flight``, ``refetch_from_writeback``, ``noalloc_write_to_writeback``; ``test_cached_merge_limits``, ``test_mshr_limits``, ``test_cached_ordering_cases``, ``test_cached_writeback_reuse`` and ``test_response_backlog`` in ``dv/cache``; single miss allocation proof in ``dv/formal``
   * - DRAM writes of non-allocating atomics and writes that join a non-allocating miss entry, counted exactly
     - ``noalloc_atomic_race``, ``atomics_one_dram_word``, ``random_mixed_1`` to ``random_mixed_3``, ``random_modes_1`` to ``random_modes_3``, ``random_deferred_split_1`` to ``random_deferred_split_3`` (the lookup monitor following the MSHR)
   * - racing writes to a compressed block, which leave one written block and never a mix, and its raw view through DRAM linear
     - ``random_mixed_2``, ``random_mixed_3``, ``random_modes_1``, ``random_modes_2``, ``random_deferred_split_2``, ``random_deferred_split_3``
   * - registers, shadow sets and error logging
     - ``register_reset_values``, ``scrub_under_traffic``, ``decode_errors``; every test in ``dv/regs``
   * - exact reserved latency over 100,000 requests under load
     - ``latency_under_full_load`` (full build)
   * - zero conflict cycles for four sweeping ports
     - ``sweep_four_ports``, ``four_ports_burst_sweep``, ``dv/analysis/booking_lag.py``
   * - sweeps of one sector a cycle per port in each order, in bursts of two or more beats
     - ``burst_sweep_range_major``, ``burst_sweep_chirp_major``, ``burst_sweep_channel_major``, ``four_ports_burst_sweep``; ``single_beat_rates`` for single-beat bursts (one read every two cycles, the specification's rate for them); ``test_continuing_burst_rates``, ``test_frame_start_lookahead``, ``test_lookahead_decode_error`` and ``test_reset_drops_run`` in ``dv/rsv``
   * - reserved AR handshake cycle, continuing or not, and the wait bound of a non-continuing AR
     - ``mixed_ar_wait_bound``, ``ar_held_by_first_w_beat`` (an AR met in its first valid cycle by the decoded first beat of a write), ``class_change_reserved_reads`` (the first AR after a port becomes reserved), ``class_change_dropped`` (the first AR after a dropped class change), and every AR of every other reserved-class test; ``test_jump_burst_waits``, ``test_ar_rule_random``, ``test_ar_rule_shared_quadrants`` (reads and writes in one quadrant) and ``test_ar_held_by_first_w_beat`` (an AR met in its first valid cycle by the decoded first beat of a write) in ``dv/rsv``
   * - DRAM utilization on tiled and random streams
     - ``test_util_tiled_a``, ``test_util_tiled_b``, ``test_util_random_a`` and ``test_util_random_b`` in ``dv/dram``; ``channel_sweep_utilization`` for tiled streams on every channel, the ``tiled_streams`` tests for four tiled streams on one channel, and ``random_reads_set_a`` and ``random_reads_set_b`` at the top level
   * - lockstepped slot scheduler and arbiters: no false alarm, every report at its cycle, self-test
     - ``lockstep_sched_faults``, ``lockstep_arb_faults``, ``lockstep_xbar_faults``, ``lockstep_table_parity``, ``lockstep_active_table_upset``, ``lockstep_frame_starts_four_apart``, ``lockstep_resets_mid_traffic``, ``lockstep_random_state_reset_1`` to ``_20``, ``lockstep_self_test``, ``lockstep_self_test_every_bit``; ``lockstep_grant_pipe_fault`` and ``lockstep_grant_window_fault`` in ``dv/top_rsv``; the no-alarm assertion of ``tb_glg`` in every other top-level test

Not built at the top level
--------------------------

These cases have unit tests only, or no test.

.. list-table::
   :header-rows: 1

   * - case
     - covering tests
   * - a frame start during a shadow update
     - ``test_frame_mid_update`` in ``dv/regs``; no top-level test
   * - reserved accesses to rows in hand-over
     - ``rsv_handover_refused`` in ``dv/top_rsv``
   * - sectors bound before a frame start that shrinks the split
     - ``handover_drain_seed1`` to ``handover_drain_seed3``, ``rsv_drain_across_shrink`` in ``dv/top_rsv``
   * - a disabled DRAM channel holding a hand-over that needs it
     - no test; ``channel_disabled`` disables a channel only with nothing of its DRAM space in use, as the specification requires of software
   * - an error or byte counter reaching 0xFFFF_FFFF
     - ``test_error_count_saturation`` and ``test_byte_count_saturation`` in ``dv/regs``, with the counters loaded near the top through the hierarchy, because counting there takes 2^32 ECC events or 2^27 cycles of full beats; no top-level test
