Formal proofs
=============

Properties that simulation reaches only by chance are proved with SymbiYosys on the reduced build: slot exclusivity, reserved booking, per-ID response order, single MSHR allocation per line and the agreement of a lockstepped slot scheduler and of a lockstepped quadrant arbiter with their copies. Each proof runs on a harness module in ``dv/formal`` that instantiates the unit, drives every input it does not constrain freely, and states the property as immediate assertions. A reference for the property (a grant history, a table of entries in use with their age, or a tagged transaction) is kept in the harness and written from this specification, not from the RTL. Every proved property also has a concurrent SVA twin in a bound checker, so it is checked in every simulation.

``make formal`` runs the proof and the cover task of every ``.sby`` file. A proof that fails, is undecided (k-induction that neither passes nor finds a counterexample), times out after 150 seconds or does not elaborate fails the target, and so does a cover statement that is never reached. The cover statements show that the constrained inputs still reach the interesting cases, such as a best-effort command beside a reserved access, or a read and a write released on one bank cycle.

Properties
----------

.. list-table::
   :header-rows: 1

   * - job
     - units
     - property
     - SVA twin
   * - ``slot_excl``
     - ``glg_slot_sched`` and ``glg_be_arb``, one partition
     - No best-effort bank command is issued for a bank cycle whose quadrant has a reserved owner in the broadcast grant, and none in the same cycle as a reserved access to its quadrant.
     - ``owned_cycle_free`` (``glg_be_arb_chk``), ``a_local_is_delayed_grant`` (``glg_slot_sched_chk``), ``reserved_exclusive`` (``glg_bank_chk``)
   * - ``rsv_book``
     - ``glg_rsv_book``, port 3
     - A reserved sector is released only on a bank cycle that the grant seen by the port gave to that port in that partition and quadrant. A read and a write are never released for one bank cycle, partition and quadrant. Every performed sector is released exactly once, 1 to 9 cycles after its booking (bank cycle t + 3 to t + 11), with the partition, quadrant, row and write data it was booked with. A refused sector is never answered OKAY.
     - ``a_rd_granted``, ``a_wr_granted``, ``a_rd_wr_apart``, ``a_rd_book_once``, ``a_wr_book_once``, ``a_rd_released``, ``a_wr_released`` (``glg_port_rsv_chk``)
   * - ``port_order``
     - ``glg_port_order``, 4 entries
     - An entry is selected only while allocated and only when no older entry of its ID is outstanding, with the ID it was allocated with. No entry is allocated twice, ``alloc_ready`` is high exactly while an entry is free, and a selectable entry is passed by fewer than 4 other selections.
     - ``a_alloc_unused``, ``a_sel_in_use``, ``a_ready_when_free``, ``a_idle``, ``a_sel_oldest`` (``glg_port_order_chk``)
   * - ``mshr``
     - ``glg_mshr`` of both cache slices, 4 entries each
     - No two valid entries hold the same line. A lookup in the compare stage matches exactly when an entry holds its line, counting the entry that the write stage opens in that cycle, and the matched entry is one of them.
     - ``one_entry_per_line``, ``one_match`` (``glg_mshr_chk``)
   * - ``lockstep_sched``
     - ``glg_slot_sched`` of one partition: ``glg_slot_core`` and its delayed copy, with the pipes and the comparator
     - The comparator's mismatch flag, ``sched_error`` and ``parity_error`` never rise. The cover task frees the main copy's slot index and reaches both errors.
     - the no-error assertions of ``glg_slot_sched_chk``
   * - ``lockstep_arb``
     - ``glg_be_arb_quad`` of quadrant 0 with its lane queue, cache skid buffer and response queues: ``glg_be_arb_pick`` and its delayed copy, with the input, reset and output pipes and the comparator
     - The comparator's mismatch flag never rises. The cover task frees the copy's delayed inputs and reaches a raised flag, and reaches a bank command in the cycle after a lane request found its queue full.
     - ``lockstep_match`` (``glg_be_arb_chk``), ``arb_error_low`` (``glg_be_arb_rsv_chk``)

Results
-------

.. list-table::
   :header-rows: 1

   * - job
     - engine
     - result
     - proof run time
     - cover run time
   * - ``slot_excl``
     - smtbmc, yices
     - proved by k-induction (passes at depth 4 of 16)
     - 30 s
     - 61 s
   * - ``rsv_book``
     - smtbmc, bitwuzla
     - proved by k-induction at depth 6
     - 88 s
     - 10 to 13 s
   * - ``port_order``
     - smtbmc, yices
     - proved by k-induction at depth 8
     - 12 s
     - 2 s
   * - ``mshr``
     - smtbmc, yices
     - proved by k-induction at depth 10
     - 11 s
     - 4 s
   * - ``lockstep_sched``
     - smtbmc
     - proved by k-induction at depth 8
     - 21 s (``make formal-lockstep_sched-prove``)
     - 12 s (``make formal-lockstep_sched-cover``)
   * - ``lockstep_arb``
     - smtbmc, yices
     - proved by k-induction at depth 8 (passes at depth 4 of 8)
     - 1 s (``make formal-lockstep_arb-prove``)
     - 1 s (``make formal-lockstep_arb-cover``)

The run times are those of one ``make formal`` on the shared eight-core host at a load of about 12. The ``rsv_book`` cover time is that of four runs of ``make formal-rsv_book-cover`` on the same host at a load of 18 to 20. Every cover statement was reached.

The ``rsv_book`` cover task reaches all six of its cover statements by step 12 of its 24-step bound. Its traces are simulated by Yosys from the solver's witness files (the ``vcd_sim`` option of SymbiYosys). The solver's own VCD dump reads every signal of the harness back from the solver at every step, and took 28 of the task's 36 seconds at a load of 7. A cover statement that cannot be reached fails the task with the statement named, after about 18 seconds.

Single MSHR allocation per line holds per slice. Each slice has its own MSHR file, fed only by its own tag pipeline, and a line belongs to exactly one slice by its address (the channel of its DRAM chunk), so no line can have entries in both slices, and the two files share no logic that the property depends on. The harness holds the MSHR of each slice behind a compare stage of its own, and the SVA twins are bound to the MSHR of every slice. The MSHR proof is made with a file of four entries, set by the ``GLG_FORMAL_MSHRS`` define of the cache package. Every entry has the same logic, and the entry count only sets the width of the valid and busy vectors, the free-entry priority and the round-robin pick, so four entries hold every case the property depends on: two entries with lines, a third opened in the write stage and a full file. A lookup that finds the file full is reached at cycle 7. With 32 entries the induction step had not finished after 6 minutes at length 1, 5 minutes at length 2 and 11 minutes at length 4, and a PDR run (abc ``pdr``) had not converged after 8 minutes, when each was stopped. The 32-entry file is checked by the SVA twins in every simulation. The base case of the proof is a 10-cycle bounded check, which finds a counterexample when the write-stage entry is left out of the match.

Assumptions
-----------

Each harness constrains its inputs only as the neighbouring unit guarantees.

* ``slot_excl``: a reserved lane request arrives only for a bank cycle whose quadrant has an owner in the grant that the slot scheduler broadcast ``GRANT_LEAD - 1`` cycles earlier. This is what ``rsv_book`` proves for every port, together with the fixed delay of the reserved crossbar lanes. The slot table, its length and duration, the chirp and frame pulses, the lane traffic and every bank response are free.
* ``rsv_book``: decoded partitions lie inside the build. Grants, table sizes, port ownership and the queue heads are free. The table period multiplier is cut to a free value, so the timeout is checked for every period.
* ``port_order``: allocated IDs take one of four values. The table only compares IDs for equality, so four values give every pattern of equal and different IDs among its four entries.
* ``lockstep_sched``: every table entry carries a correct check bit, frame starts are at least four cycles apart (the specification's input rule) and no self-test is requested. The table, its length and duration, the chirp and frame pulses and the reset are free. With frame starts two cycles apart the proof fails, and with three it still passes, so the input rule has one cycle of margin.
* ``lockstep_arb``: reset in the first cycle, after which the reset is free, so the proof covers resets of any length in mid-operation. A lane request that is not taken stays valid and unchanged in the next cycle, as the crossbar's lane stage holds it (``lane_hold`` in ``glg_be_arb_chk``), and no self-test is requested. The cache requests, the grant, the hand-over ways, the scrub requests, every bank read and acknowledgement and both response readies are free. The queues ignore a push when full and a pop when empty, so free bank responses include every pattern the bank can produce. Without the read credit count in the compared vector the induction step fails, which shows that the vector holds the state the proof needs.
* ``mshr``: the harness holds the compare and write stages of the tag pipeline. A lookup opens an entry only when nothing matches and an entry is free, and joins only a matched entry that is neither full nor being applied. Fills arrive only for sectors that an entry has fetched. Lines, stalls, walk steps and all downstream ready signals are free, and the target and fill memories read as free data.

The reserved booking proof tracks one read and one write chosen by the solver, identified by a read-return slot and a write data byte that no other performed sector of the run uses, so it holds for every booking.
