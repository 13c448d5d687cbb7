Iolite-FTL microarchitecture
============================

The bridge is split into units that meet only through the channels described
here. Every unit has its own folder under ``rtl/`` and its own prefix, and
every signal carries the prefix of the unit that drives it. The shared widths,
field positions and codes are in ``rtl/include/iol_defs.vh`` and
``rtl/include/iol_nand.vh``.

================ ======================= ======== ================================================
Unit             Module                  Prefix   Job
================ ======================= ======== ================================================
Host interface   ``iol_host``            ``hst``  AXI4 slave, request table, read and write buffers
Frame directory  ``iol_dir``             ``dir``  way tables, lookup pipeline, PLRU, dirty counts
Miss handler     ``iol_miss``            ``mis``  frame entries, fills, read-arounds
DRAM port        ``iol_dram``            ``drm``  AXI4 master, arbitration, line hazards, poison
Evictor          ``iol_evict``           ``evc``  dirty budgets, victim choice, flush sweep
Page writer      ``iol_page_writer``     ``pgw``  staging, spare beats, programs, completions
Mapping          ``iol_map``             ``map``  L2P cache, CAS, valid and reader counts, journal
Block manager    ``iol_block``           ``blk``  free pool, open blocks, erases, bad blocks, bins
Garbage collector ``iol_gc``             ``gc``   victims, relocation (not built yet)
Die scheduler    ``iol_sched``           ``sch``  per-die queues, retries, suspend, channel ports
Power-loss unit  ``iol_power``           ``pwr``  drain, checkpoints, recovery (not built yet)
Registers        ``iol_regs``            ``reg``  APB4 registers, interrupt, error log
================ ======================= ======== ================================================

Conventions
-----------

A channel is a valid and ready pair with a payload. The payload is held stable
while valid is high and ready is low. Ready never depends combinationally on
valid of the same channel. A response channel has no ready: its receiver
reserved room for it before it sent the request. Responses on one channel come
back in request order. Every unit resets its control state with the common
active-low reset and takes no request until its own initialization is done.

Directory
---------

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
``PINNED``      a GC copy is reading the frame from the cache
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
                             clear, ``FILLQ`` set), new miss entry, ``DRSP_MISS``. No credit: read-around
                             event, ``DRSP_AROUND``. Absent and no replaceable way: ``DRSP_REFUSED`` and a
                             demand event for the set.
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
                             way if all lines are valid, it is clean and has no flag set.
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
  block both, and ``DFLAG_PIN`` pins only a way with no flag at all.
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
* The dirty counters settle one cycle after the response. Budget checks are
  exact, because they compare the pending change with a registered margin.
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
3. The fill engine takes the packet into a frame buffer and checks the
   uncorrectable flag, the CRC and the LFN. A wrong LFN or an erased page means
   the address went stale: the entry releases the reader count and goes back to
   step 1. An uncorrectable packet after the scheduler's retries poisons every
   beat that no valid line and no byte-mask byte covers.
4. It releases the reader count (``MOP_RELEASE``), sends ``DOP_FILL_COMMIT``,
   writes every line invalid at commit with strobes equal to the inverse of the
   line's byte mask, waits for the write completions and sends
   ``DOP_FILL_CLOSE``.
5. It replays every waiting read to the host (``mis_hst_replay``), frees the
   entry and pulses ``mis_dir_credit``.

A read-around takes no entry: it looks up L2P, reads the frame and sends only
the requested line to the host on ``mis_hrd`` (two beats, ``mis_hrd_err`` set
on an uncorrectable packet).

DRAM port
---------

Host reads go to AR ahead of every other client whenever they are waiting.
While host reads wait, the other clients together get at most one read-data
beat in ten, in bursts of at most 16 beats, and an aging counter bounds every
client's wait. A read waits while a write to its line is in flight, and a write
waits while a read of its line is in flight.

A background client issues a request on ``*_dmq`` (write, 32-byte aligned
address, length minus one, tag). A write's data follows on ``*_dmw`` in request
order, ``last`` on its last beat. Read data returns on ``drm_*_dmr`` with the
tag and ``last``, and write completions on ``drm_*_dmb``. A client must have
room for read data before it issues the read.

For a way with ``POISON``, the port reads the frame's poison map entry before
the host access, returns ``drm_hrd_poison`` per beat, drops partial writes into
poisoned beats (``drm_hwr_err``) and clears the poison of full-beat writes.

Evictor and page writer
-----------------------

The evictor cleans when dirty frames exceed FRAME_HIGH or dirty lines exceed
LINE_HIGH, and first for every set reported by ``dir_evc_demand``. It takes a
victim with ``DOP_CLEAN_PICK``, which sets ``CLEANING``, and hands the page
writer a job (LFN, way, valid mask). A persistence flush sweeps every set once
with ``DOP_FLUSH_SCAN``, at most 16 picks per set, waits for every job to
finish and then raises ``flush_ack``.

The page writer keeps 16 page-pair descriptors, each with its own 32 KiB
staging slot. The host stream may hold at most 12 of them, so the GC and
system streams always find one. A descriptor is opened only after the block
manager has granted its destination page, so staging is never held by a page
pair that has nowhere to go. Frames fill the open descriptor's eight slots in
arrival order. A descriptor is closed when it is full, or after 512 cycles
without a new frame, and its unused slots are then programmed as empty slots.

Only the holes of a frame go to staging. For each frame the page writer looks
up the old copy (``MOP_LOOKUP_READ``), reads it from NAND and writes the lines
that are not valid in the cache to the frame's staging slot. An unmapped
frame's holes are zeros and are not written. When the page pair is programmed,
the program stream reads each frame line by line in runs of up to eight lines,
valid lines from the cache frame and holes from staging, into an on-chip frame
buffer, computes the CRC over the spare beats and the data, and sends the
packet. Reading the valid lines at program time rather than copying them at
cleaning time halves the DRAM traffic of cleaning. It is safe because a frame
that is ``CLEANING`` is never replaced, and a host write that lands during the
program sets ``REDIRTY``, so the frame stays dirty and is cleaned again.

A cleaned frame's sequence number is the descriptor's, taken from a 64-bit
counter when the descriptor opens. A relocated frame keeps the sequence number
of its source. On program success the page writer updates each frame's mapping
(``MOP_UPDATE`` for cleaning, ``MOP_CAS`` on the source address for
relocation) and sends ``DOP_CLEAN_DONE``, with ``DFLAG_KEEP_DIRTY`` when the CAS
failed, because the frame's newest data then is not in the copy just written.
On program failure it reports the block to the block manager, takes a new page
and programs the same staging again.

Mapping and block manager
-------------------------

``MOP_LOOKUP`` returns the entry. ``MOP_LOOKUP_READ`` also raises the reader
count of the mapped block, and ``MOP_RELEASE`` lowers it. ``MOP_UPDATE`` writes
the entry unconditionally. ``MOP_CAS`` writes it only if it still holds
``old``, and answers ``ok`` accordingly. An update moves one unit of valid count
from the old block to the new one in the same step, appends a journal entry and
writes the frame's P2L entry. Every valid-count or reader-count change is sent
to the block manager on ``map_blk_vc`` with the block's new valid count and
whether both counts are zero. Host-class lookups (miss handler) go first.

The block manager hands out pages of the open block of each stream and die,
erases blocks whose counts are both zero once they are closed, keeps the free
pool above the reserves, and answers GC victim requests from its valid-count
bins.

Garbage collector
-----------------

The garbage collector is not built yet. It must follow these rules.

1. A frame is relocated by ``MOP_CAS`` on the victim address, and its copy keeps
   the sequence number of its source.
2. A merge that sets ``CLEANING`` and then loses its CAS sends ``DOP_CLEAN_DONE``
   with ``DFLAG_KEEP_DIRTY``, so the dirty lines stay dirty.
3. A fully dirty frame is not copied, and its mapping is not dropped either.
   Its old copy keeps its valid count until the evictor has cleaned the frame,
   so the victim block stays unerasable until the frame's new copy and journal
   entry are in NAND. That cleaning may use the GC reserve, so the rule cannot
   deadlock when the free pool is at the reserve.
4. The GC's mapping check raises the victim block's reader count until its CAS
   or its decision to leave the frame.

Power-loss unit
---------------

The power-loss unit is not built yet. It must follow these rules.

1. Every drain writes a commit record, even when no frame is dirty.
2. The drain packs the dirty lines of sparse frames, each with a header naming
   its frame and line, into shared image frames, so that programming time
   follows the dirty line count as the DRAM read time does.
3. Recovery replaces a mapping found in the journal only with a copy whose
   sequence number is strictly greater, and reloads an image frame only when
   the frame is unmapped or the image is newer than the frame's current home.
4. The 64-bit sequence counter continues after recovery from the largest
   sequence number found.

Die scheduler
-------------

Each die has a queue. Host-class reads go first, and a read arriving for a die
that is programming or erasing suspends the operation if it has run at least
MIN_RUN cycles since it started or resumed. The scheduler retries an
uncorrectable read at rising levels up to RETRY_LIMIT and forwards only the
final packet. It routes read packets to their client by tag bits 7:5. For a
program it pulls the staging data from the page writer (``sch_*_pull``) when it
issues the command, so that program data on each channel follows command order.

The minimum run of a program's first run is counted from its command, so that
it includes the transfer of the page data. Every resumed run is counted from
the resume. A suspend serves the host reads that were waiting when it took
effect and then resumes, so a stream of new host reads cannot starve a program
or an erase. A background read uses at most one of a die's two read slots, so a
host read always finds one. Only one program at a time, over all dies, waits
for or streams its data. A client that is not ready stalls the read stream of
the channel it is served from. ``NUM_CH`` must be a power of two that divides
``NUM_DIES``.
