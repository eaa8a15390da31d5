Glenelg-MSS interface specification
===================================

Glenelg-MSS is the memory subsystem of a cascaded imaging-radar processor. Twelve AXI4 subordinate ports reach four memory partitions. Each partition holds 2 MiB of SRAM, split at run time between radar-cube scratchpad and a 16-way sectored write-back cache over the partition's two DRAM channels. The cache of a partition is two slices, each over one channel, and both slices share the partition's data array and cache ways. Reserved ports read and write the scratchpad at an exact latency, driven by a per-partition slot table that is re-anchored at every chirp start. This document specifies what is seen at the block's ports and registers. It is the reference for the RTL and for the transaction-level model of the testbench.

Clocking, reset and builds
--------------------------

The block has one clock (``clk``, 400 MHz) and one synchronous active-low reset (``rst_n``). Every output is driven from a register or from reset-known logic. The DRAM PHY adapter shares ``rst_n``.

Two builds are shipped. Their sizes come from the package ``glg_pkg`` and the define ``GLG_REDUCED``.

.. list-table::
   :header-rows: 1

   * - parameter
     - full build
     - reduced build
   * - AXI ports (``NUM_PORTS``)
     - 12
     - 4
   * - partitions (``NUM_PARTS``)
     - 4
     - 2
   * - DRAM channels, two per partition (``NUM_CHANS``)
     - 8
     - 4
   * - SRAM per partition
     - 2 MiB (16 ways x 1,024 sets x 128 B)
     - 32 KiB (16 ways x 16 sets x 128 B)
   * - sets per cache slice (``SLICE_SETS``)
     - 512
     - 8
   * - rows per quadrant (``ROWS``)
     - 16,384
     - 256
   * - DRAM per channel
     - 2 GiB
     - 64 MiB
   * - DRAM linear window
     - 16 GiB
     - 256 MiB

After ``rst_n`` is released, each partition zero-fills its SRAM with whole-row writes (one row per quadrant per cycle, ``ROWS`` cycles) and invalidates every tag. No AXI port raises AWREADY, WREADY or ARREADY before every partition has finished, and no transfer is accepted while ``rst_n`` is low. The APB port is usable from the first cycle after reset. Initialization logs no error. The status register shows when initialization is done.

A reset clears all control state: queues, reorder buffers, outstanding transactions, the active and shadow register sets (to their reset values), counters and error logs. SRAM contents after reset are zero. DRAM contents are kept by the DRAM devices. The reset reaches every channel in the same cycle, and the scheduler of each channel, once that channel is enabled, precharges every bank and restarts refresh before its first activate, independently of the other channels. Transactions in flight at reset are lost, and the initiators must be reset with the block.

Ports
-----

Per-port AXI signals are packed arrays indexed by port number (``s_axi_awaddr[p]`` is port p's AWADDR). Per-channel DRAM signals are packed arrays indexed by channel number c, from 0 to ``NUM_CHANS`` - 1 (``dram_col_valid[c]``). Channel c belongs to partition c >> 1 as its cache slice c[0].

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width per port or channel
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``s_axi_aw*``: valid, ready, id, addr, len, size, burst, cache, user
     - in (ready out)
     - id 8, addr 40, len 8, size 3, burst 2, cache 4, user 4
     - write address; AWUSER is the atomic opcode
   * - ``s_axi_w*``: valid, ready, data, strb, last
     - in (ready out)
     - data 256, strb 32
     - write data
   * - ``s_axi_b*``: valid, ready, id, resp, user
     - out (ready in)
     - id 8, resp 2, user 64
     - write response; BUSER is the atomic's old value
   * - ``s_axi_ar*``: valid, ready, id, addr, len, size, burst, cache
     - in (ready out)
     - as AW
     - read address
   * - ``s_axi_r*``: valid, ready, id, data, resp, last, user
     - out (ready in)
     - data 256, resp 2, user 1
     - read data; RUSER[0] is the poison flag
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``
     - in
     - paddr 16, pwdata 32, pstrb 4
     - APB4 requester signals
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - prdata 32
     - APB4 completer signals
   * - ``chirp_start``, ``frame_start``
     - in
     - 1
     - one-cycle pulses from the radar timing engine
   * - ``time_now``
     - in
     - 64
     - time from the radar timing engine, captured at each pulse
   * - ``dram_row_valid``, ``dram_row_cmd``, ``dram_row_bank``, ``dram_row_addr``
     - out
     - cmd 2, bank 4, row 16 (11 reduced)
     - row command (0 ACT, 1 PRE, 2 per-bank REF)
   * - ``dram_col_valid``, ``dram_col_write``, ``dram_col_ap``, ``dram_col_bank``, ``dram_col_addr``
     - out
     - bank 4, addr 6
     - column command (RD or WR, with auto-precharge when ``ap``)
   * - ``dram_wvalid``, ``dram_wdata``, ``dram_wmask``, ``dram_wpoison``
     - out
     - data 256, mask 32, poison 2
     - write data, WL cycles after its WR, with a poison flag per 16-byte half (bit h for half h). A mask covering a whole half sets that half's poison to its ``dram_wpoison`` bit, a mask covering part of a half keeps it and ORs the bit in
   * - ``dram_rvalid``, ``dram_rdata``, ``dram_rerr``
     - in
     - data 256, err 2
     - read data, RL cycles after its RD, with an error flag per 16-byte half
   * - ``irq_error``, ``irq_deadline``
     - out
     - 1
     - level interrupts
   * - ``safety_alarm``
     - out
     - 1
     - lockstep, table parity or ownership error, for a fault collector (see Lockstep checks)

The AXI ports have no AxLOCK, AxPROT, AxQOS or AxREGION signals. Exclusive accesses are therefore performed as normal accesses and answered OKAY. AxCACHE bits 3 and 2 select allocation for DRAM space: an access with either bit set allocates on a miss, otherwise it is non-allocating. The other AxCACHE bits are ignored.

Address map
-----------

Addresses are 40 bits. A sector is 32 bytes, and every AXI beat belongs to one sector. The windows below are decoded per beat. An address that falls in no window, or in a part of a window that the rules below exclude, is answered DECERR without reaching a partition.

.. list-table::
   :header-rows: 1

   * - window
     - base
     - size
     - target
   * - DRAM linear
     - 0x00_0000_0000
     - 16 GiB (256 MiB reduced)
     - all channels, interleaved every 2 KiB
   * - scratchpad k
     - 0x10_0000_0000 + k x 0x20_0000
     - 2 MiB
     - partition k, below its scratchpad size
   * - SRAM cube k, order o
     - 0x20_0000_0000 + (4k + o) x 0x4000_0000
     - 1 GiB
     - partition k scratchpad, cube layout k
   * - DRAM cube k, order o
     - 0x30_0000_0000 + (4k + o) x 0x4000_0000
     - 1 GiB
     - cube k in DRAM tiles, then as DRAM linear

Window indices k at or above ``NUM_PARTS`` and order 3 are DECERR.

DRAM linear
~~~~~~~~~~~

Let x = addr[L-1:11] be the index of the 2 KiB chunk, with L = 34 (28 reduced) and n = log2(``NUM_CHANS``), which is 3 (2 reduced). The channel is the XOR of all n-bit groups of x, starting at bit 0 (the last group is zero-extended). The channel-local sector address is ``dsec = {x >> n, addr[10:5]}``, 26 bits (21 reduced). Each chunk therefore lies whole in one channel, and consecutive chunks rotate over all channels of the block.

For example, in the full build the chunk at 0x00_0000_3800 has x = 7 and lies in channel 7, the chunk at 0x00_0000_4000 has x = 8, whose groups 0 and 1 fold to channel 1, and its first sector has dsec = 0x40.

Channel c is cached by slice c[0] of partition c >> 1. A DRAM-space sector therefore goes to partition c >> 1 and to the DRAM-space lane of slice c[0] there (the ``slice`` field of the sector request, zero for scratchpad and SRAM cube sectors). A compressed pair is one DRAM sector, so it has one slice.

Scratchpad
~~~~~~~~~~

The scratchpad of partition k is its ways 0 to S-1, where S is the split (an even number of ways from 0 to 16). Its rows are 0 to S x ``SETS`` - 1. Scratchpad sector n (window offset >> 5) is valid when n < 4 x S x ``SETS``, lies in row n >> 2 and in quadrant n[1:0] XOR row[1:0]. Other sectors of the window are DECERR.

Cube layout
~~~~~~~~~~~

The cube layout of partition k sets the range bins B (128 to 1,024, a power of two), chirps C (64 to 512, a power of two), virtual channels V (1 to 256, any value), the element size E (4 or 8 bytes), a block of the cube held in the scratchpad, the base row, the DRAM base and the DRAM tile shape. A range sector holds 32 bytes of range bins, so there are R = B x E / 32 range sectors (16 to 256). Sector coordinates are (r, c, v) with r < R, c < C and v < V.

A cube window address holds the sector coordinates as bit fields above the 5-bit byte offset, innermost first. The field widths are log2 R, log2 C and ceil(log2 V) (zero for V = 1).

.. list-table::
   :header-rows: 1

   * - order o
     - name
     - fields from bit 5 upward
   * - 0
     - range-major
     - r, v, c
   * - 1
     - chirp-major
     - c, r, v
   * - 2
     - channel-major
     - v, r, c

Address bits above the three fields (up to bit 29) must be zero, and each coordinate must lie inside the cube. A sweep of the cube in any order is therefore a plain INCR burst in that order's window.

SRAM cube. The scratchpad holds a block of the cube, given by a start and an extent on each axis: r0 and RN = 2^j (4 to 256 range sectors), c0 and CN, v0 and VN. A coordinate outside the block is DECERR. Relative to the block, with r' = r - r0, c' = c - c0 and v' = v - v0, the dense index is n = (c' x VN + v') x RN + r'. The sector lies in row ``base_row + (n >> 2)``, which must be below the scratchpad size (S x ``SETS`` rows), or the access is DECERR. Its quadrant is

   quad = {n[0], n[1]} XOR c'[1:0] XOR v'[1:0]

For the supported extents (RN of 4 or more) n[1:0] equals r'[1:0]. The register accepts an RN of 1 or 2, which is not supported for sweeps, and the quadrant is then still taken from the swapped low bits of n.

The low index bits enter the skew swapped. With the plain form (n[1:0] XOR c'[1:0] XOR v'[1:0]) a channel-major sweep of two channels demands one quadrant four times in eight cycles at every chirp boundary and needs a booking window of 11 cycles. With the swapped form, over every supported layout and every block extent, four ports that each sweep the whole block in one of the three orders book every sector at most 8 cycles after the earliest bank cycle of its window, one cycle inside the 9-cycle window. The analysis is run by ``dv/analysis/booking_lag.py`` on the reference model's booking algorithm. It holds for tables in which each sweeping port keeps the same rotating slot in every entry. Tables whose entries move a port between rotating slots shift its quadrant phase and are not conflict-free for sweeps. Ports that share the runs of one block, each taking some of its bursts, can conflict.

DRAM cube. The tile shape gives power-of-two extents 2^tr, 2^tc and 2^tv in range, chirp and channel, with tr + tc + tv = 6, so a tile is 64 sectors, one 2 KiB DRAM row. With RT = R >> tr and VT = ceil(V / 2^tv), the tile index is T = ((c >> tc) x VT + (v >> tv)) x RT + (r >> tr), and the offset in the tile is u = ((c mod 2^tc) x 2^tv + (v mod 2^tv)) x 2^tr + (r mod 2^tr). The sector's DRAM linear address is ``dram_base + T x 2048 + u x 32``, which is then decoded as DRAM linear. An address beyond the DRAM linear window is DECERR. A tile extent larger than the cube on its axis is not supported: the registers do not reject it, and such a cube aliases in DRAM.

Mode binding. Every beat of a burst decodes with the modes (split and cube layout) that were active at the burst's address handshake, even when a frame start applies new modes while the burst is in progress. A burst must complete within one frame period.

Compressed DRAM cubes
~~~~~~~~~~~~~~~~~~~~~

A DRAM cube can be stored compressed at a fixed ratio of 2:1 in block floating point, so that a sweep of a cube spilled to DRAM moves half the DRAM bytes. COMPRESS (CUBE0 bit 21) selects it for DRAM cube k. It is part of the cube layout, so it is shadowed, applied by a frame start and bound to each burst at its address handshake. SRAM cube windows, the scratchpad and DRAM linear are never compressed.

Block. Each 32-byte cube sector is one block, and its compressed form is one 16-byte half of a 32-byte DRAM sector. With an element size of 4 bytes the block is 16 signed 16-bit components, component j in sector bytes 2j and 2j + 1 (I and Q of eight elements); with 8 bytes it is 8 signed 32-bit components, component j in bytes 4j to 4j + 3. All values are little-endian. Let M be the mantissa width (7 and 15) and emax the largest exponent (9 and 17), so that M + emax is the component width.

Encoding. Let w be the smallest two's complement width that holds every component of the block (1 for a block of zeros), and e = max(0, w - M) the shared exponent. For e = 0 each mantissa is its component. For e > 0 the mantissa of component x is (x >>> e) + x[e - 1], computed in M + 1 bits so that it cannot wrap. This rounds half up (towards plus infinity). When the sum is 2^(M-1), the largest M-bit value plus one, the mantissa is saturated to 2^(M-1) - 1. No other sum leaves the M-bit range.

Decoding. The exponent field is read as min(field, emax), so a field above emax, which only a half written through DRAM linear can hold, decodes as emax. Each component is its mantissa, sign-extended, shifted left by the exponent, with zeros in the low bits. It fits the component width exactly. A component that was rounded returns within 2^(e-1) of the value written, a saturated one within 2^e, and every component of a block with e = 0 returns exactly.

Half layout. Bit i of a half is bit i mod 8 of its byte i / 8. Unused bits are written as zero and ignored on reading.

.. list-table::
   :header-rows: 1

   * - element size
     - exponent
     - mantissa j
     - unused
   * - 4 bytes (16 x 7 + 4 = 116 bits)
     - bits 3:0
     - bits 4 + 7j + 6 : 4 + 7j, j = 0 to 15
     - bits 127:116
   * - 8 bytes (8 x 15 + 5 = 125 bits)
     - bits 4:0
     - bits 5 + 15j + 14 : 5 + 15j, j = 0 to 7
     - bits 127:125

Addressing. For tile T and offset u in the tile, as for an uncompressed DRAM cube, the block lies in the DRAM sector at DRAM linear address ``dram_base + T x 1024 + (u >> 1) x 32``, in half u[0] (bytes 0 to 15 for half 0, 16 to 31 for half 1), and that address is decoded as DRAM linear. A compressed tile fills half a 2 KiB row, and tiles 2j and 2j + 1 share one row. The two blocks of a DRAM sector are neighbours along the innermost axis of the tile that has an extent above one (range, then channel, then chirp). Through DRAM linear the same bytes read and write uncompressed, which is how a DMA moves a compressed cube between chips.

Port rules. A write beat into a compressed cube must be a full sector: AWSIZE 5 and all 32 WSTRB bits set. Any other beat is not written, gets SLVERR and is reported as an error event with its address, and the rest of the burst is performed. An atomic to a compressed cube is malformed (SLVERR, no effect, reported). Reads of any size, burst type and alignment are allowed, and each beat returns its byte lanes of the decompressed block.

Pairs. The beats of a burst to a compressed cube are grouped in order from the first beat: a beat and the beat after it form a pair when the first is not already the second of a pair, both decode without error to the two halves of one DRAM sector (in either order), and, for a write, both are full sectors. Any other beat is single.

* A write pair is one DRAM-space sector write of the two encoded blocks with all 32 mask bits set. A single write beat is a sector write of its encoded block in its half, with the 16 mask bits of the other half clear.
* A read pair is one DRAM-space sector read, whose data serves both beats. A single read beat is a sector read.

A pair takes one of the 64 read or 64 write sectors in flight of its port, and its acknowledgement or read data completes both beats. A beat that the port answers itself (DECERR, a beat that is not a full sector, a malformed atomic) is complete when it is answered. Where the specification counts sectors in flight, as in the hand-over drain, a pair is one sector request whose two beats are done together. The stream byte counters count the AXI bytes of every beat, as for any access. Behind the port a pair or a single beat is an ordinary DRAM-space sector request, and the crossbar, the cache, the miss entries and the DRAM scheduler treat it as any other, so ordering, allocation and hand-over rules are unchanged. Sweeps whose beats pair therefore take one sector request, one tag lookup and at most one DRAM access per two cube sectors, allocating or not, and a partition's DRAM-space lane carries two cube sectors a cycle. A port moves one W beat and one R beat a cycle to and from a compressed cube, as to any other window.

Latency. A compressed beat that is not the last of its burst, and not the second of a pair, waits until the next beat of the burst is decoded (and, for a write, its W beat taken), whether or not the two pair. A pair's sector request therefore leaves when both beats are decoded and, for a write, both W beats taken. The encoder adds two cycles to the time from the W handshake of a compressed beat to its sector request, and the decoder one cycle to the time from the read data of a compressed sector reaching the port to its R beat. A port sends its write sectors in beat order, so a write beat that follows compressed beats leaves after their sector requests, and an R beat that follows a compressed beat is valid no later than its own latency or the cycle after the beat before it is taken, whichever is later. Uncompressed accesses on a port without compressed traffic keep their latency.

Poison. DRAM data carries a poison flag per 16-byte half (``dram_wpoison`` and ``dram_rerr`` have two bits, bit h for half h). A DRAM write whose mask covers all 16 bytes of a half sets that half's flag to the write's flag for that half, and a write that covers part of a half keeps the flag and ORs the write's flag in. A cache fill marks as poisoned only the granules of the halves whose read error is set, a write-back sets each half's flag when any granule of that half holds poison, and a partition's read data carries a poison flag per half. An uncompressed read beat gets SLVERR with RUSER[0] set when either half of its sector is poisoned, as for any sector. A compressed read beat gets SLVERR with RUSER[0] set when its own half is poisoned, and its R data is then zero, and it is not affected by the other half. One error therefore costs one block, and rewriting a block clears its poison whether the write was paired, allocating or not.

Transactions
------------

Every AXI burst type is supported: INCR, WRAP and FIXED, with narrow and unaligned transfers, AxLEN up to 255 and no 4 KiB boundary check. The port splits each burst into one sector request per beat. Write beats use WSTRB as given. Sectors of one burst can go to different partitions or windows, and each is decoded alone. A read beat's RRESP is its own sector's response. A read beat whose sector holds any poisoned granule gets SLVERR with RUSER[0] set, even when its byte lanes avoid that granule. A read beat of a compressed DRAM cube looks only at the half that holds its block. A write's BRESP is DECERR if any beat was DECERR, else SLVERR if any beat was SLVERR, else OKAY.

A port raises WREADY only for beats of a burst whose AW handshake has completed. An AxSIZE above 5 is treated as 5. Each port holds up to 64 read sectors and 64 write sectors in flight. R and B return transactions in AXI order within an ID. Transactions with different IDs may complete out of order. The beats of one read burst are never interleaved with another burst's beats. Read sectors take the 64 places in AR order, and a read burst is chosen to return once its first beat has data. A burst that still waits for places for some of its sectors is not chosen while any read burst accepted before it waits to be chosen, because only the older burst's return can free those places. A burst that needs more than 64 places therefore starts on R only after every read burst accepted before it has been chosen. A port accepts at most one sector per cycle in each direction, so it moves 32 bytes a cycle each way. A best-effort port sustains this rate with back-to-back single-beat bursts and any mix of IDs (one AR, one AW and one W beat a cycle, and one R beat and one B response a cycle), as long as the partitions take its sectors without waiting. The rate of a reserved port is given under the reserved class.

Atomics
~~~~~~~

A write with a nonzero AWUSER is an atomic. It must be a single beat (AWLEN 0) of 4 or 8 bytes (AWSIZE 2 or 3), naturally aligned, and address a scratchpad, SRAM cube, DRAM linear or DRAM cube window. Its operand is in the addressed byte lanes of WDATA. Compare-and-swap compares memory with the addressed lanes and, when they are equal, stores the lanes 16 bytes above (wrapping in the sector). WSTRB is ignored. The B response returns the old value on BUSER, zero-extended for 4-byte atomics, and zero when the atomic gets an error.

.. list-table::
   :header-rows: 1

   * - AWUSER
     - operation
   * - 0
     - plain write
   * - 1
     - add (modulo 2^32 or 2^64)
   * - 2, 3
     - signed min, signed max
   * - 4, 5
     - unsigned min, unsigned max
   * - 6
     - swap
   * - 7
     - compare-and-swap
   * - 8 to 15
     - malformed

A malformed atomic (bad opcode, length, size or alignment) takes its W beats, never reaches a partition, has no effect and gets SLVERR (DECERR if its address does not decode). An atomic to a granule holding poison gets SLVERR and leaves it poisoned.

Ordering
--------

Requests to one sector are performed in the order in which they reach its partition, whatever path they take (atomics and partial writes included). A port sends its read sectors and its write and atomic sectors to the partitions as two separate request streams. Requests of one stream to one sector reach the partition in issue order, because they share one lane. Between a port's reads and its writes, the order at one sector is free until the write's B response, as in AXI. A read whose AR handshake follows the B handshake of a write returns that write's bytes, and a read issued earlier may return the sector as it was before or after the write. Between ports, the order at one sector is the crossbar's arbitration order and is free. The reference model therefore accepts, for a read racing writes from other ports or writes of its own port whose B response has not been given, any value that some serialization consistent with the issue order of each stream produces. Atomics to one word from several ports all take effect, in some order, and each returns the value before its own operation.

Errors
------

.. list-table::
   :header-rows: 1

   * - condition
     - response
     - interrupt
   * - unmapped address, coordinate outside the layout or block
     - DECERR
     - error
   * - reserved misuse, malformed atomic
     - SLVERR, no effect
     - error
   * - single-bit ECC error (access or scrub)
     - data corrected, counted
     - error, maskable
   * - double-bit ECC error or DRAM read error
     - SLVERR with RUSER[0] set, on time
     - error
   * - partial write or atomic to a poisoned granule
     - SLVERR, the write changes nothing
     - error
   * - reserved conflict cycle, late reserved response, no grant
     - response as late as it must be
     - deadline
   * - byte count of a stream over its per-chirp quota
     - none
     - deadline

A port reports every DECERR and SLVERR it returns as an error event with the beat address, including a partial write or atomic refused because of poison. A write reports one event for each beat that is DECERR or SLVERR, although its burst has one BRESP. A read beat answered SLVERR because its sector returned poison, a DRAM read error or a row in hand-over is an event too, on a best-effort or a reserved port, and each beat of a compressed pair counts on its own. A reserved event carries the address of its sector. Every such beat adds exactly one to ERR_COUNT_DECERR or ERR_COUNT_SLVERR, also when a port has several in one cycle, as the error log of the register reference describes. Each DRAM channel reports every read whose error flag is set on either half (a fetch or an uncached read) as an error event of that channel, with the DRAM linear address of the sector. The DRAM linear decode of that address gives the channel and its dsec. A partition reports its own events (ECC), and its two channels report theirs separately.

SRAM data is protected per 32-bit granule by a (39,32) Hsiao SECDED code. Check bit cN is the XOR of the data bits in its row.

.. list-table::
   :header-rows: 1

   * - check bit
     - data bits
   * - c0
     - 0 to 13
   * - c1
     - 0 1 2 3 14 to 23
   * - c2
     - 0 4 5 6 7 14 15 16 17 24 to 28
   * - c3
     - 1 4 8 9 10 14 18 19 20 24 25 29 30 31
   * - c4
     - 5 8 11 12 15 18 21 22 24 26 27 29 30
   * - c5
     - 2 6 9 11 13 16 19 21 23 26 28 29 31
   * - c6
     - 3 7 10 12 13 17 20 22 23 25 27 28 30 31

A zero syndrome means no error. A syndrome equal to the column of one data bit or one check bit is corrected. Any other syndrome is uncorrectable, and the granule reads as poisoned with zero data. A quadrant row is 4 banks of 78 bits. Bank j holds sector bytes 8j to 8j+7 as granule 2j in bits 38:0 and granule 2j+1 in bits 77:39, and each codeword holds data in bits 31:0 and check bits in bits 38:32.

A double-bit error is kept as poison wherever the data moves. The poison code is zero data with all seven check bits set, which decodes as uncorrectable even with one more bit flipped. An RMW or scrub that reads an uncorrectable granule writes it back with the poison code, and a full-granule write clears it. Reading the poison code returns poisoned data but logs no new double-bit event. An RMW writes only the granules it changes, and also rewrites granules read with a single-bit error (corrected) or a fresh double-bit error (as poison). A partial write or atomic that gets SLVERR changes no data but still makes those rewrites. DRAM write data carries a poison flag per 16-byte half, set when any granule of the half holds poison, and the DRAM returns it as its read error flag of that half.

Each quadrant scrubs one row every SCRUB_INTERVAL cycles, walking its rows with its own pointer. A scrub request that has waited more than 255 cycles goes ahead of other best-effort requests to its quadrant. Every bank access that reads a row (a read, reserved read, RMW read or scrub) and finds a single-bit error or a fresh double-bit error in any granule is one ECC event of each class found, however many granules are in error. An event carries the address of the first granule in error (the scratchpad window address of its row and quadrant, plus four times the granule index). A partition reports the events of its four quadrants in one cycle together, with a count per class and the address of the lowest-numbered quadrant with an event, so no event is merged or lost.

Reserved class
--------------

A port is reserved or best-effort, by a shadowed register. A reserved port may address only the scratchpad and SRAM cube windows, and its reads and writes have an exact latency.

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - AR handshake of a reserved read
     - t
   * - first R beat valid (RVALID high)
     - t + 16
   * - beat k valid, RREADY held high
     - t + 16 + k
   * - last W handshake of a reserved write
     - t
   * - B valid
     - t + 12

A reserved port raises ARREADY only in a cycle in which sector 0 of the waiting burst can be booked, so the handshake cycle t is chosen by the block, and the latency is counted from it. Sector k of a read is booked at t + k. AWs are accepted ahead of their data, and WREADY is high only in a cycle in which the next beat can be booked. Each sector is performed in the bank on one bank cycle in the window t + 3 to t + 11 of its booking cycle t (9 cycles). It takes the earliest bank cycle of the window on which its port is granted the sector's quadrant and that the port has not already booked.

A reserved port books at most one read sector and one W beat per cycle, and it reaches that rate whenever the sectors find grants, apart from the cycle after a single-beat read burst and the one-cycle holds given below for a read and a W beat of the same cycle. Every read sector is decoded before it is booked, and the decode of the first sector of an AR takes five cycles. Because the next AR is only seen after the handshake of the current one, the port also decodes in advance the sectors that follow the sector of the last beat of each read burst, as one run of consecutive sectors with the modes active at the time. An AR continues the previous read burst of its port when it starts in the sector after the sector of that burst's last beat, and it has a single beat or is an INCR burst with an AxSIZE of 5 or more. The first AR after reset, and the first after the port becomes reserved, does not continue. The port tests whether an AR continues in the first cycle it is valid and registers the result, so ARREADY depends on no AR signal of the same cycle. For an AR first valid in cycle a, whose previous read burst had its last sector booked in cycle L, the handshake is in the first cycle in which sector 0 can be booked that is at or after L + 1 and at or after a + 1 for a continuing AR, or a + 5 for any other AR. No AR is therefore accepted in the first cycle it is valid. A non-continuing AR waits at most 5 cycles beyond the first cycle in which its sector 0 could be booked, as long as sector 0 can still be booked in cycle a + 5. No AR is accepted in the first five cycles with the modes of a frame start (t + 2 to t + 6 for a pulse in cycle t), because the decodes made with the previous modes are discarded, and an AR waiting at that point counts as first valid in cycle t + 2, and the no-grant count of its sector 0 starts again. A port also holds back its next AR while 31 of its read bursts have not returned their last beat. Taking a as the cycle after the last beat of one of them is taken, such an AR is accepted no earlier than the rule above gives and no later than it gives for a non-continuing AR. Sweeps in bursts of two or more beats, in the scratchpad or in any order window, move one read sector a cycle, because the next AR is tested while the current burst books its second sector, and each burst returns its first R beat exactly 16 cycles after its handshake. A single-beat burst followed by a continuing AR costs one cycle, so back-to-back single-beat reads move one read sector every two cycles. Write beats are decoded in order from the queued AWs, so back-to-back single-beat writes move one W beat a cycle at any addresses, each with its B response exactly 12 cycles after its W handshake. A port that owns two rotating slots in a partition can book one read and one write there every cycle.

A reserved request that is not allowed is answered at exactly the reserved latency without touching a bank: DECERR for an address that is unmapped or outside the layout or block, SLVERR for DRAM space, an atomic, a row in hand-over, or a partition whose active table gives the port no rotating slot. A write beat whose strobes cover part of a 32-bit granule writes its whole granules, leaves the partial ones unchanged and gets SLVERR.

The reads of a port book in order, and so do its write beats: a sector is booked only after the one before it, and only inside its own window of the cycle in which it books. A later sector that finds no grant in its window is a reserved conflict. It is booked on the first granted bank cycle, its beat and those after it are late, each conflict cycle is counted, and the deadline interrupt is raised. A sector that finds no grant of its port for its partition and quadrant in its window for 4 x L x D cycles in which it is offered is answered SLVERR (four table periods, so that short tables still show every quadrant). Cycles in which the port's grants are only taken by its own bookings do not count. A reserved port that holds RREADY or BREADY low delays its own later responses, each late cycle is counted, and the deadline interrupt is raised. Nothing else can delay a reserved response.

Conflicts are counted on sectors after the first. Waiting for sector 0 of a read, or for the first W beat of a write, is not a conflict, because the latency counts from that handshake. Sector 0 of a read is offered from the first cycle in which its AR could be accepted by the rules above. A sector given up for lack of a grant in its next offered cycle g is not performed and pulses the no-grant event, and its waiting cycles before g count as conflict cycles. Its R beat carries SLVERR and is valid at the latest of t + 16 + k, g + 16 and the cycle after beat k - 1 was taken, and a given-up W beat makes the write's BRESP SLVERR. A late cycle is a cycle in which an R or B beat whose due cycle has come is not on the bus. A reserved read of a poisoned granule returns SLVERR with RUSER[0] set, on time. A reserved port books a read sector only while fewer than 32 of its read beats are booked and not yet taken, and takes the last W beat of a write only while fewer than 17 of its writes have their last W beat taken and their B handshake still to come. Both counts include the beat or response on the bus, and writes that are not allowed, which the port answers itself, count too. Earlier W beats of a write are taken regardless. While RREADY or BREADY is held low and these counts fill, booking of further sectors stops, and the slip counts as late.

With conflicts or backpressure, beat k of a read is valid at the latest of t + 16 + k, b_k + 5 (b_k being sector k's bank cycle) and the cycle after beat k - 1 was taken. The conflict count of a read burst grows by the number of cycles its last beat is later than its first beat already was, and late cycles are counted against these conflict-shifted cycles, so a conflict alone is never late. A reserved AR waiting when a frame start applies new modes is decoded again with the new modes, and the cycle of its handshake is then chosen by the block as usual.

When a read sector and a W beat of one port book in the same cycle, the read sector chooses first, except that sector 0 of a burst chooses after the W beat when that beat was already offered in the previous cycle (WVALID high without a handshake) or when ARVALID was low in the previous cycle. ARREADY never depends on the W channel and WREADY never depends on the AR channel, so each ready leaves room for the side that chooses first, whether or not that side is offered. An AR is therefore accepted only if its sector 0 can be booked after a W beat that chooses first, once that beat is decoded. A beat after the first of a write is decoded by the cycle after the beat before it is taken. On a port with no write in progress, the first beat of a write can be taken from the sixth cycle after its AW handshake. The first beat of any other write can be taken from the later of the sixth cycle after its AW handshake and the cycle after the last beat of the write before it is taken. A decoded first beat of a write that is not offered chooses first in the cycle after ARVALID was low, but it never holds an AR, because that is the first cycle in which the AR is valid. A W beat that chooses second is taken only if it can also be booked after the read sector at the head of the port, which for sector 0 is the sector 0 of a waiting AR or the decoded sector that would continue the previous read burst, whether or not an AR is valid. Such a W beat can be held for one cycle although it could be booked. The bank cycles follow the handshakes made, so each side chooses after the other only if the other is taken in the same cycle.

A port changes class only at a frame start that applies the CLASS set. Every AR and AW has the class of its port in the cycle of its address handshake, and it keeps that class until its response. For a frame start pulse at the block's input in cycle t that changes the class of a port, an AR or AW taken in cycle t + 2 or earlier still has the old class. This is one cycle later than the other modes. From cycle t + 3 the port takes no AR or AW until every burst of the old class has its response, and it takes addresses of the new class from cycle s, the later of t + 5 and c + 3, where c is the cycle in which the last R beat or B response of the old class is taken.

A burst of the old class completes under the rules and latency of that class. W beats follow their AWs in order, so each W beat has the class of its AW, also when it is given after the frame start. A reserved read of the old class still returns its first R beat exactly 16 cycles after its AR, and a reserved write returns B exactly 12 cycles after its last W beat.

An AR or AW still waiting in cycle t + 3 is a request of the new class and is handled entirely by its rules. On a port that becomes best-effort it is served as best effort after every reserved response of the port. On a port that becomes reserved it is booked as reserved and counts as first valid in cycle s. The first AR does not continue any earlier burst, so with nothing else in the way it is accepted in the first cycle from s + 5 in which its sector 0 can be booked. A waiting DRAM-space read is then answered SLVERR at the reserved latency. Every accepted request gets exactly one response, at the latency of its class.

If a later frame start in cycle t' restores the old class and t' + 3 is before s, the change is dropped and the port takes addresses of its old class again from cycle t' + 3. On a reserved port the next AR is then accepted within the bounds given above for an AR held back at 31 open read bursts, taking a as the later of t' + 3 and the cycle in which it was first valid.

Slot table
~~~~~~~~~~

Bank cycles count from the first cycle after reset (bank cycle 0). Each partition has a slot table of 64 entries, a length L (1 to 64) and a slot duration D (1 to 256 cycles). Entry e names, for each of four rotating slots v, no owner or one reserved port. Rotating slot v of bank cycle b is physical quadrant (v + b) mod 4. The rotation phase counts from reset and is never re-anchored, so a port owning one rotating slot gets one quadrant a cycle and every quadrant once in four cycles.

The slot index advances every D bank cycles and wraps after entry L - 1. A chirp start or frame start pulse at the block's input in cycle t re-anchors the index so that entry 0 begins on bank cycle t + 16. Bank cycles before t + 16 keep the old index. A frame start also applies armed shadow sets, and a new slot table, length and duration take effect on bank cycle t + 16 exactly. A later pulse never cancels an earlier one, so bank cycle x follows the latest pulse t with t + 16 <= x. After reset, entry 0 begins on bank cycle 0, and since the reset table is empty no bank cycle has an owner until a frame start applies a table.

A best-effort access never touches a quadrant on a bank cycle that has an owner, whether or not the owner uses it. A port books its reserved sectors only on bank cycles of its own grants, at most one read and one write per bank cycle over all partitions, and a read and a write on the same bank cycle only in different quadrants. A port can therefore move at most as many reserved sectors per cycle in a partition as it owns rotating slots there. A table that owns every slot of every entry of a partition stalls that partition's best-effort traffic, fills, write-backs and scrub for as long as it is active. A status bit flags such a table.

Best-effort class
-----------------

Each partition has six lanes: one per quadrant for scratchpad and SRAM cube sectors (lanes 0 to 3), and one for the DRAM space of each cache slice (lane 4 for slice 0, lane 5 for slice 1). Best-effort requests are arbitrated round-robin at each lane among the request streams, two per port (reads, and writes with atomics). The read stream of a port is left out at the DRAM lane of a channel while that channel's scheduler holds the port for its share of the read queue (see the DRAM channel section). A best-effort request that loses a bank cycle, or finds its row busy with a read-merge-write, waits in its queue and is replayed. An RMW (a write covering part of a granule, an atomic or a scrub) reads its row and writes it on the first free bank cycle at least G cycles later (G = 3 for partial writes and scrub, 4 for atomics), ahead of other best-effort work on that quadrant, and no other best-effort access touches the row in between. A reserved write to that row in between is merged into the held data first, so it is ordered before the RMW. An RMW whose read is on bank cycle r therefore writes no later than bank cycle r + G + n, where n is the longest run of consecutive bank cycles in which the active slot table gives its quadrant an owner, whatever the reserved ports write.

On a bank cycle without an owner, each quadrant takes one best-effort access from its RMW write, its scrub, the head of its lane and the cache head of each slice (the slice's hits, fills, victim and walk reads, and atomics to that quadrant). When the cache heads of both slices wait, the quadrant alternates between them, so a waiting cache head of one slice is taken before a second access of the other slice's cache head. The two slices never address the same row, because their sets differ in the slice bit, so the order between them is free.

An atomic whose write is on bank cycle w operates on its operand as it stands after bank cycle w - 2. A reserved write on bank cycle w - 1 to one of its operand granules is ordered after the atomic. The atomic returns the old value it operated on (and SLVERR if that operand was poisoned), its result is not written to a granule that this reserved write covers, and the granule keeps the reserved write's data. This is legal because the reserved write comes from another port. Atomics to one word keep their arrival order, because a quadrant holds one RMW at a time.

Cache
-----

The ways of a partition at or above the split are cache ways. Lines are 128 bytes in four 32-byte sectors, with a valid and a dirty bit per sector. A DRAM-space sector of channel c with channel-local address dsec belongs to line dsec >> 2 and is sector dsec[1:0] of it. It is cached in slice s = c[0] of partition c >> 1. The top bit of the partition's set index is the slice, so the set is {s, line[SLICE_SET_W-1:0]}, with ``SLICE_SET_W`` = 9 (3 reduced), and the tag is the rest of the line. The line's sector i lives in row {way, set}, quadrant i XOR set[1:0]. Each slice holds the tags of its own ``SLICE_SETS`` sets, both slices share every cache way of the partition, and every sector is cached in exactly one slice. Each port has a way class (CPU or accelerator), and a class allocates only in its own cache ways. True LRU ranks are updated only by CPU-class lookups and tree PLRU bits only by accelerator-class lookups. Each set keeps a rank per way and a 15-bit tree. The CPU-class victim is the way with the highest rank among the class's cache ways, whether or not it holds a valid line. A CPU-class lookup that finds its line, or allocates, sets that way's rank to 0 and adds one to every rank below the way's old rank. After reset the rank of way w is w, and every tree bit is 0. The tree is in heap order (node n has children 2n + 1 toward the lower ways and 2n + 2 toward the upper ways, and a bit of 1 points to the upper child). The accelerator-class victim is found by descending from the root, following each node's bit unless that side holds none of the class's cache ways. An accelerator-class lookup that finds its line, or allocates, sets every node on the path to that way to point away from it. A lookup finds its line when the line is cached, whether or not its sector is valid. A non-allocating lookup that finds its line updates the ranks or the tree like any other.

Each slice has its own tag pipeline, miss entries (32, with eight targets each), write-back buffer, walk steps and DRAM scheduler. The tag pipeline has three stages (read, compare and decide, write) and takes one lookup a cycle, so a partition makes up to two lookups a cycle. A sector's valid bit is written when a miss allocates or joins for it, and the miss entry masks it until the entry is freed.

Every DRAM-space request takes the tag lookup of its slice, in arrival order at that slice. No request, fill, write-back or atomic involves both slices, so the rules below hold within each slice. The outcome of each lookup follows these rules, which the protocol models settle (``doc/protocol.rst``).

* A request to a sector valid in the cache is a hit, even while a miss to another sector of its line is in flight.
* A request to a missing sector of a line with a miss in flight joins that miss. It allocates nothing, evicts nothing, and the missing sector is fetched. Up to eight requests join one miss, and they take effect on the fill in arrival order.
* The victim of a line miss is its class's replacement choice, and the replacement state is updated at the lookup. If that way still has a miss in flight, the lookup waits, and no other way is chosen.
* A request to a line in the write-back buffer is an ordinary miss that allocates and evicts, and its data is the data of the latest write.
* A non-allocating read or write to a missing sector of a line it finds goes to DRAM without a fill. One that does not find its line leaves the cache unchanged and goes to DRAM. A write keeps its byte mask.
* Every atomic that misses takes a miss entry, even when it cannot allocate a way. Its targets execute on the fetched sector in arrival order, and a non-allocating one writes the whole sector to DRAM before the entry is freed. Atomics to one DRAM word from several ports all take effect, in lookup order.
* A DRAM read error fills the granules of each half whose error flag is set with the poison code, so every later read of them returns poisoned until they are overwritten. The granules of a half without error fill with its data.
* Each dirty sector is written back exactly once per eviction or walk, as a full-sector write. Accesses to one sector reach DRAM in lookup order, except that a read is served from a queued full-sector write.

With fixed disjoint masks, the fills and evictions that a CPU port's requests cause in each slice depend only on its own lookups there. Accelerator traffic in one slice can change the order in which the two slices perform them, so the isolation target is stated in the port's own request order: taken in that order, each request of the CPU port with the fill and the eviction it caused is the same with and without accelerator traffic in the partition.

When the requester's class has no cache way (the split is 16, or its mask holds no cache way), an allocating request is handled as non-allocating. After reset the LRU rank of each way equals its index, so fills take the highest free way first. A non-allocating read or write to a missing sector of a line with a miss in flight joins that miss only if it already fetches that sector, and otherwise goes straight to DRAM. An allocating request to a line with a non-allocating miss in flight waits until that miss is done, and so does a request to a sector whose write-back has not yet been accepted by the DRAM scheduler.

A DRAM-space write that uses no cache way is acknowledged when the DRAM scheduler accepts it. A DRAM read error on an uncached read returns SLVERR with RUSER[0] set and zero data in each half whose error flag is set. A sector written to DRAM with any poisoned granule carries the poison flag of that granule's half and reads back poisoned as a whole half, and so does a miss entry's sector written to DRAM whose buffer holds a poisoned granule.

A non-allocating write with a partial byte mask that misses a poisoned DRAM sector (written with poison, or failing with a DRAM read error) gets OKAY, because it is acknowledged before the sector is read. Its bytes are merged into the sector, but each half that it covers only in part stays poisoned and keeps its read error. Every later read of the sector returns SLVERR with RUSER[0] set (of the block, for a compressed beat of that half), and an allocating read fills that half with the poison code, until a write covering all 16 bytes of the half clears it. This differs from the cache and scratchpad, where a partial write to a poisoned granule gets SLVERR and changes nothing.


DRAM-space rate
~~~~~~~~~~~~~~~

A partition's DRAM-space path carries up to two sectors a cycle: one request a cycle on each DRAM-space lane, one lookup a cycle in each slice and one column command a cycle on each channel. Both slices share the data array's four sectors a cycle with scratchpad traffic, reserved traffic and scrub. A hit, a fill with a clean victim and a non-allocating access cost the array at most one access per sector. A read miss with a dirty victim costs two (the victim read and the fill write), and so does an allocating write miss, whose victims are dirty once the stream has filled the cache. Two channels streaming such misses therefore need all four array sectors of every bank cycle. In a partition where a reserved port owns one rotating slot, each quadrant has three free bank cycles in four, and such a stream runs at most at 75% of the two channels (1.5 sectors a cycle). This is a bound of the data array, not a target.

Disabled channel
~~~~~~~~~~~~~~~~

A channel whose CTRL.ENABLE is clear accepts no request. Every request, write-back and walk step that needs it waits until it is enabled: misses, non-allocating accesses and fetches of its slice, write-backs of lines evicted or walked in its slice, and with them the hand-over of its partition. Hits in its slice, the other channel of the partition and every other channel are served as usual. A port whose outstanding sectors wait on a disabled channel stops once its 64 read or 64 write sectors are in flight, also for sectors of other channels. Software therefore disables a channel only while nothing in its DRAM space is in use: at initialization, or after a hand-over that moved every cache way of the partition to the scratchpad has ended, with no port accessing that channel's DRAM space until it is enabled again.

Hand-over and ratio
~~~~~~~~~~~~~~~~~~~

A way is walked when a frame start moves it out of the cache (the split grows) or changes its CPU or accelerator mask bit. The cache samples the new modes two cycles after the frame start pulse reaches it, which is cycle t + 3 for a pulse at the block's input in cycle t. A hand-over walks both slices at once. Both walks begin in the same cycle with the same walked ways, and each slice walks its own sets. In each slice, walk steps run one per set and walked way, sets ascending and then ways ascending, taking turns with that slice's lookups. A step writes back every dirty sector of its line, exactly once, and invalidates the line. A step waits while a miss entry of its slice still owns its way, and a sector miss to a line of a walked way still takes a miss entry. Until the hand-over ends, each class allocates in both slices only in its old ways minus the walked ones. This holds also in a slice whose own walk has ended, because the other slice may still hold lines in those ways.

The hand-over ends when every step of both walks is done, every write-back of both walks has been accepted by the DRAM scheduler of its slice, no hit, fill or victim read of a walked way is still waiting for its bank cycle (in the cache queue of a quadrant or in the input register of the quadrant arbiter), and every sector of every burst whose address handshake came before the latest frame start is done. The count of sectors in flight covers every lane of the partition, both DRAM-space lanes included. HANDOVER_BUSY, the DONE status and its interrupt, and the refusal of the leaving rows all follow this end, never the end of one slice's walk. A best-effort sector is done when its read data has reached its port or its write has been acknowledged, or when the port has answered it without a partition (DECERR, or a malformed atomic). A reserved sector is done 16 cycles after it was booked or refused. Ways change owner or class only when the hand-over ends, so no sector decoded with the previous modes reaches a row after its way has changed owner, wherever it waited (in a port, the crossbar or a lane queue). The same holds for a walk started by a ratio decision. Because a burst must complete within one frame period, the wait adds at most one frame period to a hand-over.

A way is in hand-over while the split of the active modes gives it to the scratchpad and the cache still holds it. For a frame start pulse at the block's input in cycle t this starts in cycle t + 2, the first cycle with the new modes, and lasts until the hand-over that moves the way out of the cache ends. A scratchpad or SRAM cube sector to a row of a way in hand-over never touches the bank. A best-effort one gets SLVERR with zero data. A reserved one gets SLVERR at exactly its reserved latency, and so does a reserved sector booked in the cycle after the hand-over ends, because the ports see the hand-over state of every partition one cycle late. A row that a hand-over moves from the cache to the scratchpad keeps the data of the line it held, poison included, until it is written.

A frame start pulse at the block's input in cycle t meets a hand-over of partition k when HANDOVER_BUSY bit k is set in cycle t + 1. The bit stays set while either slice still walks, so a frame start that comes after one slice's walk has ended, and before the hand-over ends, meets it. Such a frame start applies the new masks and ratio enable, and their walk follows at once when the running one ends. It does not apply a differing split. The split in force stays the one the running hand-over moves to, and the active SPLIT register keeps showing it. The new split is kept and applied by a later frame start, as the register section describes under shadow sets. The ports, the cache and the active SPLIT register therefore always use one split, and scratchpad and SRAM cube sectors beyond it are DECERR, also while a split waits. A hand-over whose HANDOVER_BUSY bit is first clear in cycle t + 2 or later is therefore met, and one whose bit is already clear in cycle t + 1 is not. No walk starts in cycles t + 1 to t + 3, so a walk that a ratio decision or the end of an earlier walk would begin there waits and takes the new modes with it.

A reset starts no hand-over. The cache takes the reset modes of the active set in the first cycle after ``rst_n`` is released, however long the reset lasted.

One ratio controller per partition sets the class ways of both slices, which change in the same cycle. When it is enabled, it counts the accelerator-class lookups of both slices, and misses among them (a lookup whose sector is neither valid nor being fetched into the line's way), over an interval of ``interval`` lookups. Up to two lookups and two misses are counted in one cycle, and both lookups of a cycle always fall in the same interval. The interval ends in the cycle in which its count reaches ``interval`` or beyond. It can therefore end with ``interval`` + 1 lookups, all of which its decision uses, and an interval register lowered by a frame start below the lookups already counted ends the running interval in the next cycle with a lookup. An interval of zero never ends and counts nothing, so an interval set by a later frame start begins with no lookups counted. It then compares misses x 256 with thr_low x lookups and thr_high x lookups. Below the low threshold the CPU to accelerator ratio is 1:7, between the thresholds 1:3, and at or above the high threshold 1:1. The CPU class gets half, a quarter or an eighth of the cache ways, rounded down but at least one while any cache way exists, taken as the lowest cache ways from the split up, and the accelerator class gets the rest. The decision takes effect four cycles after the cycle in which the interval's last lookups leave the compare stage, the reset ratio is 1:1, and a decision during a hand-over waits until it ends, that is until both walks are done. A change of ratio walks the ways that change class. Disabling the controller clears its counts but keeps its ratio, which applies again when the controller is enabled.

Each slice registers its lookup and miss flags on their way to the controller, so a lookup is counted in the cycle after it leaves the compare stage, under the active WAY_RATIO and WAY_INTERVAL of that cycle. For a frame start pulse at the block's input in cycle t, lookups that leave the compare stage up to cycle t are therefore counted with the old enable, thresholds and interval, and lookups from cycle t + 1 with the new ones. An interval is decided with the thresholds in force when its last lookup is counted. Once made, a decision always takes effect three cycles later, and if the controller has been disabled in between it becomes the kept ratio. For a frame start that disables the controller, the outcome depends only on the cycle c in which the interval's last lookup leaves the compare stage.

.. list-table::
   :header-rows: 1

   * - frame start pulse in cycle t
     - outcome
   * - t <= c - 1
     - The lookup in cycle c is not counted. No decision is made, and the counts are cleared.
   * - c <= t <= c + 3
     - The decision is kept. It takes effect in one of the cycles t + 1 to t + 4 and begins no walk, because no walk begins in cycles t + 1 to t + 3 and the cache wants the masks from cycle t + 4.
   * - t >= c + 4
     - The decision took effect in cycle t or earlier, and its walk may begin in cycle t, in which case the frame start meets that hand-over.

Mode changes at the tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both slices use the same class ways in every cycle, and their tag pipelines have the same timing. The class ways of every lookup are fixed by the cycle in which it leaves the compare stage. A lookup that leaves the compare stage in cycle x uses the class ways of cycle x - 1. When HANDOVER_BUSY bit k is clear in cycle x - 1, these are each class's cache ways in the modes that the last hand-over moved to (the reset modes before the first). When it is set, they are those ways less the ways that the running walks cover, in both slices alike.

A walk begins, in both slices together, in a cycle s in which HANDOVER_BUSY bit k is clear, no frame start pulse came in cycles s - 3 to s - 1, and the modes that the cache wants differ from those of the last hand-over. The cache wants the split and masks it sampled at the latest frame start, or the masks of the current ratio when the controller was enabled at that sampling. The current ratio changes in the cycle in which a decision takes effect. HANDOVER_BUSY bit k is set from cycle s + 1 until the hand-over ends, and in cycle e, the first in which it is clear again, the modes wanted in cycle s become those of the last hand-over. Walk steps reach the compare stage of each slice from cycle s + 2, so every lookup that used the ways from before the walk acts ahead of them.

.. list-table::
   :header-rows: 1

   * - change
     - walk begins in cycle
     - lookups with the walk's class ways from cycle
     - lookups with the new class ways from cycle
   * - frame start pulse in cycle t, no hand-over running in cycle t + 4
     - t + 4
     - t + 6
     - e + 1
   * - ratio decision whose last lookup is in cycle c, no hand-over running and no frame start pulse in cycles c + 1 to c + 3
     - c + 4
     - c + 6
     - e + 1
   * - either change while a hand-over runs that first shows HANDOVER_BUSY bit k clear in cycle e0
     - e0, or t + 4 for a frame start pulse in cycle t from e0 - 3 to e0 - 1
     - two cycles after the walk begins
     - e + 1

A walk that begins at the end of another (in cycle e0) leaves one cycle, e0 + 1, in which lookups use the full class ways of the modes just reached. A frame start or a decision that brings no change of modes begins no walk and changes no class ways.

Lockstep checks
---------------

The slot scheduler of every partition, the decision logic of every quadrant arbiter and every round-robin arbiter of the crossbar each have a copy that runs two cycles behind on the same inputs. The copy takes every input of its main copy, and its reset, through a two-stage register pipe. The values that are compared (the compared vector of the block) pass from the main copy through a two-stage pipe of their own, and a comparator compares them bit by bit with the copy's in every cycle and registers a mismatch. Only the main copy drives the block, so no latency changes, and the copy drives nothing but its comparator. A lockstep error never stops or changes traffic, and nothing waits on a comparator.

The compared vector holds the block's outputs and every flop of its decision state (indexes, counts, pointers, credits, open and wait state). A field that is not reset is compared only while its valid bit is set, and reads as zero otherwise. A comparator compares in cycle c only when ``rst_n`` is high in cycles c - 2, c - 1 and c, so resets of any length raise no error. Without a fault the copies never disagree.

Storage (queues, the data array, the tag array and the slot table) is not duplicated. Each slot table entry carries a check bit instead, and each quadrant checks its accesses against the slot owners.

.. list-table::
   :header-rows: 1

   * - group
     - number
     - checks
   * - SCHED
     - 0
     - slot scheduler of partition k against its copy
   * - ARB
     - 1
     - the four quadrant arbiters of partition k against their copies
   * - PARITY
     - 2
     - check bits of the slot table entries of partition k, in both copies of its scheduler
   * - OWNER
     - 3
     - accesses of the four quadrants of partition k against the slot owners
   * - XREQ
     - 4
     - request lane arbiters of the crossbar (six lanes per partition) against their copies
   * - XRRSP
     - 5
     - read response arbiters of the crossbar (one per port, over the quadrants and channels) against their copies
   * - XWRSP
     - 6
     - write response arbiters of the crossbar against their copies

Compared vectors
~~~~~~~~~~~~~~~~

The compared vector of a group in one partition (or of a crossbar group) is the concatenation of the vectors of its comparators, the first listed in the lowest bits. The self-test addresses a bit of it by its index.

The SCHED vector has one comparator. Its fields are given for the main copy in cycle c, with P = ``NUM_PORTS``. A grant field holds, for each quadrant q, the owner port in bits 4q + 3 to 4q and the valid bit in bit 16 + q of the field. PARITY has no compared vector, because its errors are the failed check bits of both copies.

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - field
   * - SCHED
     - 5:0
     - slot index of bank cycle c + 14, which is the table entry read in cycle c
   * - SCHED
     - 13:6
     - cycles elapsed in the current slot
   * - SCHED
     - 15:14
     - bank cycle c + 14 mod 4 (rotation phase)
   * - SCHED
     - 16
     - summary load, set in the cycle after the scheduler sees a frame start
   * - SCHED
     - 36:17
     - grant output, the owners of bank cycle c + 13
   * - SCHED
     - 20s + 56 : 20s + 37
     - stage s of the local grant delay (s = 0 to 10), the grant of cycle c - 1 - s. Stage 10 is the local grant output.
   * - SCHED
     - P + 256 : 257
     - owns_any, bit p for port p
   * - SCHED
     - P + 257
     - full-table flag

The SCHED vector is therefore 262 bits wide in the reduced build and 270 bits in the full build.

XREQ, XRRSP and XWRSP. Each round-robin arbiter of the crossbar has one comparator over 2N bits: its one-hot grant in bits N - 1 to 0 and its pointer mask (the requesters after the last winner) in bits 2N - 1 to N, for N requesters.

.. list-table::
   :header-rows: 1

   * - group
     - comparators, lowest bits first
     - N
     - width, reduced build
     - width, full build
   * - XREQ
     - lane l of partition k at comparator 6k + l (lanes 0 to 3 the scratchpad quadrants, lane 4 the DRAM space of slice 0, lane 5 that of slice 1)
     - 2 x ``NUM_PORTS`` request streams (read stream of port p at 2p, write stream at 2p + 1)
     - 192
     - 1,152
   * - XRRSP
     - port p at comparator p
     - 6 x ``NUM_PARTS`` response sources (quadrant q of partition k at 4k + q, then the DRAM side of channel c at 4 x ``NUM_PARTS`` + c)
     - 96
     - 576
   * - XWRSP
     - as XRRSP, for write acknowledgements
     - as XRRSP
     - 96
     - 576

ARB. Each quadrant arbiter has one comparator, and the ARB vector of a partition is the vectors of quadrants 0 to 3 in that order, so that bit b of quadrant q has index q x W + b. W is 33 bits plus the row width (``ROW_W``), which is 47 in the full build and 41 in the reduced build, or 188 and 164 bits a partition. The outputs in bits 1 to 11 are those of the cycle in which the arbiter picks the command for bank cycle now + 2.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - best-effort command valid to the quadrant
   * - 1, 2, 3
     - pick of the RMW write, the scrub and the lane head
   * - 4, 5
     - pick of the cache head of slice 0 and of slice 1
   * - 6
     - pop of the lane queue
   * - 7, 8
     - pop of the cache queue of slice 0 and of slice 1
   * - 9
     - lane head taken as refused (row in hand-over)
   * - 10, 11
     - refusal pushed into the read and into the write response queue
   * - 12
     - RMW open
   * - 13
     - refusal waiting
   * - 14
     - the waiting refusal is a read (0 while none waits)
   * - 15
     - round-robin turn of the cache heads against the lane head
   * - 16
     - slice turn, the slice whose cache head goes first when both wait
   * - 20:17
     - read responses in flight
   * - 24:21
     - write responses in flight
   * - 32:25
     - cycles the scrub has waited
   * - W-1:33
     - row of the open RMW (0 while no RMW is open)

Slot table check bit
~~~~~~~~~~~~~~~~~~~~

The check bit of entry e is the XOR of the entry's valid bits and owner fields and of the 6-bit number e, so that the entry, its check bit and its number have even parity together. The register block computes it when software writes the entry and copies it with the entry at the apply. Software never reads or writes it, and the reset table carries correct check bits.

Each copy of a scheduler checks the entry it reads in every cycle against its own index. In cycle c the main copy reads the entry of bank cycle c + 14, and the copy checks that same entry in cycle c + 2. The copy does not read the table, but takes the entry that the main copy reads, with its check bit, through its input pipe, so a single faulty select line of the table read is caught by both copies. The table summary of each copy (the owners that FULL_TABLE and the no-grant rule use) is a register loaded from the whole active table in the cycle after that copy sees the frame start, and every entry of the active table is checked in that cycle too. For a frame start at the block's input in cycle t these are cycle t + 2 for the main copy and t + 4 for the copy. The active table therefore must not change again before cycle t + 5, which is why frame starts at the block's input must be at least four cycles apart (an input rule that a checker asserts). Chirp starts have no such rule. Each failed check is a parity error. Like a comparison, a check of the copy in cycle x counts only when ``rst_n`` is high in cycles x - 2, x - 1 and x.

A wrong slot index in either copy is reported in SCHED, and also in PARITY in every cycle in which the copy checks an entry read at an index that differs from its own in an odd number of bits. A faulty select line of the table read gives the same wrong entry to both copies, so it is reported in PARITY only, in cycle x by the main copy and in x + 2 by the copy, and the grant of that entry is driven.

Ownership check
~~~~~~~~~~~~~~~

Each quadrant checks every access it performs, once its zero-fill has ended, against the owner of that bank cycle in its partition's slot table. A reserved access by a port that is not the owner, and a best-effort access (a read, write, RMW read or write, fill write, victim or walk read, or scrub) on a bank cycle that has an owner, is an ownership error. The access is performed as it would be without the check. Without a fault neither can happen, across re-anchors and table switches. The check catches a fault in the grant broadcast, in a port's booking window or in the release of a booked sector, none of which the comparators see.

Reporting
~~~~~~~~~

Each error is reported in the SAFETY registers. Take x as the cycle in which a comparator compares unequal, a check bit fails or a quadrant performs an access that fails its ownership check. A wrong value in a main copy's output or decision-state flop in cycle e, or in the copy's in cycle e + 2, is compared in cycle x = e + 2.

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - error detected
     - x
   * - SAFETY_STATUS bit of the group and partition set
     - x + 3
   * - SAFETY_FIRST and SAFETY_TIME loaded, for the first error, with ``time_now`` of cycle x + 1
     - x + 3
   * - ``irq_error`` high, with the bit set in SAFETY_IRQ_EN
     - x + 4
   * - ``safety_alarm`` high, with the bit set in SAFETY_ALARM_EN
     - x + 4

A status bit stays set until software clears it and is set again in every cycle in which its group reports. After a fault in a state flop (an index or a pointer) the copies can stay apart, so the status bit and ``safety_alarm`` then stay high until the block is reset.

Self-test
~~~~~~~~~

Software tests the comparators and the reporting path at start-up by writing SAFETY_TEST. For a write whose first access cycle is w, the test takes effect in cycle w + 2:

* COMPARE inverts bit INDEX of the compared vector of group GROUP in partition PART (PART is ignored for crossbar groups) on the copy's side of the comparison in cycle w + 2, so x = w + 2. Neither copy's state changes. An INDEX beyond the vector does nothing.
* PARITY inverts the main copy's check of the entry it reads in cycle w + 2 in partition PART, so x = w + 2. GROUP is not used.
* OWNER inverts the check of the next access that quadrant QUAD of partition PART performs in cycle w + 2 or later, and x is the cycle of that access.

Software clears the bits of SAFETY_ALARM_EN during its self-test when the fault collector must not see it.

.. include:: registers.rst

.. include:: dram.rst
