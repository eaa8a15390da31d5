Test plan
=========

The block is verified against one transaction-level reference model (``dv/model/glg_model``), written from the interface specification without reference to the RTL. The model holds the value a read of every window returns (SRAM per partition by row and quadrant, DRAM space per channel by sector, each with a poison flag per 32-bit granule), the address decode of every window, atomics, poison and error responses, and the slot schedule with the reserved booking algorithm. For DRAM space it also keeps the tags of every partition's cache and the contents the DRAM device should hold.

The cache model is tag-exact for CPU-class requesters. It is fed in lookup order, which the testbench knows only while one port issues one transaction at a time, so the cache tests are sequential. It follows the lookup rules of the interface specification and of the protocol models: a hit, a sector miss of a resident line (fetching that sector into the line's way), a line miss that evicts the true-LRU way of the class and writes back the victim's dirty sectors, and non-allocating accesses that go straight to DRAM. A full-sector write that misses still fetches its sector. Accelerator-class allocation (tree PLRU) is not modelled.

The top-level testbench (``dv/top``) wraps ``glg_mss`` in ``tb_glg``, which splits the per-port AXI arrays into named signals and connects one DRAM device model per channel with the reset timing set (set A). Every port is driven through cocotbext-axi channel sources and sinks, with random valid gaps and random RREADY and BREADY backpressure on fixed seeds where the test allows. Each port checks per-ID order, RLAST, burst interleaving and every beat's response and data against the model, and a watchdog fails a test that completes nothing for 4,000 cycles. A DRAM monitor decodes every column command at the channel pins into a channel-local sector. The DRAM-space tests compare, per sector, the DRAM reads and writes with the model's fetches and write-backs, and every sector the model knows with the DRAM device contents read through its backdoor. A queued write can absorb a later write to its sector and answer a later read of it, so for such sectors fewer commands than predicted are accepted. Each test runs in its own simulator process with assertions on.

``make -C dv/top`` runs the reduced-build suite and fails if any test fails. ``make -C dv/top full`` runs the smoke test on the full build. Setting ``RTL_ROOT`` builds from a copy of the tree.

Tests that race writes from several ports on one address check the outcome against every serialization that keeps each port's issue order, as the ordering rules allow. A read that follows a write of the same sector on one port waits for the write's B response. Other random traffic gives each port its own addresses.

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
     - single- and double-bit errors flipped in the SRAM array, poison kept through an RMW, SLVERR for a partial write and an atomic to a poisoned granule, a full-granule write clearing it, ECC counters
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
   * - ``cache_poison_writeback``
     - poison carried on write-back, R10
     - a double-bit error flipped into a dirty cached sector, the sector read poisoned, evicted with the DRAM poison flag and reloaded poisoned as a whole
     - passes
   * - ``handover_drain_seed1`` to ``handover_drain_seed3``
     - W8, split change with dirty lines and misses in flight, class change walk
     - a 16-beat scratchpad write burst whose data comes 300 cycles late and scratchpad reads, all bound before a frame start that shrinks the split from 8 to 4 ways and moves way 11 to the accelerator class, with hits on dirty lines of the walked way and misses in flight; later fills go into the joining ways; every response, and the DRAM contents after a final walk of every way, against the model; three seeds with random backpressure
     - passes

Reserved-class tests
--------------------

``make -C dv/top_rsv`` runs the reduced-build reserved suite, and ``make -C dv/top_rsv full`` the full-build latency target. The reserved timing model (``rsv_timing.py``) predicts the cycle of every handshake, R beat and B response, and every conflict, late and no-grant count. Every test passed in the last run.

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
     - one port with two rotating slots issues back-to-back single-beat reads of consecutive sectors and single-beat writes; one AR and one W handshake a cycle, each in the first cycle the model's slot schedule allows, R exactly 16 and B exactly 12 cycles later, zero conflicts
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
   * - ``latency_under_full_load`` (full build)
     - the exact-latency target
     - 100,000 reserved sectors exact with eight best-effort ports loading scratchpad and cached DRAM space, refresh running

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
     - DRAM unit testbench, 8 x 2 x 4 tiles
     - passes at unit level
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
     - ``handover_drain_seed1`` to ``handover_drain_seed3``, ``rsv_drain_across_shrink`` in ``dv/top_rsv``
     - passes
   * - R14 zero-fill after reset
     - ``reset_mid_traffic``
     - passes
   * - R15 reset in mid-traffic and the DRAM
     - ``reset_mid_traffic`` (scratchpad traffic; the DRAM model checks the first commands after reset)
     - passes, DRAM traffic at reset not built
   * - R16 half-written shadow set
     - ``test_frame_mid_update`` in ``dv/regs``
     - passes

Not built at the top level
--------------------------

These are covered by unit testbenches (``dv/cache``, ``dv/regs``) but have no top-level test yet.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - MSHR merging at the top level (atomic miss then same-ID store, read miss then write from another port)
     - R2, arrival order of targets
   * - split growth with best-effort misses in flight
     - hand-over walk
   * - fixed-mask isolation
     - one CPU port's fills and evictions with and without accelerator traffic
   * - accelerator-class allocation
     - tree PLRU, which the top-level model does not hold
   * - frame start during a shadow update
     - R16
