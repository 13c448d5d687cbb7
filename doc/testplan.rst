Top-level test plan
===================

The top-level testbench drives ``iol_top`` through its ports only. It is a
C++ harness around the Verilated model, and its models and expected values are
written from the interface specification, never from the RTL. The harness
toggles the clock itself and evaluates the model once per edge, so the same
sources also build with any simulator that takes Verilator's options and C++
harnesses.

Testbench
---------

Every port of the top level is connected to a model. The models sample the
settled outputs before each rising edge, take the handshakes of that cycle and
then drive their inputs for the next cycle.

================== =====================================================================
Model              Behavior
================== =====================================================================
Host master        AXI4 master with a configurable set of IDs (the ID width is 8 bits),
                   INCR and WRAP bursts, partial and empty strobes, up to 64 reads and
                   64 writes outstanding, random gaps on AR, AW and W, random
                   backpressure on R and B, optional W data ahead of its AW, and
                   illegal bursts for the error tests
DRAM slave         Sparse memory whose unwritten beats hold seeded random data, fixed
                   round trip (40 cycles unless set), random backpressure on every
                   channel, out-of-order return across read IDs, writes completed in
                   order. It checks the bridge's bursts (INCR, 32-byte beats, at most
                   16 beats, no 4 KiB crossing, writes on ID 0) and reports every
                   written beat to the snoopers.
NAND channels      One model per channel with a queue per die, cache read and cache
                   program, suspend and resume, status, host-class packets first at
                   packet boundaries, and fault injection. It computes CRC-32C on
                   every programmed frame and flags a mismatch.
APB master         Setup and access phases, PREADY sampled in the access phase
Reference model    Flat host memory with the persistence rule, described below
Shadow mapping     L2P rebuilt from the journal entries written to DRAM
================== =====================================================================

The NAND timings are harness parameters. Most tests run the fast set, and the
tests that measure a bound run the CI set, which is the set in the interface
specification.

======= ========= ====== ====== ====== =========
Set     tR        tPROG  tBERS  tSUS   MIN_RUN
======= ========= ====== ====== ====== =========
fast    200       1,200  4,000  40     300
CI      2,000     12,000 40,000 400    3,000
======= ========= ====== ====== ====== =========

After recovery every test writes MIN_RUN to the value of its set, because the
minimum resumed run is a register and the harness checks that a resumed
program or erase runs at least that long before it is suspended again.

Reference model
~~~~~~~~~~~~~~~

The reference model keeps every 64-byte line as a set of candidate values.
Normally the set has one member. A write takes effect at its ordering point,
the AW handshake, and a read captures the candidates of its lines at its AR
handshake. A write accepted in the same cycle as a read of the same line adds
the line's previous value to the read's candidates, and both beats of that
line must then come from one candidate.

Each line also keeps the values it had since the last completed persistence
flush. When ``flush_req`` rises, the model notes for each line the newest value
that only acknowledged writes produced, and when ``flush_ack`` rises it drops
the older values. A reset without a completed drain turns each line's
candidates into every value it had since then. A reset after a completed drain
keeps the value of the latest acknowledged write and allows old or new for
lines of writes that were accepted but not acknowledged. The first read after a
reset narrows the candidates to those that match, so later reads must agree.

Error responses follow the precedence table of the specification. A beat may
read as SLVERR only where the harness made the frame's NAND copy uncorrectable
at every level. A partial write to such a beat may answer SLVERR, and the
unwritten bytes of such a beat are undefined. A full-beat write clears this.

Checks
~~~~~~

The harness fails a test on the first broken check and prints ``FAIL name:
reason``, or ``PASS name`` when every check held. The checks are:

- every R beat (data and response) and every B against the reference model,
- response order per ID, RLAST placement and responses for unknown IDs,
- valid outputs that change before their handshake on the host, DRAM and NAND
  ports,
- every valid output and every ready toward DRAM and NAND low while ``rst_n``
  is low, and no host transfer accepted from the fourth cycle after
  ``power_fail`` rises,
- APB wait states once the host port is open,
- the DRAM burst rules and the NAND command and program stream rules,
- program order and program-once per block, reported as an invariant failure
  and failing the program,
- CRC-32C of every programmed frame,
- each mapped LFN has exactly one home, which holds a data frame of that LFN,
  and no two LFNs share a home,
- every block's valid count read through BLOCK_SELECT and BLOCK_INFO equals
  the number of shadow entries that point into it, at idle points,
- no journal entry gives an LFN an older sequence number than its previous
  one,
- a cycle watchdog: a host request that sees no progress for 100,000 cycles
  (600,000 with the CI timings) fails the test,
- any assertion of the bound checkers.

The mapping checks hold only while the shadow mapping is complete, so a test
stops them after its first reset in mid-run and says so in its log.

Running the tests
-----------------

You build the harness with ``make -f dv/top/top.mk top-build`` and run one
test with ``make -f dv/top/top.mk top-run TOP_TEST=name TOP_SEED=n``. The
binary takes ``+test=name``, ``+seed=n``, ``+timing=ci``, ``+dram_latency=n``,
``+watchdog=n`` and ``+list``. The file list ``dv/top/iol_top.f`` builds the
same harness through the test runner. ``make -f dv/top/top.mk top-selftest``
checks the models against each other without the design.

Two options exist only to look past a known failure while a unit is missing:
``+warn_reset_outputs`` reports outputs that are high in reset as warnings, and
``+open_by_quiet`` goes on once the NAND is quiet instead of waiting for the
host port open bit. A run with either option is never a pass of the plan.

Tests
-----

Host semantics
~~~~~~~~~~~~~~

================== ================================================ ===================================== ==========================================
Test               Checks                                           Specification section                 Cover points
================== ================================================ ===================================== ==========================================
smoke              ID and VERSION, host port opens, a few lines     Registers, Host port                  port open after reset
                   written and read back
regs               reset value of every register, PSLVERR on        Registers                             every offset, byte strobes, RO write
                   undefined addresses, reserved histogram block,
                   byte strobes, read-only writes, interrupt
hits               repeated reads and writes of resident frames     Outstanding requests and ordering     hit, hit after partial write
misses             unwritten frames read zero, first and last LFN   Persistence                           unmapped fill
partial            random strobes, empty strobes, repeated partial  Responses, Where requests meet        byte-mask line, fill over byte mask
                   writes to absent and present lines
cross_frame        INCR up to 256 beats across frames, WRAP 2 to    Bursts                                frame crossing, wrap boundary
                   16 beats
same_line          eight IDs on a few lines, early W data           Outstanding requests and ordering     same-cycle AR and AW on one line
order_bp           per-ID order with 50 % R and B backpressure and  Outstanding requests and ordering     64 reads outstanding, full write table
                   DRAM backpressure on every channel
errors             DECERR, SLVERR for size and FIXED, precedence,   Responses, Error log and interrupt    each row of the precedence table
                   nothing written, empty strobes, error log
reset_traffic      three resets in mid-traffic, one after a flush,  Reset                                 access in the first cycle after reset
                   an AR and an AW waiting from the first cycle
eviction           2,304 frames written over 1,024 ways, all read   DRAM layout, Persistence              clean and dirty eviction, hole fill
                   back, mapping invariants
random_long        6,000 mixed requests on 1,500 frames with        Host port                             mixed burst lengths
                   backpressure, invariants at the end
================== ================================================ ===================================== ==========================================

Performance
~~~~~~~~~~~

=============== ============================================================ ============================ =========================
Test            Checks                                                       Specification section        Target
=============== ============================================================ ============================ =========================
hit_latency     AR handshake to first R valid, less the DRAM read's own      Latency and bandwidth        at most 8 cycles
                AR-to-R time, for 400 single hits; prints worst, mean and
                a histogram
hit_bandwidth   random 64-byte hits with 64 reads outstanding over 6,000     Latency and bandwidth        at least 90 % of 32 bytes
                reads                                                                                     per cycle
miss_bound      every read against tR x (1 + q) + tSUS + MIN_RUN + 1,500     Latency and bandwidth        bound on every read
                under a write load that keeps GC busy, CI timings
=============== ============================================================ ============================ =========================

In ``miss_bound`` the harness takes ``q`` as the largest number of host-class
NAND reads queued on one die while the read was in flight, less one. This is
never smaller than the count the specification means, so the check can only
be lenient.

Media faults
~~~~~~~~~~~~

================== ========================================================== =================== ===================================
Test               Checks                                                     Specification       Cover points
                                                                              section
================== ========================================================== =================== ===================================
media_retry        frames uncorrectable below levels 1 to 3 read back         Faults              retry to level 3, error log code 2
                   correctly after eviction
media_poison       never-correct frames poison only their beats, partial      Faults, Responses   SLVERR read, SLVERR write, poison
                   writes to them answer SLVERR, full beats clear poison                          cleared
program_fail       one program failure on every third die, data intact,       Faults              reprogram elsewhere
                   invariants
erase_fail         one factory bad block and one erase failure per die,       Faults              bad block found by erase, state 5
                   data intact, failed blocks shown as bad
================== ========================================================== =================== ===================================

Persistence and power
~~~~~~~~~~~~~~~~~~~~~

================== ========================================================== =================== ===============================
Test               Checks                                                     Specification       Cover points
                                                                              section
================== ========================================================== =================== ===============================
flush              flushed data survives a reset, later writes old or new     Persistence flush   flush under traffic
power_fail         drain within its bound with D 4,096, every acknowledged    Power failure       drain with random dirty state
                   write after recovery
drain_256          drain bound at D 256 with full frames, CI timings          Power failure,      smallest D
                                                                              Dirty budgets
drain_4096         drain bound at D 4,096 with the line budget at Lmax(D)     Power failure,      largest D
                                                                              Dirty budgets
drain_mixed        drain bound at D 1,024 with a quarter full frames          Power failure,      mixed frames
                                                                              Dirty budgets
recovery           three power cycles, one after a flush                      Power failure,      repeated recovery
                                                                              Reset
================== ========================================================== =================== ===============================

Collection
~~~~~~~~~~

=========== ================================================================== =================== ==========================
Test        Checks                                                             Specification       Cover points
                                                                               section
=========== ================================================================== =================== ==========================
gc          GC_LOW 29 and GC_HIGH 30, so that GC runs from the start while     Registers, Faults   GC erase, relocation
            15,000 requests overwrite 3,000 frames, data read back,
            invariants, erases beyond one per block
=========== ================================================================== =================== ==========================

Design-review cases
-------------------

Each case of the design review has a test that drives it at the ports where
that is possible.

====== ========================== ================================================================
Case   Test                       How the test drives it
====== ========================== ================================================================
DR-1   dr1_fill_race              A read miss starts the fill of a frame held only in NAND, and
                                  full-line writes to other lines of that frame follow at once.
                                  The writes must win.
DR-2   dr2_partial_flush          Partial writes to lines of frames held only in NAND, then a
                                  flush and a reset. The partial bytes must survive.
DR-3   gc, dr1_fill_race          GC runs while host misses replace ways, and every relocated
                                  frame is read back. No test can force the exact interleaving
                                  from the ports.
DR-4   gc, miss_bound             Reads of cold frames while GC moves and erases blocks.
DR-5   miss_bound                 Host reads behind background reads on the same die, CI timings.
DR-6   dr6_image_replay           A power cycle, a rewrite of the same frames and their cleaning,
                                  then a drain with nothing dirty and a further reset. The
                                  rewritten data must survive both.
DR-7   dr7_partial_uncorr         A partial write to a line of a frame whose NAND copy is
                                  uncorrectable at every level. The written bytes must read back.
DR-8   gc                         Free pool near the GC reserve with a small dirty budget. The
                                  watchdog catches a stall.
DR-9   drain_256, drain_4096,     Drain time at D 256, 1,024 and 4,096 with full and mixed frames.
       drain_mixed
DR-10  dr10_read_around           64 reads to distinct cold frames at once, each against the miss
                                  bound, CI timings.
DR-11  dr11_hit_fairness          Single hits timed while background writes keep cleaning busy.
DR-12  dr12_same_line_ids         Two IDs read one cached line a cycle apart. The second must not
                                  wait for the first.
R2-1   r2_1_partial_clean         Partial writes to invalid lines of frames that a flush is
                                  cleaning, a second flush and a reset. The partial bytes must
                                  stay dirty and reach NAND with the second flush.
R2-2   r2_2_merge_cas             Writes during GC merges of partly dirty frames, then a flush and
                                  a reset. A failed compare-and-swap must not lose dirty lines.
R2-3   r2_3_no_stale_copy         Power failure while GC relocates, then two resets. Recovery must
                                  not bring back a stale GC copy.
R2-4   r2_4_drain_uneven          D 4,096 with the line budget at Lmax(D), sparse frames written
                                  first and full frames after them, CI timings.
R2-5   r2_5_sequence              Six flush rounds over the same frames with GC off. Each new
                                  journal entry of a frame must carry a larger sequence number.
R2-6   r2_6_gc_durable            A flush, then overwrites while GC runs, and a reset in
                                  mid-traffic. Flushed data must survive.
====== ========================== ================================================================

Status
------

The table gives the result of each top-level test on seed 1 in ``make test``.
A test that fails stays in the list and is tracked in ``dv/known_issues.list``
until it passes.

=========================== ==========================================================================
Test                        Result
=========================== ==========================================================================
smoke, regs, hits, misses,  pass
partial, cross_frame,
same_line, order_bp,
errors, eviction,
random_long, media_retry,
media_poison, program_fail,
erase_fail, dr1_fill_race,
dr7_partial_uncorr,
dr12_same_line_ids,
r2_5_sequence
hit_latency                 passes: 8 cycles beyond the DRAM latency, worst and mean over 400 hits
hit_bandwidth               passes: 96.4 % of the port
miss_bound,                 fail: 9,632 and 9,388 cycles against the bound of 8,900
dr10_read_around
dr11_hit_fairness           fails: a hit waits behind full-frame write bursts, 17,643 cycles at worst
reset_traffic, flush,       fail: recovery is not built, and a reset formats the mapping
dr2_partial_flush,
r2_1_partial_clean,
r2_2_merge_cas,
r2_6_gc_durable
power_fail, drain tests,    fail: the power-loss unit is not built, and ``drain_done`` never rises
recovery, dr6_image_replay,
r2_3_no_stale_copy,
r2_4_drain_uneven
gc                          fails: the garbage collector is not built, so no block is reclaimed
=========================== ==========================================================================
