Partition protocol models
=========================

The ordering and replay rules of a partition's cache side (tag lookup, MSHR entries and their targets, the write-back buffer, the DRAM read and write queues, atomics and the clean-and-invalidate walk) are checked with two Murphi models before their RTL is written. ``model/partition_msgs.m`` follows the messages between these units, for both cache slices of a partition and the hand-over that spans them, at the smallest size where requests collide. ``model/tag_pipe.m`` follows the tag pipeline of one slice cycle by cycle with all of its tables. Both are checked exhaustively with rumur (Debian package ``rumur``), and the rules below are the result. The RTL of ``glg_tag``, ``glg_mshr`` and the cache side of ``glg_aou``, and the tag-exact cache model of the testbench, follow them.

``make -f model/model.mk model`` generates, compiles and runs the verifiers in ``build/model`` and fails if any finds an error, deadlock or liveness violation, or runs past five minutes. The message model is run three times from the same file, with constants that the makefile sets: as two slices with reads and full writes (``partition_msgs``), as one slice at larger sizes (``partition_msgs_one``) and as two slices with every kind of request (``partition_msgs_ops``). The last one runs for about 20 minutes, so ``make model`` leaves it out, and ``make -f model/model.mk model-long`` runs it with a limit of 40 minutes. ``make -f model/model.mk model-variants`` turns on, one at a time, the alternative rules that the models rejected, and fails if any of them passes. The models run outside CI.

Message model
-------------

The model holds the two cache slices of a partition, each with one set, its own tags, miss entries, write-back buffer and DRAM channel, over ways and a quadrant that both share. The two-slice runs check the rules between the slices, and ``partition_msgs_ops`` checks them with partial writes and atomics in either slice. The one-slice run has the sizes that reach the orders within a slice. Two slices at those sizes do not finish within five minutes, as the limits below show.

.. list-table::
   :header-rows: 1

   * - item
     - ``partition_msgs``
     - ``partition_msgs_ops``
     - ``partition_msgs_one``
   * - slices
     - 2
     - 2
     - 1
   * - lines mapping to the set of a slice
     - 2
     - 2
     - 3
   * - ways, shared by the slices
     - 2
     - 2
     - 2
   * - sectors per line (one quadrant each)
     - 1
     - 1
     - 2
   * - data of a sector
     - two 1-bit granules
     - two 1-bit granules
     - two 1-bit granules
   * - MSHR entries, targets per entry, per slice
     - 1, 2
     - 1, 2
     - 2, 2
   * - write-back entries per slice
     - 1
     - 1
     - 1
   * - DRAM read queue, write queue, per slice
     - 1, 1
     - 1, 1
     - 2, 2
   * - quadrant queue depth per slice
     - 2
     - 2
     - 2
   * - kinds of request
     - reads and full writes
     - all four
     - all four
   * - requests in one run
     - 3
     - 3
     - 3
   * - mode changes in one run
     - 2, of any owner
     - 2, of any owner
     - 1, a way to the scratchpad

A request is a read, a full-sector write, a write of one granule (a partial write) or an atomic add to the other granule, each allocating or non-allocating, to any sector of any line of either slice. ``partition_msgs`` leaves out partial writes and atomics, which ``partition_msgs_ops`` adds at the same sizes. A request enters the tag-pipeline register of its slice and is looked up there. A lookup that lacks a resource holds the register, and every later request of that slice waits behind it. The write data is chosen at the lookup as the inverse of the current value of the granules written, so every lost or misplaced write changes a value that a later access sees. Each slice's DRAM channel may issue its queued commands in any order, subject only to the rules for one sector given below, so every scheduler policy is covered. In the one-slice run the write queue holds two entries, so two queued writes to one sector and their order are reached.

Each way has an owner: the scratchpad, the CPU class or the accelerator class. At any point a frame start may give one way a new owner, and a ratio decision may give one cache way the other class. The partition keeps the owners of the last hand-over, those that the running hand-over moves to and those that the cache wants. A hand-over begins when none runs and the wanted owners differ from those of the last one. One start reaches both slices, and each slice's walker takes the ways that leave a cache owner and steps through them in any order. A frame start during a hand-over records a change between the two classes for after its end and keeps back a move to or from the scratchpad, and a ratio decision waits for the end. The hand-over ends when both walkers are done, both write-back buffers are empty and no access of a walked way waits in a quadrant queue. The quadrant takes the heads of the two slices' queues in any order. Classes are not told apart at allocation, so a line miss may take any way that the last hand-over gave to the cache and the running one does not walk.

The model checks these properties:

* Data. Every read and every atomic returns the value that an oracle gives by applying all requests to the sector in lookup order. When all requests have completed, every sector valid in the cache holds the oracle value, every sector valid and clean also holds it in DRAM, and every other sector holds it in DRAM. Order within a sector needs no separate check, because every reordering of two conflicting accesses changes a value that is checked.
* Ownership. At most one MSHR entry covers a line, a line is in at most one way, and an allocating entry always owns the way that holds its line.
* Write-back. A dirty sector of an evicted line is written back exactly once, and the sectors owed are exactly those still held by the write-back buffer.
* Scratchpad ways. A way that the last hand-over gave to the scratchpad holds no line, no MSHR entry and no queued access of either slice, and no queued access reaches its row.
* Hand-over end. When a hand-over ends, no walked way holds a line or a miss entry in either slice, so a way's new owner starts with none of the old owner's lines.
* Messages. A fill, a victim read or a DRAM response that its receiver does not expect in its current state is an error.
* Deadlock. Every state that is not the final idle state has an enabled rule. Every rule but the one of the final state does a step of a finite amount of work, and requests and mode changes are bounded, so the state graph has no cycle and deadlock freedom also means that every request and every hand-over completes.

Rules settled
~~~~~~~~~~~~~

The following rules are normative.

1. A DRAM-space request takes its place in the order of its sector at its tag lookup. Every effect on a sector (hit, target in a fill buffer, write-back, DRAM access) takes place in lookup order.
2. A write or atomic that hits sets the sector's dirty bit at its lookup and is queued to its quadrant. A victim read and a fill write are queued to the quadrant behind every access already queued there, so they take effect after every hit that was looked up before them.
3. A request to a line with an MSHR entry joins the entry only if its sector is not valid in the cache. A request to a valid sector of that line is an ordinary hit while the miss is in flight. A joining request to a sector that the entry does not yet fetch adds that sector's fetch. An entry fetches exactly the sectors its targets touch (a full-sector write is fetched too), and its fill writes only those sectors into the way.
4. When all fetched sectors have arrived, the targets take effect on the fill buffer in arrival order. Read targets are answered and atomic targets return their old values from it. The fill writes are then queued and the entry retires. Sectors written by a target become dirty.
5. The victim is chosen at allocation by the replacement state (rule 5 of the tag pipeline) and is never a way that an MSHR entry owns or that is being walked. A dirty victim gets its write-back entry at the same moment, with victim reads for its dirty sectors. Allocation of a dirty victim stalls while the write-back buffer is full. A clean victim is dropped without a write-back entry.
6. A request to a line held in the write-back buffer is an ordinary miss. An allocating request allocates an entry and evicts a victim of its own. For every sector that the write-back entry still holds, the fetch takes the write-back data, waiting for its victim read if needed, and never reads DRAM. The write-back entry is still written to DRAM.
7. Every atomic that misses takes an MSHR entry, whether it allocates or not. A non-allocating read or write that misses also takes an entry when its line is in the write-back buffer. Any other non-allocating read or write that misses goes to the DRAM queues directly.
8. When the line of a non-allocating request that takes an entry is in the cache, the entry is an ordinary one and fills the line's way, because no victim is needed. Otherwise the entry uses no way. After its targets have taken effect, each sector they changed is queued as a whole-sector DRAM write, and the entry is freed when all of them are queued. A lookup to the line of such an entry that has started these writes waits in the tag pipeline until the entry is free.
9. A whole-sector DRAM write of a line in the write-back buffer is not queued before the write-back entry has queued that sector.
10. A DRAM read (a fetch or a non-allocating read) of a sector with queued writes is answered from the youngest of them when that write covers the whole sector. Otherwise the queued writes to the sector are promoted and the read waits until the youngest has issued.
11. A queued DRAM write is never issued ahead of an older queued read of the same sector.
12. Writes are never merged. A write to a sector that already has a queued write takes an entry of its own, and the writes to one sector issue in the order in which they were queued. A masked write therefore reaches the DRAM with its own mask and poison flag, which the poison rules of the DRAM channel section depend on.
13. From its start, a clean-and-invalidate walk of a way stops allocation of new lines in the way. It waits until no MSHR entry owns the way, then evicts the line as in rule 5 and invalidates it. Until then, a miss to a missing sector of a line in the way that would take a new MSHR entry waits in the tag pipeline. Requests that hit, or that join an existing entry, proceed.
14. A hand-over starts the walks of both slices with one start, in the same cycle and with the same walked ways. A walker takes a start only while it is idle, so no hand-over starts while either walk runs.
15. A frame start during either walk keeps back its split, and a change of the class masks waits for the end of the hand-over. A ratio decision made during either walk waits for the end as well.
16. Until the hand-over ends, neither slice allocates in a walked way, also after its own walk has ended.
17. The hand-over ends, and the walked ways change owner, only when both walks are done, the write-backs of both slices have been accepted by their DRAM schedulers, and no hit, fill or victim read of a walked way of either slice waits in a quadrant queue.

Decisions in the message model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules of the two-slice hand-over depend on how the walk is built, so the model fixes that structure. A partition has one hand-over controller and one walker per slice. The controller starts both walkers with one start that carries the walked ways, and a walker that is still busy ignores a start, as the walker of a single cache did. With that structure, a hand-over begun while one walk still runs leaves the busy slice walking the old ways only, which is how the rejected rules fail. The controller ends the hand-over, and the walked ways change owner in both slices at once.

The owner of each way stands for the split and the class masks. A frame start changes one way at a time, to any owner, so owners that no contiguous split gives are also reached, which only adds cases. Scratchpad accesses and the drain of sectors bound before a frame start are not modelled. The invariant on scratchpad ways stands for them, because a scratchpad access can reach a row only after the hand-over that gives its way to the scratchpad has ended. The two slices' quadrant queues are taken in any order, which covers the alternation of the quadrant arbiter and every other order, since the slices never address one row.

With the end of the hand-over taken as the end of both walks and of both slices' write-backs, the model finds a fill of a walked way still waiting in a quadrant queue when the hand-over ends. In its counterexample a read miss allocates, the fill buffer answers the read, the fill write waits behind busy bank cycles, a frame start moves the way to the scratchpad, and the walk step invalidates the clean line without a bank access. A scratchpad write to that row after the end could then be overwritten by the fill. The end therefore also waits until no hit, fill or victim read of a walked way is queued (rule 17). The same case exists with one slice, so the rule applies to every hand-over. The model also shows that a slice whose walk has ended must not allocate in the walked ways before the end (rule 16), because a line allocated there would still be in a way that the end gives away.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-slice runs are limited to three requests, one sector per line, one miss entry and one queue entry of each kind per slice, and ``partition_msgs`` also to reads and full writes. Partial writes and atomics make the state space about 14 times larger, so ``partition_msgs_ops`` does not fit in five minutes and runs outside ``make model``. Two requests already reach every counterexample of the rejected cross-slice rules, which need a line or a miss in flight in each slice, or two in one slice. Sequences that need four requests across the two slices, or two sectors of one line beside a second slice, are not covered. With one write-queue entry, two queued writes to one sector are never reached with two slices, and with one sector per line no request meets a miss entry of its line while its own sector is valid. These orders are checked by the one-slice run only, so ``WRITES_PASS_WRITES`` and ``JOIN_EVERY_SECTOR`` cannot fail in the two-slice runs and are not set there. The one-slice run covers the orders within a slice with three requests, and a single move of a way to the scratchpad stands for its walk. Sequences that need four or more requests in one slice are not covered. Runs with four requests did not finish within five minutes (more than 15 million states). A refetch of a line from the write-back buffer and a walk with misses in flight are still reached with three requests, because a walked way leaves a single way to allocate. No run covers more than one set per slice, more than one write-back entry (so the drain order of several entries for one line is not checked), reserved traffic and bank timing, the RMW busy window of a row (a quadrant queue executes one access at a time), poison and error responses, the AXI ports and their reorder buffers, the drain of sectors bound before a frame start, the cycle timing of frame starts and ratio decisions, the ratio controller's counts, and the replacement choice (every victim that rule 5 allows is explored). Ports are not modelled separately: every interleaving of lookups is explored, which includes every arbitration order, and order within one port's stream is order at the lookup.

Tag pipeline model
------------------

The tag pipeline of a set has three stages.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - read
     - reads the tag row of the set (valid, tag, sector valid and dirty bits, replacement state) from the 1R1W tag memory; while the stage is held, the read is repeated every cycle
   * - compare
     - hit or miss, MSHR and write-back match, victim, stall decision
   * - write
     - writes the tag row and replacement state, allocates or joins the MSHR entry and allocates the write-back entry

The model holds one set with 3 lines, 2 ways, 2 sectors, 2 MSHR entries of 2 targets each and 1 write-back entry. A lookup reads or writes one sector of any line. A run issues up to 5 lookups, one or none per cycle, and in any cycle an MSHR entry may retire (its fill is complete) and the write-back entry may drain. Every cycle is one step of the model, in which all three stages move together.

The model checks each lookup when it reaches the write stage against the result of the same lookup performed alone on the tables as they are at that moment, that is, after every earlier lookup has been written. The decision (hit, join, sector miss, line miss, victim way, dirty eviction) must be equal, the resources it uses must be free, and the tag row it writes must be the one computed from the committed row. It also checks ownership (one MSHR entry per line, one way per line, an entry owns the way of its line) and liveness: from every state, a state in which every lookup has completed and every table is empty can be reached.

Rules settled
~~~~~~~~~~~~~

The following rules are normative.

1. The pipeline has three stages (read, compare, write) and takes one lookup a cycle. A lookup that cannot proceed holds the read and compare stages, and the write stage gets a bubble. A lookup stalls only on a full MSHR file, a full target list, a dirty victim while the write-back buffer is full, and a victim with a miss in flight (rule 5).
2. The compare stage sees the tag row read by the read stage, replaced by the row in the last-write register when that register holds a write to the same set, and then by the row of the lookup in the write stage when it is in the same set. The last-write register holds the most recent tag write and keeps it until the next one. Because the tag memory returns old data when it is read and written in one cycle, both sources are needed. The MSHR and write-back tables are registers, and the compare stage sees them with the update of the lookup in the write stage applied.
3. A sector's valid bit is written when the lookup that allocates or joins for it is written, and a write's dirty bit when the write is looked up. An MSHR entry masks the valid bits of the sectors it fetches, so a lookup hits such a sector only after the entry has retired. A fill therefore needs no tag write, and an entry retires by itself without a pipeline slot. If a fill had to write its valid bits through the pipeline, a lookup stalled on a full MSHR file or a full target list would hold the slot that the fill needs, and the partition would hang.
4. An MSHR entry does not retire in a cycle in which a lookup that joins it leaves the compare stage or is in the write stage.
5. The victim of a line miss is the replacement choice alone. If that way is owned by an MSHR entry, the lookup stalls until the entry retires, and no other way is taken. The fills and evictions of a class then depend only on the order of its lookups, never on fill timing, which is what the fixed-mask isolation target needs.

Pipeline depth and bypass
~~~~~~~~~~~~~~~~~~~~~~~~~

A three-stage pipeline is correct with the bypass of rule 2, and no shorter pipeline is needed. Without the last-write register, a lookup that reads the tags in the cycle in which the lookup two ahead of it writes them misses that write. Without the write-stage bypass, two back-to-back misses to one line both allocate.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows the pipeline of one slice, which shares no table with the other slice's. It has one set, so every bypass compare matches. It leaves out data, the quadrant queues and DRAM (all in the message model), non-allocating requests and atomics (handled like reads and writes at the lookup), class masks and the ratio controller (the replacement state is the LRU way of two), and the walk. Five lookups are the most that finish within five minutes.

Results
-------

The figures below are from rumur 2025.02.02 with two threads on the shared eight-core host. The figures of the models in ``make model`` come from two or three runs of each at a load of 8 to 20, two or three of them in ``make model``. Generating and compiling each verifier takes one to three minutes more, depending on the load, and the last ``make model`` took 6 minutes 49 seconds in all. ``partition_msgs_ops`` ran three times at a load of 16 to 22. With the flags of the makefile it took 1,100 s and then 924 s in ``make -f model/model.mk model-long`` (16 minutes with the compile), with a peak of 3.4 GB. With rumur's default state packing and scalarset schedules, as the other models use, it took 1,488 s and 2.7 GB. Every run explored the same states and fired the same rules, because these flags change only the speed, the memory and the traces. Exhaustive symmetry reduction stores about 5% fewer states than the default heuristic for the same rules fired, measured over its first four minutes, but explores states a quarter more slowly, so the heuristic is used.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ``partition_msgs`` (two slices, reads and full writes)
     - 2,644,473
     - 13,190,844
     - 81 to 114 s
     - no error
   * - ``partition_msgs_ops`` (two slices, all four kinds of request)
     - 36,431,031
     - 181,054,936
     - 924 to 1,100 s
     - no error
   * - ``partition_msgs_one`` (one slice)
     - 2,479,383
     - 10,061,342
     - 89 to 119 s
     - no error
   * - ``tag_pipe``
     - 622,018
     - 3,767,160
     - 92 to 122 s
     - no error

Each rejected rule is kept in its model as a constant that is false by default. ``make -f model/model.mk model-variants`` sets each in turn and expects the error listed below. It runs 24 variants, 9 of them in ``partition_msgs_ops``, and took 31 minutes at a load of about 20.

.. list-table::
   :header-rows: 1

   * - constant
     - model
     - rejected rule
     - error found
   * - ``JOIN_EVERY_SECTOR``
     - ``partition_msgs_one``
     - every request to a line with an MSHR entry joins it
     - a target on the valid sector reads leftover fill-buffer data
   * - ``SPLIT_NOALLOC_ATOMIC``
     - ``partition_msgs_one``, ``partition_msgs_ops``
     - a non-allocating atomic miss is a DRAM read, then a DRAM write
     - a later read of the sector returns the value before the atomic, and in ``partition_msgs_ops`` first a deadlock, where the atomic's DRAM read waits for the only write-queue entry, held by a newer write to its sector that cannot issue before the read
   * - ``FETCH_SKIPS_WRITEBACK``
     - ``partition_msgs_one``, ``partition_msgs_ops``
     - a fetch of a line in the write-back buffer reads DRAM
     - a read returns stale DRAM data
   * - ``WRITE_PASSES_READ``
     - ``partition_msgs_one``, ``partition_msgs_ops``
     - no order between a queued read and a newer queued write of one sector
     - a read returns the newer write
   * - ``DRAIN_PASSES_WRITEBACK``
     - ``partition_msgs_one``, ``partition_msgs_ops``
     - a non-allocating entry queues its writes at once
     - the older write-back overwrites the newer data in DRAM
   * - ``WRITES_PASS_WRITES``
     - ``partition_msgs_one``
     - queued writes to one sector issue in any order
     - a read is answered from the older of two full writes to its sector
   * - ``END_ON_ONE_WALK``
     - ``partition_msgs``, ``partition_msgs_ops``
     - the hand-over ends when the walk of one slice has ended
     - a walked way of the other slice still holds a line when the ways change owner
   * - ``SPLIT_DURING_ONE_WALK``
     - ``partition_msgs``, ``partition_msgs_ops``
     - a frame start applies its split while only one walk still runs
     - the slice still walking never walks the way that the new split takes, and that way still holds its line at the end
   * - ``RATIO_DURING_ONE_WALK``
     - ``partition_msgs``, ``partition_msgs_ops``
     - a ratio decision begins its walk while only one walk still runs
     - the slice still walking never walks the way whose class changes, and that way still holds its line at the end
   * - ``ALLOC_AFTER_OWN_WALK``
     - ``partition_msgs``, ``partition_msgs_ops``
     - a slice allocates in the walked ways again once its own walk has ended
     - a line allocated after the slice's walk step is still in the way when the way changes owner
   * - ``END_WITH_QUEUED_FILL``
     - ``partition_msgs``, ``partition_msgs_ops``
     - the hand-over ends when both walks and their write-backs are done, with accesses still queued
     - a fill of a walked way is still queued at the quadrant when the way goes to the scratchpad
   * - ``NO_LAST_WRITE_BYPASS``
     - ``tag_pipe``
     - bypass from the write stage only
     - a lookup finds an MSHR entry but not its line
   * - ``NO_WRITE_STAGE_BYPASS``
     - ``tag_pipe``
     - no bypass of the lookup ahead
     - a second miss to one line allocates again
   * - ``RETIRE_IGNORES_PIPE``
     - ``tag_pipe``
     - an entry retires whenever its fill is complete
     - a target joins an entry in the cycle it retires and is lost
   * - ``RETIRE_IN_PIPE``
     - ``tag_pipe``
     - a fill writes its tag bits through the pipeline
     - liveness violated: a lookup stalled on a full target list never completes

Directed tests
--------------

Each counterexample is a directed test of the top-level testbench (``dv/top/test_protocol.py``), with the stimulus below. The last column names that test, followed by other tests that reach the same case. Lines A, B and C map to one set of one partition and are DRAM space. Unless stated, accesses are allocating and come from CPU-class ports, both partitions run at split 8 with two CPU ways, and the test runs twice, without and with random backpressure on every channel. Where the stimulus must go one lookup a cycle, the second run keeps the valid signals high and applies backpressure to RREADY and BREADY only.

The testbench delays DRAM read data by raising RL in the channel's TIMING3 register and in the DRAM model together, with T_RTW raised by the same amount, while no read is in flight. It holds the write drain with non-allocating line reads from two other ports to lines that are never cached. A test whose stimulus did not reach its case fails. The tests that need a request still queued check at the DRAM pins that its column command came after the access it must meet, and the tests that need a fill outstanding check that it was.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
     - covered by
   * - ``sector_hit_during_miss``
     - Partial write to sector 0 of A and wait for its B response. Read sector 1 of A (a sector miss) and, before its fill returns, send from another port an atomic add and then a partial write to sector 0 of A, and after their B responses a read of sector 0. Delay the DRAM read data by 200 cycles.
     - The atomic returns the value left by the first partial write, and the read of sector 0 returns the result of all three writes without waiting for the fill. The read of sector 1 returns DRAM data. When A is later evicted, DRAM receives the merged sector 0.
     - ``sector_hit_during_miss``; ``test_cached_merge_limits`` in ``dv/cache``, with reads of the valid sector only
   * - ``noalloc_atomic_race``
     - Two ports each send a non-allocating 32-bit add of 1 to one word of A, A not cached, then one of them reads the word non-allocating. Repeat with 64-bit adds and with a swap followed by an add.
     - The word ends 2 higher, the two old values differ by 1, and the read returns the final value. A is not allocated.
     - ``noalloc_atomic_race``; ``test_atomic_pairs`` in ``dv/cache``, ``atomics_one_dram_word``
   * - ``refetch_from_writeback``
     - Full write to A. Miss on B and C so that A is evicted, then read A at once while the write-back is still queued (hold the DRAM write drain with a steady stream of reads to other sectors).
     - The read returns the written data, never the old DRAM contents, and the DRAM model counts one write-back of each dirty sector of A.
     - ``refetch_from_writeback``; ``test_cached_writeback_reuse`` in ``dv/cache``, ``cache_fill_evict``
   * - ``read_then_write_dram``
     - Non-allocating read of a sector of A, then a non-allocating full write of it from another port while the read is still queued behind row misses.
     - The read returns the old data. DRAM ends with the written data.
     - ``read_then_write_dram``; ``test_read_after_write`` in ``dv/dram``, at the scheduler alone
   * - ``noalloc_write_to_writeback``
     - Full write to A, then evict A as above. While A's write-back is still queued, a non-allocating full write to the same sector, then a read of it.
     - The read returns the non-allocating write's data, and after the drain DRAM holds that data, not the write-back's.
     - ``noalloc_write_to_writeback``
   * - ``tag_bypass_back_to_back``
     - On one port, one lookup a cycle: a miss to A, then a write miss to B and a read of B back to back. Then, with A and B evicted, a miss to A, a miss to B, one idle cycle, and reads of B and A back to back. Repeat with a write hit to the victim line right after the miss that evicts it.
     - Each later access to a line with a miss in flight joins its MSHR entry (one DRAM read per sector in the DRAM model), the write hit to the victim line is written back, and the cache model predicts every hit and eviction.
     - ``tag_bypass_back_to_back``; ``test_cached_random`` in ``dv/cache`` may reach it at random
   * - ``join_at_retire``
     - Miss to A, then a stream of reads to the same sector of A, one a cycle, timed so that one of them is looked up in the cycle the fill of A retires. Sweep the delay of the DRAM read data over 40 values.
     - Every read returns A's data and gets exactly one response.
     - ``join_at_retire``
   * - ``target_list_full``
     - Nine reads to one missing sector of A, back to back, then 33 misses to distinct lines (more than the MSHR file holds), each with a DRAM delay of 200 cycles.
     - Every request completes, and the watchdog stays silent.
     - ``target_list_full``; ``test_cached_merge_limits`` and ``test_mshr_limits`` in ``dv/cache``
   * - ``victim_in_flight``
     - With two ways in the CPU mask, miss to A and B, then miss to C while the fill of A, the LRU way, is outstanding. Run the same CPU sequence again with accelerator traffic to other lines.
     - C waits for A's fill and evicts A. The CPU port's sequence of fills and evictions is the same in both runs.
     - ``victim_in_flight``
   * - ``two_writes_one_sector``
     - Two non-allocating full writes to one sector of A from one port, A not cached, both still queued behind row misses, then after the second B response a non-allocating read of the sector. Repeat with a partial write as the second write.
     - The read returns the data of the second write (merged over the first when it is partial), and DRAM ends with the same data.
     - ``two_writes_one_sector``; ``test_read_after_write`` and ``test_random_read_write`` in ``dv/dram``, at the scheduler alone
   * - ``noalloc_write_behind_atomic``
     - A non-allocating atomic to a word of A, A not cached, then from another port a non-allocating full write of the same sector, looked up while the atomic's DRAM read is held. Delay the DRAM read data by 200 cycles, and send the write once after the read has issued and once while it is still queued behind row misses of its bank, in each slice of a partition. Then a non-allocating read of the sector.
     - The write joins the atomic's miss entry. The atomic returns the sector's DRAM value, the write is acknowledged no earlier than that value returns, and the sector is read from DRAM once and written once, after the read data. The read and DRAM return the write's data, and neither request hangs. This is the deadlock that ``SPLIT_NOALLOC_ATOMIC`` reaches in ``partition_msgs_ops``.
     - ``noalloc_write_behind_atomic``

The tests follow the stimulus of the table with these differences:

* ``target_list_full`` runs with six CPU ways (split 8, masks 0x3F00 and 0xC000), so that the 33 misses fill the miss entries rather than wait for a victim way with a fill in flight.
* The cycle in which a fill retires cannot be seen at the ports. ``join_at_retire`` therefore places seven reads one a cycle at a fixed distance after the miss and sweeps RL from 9 to 48 cycles, so that the reads are looked up in every cycle from the return of the miss's DRAM data to its R beat, between which the fill retires. The test fails if one of those cycles has no lookup. Lookup cycles are taken from the lookup monitor of the test plan.
* In ``tag_bypass_back_to_back`` a second pair of reads queued later than back to back leaves at least two idle lookup cycles after the first pair. The round in which the read of B is looked up two cycles after the miss to B therefore fills the cycle between them with a miss to a line of another set. The write to the victim line goes to a clean sector, because a request to a sector whose write-back is not yet queued waits in the tag pipeline.
* In ``noalloc_atomic_race`` the second atomic joins the miss entry of the first when it is looked up while that entry is in flight, and the DRAM then sees one read and one write for both (the test plan gives the rule of the DRAM check for such writes).

The counterexamples of the two-slice run are directed tests in ``dv/top/test_channels.py``. Lines A0 and B0 are DRAM-space lines of slice 0 of one partition, and A1 and B1 lines of slice 1, all in sets that the walk passes late, so that the steps of interest come after most of the walk. The DRAM read data of a channel is delayed as above, on that channel only. The end of each slice's walk is its last walk step at the compare stage, taken from the lookup monitor.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
     - rejected rule
   * - ``handover_both_slices``
     - Dirty lines A0 and A1 in CPU ways that a frame start moves to the scratchpad, and a miss to B1 in flight in such a way with its channel's read data delayed by 400 cycles. After the last walk step of slice 0, allocating misses of the CPU port to new lines of slice 0, and scratchpad writes and reads to the leaving rows of both slices' sets.
     - HANDOVER_BUSY stays set, the leaving rows answer SLVERR and HANDOVER_STATUS.DONE stays clear until slice 1's walk has ended and its write-backs have been accepted. The misses of slice 0 allocate only in ways that the walk does not cover. Every dirty sector of both slices is written back once, and after the end the scratchpad rows read what the ports wrote there.
     - ``END_ON_ONE_WALK``, ``ALLOC_AFTER_OWN_WALK``
   * - ``frame_start_one_walk_done``
     - As above, with a second frame start, armed with a larger split and a changed CPU mask, after the last walk step of slice 0 and before the end of the hand-over. Repeat with the frame start one cycle before and one cycle after the end.
     - The frame start meets the hand-over, SPLIT_DEFERRED is set and the active SPLIT is unchanged. The mask change is walked in both slices, beginning in the same cycle after the end. No line of a walked way is left in either slice (cache model and lookup monitor), and the kept split is applied by the next frame start.
     - ``SPLIT_DURING_ONE_WALK``
   * - ``ratio_decision_one_walk_done``
     - Ratio controller enabled with a short interval, and accelerator traffic to slice 0 timed so that an interval that changes the ratio ends after the last walk step of slice 0 and before the end of a split hand-over.
     - The decision waits until HANDOVER_BUSY falls, and its class-change walk begins in both slices in the same cycle, the cycle the specification gives for a decision that meets a hand-over. The class ways of every lookup in both slices follow the mode timeline.
     - ``RATIO_DURING_ONE_WALK``
   * - ``handover_queued_fill``
     - A slot table in which a port the build does not have owns every rotating slot of entry 0, with L = 2 and D = 200, so that no best-effort access reaches any quadrant for 200 of every 400 cycles. An allocating read miss to A0 whose data returns while the quadrants are held, so that its fill write waits in the cache queue. A frame start then moves A0's way to the scratchpad, and a scratchpad write to A0's row follows HANDOVER_BUSY falling.
     - HANDOVER_BUSY stays set until the fill has been written to the array. The scratchpad write is performed after the fill, and a read of the row returns the scratchpad data.
     - ``END_WITH_QUEUED_FILL``
