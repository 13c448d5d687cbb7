Iolite-FTL interface specification
==================================

Iolite-FTL presents NAND flash as byte-addressable persistent memory. The host
sees a flat memory behind an AXI4 slave port. Behind it, the bridge keeps a
write-back cache of 4 KiB frames in DRAM, tracks validity and dirtiness per
64-byte line, maps logical frames to physical NAND frames page by page, and
writes dirty frames to NAND in two-plane page pairs. This document specifies
everything that is visible at the ports and registers. You can write a
reference model and tests from it without reading the RTL.

Terms
-----

========== ====================================================================
Term       Meaning
========== ====================================================================
beat       32 bytes, one transfer on a 256-bit port
line       64 bytes, two beats, aligned; the unit of host ordering
frame      4 KiB, 64 lines; the unit of caching and mapping
page pair  the same page in both planes of a die, 8 frames, programmed together
block      the same block number in both planes of a die, erased together
LFN        logical frame number, host address bits 40:12
PFA        physical frame address: die, block, page, plane and slot
========== ====================================================================

Clock, reset and parameters
---------------------------

The bridge has one clock (``clk``, 400 MHz target) and one reset (``rst_n``).
The reset is asserted asynchronously and released through a two-flop
synchronizer, so the bridge leaves reset two clock edges after ``rst_n`` rises.
``power_fail`` and ``flush_req`` are synchronized inside with two flops, which
adds two cycles of latency to each.

Sizes are top-level parameters. The defaults are the product size.

================== =========== ==================================================
Parameter          Default     Meaning
================== =========== ==================================================
``NUM_DIES``       16          NAND dies, spread over the channels, at least two
                               per channel
``NUM_CH``         4           NAND channels; die ``d`` is on channel ``d % NUM_CH``
``BLOCKS``         2048        blocks per plane
``PAGES``          2048        pages per block
``NUM_SETS``       2048        cache sets (power of two), 16 ways each
``MISS_ENTRIES``   32          miss handler frame entries
``MAP_LINES``      1024        mapping cache lines of 64 bytes
``LOGICAL_FRAMES`` 472446402   host capacity in frames (88 % of physical frames)
``HOST_ID_W``      8           host AXI ID width
``DRAM_ID_W``      8           DRAM AXI ID width
================== =========== ==================================================

The tests run a reduced geometry: 16 dies on 4 channels, 32 blocks of 32 pages,
64 sets and ``LOGICAL_FRAMES`` of 115,343 (88 % of 131,072 physical frames).

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n`` and ``power_fail``.

Host AXI4 slave
~~~~~~~~~~~~~~~

=============================== ====== ========= =====================================
Signal                          Dir    Width     Notes
=============================== ====== ========= =====================================
``s_axi_awid``                  in     HOST_ID_W
``s_axi_awaddr``                in     48        byte address
``s_axi_awlen``                 in     8
``s_axi_awsize``                in     3         must be 5 (32 bytes)
``s_axi_awburst``               in     2         INCR or WRAP
``s_axi_awvalid/awready``       in/out
``s_axi_wdata``                 in     256
``s_axi_wstrb``                 in     32
``s_axi_wlast``                 in     1
``s_axi_wvalid/wready``         in/out
``s_axi_bid``                   out    HOST_ID_W
``s_axi_bresp``                 out    2
``s_axi_bvalid/bready``         out/in
``s_axi_arid``                  in     HOST_ID_W
``s_axi_araddr``                in     48
``s_axi_arlen``                 in     8
``s_axi_arsize``                in     3
``s_axi_arburst``               in     2
``s_axi_arvalid/arready``       in/out
``s_axi_rid``                   out    HOST_ID_W
``s_axi_rdata``                 out    256
``s_axi_rresp``                 out    2
``s_axi_rlast``                 out    1
``s_axi_rvalid/rready``         out/in
=============================== ====== ========= =====================================

AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION and the user signals are not
implemented. Exclusive accesses are not supported.

DRAM AXI4 master
~~~~~~~~~~~~~~~~

The ``m_axi_*`` signals mirror the host port with a 34-bit address and
``DRAM_ID_W`` IDs. The bridge issues only INCR bursts of 32-byte beats, 1 to 16
beats long, that never cross a 4 KiB boundary. Every write uses ID 0, so writes
complete in issue order. Reads use several IDs, and the DRAM can return reads
with different IDs in any order and interleave their beats. Every read on
behalf of a host read hit, the poison map read of a hit included, has the top
ID bit clear, and every other read (fills, cleaning, mapping, the poison map
read of a host write and the power-loss unit) has it set, so a DRAM controller
can serve host reads first. A read hit reads only the beats of each line that
the host wants, so a line can be read as a single beat, and a line wanted whole
from its second beat as two single-beat reads, beat 1 first. The poison map of
a frame with poisoned beats is read again only when the bridge does not still
hold it from an earlier hit. A burst that gets a non-OKAY response is
treated as a fatal DRAM error and logged with code 9 (see Error log and
interrupt). Its data is used as is.

NAND channels
~~~~~~~~~~~~~

Each channel ``c`` has four interfaces. The buses are packed, channel ``c`` in
slice ``c``.

====================== ====== ====================== ==========================================
Signal                 Dir    Width per channel      Notes
====================== ====== ====================== ==========================================
``nand_cmd_valid``     out    1                      command queue
``nand_cmd_ready``     in     1
``nand_cmd_data``      out    64                     command word
``nand_cpl_valid``     in     1                      completion queue
``nand_cpl_ready``     out    1
``nand_cpl_data``      in     32                     completion word
``nand_wr_tvalid``     out    1                      program data, AXI4-Stream
``nand_wr_tready``     in     1
``nand_wr_tdata``      out    256
``nand_wr_tlast``      out    1                      last beat of each frame
``nand_wr_tuser``      out    8                      command tag
``nand_rd_tvalid``     in     1                      read data, AXI4-Stream
``nand_rd_tready``     out    1
``nand_rd_tdata``      in     256
``nand_rd_tlast``      in     1                      last beat of each frame packet
``nand_rd_tuser``      in     12                     tag, frame index, uncorrectable
====================== ====== ====================== ==========================================

APB4, interrupt, power and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ====== ====== =====================================================
Signal           Dir    Width  Notes
================ ====== ====== =====================================================
``psel``         in     1
``penable``      in     1
``paddr``        in     12     byte address; bits 1:0 are ignored
``pwrite``       in     1
``pwdata``       in     32
``pstrb``        in     4      byte strobes of a write
``pprot``        in     3      ignored
``pready``       out    1
``prdata``       out    32
``pslverr``      out    1      undefined address
``irq``          out    1      level, active high
``power_fail``   in     1      asynchronous, active high
``drain_done``   out    1      drain finished, held until reset
``flush_req``    in     1      persistence flush request, four-phase
``flush_ack``    out    1      persistence flush acknowledge
================ ====== ====== =====================================================

Host port
---------

Addressing
~~~~~~~~~~

A host byte address ``A`` selects logical frame ``A[40:12]``, line ``A[11:6]``
and beat ``A[5]``. Bits 47:41 must be zero. A beat whose address has a nonzero
bit in 47:41 or whose LFN is at or past ``LOGICAL_FRAMES`` is out of range.

Bursts
~~~~~~

A burst must have AxSIZE 5 (32 bytes) and AxBURST INCR or WRAP. INCR bursts
may be 1 to 256 beats and WRAP bursts 2, 4, 8 or 16 beats, aligned as AXI4
requires. The bridge splits every burst into line operations, one per line
touched. Beats of an INCR burst simply increment their address, and a burst may
cross frame boundaries.

The bridge may hold WREADY low until the burst's AW has been accepted. Write
data of bursts follows AW order as AXI4 requires.

Responses
~~~~~~~~~

Response codes are decided per burst or per beat as follows, highest
precedence first.

=========================================== ===================================================
Condition                                   Response
=========================================== ===================================================
any beat of the burst is out of range       DECERR on every R beat, or on B; nothing written
AxSIZE other than 5, or AxBURST FIXED       SLVERR on every R beat, or on B; nothing written
read of a poisoned beat                     SLVERR on that beat only; its data is undefined
partial write to a poisoned beat            that beat is not written; B is SLVERR; other beats
                                            of the burst are written
otherwise                                   OKAY
=========================================== ===================================================

A write beat with all 32 strobes set is a full-beat write and clears the
beat's poison. A write beat with no strobe set writes nothing and is never an
error. Read data of a beat with an error response is undefined.

A beat is poisoned when NAND lost it. A fill from NAND poisons every beat
that its spare beats list as poisoned, and every beat of a packet that is
uncorrectable or fails its CRC, unless a valid line or a written byte of the
cache covers it. A
read-around returns SLVERR on such a beat as well. Poison is written back to
NAND with the frame, so it survives cleaning, relocation and eviction.
Garbage collection follows the same rule. When it relocates a frame that is
resident in the cache, every valid line is taken from the cache, and only
beats that no valid line covers are poisoned if the NAND copy is lost.

A read miss whose mapping is stale on four NAND reads in a row (the spare
beats name another LFN, or the page is erased) gives up: every beat of the
frame that no valid line and no written byte covers is poisoned, the read
returns SLVERR on those beats, and the error log gets one entry with code 6.

A write is acknowledged when its B handshake completes with OKAY or SLVERR.
The bytes it wrote are then part of the persistent state as described under
Persistence.

Outstanding requests and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge accepts up to 64 read bursts and 64 write bursts, and ARREADY or
AWREADY stays low while 64 bursts of that kind are outstanding. A read burst
is outstanding until its last R handshake and a write burst until BVALID
rises for it. Inside, at most 128 read lines and 64 write lines are in
flight. A burst whose lines do not fit is split line by line as buffer lines
free up.

The ordering point of a request is the cycle in which its AR or AW handshake
completes. At most one AR and one AW complete in a cycle.

1. A read returns, for every byte, the value of the latest write to that byte
   whose ordering point is earlier than the read's.
2. A write accepted in the same cycle as a read and touching the same line is
   unordered with it: each byte of the read returns either the value before or
   after the write, as a whole line.
3. Reads never wait for reads. Two reads of the same line, from the same or
   different IDs, see the same data when no write comes between them.
4. Writes to the same bytes take effect in ordering-point order, whatever
   their IDs.
5. Responses of one ID return in the order of the ID's requests, separately
   for reads and writes. Responses of different IDs can interleave in any order,
   and R beats of different IDs can interleave at beat granularity.
6. A write's B is sent after every line of the burst is written to the cache
   and the directory updated. A read that starts after that B sees the data.

Reads and writes are split into line operations by two separate engines, each
in its own acceptance order. They meet only on a shared line. A read burst
that touches a line of an earlier write burst waits until that write burst
has been split, and a read of that line then waits for the write's data. A
write burst that touches a line of an earlier read burst waits in the same way
until the read burst has been split, and the write to that line takes effect
after the read has its data. Bursts that share no line never wait for each
other, so a read hit meets its latency bound while write bursts to other lines
wait for buffer space or for the cache.

Because of this, you may hold back the W data of a write until you have seen
the R data of later reads, as long as none of those reads touches a line of a
write whose data you are holding back, and none follows such a read in the
same ID. Note that the read buffer is allocated around a ring of 128 lines in
acceptance order. A read line that waits for held-back W data therefore stops
the splitting of later reads once the lines of unfinished read bursts, counted
from the oldest, fill about 124 lines of the ring.

Refused operations
~~~~~~~~~~~~~~~~~~

The cache can refuse a line operation for a while, for example while the dirty
budget is full or the frame's set has no replaceable way. The bridge then
retries the operation. Retries go out at most one every 8 cycles. Refused
reads are retried oldest first by acceptance, refused writes the same way, and
the two kinds take turns when both wait. While refused operations of one kind
wait, one of them is retried within 17 cycles of the previous retry of that
kind or of the first refusal, not counting cycles in which the cache's
operation channel is stalled or takes a new read line. A refused operation
holds back no operation on another line.

Latency and bandwidth
~~~~~~~~~~~~~~~~~~~~~

A read that hits the cache returns its first beat at most 8 cycles later than
the DRAM's own latency, measured from the AR handshake on the host port to the
first R beat valid, less the time from the DRAM AR handshake to its first R beat
valid. The DRAM read counted is the one that carries the first beat the host
wants, which is always that read's first beat. On a frame with poisoned beats
whose poison map read is sent for the hit, it is the longer of that read and
the map read. The bound holds with other reads in flight, of any shape, under
a DRAM that returns bursts whole or interleaves them, while RREADY is high, and
while write bursts to other lines wait for buffer space or for the cache. Random 64-byte read hits sustain at least 90 % of the
port's 32 bytes per cycle with a DRAM whose latency is up to 100 cycles and
which returns each burst whole. A DRAM that interleaves beats of different
bursts, as AXI allows, gives 0.90 to 0.97 beats per cycle on the same traffic.

A read miss on a die with ``q`` host reads queued ahead of it completes
within ``tR x (1 + q) + tSUS + MIN_RUN + 1500`` cycles with the default
registers and the NAND timings of the channel section. The reads ahead are the
host-class reads of the same die that the bridge holds or has sent to the die
and that have not finished when the miss's AR is accepted, wherever they wait.

With the DRAM port otherwise idle, the 1,040 program data beats of a page pair
leave on ``nand_wr`` within 1,144 cycles of the first beat while the channel
is ready. A program command is sent only once its first frame can stream, so
its first data beat follows the command within a few cycles.

Persistence
-----------

The persistent state of the bridge is the value of every byte of logical
capacity. Every byte reads as zero until it is first written.

Persistence flush
~~~~~~~~~~~~~~~~~

``flush_req`` and ``flush_ack`` form a four-phase handshake. You raise
``flush_req`` and hold it. The bridge writes every line dirtied by writes that
were acknowledged before ``flush_req`` rose to NAND, writes the mapping journal
tail, writes a copy of the block table of every die (see Block table below),
and then raises ``flush_ack``. You then lower ``flush_req`` and the bridge
lowers ``flush_ack``. Host traffic continues during a flush. A write
acknowledged after ``flush_req`` rose may or may not be part of the flush. A
flush requested before the host port opens is acknowledged after it has
opened.

Power failure
~~~~~~~~~~~~~

When ``power_fail`` is seen high, the bridge stops accepting AR, AW and W
transfers and promises no further response. It then drains every dirty frame
and the journal to reserved NAND blocks and raises ``drain_done``, which stays
high until reset. ``power_fail`` must stay high until reset. The drain finishes
within ``(ceil(D / 128) + 2) x tPROG + 5000`` cycles after ``power_fail`` rises,
where ``D`` is the frame budget register, provided the line budget register is
at or below the largest line budget given under Registers.

After the following reset and recovery, every byte returns the value of the
latest acknowledged write. A write that was accepted but not acknowledged
leaves each of its lines either entirely old or entirely new. A write whose
lines had all reached the cache when ``power_fail`` was seen may still be
acknowledged during the drain. Any other write is dropped and gets no
response.

Cleaning that is in flight when ``power_fail`` rises is cut short. A page pair
whose program command had been queued for its die before ``power_fail`` was
seen is programmed, and every other page pair of cleaning or collection is
abandoned. Every dirty frame is imaged, including a frame whose page pair is
programmed, and the image carries a larger sequence number than any such page
pair, so recovery takes the image. A page pair that fails its program during
the drain is not programmed again. Its frames are in the image or still at
their old home. The bound counts one ``tPROG`` for the program that each array
may hold when ``power_fail`` rises, one for every 128 image frames and one for
the commit record.

If ``power_fail`` rises after a reset but before the host port has opened,
recovery stops and ``drain_done`` rises within four cycles of the rise, or of
the bridge leaving reset if ``power_fail`` rose before that. A ``power_fail``
that is still high when ``rst_n`` rises counts as such a power failure. Only
the NAND commands stop: the L2P initialization in DRAM goes on,
RECOVERY_STATUS stays 1 and RECOVERY_CYCLES keeps counting until reset. NAND
is left as recovery found it, apart from erases of blocks that held no data,
so the next recovery starts from the same state.

Reset
~~~~~

Reset is the only reset of the block and can be asserted at any time, also in
mid-traffic. All cache, directory, queue and buffer state is lost. NAND keeps
its contents, and the bridge keeps nothing of DRAM except what recovery reads
back from NAND. While ``rst_n`` is low, every valid and ready output,
``pready``, ``irq``, ``drain_done`` and ``flush_ack`` are low. AWREADY, ARREADY
and WREADY stay low until recovery has finished, while recovery drives the
NAND and DRAM ports and the registers answer. Transfers on the NAND and DRAM
ports that were in flight at reset are abandoned, so the harness must drop
them too.

After a reset that follows a completed drain, every byte returns the value of
the latest acknowledged write, as after a power failure. After a reset without
a completed drain, writes that were held only in the cache are lost. Each line
then returns the value it had at some moment between the last completed
persistence flush or drain and the reset. The first AR or AW accepted after
recovery sees this state.

Recovery runs after every reset. It reads the spare beats of every block that
holds data, rebuilds the mapping, the valid counts and the block states,
restores the erase counts and the retiring and bad blocks from the newest
block table copy of each die, and then reloads the newest committed drain
image. The scan ignores a frame that fails its CRC and logs nothing for it.

After reset release the bridge first clears its block tables, about one cycle
per block of a die, while RECOVERY_STATUS still reads 0. RECOVERY_STATUS reads
1 from the start of the scan until recovery ends, and RECOVERY_CYCLES counts
only those cycles. At the same time the bridge writes every word of the L2P
table with an unmapped entry, one beat per cycle, which takes
``LOGICAL_FRAMES / 8`` cycles. The scan takes frames into the mapping only
after that, and holds its NAND reads once it has 16 frames waiting, so a
recovery never takes less than about ``LOGICAL_FRAMES / 8`` cycles (about 59
million at the product size). The scan reads whole frame
packets, one beat per cycle over all channels together, so it takes about 130
cycles per block plus 1,040 cycles per programmed page pair. Restoring the
block table adds one frame read per die and two cycles per block. The table below
gives measured times from reset release to the port opening, with the fast
NAND timings of the test geometry.

============================== ================ ===========================================
Case                           Cycles           Make target
============================== ================ ===========================================
blank NAND                     96,046           ``make test TESTS=top_flush`` (first reset)
1,140 frames after a flush     322,701          ``make test TESTS=top_flush`` (second reset)
============================== ================ ===========================================

At the product size a full NAND holds 67,108,864 page pairs, so a recovery
takes about 7 x 10^10 cycles (three minutes at 400 MHz).

Recovery uses the sequence table of the DRAM layout, so the DRAM behind
the master port must decode its addresses. A blank NAND leaves every byte
reading zero.

Block table
~~~~~~~~~~~

The bridge keeps a copy of each die's block table in NAND, so that erase
counts and grown bad blocks survive a reset. A copy is one frame with page
type 05h, written on its own die. Each of the eight slots of its page pair
holds the same frame. A copy of a die is written in these cases:

- at every persistence flush, before ``flush_ack`` rises, for every die,
- after a program fails on the die (its block becomes retiring),
- after an erase fails on the die (its block becomes bad).

A flush copy of a die is taken only once the die has no erase running or
waiting, so it counts every erase that the flush itself caused, including one
that its own page pair caused by taking the die below GC_HIGH free blocks. The frame
holds one 16-bit entry per block, block ``b`` in bits ``16 x (b mod 16) + 15``
to ``16 x (b mod 16)`` of data beat ``b / 16``, and zeros after the last
block. At the product size the 2,048 entries fill the frame exactly.

===== ============ ===================================================
Bits  Field        Meaning
===== ============ ===================================================
13:0  erase count  erases of the block, saturating at 3FFFh
15:14 state        0 good, 1 retiring, 2 bad
===== ============ ===================================================

Spare beat 0 of a copy carries the die number in the LFN field and a sequence
number above that of every earlier copy. At the next reset recovery takes the
copy with the largest sequence number of each die and restores the erase
count of every block from it. A block that the copy shows as retiring or bad
is bad after recovery if it holds no valid frame, and retiring if it does,
so its frames move and it then becomes bad. BLOCK_INFO shows the restored
values once the host port opens. A die without any copy starts with erase
counts of zero.

Erases that complete after the newest copy are not in it, so after a reset
without a completed flush the erase counts of those blocks are lower than
the number of erases by at most the erases since that copy. This is the same
bound as for data, which returns to its state at the last flush or drain.
A drain at power failure writes no copy. A copy that fails its program is
written again on another block, and a die with no free block for its copy
keeps the copy it has. If the newest copy of a die cannot be read at
recovery, the erase counts of that die start at zero and RECOVERY_STATUS
reads 4.

NAND channel contract
---------------------

Each channel controller serves its dies (die ``d`` on channel ``d % NUM_CH``)
and runs commands for different dies concurrently and commands for one die in
order. It accepts a command whenever its queue has room.

Command word
~~~~~~~~~~~~

========= ============ ===========================================================
Bits      Field        Notes
========= ============ ===========================================================
3:0       opcode       1 read, 2 program, 3 erase, 4 suspend, 5 resume, 6 status
7:4       die          global die number
18:8      block
29:19     page
31:30     planes       read: planes holding requested frames; program, erase: 11b
39:32     frame mask   read: bit ``4 x plane + slot`` requests that frame
42:40     retry level  read: read-retry level, 0 first
43        host class   1 for reads on behalf of a host request
55:48     tag          returned with completion and data
63:56     reserved     zero
========= ============ ===========================================================

Completion word
~~~~~~~~~~~~~~~

======= =========== ================================================================
Bits    Field       Notes
======= =========== ================================================================
7:0     tag
11:8    opcode
15:12   die
16      pass        program or erase passed, read finished
17      fail        program or erase failed
18      uncorr      any requested frame of a read was uncorrectable at this level
19      suspended   answer to suspend: the die is suspended
23:20   state       status: 0 idle, 1 read, 2 program, 3 erase, 4 program suspended,
                    5 erase suspended
31:24   reserved
======= =========== ================================================================

Every command except resume gets exactly one completion. A read completes
after the last of its frame packets. A program or erase completes when its
array time ends, with its own opcode and tag, also when it was suspended and
resumed on the way. A resume gets no completion of its own.

Operations
~~~~~~~~~~

Read
  The die's array is busy for ``tR`` and then each requested frame is sent as
  one packet of 130 beats: two spare beats and then 128 data beats, frame
  packets in frame-index order. ``nand_rd_tuser`` carries the tag in bits 7:0,
  the frame index (``4 x plane + slot``) in bits 10:8 and the uncorrectable
  flag in bit 11, the same on every beat of a packet. The flag is known on the
  first beat because the controller decodes the frame before sending it. An
  uncorrectable packet's data is undefined. A die accepts its next read while
  the previous read's data is still moving out (cache read), and its array time
  starts as soon as the previous array time ends.

Program
  Writes the eight frames of a page pair, ``tPROG``. Its data is 8 frame
  packets of 130 beats (spare beats first) on ``nand_wr``, frame index order,
  ``tlast`` on the last beat of each frame, ``tuser`` equal to the command tag.
  Program data on a channel must follow the order of that channel's program
  commands. A die accepts the data of its next program while the current one
  runs (cache program) and starts it when the current one ends. Pages of a
  block must be programmed in increasing order, and a page is programmed at
  most once between erases. A program breaking either rule fails.

Erase
  Erases both planes of a block, ``tBERS``. Every page then reads as all ones,
  spare beats included.

Suspend and resume
  Suspend stops the die's program or erase within ``tSUS`` and completes with
  the suspended flag. While a program is suspended the die accepts reads only.
  While an erase is suspended it accepts reads, and programs of other blocks.
  Resume continues the suspended operation with its remaining time, and its
  completion is the suspended operation's own. A suspend of an idle or reading
  die completes at once without the suspended flag.

Status
  Completes at once with the die state and the pass, fail and uncorr flags of
  the last finished operation.

Host-class packets are sent ahead of background packets at packet boundaries.

The bridge sends a die its next program command only after the die has
completed its previous program, so no die holds a cache program in normal
operation. Once ``power_fail`` has been seen, the drain's programs may be sent
as cache programs behind the program in the array, so that the image stream
starts at once.

Timings are harness parameters. The CI values are ``tR`` 2,000,
``tPROG`` 12,000, ``tBERS`` 40,000 and ``tSUS`` 400 cycles.

Faults
~~~~~~

A read of a page can be uncorrectable below some retry level and correct at or
above it, or uncorrectable at every level. A program or an erase can fail. A
factory bad block fails every erase and program. The bridge erases every block
before its first program, so it finds factory bad blocks by their failed
erase. A block whose erase failed is never used again. A block whose program
failed takes no further programs and is retired once its valid data has moved.

Spare beats
~~~~~~~~~~~

Each frame carries two spare beats ahead of its 128 data beats.

====== ========= ===============================================================
Beat   Bits      Field
====== ========= ===============================================================
0      31:0      LFN, the segment number of a system page, or the die of a block
                 table copy; all ones if empty
0      95:32     sequence number, 64 bits
0      103:96    page type: 00h empty slot, 01h data, 02h drain image, 03h journal,
                 04h checkpoint segment, 05h block table, 06h commit record,
                 07h byte masks, FFh erased
0      167:104   line mask: lines carried by a drain image frame
0      255:168   zero
1      127:0     poison mask, one bit per data beat
1      223:128   zero
1      255:224   CRC-32C
====== ========= ===============================================================

The CRC is CRC-32C (Castagnoli, reflected, initial value FFFFFFFFh, final
inversion) over the 4,160 bytes of the packet in transfer order, beat 0 first
and bytes of a beat from bits 7:0 upward, with the CRC field taken as zero. An
erased frame has page type FFh and fails the CRC. A data frame's sequence
number orders copies of one LFN: a copy written by cleaning takes a new number,
and a copy relocated by garbage collection keeps the number of its source.

DRAM layout
-----------

The bridge owns the whole DRAM behind its master port. The regions start at
fixed bases, which the BASE registers show in 4 KiB units.

================ =============== =============================================================
Region           Default base    Contents
================ =============== =============================================================
L2P table        0_0000_0000h    4 bytes per LFN: bit 31 mapped, bits 28:0 PFA
P2L table        0_8000_0000h    4 bytes per physical frame (LFN), one beat per page pair
Cache frames     1_0000_0000h    frame ``set x 16 + way`` at base + 4 KiB x index
Staging          1_0800_0000h    64 page pairs of 32 KiB
Journal ring     1_0820_0000h    64 KiB ring of 16-byte entries
Poison map       1_0840_0000h    16 bytes per cache frame, one bit per beat
Sequence table   2_0000_0000h    8 bytes per LFN (3.5 GiB at the product size), the sequence
                                 number of each mapped frame's home, used only by recovery
================ =============== =============================================================

Every mapping update appends a journal entry: the LFN in bytes 3:0, the new
L2P word in bytes 7:4 and the sequence number of the new copy in bytes 15:8.
Entries are written in update order and the ring wraps. Updates of one mapping
line (16 consecutive LFNs) are journaled in the order they were issued inside
the bridge. Updates of different lines can be journaled in another order,
because an update whose line misses the mapping cache waits for its line while
updates of other lines go on. The P2L entry of a
physical frame is the LFN written there, and it is a hint only: a frame is valid
only when the L2P entry of that LFN points back at it.

BLOCK_INFO shows a block's valid count within 16 cycles of a BLOCK_SELECT
write. While the bridge is idle (no host request in flight and no cleaning,
collection or erase running) the valid count of every block equals the number
of L2P entries that point into it.

A PFA packs die (bits 28:25), block (24:14), page (13:3), plane (2) and slot
(1:0). DRAM contents at reset are never trusted: the bridge initializes what
it uses.

Registers
---------

Registers are 32 bits on APB4. Accesses complete with ``pready`` high in the
first cycle of the access phase, with no wait states. The one exception is an
access whose setup phase comes before the bridge has left reset. Its
``pready`` stays low until the first access cycle after the bridge has left
reset, in which the register is read, and rises in the next cycle with the
register's value. An access whose setup phase is sampled at the first rising
edge of ``clk`` after ``rst_n`` rises therefore gets two wait states, one
sampled at the second edge gets one, and a later one none. A write takes effect once, in the cycle in which ``pready``
is high. An access to an address not listed gets
``pslverr`` and has no effect. Writes to read-only registers are ignored
without error. Each register keeps only the bits of its fields, and every
other bit is reserved, ignored when written and read as zero.

================== ======= ====== ============ =====================================================
Name               Offset  Access Reset        Description
================== ======= ====== ============ =====================================================
ID                 000h    RO     494F4C31h    block identifier
VERSION            004h    RO     00010000h    major 31:16, minor 15:0
CTRL               008h    RW     00000001h    bit 0 GC enable, bit 1 GC cost-benefit policy,
                                               bit 2 static wear leveling enable
STATUS             00Ch    RO     0            bit 0 host port open, bit 1 mapping ready,
                                               bit 2 power fail seen, bit 3 ``flush_ack``
IRQ_STATUS         010h    RW1C   0            interrupt sources, bits 7:0 (see Interrupts)
IRQ_ENABLE         014h    RW     0            bits 7:0 as IRQ_STATUS; ``irq`` is the OR of
                                               enabled status
FRAME_BUDGET       020h    RW     4096         dirty frame budget ``D``, bits 15:0
FRAME_HIGH         024h    RW     3584         dirty frames that start background cleaning,
                                               bits 15:0
LINE_BUDGET        028h    RW     163840       dirty line budget, bits 21:0
LINE_HIGH          02Ch    RW     143360       dirty lines that start background cleaning,
                                               bits 21:0
GC_LOW             040h    RW     8            free blocks per die that start GC, bits 11:0
GC_HIGH            044h    RW     16           free blocks per die that stop GC, bits 11:0
GC_RESERVE         048h    RW     4            free blocks per die kept for GC and system
                                               writes, bits 11:0
WEAR_DELTA         04Ch    RW     256          erase count spread that starts static wear
                                               leveling, bits 15:0
MIN_RUN            050h    RW     3000         minimum resumed run of a program or erase,
                                               cycles, bits 15:0
RETRY_LIMIT        054h    RW     7            highest read-retry level, bits 2:0 (see below)
CKPT_RATE          058h    RW     1024         cycles between checkpoint segment copies,
                                               bits 15:0
BASE_L2P           060h    RO     00000000h    L2P base, 4 KiB units, bits 21:0
BASE_P2L           064h    RO     00080000h    P2L base
BASE_CACHE         068h    RO     00100000h    cache frames base
BASE_STAGING       06Ch    RO     00108000h    staging base
BASE_JOURNAL       070h    RO     00108200h    journal base
BASE_POISON        074h    RO     00108400h    poison map base
BASE_SEQ           078h    RO     00200000h    recovery sequence table base
DIRTY_FRAMES       080h    RO     0            frames with a dirty or pending line
DIRTY_LINES        084h    RO     0            dirty lines, pending byte-mask lines included
FREE_BLOCKS        088h    RO     0            free blocks over all dies
LOGICAL_FRAMES     08Ch    RO     parameter    host capacity in frames
GEOMETRY           090h    RO     parameter    dies 7:0, channels 11:8, log2 blocks 19:16,
                                               log2 pages 27:24
CACHE_GEOMETRY     094h    RO     parameter    log2 sets 7:0, ways 15:8, miss entries 23:16
BLOCK_SELECT       098h    RW     0            block shown by BLOCK_INFO: die 14:11, block 10:0
BLOCK_INFO         09Ch    RO     undefined    selected block: valid count 15:0, state 19:16
                                               (0 free, 1 open, 2 closed, 3 erasing, 4 retiring,
                                               5 bad, 6 not yet erased), erase count 31:20
                                               (saturates at FFFh)
RECOVERY_STATUS    0B0h    RO     0            state of the last recovery, 2:0 (0 none yet,
                                               1 running, 2 recovered from NAND, 3 blank NAND
                                               formatted, 4 ended with an error)
RECOVERY_CYCLES    0B4h    RO     0            cycles the last recovery took
GC_BLOCKS          0C0h    RO     0            victim blocks that GC finished
GC_FRAMES          0C4h    RO     0            frames programmed by GC relocation
HOST_FRAMES        0C8h    RO     0            frames programmed by cleaning
ERRLOG_STATUS      100h    RO     0            entries 4:0, overflow bit 8
ERRLOG_ENTRY       104h    RO     0            oldest entry: code 3:0, source 7:4
ERRLOG_INFO        108h    RO     0            oldest entry's information word
ERRLOG_POP         10Ch    WO     n/a          any write removes the oldest entry
HIST_CTRL          200h    RW     0            bit 0 snapshot (write 1, reads 0), bit 1 freeze
HIST_MAX           210h    RO     0            largest latency of path ``p`` at 210h + 4 x ``p``,
                                               snapshot copy, bits 23:0
HIST_BASE          400h    RO     0            bin ``b`` of path ``p`` at 400h + 64 x ``p`` + 4 x ``b``,
                                               snapshot copy
================== ======= ====== ============ =====================================================

Change the geometry-dependent budgets only while the host port is idle. The
region bases are fixed because every unit uses its region from reset on and
the bridge initializes DRAM only once after reset. BLOCK_INFO is undefined
until the host port opens. Addresses from 200h to 7FCh that the table does
not list read as zero and get no ``pslverr``.

RETRY_LIMIT is read in the cycle in which the first beat of an uncorrectable
read's packet is taken on ``nand_rd``. The read is then retried at the next level if that level is at most
the value in that cycle, and otherwise ends uncorrectable. A retry decided
before a write of RETRY_LIMIT still goes out at its level.

Dirty budgets
~~~~~~~~~~~~~

The bridge keeps dirty frames at or below FRAME_BUDGET and dirty lines at or
below LINE_BUDGET. A frame counts as dirty from the moment one of its lines is
dirty or holds bytes of a partial write still waiting for its fill. A write
that would exceed a budget waits until cleaning makes room. Background
cleaning starts above FRAME_HIGH or LINE_HIGH.

The drain writes the dirty lines as image frames of at least 56 lines each
(sparse frames are packed line by line), streams each page pair of the image in
1,040 cycles and then the commit record, whose program ends one ``tPROG`` after
its data. For the drain to meet its bound, LINE_BUDGET must therefore be at or
below

``Lmax(D) = 56 x (8 x P(D) - 1)`` lines, with
``P(D) = floor(((ceil(D / 128) + 1) x tPROG + 3000) / 1040) - 1`` page pairs.

=========== ============ ============
``D``       ``P(D)``     ``Lmax(D)``
=========== ============ ============
256         36           16,072
1,024       105          46,984
2,048       198          88,648
4,096       382          171,080
=========== ============ ============

The table is for ``tPROG`` 12,000. The reset value of LINE_BUDGET meets the
bound at the reset value of FRAME_BUDGET.

Garbage collection
~~~~~~~~~~~~~~~~~~

Garbage collection frees NAND blocks die by die. Each die is paced by its own
free blocks, ``free(d)``, which are the erased blocks in the free pool of die
``d`` as FREE_BLOCKS counts them (the drain reserve is not included), and by
three registers.

=========================== ===========================================================
Free blocks on a die        Behaviour
=========================== ===========================================================
GC_HIGH or more             no new victim is taken on the die, the current one finishes
GC_LOW up to GC_HIGH        collection that started below GC_LOW goes on, taking new
                            victims, in the program slots that host writes leave idle
below GC_LOW                collection starts on the die while CTRL bit 0 is set, and
                            host-stream page pairs on the die are paced (see below)
GC_RESERVE or fewer         a host-stream page pair that needs a new block on the die
                            waits for a free block, while GC, system and drain streams
                            go on
=========================== ===========================================================

Collection runs on up to four dies at once, one victim block per die, with up
to 32 frames in flight. It sends its frames to be programmed in groups of up to
one page pair, with no time gap between groups, so its pace on a die is set
only by the host pacing below and by the program slots of the die. CTRL bit 1
selects the victim policy: 0 takes the closed block with the fewest valid
frames (greedy), 1 weighs utilization against age (cost-benefit). A block whose
program failed is taken first and retired once its valid data has moved.
Clearing CTRL bit 0 stops new victims, and victims already taken are finished.
A die at GC_RESERVE programs nothing for the host until collection has freed
one of its blocks.

A victim is taken on a die only when the GC stream of the die has room for
every valid frame the victim can hold. The block manager sorts closed blocks
into eight bins by valid count, bin ``b`` holding the blocks with
``b x P`` up to ``(b + 1) x P - 1`` valid frames for a block of ``P`` page
pairs (bin 7 also holds the full blocks). A victim from bin ``b`` needs
``ceil((b + 1) x P / 8)`` page pairs, and a retiring or wear-leveling victim
needs ``P``. The room is one whole block while the die has a free block and
GC_RESERVE is not zero, because host-stream page pairs never take the last
GC_RESERVE free blocks. Otherwise it is the page pairs left in the die's open
GC block. A request that finds no room is answered with no victim, and the
collector asks again later. Because a started victim always fits, and frees a
block once it has moved, collection on a die never stops for lack of space.
The collector sends a page pair of fewer than eight frames only for the last
frames of a victim, or when all of its frame contexts hold frames waiting to
be sent, and only to a die whose GC stream can take a page pair at once, so a
die without space never holds the collection of the others.

Host pacing
"""""""""""

Below GC_LOW the host and the collector share the program slots of a die in
proportion to the die's deficit, ``deficit(d) = GC_LOW - free(d)``. The block
manager counts, for each die, the GC-stream page pairs allocated on the die
since the last host-stream page pair allocated on it. The count saturates at
16,383, and every host-stream page pair allocated on the die clears it. A
host-stream page pair on die ``d`` is refused while all of these hold when the
allocation is decided:

- CTRL bit 0 is set.
- Die ``d`` has a victim in progress, from the block manager's answer that
  hands it to the collector until the collector reports it done. A victim
  forced by static wear leveling counts like any other.
- The count of GC-stream page pairs on ``d`` is below ``4 x deficit(d)``.

The rule applies to every host-stream page pair, also to one taken from a block
that is already open, and it is checked before the GC_RESERVE rule. A refused
page pair is answered like one refused at GC_RESERVE, and the page writer asks
again later, for the next die. The count uses only comparisons, so the pace
follows the free blocks of the die as they change and never depends on a time
gap. A die that has nothing to collect never holds host writes.

For example, with GC_LOW 8 and five free blocks on a die, a host page pair on
the die is followed by twelve GC page pairs before the next host page pair is
allocated there. At four free blocks it takes sixteen. The factor of four
covers a write amplification of up to five with one block of deficit. Under a
steady write load the rule is meant to hold the free blocks of each die
between GC_RESERVE and GC_LOW, where the share of GC matches the write
amplification. This is not reached yet. In ``top_gc_steady`` (``make
test-long``, GC_LOW 3, GC_RESERVE 1) some die stays at GC_RESERVE through the
whole measurement, at 5.62 bytes per cycle of host writes and a write
amplification of 3.91.

From GC_LOW up, the collector reads the next page pair of a victim only while
no host-stream page pair is allocated on the victim's die and not yet
programmed, so collection there uses only the program slots that host writes
leave idle. Moves of static wear leveling use the GC stream and follow the
same two rules, with one exception. A die that is due for static wear
leveling, or has a forced victim in progress, counts as one block below
GC_LOW whatever its free blocks. Its host page pairs then wait for four GC
page pairs each while a victim is in progress, and its victim reads page pairs
without waiting for idle program slots, which never come under steady host
writes.

After a reset, a block that has never held data is erased only while its die
has fewer than GC_HIGH free blocks. FREE_BLOCKS and the watermarks count erased
blocks only, and the blocks not yet erased stay in reserve until a die needs
them, so collection that starts below GC_LOW can stop once those are erased.

Static wear leveling
~~~~~~~~~~~~~~~~~~~~

Every erase raises the block's erase count. While CTRL bit 2 is set, the block
manager compares on each die the highest erase count of its free blocks with
the lowest erase count of its closed data blocks. When the first exceeds the
second by more than WEAR_DELTA, that cold block is handed to the collector as
the die's next victim, after blocks whose program failed and ahead of the
policy's choice, even when the die has GC_HIGH free blocks or more. Its valid
frames move like those of any victim, and the block is erased and joins the
free pool. The free pool hands out a block whose erase count exceeds the die's
lowest free-block count by more than WEAR_DELTA only when no other free block
is left. With CTRL bit 2 clear, or CTRL bit 0 clear, no block is forced.
Erase counts, and the blocks that are retiring or bad, are kept across a
reset as described under Block table.

Error log and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The error log is a 16-entry FIFO. Each entry has a source, a code and an
information word.

================== ====== ============================================== ======================
Source             Code   Event                                          Information word
================== ====== ============================================== ======================
1 host interface   7, 8   a burst refused by its decode (SLVERR, DECERR) host address 43:12
1 host interface   7      a partial write to a poisoned beat             LFN
2 miss handler     1, 5   a fill or read-around packet uncorrectable     LFN
                          after every retry (1) or failing its CRC (5)
2 miss handler     6      a stale mapping on the fourth read in a row    LFN
3 die scheduler    1, 2   a frame read uncorrectable at its last level   PFA of the frame
                          (1), or corrected by a retry (2)
4 page writer      1, 5   a hole read lost (1) or failing its CRC (5)    LFN
4 page writer      3      a page pair of cleaning or collection failed   PFA of the page pair
                          its program
5 block manager    4      an erase failed                                PFA of the block
7 DRAM port        9      a DRAM burst got a non-OKAY response           DRAM byte address
                                                                         33:2 of the burst
8 power-loss unit  3      a block table copy, drain image page pair or   PFA of the page pair
                          commit record failed its program
================== ====== ============================================== ======================

Source 6 is the mapping, which logs nothing. The die scheduler logs one entry for every
read of a frame that ended uncorrectable or needed a retry, and a fill or
hole read that ends uncorrectable also leaves an entry from source 2 or 4, so
one bad frame can leave several entries. A PFA of a page pair has its plane
and slot bits zero, and that of a block its page bits as well.

The log takes every entry in the cycle in which it arrives. Entries that
arrive in one cycle enter in source order, the DRAM port's read bursts before
its write bursts. An entry that arrives when the log holds 16 entries,
counting those entered earlier in the same cycle, is dropped and sets the
overflow bit. A pop frees its place from the next cycle on.

A read miss that finds a stale mapping (the NAND frame holds another LFN or is
erased) looks the address up again and logs nothing. Only when four reads of
the frame in a row were stale does it log code 6 from source 2, with the LFN,
and the read completes with SLVERR.

Interrupts
~~~~~~~~~~

IRQ_STATUS holds the raw status of every source, whether enabled or not.
``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. An event
bit is set by its event and stays set until you write 1 to it. A level bit
follows its condition one cycle late, and a write of 1 to it has no effect. An
event in the same cycle as the write that clears its bit leaves the bit set.

=== ================= ======= ===========================================================
Bit Name              Kind    Set by
=== ================= ======= ===========================================================
0   ERRLOG            level   the error log holds at least one entry
1   ERRLOG_OVERFLOW   event   an error-log entry was dropped (as ERRLOG_STATUS bit 8)
2   DRAIN_DONE        event   a power-fail drain finished, with or without error
3   BLOCK_RETIRED     event   an error-log entry with code 3 arrived (a program failed, so
                              its block is retired), also when the full log dropped it
4   POWER_ERROR       event   a drain ended with an error, or RECOVERY_STATUS became 4
5   RESERVE           level   the free pool of some die is at or below GC_RESERVE, from the
                              opening of the host port on
6   UNCORRECTABLE     event   an error-log entry with code 1 arrived at the log, also when
                              the full log dropped it
7   FLUSH_DONE        event   ``flush_ack`` rose
=== ================= ======= ===========================================================

ERRLOG_STATUS bit 8 and IRQ_STATUS bit 1 are one flop, so clearing either
clears both.

Counters
~~~~~~~~

GC_BLOCKS, GC_FRAMES and HOST_FRAMES are 32-bit counters that wrap and are
cleared only by reset. A frame counts when its program passed. You can compute
the write amplification over an interval from the differences of two readings
as (GC_FRAMES + HOST_FRAMES) / HOST_FRAMES.

RECOVERY_CYCLES counts the cycles in which RECOVERY_STATUS reads 1. It restarts
from zero when a recovery starts and keeps its value when the recovery ends. It
saturates at FFFFFFFFh.

Latency histograms
~~~~~~~~~~~~~~~~~~

The bridge measures four paths:

==== ============ ======================================================================
Path Name         Latency
==== ============ ======================================================================
0    read hit     from the AR handshake to the first cycle with RVALID high for the burst,
                  when every line of the burst was served from the cache
1    read miss    the same, for a burst with a line that came from a read-around or
                  was replayed after a fill
2    write        from the AW handshake to the first cycle with BVALID high for the burst
3    NAND read    from the handshake of a read command on a NAND command queue to the
                  handshake of its completion, for every read command (a read-retry
                  is a command of its own)
==== ============ ======================================================================

A latency is the difference of the two cycle numbers, so a response in the
cycle after the handshake has latency 1. Latencies above FFFFFFh count as
FFFFFFh. A burst that its decode answers with DECERR or SLVERR is counted too,
a read on path 0 and a write on path 2.

Each path has sixteen bins. Bin 0 counts latencies below 16 cycles, bin ``k``
from 1 to 14 counts latencies from 2^(k+3) to 2^(k+4) - 1, and bin 15 counts
latencies of 2^18 cycles and more. Bins are 32-bit counters that saturate at
FFFFFFFFh. Each path can count a latency in every cycle. The host interface
reports one host latency per cycle, reads first, and holds up to four write
latencies meanwhile. A write latency that finds those four places taken is not
counted, which can happen only while reads and writes both complete a burst in
nearly every cycle.

The live bins and maxima cannot be read. Writing 1 to HIST_CTRL bit 0 copies
every live bin and maximum into the snapshot copy that the bins and HIST_MAX
addresses read, and clears the live ones. Take a snapshot after the measured
traffic has ended, because a latency reported less than 8 cycles before the
write of HIST_CTRL can land on either side of the snapshot. While HIST_CTRL
bit 1 (freeze) is 1 no latency is counted. Reset clears both copies and
counting is enabled.

Where requests meet
-------------------

================================================= ===============================================
Case                                              Outcome
================================================= ===============================================
AR and AW accepted in the same cycle, same line   unordered; the read sees the line entirely
                                                  before or entirely after the write
read, then write to the same line                 the read never sees the later write
write, then read to the same line                 the read sees the write
two writes to the same byte                       the later ordering point wins
reads of the same line from two IDs               both see the same data; neither waits
partial write to a poisoned beat                  beat kept poisoned, B SLVERR
full-beat write to a poisoned beat                poison cleared, data written
write to a line whose frame is being filled       the write waits and then wins over the fill
write to a frame being cleaned or relocated       the write wins; the frame stays dirty
read of a frame being relocated                   returns the latest acknowledged data
flush_req while writes are in flight              writes acknowledged before flush_req rose are
                                                  flushed; later ones may be
power_fail while writes are in flight             acknowledged writes survive; unacknowledged
                                                  lines are old or new, whole
reset while writes are in flight                  as a reset without a completed drain
uncorrectable fill of a partly written frame      only beats that no valid line and no written
                                                  byte covers are poisoned
two host reads queued on one die                  served in arrival order, host class first
================================================= ===============================================
