DRAM channel
------------

Each cache slice drives one DRAM channel through a scheduler of its own (glg_dram_sched, whose parameter CHAN is the channel number), so a partition drives two channels and the block ``NUM_CHANS``. Channel c is the channel of slice c[0] of partition c >> 1. The channels are independent. Each has its own queues, bank state, timing set, enable, refresh and error events, and nothing in one channel waits on another. Everything below holds for each channel. The scheduler holds a 32-entry read queue and a 32-entry write queue of 32-byte sectors, tracks 16 banks in four bank groups, and issues at most one row command and one column command per cycle. A column command moves one sector, so one column command per cycle is the full 12.8 GB/s of the channel.

Requests
~~~~~~~~

The cache slice hands its scheduler sector requests (``dreq_t``) with a valid and ready handshake. ``dsec`` is the channel-local sector address, ``mask`` has one bit per byte, and ``poison`` marks the write data of each 16-byte half as poisoned (bit h for half h, bytes 16h to 16h + 15). The scheduler accepts a request only while the channel is enabled, and never while it is in reset. A write is posted: it has no response and is complete for ordering once accepted. A read is answered by one response (``drsp_t``) carrying its ``tag``, the data and an error flag per half. Responses have no backpressure, because the requester holds a credit for every read it issues, and they return in any order.

Each read also carries the port whose request needed the sector (``req_port`` of ``glg_dreq_if``), which is the port of a non-allocating read or the port whose miss fetches the sector. The scheduler ignores it on writes.

The read queue takes reads in acceptance order, so the reads of a port that wait on a bank held open at another row could fill it and leave the other ports no row hit to issue. Each port therefore has a share of it. A read waits from the cycle after its acceptance until the cycle in which its column command issues, and a read answered from a queued write never waits. When at least 28 reads wait and at least 8 of them are port p's, the scheduler raises ``rd_hold[p]`` in the next cycle, and the crossbar grants no read of port p to the channel's lane while it is high. A read whose RD command is on the pins after edge i has stopped waiting as of edge i, and the hold after edge t + 1 follows the reads waiting as of edge t. The port's writes, its reads of other lanes and the scheduler's own acceptance are never held, so a port can pass its share by the reads already between the crossbar and the queue. The write queue has no such share, because writes held below the drain watermark would issue only in gaps of the read traffic.

Requests to one sector take effect in acceptance order. A read returns the bytes of every write to that sector accepted before it and of none accepted after it. A read whose sector has queued writes is answered from the youngest of them, without a DRAM access, when that write covers all 32 bytes. Otherwise the queued writes to that sector are promoted and issue next, and the read waits until the last of them has issued. A write to a sector with a queued read waits until that read has issued. Requests to different sectors are performed in any order.

Each DRAM sector holds one poison flag per 16-byte half, so that a compressed block, which fills one half, keeps its own. A write whose mask covers all 16 bytes of a half sets that half's flag to its own ``poison`` bit of the half. A write that covers part of a half merges its bytes and sets the flag if it was set before or if its own bit is set, because the bytes it leaves in place are still bad, and a write that covers none of a half leaves it. The poison of a half is therefore cleared only by a write covering the whole half. The read error flag of a half is set when the half is poisoned, or when the DRAM reports a read error for it. The scheduler needs no extra logic for this rule. It never merges two writes. A write to a sector with a queued write takes an entry of its own, and the writes to one sector issue in acceptance order. A read is forwarded only from the youngest queued write of its sector, and only when that write covers all 32 bytes and so alone decides the poison of both halves, which the response carries as its error flags. A promoted masked write reaches the DRAM with its own mask.

Address decode
~~~~~~~~~~~~~~

A channel-local sector address holds a column, a tile field and a row. The bank is an XOR hash of the tile field and every row bit: row bit k is XORed into bit k mod 4 of the tile field, and the two halves of the result are swapped so that its low half selects the bank group.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - column (sector in the 2 KiB row)
     - ``dsec[5:0]``
   * - tile field
     - ``dsec[9:6]``
   * - row
     - ``dsec[DSEC_W-1:10]``
   * - hash ``h``
     - ``dsec[9:6] ^ row[3:0] ^ row[7:4] ^ ...``, with the row zero-extended to a multiple of 4 bits
   * - bank
     - ``{h[1:0], h[3:2]}``
   * - bank group
     - ``bank[3:2]``, that is ``h[1:0]``

The 16 tile fields of one row fall into the 16 banks. The 16 tiles of any aligned group at a power-of-two stride, in tiles or in rows, also fall into 16 different banks, because any four consecutive address bits above the column map onto the four hash bits. Consecutive tiles of a stream change bank group.

Channel pins
~~~~~~~~~~~~

Each channel has its own pins, element c of every ``dram_*`` array at the top level. All pins are driven from registers and sampled on the rising edge of ``clk``. A rising edge with ``rst_n`` low sets every output to zero, and the fields of a row command, a column command or a write data beat are zero in every cycle in which their valid is low. Latencies below count rising edges between the edge that samples a command and the edge that samples its data.

.. list-table::
   :header-rows: 1

   * - pin
     - direction
     - meaning
   * - ``dram_row_valid``, ``dram_row_cmd``, ``dram_row_bank``, ``dram_row_addr``
     - out
     - row command: ACT (0) with a row, PRE (1) or per-bank REF (2)
   * - ``dram_col_valid``, ``dram_col_write``, ``dram_col_ap``, ``dram_col_bank``, ``dram_col_addr``
     - out
     - column command: RD or WR of one sector, with auto-precharge when ``dram_col_ap`` is set
   * - ``dram_wvalid``, ``dram_wdata``, ``dram_wmask``, ``dram_wpoison``
     - out
     - write data, exactly ``wl`` cycles after its WR
   * - ``dram_rvalid``, ``dram_rdata``, ``dram_rerr``
     - in
     - read data, exactly ``rl`` cycles after its RD

A row command and a column command can issue in the same cycle, always to different banks. The PHY adapter shares ``rst_n`` with the block. A command issued before a reset may have lost its write data.

Timing registers
~~~~~~~~~~~~~~~~

Each channel has a timing set (``dram_timing_t``) and an enable bit. The set is written while the channel is disabled. While disabled, the scheduler accepts no request and issues no command, and the requests, write-backs and walk steps that need the channel wait, as the cache section gives under Disabled channel. Both channels of a partition usually hold the same timing set, but nothing requires it. All values are in cycles of ``clk``. The rules below are exactly those the DRAM model checks, with "after X" meaning the number of cycles from the command X.

.. list-table::
   :header-rows: 1

   * - field
     - rule
     - supported values
   * - ``t_rcd``
     - RD or WR to a bank at least ``t_rcd`` after its ACT
     - 0 to 255
   * - ``t_rp``
     - ACT or REF to a bank at least ``t_rp`` after its precharge (PRE, or the start of an auto-precharge)
     - 0 to 255
   * - ``t_ras``
     - PRE to a bank at least ``t_ras`` after its ACT; an auto-precharge starts no earlier
     - 3 to 255
   * - ``t_rc``
     - ACT to a bank at least ``t_rc`` after its previous ACT
     - 0 to 255
   * - ``t_rrd_s``, ``t_rrd_l``
     - ACT or REF at least ``t_rrd_s`` after an ACT or REF to another bank group, ``t_rrd_l`` within one bank group
     - 0 to 255
   * - ``t_faw``
     - at most four ACT or REF commands in any ``t_faw`` consecutive cycles
     - 0 to 255
   * - ``t_ccd_s``, ``t_ccd_l``
     - column command at least ``t_ccd_s`` after a column command to another bank group, ``t_ccd_l`` within one bank group
     - 0 to 255
   * - ``t_wtr_s``, ``t_wtr_l``
     - RD at least ``wl + 1 + t_wtr_s`` after a WR to another bank group, ``wl + 1 + t_wtr_l`` within one bank group
     - 0 to 255
   * - ``t_rtw``
     - WR at least ``t_rtw`` after any RD
     - ``rl - wl + 1`` to 255, so that data never collide
   * - ``t_wr``
     - precharge of a bank at least ``wl + 1 + t_wr`` after its WR
     - 0 to 255
   * - ``t_rtp``
     - precharge of a bank at least ``t_rtp`` after its RD
     - 0 to 255
   * - ``rl``
     - read latency
     - 1 to 255
   * - ``wl``
     - write latency
     - 2 to 33
   * - ``t_rfcpb``
     - ACT or REF to a bank at least ``t_rfcpb`` after its REF
     - 0 to 1,023
   * - ``t_refipb``
     - one per-bank refresh falls due every ``t_refipb`` cycles, rotating over banks 0 to 15
     - up to 65,535, and at least ``t_rfcpb`` / 16 and the time a forced refresh can take (below)
   * - ``ref_postpone``
     - number of due refreshes that may wait while requests are pending
     - 0 to 15
   * - ``age_cap``
     - age in cycles after which a request is served ahead of row hits
     - 0 to 255
   * - ``wr_high``, ``wr_low``
     - write queue occupancy that starts and ends a write drain
     - 0 to 63

An auto-precharge starts on the first cycle an explicit PRE would have been legal, that is at the later of ACT + ``t_ras`` and RD + ``t_rtp`` (or WR + ``wl`` + 1 + ``t_wr``).

The scheduler never issues the two commands of a rule in one cycle, so a spacing of 0 acts as 1. This holds for every field of the table that spaces two commands except ``t_wtr_s``, ``t_wtr_l`` and ``t_wr``, which add to ``wl + 1`` and take 0 as it is. A ``t_rc`` below ``t_ras + t_rp`` has no effect, because a bank's next ACT then follows its previous ACT by at least ``t_ras + t_rp`` anyway. A ``t_ras`` of 1 or 2 is not supported, because reads and writes to two rows of one bank can then make the scheduler precharge every freshly opened row before its first column command, without end. Such a ``t_ras`` stands for an LPDDR5 clock below about 47 MHz.

A forced refresh can wait for its bank's precharge the longest of ``t_ras``, ``wl + 1 + t_wr`` and ``t_rtp``, then ``t_rp``, and then up to ``t_faw`` for the activate window before its REF. A ``t_refipb`` below either bound of the table lets refreshes fall due faster than they can be issued under traffic, so the refresh deadline can be missed. Values outside the ranges of the table are not supported, although the registers accept them.

A command issued before a change of the timing set is timed against later commands by the set it was issued under. Software that moves a channel to a slower set therefore keeps it disabled long enough for the commands issued under the old set to meet the new one.

Scheduling
~~~~~~~~~~

The scheduler is in read mode or write mode. It is in write mode while a write drain runs and a queued write can issue, while a promoted write can issue, or when no queued read can issue. A drain starts when the write queue holds ``wr_high`` writes and ends when it holds ``wr_low``. Reads waiting on a promoted write are not counted as reads that can issue, so a lone partial write below the watermark is never held behind its own read.

In each mode, the column command goes to the oldest request of that mode's queue whose row is open and whose timing is met (row hit first, then oldest). A promoted write goes before any other write. The column command carries an auto-precharge when no other queued or just-accepted request hits its row, so random traffic costs one row command per sector. The row command, in priority order, is the start-up precharge, a refresh precharge or REF, the ACT of the oldest request of the current mode whose bank is closed, and a PRE for the oldest request whose bank is open at another row and has no queued hit of the current mode.

A request older than ``age_cap`` goes first: when the oldest such request of the current mode needs another row of an open bank, and no request of that mode older than ``age_cap`` hits the open row, column commands to that bank stop and the bank is precharged even if hits are queued. The aged hits of the open row are served before the switch, so two streams that have aged in one bank change rows once per batch of aged requests rather than once per column. The search for the oldest aged request is registered, so the hold and the forced precharge act on the queue state of the previous cycle, and every command they allow is still checked against the current bank timers. The age cap should be set well above the queue latency (more than four times the 32-entry queue depth in cycles), because each switch costs a row cycle.

The choice among 32 entries is pipelined. Row hit bits are computed one cycle after the bank state, timing counters keep one ready flag per bank and bank group, and the pick is an age-matrix priority over 32 ready bits. A command issued in one cycle is seen by every ready bit of the next.

Refresh
~~~~~~~

One REFpb falls due every ``t_refipb`` cycles, in bank order 0 to 15, so every bank is refreshed once per 16 x ``t_refipb`` cycles. A due refresh is issued at once when no queued request targets its bank. Otherwise it may wait until ``ref_postpone`` more refreshes have fallen due. It is then forced: new ACTs and column commands to that bank stop, the bank is precharged, and the REF issues as soon as its timing allows. The DRAM model requires each bank to be refreshed within (17 + ``ref_postpone``) x ``t_refipb`` cycles of its previous refresh. A channel's refresh interval keeps running while the channel is disabled, and the refreshes that fall due meanwhile are owed, up to 31 of them. A new ``t_refipb`` takes effect when the interval running at the enable ends.

After reset, once the channel is enabled, its scheduler waits for the longest of ``t_ras``, ``wl + 1 + t_wr`` and ``t_rfcpb`` cycles, precharges banks 0 to 15 in order, refreshes every bank once, and only then issues its first ACT. Refresh timing restarts at that point. The wait is counted from the first rising edge at which both ``rst_n`` and the enable are high, and no start-up PRE issues before it ends. It covers an ACT, WR or REF issued just before the reset, which the DRAM, not being reset, still holds to its timing. Requests are accepted from the first enabled cycle and wait in the queues. Every channel goes through this sequence on its own, so a channel that is still disabled does not hold back the others, and it starts the sequence when it is enabled.

Timing sets
~~~~~~~~~~~

Two timing sets are used for verification, both for a 16 Gb LPDDR5-6400 x16 channel in bank-group mode with BL16 (tCK 1.25 ns, 32 bytes per burst). At 6400 MT/s one burst takes 2.5 ns, one cycle of the 400 MHz clock. Nanosecond values from the LPDDR5 specification (JESD209-5) are rounded up to whole 2.5 ns cycles. Write-to-read and write recovery terms are converted with ``wl`` and the burst included. Set B is the same part at a case temperature of 85 to 105 C, with the core timings derated by 1.875 ns and the refresh interval halved.

.. list-table::
   :header-rows: 1

   * - field
     - set A
     - set B
     - source (set A)
   * - ``t_rcd``, ``t_rp``
     - 8, 8
     - 9, 9
     - 18.75 ns (15 nCK)
   * - ``t_ras``, ``t_rc``
     - 17, 25
     - 18, 26
     - 42.5 ns, 61.25 ns
   * - ``t_rrd_s``, ``t_rrd_l``
     - 2, 2
     - 3, 3
     - 5 ns
   * - ``t_faw``
     - 8
     - 8
     - 20 ns
   * - ``t_ccd_s``, ``t_ccd_l``
     - 1, 2
     - 1, 2
     - 2 and 4 nCK
   * - ``t_wtr_s``, ``t_wtr_l``
     - 2, 6
     - 2, 6
     - WL + BL/n + tWTR (16 and 23 nCK)
   * - ``t_rtw``
     - 7
     - 7
     - RL + BL/n + 2 - WL (14 nCK)
   * - ``t_wr``, ``t_rtp``
     - 14, 3
     - 14, 3
     - 35 ns, 7.5 ns
   * - ``rl``, ``wl``
     - 9, 5
     - 9, 5
     - 17 and 9 nCK
   * - ``t_rfcpb``
     - 56
     - 56
     - 140 ns
   * - ``t_refipb``
     - 97
     - 48
     - 3.9 us / 16 banks
   * - ``ref_postpone``, ``age_cap``
     - 8, 160
     - 8, 160
     -
   * - ``wr_high``, ``wr_low``
     - 24, 8
     - 24, 8
     -

Utilization ceilings
~~~~~~~~~~~~~~~~~~~~

Data-bus utilization is the fraction of cycles with read or write data on the bus. A random sector read needs its own ACT. ACT and REF share the ``t_rrd`` and ``t_faw`` limits, so random reads are bounded by the activate rate minus one activate slot per refresh. In set A, ``t_rrd_s`` = 2 and ``t_faw`` = 8 both allow 0.5 activates per cycle, and refresh takes 1/97 of a slot per cycle, so the ceiling is 49.0%. In set B, ``t_rrd_s`` = 3 allows 0.333 per cycle and refresh takes 1/48, so the ceiling is 31.2%. The 50% random-read target is therefore above the ceiling of both sets.

Sequential sectors within a row need no activate, and one column command per cycle is possible as long as successive commands alternate between bank groups, because ``t_ccd_l`` = 2. Streams that all sit in one bank group are capped at 50%. The bank hash moves each stream to another bank group at every tile, so such a collision lasts until the streams reach their next tiles. Per-bank refresh keeps each bank busy for ``t_rfcpb`` / (16 x ``t_refipb``) of the time (3.6% in set A, 7.3% in set B), and other streams can use the bus meanwhile.

Measured utilization
~~~~~~~~~~~~~~~~~~~~

The utilization targets hold per channel. They are measured on the scheduler of one channel in the unit testbench, and at the top level at the DRAM pins with the traffic entering at the block's AXI ports. The top-level figures in the first table below are measured by ``make -C dv/top`` on the reduced build.

In ``channel_sweep_utilization`` there is one best-effort port per channel. Partition k holds a DRAM cube of 512 range bins of 4 bytes (64 range sectors), 64 chirps and one virtual channel at DRAM base 0x10_0000 x (k + 1), in 64 x 1 x 1 tiles, so that each chirp is one tile and one 2 KiB chunk and consecutive chirps fall in different channels. Port c writes and then reads every tile of the cubes that lies in channel c, through the range-major window and non-allocating, two consecutive tiles at a time in alternating bursts of eight sectors, so that every channel is offered about a sector a cycle. ``make -C dv/top full`` runs the same sweep at full size, with eight ports and eight channels. The same run shows whether the lanes, the response network and the 64 outstanding sectors of each port cover the DRAM latency at full rate.

In ``tiled_streams_set_a`` and ``tiled_streams_set_b`` four best-effort ports read tiles of one channel. Each port reads consecutive 2 KiB chunks of the channel in sector order from a random chunk, in 16-beat non-allocating INCR bursts through DRAM linear space, with RREADY high. A port issues its next burst while fewer than its limit of unreturned sectors, drawn from 8 to 24, are outstanding. Utilization is measured over 6,000 cycles after 600 cycles of warm-up, at 20 placements in each timing set, and the channel moves to the next one at each placement. ``tiled_streams_sweep_a`` and ``tiled_streams_sweep_b`` run 16 other placements in each set, each starting at a random cycle of a refresh rotation (16 x ``t_refipb``). ``tiled_streams_bank_conflict_24`` and ``tiled_streams_bank_conflict_9`` run three placements at which two of the four streams take turns at one bank at different rows, two in set A and one in set B, with every port's limit at 24 and at 9 sectors. ``tiled_streams_limit_9`` runs eight placements with every port's limit at 9 sectors, five in set A and three in set B, each after a reset of four cycles of its own, with set B loaded into every channel after the zero-fill and the streams' first ARs 461 cycles (set A) or 717 cycles (set B) after the reset. ``make -C dv/top tiled-sweep`` runs outside CI 320 more placements in each set, with each port's limit drawn from 8 and 9 and each placement starting at a random cycle of a refresh rotation, and sums them up together with those of ``tiled_streams_limit_9``. In ``random_reads_set_a`` and ``random_reads_set_b`` four best-effort ports read single random sectors of channel 2, non-allocating, each with fewer than 60 reads outstanding, over 20,000 cycles after 2,000 of warm-up.

.. list-table::
   :header-rows: 1

   * - traffic at the ports
     - test
     - set A
     - set B
     - target
   * - one port a channel, sweep of the tiled cubes above, writes then reads
     - ``channel_sweep_utilization``
     - writes 97.0%, reads 98.9% on each of four channels
     - not run
     - 85%
   * - four tiled read streams on one channel, 20 placements
     - ``tiled_streams_set_a``, ``tiled_streams_set_b``
     - 87.9 to 99.2% (mean 93.1%)
     - 83.0 to 97.7% (mean 91.2%), below target at one placement
     - 85%
   * - the same streams at 16 placements each, random start cycle
     - ``tiled_streams_sweep_a``, ``tiled_streams_sweep_b``
     - 84.4 to 98.2% (mean 93.7%), below target at one placement
     - 87.3 to 96.5% (mean 92.6%)
     - 85%
   * - four tiled streams, two of them taking turns at one bank, 24 sectors outstanding per port
     - ``tiled_streams_bank_conflict_24``
     - 97.9% and 95.0%
     - 93.5%
     - 85%
   * - the same with 9 sectors outstanding per port
     - ``tiled_streams_bank_conflict_9``
     - 84.0% and 81.9%, below target
     - 74.9%, below target
     - 85%
   * - four tiled streams with 9 sectors outstanding per port, eight placements after a reset
     - ``tiled_streams_limit_9``
     - 81.7, 83.3, 77.0, 80.7 and 82.4%, below target
     - 85.1, 74.4 and 82.3%, below target
     - 85%
   * - four tiled streams with 8 or 9 sectors outstanding per port, 325 placements in set A and 323 in set B (``make -C dv/top tiled-sweep``)
     - ``tiled_streams_low_limit_a_0`` to ``_7``, ``tiled_streams_low_limit_b_0`` to ``_7``, ``tiled_streams_limit_9``
     - 68.2% at worst, mean 85.3%, below target at 131 placements
     - 71.1% at worst, mean 83.0%, below target at 224 placements
     - 85%
   * - four ports reading random sectors of one channel
     - ``random_reads_set_a``, ``random_reads_set_b``
     - 47.0%, below target
     - 30.8%, below target
     - 50%

At the block's ports the 85% target is met by the cube sweep with one port per channel, and for four tiled streams on one channel it is missed in both timing sets. How far depends mostly on each port's limit of outstanding sectors. In the tests whose limits are drawn from 8 to 24, two placements miss (``tiled_streams_set_b`` 83.0%, ``tiled_streams_sweep_a`` 84.4%). With 8 or 9 sectors outstanding per port 131 of 325 placements miss in set A and 224 of 323 in set B, the worst at 68.2% and 71.1%. Such a port has 8 to 24 sectors in flight, and an unloaded read takes about 45 cycles from the port's AR to its data, so one port supplies well under half a sector a cycle. Each stream reads one bank, and so one bank group, for the 64 sectors of a tile. While the current tiles of three streams lie in one bank group, that group takes a column command every other cycle (``t_ccd_l``) and the fourth port cannot fill the cycles between, so the bus idles for single cycles between column commands to one bank group. These gaps make up 88% of the idle cycles of the set A sweep and 85% of those of set B. Streams in a crowded group advance slowly and so stay in it longer, and the figures of a placement move by several percent when the cycle at which the streams start moves.

When the current tiles of two streams lie in one bank at different rows, the streams take turns at that bank. The share of the read queue per port keeps the waiting stream from filling the queue, which lifts the three placements of ``tiled_streams_bank_conflict_24`` from 89.1%, 82.5% and 86.0% without the share to 97.9%, 95.0% and 93.5%. With 8 or 9 sectors outstanding per port the share also holds ports whose waiting reads are row hits of a crowded bank group, and it lowers about as many placements as it lifts. Over the placements of ``make -C dv/top tiled-sweep``, run once on a copy of the RTL with ``rd_hold`` tied low, the share lifts 53 placements of set A and 36 of set B above 85% and lowers 34 of each set below it. It raises the means from 85.2% to 85.3% (set A) and from 82.6% to 83.0% (set B), lowers the worst placement of set A from 72.1% to 68.2% and raises that of set B from 68.0% to 71.1%.

The figures below are measured by the unit testbench (``make -C dv/dram``) on the reduced build, in the test named in each row, after a 2,000-cycle warm-up. Stream traffic comes from one requester per stream, served round-robin. Each stream may have at most its share of the 32-entry read queue outstanding (8 reads for four streams, 16 for two), counted until its data returns, so a stream that waits on a busy bank never holds back the others. At the block's ports a stream's share is held only once 28 reads wait, and its reads in flight are bounded by its port's limit, which is why the top-level figures above can be lower. The tiled streams read whole 2 KiB tiles in sector order from four random bases, at four placements of 8,000 cycles each. The channel-major sweep reads two cubes in 8 x 2 x 4 tiles for 20,000 cycles, with each cube's tiles consecutive in the channel. Random reads come from one requester that keeps the queue full, over 20,000 cycles.

The cube sweeps place two cubes (64 range sectors, 128 chirps and 32 channels) at random DRAM bases and sweep each in one order with its own requester. Every sector is decoded as the DRAM cube window specifies, channel hash included, and those of channel 0 are sent. Each test runs ten placements of 8,000 cycles, and every placement must meet the target.

.. list-table::
   :header-rows: 1

   * - traffic
     - test
     - set A
     - set B
     - target
   * - four tiled read streams, four placements
     - ``test_util_tiled_a``, ``test_util_tiled_b``
     - 99.1, 99.0, 99.5, 99.4%
     - 97.0, 96.5, 94.5, 99.0%
     - 85%
   * - channel-major sweep in 8 x 2 x 4 tiles, two streams
     - ``test_util_channel_major_a``, ``test_util_channel_major_b``
     - 92.8%
     - 87.7%
     - 85%
   * - range-major cube sweeps in 4 x 4 x 4 tiles, ten placements
     - ``test_util_sweep_range_a``, ``test_util_sweep_range_b``
     - 91.1 to 96.5%
     - 86.1 to 92.8%
     - 85%
   * - chirp-major cube sweeps in 4 x 4 x 4 tiles, ten placements
     - ``test_util_sweep_chirp_a``, ``test_util_sweep_chirp_b``
     - 87.9 to 98.3%
     - 80.8 to 95.2%, below target at 5 placements
     - 85%
   * - channel-major cube sweeps in 4 x 4 x 4 tiles, ten placements
     - ``test_util_sweep_channel_a``, ``test_util_sweep_channel_b``
     - 92.9 to 97.2%
     - 89.5 to 93.2%
     - 85%
   * - channel-major cube sweeps in 8 x 2 x 4 tiles, ten placements
     - ``test_util_sweep_channel_824_a``, ``test_util_sweep_channel_824_b``
     - 86.3 to 96.9%
     - 79.7 to 90.8%, below target at 5 placements
     - 85%
   * - random sector reads
     - ``test_util_random_a``, ``test_util_random_b``
     - 47.2%
     - 30.8%
     - 50%

The random-read figures stay below the target, because it lies above the ceilings worked out above.

The cube sweeps depend on the placement of the two cubes. A sweep comes back to a tile only after the tile's row has been closed, so each visit of four sectors needs its own activate, and a bank then serves at most four sectors per 27 cycles in set B (``t_rcd``, three ``t_ccd_l``, ``t_rtp`` and ``t_rp``). Of the 16 reads a requester may have outstanding, about six are data in flight, so each requester has two or three visits queued. The bus stays full only while those visits fall in different banks. A step of a channel-major sweep in 8 x 2 x 4 tiles visits four tiles of channel 0, and a column of a chirp-major sweep in 4 x 4 x 4 tiles visits sixteen. When the tiles of the two cubes share banks at different rows, the queued visits cover too few banks, and set B falls to about 80%. Which banks a cube uses follows from its DRAM base. Two bases whose difference folds to zero in the bank hash (row bits k and k + 4, for example) put the cubes on the same banks, and a chirp-major column of sixteen tiles uses every bank under any mapping, so no fixed bank mapping avoids the case. The two set B tests therefore stay in the suite, marked expected to fail.

DRAM model
~~~~~~~~~~

The testbench DRAM model (glg_dram_model) connects to the pins of one channel and takes the same timing set as that channel's scheduler. The top-level testbench has one model per channel. It keeps the contents of every written sector with a poison bit per half, returns read data exactly ``rl`` cycles after RD with each half's poison bit (or an injected error) as that half's ``dram_rerr`` bit, and takes write data exactly ``wl`` cycles after WR under the byte mask, updating the poison bits as the requests section gives. A sector never written reads as zero. The model takes commands and data only at rising edges with ``rst_n`` high. A reset of the block clears the pending data transfers, because the PHY adapter shares ``rst_n``, but the DRAM itself is not reset. The model therefore keeps the contents, the state of every bank and the time of every command, and checks the commands after a reset against those before it. The first command to each bank after reset must be a PRE, and the refresh deadline of the bank restarts at that PRE.

Every rule of the timing table, every command to a bank in the wrong state, every missed refresh deadline and every misplaced write data beat is counted in ``violations`` and reported with ``$error``. ``first_violation`` keeps the code of the first one. ``data_cycles`` counts cycles with data on the bus, and ``cycle_count`` counts clock cycles. A row command that does not match the row the scheduler meant cannot be seen at the pins, so the testbench catches it by comparing read data.

.. list-table::
   :header-rows: 1

   * - code
     - violation
   * - 1
     - command to a bank before its first precharge after reset
   * - 2, 3
     - ACT or REF to an open bank
   * - 4
     - RD or WR to a closed bank
   * - 5 to 8
     - ``t_rcd``, ``t_rp``, ``t_ras``, ``t_rc``
   * - 9, 10, 11
     - ``t_rrd_s``, ``t_rrd_l``, ``t_faw``
   * - 12, 13
     - ``t_ccd_s``, ``t_ccd_l``
   * - 14, 15, 16
     - ``t_wtr_s``, ``t_wtr_l``, ``t_rtw``
   * - 17, 18, 19
     - ``t_wr``, ``t_rtp``, ``t_rfcpb``
   * - 20
     - bank not refreshed within its deadline
   * - 21, 22
     - write data missing, or present without a WR
   * - 23
     - read and write data on the bus in one cycle

A backdoor lets the testbench reach the contents directly. On a rising edge, ``bd_op`` = 1 writes ``bd_data`` and the two half flags ``bd_poison`` to sector ``bd_dsec`` and clears its read errors, 2 sets a read error on each half whose ``bd_halves`` bit is set and 3 clears them, and ``bd_clear`` erases all contents. ``bd_rdata``, ``bd_rpoison`` and ``bd_rerr`` (two bits each for the flags) show the sector at ``bd_dsec`` one cycle later. A write through the pins that covers a whole half also clears that half's read error, and one that covers part of a half keeps it. The top-level testbench ties ``bd_op`` and ``bd_clear`` to zero when it does not use them.
