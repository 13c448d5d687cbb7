Design review
=============

The plan of the bridge was reviewed before any RTL was written. The reviewers
worked concrete cases through the plan and recomputed its budgets. Each fault
they could show is listed below with its fix and the test or run that covers
it. A second review of the plan added the cases marked R2, a review of the
garbage collector and power-loss rules added DR-13 to DR-17, and a review of
the revisions after the first integration (non-blocking mapping, pacing per
die, programs at power failure) added DR-18 to DR-22. The last row is a fault of the
plan that was found in the built design and fixed there.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 34 12

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A fill of frame F streams line by line. A full-line host write to a line of
       F that is still invalid is written and acknowledged, and the fill's later
       write of that line, issued with full strobes, overwrites it.
     - high
     - The fill buffers the whole frame on chip and commits with one directory
       operation that snapshots line state and byte masks. Host writes to the lines
       being filled are refused until the closing operation.
     - ``top_dr1_fill_race``; ``dir_sets4_seed1`` and ``miss_e8_s1``; ``make model`` (host_line, case d)
   * - DR-2
     - A partial write to an invalid line of an absent frame is acknowledged but
       leaves the line neither valid nor dirty, so a flush skips it and the way can
       later be replaced with the bytes lost.
     - high
     - A frame with a pending byte mask counts as dirty and its lines count against
       the line budget at once. The closing operation marks those lines dirty, and
       the flush sweep waits for the fill before it cleans the frame.
     - ``dir_sets4_seed1`` and ``miss_e8_s1``; ``top_dr2_partial_flush`` in ``make test-long`` (not run on this RTL)
   * - DR-3
     - GC decides to copy a clean frame from the cache, and a miss replaces the way
       before the copy reads it. A hit's DRAM read can also race the replacement's
       write of the same line.
     - high
     - GC copies from the cache only a clean frame with no fill pending, and pins
       the way until its program has succeeded and its CAS is done. The DRAM port
       holds a write behind an in-flight read of the same line, as well as a read
       behind a write.
     - ``top_dr3_gc_pin`` (passes) and ``dram_seed1`` (the DRAM model refuses a read over a write in flight and the reverse); ``make model`` (host_line, copy path)
   * - DR-4
     - A fill takes F's address from L2P, GC then moves F and the old block is erased
       before the read reaches the die.
     - high
     - Every lookup that leads to a NAND read raises the block's reader count, and a
       block is erased only when its valid and reader counts are both zero. Every
       read also checks the logical frame number in the spare beats and looks L2P up
       again on a mismatch or an erased page.
     - ``map_seed1``, ``block_seed1`` and ``miss_e8_s1`` (stale address looked up again); the GC is not built
   * - DR-5
     - With one operation per die, a host read behind a background read waits for
       the array time and the whole transfer of every read ahead of it.
     - high
     - The channel contract has cache reads, so each read ahead costs exactly tR. The
       minimum resumed run defaults to 3,000 cycles.
     - ``sched_seed1``; ``top_miss_bound`` fails as a known issue (8,912 cycles against 8,900)
   * - DR-6
     - After recovery the host rewrites F and it is cleaned. A later drain with no
       dirty frames leaves the old image as the newest, and the next recovery
       reloads old data over new.
     - high
     - Every drain writes a commit record, even when empty, and recovery reloads an
       image frame only when the frame is unmapped or the image is newer than the
       frame's current home.
     - ``top_dr6_image_replay`` in ``make test-long`` (passes)
   * - DR-7
     - An uncorrectable fill poisons every invalid line, including one that holds
       the bytes of an acknowledged partial write.
     - high
     - Poison is kept per 32-byte beat in a DRAM poison map. Only beats that no
       valid line and no host byte mask covers are poisoned, and the spare beats
       carry the poison mask.
     - ``top_dr7_partial_uncorr`` and ``miss_e8_s1``; ``dram_seed1`` (poison map read and write)
   * - DR-8
     - With the free pool at the GC reserve and the dirty budget full, host-stream
       page pairs take every staging slot, so GC never finds staging and no block is
       freed.
     - high
     - Staging is reserved per stream (the host stream holds at most 12 of 16 page
       pairs), a page pair takes staging only after its page is granted, and the
       drain bypasses staging.
     - ``pgw_seed1`` checks that relocations are programmed while the host stream holds its 12 page pairs (passes); ``top_dr8_reserve`` in ``make test-long`` passes (GC_RESERVE 28, 3,000 writes in 2,297,192 cycles after GC was enabled, 19 blocks reclaimed), with GC page pairs allocated ahead of host page pairs; ``top_power_reserve_budget_small`` in ``make test-long`` passes (8 dies, GC off, power fails at the reserve with 256 dirty frames, drain 3,908 cycles against 9,800, fast timings, all 3,553 frames read back)
   * - DR-9
     - 4,096 fully dirty frames need 524,288 cycles of DRAM reads against a bound of
       413,000 cycles at the CI timings.
     - high
     - No design meets the bound with 16 MiB of fully dirty data at these timings. A
       line budget register caps dirty lines, and the specification gives the
       largest value that fits the bound. The drain streams from the cache, its
       page pairs take the dies in turn so that a die has finished its last
       program when its next page pair arrives, and the journal tail goes out
       alongside the last image pages.
     - ``top_drain_256`` (47,929 cycles against 53,000, passes); the other drain tests run in ``make test-long``, and ``top_drain_1024`` passes there (111,506 cycles against 125,000)
   * - DR-10
     - With all 32 miss entries busy, a 33rd miss waits for an entry before its own
       NAND read and exceeds the miss bound.
     - high
     - A miss that finds no free entry becomes a read-around that uses its host
       request slot as context and returns its line straight from the channel.
     - ``top_dr10_read_around`` in ``make test-long`` passes, with no read over its bound (worst 11,488 cycles against 12,900 with three reads ahead); ``dir_sets4_seed1`` and ``miss_e8_s1``
   * - DR-11
     - Fairness counted in grants lets 16-beat background bursts take most of the
       read data channel, and a hit that loses one arbitration misses its budget.
     - high
     - The DRAM port counts read-data beats. While host reads wait, the others get
       at most one beat in ten, in bursts of at most 16 beats. Host operations win
       directory and AR slots whenever they are ready.
     - ``top_hit_bandwidth`` (96.4 %); ``top_dr11_hit_fairness`` in ``make test-long`` (passes, 8 cycles at worst)
   * - DR-12
     - Two reads of one cached line from different IDs are serialized, adding a
       DRAM round trip to the second.
     - medium
     - Reads never wait for reads, only for older overlapping writes, and a miss
       entry keeps several waiters per line.
     - ``top_dr12_same_line_ids``
   * - R2-1
     - F has a dirty line and a partial write to an invalid line with its fill
       pending. The evictor cleans F, the page writer takes the partial line from
       NAND as a hole, the fill closes during the program, and the completion
       clears the line's dirty bit. The written bytes are lost on replacement.
     - high
     - The directory never starts cleaning a frame whose fill is pending or running.
       As a second line of defence, a fill close that marks lines dirty in a frame
       being cleaned sets the redirty flag.
     - ``make model`` (host_line, case a); ``top_r2_1_partial_clean`` in ``make test`` (passes, 1,126,484 cycles, every partial line read back after the second flush and the reset)
   * - R2-2
     - GC reads L2P, the evictor's cleaning of the same frame then completes, and
       GC merges the frame from the stale address. Its CAS fails, but the
       completion still clears the dirty lines, so the newest write is only in the
       cache while the cache calls it clean.
     - high
     - A completion whose CAS failed keeps the dirty mask (``DFLAG_KEEP_DIRTY``).
     - ``make model`` (host_line, case b); ``top_r2_2_merge_cas_small`` in ``make test``; ``top_r2_2_merge_cas`` in ``make test-long`` passes (69 blocks collected, 4,064 frames moved, 2,000 frames read back, 6,990,995 cycles, on the RTL before the collector and pacing changes of the final version)
   * - R2-3
     - GC's stale copy of F is programmed with a newer sequence number than the
       cleaned copy, its CAS fails, and after a completed drain the recovery scan
       of the open GC block takes the stale copy as the newest.
     - high
     - A relocated copy keeps the sequence number of its source, and the recovery
       scan replaces a mapping only with a strictly newer copy.
     - ``top_r2_3_no_stale_copy_small`` in ``make test`` (drain 5,153 cycles after GC relocated frames, every frame read back after both resets); ``top_r2_3_no_stale_copy_small_seed4`` and ``top_r2_3_no_stale_copy`` in ``make test-long``
   * - R2-4
     - With D at 4,096 and the line budget at its largest, sparse frames early in
       the sweep fill every die's page pairs while DRAM idles, and the full frames
       that follow miss the drain bound.
     - high
     - The drain packs the dirty lines of several sparse frames, with their headers,
       into each image frame, so NAND time follows the line count like DRAM time.
     - ``top_drain_uneven_*`` and ``top_r2_4_drain_uneven`` in ``make test-long``, not run on the final RTL
   * - R2-5
     - A 32-bit sequence number wraps in service, and recovery then takes a drain
       image for older than the frame's home and drops it.
     - high
     - Sequence numbers are 64 bits in the spare beats, journal entries and segment
       tags, and continue across recovery.
     - ``top_r2_5_sequence``; the spare and journal layouts carry 64 bits, and no simulation reaches a wrap
   * - R2-6
     - After a completed flush, the host rewrites all of F and GC drops F's durable
       copy and erases the block. A reset without a drain then has no durable copy
       of F, and a journal entry left in DRAM can make recovery map F to an erased
       page, so the read repeats forever.
     - high
     - The GC never drops a fully dirty frame. Its old copy keeps its valid count,
       so the victim cannot be erased, until the evictor has cleaned the frame, and
       that cleaning may use the GC reserve.
     - ``make model`` (host_line, case c); ``top_r2_6_gc_durable_small`` in ``make test`` (24 blocks reclaimed by the end of the overwrites); ``top_r2_6_gc_durable`` in ``make test-long`` passes (69 blocks collected, 4,102 frames moved, 70 erases of reclaimed blocks, 7,116,986 cycles, on the RTL before the collector and pacing changes of the final version)
   * - DR-13
     - GC relocates every valid frame of a victim, every CAS succeeds, both
       counts reach zero and the victim is erased while the mapping updates are
       still only in the DRAM journal ring. A reset without a power failure then
       recovers the older mapping, which points into the erased victim.
     - high
     - A block whose counts reach zero is erased only once the mapping updates
       that emptied it are durable in NAND. Recovery also scans the blocks
       opened after the last durable mapping state.
     - ``top_dr13_journal_gate_small`` in ``make test`` passes (resets 270, 162 and 47 cycles behind erases of reclaimed blocks, 34 reclaimed erases, 1,074,736 cycles); ``top_dr13_journal_gate`` in ``make test-long`` passes (resets 16, 187 and 129 cycles behind erases of reclaimed blocks, 80 reclaimed erases, 1,500 frames read back after each reset, on the RTL before the collector and pacing changes of the final version). The journal is not written to NAND yet; recovery instead rebuilds the mapping from the spare beats of every used block, so a mapping can only point at a page that exists
   * - DR-14
     - GC copies a clean frame from the cache and unpins the way when the copy
       is read. A miss replaces the way, the program fails, and the reissue
       reads the way again and programs another frame's data under this
       frame's address.
     - high
     - A way copied by GC stays pinned until its program has succeeded and its
       CAS is done, so a reissue never reads a replaced way.
     - ``make model`` (``host_line_cx_unpin`` shows the fault without the rule); ``top_dr14_gc_reprogram`` in ``make test-long`` (passes, 16 program failures)
   * - DR-15
     - A merge writes a partly dirty frame's new data under its source's
       sequence number. An older drain image of the frame carries a larger
       number, so after a flush and a reset without a drain recovery reloads
       the image over the flushed data.
     - high
     - A merge carries new data and takes a fresh sequence number, and it checks
       the mapping again after setting CLEANING, so its CAS cannot lose to a
       cleaning. Only a pure relocation keeps its source's number.
     - ``top_dr15_merge_seq`` (240 of 512 frames merged, drain 13,561 cycles) and ``top_dr15_image_vs_merge`` (GC moved 546 frames, drain 3,816 cycles against 12,200) pass in ``make test-long`` on an earlier RTL of this version. In ``make test``, ``top_dr15_merge_seq_small`` and ``top_dr15_image_vs_merge_small`` (drain 4,142 cycles against 12,200) pass. The first found a clean frame cleaned to a newer home and then copied from its pinned way under the old number. A copy now checks the mapping again after the pin, and a copy that takes cache lines takes a fresh number (``gc_disturb`` reaches the case in the unit testbench)
   * - DR-16
     - At the GC reserve with the dirty budget full, each victim holds a fully
       dirty resident frame that GC leaves to the evictor, whose jobs use the
       host stream, which gets no pages at the reserve. No block is freed and
       all traffic stops.
     - high
     - GC cleans a fully dirty frame itself on the GC stream (CLEANING set,
       fresh sequence number, CAS on the victim address after a second check),
       so the GC reserve serves it. The old NAND copy is still not read.
     - ``make model`` (host_line: the GC cleans the frame); ``top_dr16_dirty_victim_small`` in ``make test``; ``top_dr16_dirty_victim`` in ``make test-long`` passes (16 blocks reclaimed, 2,592 frames read back, no poisoned beat, 3,401,255 cycles, on the RTL before the collector and pacing changes of the final version)
   * - DR-17
     - A resident frame has clean valid lines and one dirty line, and its NAND
       source is uncorrectable at every level. The merge poisons every beat but
       the dirty line's, including beats the cache held correctly.
     - medium
     - For a resident frame every valid cache line wins over the NAND data, and
       only beats that no valid line covers are poisoned, as in a fill. A clean
       frame is pinned whatever its valid mask, a partly dirty one is merged under
       CLEANING, and a frame with a fill pending is probed again once the fill has
       closed.
     - ``gc_seed1``, ``gc_disturb`` and ``gc_small`` (partly valid clean frames copied over their valid lines, frames with a fill pending merged once it closed); ``dir_sets4_seed1`` (pins of partly valid ways); ``top_dr17_resident_uncorr_small`` and ``top_dr17_partial_valid_short`` in ``make test``; ``top_dr17_resident_uncorr`` in ``make test-long`` passes (16 of 16 source blocks collected, 816 uncorrectable reads, no poisoned beat, 3,688,470 cycles, on the RTL before the collector and pacing changes of the final version)
   * - DR-18
     - The evictor cleans F (mapped at P0) to P1. The update of F to P1 waits
       behind miss-handler lookups at the mapping while the page writer clears
       F's dirty bits. F's way is replaced, a new read of F looks up P0 ahead of
       the update and fills old data as clean. A GC merge has the same window.
     - high
     - The page writer and the collector clear dirty bits and CLEANING, and
       release a pin, only after the mapping has answered the frame's update or
       CAS. Operations on one mapping line take effect in the order the mapping
       accepted them, across all clients.
     - ``iol_release_chk``, bound at the top level, held in ``top_eviction``,
       ``top_flush``, ``top_power_fail``, ``top_program_fail``,
       ``top_dr3_gc_pin`` and ``top_media_poison``. ``map_seed1``,
       ``map_lines16`` and ``map_lines32`` check every answer against a model
       applied in acceptance order
   * - DR-19
     - Mapping line B, dirty and holding F to P1, is evicted while its write
       waits for the DRAM port. A lookup of F misses, reads B from DRAM ahead of
       the write and returns P0, and the stale line later overwrites the new one.
       A checkpoint copy reading DRAM takes the same stale line.
     - high
     - Dirty victims wait in a write-back buffer until their write is answered,
       and a line whose write-back is pending is not read from DRAM until then.
       The checkpoint writer does not read through the mapping yet.
     - ``map_wb_hold`` (write responses held 300 to 600 cycles, 1,274 fills
       waited for their own write-back); the unit's DRAM model fails any read of
       a line with an unanswered write
   * - DR-20
     - GC holds most miss registers and 64 host reads all miss the mapping cache.
       The last read's die has just resumed a GC program, so its lookup wait of
       about 3,800 cycles plus tSUS + MRR + tR exceeds the read-miss bound.
     - high
     - 24 miss registers, at most 8 for background clients. Miss-handler
       lookups are granted first and their line reads are host-class at the
       DRAM port.
     - ``map_rate`` (64 lookups that all miss finish in 463 cycles against about
       480). ``top_dr20_lookup_burst`` in ``make test-long`` passes, with no
       read of its four bursts over the bound (worst 19,434 cycles against
       20,900 with seven reads ahead)
   * - DR-21
     - Frame F is cleaning and its page pair's program command has reached the
       scheduler. The host writes line 5 of F and gets its B response. Power
       fails, the page pair is kept with the old line 5, and F, still
       ``CLEANING``, is not imaged. Recovery maps F to the page pair and the
       acknowledged write is lost. A kept page pair whose program fails cannot be
       programmed again once the page writer takes no new work.
     - high
     - At ``pwr_stop`` the page writer lets go of every frame it cleans, keeping
       its dirty bits (a kept page pair only after its last beat, because it
       streams from the cache frames), so that the drain images every dirty
       frame with a sequence number above every kept page pair, and a kept page
       pair whose program fails during the drain is released. The line that an
       earlier build of this change lost in ``top_power_fail`` came from host
       writes that reached the directory during the drain, took the ways of
       imaged frames and were acknowledged, so the image held more frames of a
       set than it has ways. The top level now stops host line operations at
       ``pwr_stop``.
     - ``top_dr21_redirty_cleaning`` (``make test``, passes, drains of
       7,822 to 9,506 cycles against 9,800 at D = 256, fast timings; no kept
       page pair started during a drain, so its failure case was not reached
       at the top level; ``pgw_seed1`` in ``make test`` fails one kept page
       pair after its stop and checks its release),
       ``top_power_fail`` (``make test``, passes, drain 19,841 cycles against
       45,800)
   * - DR-22
     - GC is busy and every die has a program in its array and a second GC page
       pair queued by cache program. At D = 256 the drain needs 16 + 16 + 32 + 1
       programs, five rounds of ``tPROG`` (60,000 cycles) against 53,000. Queued
       page pairs also delay the image's DRAM reads.
     - high
     - A die holds at most one unfinished program until ``pwr_stop``, after
       which the drain's programs may queue behind the one in the array, and
       at ``pwr_stop`` every page pair whose command has not reached the
       scheduler is released. ``top_drain_256`` (``make test``) drains in
       47,309 cycles against 53,000 with both changes.
     - ``top_dr22_drain_gc_busy_256_dies8`` (``make test``, 8 dies, tPROG 40,000) cuts power with all 8 dies programming, a collector read 537 cycles before the cut and D frames dirty, and drained in 81,062 cycles against 165,000 on the RTL before pacing per die was merged. Since that merge the row no longer reaches its case (known issue). No GC page pair was in an array at the cut, so the case is reached only in part. On 16 dies it is not reached (known issue), because the host stream has at most 12 of the page writer's 16 page-pair descriptors and host cleaning slows while the collector holds a victim. At D = 4,096, ``top_dr22_drain_gc_busy_4096_dies8`` (``make test-long``, 8 dies of 32 blocks of 16 pages, tPROG 40,000, eight lines a frame) cuts power with all 8 dies programming, none with a second program queued, 4,096 frames dirty and a collector read 6,528 cycles before the cut, and drains in 437,873 cycles against 1,365,000 (on the RTL before pacing per die was merged). With ``+seed=4`` the cut came 1,706,421 cycles after GC was turned on and the drain took 434,129 cycles. The harness does not tell which stream a program in an array came from, so whether a GC page pair was among them is not known
   * - Bases
     - The plan makes the DRAM region bases registers with reset values. The
       bridge initializes its regions once after reset, at the bases it then
       holds, so a base written during recovery or later with the host port
       idle points its unit at DRAM that was never initialized. A miss then
       reads an L2P word of noise and sends a NAND read outside the geometry.
     - high
     - The region bases are fixed at their reset values and the BASE
       registers are read-only. Moving a region would mean copying or
       rebuilding it (the L2P table alone is 2 GiB at the product size) while
       every unit keeps using it, which no use case asks for.
     - ``top_base_l2p_recovery`` and ``top_base_l2p_idle`` (``make test``)
   * - Hit order
     - The plan reads every host line as one burst from beat 0 and reads a
       poisoned hit's map under another ID than its line. A DRAM that
       interleaves bursts can put beats of other reads between a line's
       beats, so a hit wanted from beat 1 comes up to 10 cycles after the DRAM
       latency. A DRAM that returns the line before the map makes the port
       read the line again, 20 to 70 cycles late. Serving one poisoned hit at
       a time made hits with reads outstanding wait for every map ahead of
       them, up to 516 cycles.
     - high
     - A line wanted from beat 1 is read as beat 1 and then beat 0 with the
       line's ID. A read hit's map read uses the hit's ID, so it returns
       first. Each tag keeps its map's wait flag, frame and line, and its
       line's poison bits, so read hits overlap.
     - ``top_hit_interleave``, ``top_poison_hit_order`` (``make test``)
   * - Hits under load
     - The plan allocates read buffer lines in acceptance order and waits at
       a busy line, keeps a line busy until both beats are in, splits every
       line of a burst before the next burst, reads both beats of every line,
       and sends a map read and a line read for every poisoned hit. With
       other reads in flight the hit bound is then missed by up to hundreds of
       cycles: one-beat hits from beat 1 back to back, 598 of 600 over; an
       interleaving DRAM, hundreds over; shapes at a tenth of the port, 59 of
       600 over, worst 13; eight poisoned hits in flight, 140 of 400 over.
       The same reads left a reused burst slot marked ready by a late beat of
       its last line, which returned another line's data.
     - high
     - The DRAM port reads only the beats the host wants, and a line is done
       when they are in. A read burst's first line skips busy lines and goes
       ahead of the remaining lines of older bursts, which are reserved.
       First beats wait at most one cycle on R behind other bursts. A split
       line's beat-0 read waits behind host line reads. Read hits use a cache
       of eight frames' poison maps. A beat acts on a burst slot only while
       its burst holds the line.
     - ``top_hit_load_whole``, ``top_hit_load_interleave``,
       ``top_hit_load_shapes``, ``top_stale_slot`` (four seeds),
       ``top_poison_hit_concurrent`` (``make test``)
