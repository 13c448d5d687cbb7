Protocol models
===============

Three Murphi models check the rules by which the host path, the miss handler,
the evictor, the garbage collector and the mapping share one frame, the
bypass network of the directory pipeline, and the ordering rules of the
non-blocking mapping cache. All three are explicit-state models, small enough
to be checked exhaustively, and all are run by ``make model``,
which is not part of CI. The rules they forced are listed below so that the
specification can state them, and every counterexample is written as a case
that a directed test can replay.

Running the models
------------------

``make model`` runs ``model/run.sh``. For every configuration the script
generates a checker with rumur, compiles it with ``cc -O2 -mcx16`` and runs it
on two threads with a 300-second limit. Outputs and logs go to
``build/model/``. A configuration passes when the checker finds no error, or,
for a counterexample configuration, when it reports the expected property.
Any other result, a build failure or a time-out, fails the run. The script
ends with the line ``N passed, N failed`` and exits non-zero if anything
failed.

You need the Debian package rumur and a C compiler. ``MODEL_TIME_LIMIT``,
``MODEL_THREADS`` and ``MODEL_BUILD_DIR`` override the limit, the thread count
and the output folder.

Each configuration is the model file with some of its constants changed. The
constants named in the tables below select a rule. In the committed files
every one of them is set to the adopted rule.

Host line model
---------------

``model/host_line.m`` follows one logical frame through the message flows of
every agent that touches it.

=================== ===========================================================================
Agent               What the model does
=================== ===========================================================================
host                full-line reads and writes and partial writes of the first half of line 0,
                    one request at a time, and a read miss that waits for the fill and is replayed
directory           one way: tag present or not, line state (invalid, clean, dirty) per line,
                    ``FILLQ``, ``FILLING``, ``CLEANING``, ``REDIRTY``, ``PINNED``
competing frame     takes the way whenever the frame is replaceable
miss handler        one entry: byte mask per half line, L2P lookup with reader count, NAND read,
                    commit with snapshot, write of the invalid lines with inverse strobes, close
                    and replay
evictor             start (sets ``CLEANING``), copy of the lines valid at start at any time before
                    the program, hole lookup and read, program, unconditional L2P update,
                    completion that clears the dirty mask unless ``REDIRTY``
garbage collector   victim choice, L2P check, directory probe, then one of: cleaning of a fully
                    dirty frame from the cache (sets ``CLEANING``, checks L2P again, never reads
                    the old copy), copy of a clean frame (pinned until its CAS, and one program
                    failure whose reissue reads the way again), merge (NAND frame plus dirty
                    lines, sets ``CLEANING``, checks L2P again) or NAND read; then program, CAS
                    on the victim address and the completion of a cleaning or merge
mapping             L2P entry with compare-and-swap, valid counts moved in the same step, reader
                    counts
NAND                three blocks of one frame slot each, erased or programmed, and a block is
                    erased as soon as it is closed and both its counts are zero
flush and reset     flush acknowledge when the frame is clean with no fill and no cleaning, and a
                    reset that loses the cache and every agent's state and keeps NAND and L2P
=================== ===========================================================================

Every host write is treated as a new value, so each copy of a half line
carries an age instead of a value: latest, older than the latest but not older
than the last flush or recovery, or older than that. Each agent carries its
request in its own record, so at most one message per agent is in flight, and
the receiver of a message checks that its state expects it. A commit, close,
completion, unpin, program completion or NAND read that arrives in the wrong
state is an error.

The model checks these properties.

============================================ ================================================================
Property                                     Meaning
============================================ ================================================================
host read returns the latest write           checked on every read hit, and as an invariant over what a read
                                             of each half would see (cache line, byte-mask bytes or the
                                             durable copy)
a clean line equals its durable copy         a clean line matches what L2P points at
durable copy never older than the last flush what a reset would return is not older than the last flush
                                             acknowledge or recovery
exactly one valid home                       L2P points at a closed, programmed block, and valid counts
                                             match L2P
reader counts match the reads in flight      no block is erased while a read of it is pending, and a NAND
                                             read that finds its page erased is an error
request completion                           from every state a state with no pending request in any agent
                                             can be reached (rumur liveness)
============================================ ================================================================

Directory pipeline model
------------------------

``model/dir_pipe.m`` runs the lookup pipeline one clock at a time. Each clock
may bring a new operation or a bubble. The arbitration stage presents the set
to the way RAM, whose data arrives in the RAM-read stage. The compare stage
decides, and the write-back stage writes one way. The RAM returns the old
data when a read and a write of one set meet in a clock. The operations are
host read, host write, fill commit, fill close, cleaning start, cleaning done,
GC probe with pin, and unpin. An operation that cannot proceed is refused and
leaves the pipeline as a bubble.

Three bypass paths carry an update to a younger operation on the same set.

=============================== ================================= ==============================================
Path                            Source                            Update it carries
=============================== ================================= ==============================================
write-back into RAM-read        write-back stage                  the operation that was in compare when the
                                                                  younger one read the RAM
held update into RAM-read       update written one clock earlier  the write that met the younger one's read
write-back into compare         write-back stage                  the operation one clock ahead
=============================== ================================= ==============================================

The RAM-read stage applies the held update first and the write-back update
second. A shadow table applies every operation alone in pipeline order. The
model checks that every pipelined result (refused, no change, or the way and
its new entry) equals the shadow's, that the way RAM plus the update still in
flight equals the shadow table, and that no frame is held in two ways of a
set.

Mapping cache model
-------------------

``model/map_cache.m`` follows the operations of the mapping clients through
the non-blocking mapping cache. Each operation is a lookup or an update of one
mapping line. An operation that hits executes at once. An operation that
misses takes a miss register, which reads the line from DRAM, installs it in
its cache slot and then replays the operations parked behind it. A dirty line
that an install replaces goes to the write-back buffer, which issues its DRAM
write later. DRAM serves reads and buffered writes in any order between them.
The reference is one value per line, updated when an update arrives, and every
lookup carries the value it must return.

================================ ===============================================================
Rule constant                    What it keeps
================================ ===============================================================
``REPLAY_IN_ARRIVAL_ORDER``      a register replays its parked operations in arrival order
``NEW_OPS_PARK_BEHIND_REPLAYS``  a new operation on a line whose register has installed but
                                 still has operations to replay parks behind them
``MATCH_WRITE_BACK_BUFFER``      a miss on a line held in the write-back buffer reads DRAM only
                                 after that write's response
``INSTALL_AFTER_REPLAYS``        a register installs into a slot only after every other register
                                 that installed into that slot has replayed its operations
================================ ===============================================================

The model checks that every lookup returns the latest update that arrived
before it, that the newest copy of each line with nothing parked (cache slot,
write-back buffer or DRAM) equals the reference, that a clean line equals
DRAM, and that from every state a state with nothing parked can be reached.

Sizes and run times
-------------------

The figures below were measured by one run of ``make model`` on two threads of
a machine shared with other builds. The whole run, with the build of every
checker, took 4 minutes 55 seconds.

============================= ===================================================== ========== ========
Configuration                 Size                                                  States     Time (s)
============================= ===================================================== ========== ========
host_line                     1 frame, 2 lines of 2 halves, 1 way, 1 miss entry,    456,416    18
                              1 cleaning job, 1 GC victim, 3 blocks, flush and
                              reset
host_line_evictor_cleans      as host_line, fully dirty frames left to the evictor  454,104    17
dir_pipe                      1 set, 2 ways, 2 frames, all 8 operations             1,249,441  80
dir_pipe_replace              1 set, 2 ways, 3 frames, all but GC probe and unpin   621,589    46
dir_pipe_two_sets             2 sets, 1 way, 1 frame per set, host and cleaning     55,161     2
                              operations
map_cache                     3 lines on 2 cache slots, 2 miss registers, 1         409,075    34
                              write-back buffer entry, 3 parked operations,
                              values 0 and 1
============================= ===================================================== ========== ========

Each counterexample configuration ends within 2 seconds. The counterexample
configurations run on one thread, so that the checker reports the shortest
trace and the same trace on every run.

Three alternatives to the adopted rules were also checked once, with the same
script and the constants changed by hand. They are not part of ``make model``.

===================================================== ====================================== ========== ========
Alternative                                           Constants                              States     Time (s)
===================================================== ====================================== ========== ========
refusal of cleaning alone, no ``REDIRTY`` from close  ``CLOSE_SETS_REDIRTY`` false           565,659    56
``REDIRTY`` from close alone, cleaning not refused    ``CLEAN_REFUSES_FILL`` false           1,927,867  196
merge re-checks L2P instead of keeping the dirty mask ``MERGE_KEEPS_DIRTY_ON_FAIL`` false,     547,856    41
                                                      ``MERGE_RECHECKS_MAP`` true
===================================================== ====================================== ========== ========

All three passed.

Rules the models forced
-----------------------

The models could only be written once these rules were fixed. Each one holds
in both models where both cover it.

1. Cleaning, by the evictor or by a GC merge, is refused for a frame with
   ``FILLQ`` or ``FILLING`` set (counterexample 1).
2. The fill close sets ``REDIRTY`` when it marks a byte-mask line dirty in a
   frame that is ``CLEANING`` (counterexample 1). Either this rule or rule 1
   alone removes the counterexample, and both are kept.
3. A merge whose CAS fails completes without clearing the dirty mask
   (counterexample 2). Re-checking L2P after the merge has set ``CLEANING``,
   and abandoning the merge if the frame has moved, also removes the
   counterexample, because nothing but the owner of ``CLEANING`` and the GC can
   move the mapping.
4. The GC never maps a fully dirty frame to unmapped (counterexamples 3 and
   4). It cleans the frame itself on its own stream: it sets ``CLEANING``,
   checks L2P again, copies every line from the cache without reading the old
   copy, and its CAS on the victim address moves the valid count. Leaving the
   frame to the evictor (``host_line_evictor_cleans``) is also safe for the
   data, but the evictor writes on the host stream, which gets no pages while
   the free pool is at the GC reserve, so the victim could never be freed. The
   model has no free-block reserve and does not show that starvation.
5. The fill takes its snapshot of invalid lines and byte masks at the commit,
   and host writes to the lines of that snapshot are refused until the close
   (counterexample 5).
6. The GC's L2P check of a victim frame raises the victim block's reader
   count, and the count is released at the CAS, the drop or when the GC gives
   the frame up. The merge and NAND paths read the victim after the check, so
   an erase in between would otherwise be possible.
7. A NAND read that finds its page erased cannot happen while reader counts
   are kept. The models treat it as an error, so the re-lookup on an erased
   page or a wrong LFN is only a backstop, and its event counter can be
   expected to stay at zero in any test without power loss.
8. The evictor's hole lookup takes the L2P entry current at lookup time, not
   at the cleaning start, and holds the reader count until the hole read
   returns.
9. The evictor copies the lines valid at the cleaning start. A line that
   becomes valid later is a hole taken from NAND. A line that becomes dirty
   later sets ``REDIRTY``, whether by a host write (full, or partial with a byte
   mask) or by the fill close.
10. A persistence flush acknowledges only when the frame is clean, has no fill
    pending and is not ``CLEANING``, because an acknowledge before the cleaning's
    L2P update would promise data that is not yet durable.
11. A way with a miss entry is never replaced, even when no line is dirty.
12. The RAM-read stage takes the update in the write-back stage, which was
    still in compare when the younger operation read the RAM
    (counterexample 6).
13. The write-back stage's update is held one more clock and also goes into
    the RAM-read stage, because the way RAM returns the old data when a read
    and a write of one set meet (counterexample 7).
14. The compare stage takes the write-back stage's update (counterexample 8).
15. A bypass is taken only when the set indexes match (counterexample 9).
    With the RAM read issued at arbitration and the write at the fourth stage,
    these three paths are the only ones needed, because an operation four or
    more clocks older has written the RAM before the younger one reads it.
16. A read miss takes an invalid way first, then a way that is not dirty and
    has no flag set, and is refused when there is none. A read of an invalid
    line of a frame that already has ``FILLQ`` set changes nothing in the
    directory.
17. A way that the GC copies from the cache stays ``PINNED`` until its CAS,
    not only until its copy has been read, because a program failure is
    reissued at a new page and reads the valid lines from the way again
    (counterexample 10).
18. A merge checks L2P again after it has set ``CLEANING`` and gives the frame
    up if it has moved (rule 3). Both this check and the kept dirty mask are
    adopted.

19. A miss register replays its parked operations in arrival order
    (counterexample 11), and a new operation on its line parks behind them
    until the last one has replayed (counterexample 12). Operations on one
    mapping line therefore take effect in arrival order whichever client sent
    them.
20. A miss on a line held in the write-back buffer reads DRAM only after the
    buffered write's response, or takes the buffer's data (counterexample 13).
21. A miss register installs its line only after any other register that
    installed into the same cache slot has replayed all its operations
    (counterexample 14).

Counterexamples
---------------

Each case names the configuration of ``model/run.sh`` that reproduces it, and
each should become a directed test.

1. Pending fill meets cleaning (``host_line_cx_fill_close``, rules 1 and 2
   removed). A partial write of line 0 opens a miss entry with a byte mask. The
   fill finds the frame unmapped, commits and writes the other half of line 0
   and all of line 1. The evictor starts cleaning with both lines invalid, so
   both are holes. The fill closes and marks line 0 dirty and line 1 clean.
   The hole lookup finds the frame unmapped and stages zeros, the page is
   programmed and L2P updated, and the completion clears the dirty mask. Line 0
   is now clean in the cache while NAND holds zeros for the written half. The
   property "a clean line equals its durable copy" fails, and a replacement
   followed by a read would lose the write.
2. Merge CAS lost (``host_line_cx_merge_cas``, rule 3 removed). The frame is
   cleaned to block A. The evictor cleans it again to block B and has
   programmed B. The GC takes A as victim, and its L2P check still finds A.
   The evictor then updates L2P to B and completes. A host write dirties line
   0. The GC probe sees a partly dirty frame and starts a merge, reads A and
   the dirty line 0, programs block C, and its CAS on A fails because L2P
   holds B. The merge completion clears the dirty mask, so line 0 is clean
   while B holds its older data. The property "a clean line equals its durable
   copy" fails.
3. Fully dirty frame dropped during its cleaning (``host_line_cx_drop``, rule 4
   removed). The host writes both lines. The evictor starts cleaning, copies
   both lines, programs block A and updates L2P to A. The GC takes A as
   victim, its check finds A valid, and its probe still sees a fully dirty
   frame because the cleaning has not completed. The cleaning completes and
   marks both lines clean. The drop's CAS then maps the frame to unmapped. Both
   lines are clean in the cache while the durable copy is zeros, and A can be
   erased. The property "a clean line equals its durable copy" fails.
4. Fully dirty frame dropped after a flush (``host_line_cx_drop_after_flush``,
   rule 4 removed and the drop limited to frames that are not ``CLEANING``).
   The host writes both lines, and they are cleaned to block A. A reset (a
   flush acknowledge does the same) makes A the copy that must survive. The
   host writes both lines again, so the frame is fully dirty. The GC takes A,
   finds it valid, probes a fully dirty frame and drops it with a CAS to
   unmapped. A's valid count is now zero, so A can be erased, and a reset now
   returns zeros, which are older than A. The property "the durable copy is
   never older than the last flush" fails.
5. Host write during a streaming fill (``host_line_cx_fill_snapshot``, rule 5
   replaced by the earlier snapshot at lookup with no refusal). A partial write
   of line 0 opens a miss entry. The entry looks up L2P and takes both lines as
   its fill set. A full-line write of line 0 is then written and acknowledged.
   The fill commits and writes line 0 with the inverse of its byte mask, which
   overwrites the second half of the acknowledged line. The property "every
   host read would return the latest acknowledged write" fails.

In the directory cases below, reads of one frame F enter on consecutive
clocks, and the directory is empty at the start. The first read installs F
in the compare stage, and with every bypass in place each later read finds F
and changes nothing.

6. No write-back update into the RAM-read stage (``dir_pipe_cx_read``). The
   third read reads the RAM before the first has written it, and when it is in
   the RAM-read stage the first read is in write-back, but that update is not
   taken. When the third read compares, the write-back stage holds the second
   read, which changed nothing, so the third read misses and installs F again
   over the way that is waiting for its fill. The shadow finds F and changes
   nothing, so the results differ.
7. No held update into the RAM-read stage (``dir_pipe_cx_held``). The fourth
   read reads the RAM in the clock in which the first read writes it back, and
   gets the old table. In the next clock the first read's update is only in the
   held register. The fourth read misses F and installs it again, as in case 6.
8. No bypass into the compare stage (``dir_pipe_cx_compare``). The second read
   compares while the first is in the write-back stage, sees no copy of F and
   installs it again.
9. Bypass without a set match (``dir_pipe_cx_set``). A read of a frame of set 0
   misses and installs it. A read of a frame of set 1 follows one clock behind
   and compares while the first is in the write-back stage. It takes that
   update as if it belonged to set 1, finds a hit and changes nothing, where
   the shadow misses and installs the frame.

The rule that a copied way stays pinned until its CAS added one more host line
case.

10. Pin released at the copy read (``host_line_cx_unpin``, rule 17 removed).
    The host writes both lines, and the evictor cleans them to block C. The GC
    takes C as victim, finds it mapped, probes a clean resident frame, pins it
    and copies both lines, and the pin is released. A competing frame replaces
    the way. The GC programs block B, the program fails, and the reissue reads
    the way again, which now holds another frame's data. The check "GC copied
    a line with no data" fails, where the page writer would have programmed the
    other frame's data under this frame's address.

The mapping cache model added four cases.

11. Replay out of order (``map_cache_cx_replay_order``, rule 19 removed). An
    update and then a lookup of line 0 park behind the register that reads
    line 0. After the install the lookup replays first and returns the value
    before the update. The assertion "a lookup returns the latest update before
    it" fails.
12. New operation ahead of a replay (``map_cache_cx_new_op``, rule 19
    removed for new operations). An update of line 0 is parked and its
    register installs. A new lookup of line 0 arrives before the update has
    replayed, hits the installed line and returns the old value.
13. Read ahead of a buffered write (``map_cache_cx_buffer``, rule 20
    removed). A lookup of line 0 and an update of line 2, which share a slot,
    take two registers. Line 2 installs and the update makes it dirty, then
    line 0 installs and line 2 goes to the write-back buffer. A lookup of line
    2 misses, and its register reads DRAM before the buffered write is issued,
    so the lookup returns the old value. This is DR-19 inside the mapping unit.
14. Install over a pending replay (``map_cache_cx_install``, rule 21 removed).
    Lookups of lines 0 and 2, which share a slot, take two registers. Both
    reads return, line 0 installs, and line 2 installs over it before the
    lookup of line 0 has replayed, which then finds the slot holding line 2.

What the models leave out
-------------------------

The host line model leaves out:

* more than one frame, more than one way and more than one miss entry (the
  competing frame is only an event that takes the way);
* more than one host request at a time, the request table's ordering, burst
  splitting, and partial writes other than to the first half of line 0;
* the DRAM port: DRAM writes and reads are done in the step of the directory
  operation that issues them, so the one-ID write ordering is assumed;
* read-arounds, PLRU, the dirty budgets and demand cleaning;
* page pairs, page order in a block, erase failures, read retry, poison and
  uncorrectable reads, and program failures other than one failure of a GC
  copy;
* the streams and the free-block reserve, so the starvation that made the GC
  clean fully dirty frames itself is not shown;
* the journal, checkpoints and the open-block scan of recovery: an L2P update
  is durable in the step that makes it, and recovery never maps a programmed
  page whose update was not made;
* the power-fail drain and its image;
* erase timing: a block is erased at the first moment both counts are zero.

After a reset, the zeros of an unmapped frame are treated as older than the
recovered copy. This is exact for every half that the host has written, and
stricter than needed for a half that the recovered copy took from zeros.

The directory pipeline model leaves out PLRU (the lowest eligible way is
taken), the dirty-frame and dirty-line counts, byte masks and waiters, the
per-line masks (one line per frame), the arbitration order between requesters,
the miss credits and the poison flag. Replacement among three frames is
checked without the GC probe and unpin, and two sets are checked only with one
way each and the host and cleaning operations.

The recovery rule that a copy replaces a mapping only with a strictly greater
sequence number is not modeled. Without it, the open-block scan could map a GC
copy whose CAS failed, because that copy was programmed but never mapped.

The mapping cache model leaves out the pipeline stages and their bypasses
(an operation executes in the step it arrives or replays), the limit of eight
registers for background clients and the priority of miss-handler lookups,
which bound waiting times but do not change the order of operations on a line,
the valid and reader counts, the journal append and the checkpoint reads.
Every update is treated as writing one of two values.
