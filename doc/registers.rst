Registers
---------

The registers sit behind the APB4 port. Software writes the run-time modes of each partition and the port classes into shadow sets, arms them, and the next frame start makes them active. The block also captures the time of every chirp start and frame start, counts the bytes of every stream against a per-chirp quota, holds the DRAM timing set of every channel, logs errors and deadline events, and reports the lockstep, table parity and ownership errors of the safety checks. The C header ``sw/glg_mss_regs.h`` gives every offset, field, reset value and access type below, for both builds.

APB4 transfers
~~~~~~~~~~~~~~

Every transfer has one wait state. After the setup cycle, the first access cycle has PREADY low and the second has PREADY high with PRDATA and PSLVERR. A write takes effect at the end of the first access cycle, so the new value drives the block from the second access cycle on. A read returns the value the register holds in the first access cycle, so a value said below to be readable from cycle x is returned by a read whose first access cycle is x or later. PADDR is a byte address and PADDR[1:0] are ignored. PSTRB selects the byte lanes a write changes, also for W1C and W1S registers. A write to a WC counter clears the whole counter whatever PSTRB is. The port is usable from the first cycle after reset.

A transfer gets PSLVERR, and a write then has no effect, in these cases:

* the address is not a register of the build (a read returns zero);
* a write to a read-only register;
* a SPLIT, CUBE0 or CUBE3 value outside its legal range (below);
* a write to a TIMING register while its channel is enabled.

.. list-table::
   :header-rows: 1

   * - access type
     - read
     - write
   * - RO
     - value
     - PSLVERR, no effect
   * - RW
     - value
     - sets the field
   * - W1C
     - value
     - a one clears the bit, a zero has no effect
   * - W1S
     - value
     - a one sets the bit, a zero has no effect
   * - WC
     - value
     - clears the counter
   * - WO
     - zero
     - acts on the written value

Reserved bits read as zero and ignore writes. Counters saturate at 0xFFFF_FFFF. When a hardware event and a write meet on one register in the same cycle, the event wins: a W1C bit stays set, and a WC counter restarts from the count it adds in that cycle.

Map
~~~

.. list-table::
   :header-rows: 1

   * - range
     - contents
   * - 0x0000 to 0x00FF
     - global registers
   * - 0x0200 + 0x20 x p
     - port p (p < ``NUM_PORTS``)
   * - 0x0400 + 0x20 x c
     - DRAM channel c (c < ``NUM_CHANS``)
   * - 0x2000 + 0x800 x k
     - partition k shadow set (k < ``NUM_PARTS``)
   * - 0x2400 + 0x800 x k
     - partition k active set, read-only

Any other address is unmapped.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x474C_4701
     - VERSION [7:0], CODE [31:8]
   * - 0x004
     - BUILD
     - RO
     - build
     - NUM_PORTS [7:0], NUM_PARTS [15:8], SETS [31:16]
   * - 0x008
     - STATUS
     - RO
     - 0
     - INIT_DONE [0], FULL_TABLE [8 + k], HANDOVER_BUSY [16 + k]
   * - 0x00C
     - ARM
     - W1S
     - 0
     - PART [k], PORT [16]
   * - 0x010
     - SCRUB_INTERVAL
     - RW
     - 0x1000
     - CYCLES [23:0]
   * - 0x014
     - ECC_CTRL
     - RW
     - 0
     - SINGLE_MASK [0]
   * - 0x018
     - CLASS
     - RW
     - 0
     - RESERVED [p], ACCEL [16 + p] (shadow)
   * - 0x01C
     - CLASS_ACTIVE
     - RO
     - 0
     - RESERVED [p], ACCEL [16 + p]
   * - 0x020
     - CHIRP_TIME_LO
     - RO
     - 0
     - TIME [31:0]
   * - 0x024
     - CHIRP_TIME_HI
     - RO
     - 0
     - TIME [63:32]
   * - 0x028
     - FRAME_TIME_LO
     - RO
     - 0
     - TIME [31:0]
   * - 0x02C
     - FRAME_TIME_HI
     - RO
     - 0
     - TIME [63:32]
   * - 0x030
     - CHIRP_COUNT
     - RO
     - 0
     - COUNT [31:0]
   * - 0x034
     - HANDOVER_STATUS
     - W1C
     - 0
     - DONE [k], SPLIT_DEFERRED [8 + k]
   * - 0x038
     - HANDOVER_IRQ_EN
     - RW
     - 0
     - as HANDOVER_STATUS
   * - 0x040
     - ERR_STATUS
     - W1C
     - 0
     - DECERR [0], SLVERR [1], ECC_SINGLE [2], ECC_DOUBLE [3], DRAM_ERR [4]
   * - 0x044
     - ERR_IRQ_EN
     - RW
     - 0
     - as ERR_STATUS
   * - 0x048
     - ERR_ADDR_LO
     - RO
     - 0
     - ADDR [31:0]
   * - 0x04C
     - ERR_ADDR_HI
     - RO
     - 0
     - ADDR [39:32] in [7:0], SOURCE [20:16]
   * - 0x050
     - ERR_COUNT_DECERR
     - WC
     - 0
     - COUNT [31:0]
   * - 0x054
     - ERR_COUNT_SLVERR
     - WC
     - 0
     - COUNT [31:0]
   * - 0x058
     - ERR_COUNT_ECC_SINGLE
     - WC
     - 0
     - COUNT [31:0]
   * - 0x05C
     - ERR_COUNT_ECC_DOUBLE
     - WC
     - 0
     - COUNT [31:0]
   * - 0x060
     - ERR_COUNT_DRAM_ERR
     - WC
     - 0
     - COUNT [31:0]
   * - 0x080
     - DL_STATUS
     - W1C
     - 0
     - RSV_CONFLICT [0], RSV_LATE [1], RSV_NOGRANT [2], QUOTA [3]
   * - 0x084
     - DL_IRQ_EN
     - RW
     - 0
     - as DL_STATUS
   * - 0x088
     - QUOTA_STATUS
     - W1C
     - 0
     - RD [p], WR [16 + p]
   * - 0x0A0
     - SAFETY_STATUS
     - W1C
     - 0
     - PART [4k + g] for partition k and group g (0 SCHED, 1 ARB, 2 PARITY, 3 OWNER), XREQ [16], XRRSP [17], XWRSP [18]
   * - 0x0A4
     - SAFETY_IRQ_EN
     - RW
     - 0
     - as SAFETY_STATUS
   * - 0x0A8
     - SAFETY_ALARM_EN
     - RW
     - every implemented bit
     - as SAFETY_STATUS
   * - 0x0AC
     - SAFETY_FIRST
     - RO
     - 0
     - GROUP [2:0], PART [9:8], VALID [31]
   * - 0x0B0
     - SAFETY_TIME_LO
     - RO
     - 0
     - TIME [31:0]
   * - 0x0B4
     - SAFETY_TIME_HI
     - RO
     - 0
     - TIME [63:32]
   * - 0x0B8
     - SAFETY_TEST
     - WO
     - 0
     - MODE [1:0] (0 COMPARE, 1 PARITY, 2 OWNER), GROUP [6:4], PART [9:8], QUAD [13:12], INDEX [31:16]

BUILD reads 0x0400_040C in the full build and 0x0010_0204 in the reduced build. STATUS follows its inputs: INIT_DONE is set once every partition has finished its zero-fill, FULL_TABLE bit k is set while the active slot table of partition k owns every slot of every entry, and HANDOVER_BUSY bit k is set while partition k runs a hand-over, which lasts until the walks of both its slices and the rest of the hand-over are done. HANDOVER_STATUS.DONE bit k is set when a hand-over of partition k ends, in the cycle after HANDOVER_BUSY bit k falls. HANDOVER_STATUS.SPLIT_DEFERRED bit k is set when a frame start meets a hand-over of partition k and keeps back a split that differs from the active one. With ``frame_start`` high at the block's input in cycle t, it is readable from cycle t + 2. ECC_CTRL.SINGLE_MASK keeps single-bit ECC events out of the error interrupt. They are still logged and counted. SCRUB_INTERVAL is the number of cycles between two scrub accesses of one quadrant, and zero stops scrub.

Port registers
~~~~~~~~~~~~~~

Offsets are from 0x0200 + 0x20 x p.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - RD_QUOTA
     - RW
     - 0
     - BYTES [31:0], zero for no quota
   * - 0x04
     - WR_QUOTA
     - RW
     - 0
     - BYTES [31:0], zero for no quota
   * - 0x08
     - RD_BYTES
     - RO
     - 0
     - BYTES [31:0] read in this chirp
   * - 0x0C
     - WR_BYTES
     - RO
     - 0
     - BYTES [31:0] written in this chirp
   * - 0x10
     - CONFLICT_COUNT
     - WC
     - 0
     - CYCLES [31:0] of reserved conflict
   * - 0x14
     - LATE_COUNT
     - WC
     - 0
     - CYCLES [31:0] of late reserved response

DRAM channel registers
~~~~~~~~~~~~~~~~~~~~~~

Offsets are from 0x0400 + 0x20 x c, for channel c from 0 to ``NUM_CHANS`` - 1 (7 in the full build, 3 in the reduced build). Channel c is the channel of slice c[0] of partition c >> 1. Every timing field counts cycles of the block clock.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - CTRL
     - RW
     - 0x0000_0001
     - ENABLE [0]
   * - 0x04
     - TIMING0
     - RW
     - 0x1911_0808
     - T_RCD [7:0], T_RP [15:8], T_RAS [23:16], T_RC [31:24]
   * - 0x08
     - TIMING1
     - RW
     - 0x0108_0202
     - T_RRD_S [7:0], T_RRD_L [15:8], T_FAW [23:16], T_CCD_S [31:24]
   * - 0x0C
     - TIMING2
     - RW
     - 0x0706_0202
     - T_CCD_L [7:0], T_WTR_S [15:8], T_WTR_L [23:16], T_RTW [31:24]
   * - 0x10
     - TIMING3
     - RW
     - 0x0509_030E
     - T_WR [7:0], T_RTP [15:8], RL [23:16], WL [31:24]
   * - 0x14
     - TIMING4
     - RW
     - 0xA008_0038
     - T_RFCPB [9:0], REF_POSTPONE [19:16], AGE_CAP [31:24]
   * - 0x18
     - TIMING5
     - RW
     - 0x0818_0061
     - T_REFIPB [15:0], WR_HIGH [21:16], WR_LOW [29:24]

The reset values are timing set A of the DRAM section, and every channel is enabled at reset, so the block works out of reset without programming. Software clears ENABLE of a channel only while nothing in that channel's DRAM space is in use, as the cache section gives under Disabled channel. A TIMING register can only be written while ENABLE is 0. CTRL is always writable. The scheduler registers ENABLE once more, so a channel follows a new ENABLE one cycle later than the other registers follow a write. For a CTRL write whose first access cycle is w, a channel being disabled can still put a command on its pins in cycle w + 2 (a command chosen in cycle w + 1), and none later.

Partition registers
~~~~~~~~~~~~~~~~~~~

Offsets are from 0x2000 + 0x800 x k. Each register below is a shadow register. Its active copy, with the same fields and reset value, is read-only at the offset plus 0x400.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x000
     - SPLIT
     - 0x0000_0010
     - WAYS [7:0]
   * - 0x004
     - CUBE0
     - 0x0000_0467
     - BINS_LOG2 [3:0], CHIRPS_LOG2 [7:4], CHANS [16:8], ELEM8 [20], COMPRESS [21]
   * - 0x008
     - CUBE1
     - 0x0000_0400
     - BLK_R0 [7:0], BLK_RN_LOG2 [11:8], BLK_C0 [24:16]
   * - 0x00C
     - CUBE2
     - 0x0000_0040
     - BLK_CN [9:0], BLK_V0 [23:16]
   * - 0x010
     - CUBE3
     - 0x0033_0004
     - BLK_VN [8:0], TILE_R_LOG2 [18:16], TILE_C_LOG2 [22:20], TILE_V_LOG2 [26:24]
   * - 0x014
     - BASE_ROW
     - 0
     - ROW [13:0] full build, [7:0] reduced build
   * - 0x018
     - DRAM_BASE_LO
     - 0
     - ADDR [31:11] in place
   * - 0x01C
     - DRAM_BASE_HI
     - 0
     - ADDR [39:32] in [7:0]
   * - 0x020
     - SLOT_CTRL
     - 0x0000_003F
     - LEN_M1 [5:0], DUR_M1 [15:8]
   * - 0x024
     - WAY_MASK
     - 0xFF00_00FF
     - CPU [15:0], ACC [31:16]
   * - 0x028
     - WAY_RATIO
     - 0x0060_2000
     - ENABLE [0], THR_LOW [15:8], THR_HIGH [23:16]
   * - 0x02C
     - WAY_INTERVAL
     - 0x0000_0400
     - LOOKUPS [15:0]
   * - 0x100 + 4 x e
     - SLOT[e], e < 64
     - 0
     - PORTv [8v+3:8v], VALIDv [8v+7] for rotating slot v = 0 to 3

The shadow registers are RW and the active copies RO. A write is checked on the value it leaves in the register (after PSTRB is applied), and rejected with PSLVERR when:

* SPLIT.WAYS is odd or above 16;
* CUBE0.BINS_LOG2 is outside 7 to 10, CUBE0.CHIRPS_LOG2 outside 6 to 9, or CUBE0.CHANS outside 1 to 256;
* the three TILE fields of CUBE3 do not add up to 6.

The fields map to the cube layout of the interface specification: range bins 2^BINS_LOG2, chirps 2^CHIRPS_LOG2, virtual channels CHANS, element size 8 bytes when ELEM8 is set and 4 bytes otherwise, the DRAM cube stored compressed when COMPRESS is set, block start and extent r0 = BLK_R0 and RN = 2^BLK_RN_LOG2 in range sectors, c0 = BLK_C0 and CN = BLK_CN in chirps, v0 = BLK_V0 and VN = BLK_VN in channels, and tile extents 2^TILE_R_LOG2, 2^TILE_C_LOG2 and 2^TILE_V_LOG2. The slot table length is L = LEN_M1 + 1 and the slot duration D = DUR_M1 + 1 cycles. A valid slot names one port. A valid slot naming a port number the build does not have is owned by no port, and best effort still may not use it.

The reset value of every set is usable as it is: the whole partition is scratchpad (split 16), the cube is 128 bins by 64 chirps by 4 channels of 4-byte elements held whole from row 0 with 8 x 8 x 1 uncompressed DRAM tiles at DRAM address 0, the slot table is empty with L = 64 and D = 1, every port is best-effort and CPU class, and the way policy uses the fixed masks 0x00FF (CPU) and 0xFF00 (accelerator) with thresholds 32 and 96 and an interval of 1,024 lookups.

Shadow sets and frame start
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has one shadow set (its partition registers and slot table) and the port classes form one global shadow set (CLASS). Writing a shadow register never changes the block's behaviour. Software writes the set, then arms it by writing a one to its ARM bit. ARM reads back the sets still armed.

A frame start copies every armed set into its active set in one cycle and clears its ARM bit. A set that is not armed is left as it is, so a set half written at frame start is never applied. With ``frame_start`` high at the block's input in cycle t, the old active values are seen up to cycle t + 1 and the new ones from cycle t + 2. A shadow write or an ARM write whose first access cycle is t or earlier is part of that frame start. One whose first access cycle is t + 1 or later waits for the next frame start, and an ARM bit set in cycle t + 1 stays armed.

The split is the exception to the whole-set copy. A frame start that meets a hand-over of partition k (HANDOVER_BUSY bit k set in cycle t + 1) leaves the active SPLIT as it is, so the active SPLIT always reads the split in force, which the ports decode with and the cache holds or hands over to. The split that the frame start would have applied is the shadow SPLIT if the set is armed, and otherwise a split kept back earlier. When it differs from the active SPLIT it is kept back and SPLIT_DEFERRED is set. A later frame start that meets no hand-over applies the kept split even when the set is not armed. When the set is armed, its shadow SPLIT is applied instead, and a kept split is also dropped when an armed set brings the split already active.

.. list-table::
   :header-rows: 1

   * - frame start meets
     - set armed
     - active SPLIT becomes
     - kept split
   * - no hand-over
     - yes
     - shadow SPLIT
     - none
   * - no hand-over
     - no
     - kept split if any, else unchanged
     - none
   * - hand-over
     - yes
     - unchanged
     - shadow SPLIT if it differs
   * - hand-over
     - no
     - unchanged
     - unchanged

Frame start pulses at the block's input must be at least four cycles apart, so that both copies of every slot scheduler have loaded their table summaries before the active table changes again (see Lockstep checks). A checker asserts this rule.

At every frame start the block also keeps, for each partition, the set that was active before it (used by the ports to decode a burst with the modes active at its address handshake), and toggles a frame parity bit.

Time capture and chirp count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block samples ``time_now`` in the cycle in which ``chirp_start`` or ``frame_start`` is high at its input and holds it in CHIRP_TIME or FRAME_TIME, readable from two cycles later. CHIRP_COUNT counts chirp starts since the last frame start. A chirp start in the same cycle as a frame start is the first chirp of the new frame, so the count becomes 1.

Reading a LO word copies its HI word into a holding register, and reading the HI word returns the holding register. A LO read followed by a HI read therefore returns one capture, even if a new pulse arrives between the two reads.

Stream byte counters and quotas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has a read stream and a write stream. RD_BYTES and WR_BYTES count the bytes the port moves in each direction and restart at every chirp start. Bytes moved up to the cycle of a chirp start pulse at the block's input count towards the old chirp, and bytes moved from the next cycle on towards the new one. A counter includes the bytes of a cycle from the next cycle on. A read beat counts 2^ARSIZE bytes less the beat address modulo 2^ARSIZE, so only the first beat of an unaligned INCR or WRAP burst counts fewer, and every beat of an unaligned FIXED burst does. A write beat counts the bytes with WSTRB set.

A stream is over quota when its quota is not zero and its counter is above the quota. QUOTA_STATUS and DL_STATUS.QUOTA are set in each cycle in which a stream changes from not over quota to over quota, so both read as set from two cycles after the bytes that crossed the quota. A stream already over quota is therefore not flagged again when its quota is lowered, and one that crosses a raised quota is flagged again.

Errors
~~~~~~

Every port, every partition and every DRAM channel reports at most one event per cycle, with the classes it holds and one address. A port gives DECERR and SLVERR as counts (0 to 3) of the beats and responses it answers with that error in the cycle. A best-effort port can have a read decode error, both beats of a compressed pair and a write error in one cycle, and a reserved port a booked read sector, a booked write beat and a read whose bank data returned poisoned. A read beat answered SLVERR because of what its sector returned (poison, a DRAM read error or a row in hand-over) is reported no later than the cycle after the beat is first valid on the R channel. A partition reports its ECC events, up to one per quadrant in a cycle, and gives ECC_SINGLE and ECC_DOUBLE as counts (0 to 4). A channel reports its DRAM read errors, at most one a cycle, with the DRAM linear address of the sector. ERR_STATUS sets the bit of every class reported, readable from the next cycle. Each ERR_COUNT register adds the number of events of its class reported in a cycle by all ports, partitions and channels together, readable two cycles later, so ERR_COUNT_DRAM_ERR adds up to ``NUM_CHANS`` in one cycle.

The first error address is logged when an event arrives while every ERR_STATUS bit is clear, counting a clearing write in the same cycle as already done. ERR_ADDR holds the 40-bit address and SOURCE tells where it came from: port p as p, partition k as 16 + k, and DRAM channel c as 24 + c. When several sources report in that cycle, ports win over partitions and partitions over channels, and within each kind the lowest number wins. Within a best-effort port, a read decode error wins over a read beat answered SLVERR, the earlier beat of a pair over the later one, and reads over the write. Within a reserved port, a booked read sector wins over a booked write beat, and both win over a read whose bank data returned poisoned. Within a partition, the lowest-numbered quadrant with an ECC event of that cycle wins. The log then holds until ERR_STATUS is all clear again.

Deadline events
~~~~~~~~~~~~~~~

DL_STATUS sets RSV_CONFLICT, RSV_LATE and RSV_NOGRANT when any port or partition reports that class, readable from the next cycle, and QUOTA as described for quotas. CONFLICT_COUNT and LATE_COUNT of port p count the cycles in which port p reports a reserved conflict or a late reserved response.

Safety errors
~~~~~~~~~~~~~

SAFETY_STATUS has one bit for each group of every partition and for each crossbar group, and the bits of partitions the build does not have read as zero. A bit is set in every cycle in which its group reports, and it stays set until software clears it. The groups, and the cycles in which the status, the first-error record, ``irq_error`` and ``safety_alarm`` follow an error, are given under Lockstep checks.

SAFETY_FIRST and SAFETY_TIME record the first error. They are loaded when a group reports while every SAFETY_STATUS bit is clear, counting a clearing write in the same cycle as already done. When several groups report in that cycle, the lowest SAFETY_STATUS bit wins. GROUP is the group number (0 to 3 for a partition, 4 to 6 for the crossbar) and PART is the partition, which is 0 for a crossbar group. SAFETY_TIME holds ``time_now`` of the cycle that Lockstep checks gives. The record then holds until SAFETY_STATUS is all clear again. VALID is set by the first load after reset and stays set, and the record keeps its last value after the status is cleared, until the next first error replaces it. SAFETY_TIME_HI is read through a holding register, as CHIRP_TIME_HI is.

Each write to SAFETY_TEST starts one self-test with the fields written, and byte lanes that PSTRB leaves out are taken as zero. A write that names no mode, group or partition of the build starts no test. The register reads as zero.

``safety_alarm`` is a registered output. It is high in the cycle after one in which a bit of SAFETY_STATUS and the same bit of SAFETY_ALARM_EN are both set, and it is low in reset. Every implemented bit of SAFETY_ALARM_EN is set at reset, so the alarm works without programming.

Interrupts
~~~~~~~~~~

Both interrupts are level outputs, registered, and follow the status and enable registers by one cycle:

* ``irq_error`` is high when a bit is set both in a status register and in its enable register, for ERR_STATUS with ERR_IRQ_EN, HANDOVER_STATUS with HANDOVER_IRQ_EN and SAFETY_STATUS with SAFETY_IRQ_EN, except that ECC_SINGLE does not count while ECC_CTRL.SINGLE_MASK is set;
* ``irq_deadline`` is high when a bit of DL_STATUS and the same bit of DL_IRQ_EN are both set.

A reset returns every status, count, log, enable and shadow or active set to its reset value and lowers both interrupts and ``safety_alarm``.
