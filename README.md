# Glenelg-MSS

Glenelg-MSS is the memory subsystem of a cascaded imaging-radar processor, written in SystemVerilog. Twelve 256-bit AXI4 ports reach four partitions of 2 MiB SRAM. Each partition is split at run time between radar-cube scratchpad and a 16-way sectored write-back cache over its own DRAM channel. Reserved ports read and write the scratchpad at an exact latency, set by a per-partition slot table that is re-anchored at every chirp start. The interface is specified in `doc/interface.rst`.

```
 AXI4 x12 --> glg_axi_port x12 (burst split, glg_cube_map decode, reserved booking, reorder buffer)
                 | read and write sector streams                 ^ sector responses
                 v                                               |
              glg_xbar: best-effort lanes (round-robin), reserved lanes (fixed delay),
                        response network, fixed-depth reserved return pipes
                 |                                               ^
   +-------------v---- glg_partition x4 -------------------------+----------+
   | glg_slot_sched: rotating quadrant slots, grant broadcast, free mask     |
   | glg_be_arb: lane queues, RMW write slots, busy rows, response credits   |
   | glg_bank: 4 quadrants x 4 banks x 78 bit, SECDED, RMW, scrub, zero-fill |
   | glg_aou: atomic ALU lanes in the RMW merge step                         |
   | glg_cache: glg_tag, glg_mshr, write-back buffer                         |
   | glg_dram_sched --> DRAM command and data interface (one channel)        |
   +-------------------------------------------------------------------------+
 APB4 --> glg_regs (shadow and active sets, time capture, quotas, error log, interrupts)
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, `glg_full.f` and `glg_reduced.f` (the two shipped builds), `glg_chk.f` (bound assertion checkers) |
| `doc/` | specification (`interface.rst` with `registers.rst` and `dram.rst`), design review, test plan |
| `sw/` | C register header `glg_mss_regs.h` |
| `dv/` | reference model (`dv/model`), top-level and unit testbenches, DRAM device model, mutation tables |
| `model/` | Murphi models of the partition protocol (`make model`) |
| `syn/` | synthesis and layout set-up |

## Running

The test command is `make ci` (lint, test, elab and formal), which `.ci/run` calls after installing cocotb 2.1.0 and cocotbext-axi 0.1.28. It needs Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys on the path, and took 27.5 minutes on an eight-core host.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit testbenches and the top-level suite (cocotb on Verilator, assertions on) |
| `make elab` | Yosys reads both builds and rejects latches, combinational loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of slot exclusivity, reserved booking, per-ID order and single MSHR allocation (`doc/formal.rst`) |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each run against its test on a copy, outside the per-landing CI |
| `make coverage` | line and branch coverage of every testbench, merged, outside the per-landing CI |
| `make model` | Murphi protocol models, outside CI |
| `make synth`, `make pnr` | ASAP7 synthesis of the full design and unit layouts at the reduced size, outside CI |

## Features

| area | what the RTL does |
|---|---|
| ports | AXI4 INCR, WRAP and FIXED bursts, narrow and unaligned; one read and one write sector a cycle; 64 read and 64 write sectors in flight; 64-slot reorder buffer; per-ID order with other IDs passing; DECERR decode errors in order |
| address map | DRAM linear with a 2 KiB channel hash, scratchpad by split, SRAM cube windows in three orders with the swapped-range XOR skew and a resident block per axis, DRAM cube windows in 2 KiB tiles of a programmable shape; each burst bound to the modes of its address handshake |
| reserved class | first R beat exactly 16 cycles after AR, B exactly 12 cycles after the last W; booking on the port's own rotating-slot grants in a 9-cycle window; conflicts, late and no-grant cycles counted; errors answered at the exact latency |
| slot scheduler | 64-entry tables of four rotating quadrant slots, length and duration, re-anchored 16 cycles after each chirp or frame start, tables switched at the same point, full-table flag |
| data array | four quadrants of four 64-bit banks, (39,32) Hsiao SECDED per granule, read-merge-write with busy rows and absorption of reserved writes, poison kept through RMW, scrub and DRAM, background scrub, zero-fill after reset |
| atomics | add, signed and unsigned min and max, swap, compare-and-swap at 32 and 64 bits, in scratchpad and DRAM space, in arrival order, old value on BUSER |
| cache | 16 ways of 128-byte lines in 32-byte sectors, three-stage tag pipeline at one lookup a cycle, true LRU for CPU ports and tree PLRU for accelerators within class masks, 32 miss entries of eight targets, write-back buffer, non-allocating accesses, clean-and-invalidate walk at split and class changes, miss-rate ratio controller |
| DRAM scheduler | 32-entry read and write queues, 16 banks in four groups, row-hit first with an age cap, auto-precharge when no queued request hits the row, watermark write drain, read-after-write forwarding, per-bank refresh with postponement, every timing parameter a register |
| registers | APB4 shadow and active sets armed per partition, chirp and frame time capture, per-stream byte quotas, error log with first address, hand-over status, interrupts; C header in `sw/` |

## Measured results

Each figure names the make target (and test) that measured it. Targets are the requirements' figures.

| figure | target | measured | measured by |
|---|---|---|---|
| reserved read, first beat after AR | exactly 16 cycles | exactly 16 on every read | ``make -C dv/top_rsv`` (every test), ``make -C dv/rsv`` |
| reserved write, B after last W | exactly 12 cycles | exactly 12 on every write | ``make -C dv/top_rsv`` (every test), ``make -C dv/rsv`` |
| conflict cycles, four reserved ports sweeping one partition in each order | 0 | 0 over 37 layout and order cases (1 to 256 channels, both element sizes, chirp starts at every phase) | ``make -C dv/top_rsv`` (sweep_four_ports) |
| worst booking lag over every layout, block extent and order (window 9) | below 9 | 8 | ``python3 dv/analysis/booking_lag.py`` |
| exact latency under load, full build | 100,000 requests, no variation | 100,000 sectors (50,000 reads, 50,000 writes) all exact, 0 conflicts, with eight best-effort ports loading scratchpad and cached DRAM space and refresh running | ``make -C dv/top_rsv full`` |
| DRAM bus utilization, four tiled streams, sets A and B | 85% | 98.1 to 99.6% (A), 94.8 to 98.4% (B) | ``make -C dv/dram`` (test_util_tiled_a, _b) |
| DRAM bus utilization, channel-major sweep in 8 x 2 x 4 tiles | 85% | 92.8% (A), 87.7% (B) | ``make -C dv/dram`` (test_util_channel_major_a, _b) |
| DRAM bus utilization, random sector reads | 50% | 47.2% (A), 30.8% (B), below target | ``make -C dv/dram`` (test_util_random_a, _b) |
| CPU fills and evictions with and without accelerator traffic, fixed masks | identical | identical | ``make -C dv/cache`` (test_cpu_isolation) |
| one partition, four best-effort ports on four quadrants | 4 sectors a cycle | at least 3.9 | ``make -C dv/top`` (four_quadrant_throughput) |
| one port, mixed reads and writes | 1 sector a cycle each way | 1.00 each way | ``make -C dv/port`` (test_mixed_throughput) |
| line and branch coverage of the design files, every testbench merged | 90% | 99.7% of lines, 99.1% of branches, all 14 checker cover points hit | ``make coverage`` |
| formal proofs | | three proved by k-induction, single MSHR allocation bounded to 10 cycles | ``make formal`` |
| mutants | 30, at most two waived | 28 killed, 2 waived | ``make mutants`` |
| layout of ``glg_slot_sched``, reduced build, 400 MHz | routed, no DRC, no negative slack | routed, 0 DRC, setup +937 ps and hold +30 ps (WC), setup +1,230 ps and hold +8.9 ps (BC) | ``make pnr`` |


## Known issues

| issue | reason |
|---|---|
| DRAM random sector reads reach 47.2% (set A) and 30.8% (set B) of the bus, below the 50% target | Both realistic LPDDR5 timing sets cap random reads below 50% (49.0% and 31.2%: four activates per tFAW, and per-bank refresh takes activate slots). The two tests stay in the suite, marked expected to fail. |
| Channel-major DRAM sweeps depend on the placement of the two cubes | Over ten extra placements set B measured 79.2 to 98.4%, below 85% for about half of them, when both cubes fall on the same eight banks. The suite's own placements pass. |
| Reserved accesses to rows of ways in hand-over are performed, not answered SLVERR | Their response time is fixed, so the partition cannot refuse them. Best-effort accesses to such rows get SLVERR. |
| The drain before ways join the cache covers only the partition's lane queues | Requests still in the crossbar at the frame start, and bursts decoded afterwards with the old modes, are not waited for. |
| A non-allocating partial write to a poisoned DRAM sector clears the sector's poison | DRAM poison is one flag per sector and the scheduler does not read before a masked write, so the unwritten bytes lose their poison. |
| ECC error counts can be one low | Each quadrant holds one pending event, and a second event before the first is reported is merged into it. |
| An atomic can starve | A reserved port that rewrites the atomic's operand granules right before every free bank cycle keeps it from writing. |
| Reserved bursts shorter than six beats leave gaps | The decode after the AR handshake takes four cycles, so back-to-back short bursts do not run at one sector a cycle. |
| ``random_deferred_split_1`` fails | After a frame start during a hand-over, the lane monitor of the random tests predicts six write-backs of partition 1 that the DRAM pins never show. Seeds 2 and 3 pass, and the cause is not yet found. |
| Proof depth | The Murphi message model covers runs of three requests. The single-MSHR-allocation proof is bounded to 10 cycles from reset, and the per-ID order proof is at four entries. |
| Timing of the full design is not signed off | ``make synth`` on the full build did not finish within the session. Pre-placement timing of the reduced build met 400 MHz in every unit, but that run was made before the cache landed. |
| Layout covers ``glg_slot_sched`` only | ``glg_bank`` alone is about 60,000 cells and the reduced ``glg_mss`` about 93,000, so layout runs unit by unit at the reduced size, and only the slot scheduler finished. |
| The mutant table was committed after its first runs | It was drawn and run before it reached the repository. Its rows and old texts are unchanged since the draw, and the cache has no rows yet. |
| The CI run takes longer than the ten-minute aim | Every testbench builds its own Verilator model, and the two top-level suites each take several minutes to build. |
| The last coverage figures predate one exclusion and three report changes | Those were checked by rerunning the report step on the same merged data, not the whole target. Line coverage counts only procedural statements, so it overstates how much logic is exercised. |
| Mutants and coverage are not in the per-landing CI | Their run time (about 18 minutes for the mutants on two jobs) would push the landing check past half an hour. The mutants were last run in full during this release, with 28 killed and 2 waived. |
