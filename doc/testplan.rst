Test plan
=========

The block is verified against one transaction-level reference model (``dv/model/glg_model``), written from the interface specification without reference to the RTL. The model holds the contents of every window (SRAM per partition by row and quadrant, DRAM space per channel by sector, each with a poison flag per 32-bit granule), the address decode of every window, atomics, poison and error responses, and the slot schedule with the reserved booking algorithm. The tag-exact cache model is not built yet, so DRAM-space contents are modelled without cache state.

The top-level testbench (``dv/top``) wraps ``glg_mss`` in ``tb_glg``, which splits the per-port AXI arrays into named signals and connects one DRAM device model per channel. Every port is driven through cocotbext-axi channel sources and sinks with random valid gaps and random RREADY and BREADY backpressure on fixed seeds. Each port checks per-ID order, RLAST, burst interleaving and every beat's response and data against the model, and a watchdog fails a test that completes nothing for 4,000 cycles. Each test runs in its own simulator process with assertions on. ``make -C dv/top`` runs the reduced build and ``make -C dv/top BUILD_KIND=full`` the full build.

Tests that race writes from several ports on one address check the outcome against every serialization that keeps each port's issue order, as the ordering rules allow. Other random traffic gives each port its own addresses.

Model analyses
--------------

.. list-table::
   :header-rows: 1

   * - analysis
     - checks
     - status
   * - ``dv/analysis/booking_lag.py``
     - Worst booking lag of four reserved ports, each owning one rotating slot, sweeping every block that fits the scratchpad in every order and start phase (VN 1 to 256, CN 1 to 512, RN 4 to 256). Fails when a lag reaches the 9-cycle window.
     - fails with the specified skew (lag 10 at VN = 2, channel-major), passes with the range bits swapped (worst lag 8)

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - feature or review finding
     - checks
   * - ``smoke_scratchpad``
     - scratchpad decode and data path
     - single-sector writes and reads in every partition
   * - ``bursts_every_type``
     - burst split, narrow and unaligned transfers, per-ID order
     - random INCR, WRAP and FIXED bursts of every size, lengths 1 to 256, any alignment, several IDs per port, under backpressure
   * - ``decode_errors``
     - address map, DECERR, error status and counters
     - every DECERR kind (above DRAM linear, gap below the scratchpad, partition past the build, past the split, cube order 3, cube bits above the fields, coordinate past the cube) and a burst whose last beats are DECERR
   * - ``register_reset_values``
     - registers
     - reset values of global and partition registers, RO writes and unmapped addresses rejected, PSTRB, an illegal SPLIT rejected
   * - ``atomics_contention``
     - atomics, arrival order, none lost
     - every opcode at 32 and 64 bits from every port on one word; the old values and the final value must fit one serialization; malformed atomics get SLVERR
   * - ``rmw_ordering``
     - R1 (RMW overtaken by later requests)
     - same-ID partial write then full write to one sector, atomic then store, and every port writing its own bytes of one row
   * - ``reset_mid_traffic``
     - reset, zero-fill, R14
     - reset under traffic, an access presented in the first cycle after reset, no error logged by the zero-fill, SRAM reads zero
   * - ``four_quadrant_throughput``
     - partition bandwidth target
     - four best-effort ports on four quadrants of one partition; fails below 3.9 sectors a cycle over 200 cycles
   * - ``burst_crossing_partition``
     - burst crossing a partition boundary
     - an INCR burst over a 2 KiB DRAM chunk boundary (two channels), with the DRAM model's timing checks
   * - ``ecc_injection``
     - SECDED, poison, R10 (scratchpad part)
     - single- and double-bit errors flipped in the SRAM array, poison kept through an RMW, SLVERR for a partial write and an atomic to a poisoned granule, a full-granule write clearing it, ECC counters

Not built
---------

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - reserved exact latency under best-effort load
     - reserved read first beat at t + 16 and write response at t + 12, predicted by the model's booking
   * - four-port reserved sweeps in every order
     - zero conflict cycles target, R6, R7
   * - one port reading and writing one partition with one and two slots
     - R8
   * - cache tests (fills, evictions, write-back, MSHR merging, hand-over walks)
     - R2, R3, R4, R13, tag-exact cache model
   * - frame start during a shadow update
     - R16
   * - full-build run
     - ``BUILD_KIND=full``
