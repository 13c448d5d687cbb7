Iolite-FTL microarchitecture
============================

The bridge is split into units that meet only through the channels described
here. Every unit has its own folder under ``rtl/`` and its own prefix, and
every signal carries the prefix of the unit that drives it. The shared widths,
field positions and codes are in ``rtl/include/iol_defs.vh`` and
``rtl/include/iol_nand.vh``.

================= ======================= ======== ================================================
Unit              Module                  Prefix   Job
================= ======================= ======== ================================================
Host interface    ``iol_host``            ``hst``  AXI4 slave, request table, read and write buffers
Frame directory   ``iol_dir``             ``dir``  way tables, lookup pipeline, PLRU, dirty counts
Miss handler      ``iol_miss``            ``mis``  frame entries, fills, read-arounds
DRAM port         ``iol_dram``            ``drm``  AXI4 master, arbitration, line hazards, poison
Evictor           ``iol_evict``           ``evc``  dirty budgets, victim choice, flush sweep
Page writer       ``iol_page_writer``     ``pgw``  staging, spare beats, programs, completions
Mapping           ``iol_map``             ``map``  L2P cache, CAS, valid and reader counts, journal
Block manager     ``iol_block``           ``blk``  free pool, open blocks, erases, bad blocks, bins
Garbage collector ``iol_gc``              ``gc``   victims, relocation, merges
Die scheduler     ``iol_sched``           ``sch``  per-die queues, retries, suspend, channel ports
Power-loss unit   ``iol_power``           ``pwr``  drain, image reload, recovery scan
Registers         ``iol_regs``            ``reg``  APB4 registers, interrupt, error log
================= ======================= ======== ================================================

Conventions
-----------

A channel is a valid and ready pair with a payload. The payload is held stable
while valid is high and ready is low. Ready never depends combinationally on
valid of the same channel. A response channel has no ready: its receiver
reserved room for it before it sent the request. Responses on one channel come
back in request order. Every unit resets its control state with the common
active-low reset and takes no request until its own initialization is done.

Every unit is laid out on its own against the same constraints as the top, so
each of its inputs arrives 1,000 ps after the clock edge and each output must
be ready 1,000 ps before the next one. A path from an input straight to an
output of a unit therefore has 500 ps, and units register what they send where
that is too little.

Common blocks
-------------

The RAMs sit behind wrappers in ``rtl/common``. An array of up to 4,096 bits
is built from flops and a larger one is tiled from the PDK's macros, with the
same port behaviour either way. The two-port wrapper tiles the register files
of 64 words by 64 bits and 32 words by 46 bits. The 128-word register file is
not used, because its abstract puts the power straps 24 nm from the signal pins
and the router leaves spacing violations at nearly every pin it reaches.

==================== ========================================================
Block                Port behaviour
==================== ========================================================
``iol_ram_sp``       One port. A cycle with ``en`` high and ``we`` low reads
                     ``addr``, and ``rdata`` shows the word in the next cycle.
                     ``rdata`` then holds while ``en`` is low and in a write
                     cycle.
``iol_ram_sp_mask``  As ``iol_ram_sp``, and a write changes only the bits
                     whose ``wmask`` bit is 1.
``iol_ram_1r1w``     One read port and one write port, with read data in the
                     cycle after ``rd_en``. A read of the address written in
                     the same cycle returns the old word.
==================== ========================================================

Host interface
--------------

The host interface turns AXI4 bursts into line operations on the directory and
moves their data between the host and the DRAM port.

====================== ==================================================================
Module                 Job
====================== ==================================================================
``iol_host_split``     one per direction: takes bursts, checks them and splits them into
                       line operations in acceptance order
``iol_host_table``     line entries, hazards on a line, directory operations, retries
``iol_host_rd``        read bursts, 128-line read buffer, R channel, read latency
``iol_host_wr``        write bursts, 64-line write buffer, W and B channels, write latency
``iol_host``           error log lanes and the latency event output
====================== ==================================================================

Splitting
~~~~~~~~~

Each splitter keeps its bursts by position, the count of accepted bursts
modulo 128, in 64 slots. A burst is pending from its handshake until its last
line operation is issued or its error response is decided. Every pending burst
publishes the range of lines it touches (the whole region for WRAP) to the
other splitter. Write buffer lines are allocated in circular order, and a
write burst waits at the first line that is still busy, because write data
arrive in AW order.

The read splitter hands out lines in two stages. A read burst of up to 16
lines takes as its first line the first free line in a window of four at the
allocation pointer, found a cycle ahead from the next pointer, so a burst that
meets an idle splitter still has its first line operation one cycle after its
handshake. The pointer then moves past the burst's other lines, which reserves
them, and the burst passes to the remaining-line stage. That stage issues the
other lines of passed bursts in acceptance order, in cycles that no first line
uses, each once its buffer line is free. So the first line of a new burst
never waits behind the other lines of an older one, and the lines of a burst
stay contiguous in the ring, which the read buffer relies on. A first line is
issued only while the lines of unfinished bursts, counted from the first line
of the oldest one, plus the new burst and the window fit in the ring, so a
window never reaches a reserved line. A read burst of more than 16 lines is
split whole in circular order once no remaining lines are owed, because a
256-beat burst has 129 lines and reuses its own first lines. The limit covers
every WRAP burst. The split count that the other splitter watches still moves
in acceptance order, when the last line of a burst is out.

A burst issues lines only when no older pending burst of the other direction
overlaps its range. A read burst that enters an idle splitter is compared at
its handshake, when every pending write burst is older. A write burst that
enters an idle splitter stores the read acceptance count and is compared one
cycle later, like a queued burst, so that the AW inputs reach only registers.
This costs a write burst one cycle when older reads are still being split. A
burst that had to queue stores the other direction's acceptance count at its
handshake and a flag, set when older bursts of the other direction were
pending. The flag drops when the other direction's split count reaches the
stored count. A burst that still has the flag when it is loaded spends one
more cycle being compared against the other direction's positions below the
stored count. The resulting conflict vector loses a bit each time one of those
bursts finishes splitting.

A beat from the DRAM port that is the next one its burst owes on R, for the
oldest burst of its ID, goes straight to R in the cycle after it lands when no
beat is queued ahead of it. It also enters the output queue, where it stays as
the head while R is stalled. The first beat of a burst that lands while R is
busy goes to a two-entry first-beat queue, which R shows ahead of the output
queue once the beat on R is taken, unless a beat of the same ID is queued or in
the pick stage. So a first beat waits at most one cycle behind beats of other
bursts while RREADY is high. The route decision drives neither the data
enables nor the data select.

Each read buffer line has two flags, set at allocation: the beat it is wanted
from (only the first line of a burst can start at its second beat) and whether
only that beat is wanted (the first line of an INCR burst that starts at beat
1, or the last line of one that ends at beat 0). ``hst_rline_beat`` and
``hst_rline_one`` show them to the DRAM port, which reads only the wanted
beats. A line is complete when its wanted beats are in. The miss handler sends
beat 0 and then beat 1 of every line, so a line that it feeds is complete at
beat 1, which keeps that beat out of a later use of the line. A beat acts on
its owner burst only while the burst still holds the line and the line is the
burst's current one, and the burst information written when a burst slot is
taken again goes ahead of every beat and lookup of that cycle.

Each read burst keeps a flag that tells whether the line after its current one
is complete, looked up again in the cycle after the burst moves on, so that
the R pick has no buffer lookup behind its arbiter. A line that completes in
the very cycle its burst moves onto it costs that burst one idle cycle.

WREADY is high only while the write-buffer line of the next beat has been
allocated. It comes from registers. The line of the next beat is compared with
the allocation pointer a cycle ahead, once for each outcome of that cycle's
allocation, and the registered allocation selects the result.

Line table
~~~~~~~~~~

A new read line waits for the youngest older write to its line, and a new write
line waits until the older reads of its line have their data. The splitters can
insert a read line and a write line in the same cycle. Those share a line only
when their bursts were accepted in the same cycle, and the ordering rules leave
such a pair unordered, so neither checks the other.

A read line that is not blocked goes straight to the directory when no older
read line waits for a pick. The operation register loads every new read line
that could go straight, and the hazard check gates only its valid bit, so the
line address comparison stays off the register's enables. A line loaded while
blocked is marked issued until its write completes, and then it is picked like
any other waiting line. Otherwise it waits in the table, and the pick stage
does not yield to it, so that a younger read never takes the die's read slot
ahead of an older miss. Other lines are picked round robin, reads and writes in turn. A refused operation is flagged in
its entry. Lines are allocated around the ring in acceptance order, so the
oldest flagged entry of a kind is the first one at or after the allocation
pointer, and a priority pick from that pointer finds it. The read pointer can
pass a line still in flight (a busy line skipped by the window, or an older use
under a reservation). Such a line is flagged as passed until it is allocated
again, and passed refused lines rank ahead of the others. The age mask of that pick is
registered, so it lags the pointer by a cycle. This only ranks the lines of the
previous cycle's allocation as the oldest, and those cannot be refused yet,
because a refusal returns at least four cycles after its line was allocated.
The pick is made a cycle before the retry. A refusal of the previous cycle is held in a register of
its own and compared with that pick by age, so that a late refusal of an older
entry is not passed over and the directory response stays off the priority
pick. A picked line
waits for one cycle when a new read line arrives, and then goes ahead of the
next one, so that the pick stage never waits for the read's hazard check.
Retries alternate between the
kinds, and 8 cycles pass between retries so that retries do not take directory
slots from new operations and the background ports.

Latency events
~~~~~~~~~~~~~~

A 24-bit counter is the time base. Each burst stores the time of its handshake
and counts the wraps of the counter up to two, which is enough to saturate an
interval at ``2^24 - 1`` cycles. A read's interval ends when its first beat is
at the head of the R queue with RVALID high, and its event goes out after the
last beat pops. A read burst therefore keeps its burst index until that pop. A
read counts as a miss when any of its lines got a replay from the miss handler
or data from a read-around. A write's interval ends when BVALID rises.

Both directions share one event output, and read events go first. Write events
wait in a four-entry queue, and a write event that finds the queue full is
lost. The queue fills only while reads and writes both complete a burst in
nearly every cycle.

Directory
---------

The directory is a four-stage pipeline: arbitration, RAM read, compare and
decision, and write back. The RAM read and compare stages take the updates of
older operations still in the pipeline from the write-back registers, so a
younger operation on the same set sees them.

====================== ==================================================================
Module                 Job
====================== ==================================================================
``iol_dir``            operation ports, arbitration, RAM read stage, forwarding of
                       updates, write back, responses and events
``iol_dir_arb``        host first, background ports round robin with an age limit
``iol_dir_way``        one way's table RAM with its tag compare and forwarding
``iol_dir_decide``     hit way, victim choice, the decision of each operation code,
                       demand spacing per set
``iol_dir_count``      miss credits, dirty frame and line counts, budget checks
``iol_dir_plru``       pseudo-LRU victim and update
``iol_dir_popcount``   population count of a line mask
====================== ==================================================================

Line and way state
~~~~~~~~~~~~~~~~~~

Each way holds a tag, a valid mask and a dirty mask (64 bits each) and the
flags below. A line is invalid, clean (valid) or dirty (valid and dirty).

=============== ===================================================================
Flag            Meaning
=============== ===================================================================
``FILLQ``       the miss handler holds an entry for this frame
``FILLING``     the fill has committed and is writing lines; host writes to lines
                that were invalid at commit are refused
``CLEANING``    a cleaning or GC merge owns the frame
``REDIRTY``     a host write or a fill close dirtied a line while ``CLEANING``
``PINNED``      a GC copy takes the frame's valid lines from the cache
``POISON``      the frame has poisoned beats in the DRAM poison map
=============== ===================================================================

A frame is dirty when any line is dirty or ``FILLQ`` is set with a nonzero byte
mask (the miss handler reports byte masks through ``DOP_FILL_CLOSE`` only, so
the directory counts a frame with ``FILLQ`` set by a partial write as dirty from
that write on). ``dir_dirty_frames`` and ``dir_dirty_lines`` count these.

Replacement takes an invalid way first, then a clean way with no flag set, by
pseudo-LRU over 16 ways. A way that is dirty or has any flag set is never
replaced. Host reads and writes update the PLRU state.

Operations
~~~~~~~~~~

Each requester has its own operation port. A background operation that succeeds
is answered ``DRSP_DONE``. The directory arbitrates one
operation per cycle: host first whenever its valid is high, then the others
round robin, with an age limit so that none waits more than 16 host
operations. An operation that cannot proceed is answered ``DRSP_REFUSED`` and
the requester retries it. The pipeline never stalls.

=================== ======== ============================================================================
Code                From     Action and response
=================== ======== ============================================================================
``DOP_HREAD``       host     present and line valid: DRAM read issued, ``DRSP_HIT``. Present, line
                             invalid, ``FILLQ`` set: waiter recorded, ``DRSP_MISS``. Absent or no
                             ``FILLQ``, miss credit available: way allocated if absent (tag set, masks
                             clear, ``FILLQ`` set), new miss entry, ``DRSP_MISS``. No credit, or absent
                             with no replaceable way: read-around event, ``DRSP_AROUND``, and for a full
                             set also a demand event for the set.
``DOP_HWRITE``      host     ``mask`` is the 64 byte strobes of the line. Refused if the line is being
                             filled or a budget is full. Full line: way found or allocated, DRAM write
                             issued, line valid and dirty, ``REDIRTY`` if ``CLEANING``, ``DRSP_HIT``.
                             Partial to a valid line: the same. Partial to an invalid line: DRAM write
                             issued with the host strobes, miss event with the byte mask (a new entry
                             needs a credit, else refused), ``FILLQ`` set, ``DRSP_MISS``. In every case
                             the DRAM port sends the write completion.
``DOP_FILL_COMMIT`` miss     by set and way: sets ``FILLING``; returns valid mask (``vmask``).
``DOP_FILL_CLOSE``  miss     ``mask``: lines the fill wrote, made valid. ``mask2``: lines with a byte
                             mask, made dirty. Clears ``FILLING`` and ``FILLQ``; sets ``REDIRTY`` if
                             ``CLEANING`` and ``mask2`` is nonzero; flag ``DFLAG_POISON`` sets ``POISON``.
``DOP_CLEAN_PICK``  evictor  set in ``lfn``: choose the least recently used dirty way with no flag
                             set, set ``CLEANING``, clear ``REDIRTY``; returns way, LFN, both masks.
                             ``DRSP_ABSENT`` if there is none.
``DOP_CLEAN_START`` GC       by LFN: as ``CLEAN_PICK`` for that frame (GC merge); refused if any flag set.
``DOP_CLEAN_DONE``  pgw, GC  by set and way: clears ``CLEANING``; clears the dirty mask unless ``REDIRTY``
                             is set or ``DFLAG_KEEP_DIRTY`` is given; clears ``REDIRTY``.
``DOP_PROBE``       GC       by LFN: returns presence, way, masks and flags; with ``DFLAG_PIN`` pins the
                             way if it is clean and has no flag set other than ``POISON``.
``DOP_UNPIN``       GC       by set and way: clears ``PINNED``.
``DOP_RELOAD``      power    installs a frame with the given valid and dirty masks (recovery).
``DOP_FLUSH_SCAN``  evictor  set in ``lfn``: as ``CLEAN_PICK``, but answers ``DRSP_DECLINED`` when the only
                             dirty ways have ``FILLQ`` or ``FILLING`` set, so the sweep waits and retries.
=================== ======== ============================================================================

The following details complete the table.

* A dirty bit on an invalid line marks the bytes of a partial write that wait
  for their fill. It counts as a dirty line, makes the frame dirty, survives
  ``DOP_CLEAN_DONE``, and is reported in ``dmask``.
* ``POISON`` blocks neither replacement nor cleaning. The other five flags
  block both, and ``DFLAG_PIN`` pins only a way that none of them is set on.
  The valid mask does not matter, so a partly valid clean frame is pinned too.
* ``DOP_FLUSH_SCAN`` answers ``DRSP_DECLINED`` whenever the set has dirty ways
  but each of them carries a blocking flag, so that a flush also waits for a
  cleaning or merge in progress.
* ``DOP_CLEAN_START`` answers ``DRSP_ABSENT`` for an absent or clean frame and
  ``DRSP_REFUSED`` for a flagged one. ``DOP_PROBE`` answers ``DRSP_DONE`` with the
  flags after the operation, or ``DRSP_ABSENT``. ``DOP_RELOAD`` writes the given
  way with valid mask ``mask | mask2`` and dirty mask ``mask2``.
* Host codes on a background port are refused. A read with no miss credit goes
  around even when its set is full, and its event carries way 0.
* A credit pulse counts for operations taken in the same cycle or later. A
  demand for one set is raised at most once every 32 cycles.
* The frame count settles one cycle after the response and the line count two
  cycles after, because the changed lines are counted a stage after the
  decision. The frame budget check is exact. The line budget check adds the
  largest change that the operation just ahead can make (its ``mask2`` count
  for a fill close or a reload, none for a cleaning), so a write right behind a
  cleaning can be refused once and is retried.
* Every response comes exactly three cycles after its handshake. After reset
  the directory clears its ways over ``NUM_SETS`` cycles with every ready low.

Cleaning never starts on a frame with ``FILLQ`` or ``FILLING`` set. The fill
would otherwise mark a byte-mask line dirty after the page writer had taken
that line from NAND as a hole, and the completion would then clear it.

Host path
~~~~~~~~~

Host operations carry a tag: a read's tag is its read-buffer line (7 bits), a
write's tag is ``{1, 0, write-buffer line}``. A hit goes to the DRAM port on
``dir_drd`` or ``dir_dwr`` with the frame index ``{set, way}``, the line and
the tag, and ``dir_*_poison`` set when the way has ``POISON``. The DRAM port
keeps room for four requests beyond what its ready shows, and the directory
checks ready when an operation enters the pipeline.

Miss events go to the miss handler on ``dir_mis``. The miss handler keeps room
for four events beyond ``mis_dir_space``. The directory keeps the count of free
miss entries, starting at ``MISS_ENTRIES`` and incremented by each
``mis_dir_credit`` pulse.

Miss handler
------------

An entry covers one frame. It is opened by ``MEV_READ_NEW`` or
``MEV_PART_NEW``, and later events for the same frame merge into it. It holds
the set and way, the LFN, the waiting reads per line and a 64 x 64 byte mask.

1. The entry looks up L2P with ``MOP_LOOKUP_READ``. An unmapped frame fills
   with zeros and no NAND read. A mapped frame's reader count was raised by
   the lookup.
2. It reads the single frame on its die with a host-class read.
3. The receiver takes the packet into one of two frame buffers. On the second
   beat of the packet it has seen spare beat 0, and the fill starts at once
   when the LFN and page type match, when the packet is flagged uncorrectable,
   or when this is the entry's last try. Otherwise the receiver keeps the whole
   packet and decides at its end.
4. The fill engine sends ``DOP_FILL_COMMIT`` and writes every line invalid at
   commit, in line order, with strobes equal to the inverse of the line's byte
   mask. It follows the receiver through the frame buffer and never reads a
   beat before it has arrived, so the last line goes out right after the
   packet's last beat.
5. At the end of the packet the receiver checks the CRC. The entry releases the
   reader count (``MOP_RELEASE``) while the fill goes on. The fill engine then
   writes the frame's poison map entry, waits for the write completions and
   sends ``DOP_FILL_CLOSE`` with ``DFLAG_POISON`` when any beat is poisoned.
6. It replays every waiting read to the host (``mis_hst_replay``), frees the
   entry and pulses ``mis_dir_credit``. The entry is freed only after its
   release has gone to the mapping.

A written beat that no byte-mask byte covers is poisoned when the packet was
uncorrectable or failed its CRC, and otherwise when spare beat 1 lists it in
its poison mask. The page writer copies a cleaned frame's poisoned beats into
that mask, so poison survives a trip through NAND. Beats of lines valid at
commit are never written and never poisoned. A fill that failed its CRC may
leave packet data in the bytes of a partly written beat, because those bytes
are written before the CRC is known.

A packet with a wrong LFN or an erased page means that the address went stale,
usually because garbage collection moved the frame after the lookup. The entry
releases the reader count and goes back to step 1, and nothing is logged. On
the fourth packet in a row that is stale (``STALE_TRIES``), the fill poisons
every beat as for an uncorrectable packet, so the waiting reads complete with
SLVERR, and the error log gets one entry with code 6 and the LFN.

Lookups and NAND reads of entries go out oldest first, in the order in which
the entries opened (an age matrix). Releases go ahead of lookups, because a
finished read waits for its release before its fill. The oldest waiting entry
of each port is picked a cycle ahead into a register, which keeps the age
matrix off the request registers. A pick goes out only while it is still the
oldest waiting entry, so an older entry that starts to wait late costs one
idle cycle and keeps its turn. A new entry therefore reaches each of the two
ports one cycle later than it would without the pick register.

Lookups answer out of order, because a lookup that hits the mapping cache
overtakes one that reads its line from DRAM. An entry therefore holds its NAND
read while an older entry is still looking up its address, so that a younger
read never takes a die ahead of an older one and costs it a whole tR. The hold
is registered and clears one cycle after the older entry's answer, which still
lets the older entry go first. It delays an entry at most until the older
lookup answers, and that lookup started earlier than its own. Read-arounds send
their NAND reads oldest first and hold them in the same way.

Entries and read-arounds share one age order. A second matrix, 32 entries by
32 read-around slots, records which of each pair opened first (an entry and a
read-around opened in the same cycle count the entry as older). An entry's
NAND read is also held while an older read-around looks up its address, and a
read-around's NAND read while an older entry does. When an entry and a
read-around both wait for the NAND port, the one with the earlier event stamp
goes first, and the same rule picks between them for the mapping port. NAND
reads of both kinds therefore leave in the order in which their misses opened,
except for a read that goes back to its lookup after a stale packet.

A read-around takes no entry: it looks up L2P, reads the frame and sends only
the requested line to the host on ``mis_hrd`` (two beats). ``mis_hrd_err`` is
set on both beats of an uncorrectable packet, a failed CRC or a read that ran
out of tries, and on a single beat that the spare poison mask lists.
Read-arounds count their stale tries like entries.

The receiver owns a frame buffer from the packet's first beat until the fill
engine has issued its last write, not until the close, so a second packet can
stream while the first fill waits for its completions. The fill engine writes
one beat per cycle. Its write data queue holds eight beats, which covers the
time from a line's request to the DRAM port taking its first data beat. With
four beats a fill took about 256 cycles, both frame buffers stayed busy, and
the packets of a burst of misses reached the unit once every 257 cycles
instead of every 135. The unit testbench
measures the time from the packet's last beat to the ``DOP_FILL_CLOSE``
response with the DRAM stand-in accepting every beat and completing writes
within 60 cycles, and fails a fill that takes more than 150 cycles. The worst
case over the three listed seeds is 101 cycles (``make test
TESTS="miss_e8_s1 miss_e8_s2 miss_e32_rel"``). Under the random phases, where
the stand-in DRAM accepts as few as 30 % of the beats, fills take longer.

DRAM port
---------

Host reads go to AR ahead of every other client whenever they are waiting.
A host line is read as the beats the host wants, from ``hst_rline_one`` and
``hst_rline_beat``: a single-beat read of the one wanted beat, a two-beat
burst from beat 0 for a whole line, and for a whole line wanted from its
second beat (a WRAP burst's first line) two single-beat reads with the line's
ID, beat 1 first, so that a DRAM that interleaves bursts of other IDs cannot
put a gap before the wanted beat. Each tag keeps three bits (single-beat
reads, the next beat's index, a second read to come), which give each
returning beat its index and mark the line's last read. The beat-0 read of
such a line waits in a four-entry queue behind host line reads, and goes first
once it has waited four cycles in which AR was free. It skips the hazard check because its line is
already held against writes from its beat-1 read on.
While host reads wait, the other clients together get at most one read-data
beat in ten, in bursts of at most 16 beats, and an aging counter bounds every
client's wait. A read waits while a write to its line is in flight, and a write
waits while a read of its line is in flight.

Every R beat with a host ID goes to the host on ``drm_hrd`` in the cycle it
arrives, a read hit's poison map beat included. The port shows three tables by
tag: ``drm_rline_map`` (the tag's next beat is its poison map beat),
``drm_rline_beat`` (the index of its next line beat) and ``drm_rline_poison``
(the poison of that beat). The host looks its beat up in them by tag on the
way into its first register and drops map beats. A lookup by the R ID inside
the port would not fit between the port's input and output delays.
Background read data goes out on ``drm_*_dmr`` from a register, a cycle after
its R beat, because its client and tag are looked up by ID.

Each side keeps its own table of accesses in flight and checks the other
side's candidates against it. The read side checks the write candidate against
the reads in flight, and the write side checks every read candidate against
the writes in flight and the write candidate.

====================== ==================================================================
Module                 Job
====================== ==================================================================
``iol_dram``           client request queues, host hit queues, read-data and response
                       routing
``iol_dram_rd``        read candidates, AR arbitration and register, read-data credit,
                       background read IDs, reads in flight
``iol_dram_wr``        write candidate, AW register, writes in flight, write jobs and
                       write responses in AW order
``iol_dram_wdata``     W channel from the host write buffer and the client write data
``iol_dram_poison``    poison map reads and line reads of read hits on poisoned ways,
                       their map beats and bits by tag, and the map read, line write and
                       map write-back of one poisoned host write at a time
====================== ==================================================================

A background client issues a request on ``*_dmq`` (write, 32-byte aligned
address, length minus one, tag). A write's data follows on ``*_dmw`` in request
order, ``last`` on its last beat. Read data returns on ``drm_*_dmr`` with the
tag and ``last`` a cycle after the R beat, and write completions on
``drm_*_dmb``. A client must have
room for read data before it issues the read.

Each background read burst holds a read ID from its AR until its last beat
returns. The clients share 47 IDs, the poison map has one, and host-class
mapping reads have 16 of their own. A stream of one-line reads needs a new ID
every two cycles, so the 47 IDs keep R busy with such reads over a round trip
of up to about 90 cycles. The unit testbench streams 256 one-line reads of one
client through a DRAM with a 40-cycle latency and fails if they take more than
2 x 256 + 40 + 16 cycles (``make test TESTS=dram_seed1``: 557 cycles).

For a way with ``POISON``, the port reads the frame's poison map entry,
marks poisoned beats in ``drm_rline_poison``, drops partial writes into poisoned beats
(``drm_hwr_err``), writes nothing for beats without strobes and clears the
poison of full-beat writes. A read sends its map read in the cycle it is
taken and its line read, split by the same rule as a plain hit, right after,
so that it meets the hit latency. Its access ends when the line reads are
sent, so read hits overlap. The map read uses the hit's ID, so the DRAM
returns the map before the line. Each tag keeps a flag that its map is still
out, with its frame and line, so the map beat is found by tag, and the line's
two poison bits wait in a table by tag until its last read returns. These map
reads are not in the table of reads in flight. While any of them is out, a
write candidate in the poison map waits, and while such a candidate stands,
no new read hit is taken, so neither side starves.

The port keeps the maps of the last eight frames whose map beats came back for
read hits, 128 bits each, tagged by frame index. A read hit on a frame in this
cache is sent as a plain line read, and its line's two poison bits are taken
from the cache a cycle after its AR, before any of its data can return. So a
read hit needs a map read only for a frame not in the cache. Every write
candidate in the map region empties the cache, and so does every poisoned
write that the port takes, whose host response comes before its map write.
A map read in flight across either does not fill it, nor does a map beat with
an error response. Map writes are rare, so the cache is emptied whole.

Writes on a way with ``POISON`` are served one at a time, each after the
earlier ones have their responses. A write reads the map with the background ID of the poison
map before it sends its data, and writes the map back when the line's bits
change. A read hit is taken only after the writes have their responses, so it
reads the map that they left.

Each read burst that gets a non-OKAY response on any beat gives one pulse on
``drm_rd_err_valid`` after its last beat, and each write burst with a non-OKAY
response one pulse on ``drm_wr_err_valid``, both with the burst's address
bits 33:2 taken from the tables of accesses in flight.

Evictor and page writer
-----------------------

The evictor cleans when dirty frames exceed FRAME_HIGH or dirty lines exceed
LINE_HIGH, and first for every set reported by ``dir_evc_demand``. It takes a
victim with ``DOP_CLEAN_PICK``, which sets ``CLEANING``, and hands the page
writer a job (LFN, way, valid mask and the way's ``POISON`` flag). Budget
cleaning takes at most 16 frames from a set before its clock hand moves on.

A persistence flush sweeps every set once with ``DOP_FLUSH_SCAN`` and stays on
a set while the directory answers ``DRSP_DONE``. A set that is declined, because
a dirty frame on it is still being cleaned or waits for its fill, is placed in a
revisit queue of 16 sets, and the sweep moves on to the next set. Queued sets
are scanned again, with a pause of 64 cycles after each decline, until the
directory answers ``DRSP_ABSENT``. When the queue is full, it is served before
the next set is taken. Once every set has been swept and the queue is empty,
the evictor waits for every job to finish and then raises ``flush_ack``.

The page writer keeps 16 page-pair descriptors, each with its own 32 KiB
staging slot. The host stream may hold at most 12 of them, so the GC and
system streams always find one. A descriptor is opened only after the block
manager has granted its destination page, so staging is never held by a page
pair that has nowhere to go. Frames fill the open descriptor's eight slots in
arrival order. A descriptor is closed when it is full or after 2,048 cycles
in which no job waited for it, and its unused slots are then programmed as
empty slots.

A page pair is offered to the scheduler only while no other page pair of the
page writer on its die is commanded and unfinished, and only once the page
pair commanded before it has streamed its last beat. The page pair to be
commanded next is prefetched meanwhile, so that its first frame is ready when
the pull comes. At ``pwr_stop`` the kept page pairs are therefore the ones in
the arrays and at most one that still needs the data path.

After ``pwr_stop`` no page is requested and no page pair is offered, except an
offer already on the interface, which is held until the scheduler takes it.
Every page pair that the scheduler has taken is kept. Every other page pair is
released. Its frames get ``DOP_CLEAN_DONE`` with ``DFLAG_KEEP_DIRTY`` at once,
so they lose ``CLEANING`` and keep their dirty lines, and once its staging jobs
have ended its frames are reported done with ``ok`` low and the descriptor is
freed. Jobs that arrive after ``pwr_stop`` are released the same way without a
descriptor. A kept page pair lets go of its frames in the same way only after
its last beat has left, because its valid lines are read from the cache frames
while it streams. Released earlier, a frame could be imaged by the drain, turn
clean and be replaced by a fill still in flight, and the page pair would then
program the fill's data under the frame's LFN. A kept page pair that completes
updates the mapping and reports its frames done with no directory operation. A
kept page pair whose program fails is released and not programmed again, so
``drain_done`` never waits for a new page. Pages of a block stay programmed in
order with no gap, because the page pairs of one die are commanded in grant
order and only page pairs behind the last commanded one are released.

Page allocations are served one at a time. A GC page pair that must be
reprogrammed goes first, then a new GC page pair, then a host page pair that
must be reprogrammed, then a new host page pair. A host page pair is refused
while its die is at GC_RESERVE, so it must not keep the allocator from the GC
page pairs that free a block. While the page writer's next sequence number is
at or above ``pwr_seq_limit``, no host page pair opens and no job that needs a
fresh number is taken. A reprogrammed page pair keeps the numbers of its
frames.

Only the holes of a frame go to staging. Hole lines are written to staging in
bursts, one for each run of hole lines within an aligned group of eight lines,
so a frame read whole from NAND takes eight 16-beat writes rather than 64
two-beat writes. For each frame the page writer looks
up the old copy (``MOP_LOOKUP_READ``), reads it from NAND and writes the lines
that are not valid in the cache to the frame's staging slot. An unmapped
frame's holes are zeros and are not written.

The program stream reads each frame of a staged page pair line by line in runs
of up to eight lines, valid lines from the cache frame and holes from staging,
into one of three on-chip frame buffers. DRAM may return the runs in any order.
A CRC walker follows the fill in transfer order, one beat per cycle as soon as
the beat has landed, so a frame is ready one or two cycles after its last beat
arrives. The page writer offers its staged page pairs to the scheduler, the
oldest page grant first, and the stream prefetches the oldest page pair that
the scheduler has taken and not yet pulled, because it is the likeliest next
pull. The scheduler pulls a page pair when it issues the program, and the pull
is answered once the pair's first frame is ready. The next two frames fill
while the first one is sent. A pull for another page pair than the prefetched
one drops the prefetch: the stream stops fetching, waits for the reads in
flight to land, and starts over with the pulled pair. With DRAM otherwise idle
a page pair's 1,040 beats leave in about 1,062 cycles (``make test
TESTS=pgw_seed1``, rate phase, DRAM latency 40 cycles). Reading the valid lines
at program time rather than copying them at cleaning time halves the DRAM
traffic of cleaning. It is safe because a frame that is ``CLEANING`` is never
replaced, and a host write that lands during the program sets ``REDIRTY``, so
the frame stays dirty and is cleaned again.

The spare poison mask of a frame carries every beat that is not good data. A
hole takes the poison of its source's spare beat, and every hole of a source
that was uncorrectable or failed its CRC is poisoned. For a job whose way has
``POISON``, the stream first reads the frame's poison map entry and adds the
poisoned beats of the valid lines. The entry is read only for such jobs,
because the map of a frame without ``POISON`` holds stale bits.

A hole read that is uncorrectable after every retry level has undefined spare
fields, so its LFN is not checked. The page writer looks the LFN up again. If
it still maps to the address just read, the frame is lost: the holes are
poisoned and written as zeros, and the loss is logged with code 1 from source
4 and the LFN. If the frame has moved, the new address is read.

A frame with new data (a cleaned frame, and a merge or a copy of a pinned way
from the collector) takes a fresh sequence number from a 64-bit counter when
the page writer takes its job, and the counter then advances. A relocated
frame keeps the sequence number of its source. Every copy that a fresh frame
replaces was programmed, and so numbered, before its job was handed over, so
the fresh number is above all of them, and recovery after a reset without a
drain keeps the newest data.

The number is taken per job rather than once per page pair, because a page
pair can stay open while other page pairs are numbered and programmed. A GC
page pair left partly filled by one victim can take a later burst of another
victim of its die, whose frames may have been written after the pair opened.
A host page pair opened before a GC page pair can likewise take a frame that
the collector copied and released in the meantime. With a number taken when the
pair opened, both would carry a number below that of the copy they replace.
Closing a partial GC page pair at a burst of another victim would cover only
the first case, and would program empty slots at the end of most victims. The
pair's frames therefore carry different numbers, and copies of one LFN are
still ordered by the time their jobs were taken (``make test
TESTS=pgw_seed1``, phase with an open GC page pair).

On program success the page writer updates each frame's mapping
(``MOP_UPDATE`` for cleaning, ``MOP_CAS`` on the source address for
relocation) and sends ``DOP_CLEAN_DONE``, with ``DFLAG_KEEP_DIRTY`` when the CAS
failed, because the frame's newest data then is not in the copy just written.
A relocation that does not own its way (``gc_job_clean`` low) gets no
directory operation, and only the CAS and ``pgw_gc_done``. On program failure
it reports the block to the block manager, takes a new page and programs the
same staging again.

Page pairs are granted ahead of their programs, so other page pairs of the
page writer can hold pages of a block whose program has just failed. In the
cycle after the failed completion, every such page pair that is not commanded
is marked, and once staged it takes a new page like the failed one and keeps
the sequence numbers of its frames. A page request that was already with the
block manager at the failure can still be granted a page of that block,
because the block manager holds only the later requests of the die until it
has taken the result. Such a grant is compared with the failed block and
marked the same way. Because only one page pair of the page writer on a die is commanded at a
time, no command of the failed block can be waiting in the scheduler. The
scheduler checker asserts that no program reaches a block after a failed
program of that block until the block is erased.

Mapping and block manager
-------------------------

``MOP_LOOKUP`` returns the entry. ``MOP_LOOKUP_READ`` also raises the reader
count of the mapped block, and ``MOP_RELEASE`` lowers it. ``MOP_UPDATE`` writes
the entry unconditionally. ``MOP_CAS`` writes it only if it still holds
``old``, and answers ``ok`` accordingly. An update moves one unit of valid count
from the old block to the new one in the same step, appends a journal entry and
writes the frame's P2L entry. Every valid-count or reader-count change is sent
to the block manager on ``map_blk_vc`` with the block's new valid count and
whether both counts are zero.

Mapping cache
~~~~~~~~~~~~~

The mapping cache is direct-mapped. A line holds 16 L2P entries (64 bytes) and
sits at index ``line mod MAP_LINES``. A three-stage pipeline (select and RAM
read, compare, execute) takes one operation per cycle and never stalls on a
miss.

The mapping accepts one client operation per cycle. You get ``map_*_ready``
one cycle after the mapping has seen your valid, and the miss handler is
granted first unless a background client has waited through three grants.
Accepted operations enter a four-entry queue (``u_in``) in acceptance order, and that
order is the order in which operations on one line take effect. Each accepted
operation holds a park entry and a miss register until it resolves in the
execute stage, so the ports stop accepting before either runs out.

An operation that misses takes one of 24 miss registers (``u_miss``). The
register holds the line address, the class of the operation that took it, and
the chain of operations parked behind it, and it owns the line's cache slot
until that chain has run. Any operation that meets a register on its slot
parks at the tail of the chain, whether it would hit or not. Hits and
operations on other slots go on meanwhile. At most eight registers are taken
by the page writer, the collector and the power-loss unit, so a miss-handler
lookup always finds one of the other sixteen.

=============== ===============================================================
State           Action
=============== ===============================================================
EVICT           waits for a pipeline slot and room in the write-back buffer
EVICT_WAIT      the eviction runs, the slot is invalidated and a dirty victim
                goes to the write-back buffer
READ            waits until no write-back of the line is pending, then reads it
DATA            waits for the two beats of the line read
INSTALL         waits for a pipeline slot
INSTALL_WAIT    the line is written as clean
REPLAY          the chain runs, oldest first, one operation per cycle
=============== ===============================================================

A register is freed in the cycle after the last operation of its chain has
executed. Replays are issued speculatively from a cursor, and only an executed
replay leaves the chain. A replayed operation whose line is not the installed
one (two lines on one slot) turns the register to its own line, and the
replays behind it are dropped and run again after the next install.

Line reads of registers that hold a miss-handler operation carry the
host-class bit (tag bit 7) to the DRAM port. They go ahead of the other
background reads there, take no read-data credit and use sixteen read IDs of
their own. A background register becomes host-class when a miss-handler
operation parks behind it.

Dirty victims wait in an eight-line write-back buffer (``u_wb``) until their
write is answered. Lines are written in buffer order with tag 2. A register
whose line is in the buffer does not read DRAM until that line's write
response has arrived, so no read of a line passes its pending write.

Responses return in execute order, one per cycle, with the client's tag.
Operations on different lines can therefore be answered out of request order.
Every client keeps at most one unanswered operation per tag, and matches
responses by tag.

With a DRAM round trip of 100 cycles, 64 lookups of distinct lines that all
miss finish in 463 cycles, with 24 line reads in flight (``make test
TESTS=map_rate``). The target is about 64 x 120 / 16 = 480 cycles.

The checkpoint writer does not yet read L2P lines through the mapping. Note
that an operation that meets a pending write-back waits for the write response
instead of taking the line from the buffer.

Count events are a valid and ready handshake. The block manager lowers
``blk_map_vc_ready`` while its 16-entry count queue is full, and the event then
stays on ``map_blk_vc`` unchanged. ``iol_map_count`` writes its events into a
three-entry queue and starts a change only while that queue has room for it
and for the change already in its second stage. It compares against the queue's
registered count, so the ready does not reach the job queue in the same cycle.
Once the count jobs back up to their limit, the mapping pipeline stalls. The
block manager can take a count event for a given block only every other cycle,
and about one in four cycles when each event moves the block between bins,
because the list insert that follows the removal takes a slot of its own.
The unit test ``block_vc_burst`` connects ``iol_map_count`` to the block
manager and sends two changes a cycle for one closed block that sits on a bin
boundary. It checks every event against its own counts, that a stalled event
holds, and the block's count and list at the end. ``block_vc_direct`` then
drives the count port from the testbench at one event a cycle, the most the
mapping can send, in runs of 1 to 64 events for the same block. After each run
it checks that the block table holds the last count and the block sits in the
list of that count. In every cycle it checks that the count queue holds at most
16 events and that ``blk_map_vc_ready`` is low while it holds 16, and at the
end that the queue was filled.

The block manager hands out pages of the open block of each stream and die,
erases blocks whose counts are both zero once they are closed, keeps the free
pool above the reserves, and answers GC victim requests from its valid-count
bins.

After reset every block is not yet erased. Recovery marks used blocks on the
``pwr_mark`` port, one at a time, with one of five kinds.

============ ===============================================================
Kind         Action
============ ===============================================================
data (0)     a block not yet erased becomes closed and held, so count changes
             move it into no list
drain (1)    a block not yet erased becomes a drain block, never erased or
             allocated, shown as closed in BLOCK_INFO
release (2)  a drain block becomes closed and joins the list its counts give
keep (3)     a closed held block becomes a drain block, which keeps the
             newest block table copy of its die until it is released
restore (4)  writes the erase count of ``pwr_mark_entry``, and for a retiring
             or bad entry turns a block not yet erased into a bad block and a
             closed held block into a retiring held block
============ ===============================================================

No block is erased while ``pwr_blk_go`` is low. Once it rises, a walker
visits every block of every die in order.
It releases a held closed block into its valid-count bin (or the erase list
when both counts are zero) and skips every block that holds data. A held
retiring block joins the retiring list, or becomes bad when both its counts
are zero. A block that
is still not yet erased is erased only while its die has fewer than GC_HIGH
free blocks, or before the block manager is ready. Otherwise the walker passes
it and leaves it not yet erased, because erasing every blank block of the NAND
at once would queue them ahead of host reads. A second pass over the die runs
once the walker is done and some blocks were passed. It moves only while the
die has fewer than GC_HIGH free blocks and its erase list is empty, erases each
block that is not yet erased and ends after the last block. The drain reserve
is one erased block per die, taken from the free pool and refilled after use.

The block manager becomes ready (``blk_ready``) once every die holds its drain
reserve and GC_RESERVE + 2 free blocks. A die whose walker and second pass
have ended, with no erase listed or running, needs only its drain reserve.
Recovery can find a die with fewer free blocks than that, and only the
collector can free more, which starts once the block manager is ready.

``blk_reserve_low`` is high while the free pool of any die is at or below
GC_RESERVE, from the time the block manager is ready.

The unit is split into stage 0 (``iol_block_issue``, which picks one operation
a cycle by fixed priority), stage 1 in ``iol_block``, and the pool, list,
victim, wear and pacing units it drives. Stage 1 takes its per-die decisions
from registers where it can, so that no adder or wide compare follows the die
select. The pool keeps three bits per die (more free blocks than GC_RESERVE, any
free block, and two or more), and a retry that waits after a pool rotation has
its own spare compare registered. They are one cycle behind the counts, yet
exact when an allocation reads them, because a die's counts change only through an operation
on that die in stage 1, and that operation keeps the next allocation for the
die out of stage 1 in the following cycle. The wear unit keeps each die's
lowest free erase count plus WEAR_DELTA, written together with the minimum. A
walk that publishes new figures reaches it one cycle late, and in that cycle
the old minimum, which is never above the new one, errs toward holding blocks
back. The FREE_BLOCKS total takes the pool's pops and pushes from registers, a
cycle after the per-die counts.

Stage 0 reads the block table and the lists in every cycle once the table has
been cleared, because every slot carries an operation, a query at the least.
The free pool is read before the priority pick has settled: for the first
waiting allocation whose die stage 1 does not hold, else for the reserve
candidate. Only an allocation or a reserve uses the pool word, and when one of
them wins the slot it is exactly that operation, so the read is always the right
one. Neither RAM read waits for the priority chain.

Host pacing
~~~~~~~~~~~

``iol_block_pace`` holds the host pacing rule of the specification per die.
It keeps two counters for each die:

================ ========= ===================================================
Counter          Width     Changes
================ ========= ===================================================
GC page pairs    14 bits   raised by a granted GC-stream allocation, saturating,
                           and cleared by a granted host-stream allocation
victims          2 bits    raised by a victim pick that hands out a block, and
                           lowered by the done report of a held block
================ ========= ===================================================

Every cycle it adds each die's GC page pairs, shifted right by two, to the
die's free count and compares the sum with GC_LOW. The sum is below GC_LOW
exactly when the count is below four times the deficit, and no subtraction is
needed. The hold bit of a die is registered from that compare, CTRL bit 0 and
a nonzero victim count. A die whose ``wear_need`` bit is set, or whose victim
in progress was a cold pick (a third counter bit, set by the pick and cleared
by the done report of the die's last victim), is also held while its count is
below four, and its slot bit ignores ``pgw_host_busy``. Stage 1 refuses a host-stream allocation whose die has
its hold bit set, before it looks at the open block or the pool. The counters
change only in stage 1, so by the argument above the hold bit an allocation
reads is exact. Forced wear-leveling victims go through the same pick and done
report, so they count as victims in progress, and their moves are GC-stream
allocations.

The unit also registers two bits per die for the collector. ``blk_gc_room``
is set while the die has an open GC block or a free block. ``blk_gc_slot`` is
``blk_gc_room`` below GC_LOW, and from GC_LOW up only while
``pgw_host_busy`` shows no host page pair of the page writer on the die, from
its allocation until its program result has been handled. The collector scans
the next page pair of a victim only with the slot bit of its die, and starts a
job burst only with the room bit, so frames already read are never held back
by the slot rule.

The unit test ``block_pace`` keeps a victim in progress on one die below
GC_LOW and alternates GC-stream and host-stream allocations there. It predicts
every answer from its own model of the rule and checks that host page pairs
are both held and released.

A program result that closes or retires a block waits in its input queue for
at least 32 cycles and until the count queue is empty, so that count events of
the last page reach the block first. The block manager counts the failed
results still queued for each die and source (page writer or power-loss
unit), and takes no allocation from that source for the die while one is
queued. Otherwise a request sent just after a failure would get the next page
of the failed block.

Static wear leveling
~~~~~~~~~~~~~~~~~~~~

Each block has a 16-bit erase count in ``u_ecount_ram``. It is cleared with
the block table after reset, restored by recovery from the newest block
table copy before the walker starts, and raised by one, saturating, when an
erase completes, whether the erase passed or failed. Stage 0 reads it for every
operation, so a query returns it with the block state and BLOCK_INFO shows it
within the same 16 cycles.

``iol_block_wear`` keeps three figures per die without searching a RAM. These
are the lowest and highest erase counts of the free blocks, and the lowest
erase count of the closed blocks that sit in a valid-count bin, with that
block's number. Free blocks are the pool and the drain reserve. Closed blocks
that are held, idle in the erase list or retiring are not candidates. Stage 1
reports four kinds of change, which are registered once before use:

================ ===========================================================
Change           Effect on the figures
================ ===========================================================
pool entry       an erase passed, the count is folded into the free extremes
free departure   a block left the pool or reserve for a stream, and the die
                 becomes stale if its count equals either free extreme
bin entry        a closed block joined a bin, its count is folded into the
                 closed minimum
bin departure    a closed block left its bin, and the die becomes stale if it
                 is the block named as coldest
================ ===========================================================

A departure can take away an extreme that no register can replace, so a
background walker recomputes the figures of a stale die. Every change is also
written to a shadow RAM with one word per block (free flag, bin flag and erase
count). The walker takes one stale die at a time and reads one block per
cycle, so a die of 2,048 blocks is refreshed in 2,048 cycles. Changes to blocks
it has already read are folded into its running figures, and a departure that
removes one of its running extremes starts the die again. A read of a block
written in the same cycle takes the written word. Each word read is registered
once before it is folded, to keep the RAM output off the extremes, and a write
to the block in that register replaces the word, because the change is also
folded as one to a block already read. At the end of the walk the
figures replace the die's own and the stale mark is cleared.

A stale die forces no victim, because its figures are then only bounds. The
free minimum can only be too low while stale, so the pool rule described below
errs toward holding blocks back.

While CTRL bit 2 is set, a die is due when its highest free count exceeds its
lowest closed count by more than WEAR_DELTA. The due bits are registered and
ORed into ``blk_gc_need``, so the collector asks for a victim even at GC_HIGH
free blocks or more. The victim choice is then as follows:

#. A retiring block with data is taken first.
#. On a due die, the coldest block is taken. Stage 0 reads its links, and
   stage 1 unlinks it from the middle of its bin as a count change would, once
   the table shows it closed, not held and in a bin. Otherwise the answer is no
   victim and the collector backs off.
#. Otherwise the policy picks a bin head.

A pick that the victim start rule of the specification refuses is answered
with no victim. ``iol_block_pace`` registers the rule every cycle as one bit
per die and bin (``gc_fit``), from the die's free count, GC_RESERVE and the
next page of the die's open GC block. Each bit compares that page with a
constant of its bin, so stage 1 only selects a bit with the die and the bin
(bin 7 for a retiring or cold victim). A pick takes stage 1 only when the
operation ahead of it is on another die, so the bit it reads is exact. The
checker ``a_victim_room`` states the rule with the block's own valid count
instead of its bin's upper bound.

Free-pool entries carry the block's erase count. When an allocation takes a
block from the pool whose count exceeds the die's lowest free count by more
than WEAR_DELTA, and the pool holds another block, the block goes to the tail
of the pool and the allocation is tried again in the next free slot. After
one pass over the pool (one fewer rotations than the pool has blocks), the head
is handed out whatever its count. No other allocation is taken while a retry
waits, and no allocation enters stage 0 while another is in stage 1, so
answers keep their order. The rule applies whether or not CTRL bit 2 is set.
The drain reserve is refilled from the pool head without the rule, and a
drain allocation takes the reserve whatever its count, to avoid delaying the
drain.

Note these limits of the design:

- While a die's free minimum is stale and every pool block looks worn against
  it, the allocation takes the head after one pass, which can be a worn block
  while a fresher one waits.
- Each block passed over costs the allocation one pipeline slot.
- A die whose blocks keep removing the walker's running extreme is refreshed
  late. Each such departure needs an allocation or a state change.
- Erases that complete after the newest block table copy of a die are lost
  at a reset, and so is a retiring block whose copy was cut by the reset.

The unit test ``block_wear`` runs traffic that leaves pinned data in cold
blocks, then checks that nothing is forced with CTRL bit 2 clear, that exactly
the dies over WEAR_DELTA are due, that every forced victim is a coldest block,
and the pool rule on every block a host stream opens.

Block table copies
~~~~~~~~~~~~~~~~~~

``iol_block_table`` holds the block manager's side of the copies in NAND.
The power-loss unit reads a die's table on ``pwr_tab_rd``, one block per
request, and the requests use the stage 0 slots that no other operation
takes, apart from the forced query slot, so BLOCK_INFO keeps its timing. Each
read answers two cycles later on ``blk_tab_rsp`` with the block's 16-bit
entry (state and erase count, saturated to 14 bits), in request order.
``blk_tab_change`` pulses for a die when one of its blocks becomes retiring or
an erase fails, and ``blk_erase_busy`` shows the dies with an erase running or
listed, or with blocks not yet erased while the die has fewer than GC_HIGH
free blocks, which the walker erases without listing them. Both are
registered.

Garbage collector
-----------------

The garbage collector moves the valid frames out of victim blocks so that the
block manager can erase them. It works on several victims, page pairs and
frames at once, each held in a context of its own.

================ ======= ===============================================================
Context          Number  Holds
================ ======= ===============================================================
Victim           4       the victim block and the next page pair to scan, one per die
Page pair        4       the eight P2L entries of a page pair, their mapping checks, and
                         the spare beats read back from NAND
Frame            32      one valid frame from its directory probe to its completion
================ ======= ===============================================================

Victims
~~~~~~~

While CTRL bit 0 is set, the collector visits the dies in turn and asks the
block manager for a victim (``gc_vic``, with CTRL bit 1 as the policy) on a die
whose ``blk_gc_need`` bit is set and that has no victim in progress. A request
that finds no victim holds back the next one for 64 cycles. The victim is
released with ``gc_vic_done`` once every page pair has been scanned and no
page pair or frame context holds one of its frames. The block manager keeps the
victim out of its bins and its erase list until then. Page pairs go to the lowest victim context that can use them, so that one victim empties and frees its block first rather than all of them late. A job burst goes to a victim with eight frames ready ahead of one with fewer, and to the lowest such victim other than the one that had the previous burst, so that the reads and programs of consecutive bursts fall on two dies.

Page pairs
~~~~~~~~~~

For each page pair of a victim, a page pair context reads the pair's P2L beat
from DRAM, one 32-byte beat with the LFNs of its eight frames. Each LFN below
``LOGICAL_FRAMES`` is checked with ``MOP_LOOKUP_READ``. A frame is valid when
its LFN maps to exactly this physical frame. A lookup that finds the LFN mapped
elsewhere raised the reader count of another block, so the context releases it
at once with ``MOP_RELEASE``. The valid frames are then read from NAND with one
background two-plane read and the pair's frame mask (retries as for every
read). The collector keeps only spare beat 0 of each packet. It trusts the
sequence number when the packet is correctable, of page type data, with a good
CRC and the expected LFN. The frames then go to free frame contexts, one at a
time, and a frame whose LFN another context still holds waits.

Frames
~~~~~~

Each frame context probes the directory with ``DOP_PROBE`` and ``DFLAG_PIN`` and
sends the page writer one GC job on the victim's die. Every job names the victim
address as its source and hands the reader count of the mapping check to the
page writer, which releases it after its hole read (or at once when no line
comes from NAND) and, on program success, updates the mapping with ``MOP_CAS``
on the victim address.

======================================== ============== ====== ========= ===================
Probe result                             Data           vmask  Sequence  Directory
======================================== ============== ====== ========= ===================
absent                                   NAND           none   source    none
clean, no flag but ``POISON``            cache lines    valid  fresh     pinned until done
                                         over NAND      mask
``FILLQ`` or ``FILLING`` set             none until the                   probed again every
                                         fill closes                      32 cycles
dirty, no blocking flag                  cache lines    valid  fresh     ``CLEANING`` set by
                                         over NAND      mask             ``DOP_CLEAN_START``
``CLEANING`` set by the evictor          NAND           none   source    none
======================================== ============== ====== ========= ===================

A copy of a resident frame takes every line in its valid mask from the cache
way and reads only the other lines from NAND. It takes a fresh sequence number,
because a host write to the pinned way is accepted and the page writer reads
the valid lines only when the page pair streams, so the copy can hold data
newer than its source. Once the way is pinned, the context checks the mapping
again with ``MOP_LOOKUP``, because the frame may have been cleaned to a newer
home after the page pair's lookup. Such a copy would lose its CAS and still
carry a number above that of the live home. If the LFN still maps to the
victim, the job goes out. If it does not, the context sends ``DOP_UNPIN``,
releases its reader count and sends no job. A pinned copy carries the way's ``POISON`` flag in ``gc_job_poison``, so that the page writer
keeps the poison of those lines. A frame whose fill is still pending is not copied until the fill
has closed, because its valid lines are known only then. A frame that the
evictor is cleaning is copied from NAND alone. Its dirty lines go to NAND with
the cleaning, whose mapping update replaces the copy or makes its CAS fail.

A dirty frame is cleaned by the collector itself on the GC stream, so the GC
reserve serves it. After ``DOP_CLEAN_START`` sets ``CLEANING``, the context
checks the mapping again with ``MOP_LOOKUP``. If the LFN still maps to the
victim, the job carries ``gc_job_clean``, the valid mask from the clean start
and no source sequence number, and the page writer ends it with
``DOP_CLEAN_DONE``. If it does not, the frame has already moved, and the context
sends ``DOP_CLEAN_DONE`` with ``DFLAG_KEEP_DIRTY`` and releases its reader count.
A clean start answered ``DRSP_ABSENT`` or ``DRSP_REFUSED`` falls back to a copy
from NAND. A job without ``gc_job_clean`` gets no directory operation from the
page writer. A pinned way is unpinned with ``DOP_UNPIN`` after its
``pgw_gc_done``, which the page writer sends once the CAS has been answered.

Jobs go to the page writer in bursts of up to one page pair (eight frames) from
one victim, because the page writer closes its open GC page pair as soon as a
job for another die arrives. A victim starts a burst when eight of its frames
are ready, or fewer when no more of its frames are coming or every frame
context waits to send its job. A burst of fewer frames at any other time
would take page pairs that the victim start rule did not count. The ready
counts are registered, so no burst opens in the cycle after one ends. Only a
victim whose die has its ``blk_gc_room`` bit set starts a burst, and only one
whose die has its ``blk_gc_slot`` bit set starts a page pair scan, so a die
whose GC stream has no space never holds a job at the page writer in front of
the other dies. After ``pwr_stop`` a victim's scan stops, so a victim with any
frame ready starts its burst at once, whatever its die's room. The page writer
releases those jobs, and their frames let go of the ways they pin or clean.
The drain sweep waits for every dirty way that is pinned or being cleaned, so
a partial group held back would keep the drain from ending. Bursts follow each
other with no time gap.
The collector is paced by the block manager alone, through ``blk_gc_need``,
which decides on which dies victims are taken, and ``blk_gc_slot``, which
decides when a victim's next page pair is read. A victim once taken runs to
its end. Wear-leveling victims are handled in the same way. The share of
program slots left to the host is set by the block manager's host pacing and
the die scheduler. When GC and evictor jobs both wait,
the page writer takes them in turn, so that host cleaning still gets frame
contexts.

Rules
~~~~~

1. A copy read from NAND alone keeps the source's sequence number, and its CAS
   on the victim address keeps a stale copy from replacing newer data. A copy
   of a pinned way takes a fresh number, and the way is used only when the
   mapping, checked after the pin, still names the victim address. No cleaning
   can start while the pin is held, so its CAS cannot lose. The page writer
   takes a fresh number when it takes the job, after the source was
   programmed, so the copy is numbered above its source even when it joins a
   GC page pair that opened before the source was written.
2. A frame that the collector cleans (a merge of a partly dirty frame, or a
   fully dirty frame) carries new data and takes a fresh sequence number, in
   the same way as a pinned copy. The mapping is checked again after
   ``CLEANING`` is set, and no other agent can clean the frame while the flag
   is held, so its CAS cannot lose (DR-15).
3. A fully dirty frame has every line valid, so its job has a full valid mask
   and its NAND copy is never read. It is cleaned on the GC stream, and no GC
   frame waits for the host stream at the reserve (DR-16).
4. A way copied from the cache stays ``PINNED`` until its program has succeeded
   and its CAS is done, so a reprogram after a program failure reads the same
   frame (DR-3, DR-14). ``CLEANING`` protects a merge in the same way.
5. The victim block cannot be erased while a frame of it is in flight. The
   reader count raised by the mapping check covers the NAND reads, the frame's
   valid count covers the time up to its CAS, and the block manager holds the
   victim until ``gc_vic_done``.
6. For a copy of a resident frame, pinned or merged, whose NAND source is
   uncorrectable after every retry level, the page writer poisons only the
   beats that no valid cache line covers (DR-17). The pin or ``CLEANING`` is
   held across the reads of those lines and until the CAS is answered.

Limitations
~~~~~~~~~~~

* A relocation whose spare beats are uncorrectable or fail the CRC cannot keep
  its source's sequence number and takes a fresh one. If its CAS then loses to
  a cleaning, the stale copy carries a newer number than the winner until the
  block is erased, and recovery in that window could prefer it.
* The collector reads every valid frame of a page pair once from NAND for its
  spare beats, and the page writer reads the holes again, so a relocated frame
  costs two NAND reads. The first read is made before the probe, so a merged,
  fully dirty or pinned frame, which takes a fresh sequence number, is read for
  nothing. One read would be enough if the page writer took the source's
  sequence number from the spare beats of its own hole read and wrote it into
  the page pair's record before the program.
* A CRC error of a hole packet in the same cycle as a confirmed uncorrectable
  loss of another frame is not logged.
* While a die has fewer free blocks than GC_HIGH, a victim is taken from any
  closed block, also one that the collector filled itself. With GC_HIGH equal
  to the blocks per die, collection on a die whose GC block closes goes on
  block after block, and a die whose only closed blocks have been collected
  takes no victim at all, even with ``blk_gc_need`` set.

Power-loss unit
---------------

``iol_power`` holds two halves. The drain half (``iol_power_image``) writes the
dirty cache to the drain blocks when power fails and reloads that image at the
next power-up. The recovery half (``iol_power_scan`` and ``iol_power_apply``)
rebuilds the mapping and the block states from the spare beats after every
reset. ``iol_power_table_write`` keeps a copy of each die's block table in
NAND while the port is open, and ``iol_power_table_restore`` loads the newest
copies back during recovery. The wrapper sequences recovery and shares the unit's channels between
the halves. Both halves follow these rules.

1. Every drain writes a commit record, even when no frame is dirty.
2. The drain packs the dirty lines of sparse frames, each with a header naming
   its frame and line, into shared image frames, so that programming time
   follows the dirty line count as the DRAM read time does.
3. Recovery replaces a mapping only with a copy whose sequence number is
   strictly greater, and reloads an image frame only when the frame is
   unmapped or the image is newer than the frame's current home.
4. The 64-bit sequence counter continues after recovery from the largest
   sequence number found.

Drain
~~~~~

The drain writer ``iol_power_image_drain`` is split into three units that
work as a pipeline.

========================= =====================================================
Module                    Job
========================= =====================================================
``iol_power_drain_sweep`` directory sweep, picked frames, ``DOP_CLEAN_DONE``
``iol_power_drain_fill``  line reads into the frame buffers, packing, buffer
                          states and packed-line headers
``iol_power_drain_send``  CRC pass, page allocation, program commands, the
                          stream of each page pair and the commit record
========================= =====================================================

The drain starts when ``pwr_stop`` rises after the last reload has finished.
The sweep walks the directory with ``DOP_FLUSH_SCAN`` one set per cycle, a set
again after every frame it yields, and the whole pass again while any set
declined. A set declines while its dirty ways are being filled or cleaned, so
the drain waits for fills in flight to end. Cleaning ends at once, because the
page writer lets go of every frame at ``pwr_stop`` (a kept page pair after its
last beat), so every dirty frame is imaged whether it was being cleaned or
not. A pending partial write (a dirty bit on an invalid line) is never imaged.
Its fill completes first and turns it into a valid dirty line. Each picked frame is
answered with ``DOP_CLEAN_DONE`` once all of its line reads are issued.

The top level stops the host's line operations at ``pwr_stop``, apart from
one already offered to the directory. An imaged frame is clean and can be
replaced, and a write that reached the directory later could take its way,
dirty a new frame and be acknowledged. The image would then hold more frames
of that set than the set has ways, and the reload would drop the excess. A
write stopped this way is never acknowledged.

Only the dirty lines are read from the cache, in runs of up to eight lines for
a whole frame and one line at a time for a packed one.
Each image frame is assembled in one of six 4 KiB frame buffers.

============== ================ ================================================
Frame          Chosen when      Contents
============== ================ ================================================
whole          56 or more dirty the dirty lines at their own positions, the
               lines            other beats zero, line mask of the lines carried
packed         up to 55 dirty   up to 56 lines from any frames in positions
               lines            0 to 55, each with a header in beats 112 to 125
============== ================ ================================================

A packed frame carries LFN field 8000_0000h in spare beat 0 and the mask of the
positions used in the line mask field. Header ``p`` is the 64-bit word at byte
``3584 + 8p`` of the frame: LFN in bits 28:0, line in bits 37:32 and a valid
bit in bit 63. The lines of one sparse frame are packed in line order and may
continue in the next packed frame. A frame with the ``POISON`` flag has its
poison map entry read first, and the poison bits of its carried beats move with
the lines to the poison mask in spare beat 1.

Every image frame of one drain carries sequence number ``S``, the page
writer's next free number when the drain starts. The page writer takes no job
after ``pwr_stop``, so every frame that it keeps has a smaller number and
recovery prefers the image. The buffers are written
twice, once for a CRC pass and once for the program stream, so that both run at
one beat per cycle. The CRC pass registers each beat before the CRC tree,
because the buffer read and the tree did not fit one cycle together, so a
buffer's CRC reaches the send queue one cycle after its last beat is read. A page pair is allocated on ``STREAM_DRAIN`` on
the next die in turn. Its program command is issued once its first frame is
ready, while the page pair before it streams its last slot, so that the
scheduler pulls it as soon as that stream ends. A die that still has an
unfinished page pair of the drain is skipped, and the page pair goes to the
next die that has none. The scheduler may queue a drain program behind the one
in the array, so without this rule a later image page pair of the same block
could be programmed after the first one had failed, either as a cache program
already in the die or as a command sent after the failure, while a block whose
program failed must take no further program. The rule also keeps the stream from waiting for the
pull of a page pair whose die already holds two programs. With 16 dies a die
gets a new image page pair about every 16 page transfers, so the rule rarely
holds the stream. When the stream needs a frame
and none is on its way, the open packed frame is closed early, or an empty slot
is sent, so that a drain stream never holds the program path while the sweep
waits for another unit. An empty slot has LFN field FFFF_FFFFh and sequence
number 0.

Only one page pair streams at a time, and the stream waits for the scheduler
to pull it, so a page pair placed on a busy die would hold the whole image
until that die can take it. A die that the scheduler does not report idle
(``sch_die_idle``) is therefore skipped as well, as long as some other die is
idle and has no unfinished page pair of the drain. A busy die is one that
still finishes a page pair of cleaning or collection that the page writer kept
at ``pwr_stop``, or that still serves reads. A host read queued on such a die
also keeps the scheduler from queuing a cache program there. When no die is
idle, the page pair goes to the next die in turn and is queued behind the
program in its array as a cache program. The commit record is placed by the
same rule, so it goes to an idle die whenever there is one (``make test
TESTS=top_power_suspended_relocation_short``: D 512, a kept page pair and a
queued host read on die 0 at ``power_fail``, drain of 11,139 cycles against
12,200).

When the sweep is over and every image page pair is sent, the drain waits for
``pwr_img_tail_done`` and programs the commit record: slot 0 with page type 06h,
sequence number ``S + 1``, the number of image frames in the LFN field and ``S``
in the line mask field, and seven empty slots. ``img_drain_done`` rises when
every program of the drain has completed. A failed image program is reported
to the block manager and the drain goes on. Its die takes its next page pair
from another block, because the block manager holds the die's allocations until
it has taken the failed result. The image is then short of those frames, which
recovery reports as an error (``make test TESTS=top_drain_image_fail``: D 384,
``tPROG`` 60,000, the first image page pair of die 0 failed, drain of 246,396
cycles against 305,000, ``RECOVERY_STATUS`` 4, and the other 376 frames read
back).

A power failure seen before the reload of the current recovery has finished
writes nothing, so the newest committed image stays the one to reload.

Image reload
~~~~~~~~~~~~

The reload runs once per recovery, after the mapping and block state are
restored (``pwr_img_rcv_start``).

1. The recovery scan passes on every drain block it marks, and up to 64 are remembered. Each is read from page 0, frame 0 of each page, until a page holds neither an image frame nor a commit record. The dies work in parallel, each on one drain block at a time. The commit record with the largest sequence number names the
   image to reload. Without a commit record nothing is reloaded.
2. Each drain block is read again a page pair at a time into the frame buffers.
   Every frame of image ``S`` is taken apart into units: a whole frame is one
   unit, and each packed line is one unit.
3. For a unit whose LFN differs from the unit before, the L2P entry is looked
   up (``MOP_LOOKUP``). An unmapped frame is reloaded. For a mapped frame, the
   LFN's entry in the sequence table is read from DRAM, and the frame is
   reloaded only when that number is smaller than ``S``. Recovery wrote the
   entry together with the L2P word, so it holds the number of the current
   home, and no NAND read is needed.
4. ``DOP_PROBE`` finds a frame that an earlier unit already installed, and its
   masks are merged. Otherwise the next way of the set is taken, in order from
   way 0. ``DOP_RELOAD`` installs the way with the lines dirty, the poison map
   entry is written (merged by a read when the way already had ``POISON``), and
   the lines are written to the cache frame.
5. After the last DRAM write completes, every drain block that holds neither a
   frame of image ``S`` nor its commit record is released to the block manager,
   and ``img_rcv_done`` pulses with ``img_seq_max``, the largest sequence number
   of any image frame or commit record seen.

The blocks of image ``S`` stay held until a later recovery finds a newer
commit record. A reset without a drain therefore reloads the same image again,
and rule 3 keeps it from overwriting frames cleaned since.

Every frame of an image was resident in the cache when it was drained, so its
set has room for it after a reset. The reloaded frames count as dirty, and
they may exceed FRAME_BUDGET or LINE_BUDGET when those registers are lower than
at the drain (a reset restores their reset values). Host writes then wait while
the evictor cleans down to the budgets, as they do whenever a budget is
exceeded.

``img_rcv_error`` is set when fewer image frames are found than the commit
record counts, when an image frame is uncorrectable, when more than 64 drain
blocks exist, or when a set has no way left. The frames that could be read are
reloaded in every case.

A power failure during recovery does not stop the reload. Its abort input is
the image unit's stop, which rises only after the host port has opened, so the
reload runs on to its end while ``drain_done`` reports at once and the host
port stays closed until the reset. Should the abort reach a running
reload, the reload offers no new request, keeps a request already offered with
its fields until it is taken, and sends the last data beat of a DRAM write
already taken before it stops. The drain takes the shared directory and DRAM
ports only after ``img_rcv_done``, when nothing of the reload is outstanding.

Recovery
~~~~~~~~

Recovery starts when the block manager has cleared its table, and the apply
engine takes frames once the mapping has formatted L2P (every entry unmapped).
The scan reads frame 0 of page 0 of every block, one read per die at a time
over all dies. An erased frame (page type FFh) means the block is blank. A
frame with a good CRC and page type 02h, 06h or 07h marks a drain block, and
the scan moves on to the next block, because the image reload reads the pages
of drain blocks itself. Otherwise the scan reads every page pair of the block,
all eight frames, until the first page whose frame 0 is erased or until the
last page. Pages are programmed in order, so no programmed page follows an
erased one.

A program or an erase cut by a reset leaves pages that are uncorrectable at
every retry level. A page whose eight frames are all uncorrectable is taken
as such a page and yields no frame, and a second one right after it ends the
block, because it marks a cut erase. The block is then closed with no valid
frame, so it is erased again after recovery. Only a page with some frames
readable and some not counts as a media error, which sets RECOVERY_STATUS to
4. A whole page lost to a media fault is therefore not reported, and two such
pages in a row hide the rest of their block.

Each frame with a good CRC, no uncorrectable flag and page type 01h goes to
the apply engine as (LFN, sequence number, PFA). The engine reads the LFN's
L2P word and its entry in the sequence table. If the LFN is unmapped or the
scanned copy is strictly newer, it writes the L2P word, the sequence table
entry and the P2L entry of the new home straight to DRAM, and sends the count
change (old block down, new block up) to the mapping's count queue on the
``pwr_cnt`` port. The mapping cache holds no line during recovery, because no
client issues a mapping operation before the host port opens, so these DRAM
writes need no cache coherence. Up to eight frames are in flight. A frame
waits while an earlier frame of the same LFN is in flight, and the DRAM port
orders a read behind a write to the same line. A relocated copy has the
number of its source, so of two equal copies the one found first stays
mapped.

The sequence table is the DRAM region of that name in the specification. Its
entries are meaningful only where L2P is mapped, so it needs no
initialization.

When a used block's scan ends, the wrapper marks it in the block manager:
closed and held (data), or held as a drain block when its first frame has
page type 02h, 06h or 07h. After the last frame, the wrapper waits until the
mapping's count queue has been empty for 32 cycles, loads the page writer's
sequence counter with the largest number found plus one, runs the block table
restore, and then pulses ``pwr_img_rcv_start``. At ``img_rcv_done`` it raises ``pwr_blk_go``, so the
block manager starts its erases only once the reload has read what it needs,
and it loads the counter again with the image's largest number plus one if
that is larger. The host port opens when the block manager holds its reserves
(``blk_ready``). ``pwr_blk_go`` falls at a power failure, so no erase starts
after it.

A power failure before the port opens stops the scan's reads, is not passed
to the drain half, and raises ``drain_done`` at once. Nothing has been
programmed, and only blocks without data have been erased, so the next
recovery starts from the same state.

The recovery half reads no journal and no checkpoint. A flush therefore ends
with the evictor's sweep and the block table copies, and the tail request of
the drain half is answered at once. Recovery time grows with the
number of programmed pages.

Block table copies
~~~~~~~~~~~~~~~~~~

A copy of die ``d`` is one 4 KiB frame of page type 05h that holds a 16-bit
entry per block, so the 2,048 blocks of a die at the product size fill it
exactly. The frame is written to all eight slots of a page pair on
``STREAM_SYS`` of die ``d``. The system stream takes its blocks from the free
pool like the collector, so the drain reserve is never used for copies.

The writer keeps four bits per die.

======== ==============================================================
Bit      Set while
======== ==============================================================
want     a copy is due, after ``blk_tab_change``, a failed copy or a flush
owed     a flush waits for a copy that has not started
serving  a copy started for a flush has not passed
busy     a program of the die has not completed
======== ==============================================================

The rising edge of ``evc_flush_ack`` sets want and owed on every die. A copy
that is owed reads the table only when ``blk_erase_busy`` is clear for its die
and the mapping has no count event queued, so it includes the erases that the
flush caused. ``flush_ack`` rises when no die has owed or serving set. A die with
busy set starts no copy, so the program tag and PFA of each die are unique.

One copy at a time goes through these steps:

#. A page pair is allocated on ``STREAM_SYS``.
#. A copy owed to a flush waits eight cycles and then until its die shows no
   erase, so that an erase of a blank block started because the allocation
   took the die below GC_HIGH is counted too.
#. The sequence number is the larger of the page writer's next number and
   one above the previous copy.
#. The CRC pass takes spare beat 0, spare beat 1 with a zero CRC field, the
   table beats as the entries arrive, and then the zero beats. Table beats are
   written to a frame buffer of ``BLOCKS / 16`` words.
#. The program command carries tag ``{NCLIENT_POWER, 0, d}``, and the stream
   sends the frame eight times when the scheduler pulls it.
#. The buffer is free once the last beat has left, and the program result
   goes to the block manager when it completes. A failed copy makes its die
   want a new one, and it stays owed to a flush.

A copy is never left only on the last page of its block. When the allocation
returns the last page, the writer allocates again, which opens a new block,
and programs the copy there first. The last page of the old block gets the
same frame only after that program has passed, so the old block closes,
becomes a victim in bin 0 and can be erased only while a newer copy is in
NAND. A die programs one page at a time, so the scheduler keeps that order.

At ``pwr_stop`` the writer takes no new copy and drops a copy whose
allocation or program command has not been offered. A program already
commanded is streamed and completes inside the drain bound, as the program in
the array when power fails. The image half starts its page requests only
after a table request in flight has been answered.

Table restore
~~~~~~~~~~~~~

The scan reports every good frame of page type 05h that it reads in a page
pair (``scn_tab``). ``iol_power_table_restore`` keeps the largest sequence
number and its PFA for each die, comparing one cycle after the report. Table
blocks themselves are marked as data blocks, so every copy but the newest is
erased by the walker after recovery.

After the count events have settled, the wrapper runs the restore before the
image reload. For each die with a copy, the frame is read again with a frame
mask of one bit. Each table beat is held while its 16 entries go to the block
manager as restore marks, and the read data waits meanwhile. After the
packet, a keep mark turns the copy's block into a held drain block, so the
walker never erases it. The wrapper remembers that block for each die and
releases it with a release mark once the first copy written after recovery
has passed on that die, so it is then erased like any other empty block. An uncorrectable read leaves the die at the reset
values and sets RECOVERY_STATUS to 4. The CRC of the frame is not checked
again, because the scan checked it on the first read.

Wrapper channels
~~~~~~~~~~~~~~~~

The drain half alone uses the directory, page allocation and program channels,
which pass straight through. DRAM, mapping and NAND-read requests of the two
halves are arbitrated with a grant that holds while valid is high and ready is
low. DRAM write data follow the owner of the pending write requests, and a
half may issue a write request only while no write data of the other half are
pending. Responses are routed by tag: bit 7 of DRAM and mapping tags and bit 4
of NAND tags is 1 for the drain half. The table writer shares the page,
program, data and result channels with the drain half. Its program tags have
bit 4 clear, a program command from the writer goes first, and the data
channel follows the source that answered the scheduler's pull. Program results
of both arrive one per cycle, as the completions do, so they share the
``pwr_pres`` port without a queue. For the same reason a failed program of
either half becomes one error-log entry on the single ``pwr_err`` lane in the
cycle after its result. The restore shares the scan's NAND read channel, which
it uses only after the scan has ended.

Die scheduler
-------------

Each die has a queue. Host-class reads go first, and a read arriving for a die
that is programming or erasing suspends the operation if it has run at least
MIN_RUN cycles since it started or resumed. The scheduler retries an
uncorrectable read at rising levels up to RETRY_LIMIT and forwards only the
final packet. Whether a packet is retried is decided on its first beat, with
the limit that a register took when that beat was accepted from the channel,
because the beat can wait behind a stalled client. It routes read packets to their client by tag bits 7:5. For a
program it pulls the staging data from the page writer (``sch_*_pull``) when it
issues the program, and it sends the command to the channel only after the pull
is answered, so that the data streams at once. The data follows once the
channel has taken the command, so program data on each channel follows command
order.

A die is sent its next program only after its previous program has
completed, although the channel would take the next one as a cache program.
A second program queued in a die at ``power_fail`` would add a whole ``tPROG``
to the drain, which the drain bound does not allow. After ``pwr_stop`` the
drain's programs may again be queued behind the program in the array, because
the bound counts that program once and expects the image stream to start at
once. The page transfer of the next program therefore no longer overlaps the
current program of the same die, and a die programs one page pair every
``tPROG`` plus one transfer (``top_program_rate`` reports the rate). The
checker asserts the rule until ``pwr_stop``. The program command carries no
stream or priority class (the page writer's tag holds only its descriptor), so
programs of one die leave in the order they reached the scheduler, and a
host-stream program cannot go ahead of a GC-stream program of the same die.

A program is suspended only when every program issued to its die has had its
command taken by the channel. The die runs its commands in order and starts no
program while one is suspended, so a second program command that reached the
die after the suspend would hold the resume behind it, and the die would stop.
A host read that arrives while the second program waits for its pull therefore
waits for that pull as well.

The first run of a program is counted from the cycle after the channel takes
its command, so that it includes the transfer of the page data. A host read
that arrives behind a fresh program therefore waits for the source to answer
the pull (about one frame's fill when the prefetch missed) and then for the
longer of the transfer and MIN_RUN. Every resumed run is counted from the
resume. A suspend serves the host reads that were waiting when it took effect
and then resumes, so a stream of new host reads cannot starve a program or an
erase. A background read uses at most one of a die's two read slots, so a host
read always finds one. Only one program at a time, over all dies, waits for or
streams its data. A client that is not ready stalls the read stream of the
channel it is served from. ``NUM_CH`` must be a power of two that divides
``NUM_DIES``.

After ``pwr_stop`` a suspended program is resumed at once and finished.
Reads keep running on a die that is idle or whose erase is parked, because the
drain waits for the fills and hole reads that were queued. Erases are
suspended and not resumed.

Each die reports itself idle (``sch_die_idle``, registered) while it holds no
program, running or suspended, runs no erase, waits for no suspend, has no
read in its slots and has no host read, background read or program queued.
The drain places its page pairs on idle dies by this report (see Drain).

Each finished read command gives one latency event (``sch_lat_valid``,
``sch_lat_cycles``): the cycles from the channel taking the command to the
channel taking its completion, saturated at FFFFFFh. A retry is a command of
its own.

Registers
---------

The register block answers APB4 from registers. It decodes an access in its
setup phase and completes it in the first access cycle. A flag records
whether the block saw the setup phase, so that an access set up while the
block was still in reset is decoded in its first access cycle instead and
completes one cycle later. Every write side effect acts in the cycle in which
``pready`` is high.

Every unit that reports errors drives one lane per event it can report in a
cycle: four lanes from the host interface (the two splitters and the two
completion paths), two from the page writer (program failures, and lost or
damaged hole data), one read lane and one write lane from the DRAM port, and
one lane each from the miss handler, die scheduler, block manager, mapping
and power-loss unit. ``iol_regs_log`` ranks the valid lanes of a cycle in
source order with a prefix count, writes the ones that fit into its 16 flop
entries at the write pointer plus their rank, and reports the others as
dropped, which sets the overflow bit. No lane waits, so no unit needs a
holding slot.

