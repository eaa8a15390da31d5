# Glenelg-MSS

Glenelg-MSS is the memory subsystem of a cascaded imaging-radar processor, written in SystemVerilog. Twelve 256-bit AXI4 ports reach four partitions of 2 MiB SRAM. Each partition is split at run time between radar-cube scratchpad and a 16-way sectored write-back cache, built as two slices over two DRAM channels of its own, eight channels in all. Reserved ports read and write the scratchpad at an exact latency, set by a per-partition slot table that is re-anchored at every chirp start. A DRAM cube can be stored compressed 2:1 in block floating point, so that sweeps of a cube spilled to DRAM move half the DRAM bytes. The slot schedulers and the arbiters run in delayed lockstep with copies of themselves, and each quadrant checks its accesses against the slot owners, so that a random fault in the logic behind the reservation guarantee raises a safety alarm. The interface is specified in `doc/interface.rst`. This is release 1.3.

```
 AXI4 x12 --> glg_axi_port x12 (burst split, glg_cube_map decode, BFP codec, reserved booking, reorder buffer)
                 | read and write sector streams                 ^ sector responses
                 v                                               |
              glg_xbar: best-effort lanes (round-robin; four quadrant lanes and two
                        DRAM-space lanes a partition), reserved lanes (fixed delay),
                        response network, fixed-depth reserved return pipes,
                        every round-robin arbiter with a lockstep copy
                 |                                               ^
   +-------------v---- glg_partition x4 -------------------------+----------+
   | glg_slot_sched: rotating quadrant slots, grant broadcast, free mask,    |
   |   lockstep copy, table check bits                                       |
   | glg_be_arb: lane queues, RMW write slots, busy rows, response credits,  |
   |   the cache heads of both slices in turn, lockstep copy of each         |
   |   quadrant's decision logic                                             |
   | glg_bank: 4 quadrants x 4 banks x 78 bit, SECDED, RMW, scrub, zero-fill,|
   |   ownership check of every access                                       |
   | glg_aou: atomic ALU lanes in the RMW merge step                         |
   | glg_cache x2 slices, each over half the sets: glg_tag, glg_mshr,        |
   |   write-back buffer, walk steps                                         |
   | glg_cache_ratio: one ratio controller over both slices' lookups         |
   | glg_dram_sched x2 --> DRAM command and data interface (two channels)    |
   +-------------------------------------------------------------------------+
 APB4 --> glg_regs (shadow and active sets, time capture, quotas, error log, interrupts,
                   lockstep status, self-test, safety_alarm)
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, `glg_full.f` and `glg_reduced.f` (the two shipped builds), `glg_chk.f` (bound assertion checkers) |
| `doc/` | specification (`interface.rst` with `registers.rst` and `dram.rst`), design review, test plan, protocol models (`protocol.rst`), formal proofs (`formal.rst`) |
| `sw/` | C register header `glg_mss_regs.h` |
| `dv/` | reference model (`dv/model`), top-level and unit testbenches, DRAM device model, mutation tables |
| `model/` | Murphi models of the partition protocol (`make model`) |
| `syn/` | synthesis and layout set-up |

## Running

The test command is `make ci`, which `.ci/run` calls after installing cocotb 2.1.0, cocotbext-axi 0.1.28 and pytest. It needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang` and SymbiYosys on the path. It runs lint, test, elab, coverage, formal and mutants as parallel jobs: each testbench is built once with coverage counters, and one run of its suite gives both the verdicts and the coverage data. The two top-level suites share one build. The last run from a clean clone with an empty HOME took 34 minutes on an eight-core host, with every target passing. The mutant rows of the top wiring (m068 to m075) each need a top-level build of their own, two of which run at once, and they set that time.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit testbenches, the reference model's own checks and the two top-level suites (cocotb on Verilator, assertions on) |
| `make elab` | Yosys reads both builds, and every synthesis wrapper in `rtl/syn` on both, and rejects latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | line and branch coverage of the design files over every suite, merged, with the checkers' cover points |
| `make formal` | SymbiYosys proofs of slot exclusivity, reserved booking, per-ID order, single MSHR allocation and the agreement of the lockstepped slot scheduler and quadrant arbiter with their copies (`doc/formal.rst`) |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, the rows of the top wiring against tests of `dv/top`, each test in a simulation of its own |
| `make model` | Murphi protocol models, outside CI (`make model-long` runs the two-slice message model with every kind of request) |
| `make synth`, `make pnr`, `make netlist-test`, `make netlist-reset` | ASAP7 synthesis unit by unit at full size, unit layouts at the reduced size, and the gate-level checks (see Gate-level checks), outside CI |
| `make -C dv/top tiled-sweep` | four tiled read streams on one channel with 8 or 9 sectors outstanding per port at 320 placements per timing set, summed up with ``tiled_streams_limit_9`` per set (outside CI; two runs side by side with `-j 4` each took an hour on eight cores) |
| `make rtl-reset`, `make rtl-reset-fault` | the gate-level reset check run on the reduced RTL elaborated by Yosys for Icarus, and on a copy whose DRAM write data flops are neither reset nor zeroed, which must fail (outside CI) |

## Features

| area | what the RTL does |
|---|---|
| ports | AXI4 INCR, WRAP and FIXED bursts, narrow and unaligned; one read and one write sector a cycle, also with back-to-back single-beat bursts; 64 read and 64 write sectors in flight; 64-slot reorder buffer; per-ID order with other IDs passing; DECERR decode errors in order |
| address map | DRAM linear of 16 GiB (256 MiB reduced) with a 2 KiB channel hash over eight channels, scratchpad by split, SRAM cube windows in three orders with the swapped-range XOR skew and a resident block per axis, DRAM cube windows in 2 KiB tiles of a programmable shape, stored plain or compressed; each burst bound to the modes of its address handshake |
| reserved class | first R beat exactly 16 cycles after AR, B exactly 12 cycles after the last W; booking on the port's own rotating-slot grants in a 9-cycle window; ARREADY from flops, with the test of whether an AR continues the previous burst registered in its first valid cycle; the sectors after each read burst decoded ahead, so continuing bursts of two or more beats follow without a gap and back-to-back single-beat reads run at one every two cycles; conflicts, late and no-grant cycles counted; errors, rows in hand-over included, answered at the exact latency; port class changes at frame start with every request answered at the latency of the class it was accepted in |
| slot scheduler | 64-entry tables of four rotating quadrant slots, length and duration, re-anchored 16 cycles after each chirp or frame start, tables switched at the same point, full-table flag; a check bit over each entry's data and number, checked on every read and at every table apply |
| lockstep checks | a copy of every slot scheduler, of the decision logic of every quadrant arbiter and of every round-robin arbiter of the crossbar, two cycles behind on the same inputs, with a comparator over the outputs and every decision-state flop; an ownership check of every bank access against the slot owner; status per partition and group and per crossbar group, first-error record with its 64-bit time, interrupt and the `safety_alarm` output, four cycles after the error; self-test of every compared bit, the check bits and the ownership check from a register; no change to any latency |
| data array | four quadrants of four 64-bit banks, (39,32) Hsiao SECDED per granule, read-merge-write with busy rows and absorption of reserved writes, poison kept through RMW, scrub and DRAM per 16-byte half (a DRAM write covering a whole half sets that half's poison, one covering part of it keeps it), every ECC event counted, background scrub, zero-fill after reset |
| compressed DRAM cubes | a cube sector's 16 16-bit or 8 32-bit components in one 16-byte half of a DRAM sector with a shared exponent, rounded half up and saturated; a two-stage encoder and a one-stage decoder in each port; two beats of a burst on the two halves of one DRAM sector sent as one sector request, reads and writes, so paired sweeps take one tag lookup and at most one DRAM access per two cube sectors; narrow and partial writes and atomics refused; each block poisoned only by its own half; one beat a cycle each way |
| atomics | add, signed and unsigned min and max, swap, compare-and-swap at 32 and 64 bits, in scratchpad and DRAM space, in arrival order, old value on BUSER, written within a stated bound whatever reserved ports write |
| DRAM channels | two per partition, channel c in partition c >> 1 as cache slice c[0]; each slice has its own DRAM-space lane, tag pipeline over half the partition's sets, 32 miss entries, 64 direct reads in flight, write-back buffer and DRAM scheduler, and shares the data array and every cache way; the quadrant arbiters take the two slices' cache heads in turn; one ratio controller counts both slices' lookups; a hand-over walks both slices and ends when both walks and every queued access of a walked way are done; DRAM registers, enables and read error events per channel |
| cache | 16 ways of 128-byte lines in 32-byte sectors, three-stage tag pipeline at one lookup a cycle per slice, true LRU for CPU ports and tree PLRU for accelerators within class masks, 32 miss entries of eight targets, write-back buffer, non-allocating accesses, clean-and-invalidate walk at split and class changes that ends only when every sector bound to the previous modes is done, miss-rate ratio controller |
| DRAM scheduler | 32-entry read and write queues, 16 banks in four groups, a share of the read queue per port (a port with 8 of 28 or more waiting reads is held at the crossbar), row-hit first with an age cap, auto-precharge when no queued request hits the row, watermark write drain, read-after-write forwarding, per-bank refresh with postponement, every timing parameter a register; command and write data pins reset and zero while their valid is low |
| registers | APB4 shadow and active sets armed per partition, chirp and frame time capture, per-stream byte quotas, error log with first address, hand-over status, SAFETY status, enables, first-error record and self-test, interrupts; C header in `sw/` |

## Measured results

Each figure names the make target (and test) that measured it. Targets are the requirements' figures.

| figure | target | measured | measured by |
|---|---|---|---|
| reserved read, first beat after AR | exactly 16 cycles | exactly 16 on every read | ``make -C dv/top_rsv`` (every test), ``make -C dv/rsv`` |
| reserved write, B after last W | exactly 12 cycles | exactly 12 on every write | ``make -C dv/top_rsv`` (every test), ``make -C dv/rsv`` |
| conflict cycles, four reserved ports sweeping one partition in each order | 0 | 0 over 37 layout and order cases (1 to 256 channels, both element sizes, chirp starts at every phase) | ``make -C dv/top_rsv`` (sweep_four_ports) |
| range-major SRAM cube sweeps in random INCR bursts of 2 to 8 beats, each continuing the last, one rotating slot a port, RREADY high | 1 sector a cycle per port, every latency exact | 1.000 for one port (2,816 sectors in 2,816 cycles over three blocks) and for each of four ports at once (11,264 sectors in 11,264 cycles), 0 conflicts, every AR in the cycle the specification gives | ``make -C dv/top_rsv`` (burst_sweep_range_major, four_ports_burst_sweep) |
| chirp-major SRAM cube sweeps, as above | 1 sector a cycle per port, every latency exact | 1.000 for one port (2,560 in 2,560 cycles) and for each of four ports (10,240 in 10,240), 0 conflicts | ``make -C dv/top_rsv`` (burst_sweep_chirp_major, four_ports_burst_sweep) |
| channel-major SRAM cube sweeps, as above | 1 sector a cycle per port, every latency exact | 1.000 for one port (2,816 in 2,816 cycles) and for each of four ports (11,264 in 11,264), 0 conflicts | ``make -C dv/top_rsv`` (burst_sweep_channel_major, four_ports_burst_sweep) |
| reserved ARs that do not continue the previous burst, among continuing ones, idle gaps and frame starts | at most 5 cycles beyond the first cycle sector 0 can be booked (specification) | 0 to 5 cycles over 320 non-continuing ARs, 0 to 1 over 280 continuing ARs (taken from the cycle after they are first valid), every AR in the cycle the specification gives; 3 ARs held at 31 open bursts, each taken in the cycle after it counts as first valid | ``make -C dv/top_rsv`` (mixed_ar_wait_bound) |
| first reserved AR after a port returns from best-effort, starting in the sector that would continue the previous read | not continuing, so accepted at most 5 cycles after its first bookable cycle (specification) | three changes, each first AR taken exactly 5 cycles after its first bookable cycle, and the 12 to 20 continuing bursts after it 0 or 1 cycle after theirs, each in the cycle the specification gives; the reserved beats due at a change to best-effort returned at the exact latency | ``make -C dv/top_rsv`` (class_change_reserved_reads) |
| reserved AR met by the decoded first beat of a write that is not offered | in the cycle the specification gives | every AR in the cycle the specification gives, none in its first valid cycle; 76 first AR cycles met over 200 reads (top level), 34 over 1,400 in the unit bench (9 with no write in progress, 25 behind another write) | ``make -C dv/top_rsv`` (ar_held_by_first_w_beat), ``make -C dv/rsv`` (test_ar_held_by_first_w_beat) |
| requests waiting at a port class change | one response each, at the latency of its class | 31 requests moved to best effort (7 ARs and 20 AWs waiting at t + 3) and 41 to reserved (12 ARs and 24 AWs), each answered once; 714 reserved R beats at 16 cycles and 43 B at 12; the new class exactly from the cycle the specification gives | ``make -C dv/top_rsv`` (class_change_waiting_requests) |
| writes with 4 of 8 W beats after a class change, reserved and best-effort | reserved B exactly 12 cycles after the last W, best-effort write answered as best effort | both as specified, and the waiting read taken 5 cycles after the new class begins | ``make -C dv/top_rsv`` (class_change_write_straddle) |
| class changes dropped by a second frame start before the drain ends, and completed ones followed by a change of their own | every handshake in the class and cycle the specification gives | reserved reads exactly 16 over 904 beats and writes exactly 12 over 42 writes, every handshake's class and cycle as specified, also with the second frame start in the cycle of the last old-class response | ``make -C dv/top_rsv`` (class_change_dropped, class_change_restored_at_switch) |
| worst booking lag over every layout, block extent and order (window 9) | below 9 | 8 | ``python3 dv/analysis/booking_lag.py`` |
| exact latency under load, full build | 100,000 requests, no variation | release 1.2's RTL (four channels): 100,000 sectors (50,000 reads, and 50,000 writes in 1,419 bursts) all exact, 0 conflicts, in 12,902 cycles beside 66,210 best-effort requests of eight ports loading scratchpad and cached DRAM space, with refresh running and DRAM data on every channel (1,864 to 2,029 cycles each); 35 minutes with the build | ``make -C dv/top_rsv full`` |
| exact latency under load, full build with eight DRAM channels | 100,000 requests, no variation | 100,000 sectors (50,000 reads, and 50,000 writes in 1,419 bursts) all exact, 0 conflicts, in 12,648 cycles beside 59,962 best-effort requests of eight ports, with misses refilling on all eight channels (1,919 to 2,088 DRAM data cycles each, 14,737 lookups and 10,981 misses in the model) and refresh running; 26 minutes with the build, 1.2 GB | ``make -C dv/top_rsv full`` |
| one reserved port, back-to-back single-beat reads and writes of consecutive sectors, two rotating slots | 1 sector a cycle each way | writes 255 W handshakes in 255 cycles; reads 128 AR handshakes in the same 255 cycles, one every two cycles as the specification gives, below the budget (see the known issues); every latency exact | ``make -C dv/top_rsv`` (single_beat_rates) |
| one reserved port, read sweeps in continuing bursts of 2 to 8 beats, of 256 beats and of single beats, scratchpad and the three order windows, one rotating slot | 1 sector a cycle | 1.000 sectors a cycle in each of 28 runs of 2 to 8 beats; 256, 3, 256, 1, 7 beats 267 in 268 cycles; single beats 47 sectors in 93 cycles (0.505), the specification's one every two cycles; every AR in the cycle the specification gives, every R beat exact | ``make -C dv/rsv`` (test_continuing_burst_rates) |
| one reserved port, read bursts of 1 to 8 beats that jump to random sectors (half of them followed by up to three continuing bursts), scratchpad and the three order windows | a jump accepted at most 5 cycles after its first bookable cycle (specification) | jumps 0 to 5 cycles after it (mean 1.77 to 2.17), continuing bursts 0 or 1 (1 only behind a single-beat burst), 0.768 to 0.818 sectors a cycle | ``make -C dv/rsv`` (test_jump_burst_waits) |
| one best-effort port, back-to-back single-beat reads and writes, random IDs | 1 sector a cycle each way | 1.00 each way (307 in 307 cycles) | ``make -C dv/port`` (test_single_beat_duplex) |
| one port, mixed reads and writes | 1 sector a cycle each way | 1.00 each way | ``make -C dv/port`` (test_mixed_throughput) |
| one port, compressed DRAM cube, a 256-beat paired write burst and two 256-beat paired read sweeps after it, twice, allocating | 1 beat a cycle each way | 1.000 on every sweep (256 W beats in 256 cycles, 256 R beats in 256 cycles) | ``make -C dv/top`` (compressed_rates) |
| one port alone, 256-beat paired and single compressed sweeps, partitions always ready | 1 beat a cycle each way | 256 W beats in 256 cycles paired, 192 single writes in 192 cycles, paired and single read sweeps at 1 R beat a cycle | ``make -C dv/port`` (test_comp_paired_rate, test_comp_chirp_major_singles, test_comp_rate_and_latency) |
| tag lookups and DRAM column commands per cube sector, paired compressed writes and sweeps | at most one each per two cube sectors (specification) | 64 lookups and 64 DRAM reads or writes for 128 cube sectors in each paired phase, non-allocating and allocating (an allocating write miss fetches its sector, and the walk writes it back later); chirp-major 8 x 8 x 1 bursts, which do not pair, 64 for 64 | ``make -C dv/top`` (compressed_dram_traffic) |
| latency the codec adds to a best-effort access | 2 cycles on writes, 1 on reads (specification) | W handshake to sector request 4 cycles for a compressed beat and 2 uncompressed (W after its address decode); sector data to R beat 6 and 5 cycles | ``make -C dv/port`` (test_comp_latency, test_comp_rate_and_latency) |
| compressed sectors in flight per port | 64 sector requests each way, a pair counting as one (specification) | 64 write pairs and 64 read pairs (128 beats) in flight, the 65th request waiting | ``make -C dv/port`` (test_comp_pairs_outstanding, test_comp_read_pairs_outstanding) |
| BFP codec against the model's codec | bit-exact, every value within the stated error | 40,000 random blocks (every exponent of both element sizes), 356 edge blocks, every exponent field above the largest, one block a cycle | ``make -C dv/bfp`` |
| one partition, four best-effort ports on four quadrants | 4 sectors a cycle | at least 3.9 | ``make -C dv/top`` (four_quadrant_throughput) |
| atomic with a reserved port rewriting its operand before every free cycle | within the bound of the specification | 48 atomics, each written 4 bank cycles after its read | ``make -C dv/top_rsv`` (atomic_progress_under_rewrites) |
| ECC events, back to back and in several quadrants at once | every event counted | 172 single-bit and 29 double-bit events, equal to the model | ``make -C dv/top`` (ecc_injection) |
| DRAM bus utilization, four tiled streams, sets A and B, scheduler alone with each stream held to its share of the read queue | 85% | 99.0 to 99.5% (A), 94.5 to 99.0% (B) | ``make -C dv/dram`` (test_util_tiled_a, _b) |
| DRAM bus utilization of one channel at the block's ports, four best-effort ports each reading whole tiles of the channel in sector order from a random chunk (16-beat non-allocating bursts, 8 to 24 sectors outstanding, RREADY high), 20 placements per set, 6,000 cycles after 600 of warm-up | 85% | 87.9 to 99.2%, mean 93.1% (A); 83.0 to 97.7%, mean 91.2% (B), below target at one placement | ``make -C dv/top`` (tiled_streams_set_a, tiled_streams_set_b expected to fail) |
| the same streams at 16 more placements per set, each starting at a random cycle of a refresh rotation | 85% | 84.4 to 98.2%, mean 93.7% (A), below target at one placement; 87.3 to 96.5%, mean 92.6% (B) | ``make -C dv/top`` (tiled_streams_sweep_a expected to fail, tiled_streams_sweep_b) |
| the same streams at three placements where two of them take turns at one bank, 24 and 9 sectors outstanding per port | 85% | 24 sectors: 97.9% and 95.0% (A), 93.5% (B), against 89.1%, 82.5% and 86.0% without the read-queue share; 9 sectors: 84.0% and 81.9% (A), 74.9% (B), below target | ``make -C dv/top`` (tiled_streams_bank_conflict_24, tiled_streams_bank_conflict_9 expected to fail) |
| the same streams with 9 sectors outstanding per port at eight placements, each after a reset of its own | 85% | 81.7, 83.3, 77.0, 80.7 and 82.4% (A); 85.1, 74.4 and 82.3% (B), below target at seven | ``make -C dv/top`` (tiled_streams_limit_9 expected to fail) |
| the same streams with 8 or 9 sectors outstanding per port, 320 placements per set each starting at a random cycle of a refresh rotation, and the eight above | 85% | 68.2% at worst, mean 85.3%, 131 of 325 placements below target (A); 71.1% at worst, mean 83.0%, 224 of 323 below target (B). Without the read-queue share (a copy of the RTL with ``rd_hold`` tied low, run once) 72.1%, mean 85.2%, 150 below (A) and 68.0%, mean 82.6%, 226 below (B): the share lifts 53 and 36 placements above the target and lowers 34 in each set below it | ``make -C dv/top tiled-sweep``, outside CI (tiled_streams_low_limit_a_0 to _7 and _b_0 to _7, all expected to fail, and tiled_streams_limit_9) |
| DRAM cube sweeps at ten placements each, range-major 4 x 4 x 4 | 85% | 91.1 to 96.5% (A), 86.1 to 92.8% (B) | ``make -C dv/dram`` (cube sweep tests) |
| DRAM cube sweeps at ten placements each, chirp-major 4 x 4 x 4 | 85% | 87.9 to 98.3% (A), 80.8 to 95.2% (B), below target in B | ``make -C dv/dram`` (test_util_sweep_chirp_b expected to fail) |
| DRAM cube sweeps at ten placements each, channel-major 4 x 4 x 4 | 85% | 92.9 to 97.2% (A), 89.5 to 93.2% (B) | ``make -C dv/dram`` (cube sweep tests) |
| DRAM cube sweeps at ten placements each, channel-major 8 x 2 x 4 | 85% | 86.3 to 96.9% (A), 79.7 to 90.8% (B), below target in B | ``make -C dv/dram`` (test_util_sweep_channel_824_b expected to fail) |
| DRAM bus utilization, random sector reads, scheduler alone | 50% | 47.2% (A), 30.8% (B), below target | ``make -C dv/dram`` (test_util_random_a, _b) |
| DRAM bus utilization of one channel at the block's ports, four best-effort ports reading random sectors, fewer than 60 reads outstanding each, 20,000 cycles after 2,000 of warm-up | 50% | 47.0% (A), 30.8% (B), below target | ``make -C dv/top`` (random_reads_set_a, random_reads_set_b, both expected to fail) |
| DRAM data-bus utilization of every channel, one port a channel sweeping tiled DRAM cubes, non-allocating, no backpressure | 85% | reads 98.9% and writes 97.0% on each of the four channels (port rates 0.993 and 0.980 sectors a cycle), and 99.8% and 97.6% on each of the eight channels at full size | ``make -C dv/top`` (channel_sweep_utilization), ``make -C dv/top full`` |
| DRAM data-bus utilization of every channel, the same sweep with allocating reads, each line a miss with a clean victim | 85% | reads 98.9% on each of the four channels (port rate 0.993 sectors a cycle) | ``make -C dv/top`` (channel_sweep_allocating) |
| DRAM-space sector counts checked against the tag model fed from the tag pipelines, and the class ways of every lookup against the model's mode timeline | every one, DRAM writes exact | 100% in every test with the lookup monitor: 3,778 to 4,144 a run in ``random_mixed``, 4,380 to 4,560 in ``random_modes``, 5,773 to 8,166 in ``random_deferred_split``, 456 a seed in ``handover_drain``, 132 in ``ratio_decision_at_disable``; class ways equal to the model on every lookup and HANDOVER_BUSY in every cycle; every DRAM write exact, the joins to non-allocating miss entries (0 to 30 lookups a run) predicted from the MSHR's open and retire | ``make -C dv/top`` (random_mixed_*, random_modes_*, random_deferred_split_*, handover_drain_seed*, the cache tests of test_top, the walk, atomic and ratio tests of test_modes, ratio_decision_at_disable, the tests of test_protocol) |
| racing writes to compressed blocks in the random top-level tests | each read beat the decode of one candidate block | 552 to 1,805 compressed read beats a run checked (62 to 212 racing writes), 272 to 3,336 raw halves checked whole through DRAM linear, 26 to 156 pairs, 70 to 248 refused beats and atomics | ``make -C dv/top`` (random_mixed_2, _3, random_modes_1, _2, random_deferred_split_2, _3) |
| lockstep errors reported at the cycles of the specification | every report, status bit, record, time, interrupt and alarm as the model gives | 15 one-cycle faults in the slot scheduler, a quadrant arbiter and three crossbar arbiters (main copy and copy), 6 select-line faults, 2 active-table upsets and a grant-pipe fault, each at the model's cycle; every response of the traffic arrives, and with a fault in a copy every R and B handshake is the fault-free run's, cycle for cycle | ``make -C dv/top`` (test_safety), ``make -C dv/top_rsv`` (lockstep tests) |
| lockstep faults in each unit, at the unit's outputs | group error at x + 2 | main and copy upsets, forced outputs and the COMPARE self-test of every bit: 270 SCHED bits of the scheduler, 38 bits of one quadrant arbiter, every XREQ, XRRSP and XWRSP bit of the crossbar; corrupted entries and every select line of the table read | ``make -C dv/route/slot_sched``, ``make -C dv/bank`` (test_lockstep), ``make -C dv/route/xbar`` (lockstep_self_test, lockstep_upset) |
| no false lockstep alarm | none | none in every existing top-level test with the no-alarm assertion, in 55 frame starts four cycles apart, and after resets of 1, 2, 3 and 20 cycles in mid-traffic and from a random state | ``make -C dv/top``, ``make -C dv/top_rsv``, ``make -C dv/route/slot_sched``, ``make -C dv/bank`` |
| lockstep self-test from the register | every group and bit index reported, nothing beyond the vector | COMPARE of all five groups in both partitions with the alarm enable on and off, PARITY, OWNER, and XRRSP indices 0 to 80, every checker assertion on; upsets one cycle after a SCHED, ARB and XRRSP self-test and two cycles after an OWNER report each fire exactly the assertions they must | ``make -C dv/top`` (test_safety, lockstep_fault_beside_self_test) |
| reset of 1, 2 and 3 cycles with reserved reads and writes in flight | no assertion across the reset, the first access after it served | none fired; the read and write presented in the first cycle after each reset taken in cycles 258 and 259, after the 256-cycle zero-fill, and later reserved and best-effort traffic as the model gives | ``make -C dv/top_rsv`` (reset_reserved_in_flight) |
| reads of one port past 64 sectors, a burst of another ID behind bursts whose data comes late | every beat, per-ID order, no interleaving | 71 of 71 R beats with scratchpad, DECERR and 100-beat bursts, 142 of 142 paired compressed beats; at the block's ports the 71-sector case with RL 150 and 12 random rounds of 48 to 63 sectors of late DRAM reads before another ID's burst | ``make -C dv/port`` (test_burst_behind_late_slots, test_comp_pairs_behind_late_slots), ``make -C dv/top`` (read_burst_behind_misses, read_sectors_past_64_other_id, read_sectors_past_64_random) |
| read beats answered SLVERR or DECERR for poison, a DRAM read error or a row in hand-over | one port error event each, with its address | 180 of 180 best-effort beats in the port bench; 108 SLVERR and 48 DECERR reserved events, 27 cycles with two SLVERR beats; ERR_COUNT_SLVERR one higher for every such beat at the block's ports, uncached and allocating, best-effort and reserved | ``make -C dv/port`` (test_read_error_events), ``make -C dv/rsv`` (test_error_beats_counted), ``make -C dv/top`` (uncached_dram_error_events, scratchpad_poison_read_events, dram_error_port_event, dram_error_burst_events), ``make -C dv/top_rsv`` (poisoned_fill_handed_to_scratchpad, reserved_read_in_handover_counted) |
| DRAM start-up after reset, and a reset one cycle after a WR, an ACT or a REF | first PRE no earlier than the longest of t_ras, wl + 1 + t_wr and t_rfcpb (specification); no DRAM timing rule broken across a reset | first PRE 61 cycles after reset in sets A and B (56 required), 75 and 71 with long t_ras and t_wr (70 and 66 required); PRE 64 cycles after the WR and after the ACT, the bank's next REF 80 cycles after the first (56 required), no violation in the DRAM model, which keeps its state across a block reset; at the block's ports every channel's first PRE at least 20 cycles after reset, banks in order, one REF each, then the first ACT | ``make -C dv/dram`` (test_reset_start_up_wait, test_reset_after_write, test_reset_after_activate, test_reset_after_refresh), ``make -C dv/top`` (dram_startup_after_reset, dram_timing_across_reset) |
| SAFETY registers | as specified | status, enables, first-error record with the lowest-bit and same-cycle clear rules, time of cycle x + 1, interrupt and alarm cycles, test register fields | ``make -C dv/regs`` |
| reads joining a miss around the retire of its fill | every cycle from the DRAM data to the miss's R beat | lookups from 17 cycles before to 28 cycles after the data, R beat 14 to 22 cycles after it, every beat and DRAM command as the model gives | ``make -C dv/top`` (join_at_retire) |
| a burst across 2 KiB chunks from one slice to the other and into another partition, one ID | every beat and the R and B order as the model gives | 4 chunk crossings (channels 0 to 1 to 2, and 1 to 0 to 3), 1,449 read beats, order kept under one ID with DECERR bursts between | ``make -C dv/top`` (chunk_crossing_burst) |
| random traffic with both slices of every partition busy, compressed cubes included | every beat, DRAM contents and write counts per channel as the model gives | lookups per channel 2,718, 3,169, 4,838 and 4,114, DRAM writes 353, 603, 881 and 815, both channels of a partition busy together in 177 and 442 cycles | ``make -C dv/top`` (random_both_slices) |
| hand-over with dirty lines and misses in flight in both slices | every dirty sector written back once; HANDOVER_BUSY until both walks end | walks end at cycles 2,735 and 2,815, HANDOVER_BUSY clear at 3,321 and the interrupt at 3,323, 68 dirty sectors each written once (4 on channel 0, 64 on channel 1) | ``make -C dv/top`` (handover_both_slices) |
| a fill of a walked way held at its quadrant by owned bank cycles at a frame start | the hand-over ends after the fill is written, and a later scratchpad write to the row survives | fill answered in cycle 650, frame start in 655, HANDOVER_BUSY clear at 871 once the fill left the arbiter's skid, the scratchpad write of cycle 894 read back intact | ``make -C dv/top`` (handover_queued_fill) |
| frame start or ratio decision when one slice's walk has ended and the other's has not | split deferred and SPLIT_DEFERRED set, masks applied, the decision's walk after both end | frame start one cycle after slice 1's walk ended and 77 cycles before slice 0's: split deferred, new mask walk in both slices in one cycle, split applied at the next frame start, and the cycles either side of the end as specified; a decision between the two ends walks from cycle 3,272 in both slices | ``make -C dv/top`` (frame_start_one_walk_done, ratio_decision_one_walk_done) |
| ratio decisions with lookups of both slices in one cycle at an interval boundary | class ways of every lookup as the model gives | 207 intervals of 21 lookups, 58 ending with both slices looking up in one cycle (37 of them with 22 lookups), 29 walks, class ways equal to the model on all 4,393 lookups | ``make -C dv/top`` (ratio_two_slices_boundary), ``make -C dv/cache`` (test_ratio_two_slices_boundary) |
| atomics to sectors with a miss outstanding in each slice | in arrival order, old values as the model gives | every opcode on each sector and its neighbour while both slices had a miss outstanding | ``make -C dv/top`` (atomic_miss_each_slice) |
| DRAM read error on the second channel of a partition | SLVERR with poison, SOURCE 24 + c, the DRAM linear address, counted | sources 25, 27, 24 and 26 with each sector's DRAM linear address, 3 each; channels 1 and 3 failing in one cycle count 2 and log source 25 | ``make -C dv/top`` (dram_error_second_channel) |
| one channel disabled while the other runs | traffic to the enabled channel flows; traffic and the hand-over waiting on the disabled one complete after it is enabled | 32 transactions on other channels done in 442 cycles with channel 1 off and no command on it; all 12 of its transactions done 51 cycles after it was enabled; a hand-over held until the enable | ``make -C dv/top`` (channel_disabled) |
| reset in mid-traffic with every channel busy | every channel's first commands legal, the first access after reset served | all four channels active at reset, first handshake 258 cycles after reset, every DRAM timing check clean, DRAM sectors not written kept | ``make -C dv/top`` (reset_all_channels_busy) |
| allocating cube writes beside a reserved port owning one rotating slot | at most 75% of the two channels (the specification's array bound) | 0.677 write sectors a cycle (33.8% of the two channels), DRAM buses 67.7% and 67.5%, 4,957 reserved reads all at exactly 16 cycles | ``make -C dv/top_rsv`` (alloc_writes_beside_reserved) |
| CPU fills and evictions with and without accelerator traffic, fixed masks | identical, in the port's own request order | identical on three seeds, each request with the fill and eviction it caused, at the DRAM pins and in the model; with a CPU port missing in both slices and accelerator traffic loading one slice only, 160 requests, 93 fills and 21 evictions (30 sectors) identical, 17 requests overtaken by a later one of the other slice | ``make -C dv/top`` (cpu_isolation, cpu_isolation_request_order), ``make -C dv/cache`` (test_cpu_isolation) |
| line and branch coverage of the design files, every suite merged | 90% | 99.9% of lines (3,944 of 3,949) and 99.8% of branches (1,606 of 1,609), every checker cover point hit, with 12 points left out in ``dv/coverage/exclusions.txt``, each with its reason (unreachable default arms, a row and a column command to one bank in one cycle, and functions that only elaboration calls). The branches not taken are the clamp of a reserved burst's AxSIZE above the bus width in ``glg_rsv_agu``, which no test drives, and the reorder buffer's wait for the next slot of a burst on R (five lines and two branches, see the known issues) | ``make coverage`` |
| formal proofs | | six proved by k-induction, among them the slot scheduler pair (depth 8), ``glg_be_arb_quad`` of one quadrant with its queues and both cache heads (passes at depth 4 of 8) and single MSHR allocation per sector in each of two slices of four entries (depth 10); every cover task reaches its points | ``make formal`` |
| Murphi protocol models, each within five minutes | no error, every rejected rule caught | ``partition_msgs`` with two slices sharing a quadrant (reads and full writes, three requests) 2,644,473 states in 81 to 114 s, the same file with one slice at the earlier sizes 2,479,383 states in 89 to 119 s, ``tag_pipe`` 622,018 states in 92 to 122 s on a loaded host, no error; each of the 15 rejected rules fails, among them the five cross-slice rules (a hand-over ended on one walk, a split or a ratio decision taken during one walk, allocation after a slice's own walk, an end with a fill still queued) | ``make model``, ``make -f model/model.mk model-variants`` |
| Murphi message model with two slices sharing a quadrant and every kind of request, outside ``make model`` | no error, every rejected rule caught, within five minutes | ``partition_msgs_ops`` (reads, full and partial writes and atomics, allocating or not, three requests and two mode changes) 36,431,031 states in 924 to 1,100 s and 3.4 GB at a load of 18 to 22, no error, but past the five minutes, so it runs outside ``make model`` with a limit of 40 minutes; each of the 9 rejected rules set in it fails (the five cross-slice rules, and four rules within a slice, of which the split non-allocating atomic fails first as a deadlock with one write-queue entry), and the two rules that need two write-queue entries or two sectors per line are checked in the one-slice run only; ``model-variants`` runs all 24 variants in 31 minutes | ``make -f model/model.mk model-long``, ``make -f model/model.mk model-variants`` |
| mutants | every one killed, at most two waived | 74 rows: 72 killed, 1 waived (m018), 1 proved equivalent by eqy (m055, whose +16 for -16 changes a 3-bit group field by 32, proved again on this release's package). The four rows of the read-queue share (m076 to m079) were drawn on the scheduler, the request network and the slice's DRAM request, committed before their first run, and all were killed: a port taken from the request before the input register and waiting reads counted without their queued flag fail ``test_read_share_hold_exact`` in ``dv/dram``, a hold that also stops the port's writes fails ``hold_spares_others`` in ``dv/route/xbar``, and every read sent as port 0 fails ``tiled_streams_bank_conflict_24`` at two placements. The eight rows of the two channels (m060 to m067) were drawn on the files that the feature changed and committed before their first run, and all were killed. m064 survived that run, because test_port sends no compressed beat, and was killed by test_comp_incr_every_length once the row's test list included the compressed write tests. m005 is now killed by the bank bench, so its waiver was dropped. The rows of the DRAM scheduler and the cache walk (m007 to m011, m032, m033, m061) were run again after the registered bank masks and the walk's fix for queued accesses were merged, and m005, m034, m062 and m063 after the later changes to the quadrant arbiter and the MSHR, and all were killed. The eight rows of the top wiring (m068 to m075) were drawn on the slice and channel links of ``glg_mss`` and ``glg_partition`` and committed before their first run, which took 26 minutes with one top-level build at a time. Each ran against the 12 two-channel tests of ``dv/top`` (the two utilization sweeps left out) until the first failing test, and all were killed. Six were caught at the block's ports. A lane valid or a write response ready taken from the other channel hangs the first burst (m068, m070), a lane ready taken from its own valid hangs ``random_both_slices`` (m069, a watchdog time-out), and a row valid, auto-precharge pin or write data moved to the other channel of the partition shows as DRAM commands, timing violations or DRAM contents that differ from the model (m071 to m073). m074, which feeds each slice the other slice's lane, was caught first by the lookup monitor that follows each slice's tag pipeline, and fails at the ports in ``reset_all_channels_busy``, where 18 sectors of channel 0 hold other data than the model. m075, which gives each slice its own walk state in place of the other slice's, was caught first by the partition checker's assertion that both slices end a hand-over together, and fails at the ports in ``channel_disabled``, where HANDOVER_BUSY clears 283 cycles before the disabled channel is enabled again | ``python3 dv/mutants/run.py --ids`` with the rows named |
| layout of ``glg_slot_sched`` with its lockstep copy, comparator and check bits (13,863 cells with both copies), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +696.5 ps and hold +16.6 ps (WC), setup +1,117.2 ps and hold +14.6 ps (BC), every one of 1,434 ports with separate minimum and maximum delays; 38 minutes in all beside another layout, detailed routing 30 minutes and 5.1 GB | ``make pnr-slot_sched`` |
| layout of ``glg_port_rsv``, the reserved engine with ARREADY from flops and the read error events (32,537 cells), present RTL and constraints with a hold margin of 40 ps, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +56.9 ps and hold +60.9 ps (WC), setup +263.8 ps and hold +26.0 ps (BC), every one of 2,223 ports with separate minimum and maximum delays; 42 minutes in all with ``FLOW_CORES=6``, detailed routing 29 minutes and 12.5 GB. Its first run, with the flow's 10 ps hold margin, failed hold at BC by 0.1 ps (setup +58.9 ps at WC) | ``make pnr-port_rsv`` |
| layout of ``glg_xbar_req_part`` with six lanes a partition, their lockstep arbiters and the read-share holds (15,034 cells, 3,841 pins, core utilization 25%), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +40.1 ps and hold +41.4 ps (WC), setup +255.9 ps and hold +11.0 ps (BC), every one of 3,841 ports with separate minimum and maximum delays, no hold buffers; 23 minutes in all with ``FLOW_CORES=6``, detailed routing 13 minutes and 9.3 GB. The first run took the holds at the default input delay and failed WC setup by 45.3 ps from ``rd_hold`` to ``head_pop``; they come from scheduler flops and now have the flop budget | ``make pnr-xbar_req_part`` |
| layout of ``glg_be_arb_quad`` with the lockstep copy of its decision logic, the cache heads of both slices and the skid's held-ways output (22,823 cells), present RTL and constraints with a hold margin of 40 ps, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +184.0 ps and hold +66.6 ps (WC), setup +344.9 ps and hold +33.9 ps (BC), every one of 2,505 ports with separate minimum and maximum delays, 4,109 hold buffers; 33 minutes in all with ``FLOW_CORES=6``, detailed routing 21 minutes and 9.8 GB | ``make pnr-be_arb_quad`` |
| layout of ``glg_bank_quad`` with the ownership check (9,983 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +630.9 ps and hold +35.6 ps (WC), setup +1,083.5 ps and hold +14.2 ps (BC), every one of 2,135 ports with separate minimum and maximum delays; 25 minutes in all beside another layout, detailed routing 18 minutes and 7.0 GB | ``make pnr-bank_quad`` |
| layout of ``glg_xbar_rsv_req``, the reserved lanes of one partition (4,204 cells, 2,313 pins, core utilization 25%), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +1,256.5 ps and hold +42.5 ps (WC), setup +1,362.2 ps and hold +19.3 ps (BC), every one of 2,313 ports with separate minimum and maximum delays, no hold buffers; 29 minutes in all with ``FLOW_CORES=2`` beside another layout, detailed routing 23 minutes and 3.6 GB | ``make pnr-xbar_rsv_req`` |
| layout of ``glg_xbar_rsv_ret``, the reserved return pipes of every port (9,719 cells, 3,145 ports, core utilization 30%), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +1,284.1 ps and hold +7.4 ps (WC), setup +1,367.8 ps and hold +6.2 ps (BC), every one of 3,145 ports with separate minimum and maximum delays, 1,261 hold buffers; 27 minutes in all with ``FLOW_CORES=6``, detailed routing 19 minutes and 8.1 GB | ``make pnr-xbar_rsv_ret`` |
| layout of the read network of ``glg_xbar_rsp`` with its 24 sources (23,268 cells, 4,399 ports, core utilization 25%), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +161.3 ps and hold +41.2 ps (WC), setup +289.5 ps and hold +17.4 ps (BC), every one of 4,399 ports with separate minimum and maximum delays, 147 hold buffers; 45 minutes in all with ``FLOW_CORES=6``, detailed routing 29 minutes and 14.4 GB | ``make pnr-xbar_rsp`` |
| layout of ``glg_mshr`` of one slice, with the fill sector written with each DRAM response and the reset sequencer index (30,919 cells), present RTL and constraints with a setup margin of 100 ps and a hold margin of 40 ps, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +7.1 ps and hold +90.0 ps (WC), setup +262.7 ps and hold +36.6 ps (BC), every one of 1,736 ports with separate minimum and maximum delays, 1,460 hold buffers; the thinnest path runs from the execute stage's target flag through its select fanout to ``wr_rsp``. 62 minutes in all with ``FLOW_CORES=6``, beside the layout of ``glg_xbar_rsv_req`` for its first 25 minutes, detailed routing 42 minutes and 16.3 GB. Its first run, with the flow's 10 ps margins, failed setup at WC by 59.7 ps on that path (routing took 85 ps from the slack left after clock tree synthesis) and hold at BC by 9.6 ps | ``make pnr-mshr`` |
| layout of ``glg_cache_walk`` with the walk of one slice and its wait for queued accesses (1,633 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +241.8 ps and hold +30.5 ps (WC), setup +353.8 ps and hold +19.1 ps (BC), every one of 123 ports with separate minimum and maximum delays; 4 minutes in all beside another layout, detailed routing 2 minutes and 1.6 GB | ``make pnr-cache_walk`` |
| layout of ``glg_regs_err`` with the channel error sources and the port error counts (2,627 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +33.3 ps and hold +61.9 ps (WC), setup +251.6 ps and hold +20.0 ps (BC), every one of 630 ports with separate minimum and maximum delays; detailed routing 2.5 minutes and 2.1 GB beside another layout | ``make pnr-regs_err`` |
| layout of ``glg_regs_stream`` (1,545 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +28.3 ps and hold +45.5 ps (WC), setup +252.1 ps and hold +19.7 ps (BC), every one of 92 ports with separate minimum and maximum delays; 5 minutes in all beside another layout, detailed routing 2.5 minutes and 1.7 GB | ``make pnr-regs_stream`` |
| layout of ``glg_port_wr`` with the full-sector flag of its W buffer and the slice in its pairing compare (22,871 cells), present RTL and constraints with a hold margin of 40 ps, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +64.2 ps and hold +69.7 ps (WC), setup +278.5 ps and hold +25.0 ps (BC), every one of 754 ports with separate minimum and maximum delays, 1,012 hold buffers; 23 minutes in all with ``FLOW_CORES=6``, detailed routing 14 minutes and 8.9 GB. Its first run, with the flow's 10 ps hold margin, failed hold at BC by 4.4 ps (setup +61.4 ps at WC) | ``make pnr-port_wr`` |
| layout of ``glg_regs_part`` (20,501 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +172.0 ps and hold +85.4 ps (WC), setup +317.5 ps and hold +16.5 ps (BC), every one of 1,824 ports with separate minimum and maximum delays, no hold buffers; 25 minutes in all with ``FLOW_CORES=6``, detailed routing 13 minutes and 8.1 GB | ``make pnr-regs_part`` |
| layout of ``glg_regs_dram`` (1,124 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +68.0 ps and hold +92.7 ps (WC), setup +245.1 ps and hold +21.7 ps (BC), every one of 254 ports with separate minimum and maximum delays; 4 minutes in all beside another layout, detailed routing 2 minutes and 1.6 GB | ``make pnr-regs_dram`` |
| layout of ``glg_cache_ratio``, the ratio controller of a partition with the slices' registered flags at its inputs (2,497 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +365.0 ps and hold +31.6 ps (WC), setup +961.4 ps and hold +19.9 ps (BC), every one of 41 ports with separate minimum and maximum delays, no hold buffers; 4 minutes in all beside another layout, detailed routing 2 minutes and 1.8 GB | ``make pnr-cache_ratio`` |
| layout of ``glg_dram_refresh``, the start-up wait, start-up sequence and per-bank refresh of one DRAM scheduler (331 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +33.0 ps and hold +60.2 ps (WC), setup +254.7 ps and hold +23.4 ps (BC), every one of 210 ports with separate minimum and maximum delays, no hold buffers; 2 minutes in all beside another layout | ``make pnr-dram_refresh`` |
| layout of ``glg_port_rd`` with the BFP decoder, the read error events and the hold of a filling burst (35,608 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +148.4 ps and hold +31.7 ps (WC), setup +745.7 ps and hold +11.0 ps (BC), every one of 1,141 ports with separate minimum and maximum delays; 1,847 hold buffers inserted after clock-tree synthesis; 63 minutes in all with ``FLOW_CORES=6``, detailed routing 47 minutes and 12.6 GB | ``make pnr-port_rd`` |
| layout of ``glg_tag`` through its flat wrapper (12,575 cells), present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +129.2 ps and hold +41.0 ps (WC), setup +297.1 ps and hold +15.8 ps (BC), every one of 1,744 ports with separate minimum and maximum delays, 673 hold buffers; 17 minutes in all with ``FLOW_CORES=6``, detailed routing 11 minutes and 6.8 GB | ``make pnr-tag`` |
| layout of ``glg_bfp_enc`` (4,852 cells), the encoder that each port's best-effort engine holds, present RTL and constraints, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +925.2 ps and hold +37.3 ps (WC), setup +1,193.7 ps and hold +19.6 ps (BC), every one of 389 ports with separate minimum and maximum delays; 10 minutes in all beside another layout, detailed routing 7 minutes and 2.6 GB | ``make pnr-bfp_enc`` |

## Synthesis

`make synth` maps and times every unit alone at full size (the full build, two cache slices of 512 sets a partition) on ASAP7 at the slow corner (WC), with the block's constraints and the 2,500 ps clock, before placement. A unit with interface ports is synthesized through its wrapper in `rtl/syn`, which brings the interface signals out to ports. Every run uses the flow's hierarchical synthesis: modules above the platform's minimum size are kept and mapped one at a time, because technology mapping of a flat port or partition did not finish. RAMs above 2 Kib go to the fakeram and fakeregfile macros. Apart from the ratio controller (``glg_cache_ratio``), which is synthesized alone, `glg_mss` and `glg_partition` add only wiring and the timing-engine input flops, so they are not synthesized as a whole. `make synth-unit-<unit>` runs one unit, and `make synth` runs them in turn (at most two at once with `make -j 2 synth`) and ends with one summary table and the failing paths of every unit, grouped by start and end point. It exits with an error when a unit has negative slack. The area includes the RAM macros, which make up most of that of ``glg_bank``. The run times are wall-clock times on a shared eight-core host and include the timing step.

| unit | cells | area (µm²) | flops | worst slack at WC | run time | make target |
|---|---|---|---|---|---|---|
| ``glg_axi_port`` | 136,818 | 21,797 | 19,922 | +177.7 ps | 3.5 min | ``make synth-unit-axi_port`` |
| ``glg_xbar`` | 416,584 | 60,289 | 53,793 | +322.2 ps | 12 min | ``make synth-unit-xbar`` |
| ``glg_cache``, one slice, with ``glg_tag`` and ``glg_mshr`` | 132,978 | 35,065 | 19,912 | +74.1 ps | 2.6 min | ``make synth-unit-cache`` |
| ``glg_cache_ratio``, one a partition | 2,497 | 310 | 154 | +495.3 ps | under 1 min | ``make synth-unit-cache_ratio`` |
| ``glg_regs`` | 119,919 | 15,870 | 17,994 | +512.7 ps | 2.7 min | ``make synth-unit-regs`` |
| ``glg_be_arb`` | 97,693 | 18,507 | 18,045 | +371.2 ps | 2 min | ``make synth-unit-be_arb`` |
| ``glg_bank`` | 77,948 | 869,032 | 7,379 | +782.9 ps | 5 min | ``make synth-unit-bank`` |
| ``glg_dram_sched``, one a slice | 132,591 | 18,820 | 9,253 | +260.9 ps | 6 min | ``make synth-unit-dram_sched`` |
| ``glg_slot_sched`` | 20,759 | 2,407 | 1,188 | +908.2 ps | 4 min | ``make synth-unit-slot_sched`` |

Every unit but ``glg_bank`` and ``glg_slot_sched`` was synthesized on this release's RTL with the reset cells described below and with the registered DRAM bank masks, one run at a time with ``FLOW_CORES=2``. ``glg_axi_port``, ``glg_regs``, ``glg_dram_sched``, ``glg_cache``, ``glg_cache_ratio`` and ``glg_xbar`` were synthesized again on the present RTL and constraints, on a host shared with a layout, ``glg_dram_sched``, ``glg_cache`` and ``glg_xbar`` last with the read-queue share. ``glg_be_arb`` has not changed since its run. The rows of ``glg_bank`` and ``glg_slot_sched`` are of release 1.2's runs, before the reset cells. Their RTL has changed since only in the decode of the self-test request, and in two constant bits of the error event that ``glg_bank`` drives. The worst path of each unit run again:

| unit | worst path at WC |
|---|---|
| ``glg_axi_port`` | read pointer of the reserved read front's queue through the booking logic to ``wready``, 29 cells (+177.7 ps). The path from the write front's queue to ``arready`` has +224.4 ps |
| ``glg_xbar`` | ``dram_rrsp_valid`` to ``dram_rrsp_ready`` of the read response network, 4 cells (+322.2 ps) |
| ``glg_cache`` | write select of the tag pipeline through the victim choice, the dirty check of the evicted sector and the write-back room to the pipeline's advance and the read enable of the tag RAM, 51 cells (+74.1 ps). The ratio flags leave the slice from flops. |
| ``glg_cache_ratio`` | ``interval`` to the miss counter, 24 cells (+495.3 ps) |
| ``glg_regs`` | a port event input to the error count increment of ``glg_regs_err``, 18 cells (+512.7 ps) |
| ``glg_be_arb`` | ``bank_ack`` to ``int_ack_valid``, 2 cells (+371.2 ps) |
| ``glg_dram_sched`` | valid flags of the read queue to ``req_ready``, 24 cells (+260.9 ps) |

Every flop whose synchronous reset comes from ``rst_n``, alone or combined with other conditions, keeps that reset as a standard cell at its D input, after its hold and next-state logic: an AND2 for a reset to 0 and an OR2 for a reset to 1. `syn/reset_gate.tcl` puts these cells in during the flow's canonicalize step (``SYNTH_CANONICALIZE_TCL`` in `syn/config.mk`), before ABC maps the logic, so `make synth`, `make pnr` and `make netlist` all build them. ABC cannot merge a mapped cell into the logic in front of it. Without the cells it can fold a reset into the hold path of a flop, as q & (~q | ~load) for one slot index flop, which is 0 for either value of q but stays x in a simulation that starts from x. Each reset flop gains one cell on its D path, and the reduced ``glg_mss`` has 30,368 such flops of 207,523. Timed at the reduced size after the flow's synthesis step, with `syn/timing.tcl`:

| unit | reset cells | cells | flops | worst slack | worst slack into a flop |
|---|---|---|---|---|---|
| ``glg_port_wr`` | without | 22,926 | 3,645 | +64.3 ps | +708.3 ps |
| ``glg_port_wr`` | with | 22,700 | 3,637 | +57.9 ps | +729.1 ps |
| ``glg_dram_queue`` | without | 44,815 | 2,736 | +271.9 ps | +1,046.0 ps |
| ``glg_dram_queue`` | with | 44,550 | 2,736 | +234.1 ps | +1,020.5 ps |

The worst paths of both units run from an input to an output through no reset flop, so their changes come from ABC's mapping of the changed netlist. At full size the cell in front of the in-flight counter of ``glg_axi_port`` lies on the path from the write response to that counter, which has -11.6 ps with the 40% input delay. The port's response inputs get the flop budget, because they come straight from the output flops of the response crossbar, and the counter's worst path has +526.5 ps.

Both copies of every lockstepped block are kept as instances of their own through hierarchical synthesis, by a ``keep_hierarchy`` attribute on each instance, and each copy maps to the same flops as its main and, but for the copy of one response arbiter of the write network (310 cells against 329), to the same cells. The slot scheduler's row is of release 1.2, and the other rows are of this release's runs:

| block, full build | main | copy | comparator | pipes and group logic |
|---|---|---|---|---|
| slot scheduler (``u_main``, ``u_copy`` of ``glg_slot_core``), one partition | 8,028 cells, 271 flops | 8,022 cells, 271 flops | 1,270 cells, 3 flops | 3,438 cells, 643 flops |
| quadrant arbiter (``u_pick``, ``u_pick_copy`` of ``glg_be_arb_pick``), one quadrant | 416 cells, 36 flops | 416 cells, 36 flops | 269 to 335 cells, 3 flops | 292 flops |
| request lane arbiter of the crossbar (``glg_rr_arb``, 24 requesters), one of 24 | 329 cells, 24 flops | 329 cells, 24 flops | 264 to 343 cells, 3 flops | 148 flops |
| response arbiter of the crossbar (``glg_rr_arb``, 24 sources), one of 12 per network | 304 to 329 cells, 24 flops | 304 to 329 cells, 24 flops | 264 to 315 cells, 3 flops | 148 flops |

The growth that the two channels bring was measured before the reset cells and the registered bank masks were merged, with the flow of the release 1.2 runs, so that it compares like with like. These runs were made on the RTL of the two channels as first integrated:

| unit | release 1.2 | two channels, before the reset cells |
|---|---|---|
| ``glg_cache`` | 138,257 cells and 20,493 flops for 1,024 sets, the ratio controller included (+87.1 ps) | 132,365 cells and 20,379 flops for one slice of 512 sets (+164.9 ps) |
| ``glg_cache_ratio`` | 2,092 cells and 149 flops, one lookup a cycle (+486.0 ps) | 2,316 cells and 154 flops, two lookups a cycle (+644.0 ps) |
| ``glg_be_arb`` | 83,000 cells, 15,257 flops (+250.5 ps) | 97,078 cells, 18,065 flops (+261.7 ps) |
| ``glg_regs`` | 113,959 cells, 17,267 flops (+566.4 ps) | 118,597 cells, 17,985 flops (+636.2 ps) |
| ``glg_axi_port`` | 132,379 cells, 19,648 flops (+105.4 ps) | 132,603 cells, 19,672 flops (+169.2 ps) |
| ``glg_xbar`` | 366,580 cells, 49,293 flops (+284.4 ps) | 410,731 cells, 53,793 flops (+284.4 ps) |

The release 1.2 ratio controller was synthesized alone for this comparison from the RTL of release 1.2, with the same flow. Per partition the two channels add about 271,000 cells and 32,250 flops. Splitting the cache into two slices of half the sets, each with its own tag pipeline, MSHR file and write-back buffer, adds 128,565 cells and 20,414 flops (two slices of 132,365 cells and 20,379 flops against the release 1.2 cache less its ratio controller). The second DRAM scheduler adds 128,152 cells and 9,023 flops, the release 1.2 figure, since the feature changed its RTL only in the channel parameter. The ratio controller's second lookup and miss inputs add 224 cells and 5 flops. The quadrant arbiters add 14,078 cells and 2,808 flops, of which 2,632 flops are the cache-head skid registers of the second slice (658 in each quadrant), 168 the wider lockstep pipes and 8 the pick modules. The crossbar gains 44,151 cells and 4,500 flops, of which 796 flops are the four added lane arbiters with their copies, pipes and comparators and 768 the response arbiters, now over 24 sources. ``glg_regs`` gains 4,638 cells and 718 flops for the four added DRAM channel register blocks and the channel error sources, and each port 224 cells and 24 flops.

The timing step reads only the slow-corner libraries and runs on one thread. In the last run the crossbar's timing step took 2 minutes.

The DRAM scheduler meets the clock because the queues' search for aged requests is registered, so the hold and forced precharge of a bank use the previous cycle's queue state while every command they allow is still checked against the current bank timers. Each queue forms its forced precharge in a register of its own, the pick of each queue is read by an and-or over its one-hot choice, and every bank and group timer load is formed before the issued command is known. The bank and group masks that the queues read (tRCD, tRC, tRP, tRFCpb, tRAS, tWR, tRTP, tRRD, tFAW, tCCD, tWTR and tRTW, the open and just-activated banks, the forced refresh and the read tag buffer) are registered from the timer, refresh and tag state of the next cycle, after the commands of the current one. Each register therefore holds exactly the mask of the current state, which the bound checker asserts in every cycle, and the queues take them from flops. Its worst path inside the unit runs from the request input to the activate mask register (+476.0 ps).

A unit laid out or synthesized alone has a maximum delay of 40% of the period on most ports and a minimum delay of 22 ps on every input and -34 ps on every output, so that hold is checked against the fastest flop beside a port at BC, less 10 ps of skew between units, and against the hold of the flop behind it (`syn/constraints.sdc`). Sub-units laid out alone get the flop budget on every port that meets a flop of their parent with no logic between: such an input gets an input delay of 10% of the period instead of 40%, and such an output an output delay of 60 ps, above the worst setup of the platform's DFFHQNx1 at the slow corner (no output of the present sub-units qualifies). The constraints list these ports per unit, with the flop that faces each. `make budget-check` synthesizes the reduced parent generically in Yosys with only the sub-unit kept, and checks every listed port: an input must be driven by a flop output, and an output may drive only flop D inputs. It fails on a port that does not qualify and on a pattern that matches no port. The ``keep_hierarchy`` attributes of the lockstep copies are cleared before the parent is flattened, so that a port is followed into a kept instance to the flop or logic that drives it. ``owned`` of every ``glg_be_arb_quad``, for example, comes from the last register of the grant delay line inside the slot scheduler's ``u_main``. A copy of the design with a gate between that register and ``local_grant`` fails on ``owned`` in all eight quadrants, as it must. Every listed port passes the check on this release's RTL: ``glg_mshr`` (16 ports, checked in ``glg_cache`` of one slice), ``glg_cache_ratio`` (2, in ``glg_partition``), ``glg_dram_queue`` (11, in ``glg_dram_sched``), and in ``glg_mss`` ``glg_axi_port`` (11), ``glg_xbar_req_part`` (5), ``glg_regs_part`` (2), ``glg_be_arb_quad`` (11), ``glg_xbar_rsv_req`` (8), ``glg_xbar_rsv_ret`` (1), the read network of ``glg_xbar_rsp`` (3), ``glg_port_rsv`` (11), ``glg_port_wr`` (5), ``glg_port_rd`` (6) and the ratio and configuration inputs of ``glg_cache`` (2). The check runs on the reduced build, outside CI, and must be run again when the parent-side logic of a listed port changes. The last `make budget-check` of the twelve other units took 15 minutes, one unit at a time, and ``glg_cache`` and ``glg_cache_ratio`` were checked on the present RTL in 1.3 minutes and 20 seconds. After the later changes to the cache, the quadrant arbiter, the port and the crossbar's request buffers, ``glg_mshr``, ``glg_be_arb_quad``, ``glg_axi_port``, ``glg_xbar_req_part``, ``glg_port_wr`` and ``glg_port_rd`` were checked again, and every listed port passes.

Timed alone after the flow's synthesis step at the reduced size (the first step of ``make pnr-<unit>``, with ``syn/timing.tcl``), at WC before placement:

| sub-unit | cells | worst slack | worst path |
|---|---|---|---|
| ``glg_mshr`` | 28,190 | +200.5 ps | ``cmd_idx`` to ``free_idx`` +238.1 ps (-570.9 ps with the 40% budget) |
| ``glg_xbar_req_part`` | 14,766 | +214.8 ps | ``out_ready`` to ``head_pop``, six lanes a partition and 3,834 pins (11,472 cells and -68.6 ps on ``head_lane`` to ``head_pop`` in release 1.1, before its heads came from registers) |
| ``glg_regs_part`` | 20,503 | +215.1 ps | ``apply`` to ``split_deferred`` |
| ``glg_be_arb_quad`` | 22,503 | +253.6 ps | ``cache_valid`` to ``cache_ready`` of a slice, with the cache heads of both slices and 2,474 pins (18,239 cells and +398.1 ps in release 1.2) |
| ``glg_xbar_rsv_req`` (partition 0) | 4,078 | +1,308.6 ps | ``rd_port`` to ``lane_req`` (a constant of each port in ``glg_mss``); flop to ``lane_req`` +1,342.4 ps |
| ``glg_xbar_rsv_ret`` | 9,355 | +1,342.4 ps | flop to ``port_rsp``; ``ret_rsp`` to the first return stage +1,429.6 ps |
| ``glg_xbar_rsp`` (read network) | 22,974 | +271.0 ps | ``src_valid`` to ``src_ready``, with 24 sources and 4,400 pins (17,733 cells in release 1.2) |
| ``glg_dram_queue`` | 44,550 | +234.1 ps | ``open`` to ``col_tag``, with the bank masks from flops and the reset cells (-497.1 ps on ``bank_col_ok`` to ``col_tag`` while the masks were formed by logic) |
| ``glg_port_rsv`` | 30,003 | +177.6 ps | ``enable`` to ``rd_sector_take``; ``arready`` +361.2 ps, and no AR input reaches an output |
| ``glg_port_wr`` | 22,926 | +64.3 ps | ``w_valid`` to ``evt_decerr``; ``w_full_sector`` to ``w_ready`` +203.0 ps |

The following was not measured in this release:

| item | reason |
|---|---|
| ``glg_mss`` and ``glg_partition`` as a whole | Not synthesized. Their own logic is wiring and input flops, besides the ratio controller of each partition, which is synthesized alone. Paths between units are covered only by the port delays of the constraints. |

## Gate-level checks

`make netlist` synthesizes the reduced ``glg_mss`` in one hierarchical run with ABC's area script, because the netlist serves only simulation. Built from the present RTL with the reset cells (see Synthesis), it has 2,251,252 cells and 280,732 flops besides 460 RAM macros, and its synthesis took 53.9 minutes and 4.65 GB on a host shared with a layout. ``glg_mss`` keeps 33 units below it: the four ports, the registers, six networks of the crossbar (the request lanes, the read and write response networks, the reserved lanes of each partition and the reserved return pipes), and in each partition the banks, the cache and DRAM scheduler of each slice, the ratio controller, the slot scheduler and the four quadrant arbiters. ``glg_partition`` and ``glg_be_arb`` are not kept, because the gates of the lockstep copies, kept as instances of their own, do not count towards the size at which the flow keeps a module.

Neither simulator holds this netlist in one process on the shared host. Icarus needs about 5 KB of memory a cell to compile it, and Verilator about 7 KB a cell followed by many minutes of C++ compilation per 100,000 cells. The checks therefore simulate it in parts. `syn/gate_netlist.py` puts each standard cell's liberty function in its place: a combinational cell becomes one continuous assignment, and a flop becomes a `reg` with an `always` block and no initial value, so that every flop starts at x. `dv/gate/cosim.py` then makes each unit below ``glg_mss`` an Icarus simulation of its own. The top module stays with the testbench, and a stub stands in for each unit. The stub sends its unit the unit's inputs whenever they change, and every rising clock edge, through a pair of named pipes, and drives the outputs that the unit returns. Values cross as 0, 1, x and z. The reset check runs the testbench and top module in Icarus, and the top-level test runs them in Verilator.

The reset checks start every flop at x. The top-level tests start every flop at a random value from a fixed seed, as a chip powers up, where the RTL tests start from the zeros that Verilator gives. `cosim.py` gives each unit an initial block that loads its flops from the seed in plusarg ``glg_flop_init`` and does nothing without it (``GATE_FLOP_INIT`` in the Makefile). RAM macro contents start at x in both. ABC can map the load of a constant into a flop so that the old value meets its own inverse (q & ~q), a term that is 0 in the hardware for either old value and stays x in simulation. Bit 0 of the sequencer index of ``glg_mshr`` is mapped so when an entry is picked, and the index is reset for that reason. Without the reset, an x that reached the index in the first cycle, before reset, survived every later pick, the target read enable went x, and within a few cycles so did the slice's response valids, which reach the two-state testbench as 0, so the first cache miss hung.

`dv/top` runs its tests at gate level with ``GLG_NETLIST=1``. The lookup monitor and the walk steps and hand-over edges of the pin watch, which follow signals inside the units, are left out, and a test that asks for them fails. Every check at the ports stays as in RTL: responses against the reference model, DRAM column commands per sector against the model's fetches and write-backs, DRAM contents and timing, registers and interrupts. No lookup joined a non-allocating miss entry in the RTL runs of the cache tests below, so their DRAM command counts are compared exactly as with the monitor. `dv/top_rsv` reads nothing inside the design in the tests below and runs unchanged. Both suites share one build of the testbench.

| target | what it checks | result | run time | peak memory |
|---|---|---|---|---|
| ``make netlist-reset`` | ``dv/gate/tb_gate_reset.sv``: 16 reset cycles from x with the inputs idle, then 200 cycles, and every handshake, APB and interrupt output, ``safety_alarm`` and every bit of the DRAM interface outputs of all four channels (command valids and fields, write data, mask and poison) checked for x at each falling edge from the last reset cycle on | passes on the netlist of the present RTL: every checked output known from the last reset cycle through 200 cycles | 0.5 minutes to simulate after 4.5 minutes to compile the 33 units two at a time on a host shared with a CI run (largest 0.86 GB) | 4.89 GB, every unit and the root together |
| ``make netlist-test`` | the first ten top-level tests below, each checked at the ports as in RTL, with the bench's no-alarm assertion compiled in, on the netlist of the present RTL (33 units) | all ten pass on the netlist of the present RTL, started from random flop values, and so does ``latency_under_load``. Started from x (``make netlist-test GATE_FLOP_INIT=``, 20 minutes) all ten pass too | 20 minutes for the ten tests with the testbench build, after the units are compiled | 4.91 GB |
| ``make netlist-reset-fault`` | the reset check on a copy in which the flop behind ``pready`` in ``glg_regs`` keeps its value through reset; it passes only if the check fails on ``pready`` | the check fails as it must, on ``pready`` at x in the last reset cycle, on the netlist of the present RTL | 1 minute with the units built, the reset check included | 4.89 GB |
| ``make netlist-split-check`` | the split simulation against one Icarus process of the same netlist, on the full-size ``glg_axi_port`` of ``make synth-unit-axi_port`` split into its eight kept submodules, over 400 cycles of random inputs with x inputs before reset | every output bit equal in every cycle, x included (686,000 bits, 128,934 of them x or z), and with Verilator in place of Icarus as the root, equal wherever the single process is known (557,066 bits) | 2.0 minutes | 0.74 GB |

The tests of `make netlist-test` are the following. Run times are those of each test's simulation with the units and the testbench built. ``latency_under_load`` runs for about 15 minutes, so it is left out of the default list and runs with ``make netlist-test NETLIST_TESTS= NETLIST_RSV_TESTS=latency_under_load``.

| test | suite | what it exercises | cycles | run time |
|---|---|---|---|---|
| ``smoke_scratchpad`` | ``dv/top`` | single-sector writes and reads in the scratchpad of both partitions | 840 | 0.8 minutes |
| ``reset_mid_traffic`` | ``dv/top`` | reset in mid-traffic, then an access in the first cycle after it | 1,084 | 1.3 minutes |
| ``burst_crossing_partition`` | ``dv/top`` | a burst from channel 1, the second channel of partition 0, into channel 2 | 388 | 0.6 minutes |
| ``cached_burst_crossing_channel`` | ``dv/top`` | allocating and non-allocating bursts over channels 3 and 2, the two slices of partition 1, with line fills | 1,617 | 1.5 minutes |
| ``cache_fill_evict`` | ``dv/top`` | hits, sector and line misses, and LRU evictions with write-back on channel 0 | 2,562 | 2.0 minutes |
| ``dram_error_second_channel`` | ``dv/top`` | DRAM read errors on the second channel of each partition and then on the first, two channels failing in one cycle, and a hand-over that writes every dirty sector back | 3,084 | 2.4 minutes |
| ``reset_all_channels_busy`` | ``dv/top`` | reset with all four channels busy, an access to every channel in the first cycle after it, and the DRAM contents kept | 5,203 | 4.3 minutes |
| ``chunk_crossing_burst`` | ``dv/top`` | bursts of one ID from one slice of a partition into the other and on into the other partition, reads and writes, allocating and not, then a hand-over that writes every dirty sector back | 6,029 | 5.8 minutes |
| ``smoke_reserved`` | ``dv/top_rsv`` | reserved reads and writes of one port at the exact latency | 590 | 0.6 minutes |
| ``reserved_errors`` | ``dv/top_rsv`` | every disallowed reserved access answered at the exact latency | 662 | 0.7 minutes |
| ``latency_under_load`` | ``dv/top_rsv`` | exact reserved latencies in both partitions (8,000 reads at 16 cycles, 250 writes at 12) while two best-effort ports load them with scratchpad traffic and cached DRAM traffic that misses (1,762 misses in the model) | 6,013 | 13.7 minutes |

Synthesized alone at the reduced size with the settings of `make netlist` and run from x in Icarus, ``glg_slot_sched`` has its outputs and all of its 1,156 flops known after reset with the reset cells and without them (551 of the flops get a cell), so the slot index flop that needs the cells in the whole netlist does not show the fault in the unit alone.

## Known issues

| issue | reason |
|---|---|
| Timing of the full design is not signed off | `make synth` maps and times each unit alone at full size (see Synthesis), never ``glg_mss`` or ``glg_partition`` as a whole, and only before placement. At WC every unit meets the clock in its last run. The thinnest margin is that of the cache slice (+74.1 ps), on a path of 51 cells from the tag pipeline's write select to the pipeline's advance and the read enable of the tag RAM. |
| Layout covers only some units | At the reduced size ``glg_axi_port``, ``glg_xbar``, ``glg_cache``, ``glg_be_arb`` and ``glg_regs`` are each over the 40,000 cells that the layout host can route, so they are laid out as their sub-units (a sub-unit with interface ports through its flat wrapper in ``rtl/syn``), and ``make pnr`` runs the sub-units listed under Measured results. The rest has no layout and is timed only before placement by ``make synth``: the address decoders (``glg_cube_map``) and the logic around the reserved engine and the two halves in each port, the write response network and the request wrapper of the crossbar, the slice logic of ``glg_cache`` around its tag, walk and MSHR units (victim choice, quadrant queues, response queues, DRAM side and write-back buffer), the logic of ``glg_bank`` and ``glg_be_arb`` around their quadrants, the safety and top logic of ``glg_regs``, and ``glg_dram_sched`` apart from its refresh unit. ``glg_dram_queue`` (44,550 cells) is over the host's size, and meets its port budget before placement at +234.1 ps with the bank masks registered in ``glg_dram_sched``. ``glg_be_arb_quad``, ``glg_port_rsv``, ``glg_port_wr`` and ``glg_mshr`` pass with a hold margin of 40 ps, because routing used up the flow's 10 ps margin in their first runs, and ``glg_mshr`` with a setup margin of 100 ps, with which it ends at +7.1 ps at WC. |
| The netlist test runs ten top-level tests | ``make netlist-test`` runs the tests listed under Gate-level checks, ``latency_under_load`` only on request. The other tests of ``dv/top`` and ``dv/top_rsv`` read SRAM arrays, tag state, walk steps or lockstep state inside the units, which the netlist does not keep, or use the lookup monitor's trace for their own checks. ``alloc_writes_beside_reserved`` (7,905 cycles in RTL) reads nothing inside the design but was not run at gate level for lack of time. The testbench side is two-state, so an x that a unit sends to the top module arrives there as 0. Only the reset check sees x at the top-level outputs. The gate-level build of ``tb_glg`` keeps its assertions, so a ``safety_alarm`` raised at 1 fails the test. |
| DRAM random sector reads reach 47.2% (set A) and 30.8% (set B) of the bus at the scheduler, and 47.0% and 30.8% at the block's ports, below the 50% target | Both realistic LPDDR5 timing sets cap random reads below 50% (49.0% and 31.2%: four activates per tFAW, and per-bank refresh takes activate slots). The two tests stay in the suite, marked expected to fail. |
| Chirp-major 4 x 4 x 4 and channel-major 8 x 2 x 4 DRAM cube sweeps reach 80.8% and 79.7% in set B at the worst of ten placements | When two cubes share banks at different rows, every four-sector visit needs its own activate and too few banks are queued. Two attempts at the bank mapping did not raise the worst placements (one lowered set A below 85%). The two tests are marked expected to fail. |
| Reserved read ARs that do not continue the previous burst wait up to five cycles, and back-to-back single-beat reserved reads run at one every two cycles | The address of a jump is only seen at its AR, and its first sector takes five cycles to decode, so a sweep that jumps after bursts of fewer than six beats leaves gaps (0.768 to 0.818 sectors a cycle with random jumps among bursts of 1 to 8 beats, ``make -C dv/rsv`` test_jump_burst_waits). The test of whether an AR continues the previous burst is registered, so that ARREADY comes from flops, and a continuing AR is accepted from the cycle after it is first valid. Continuing bursts of two or more beats run at one sector a cycle, but back-to-back single-beat reads run at one every two cycles (0.505, ``make -C dv/rsv`` test_continuing_burst_rates), below the port's budget of one sector a cycle each way. Single-beat writes keep one beat a cycle. |
| Hand-overs wait for every sector bound before the frame start | The drain counts DRAM-space sectors too, and a burst left open for more than one frame period delays every hand-over until it completes. This costs hand-over time only. |
| Top-level seeds fix the requests of each stream, not their cycles | Stimulus, backpressure and pacing draw from generators of their own, seeded from the test's seed, but a stream that waits for its completions still issues at cycles set by the design. ``scrub_under_traffic`` runs as many rounds of traffic as the scrub needs to fire, and in the random tests a compare-and-swap operand copied from the last read value depends on the order in which racing atomics landed. |
| An AR held back at 31 open read bursts is accepted within a window | The specification gives the handshake of such an AR only between the continuing and the non-continuing rule, not as one cycle. It arises only while RREADY is held low. The latency counted from the handshake is exact. |
| Three ``dv/rsv`` tests run without the AR rule | ``test_single_beat_runs_random``, ``test_random_long`` and ``test_enable_and_reset`` drop the reserved engine's enable input, which the specification does not describe, so their AR handshake cycles are not checked. Every other reserved test, in ``dv/rsv`` and ``dv/top_rsv``, checks every AR handshake at one cycle. |
| State behind valid flags is not reset | Some pipeline and sequencer fields are left without reset where a reset valid flag qualifies them: in ``glg_mshr`` (the sequencer fields other than its index, and the execute stage), ``glg_tag`` (walk flags of the read and compare stages), ``glg_bank_quad`` (RMW context), ``glg_port_burst``, ``glg_port_order``, ``glg_dram_queue``, ``glg_rsv_agu`` and ``glg_rsv_wr_front``. The DRAM interface outputs are reset and held at zero while their valid is low. ``make netlist-reset`` checks every bit of them and every handshake, APB and interrupt output, but not the AXI response fields (BID, BRESP, BUSER, RID, RDATA, RRESP, RLAST, RUSER) or PRDATA. |
| The lockstep checks cover a single fault at a time | A fault that changes two select lines of the table read at once can select an entry whose check bit matches, and is not caught (specification). A fault that hits the main copy and its pipes identically in two cycles two apart is not caught either. Storage (queues, the data array, the tag array) is outside the lockstep, as specified. |
| The OWNER self-test is checked from its report | The cycle of the next access of a quadrant is not visible at the block's ports, so the top-level self-test takes x from the report and checks every later cycle against the model. The unit and top-level ownership tests with forced grant bits check x exactly. |
| A reserved R beat can be late after a forced grant window bit | In the top-level test that sets one bit of a port's booking window, the ownership error is reported at the specified cycle, and one R beat of the burst arrives 8 cycles late. The specification gives no latency under a faulty booking. |
| Unit benches that drive the lockstep flags on purpose turn the no-error assertions off | ``dv/regs`` and ``dv/route/xbar`` run with ``+glg_faults``, because their tests drive or check the flags cycle by cycle. ``dv/bank`` runs its ordinary tests with ``+glg_free_grants``, which turns off only the ownership assertion, because its bench drives reserved accesses and grants independently. The self-test tests of ``dv/route/slot_sched`` and ``dv/bank`` share their simulation with fault tests and keep the plusarg too. Every no-error assertion is on in the top-level suites, self-test runs included, apart from the runs that upset a flop or force a signal. Each checker excuses only the report that a self-test request injects. ``lockstep_fault_beside_self_test`` shows that the SCHED, ARB, XRRSP and OWNER exclusions are no wider than that, and no test shows it for XREQ, XWRSP and PARITY. An OWNER report does not name its quadrant, so the register checker excuses one OWNER report per pending OWNER test of a partition, and the bank checker checks each quadrant exactly. |
| The reorder buffer's wait for the next slot of a burst on R is not reached | A burst that is still taking reorder slots starts on R only once no older burst waits, and its slots are allocated at most two sectors ahead of the partition's acceptance, so the R walk does not catch up with the allocation of a burst in any test, 64-sector and longer bursts included, and it may be unreachable. The branch is kept, and the checker has no cover point for it. |
| A reserved read error event carries its sector's address | A port logs its error events with the beat address. A reserved read event is logged with the address of its sector, as the specification states, which differs from the beat address only for a narrow beat. |
| The read half of a port keeps a second copy of the reorder buffer's per-slot sector state | ``glg_port_rd`` holds its own compressed and half flags for each reorder slot (``slot_comp``, ``slot_half``) to decide which beats of a sector response are reported as SLVERR events, and ``glg_port_rob`` holds the same flags and decides the SLVERR of each beat again when it leaves on R. The two decisions agree in every test, but the copy costs 128 flops and could drift from the reorder buffer's in a later change. One decision in the reorder buffer, with the event flags as its outputs, would need ``glg_port_rd`` laid out again. |
| Four tiled read streams on one channel reach 68.2% of its bus in set A at the worst placement at the block's ports, and 131 of 325 placements miss 85% | With 8 or 9 sectors outstanding per port (``make -C dv/top tiled-sweep``), a port has 8 to 24 sectors in flight over a round trip of about 45 cycles. Each stream reads one bank group for the 64 sectors of a tile, and while the tiles of three streams lie in one group, that group takes a column every other cycle (``t_ccd_l``) and the fourth port cannot fill the cycles between. The read-queue share lifts 53 of these placements above 85% and lowers 34 below it, and the worst placement is 72.1% without it. A cap on the queued reads of each bank group, a share that counts only reads waiting on another row, no share, a bank hash that also folds the bank-in-group bits into the group, a column pick that prefers the bank each group served last, and an activate of the next tile's row ahead of a stream read in order were each measured on 50 placements per set, and none raised the mean or the worst placement. In the tests whose limits are drawn from 8 to 24, one placement of 36 misses (``tiled_streams_sweep_a``, 84.4%). ``tiled_streams_sweep_a``, ``tiled_streams_bank_conflict_9`` (81.9%), ``tiled_streams_limit_9`` and the sweep's tests are marked expected to fail. |
| Four tiled read streams on one channel reach 71.1% of its bus in set B at the worst placement at the block's ports, and 224 of 323 placements miss 85% | For the reasons of the row above, with 8 or 9 sectors outstanding per port. The share lifts 36 of these placements above 85% and lowers 34 below it, and the worst placement is 68.0% without it. In the tests whose limits are drawn from 8 to 24, one placement of 36 misses (``tiled_streams_set_b``, 83.0%). ``tiled_streams_set_b``, ``tiled_streams_bank_conflict_9`` (74.9%), ``tiled_streams_limit_9`` and the sweep's tests are marked expected to fail. |
| Proof depth | The Murphi message model covers runs of three requests with one slice, and with two slices sharing a quadrant. Two slices with partial writes and atomics finish in 15 to 18 minutes (36,431,031 states), past the five-minute limit, so ``make model`` runs two slices with reads and full writes only, and ``make model-long`` runs every kind of request. No run has four requests, and the two-slice runs have one sector per line, one miss entry and one entry in each DRAM queue per slice, as ``doc/protocol.rst`` states. The MSHR proof is made on two slices of four entries each (32 entries did not converge), and the per-ID order proof on four. The lockstep proofs are made on the reduced build, the slot scheduler pair at depth 8 and ``glg_be_arb_quad`` of one quadrant, with its queues, at depth 8 (proved at step 4). The SVA twins check the full sizes in every simulation. |
| The split check is of release 1.2's netlist | ``make netlist-split-check`` compares the split simulation with one Icarus process on the full-size ``glg_axi_port`` of release 1.2 and was not run again, because it needs the full-size port synthesized by ``make synth-unit-axi_port``. The splitting and the stubs are unchanged since, and ``make netlist``, ``make netlist-reset``, ``make netlist-reset-fault`` and ``make netlist-test`` ran on this release's RTL. |
| The cross-slice cache rules were model-checked after their RTL was written | The hand-over and ratio rules across the two slices were checked against the two-slice Murphi message model once it ran, after their RTL was written. The design review lists what the model found (W28, W29). |
| Some event orders of the error log are not tested at the top level | ``dram_error_second_channel`` checks channel events against each other, but a port event and a channel event in one cycle, where the port wins the log, could not be lined up at the block's ports. ``dv/regs`` checks that order at the unit. |
| The mutant table was committed after its first runs | Its first 30 rows were drawn and run before they reached the repository. The cache rows (m031 to m037), m038, the compressed rows (m043 to m051), the lockstep rows (m052 to m059), the rows of the two channels (m060 to m067) and the rows of the top wiring (m068 to m075) were committed before their runs. The lockstep primitives (``glg_lockstep_pipe``, ``glg_lockstep_cmp``) fall under the draw script's exclusion of shared primitives, so no mutant is drawn in the comparator itself. In ``glg_mss`` and ``glg_partition`` the draw script takes only the slice and channel links (lines in a generate loop over the slices, and lines naming a signal with a slice or channel dimension), so their other wiring (ports, crossbar, quadrant lanes, registers) has no row. |
