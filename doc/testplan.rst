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
                   round trip (40 cycles unless set) or one drawn per read from a
                   range, random backpressure on every channel, out-of-order return
                   across read IDs, writes completed in order, and SLVERR or DECERR
                   on bursts that a test chooses. It checks the bridge's bursts (INCR, 32-byte beats, at most
                   16 beats, no 4 KiB crossing, writes on ID 0) and reports every
                   written beat to the snoopers.
NAND channels      One model per channel with a queue per die, cache read and cache
                   program, suspend and resume, status, host-class packets first at
                   packet boundaries, and fault injection (reads by frame and level,
                   programs by die, page or page type, erases). It computes CRC-32C on
                   every programmed frame and flags a mismatch. A test can hold every
                   read stream before the first packet of its next read and watch the
                   commands, packets and programs.
APB master         Setup and access phases, PREADY sampled in the access phase. A
                   transfer's setup phase can be sampled at the first rising edge
                   of ``clk`` after ``rst_n`` rises, and the harness counts its
                   wait states.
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

Each line also keeps the values it had since the last persistence point, which
is a completed flush or a completed drain. Every write keeps the bytes it wrote
in each line. When ``flush_req`` rises, the model replays each line from its
value before the first write that was not yet acknowledged: acknowledged writes
apply, and each unacknowledged write applies to the whole line or not at all.
When ``flush_ack`` rises, these replayed values replace the older ones. A reset
without a completed drain turns each line's candidates into every value it had
since the last persistence point. A reset after a completed drain replays every
line in the same way at the reset and makes the result the new persistence
point. The first read after a reset narrows the candidates to those that match,
so later reads must agree, and while nothing has written the line since, the
read narrows the persistence point too. A line with more than 256 replayed
values keeps every value instead, and the run counts it.

The NAND model treats a program or erase that is running or suspended when
``rst_n`` falls as cut. A cut program leaves its page pair programmed and
unreadable, and a cut erase leaves the whole block programmed and unreadable
until its next erase.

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
- ``flush_ack`` rising only while ``flush_req`` is high and falling only after
  it fell, and ``drain_done`` staying high until reset,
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
  (600,000 with the CI timings) while the host port is open fails the test,
- any assertion of the bound checkers.

The mapping checks hold only while the shadow mapping is complete, so a test
stops them after its first reset in mid-run and says so in its log.

Every reset prints the recovery time, counted from the cycle in which ``rst_n``
rises to the first APB read that completes with STATUS bit 0 set. The harness
reads STATUS every 11 cycles or so, so the printed time can exceed the
recovery's own by up to 12 cycles. The specification sets no bound on recovery, so the harness
allows 2,000,000 cycles at the fast timings and 12,000,000 at the CI ones
before it fails the test. Tests that reset in mid-run present one AR and one AW from the
first cycle after ``rst_n`` rises, and the reference model checks both against
the recovered state.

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
                   undefined addresses, unlisted histogram
                   addresses, byte strobes, read-only writes, irq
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
reset_traffic      resets in mid-traffic, one after a flush, an AR  Reset                                 access in the first cycle after reset
                   and an AW waiting from the first cycle (two
                   rounds in CI, three in ``reset_traffic_full``)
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
miss_gc         2,000 read misses (20,000 with ``+full``) to 4,096 cold      Latency and bandwidth        bound on every read
                frames, two reads to each random 4 KiB write to 3,000
                frames, GC_LOW 29 and GC_HIGH 30 so that GC stays busy,
                each read against the bound with ``q`` counted on its own
                die, CI timings
write_amp       sequential fill, then random 4 KiB rewrites; data frames     Counters                     reported only
                programmed at the NAND ports over frames written, and
                GC_FRAMES + HOST_FRAMES against the port count
program_rate    512 whole dirty frames flushed with DRAM otherwise idle;     NAND channel contract        1,144 cycles from the first
                command to first data beat and first to last beat of every                                to the last beat
                page pair
=============== ============================================================ ============================ =========================

The read-miss bound counts as ``q`` the reads that the specification puts
ahead of a miss: the host-class NAND reads of the miss's die that the bridge
held or had sent when the miss's AR was accepted, and that had not completed
by then. The harness watches the host port and the NAND command and
completion queues. A host-class read command is held from the AR of the
oldest host read, still open when the command is accepted, whose frames
include one of the LFNs that the NAND model stores in the requested frames. A
command that no open host read explains, such as a fill for a partial write or
a read of a stale home, is held from its own acceptance, and the run prints
how many there were. The die of a host read is the die of the first
host-class read of one of its frames that was busy while it was open, and
those reads are its own, not reads ahead. A host read with no such NAND read is
a hit and is held to ``q`` 0. Reads in flight at a reset are taken as
completed there. Every read is judged once the traffic has ended, because a
read held ahead of a miss can reach the NAND port after the miss has finished.
``miss_bound``, ``miss_gc``, ``dr10_read_around`` and ``dr20_lookup_burst``
use this count, and each prints its reads by ``q``. The short run of
``miss_gc`` is in the long list, and its acceptance run is ``make test-long
TESTS=top_miss_gc_full``, which adds ``+full``.

``write_amp`` keeps FRAME_HIGH at 64 and takes its readings once the dirty
frames are down to it, so up to 64 frames of either phase can be counted in
the other. It fails when GC_FRAMES did not move during the rewrites, because
the counters must be compared while collection runs. Its shorter rows raise
GC_LOW and GC_HIGH (``+gc_low``, ``+gc_high``) to start collection after a few
blocks per die, and their figure is not the write amplification at the fill
of the requirements. Because blocks that never held data keep the
free pool at GC_HIGH until they are used up, collection starts only once
about ``blocks - GC_LOW`` blocks of a die have been written. GC_HIGH must stay
below what collection can reach, which is the blocks of a die less the drain
reserve, the open host and GC blocks and the blocks of the filled span, or
collection never ends and the bridge never goes quiet. ``top_write_amp``
fills 4,000 frames and rewrites 16,000 with GC_LOW and GC_HIGH at 27 of 32
blocks, and ``top_write_amp_small`` fills 800 frames and rewrites 2,000 with
both at 11 of 16 blocks. The acceptance run (``make test-long
TESTS=top_write_amp_full``) fills 90 % of ``LOGICAL_FRAMES`` (103,808 frames),
which with the 12 % spare area of the test geometry is the fill of the
requirements, and rewrites as many frames at random with GC at its reset
thresholds. The requirements give no target, so the figure is reported only.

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

Wear leveling
~~~~~~~~~~~~~

The wear tests need hot blocks that cycle many times, which the shared test
geometry cannot do in minutes. They run on a geometry of their own: 8 dies on
4 channels, 16 blocks of 8 pages (64 frames a block), 64 sets and
``LOGICAL_FRAMES`` of 4,352, at the fast NAND timings. The test row gives the
geometry to the design as parameters and to the models as plusargs (``+dies``,
``+blocks``, ``+pages`` and ``+logical_frames``), and the test compares GEOMETRY
and LOGICAL_FRAMES with the models before any traffic. Four dies do not
elaborate, so the geometry has eight.

Every logical frame past the hot range (LFN 256 to 4,351, about nine blocks of
each die) is written once as a whole frame. The test then rewrites the hot
range (LFN 0 to 255) in order, pass after pass, with WEAR_DELTA 2, GC_RESERVE
2, GC_LOW 3, GC_HIGH 5 and FRAME_HIGH 16. The NAND model counts the erases of
every block since the last reset on its own. After every erase the harness
takes the spread of each die: the count of its most-erased good block less the
count of its least-erased good block that holds programmed pages. Erased blocks
that sit unused, such as the drain reserve, are left out of the low end,
because the rule compares free blocks only with closed data blocks.

With leveling on, the test checks the rule at rest. Once the bridge is quiet,
the highest erase count of a free block of each die is at most WEAR_DELTA above
the lowest count of a closed block, with the states read from BLOCK_INFO and
the counts taken from the NAND model. During the traffic the spread can stay
above WEAR_DELTA + 1 for as long as the forced moves take, because every cold
block at the lowest count must move before that count rises. The peak is printed against WEAR_DELTA + 2 and is not a pass
criterion.

================ =========================================================== ======================
Test             Checks                                                      Specification section
================ =========================================================== ======================
wear_level       CTRL 5: at least one cold block is erased again, and in the Static wear leveling,
                 full run the rule holds at rest. At rest after the fill and Registers
                 at the end, the erase count of BLOCK_INFO equals the NAND
                 model's for every block. Every byte of every logical frame
                 reads back, and the mapping invariants hold.
wear_level_off   CTRL 1, the same traffic: no cold block is erased, every    Static wear leveling,
                 die passes WEAR_DELTA, and in the full run the worst die    Registers
                 passes WEAR_DELTA + 2, so the traffic shows the leveling.
                 BLOCK_INFO, data and invariants as above.
recovery_time    90 % of ``LOGICAL_FRAMES`` written one line each, a flush   Counters, Reset
                 and a reset without power failure. RECOVERY_STATUS reads
                 2, RECOVERY_CYCLES agrees within 16 cycles with the cycles
                 in which polls read RECOVERY_STATUS 1, and every written
                 line reads back (and every 64th frame whole). Prints
                 RECOVERY_CYCLES and the cycles from reset release to the
                 open port. The specification sets no bound.
================ =========================================================== ======================

In CI both wear tests run 56 passes, and wear_level turns CTRL bit 2 off once
the traffic ends. Leveling every cold block at rest took over two million
cycles while collection paced the forced moves at one group per 4,096 cycles,
and it has not been measured since the gap was removed.
The full runs (``make test-long TESTS="top_wear_level_full
top_wear_level_off_full"``) take their passes from the slowest case, in which
the free pool hands out the other blocks of a die in turn. Each of them must
then be erased WEAR_DELTA + 3 times, which gives 100 passes. The full
wear_level keeps leveling on until the bridge is quiet, and the full
wear_level_off stops once every die has passed the bound. recovery_time runs
only in the long list (``make test-long TESTS=top_recovery_time``).

Persistence and power
~~~~~~~~~~~~~~~~~~~~~

Every test that checks the drain bound sets FRAME_BUDGET to its ``D`` and
LINE_BUDGET to ``Lmax(D)`` at the NAND timings in use, and writes both again
after each recovery. The drain tests also set FRAME_HIGH and LINE_HIGH to the
budgets, so that no background cleaning lowers the dirty state before
``power_fail`` rises, and they fail if DIRTY_FRAMES or DIRTY_LINES is below
three quarters of the planned state. Drain tests with ``D`` above 256 run a
build with 512 sets (8,192 cache frames), because the 1,024 frames of the
usual build cannot hold the budget. A drain that starts before the budgets are
written again after a reset is held to the bound of the reset value, ``D``
4,096.

====================== ========================================================== =================== ===============================
Test                   Checks                                                     Specification       Cover points
                                                                                  section
====================== ========================================================== =================== ===============================
flush                  flushed data survives a reset, later writes old or new     Persistence flush   flush under traffic
power_fail             drain within its bound with D 4,096, every acknowledged    Power failure       drain with random dirty state
                       write after recovery
power_cut_random       four power cuts at random cycles in mixed traffic, one     Power failure,      cut with requests in flight
                       after a flush in mid-traffic, every frame read back after  Reset
                       each recovery, recovery time printed
power_fail_in_recovery power_fail and reset at random cycles inside a recovery,   Power failure,      drain during recovery,
                       every frame read back after the recovery that follows      Reset               reset during recovery
power_fail_after_reset power_fail 0 to 40 cycles after ``rst_n`` rises, after a   Power failure,      power failure at reset release
                       flush and a plain reset or after a drain                   Reset
power_suspended\_      power fails while a program is suspended and a background  Power failure,      suspended program at drain
relocation             read is in flight after GC has reclaimed a block           NAND channel
                                                                                  contract
power_reserve_budget   every block erased, then GC off, GC_LOW at GC_RESERVE,     Power failure,      drain at the GC reserve
                       GC_HIGH one above, and one line of each logical frame in   Dirty budgets
                       turn, each written once, until the free pool is at the
                       reserve and writes stall with the dirty budget full,
                       then the power fails and every written line is read back
dr21_redirty_cleaning  four rounds: eight lines of 192 frames dirtied with        Power failure,      redirty of a frame whose page
                       cleaning held off, then FRAME_HIGH 8, a write to each      Where requests      pair is programming at power
                       frame whose page pair reaches the NAND port and to         meet, Faults        failure, kept page pair that
                       others at random, and power_fail once three such writes                        fails during the drain
                       are acknowledged while their pairs program. In odd rounds
                       the data page pairs queued or started during the drain
                       fail. Every frame is read back after each recovery
dr22_drain_gc_busy     with GC off, one line of each frame of a block row and an  Power failure,      drain with every die
                       eighth and a flush, then writes of new frames with         Dirty budgets,      programming and GC moving
                       FRAME_HIGH at ``D`` / 8 until twelve of 16 dies are        Garbage collection  frames
                       programming (``+loaded``), then GC on with GC_LOW and
                       GC_HIGH at the blocks of a die, until the collector has
                       read or moved frames since GC was turned on and within
                       two tPROG, the dirty frames reach three quarters of
                       ``D`` and every die has a program in its array. The
                       drain must meet its bound at ``D`` 256 or 4,096
                       (``+budget``), and frames are read back
block_table_reset      one program failure on die 1, then overwrites with GC      Static wear         erase counts and a retired
                       until die 1 has opened 8 blocks. BLOCK_INFO of every       leveling, Faults,   block across a reset
                       block is read at rest before and after a reset that        Reset
                       follows a flush, and after 8 more blocks are opened
drain_256,             drain bound at D 256, 1,024, 2,048 and 4,096 with full     Power failure,      every D, full frames
drain_1024,            frames up to the line budget and one line in each other    Dirty budgets
drain_2048,            frame, CI timings
drain_4096
drain_sparse_256 to    the same with three lines in every frame                   Power failure,      sparse frames
drain_sparse_4096                                                                 Dirty budgets
drain_uneven_256 to    one-line frames written first, at least a quarter of D,    Power failure,      sparse frames ahead of full ones
drain_uneven_2048,     and full frames after them up to the line budget           Dirty budgets
r2_4_drain_uneven
drain_mixed            drain bound at D 1,024 with a quarter full frames          Power failure,      mixed frames
                                                                                  Dirty budgets
drain_image_fail       D 384 of whole frames with tPROG 60,000, and the first     Power failure,      image program failure
                       image page pair of die 0 fails. No program may reach its   Faults
                       block after the failure, the drain must meet its bound,
                       RECOVERY_STATUS must be 4, and every other frame is read
                       back
recovery               three power cycles, one after a flush                      Power failure,      repeated recovery
                                                                                  Reset
accept_power           acceptance of memory semantics: a sequential fill to       Persistence,        fill, cuts, full read-back
                       90 % of the range, every byte read back, then mixed        Power failure
                       random and sequential traffic with a power cut at a
                       random cycle and every byte read back after each
                       recovery
====================== ========================================================== =================== ===============================

``block_table_reset`` expects every good block to show the erase count that
the NAND model counted since it was blank, before and after the reset, and no
count to fall across the reset. The block whose program failed must be in
state 4 or 5 each time, and no program command may name it after its failed
program. The block table copies that the flush writes to NAND carry the
counts and the retired block across the reset.

Collection takes one victim per die on at most four dies at once, so
``dr22_drain_gc_busy`` cannot have it on every die, and host cleaning must keep
the other dies programming. The page writer gives the host stream at most 12
of its 16 page-pair descriptors (Iolite-FTL microarchitecture, section
"Evictor and page writer"), so on 16 dies host cleaning alone programs at most
12 dies at once, and the collector must hold the other four arrays at the same
moment. In the runs of this version host cleaning had only one or two page
pairs in flight over all dies while the collector had a victim, also with
CTRL bit 0 clear, and the collector itself started only a few page pairs per
100,000 cycles (see the known issues). The test therefore loads the arrays
with host cleaning first, with GC off and FRAME_HIGH at an eighth of ``D``,
turns GC on, and cuts power in the first cycle in which the collector has
read a source since then, the dirty frames are at three quarters of ``D`` and
every die still has a program in its array. The programs that host cleaning
started before the collector's first reads are then still running. At
``power_fail`` it prints the dies programming, the programs outstanding on
each die and the dies that the collector read in the last two tPROG.

The page writer sent one page pair every 3,500 cycles or so in the runs of
this version, so at a tPROG of 12,000 only a few arrays were busy at a time.
Once the blocks are closed, the ``dr22_drain_gc_busy`` rows therefore set tPROG
alone to a longer value (``+t_program``), set LINE_BUDGET to ``Lmax(D)`` of
that tPROG and hold the drain to the bound at that tPROG. The budgets written
again when the host port opens after the drain use the same tPROG, because a
line budget below the dirty lines of the reloaded image holds host writes to
clean lines until cleaning at the long tPROG brings the count under it. The rows ending in
``_full`` of ``make test-long`` run every NAND timing at the CI set.
``dr22_drain_gc_busy_256_dies8`` in CI runs the case on 8 dies of 16 blocks of
8 pages with tPROG 40,000, where host cleaning alone can program every die.
Its frames carry eight dirty lines each (``+frame_lines=8``), so the image of
``D`` 256 fills 37 image frames, about five page pairs, and fits the bound on
8 dies, which could not program 256 whole frames within it. In ``make test
TESTS=top_dr22_drain_gc_busy_256_dies8`` the power failed 53,165 cycles after
GC was turned on, 537 cycles after a background read of the collector, with a
program in every array, and the drain took 67,006 cycles against the bound of
165,000. The rows on 16 dies (the test geometry, and 16 dies of 16 blocks of
8 pages for ``dr22_drain_gc_busy_256_small``) use tPROG 60,000 and do not
reach the case (see the known issues).

Every power test of ``make test-long`` has a shorter version in CI, so that
every power-failure case runs in CI. The rows ending in
``_small``, ``_short``, ``_once`` and ``_dies8`` run on 8 dies of 16 blocks of
8 pages (``LOGICAL_FRAMES`` 4,352), where GC, the reserve and recovery come
within minutes. The drain rows ending in ``_fast``, and
``drain_sparse_4096_short``, run at the fast timings on the 512-set build.
The log of each row shows that its case was reached, unless the known issues
say that the row stops before it.

========================== ================================== ==========================================
Test of ``make test-long`` CI row                             Reduced to, and shown in the log
========================== ================================== ==========================================
power_suspended_relocation power_suspended_relocation_short   300 frames, GC_LOW 14 and GC_HIGH 15, half
                                                              the reads sweeping the 1,024 displaced
                                                              frames so that they reach NAND; the
                                                              programs suspended, background reads in
                                                              flight and blocks reclaimed at
                                                              ``power_fail``
accept_power               accept_power_short                 90 % of 256 frames; drain cycles against
                                                              the bound at each of two cuts
r2_3_no_stale_copy         r2_3_no_stale_copy_small           2,000 operations, GC_LOW 14 and GC_HIGH
                                                              15, 128 whole frames read back; GC_BLOCKS
                                                              and GC_FRAMES at ``power_fail``, which
                                                              must show a relocated frame, drain
                                                              cycles against the bound
dr15_image_vs_merge        dr15_image_vs_merge_small          480 frames, 64 whole frames read back;
                                                              frames relocated by GC while F was
                                                              partly dirty
dr13_journal_gate          dr13_journal_gate_small            300 frames, 32 whole frames read back;
                                                              reclaimed erases
drain_sparse_4096          drain_sparse_4096_short            fast timings, 64 whole frames read back;
                                                              dirty frames and lines, drain cycles
                                                              against the bound
drain_uneven_1024          drain_uneven_1024_fast             fast timings; as above
drain_uneven_2048          drain_uneven_2048_fast             fast timings, 64 whole frames read back;
                                                              as above
power_reserve_budget       power_reserve_budget_small         GC_RESERVE 13 (``+fill_blocks=2``); dirty
                                                              frames and free blocks when the writes
                                                              stall
power_fail_in_recovery     power_fail_in_recovery_once        one round, the power failure inside a
                                                              recovery
dr22_drain_gc_busy         dr22_drain_gc_busy_256_dies8       8 dies, tPROG 40,000, eight lines a frame;
                                                              dies programming and collector reads at
                                                              ``power_fail``
========================== ================================== ==========================================

``power_fail_in_recovery_small`` runs two rounds (``+rounds=2``), one power
failure and one reset inside a recovery. ``power_fail_in_recovery_once`` runs
only the first, the power failure inside a recovery, which reaches the cover
point ``iol_power_chk.c_stop_before_open``. The coverage step merges only the
tests that pass, and the second round fails the drain bound on this design
(see the known issues).

``r2_3_no_stale_copy_small_seed4`` in ``make test-long`` runs 3,000
operations at GC_LOW 13 and GC_HIGH 14 with the traffic of ``+seed=4`` and
reads back every frame. The power then fails while a victim of the
collector has fewer than eight jobs ready, some of whose frames pin or clean a
dirty way. The collector checker's ``a_jobs_leave_after_stop`` requires such
jobs to reach the page writer within 16,384 cycles of ``pwr_stop``.

``power_reserve_budget`` first raises GC_HIGH to the blocks of a die and waits
until every block is erased, because a block that never held data is erased
whenever its die falls below GC_HIGH and would refill the pool. It then sets
GC_RESERVE so that the blocks above it hold ``+fill_blocks`` blocks of each die
(4 by default, and never more than half the logical frames), and writes one
line of each logical frame in turn. Every frame is written once, so no block
loses valid data and none is freed without GC. Random frames, as an earlier
version wrote, reach the reserve only after more than 100,000 writes on the
test geometry. The row of ``make test-long`` runs the test geometry with
``+fill_blocks=3``, a reserve of 28 blocks and 12,288 frames above it. At the
default of 4 blocks the recovery after the drain scans some 2,050 page pairs
and needs more than the 2,000,000 cycles that the testbench waits for the host
port. The CI row runs 8 dies of 16 blocks of 8 pages with ``+fill_blocks=2``,
a reserve of 13 blocks.

In CI, ``accept_power_short`` fills 90 % of a 384-frame range (``+span``) and
cuts power twice, which does not meet the acceptance fill. Without ``+span``
the short run fills 90 % of a 1,024-frame range. The acceptance run fills 90 %
of ``LOGICAL_FRAMES`` (103,808 frames) and cuts power four times when you add
``+full``, and it runs outside CI in ``make test-long``.

Journal and checkpoints
~~~~~~~~~~~~~~~~~~~~~~~

The journal writer, the checkpoints and recovery from them are not built in
this version, so these tests run only in ``make test-long`` and stand in the
known issues, and the specification sections they name are not yet in the
interface document. They check recovery from the checkpoints, the journal and
the scan of open blocks, with the data checked by the reference model and its persistence
rule. After every recovery the test reads RECOVERY_STATUS and RECOVERY_CYCLES
and prints them with the cycles from reset release to the open port. It fails
unless RECOVERY_STATUS is 2 (3 after the first reset of a blank NAND) and
RECOVERY_CYCLES lies between 1 and that time. Each test also has a cycle limit
of its own (``+max_cycles``) on top of the host watchdog.

The shadow mapping stops at the first reset, so these tests check the mapping
invariants from the tables in DRAM instead. The check runs after a read-back,
once the host is idle and 5,000 more cycles have passed. Every mapped L2P entry
must point at a data frame of its LFN that no other entry names, the sequence
table entry must equal the sequence number in that frame's spare beats, and the
valid count of every block read through BLOCK_INFO must equal the number of L2P
entries that point into it. While GC_FRAMES or HOST_FRAMES changes during the
pass, the counts can lag the tables, so a pass with faults is repeated up to
four times, 20,000 cycles apart.

The harness also reads the system pages in the NAND model. A good block-table
frame of the last die marks its sweep complete, and its line mask field gives
the journal position at the start of the sweep. When a sweep ``k`` has
completed since the last reset, a closed block that holds only system frames,
whose segment and block-table frames are from sweep ``k - 2`` or older and
whose journal frames end at or before that position, must be erased within
4 x tBERS + 40,000 cycles. The newest complete sweep must also have one
block-table frame per die in NAND, and no erase count in them may exceed the
erases that the NAND model counted for the block by more than one, because the
model does not count an erase cut by reset.

========================= =========================================================== =================== ===============================
Test                      Checks                                                      Specification       Cover points
                                                                                      section
========================= =========================================================== =================== ===============================
flush_durable,            a round over 1,000 frames (two seeds): mixed traffic, a     Persistence flush,  flush under traffic, reset
flush_durable_seed2       flush while the host keeps writing, more traffic and a      Reset               after a flush in mid-traffic
                          reset without power failure 200 to 15,000 cycles later;
                          every byte read back and the mapping checked from DRAM
ckpt_cycle                CKPT_RATE 64, two rounds of 40,000 to 80,000 cycles of      Journal and         sweeps across resets, release
                          traffic over 1,500 frames, a flush under traffic in every   checkpoints, Reset  of system blocks
                          second round, each round ended by a reset in
                          mid-traffic; data, mapping and the release of
                          system blocks after each round; at least three complete
                          sweeps and 16 journal pages; FREE_BLOCKS after each round
                          at most one block per die below its value after the first
recovery_after_drain_ckpt CKPT_RATE 64, traffic until three sweeps are complete, a    Power failure,      drain after sweeps, reset
                          power failure with dirty frames and requests in flight and  Journal and         after the recovery of a drain
                          the drain within its bound for D 1,024; every byte read     checkpoints, Reset
                          back after the recovery and again after a further reset
                          without drain
power_fail_early          a flush and a drain, then three recoveries cut by a power   Power failure,      power failure at reset release
                          failure at reset release and at 30 % and 90 % of an         Reset               and in every part of recovery
                          ordinary recovery; ``drain_done`` within the drain bound
                          of D 4,096, and every byte read back after the next
                          recovery
recovery_fill             one line of each of 3 % of ``LOGICAL_FRAMES``, a flush and  Reset, Counters     recovery after a fill
                          a reset, then 2,000 more writes and a reset in
                          mid-traffic; every second line and every 64th frame whole
                          read back, mapping checked from DRAM; prints
                          RECOVERY_CYCLES and the time to the open port
========================= =========================================================== =================== ===============================

The mapping check reads the L2P table in DRAM, which recovery writes whole.
Later updates stay in the write-back mapping cache until their line is
evicted, so an LFN with a data frame programmed since the last reset release
is checked against the newest such frame instead, and the sequence table only
for the homes that recovery chose. The valid counts of every block are
compared as well.

The specification sets no bound on recovery time, so ``recovery_fill`` prints
its figures only. The long runs are ``recovery_fill_full``, which writes 90 %
of ``LOGICAL_FRAMES`` and reads every line back, ``ckpt_cycle_long`` with 16
rounds, ``flush_durable_long`` with four rounds, and ``power_fail_early_full``
with 13 cut recoveries, which adds cuts 1, 2, 3, 5, 9 and 40 cycles after reset
release and at 10 %, 60 %, 80 % and 99 % of an ordinary recovery, and a flush
before every fourth cut (``make test-long TESTS="top_recovery_fill_full
top_ckpt_cycle_long top_flush_durable_long top_power_fail_early_full"``).

Registers
~~~~~~~~~

================ ========================================================== =================== ===============================
Test             Checks                                                     Specification       Cover points
                                                                            section
================ ========================================================== =================== ===============================
hist_latency     after a snapshot, 100 misses and 200 hits one at a time,   Latency histograms  every path, snapshot, freeze
                 and 300 writes; every bin and maximum of the four paths
                 against the latencies the harness measured at the host
                 and NAND ports; no count while frozen
irq_sources      each of the eight IRQ_STATUS sources raised, seen with     Interrupts          every source, enable, clear
                 IRQ_ENABLE 0 and 1 on ``irq``, and cleared by a write of
                 one (events) or left set (levels)
recovery_regs    RECOVERY_STATUS 3 after a blank start and 2 after a drain, Registers,          recovery states
                 RECOVERY_CYCLES at most the measured recovery time,        Counters
                 STATUS bits 2 and 3
================ ========================================================== =================== ===============================

The harness classes a read as a miss when a host-class NAND read was issued
while it was in flight. It times NAND reads from the command handshake to the
completion handshake with the same die and tag. The test makes the bridge
quiet for 2,000 cycles before each snapshot, so that no latency lands near
one.

Region bases, poisoned beats, flush status and DRAM errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ======================================================== =================== ===============================
Test                  Checks                                                   Specification       Cover points
                                                                               section
===================== ======================================================== =================== ===============================
base_l2p_recovery     BASE_L2P written with 00010000h 100 to 60,000 cycles     Registers, DRAM     base write during recovery
                      into a blank recovery, then 1,500 bursts of 1 to 4 beats layout
                      (INCR and WRAP, some partial) on 200 random frames and
                      every written line read back. Every region base reads
                      its reset value and every NAND command stays inside the
                      geometry
base_l2p_idle         the same write after 300 bursts on 50 frames and 2,000   Registers, DRAM     base write with data cached
                      idle cycles                                              layout
hit_second_beat       512 lines of 32 frames written, then 600 reads one at a  Latency and         hit that starts at beat 1
                      time that start at beat 1 (one beat, two-beat INCR into  bandwidth
                      the next line, two-beat WRAP) with a DRAM round trip of
                      10 to 40 cycles. The AR handshake to the first R valid,
                      less the AR-to-R time of the DRAM read of the first
                      beat, is at most 8 cycles for every read; prints worst
                      and mean
hit_interleave        the same 512 lines, then 800 reads two at a time under   Latency and         hit while R beats of other
                      different IDs on different line offsets, of 1 or 2 beats bandwidth, DRAM     IDs interleave
                      (INCR, half from beat 1), with a DRAM round trip of 10   AXI4 master
                      to 40 cycles that returns IDs out of order and
                      interleaves beats of different IDs, which it must do at
                      least once. Every hit meets the same 8-cycle bound;
                      prints worst and mean of each kind and the DRAM's
                      reorders and switches between bursts
poison_beat_writes    A flushed frame is made uncorrectable at every retry     Responses, Where    full and empty beats over
                      level after a reset, and all its 128 beats answer        requests meet       poison, partial write refused
                      SLVERR. A full beat alone, or a full and an empty beat
                      in one burst, answers OKAY, reads back with OKAY and
                      leaves the other beat poisoned. A partial write answers
                      SLVERR and leaves its beat poisoned
poison_hit_order      four flushed frames made uncorrectable after a reset     Latency and         poison map returned after
                      answer SLVERR on all 512 beats, and half of their lines  bandwidth,          the line, and before it
                      are then written whole. Of 300 reads one at a time (1    Responses
                      or 2 beats from beat 0 or 1, DRAM of 10 to 40 cycles
                      that reorders IDs) poisoned beats answer SLVERR and
                      clean ones OKAY, and every hit is at most 8 cycles
                      beyond the longer of its line read and its poison-map
                      read; prints how many hits had a map read
poison_hit_concurrent the same four frames and rewritten lines, then 400 reads Latency and         poisoned hits outstanding
                      (1 or 2 beats from beat 0 or 1, the same DRAM) kept      bandwidth,          together
                      eight outstanding under different IDs, never two         Responses
                      outstanding on one line. Poisoned beats answer SLVERR
                      and clean ones OKAY, and every hit is at most 8 cycles
                      beyond the longer of its line read and its poison-map
                      read; prints worst, mean and the count over the bound
flush_status          flush_req raised during recovery and held, then a flush  Persistence flush,  flush requested in recovery
                      under 300 writes. STATUS and IRQ_STATUS are polled       Interrupts
                      every 200 or 300 cycles: STATUS bit 3 matches
                      ``flush_ack`` within two cycles, FLUSH_DONE is set only
                      after ``flush_ack`` rose and within three cycles of
                      it, and ``flush_ack`` is high only with the port open
dram_errors           six L2P write bursts of recovery answered SLVERR or      DRAM AXI4 master,   write and read error
                      DECERR, then six reads with the top ID bit set under     Error log and       responses
                      writes, reads and flushes. Each burst leaves one entry   interrupt
                      (source 7, code 9, its address bits 33:2) with the
                      ERRLOG interrupt bit and no overflow, and the written
                      lines read back
===================== ======================================================== =================== ===============================

The NAND model fails the test at any command whose block or page lies outside
the geometry, so a mapping read from DRAM that the bridge never initialized
shows up as a failure. The region base tests first check that the DRAM model
returns random data, not zeros, at the address that the written base would
point to. ``hit_second_beat``, ``hit_interleave``, ``poison_hit_order`` and
``poison_hit_concurrent`` fail if any of their timed reads causes a host-class
NAND read, because every read must be a hit. The harness finds the DRAM reads
of a hit by address, the line read in the cache frames and the poison-map read
in the poison map, whatever the ID class of the map read. Each must be accepted
after the host AR and return its first beat before the host's first R.

With eight reads outstanding, ``poison_hit_concurrent`` first finds the cache
frame of each of the four frames from one read alone, and then takes only line
reads of that cache frame and map reads that cover its entry. Another
outstanding hit on the same frame can still put a second read in the window.
The hit is then timed against the longest of them, so that a wrong match can
only favour the design.

The register port, the error log and the read-retry limit have tests of their
own. All but ``table_copy_fail`` run on 8 dies of 16 blocks of 8 pages, where a
blank recovery takes about 45,000 cycles.

=================== ============================================================ =================== =============================
Test                Checks                                                       Specification       Cover points
                                                                                 section
=================== ============================================================ =================== =============================
regs_first_access   ten resets, each followed by one APB transfer whose setup    Registers, Reset    access in the first cycle
                    phase comes in the first cycle after ``rst_n`` rises (for                        after reset, reset in
                    ID also the second and third): ID, CTRL, VERSION and                             mid-traffic
                    GEOMETRY read their reset values, IRQ_ENABLE 5Ah and CTRL 5
                    take effect, a pop of the empty log and an IRQ_STATUS clear
                    leave both clean. No PSLVERR, two wait states for a setup
                    phase at the first edge, one at the second, none at the
                    third, and an ID read right after it with no wait
                    state. Two more resets come with host reads and writes
                    in flight, and every written line is read back
regs_fields         every read-write register written with FFFFFFFFh reads back  Registers           reserved bits, byte strobes
                    only its field bits, a write to its reserved bytes alone
                    leaves it unchanged, and one of its reserved bits alone
                    reads zero. The region bases keep their reset values after
                    any write, without PSLVERR. MIN_RUN written 70,000 reads
                    4,464, and with tPROG 20,000 and read misses during a flush
                    a resumed program is suspended again no sooner than 4,464
                    cycles and no later than 1,500 cycles after that
errlog_full         RETRY_LIMIT 0 written in the first cycle after a reset, and  Error log and       log full, overflow, refill
                    36 frames in as many page pairs uncorrectable at every       interrupt,
                    level before the recovery scan. Once 19, 35 and 36 reads     Interrupts
                    with an uncorrectable frame have begun, no further read
                    starts until 1,500 cycles after the begun reads ended.
                    After 19 the log holds 16 entries with overflow and 16 pops
                    empty it, after 16 more it holds 16 without overflow, and
                    after one more, with the overflow cleared, overflow and
                    UNCORRECTABLE are set again. Every entry has code 1 from
                    source 3 and names the frame of a read of its phase, and
                    entries accepted plus entries dropped equal the reads
retry_limit_lowered RETRY_LIMIT 6 and a frame uncorrectable at every level,      Registers, Error    limit lowered during a retry
                    read by a host miss. RETRY_LIMIT 1 is written once the       log and interrupt
                    first beat of the level-3 packet is taken. Reads of the
                    frame go out at levels 0 to 4 and no more, no assertion
                    fires, the host read gets SLVERR on both beats and the log
                    has code 1 from source 3 with the frame's PFA
table_copy_fail     a factory bad block on die 2, whose failed erase after the   Block table, Error  block table copy fails
                    first recovery makes the die write a block table copy that   log and interrupt
                    fails its program, and then a failed copy of a persistence
                    flush on die 5 while host writes go on. For each, an entry
                    with code 3 from source 8 naming the copy's page pair,
                    BLOCK_RETIRED, the copy written again on another block, and
                    no later program to the failed block
=================== ============================================================ =================== =============================

A write that acts twice cannot be told from one that acts once on IRQ_ENABLE
or CTRL, and the log is empty after every reset, so ``regs_first_access``
checks only that the write took effect and that the pop did not underflow.
The recovery scan reads page 0 of a block twice, so ``errlog_full`` counts
the reads of a faulty frame that the NAND model began, not the faulty frames.
It holds the read streams between reads rather than between packets, because
the die scheduler can log a frame only once its whole read has ended, and the
bridge takes one channel's packets at a time, so the begun reads take up to
a few thousand cycles to end.
The expected entries come from the rule of the specification that every read
of a frame that ends uncorrectable is one entry with code 1 from the die
scheduler, with the PFA of the frame, and that the scan logs nothing else for
it.

Read hits under load
~~~~~~~~~~~~~~~~~~~~

These tests keep many reads in flight on the frames that they wrote, so the
splitter, the read buffer and the DRAM port all work at once. No two reads in
flight share an ID or a line, so AXI ordering never holds one read behind
another. Every read must be a hit, and a test fails if a host-class NAND read
is issued during a load. Each test first finds the cache frame of each frame
from one read alone and then times a hit only against host-class reads of
that cache frame that cover its first beat, the longest of them if there are
several. A failed check of one load is raised after every load of the test has
run, so each kind is reported.

===================== ======================================================== =================== ===============================
Test                  Checks                                                   Specification       Cover points
                                                                               section
===================== ======================================================== =================== ===============================
hit_load_whole        32 random frames written whole in 16-beat INCR bursts,   Latency and         back-to-back hits, 64 in
                      every B taken and 2,000 cycles idle. Then three loads    bandwidth           flight
                      of 600 reads each, one kind at a time: one beat from
                      beat 1, one beat from beat 0, and 64-byte reads of
                      whole lines. AR is offered every cycle with up to 64
                      reads in flight, and the DRAM answers after 10 to 40
                      cycles with no AR stall and no R bubble, each burst
                      whole. Every hit is at most 8 cycles beyond the DRAM
                      read of its first beat; prints worst, mean and the
                      count over the bound of each kind
hit_load_interleave   the same three loads, whole lines first, with a DRAM     Latency and         back-to-back hits while R
                      that interleaves R beats of different IDs, which it      bandwidth, DRAM     beats interleave
                      must do at least once. With ``+load=n`` either test      AXI4 master
                      runs only its nth load
hit_load_shapes       the same frames, then 600 hits of eight shapes inside    Latency and         multi-line and WRAP hits in
                      one frame (1- and 2-beat INCR from either beat, 2-beat   bandwidth           flight together
                      WRAP from beat 1, 4-beat WRAP from any beat, 3- and
                      4-beat INCR) offered with a chance of 0.1 per cycle, up
                      to 16 in flight, DRAM as in hit_load_whole. Every hit
                      meets the same bound; prints each shape
stale_slot            the same frames, then 2,000 one-beat reads, half of      Outstanding         burst slot reused while a late
                      beat 0 and half of beat 1, offered every cycle with up   requests and        beat of its last line is due
                      to 64 in flight, under a DRAM of 10 to 200 cycles that   ordering, DRAM
                      interleaves R beats of different IDs. Every beat         AXI4 master
                      matches the reference model; prints the first read that
                      does not. Run on four seeds
===================== ======================================================== =================== ===============================

Collection
~~~~~~~~~~

==================== ========================================================= =================== ==========================
Test        Checks                                                             Specification       Cover points
                                                                               section
==================== ========================================================= =================== ==========================
gc                   GC_LOW 29 and GC_HIGH 30, so that GC runs from the start  Registers, Faults   GC erase, relocation
                     while 15,000 requests overwrite 3,000 frames, data read
                     back, invariants, erases beyond one per block
dr3_gc_pin           see DR-3 below                                            Where requests      GC copy from the cache
                                                                               meet
dr8_reserve          see DR-8 below                                            Dirty budgets       pool at the reserve
dr14_gc_reprogram    see DR-14 below                                           Faults              GC reprogram
dr15_merge_seq       see DR-15 below                                           Spare beats         merge sequence number
dr16_dirty_victim    see DR-16 below                                           Dirty budgets       fully dirty victim
dr17_resident_uncorr see DR-17 below                                           Faults, Responses   uncorrectable GC source,
                                                                                                   resident frame
gc_write_race        a host write and read issued in the cycle after GC's      Where requests      write during relocation
                     background read of the frame's home is accepted, frames   meet
                     read back from NAND, invariants
gc_retire            one program failure and one erase failure on every        Faults              block retired during GC
                     second die while GC runs and the host writes the kept
                     frames; failed blocks in state 4 or 5, IRQ_STATUS bit 3
gc_uncorr            GC sources uncorrectable at every level (poisoned beats   Faults, Error log   uncorrectable GC source,
                     allowed there only) and correct from retry level 2 (no    and interrupt       retried GC source
                     poison), error-log entries, IRQ_STATUS bit 6,
                     invariants
gc_program_fail      with the host quiet, two GC program failures on every     Faults              GC reprogram
                     die, data read back, invariants, failed blocks retired
dr17_partial_valid   see DR-17 below                                           Faults, Responses   uncorrectable GC source,
                                                                                                   partly valid frame
gc_steady            random 4 KiB writes at 90 % logical fill with 12 % spare  Garbage collection, GC at steady state
                     area: ``irq`` with only IRQ_ENABLE bit 5 set stays low    Counters,
                     after the warm-up, every die collects at least two        Interrupts
                     blocks, data read back, invariants; prints host write
                     throughput, the lowest free blocks per die and the
                     write amplification
==================== ========================================================= =================== ==========================

Every GC test except ``gc`` builds its victim blocks the same way. With GC
disabled (CTRL bit 0 clear) and FRAME_HIGH at 64, so that cleaning writes the
frames out as they come, it writes one line of each of 4,608 frames (at most four
rows of blocks across the dies, and from LFN 0 where the usual base is past the
logical capacity), which closes a block on every die, and then rewrites every
second frame whole. The
first blocks then hold the other half of the frames, the kept frames. The test enables GC with GC_LOW and GC_HIGH two and three blocks
above the free blocks per die (FREE_BLOCKS over 16) and waits until GC has
erased as many blocks as there are dies, for at most 4,000,000 cycles. It then sets the reset thresholds again,
reads back the kept frames and every eighth rewritten frame, and checks the
mapping invariants once the bridge is quiet. To make a read-back come from
NAND rather than the cache, a test first reads one line of each rewritten
frame. Reads of frames that were never written are not used for this, because
the bridge can answer them without taking a cache way.

The collector tests of the long list have shorter versions on the small
geometry of the wear tests (8 dies of 16 blocks of 8 pages, ``LOGICAL_FRAMES`` 4,352), where
collection starts within thousands of cycles. Their rows carry the suffix
``_small``, and all of them run in CI. The tests that build a field of victim
blocks write two block rows (1,024 frames, ``+field_frames=1024``) instead of
four, which still leaves two victim blocks on every die. ``dr15_merge_seq_small``
writes one block row (``+field_frames=512``) and dirties 256 of the kept frames
instead of 512 (``+merged``). The other rows cut the traffic with plusargs: ``+ops`` for
``gc``, ``r2_2_merge_cas`` and ``r2_6_gc_durable``, ``+writes`` for
``dr8_reserve``, and ``+span`` and ``+rewrites`` for ``write_amp``, whose row
also sets GC_LOW and GC_HIGH (``+gc_low``, ``+gc_high``) so that GC runs
during its rewrites. The checks are those of the long rows, except that rows
with ``+whole_reads`` read back that many whole frames, spread over the frames
written, and one random line of each other frame, because a read-back of every
frame from NAND took up to half of a run. Each log shows that its case was
reached: the erases of blocks that held data, a die at the reserve, the failed
programs, the uncorrectable sources or the merges programmed before the flush.
``dr15_merge_seq_line_reads`` is ``dr15_merge_seq_small`` with the sampled
read-back after its power cycle, which leaves the kept frames resident with few
valid lines when the collector merges them. It fails (see the known issues).

``gc``, ``r2_2_merge_cas`` and ``r2_6_gc_durable`` need about 3,000
operations on this geometry before any die falls below GC_LOW 13. The rows of
``r2_2_merge_cas`` and ``r2_3_no_stale_copy`` therefore set GC_LOW and GC_HIGH
to 14 and 15 (``+gc_low``, ``+gc_high``) and take 2,000, and
``r2_6_gc_durable_small`` does the same and takes 1,500 before its flush and
750 after it.
Host writes run ahead of cleaning by up to FRAME_BUDGET frames (512 in these
tests), and with GC_HIGH at 14 the blocks that never held data keep the free
pool of a die at 13 or 14 until the die has filled two blocks. With 2,000
operations, ``gc`` had programmed only about 110 page pairs by the end of its
load (fewer than 14 per die), so no die fell below GC_LOW 13 and collection
never started. ``gc`` fails when no block that held data was erased,
``r2_2_merge_cas`` when none was by the end of its load and
``r2_6_gc_durable`` when none was by the end of its overwrites.
``write_amp`` fails when GC_FRAMES did not move. ``dr17_partial_valid_short``
writes a field of 384 frames instead of 768 (``+field_frames``).
``gc_steady`` and the tests of DR-17 to DR-19 run in ``make test-long``, for
the two-hour limit of CI on two cores.

``gc_steady`` runs on a geometry of its own, 8 dies of 32 blocks of 4 pages
(8,192 physical frames) with ``LOGICAL_FRAMES`` 7,208, which leaves the
12 % spare area of the requirements. It sets GC_RESERVE 1, GC_LOW 3, GC_HIGH 5
and FRAME_HIGH 64, maps 90 % of the logical frames with one line each, and
writes 4 KiB frames at random over them, first a warm-up (1,000 writes in CI)
and then the measured writes (1,500 in CI, 30,000 in ``top_gc_steady_long``,
which also wants eight blocks collected on every die). While it measures, ``irq`` is watched every cycle
with only the RESERVE source enabled, so a die at or below GC_RESERVE for a
single cycle fails the test. Every 500 writes it reads the state of every
block through BLOCK_INFO and keeps the lowest count of free blocks (state 0)
of each die. This count includes one block per die more than FREE_BLOCKS
counts, which appears to be the drain reserve, and the specification does not
say which state BLOCK_INFO gives the drain reserve. The write amplification is (GC_FRAMES + HOST_FRAMES) / HOST_FRAMES
over the measured writes, and the throughput is the frames acknowledged over
the cycles of the measurement. The requirements give no target for either.

Built path
~~~~~~~~~~

=============== ============================================================ =================== ===============================
Test            Checks                                                       Specification       Cover points
                                                                             section
=============== ============================================================ =================== ===============================
host_w_withheld four rounds: 24 write addresses with their W data held back, Bursts,             AW without W, reads behind
                then 48 later reads (hits, misses and other lines of the     Outstanding         writes without data
                written frames) that must all return before the data is      requests and
                sent, then every write completes and is read back            ordering
poison_clean    a frame whose NAND copy is uncorrectable at every level gets Where requests      uncorrectable fill of a partly
                whole-line writes to lines 0 to 9, a partial write to line   meet, Responses     dirty frame
                50 and a miss on line 20; after a flush and eviction exactly
                the 107 beats that no line and no written byte covers read
                as SLVERR, and the neighbouring frames read no SLVERR
stale_bound     two L2P words written in the DRAM model behind the bridge,   Error log and       stale mapping given up
                one pointing at another LFN's frame and one at an erased     interrupt,
                page; each read ends with SLVERR on both beats and one       Responses
                error-log entry (code 6, source 2), after at most four NAND
                reads of the stale home
=============== ============================================================ =================== ===============================

The built-path tests push frames out of the cache by writing one line of
2,048 new frames with FRAME_HIGH at 64. ``stale_bound`` first reads one line of
1,200 never-written frames 16 LFNs apart, so that the mapping cache no longer
holds the lines it then changes.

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
DR-3   dr3_gc_pin, gc,            512 kept frames are read whole, so they are resident, clean and
       dr1_fill_race              fully valid, when GC starts. Misses to 2,304 other frames then
                                  replace ways while GC copies them. Every kept frame is read
                                  back from NAND. No test can force the exact interleaving from
                                  the ports.
DR-4   gc, miss_bound             Reads of cold frames while GC moves and erases blocks.
DR-5   miss_bound                 Host reads behind background reads on the same die, CI timings.
DR-6   dr6_image_replay           A power cycle, a rewrite of the same frames and their cleaning,
                                  then a drain with nothing dirty and a further reset. The
                                  rewritten data must survive both.
DR-7   dr7_partial_uncorr         A partial write to a line of a frame whose NAND copy is
                                  uncorrectable at every level. The written bytes must read back.
DR-8   dr8_reserve, gc            After the GC field is built, GC_RESERVE equal to the free blocks
                                  per die, so the pool starts at the reserve, and FRAME_BUDGET 48,
                                  then 3,000 random 4 KiB writes to the rewritten frames.
                                  The watchdog catches a stall, DIRTY_FRAMES must stay within the
                                  budget, IRQ_STATUS bit 5 must show the reserve and a block must be
                                  reclaimed.
DR-9   drain_256 to drain_4096,   Drain time at D 256, 1,024, 2,048 and 4,096 with full, sparse,
       drain_sparse_*,            uneven and mixed frames, CI timings.
       drain_uneven_*,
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
DR-13  dr13_journal_gate          Frames made durable by a flush, then overwrites under GC until a
                                  block that held data is erased, and a reset without power
                                  failure 0 to 300 cycles later, three times. Every frame must read
                                  its durable value, and a frame mapped to an erased page would
                                  stall its read until the watchdog fires.
DR-15  dr15_image_vs_merge        Frames F among fillers, a flush, one dirty line of each F and a
                                  power failure, so that image I1 holds F. After recovery a fresh
                                  write to F, overwrites of the fillers until GC has relocated
                                  frames, a flush and a reset without drain. F must read its flushed
                                  value. The ports cannot show that GC merged F rather than cleaned
                                  it.
DR-15  dr15_merge_seq             As above with 512 kept frames of the GC field. The harness hashes
                                  every programmed data frame, and a copy whose contents differ from
                                  every earlier copy of its LFN under the same number must carry a
                                  number above its LFN's earlier ones and, after a reset, above
                                  every data and image number programmed before the reset.
DR-14  dr14_gc_reprogram          As DR-3, and every fourth program after GC starts fails, one per
                                  die, while misses replace the ways. Every kept frame is read back
                                  from NAND and the failed blocks must be retired.
DR-16  dr16_dirty_victim          Whole-frame writes to the kept frames of the victim blocks with
                                  GC_RESERVE equal to the free blocks per die and FRAME_BUDGET 64.
                                  The watchdog catches a stall, IRQ_STATUS bit 5 must show the
                                  reserve and a block must be reclaimed. The test geometry cannot
                                  hold 90 % fill in CI, so the high reserve stands in for it.
DR-17  dr17_resident_uncorr       Lines 0 to 31 of 288 kept frames are read, their NAND sources are
                                  made uncorrectable at every level and line 40 is written. After
                                  GC has collected a source block and the frames are evicted, lines
                                  0 to 31 and 40 must read back without SLVERR.
DR-17  dr17_partial_valid         Whole-line writes to lines 0 to 23 of every eighth frame and one
                                  line of the others, a clean, and whole rewrites of the others while
                                  lines of the targets are read now and then. The field holds three
                                  quarters of the cache frames, so that no set holds more frames
                                  than ways. The targets that are still resident (a read of line 0
                                  reaches no NAND) have their sources made uncorrectable at every
                                  level, and GC collects every source block. Each target must then return data on lines 0 to 23
                                  and SLVERR on exactly the 80 beats of lines 24 to 63, first from
                                  the cache and again after one line of each of 1.25 times the
                                  cache frames beyond the field is written.
DR-18  dr18_update_before_release A target frame is written and flushed. When the program that holds
                                  it completes, 64 read misses on distinct mapping lines, 20 reads
                                  of other mapped frames of its set (a set is taken as the LFN
                                  modulo the sets) and a read of the whole target are queued at
                                  once. The read must return the cleaned data. 24 rounds, then every
                                  target is read again from NAND and the invariants are checked.
DR-19  dr19_writeback_order       Batches of 64 frames, each in a mapping line of its own, are
                                  rewritten and flushed, the directory is emptied through few
                                  mapping lines, and each frame is read right after misses on five
                                  frames 16,384 LFNs apart from it (1,024 mapping lines, the same
                                  place in a cache of 1,024 lines indexed by line number), alongside
                                  writes to resident lines. Data and invariants are checked. The
                                  ports do not show whether a lookup met a line waiting in the
                                  write-back buffer, so the mapping's unit test remains the direct
                                  check.
DR-20  dr20_lookup_burst          With GC collecting on every die, a host read is sent to a die
                                  with a program in its array. When that die resumes, 64 read
                                  misses on distinct mapping lines are sent at once, the last eight
                                  on that die. Four bursts, CI timings, every read against the
                                  read-miss bound.
DR-21  dr21_redirty_cleaning      A write to a frame whose page pair is programming, acknowledged
                                  before the power fails. The write must survive, also when the
                                  kept pair fails during the drain.
DR-22  dr22_drain_gc_busy         Power fails with GC moving frames and a program in every array,
                                  at ``D`` 256 and 4,096. The drain must meet its bound.
====== ========================== ================================================================

Coverage
--------

``make coverage`` builds the tests of ``dv/tests.list`` with Verilator's line
coverage and the cover properties of the checkers, runs them, and merges the
data of the tests that pass with ``verilator_coverage``. The data of a test
that fails is left out. The data of each test is deleted once it is merged,
and each build once the merge is judged, so only ``merged.dat``, the list of
merged tests and the annotated sources stay in ``build/coverage``. You can
name tests with ``TESTS``, and ``COVERAGE_ADD=1`` adds a run to the merge of
the earlier ones, so a list can be measured in parts. ``make coverage-report
MERGED_ONLY=1`` judges the merge again, for example after you change an
exclusion.

In CI the test step itself is built with coverage (``make test COVERAGE=1``),
and ``make coverage-report COVERAGE_ROOT=build`` merges and judges the data it
left, so every test runs once. Coverage slows the top-level runs by about
half (see Continuous integration), which costs less than a second run of the
list.

The report gives lines and branches for every RTL file and every unit, the
first missed lines of each file and the cover points. It fails when:

- lines or branches are under 90 % over the whole RTL,
- an RTL file with procedural code has no data, because no passing test builds
  it, or a unit has no section in the report,
- a cover point of ``dv/cover_points.list`` is never hit,
- the list names no cover point, the data holds no line, branch or cover
  property, or a record cannot be read,
- an exclusion matches no point, or a point that it excludes ran.

Verilator counts the statements of procedural blocks and the arms of ``if``,
``case`` and ``?:``, and it does not count continuous assignments. A line
counts once, whatever the number of instances and parameter sets that contain
it, and it is hit when any of them ran it. A branch is one arm, an implicit
``else`` included, and it is counted the same way. A cover point is a cover
property of a bound checker, named ``checker.property`` and summed over its
instances. A missed figure or cover point can stand in
``dv/known_issues.list`` like a failing test, under ``coverage_lines``,
``coverage_branches`` or the cover point's name, and it then does not fail
the run.

Exclusions are kept in ``lint/coverage_exclusions.txt``, each with its reason.
A range is found by the text of its first and last lines, so it follows the
code when lines move. Only code that cannot run by design is excluded: the
constant functions that run while parameters are elaborated, and default arms
of case statements whose named states fill the encoding or are the only values
ever loaded.

The cover points are the 30 cover properties of the checkers, listed in
``dv/cover_points.list`` with what each shows. The Cover points columns of the
tables above name what each test drives at the ports, and ``make coverage``
does not count them.

The figures below were measured with ``make coverage`` in three parts
(``TESTS`` set, the later ones with ``COVERAGE_ADD=1``) on the committed RTL of
this version: the 57 unit tests and 25 of the 27 top-level tests of
``dv/tests.list``. The two wear-leveling tests, which need a build of their
own, were left out for machine time. CI measures the whole list.

============================ ========= ==========================================================
Figure                       Target    Measured (``make coverage``)
============================ ========= ==========================================================
Lines                        90 %      98.5 % (6,514 of 6,610)
Branches                     90 %      96.8 % (2,895 of 2,990)
Cover points                 30 of 30  28, ``iol_miss_chk.c_orphan_replay`` and
                                       ``iol_power_chk.c_stop_before_open`` never hit
============================ ========= ==========================================================

Both points are hit in CI now, where the list holds 36 points.
``miss_e8_late_wait`` replays 37 orphans (``c_orphan_replay``) and fails if it
replays none, and ``top_power_fail_in_recovery_once`` holds the host stopped
before the port opens for 22 cycles (``c_stop_before_open``), both measured
with ``make test COVERAGE=1``.

The units with the lowest figures in that run were:

======== ====================== ==================
Unit     Lines                  Branches
======== ====================== ==================
power    94.5 % (1,130/1,196)   91.3 % (536/587)
regs     94.7 % (231/244)       87.7 % (107/122)
gc       98.7 % (447/453)       97.6 % (243/249)
host     99.5 % (736/740)       99.1 % (313/316)
pgw      99.5 % (742/746)       98.4 % (359/365)
======== ====================== ==================

Continuous integration
----------------------

``make ci`` runs lint first. The tests then run with coverage, and the proofs
run beside them, so that their three long processes take the cores that the
last long test runs leave idle. The coverage report and elaboration follow the
tests. The planted faults start after lint and run at nice level 10 until the
end, so they take the cores that the other steps leave idle.

``make ci`` uses one job per core. ``make ci JOBS=2`` (or ``.ci/run --jobs
2``) runs every step with two jobs: two tests at a time, two proofs at a time
and two planted faults at a time, each proof on two processes. At
the end ``make ci`` prints the CPU seconds of all steps and the time that two
cores would need at least, which is that sum divided by two. The estimate
holds when both cores stay busy. The longest runs start first, so that only a
short tail runs on one core.

The runner prints the wall and CPU seconds of every build and run, and their
sums. It fails the list when a single build or run takes more than 75 % of the
step limit of 3,600 seconds, and it warns above 50 %. Its workers take the
tests in the order of their run's CPU seconds in ``dv/test_times.tsv``, the
longest first. A top-level test that the table does not name goes before all
others, and a unit test that it does not name before the other unit tests, so
without the table the top-level tests run first in list order. ``make
test-times`` updates the table from the results of the last ``make test``. A
worker passes over a test whose build another worker is still making, so the
first test of each build in that order makes the build, the unit tests fill
the cores while the top level is built, and the long top-level runs start as
soon as their build is done. Tests that differ only in plusargs share one
build, with or without coverage.

Several CI rows are shortened versions of longer tests, with the same checks:

* The two wear-leveling tests run with ``+passes=32 +wear_delta=1``. With
  WEAR_DELTA 1 the spread that starts forced moves is reached between passes
  16 and 24 instead of 40 and 48, so 32 passes move cold blocks. The test skips
  its check of the rule at rest whenever ``+passes`` is given, and
  ``top_wear_level_off`` then stops its passes once every die has passed
  WEAR_DELTA, which is all that it checks of the spread. Both rows read
  back every eighth frame whole and one random line of each other frame
  (``+whole_reads=512``), which checks written data in every line read because
  every frame is written whole. The full runs are ``top_wear_level_full`` and
  ``top_wear_level_off_full`` in ``make test-long``, and
  ``top_wear_level_long`` and ``top_wear_level_off_long`` run the CI rows with
  every frame read whole.
* ``top_dr3_gc_pin`` runs on the small geometry of the collector rows and
  waits for four erases of blocks that held data (``+erases=4``). It keeps the
  field of four block rows (2,048 frames), because a field that fits in the
  1,024 frames of the cache leaves every frame resident and the read-back then
  takes no frame from NAND. ``top_dr3_gc_pin_long`` runs the same wait on the
  test geometry, and ``top_dr3_gc_pin_full`` waits there for one erase on every
  die.
* ``top_eviction``, ``top_reset_traffic``, ``top_flush``, ``top_power_fail``
  and ``top_program_fail`` read back 128 whole frames spread over the written
  ones and only the written lines of the others (``+written_reads=128``). A
  frame written whole gives one random line. Their rows with the suffix
  ``_long`` in ``make test-long`` read every written frame whole.
* The collector rows on the small geometry that build a field of victim
  blocks write two block rows (``+field_frames=1024``). The rows on the test
  geometry in ``make test-long`` keep the larger field.
* ``top_reset_traffic`` runs two rounds (``+rounds=2``), the plain reset and
  the reset after a flush, and ``top_reset_traffic_full`` runs three.
* ``top_power_cut_random`` runs two power cuts (``+rounds=2``), the second
  after the flush in mid-traffic, and ``top_power_cut_random_full`` runs four.
* ``top_dr21_redirty_cleaning`` runs two rounds (``+rounds=2``), one plain and
  one that fails the kept page pairs started during the drain, so both rounds
  must reach the case. ``top_dr21_redirty_cleaning_full`` runs four.

Each planted fault is applied to a copy of the tree, whose testbench is built
and run against the row's test. The builds share the compiler cache of the
main tree, so they take the simulator's runtime library and the harness's own
C++ from the cache. The power-loss rows (M31 and M32) name top-level tests,
because that unit has no testbench of its own for these lines. The page writer's rows M26 and M27 run against ``pgw_seed1``,
which kills both.

The table in ``dv/mutants.tsv`` holds 34 rows, and 30 of them plant a fault.
Row M24 left the table when the error log was rebuilt, because its line is
gone.
Rows M05, M12, M17 and M25 replace a constant with the value it already has
(MEV_READ_WAIT is 3'd0, FL_IDLE is 2'd0, D_FREE is 3'd0, and
``{BURST_IDX_W{1'b0}}`` is zero). They stay in the table with a last column
that begins with "plants nothing", and they are neither run nor counted. The
draw skips such faults, also where the constant is a localparam of any width,
and ``make mutants`` fails while fewer than 30 real faults stand. Rows M31 to
M36 were drawn to reach that number.

M09 (the reset value of ``formatting_q`` in the mapping's DRAM client) and M32
(the reset value of ``unit_lfn_q`` in the image reload) survive their tests
and are proved equivalent by SymbiYosys. Each job reads the original and the
changed file as two libraries and binds one to each copy of a miter. The miter
asserts reset in the first cycle, lets the reset input toggle freely later,
and compares the outputs in every cycle, a payload only while its valid is
high. Helper assertions hold every other register equal and let the changed
register differ only in the states that never read it, so k-induction at
depth 2 closes the proof. The M09 miter ties ``format_start`` high, as the
mapping unit does, and the M32 miter runs the reload with two dies of four
blocks of four pages and four sets. M07 is the only waiver, and its reason is
in the table.

A proof of this structure sees reset values. Two 2-bit counters that differ
only in their reset value (0 and 1), with the low bit as output, passed the
equivalence job that M09 used before (``prep``, ``async2sync`` and strategy
``sat``, which match registers by name), and the miter job failed on them in
its first step. A row settled by a proof limits each of its processes to 1,200
CPU seconds and the job to 7,200 seconds of wall time, because the faults run
at a low priority and a loaded machine stretches their wall time many times
over.

A run of ``make mutants`` with two jobs, on two cores while the machine
carried a load of about 6, passed all 31 real faults: 28 killed by their tests,
M09 and M32 proved equivalent and M07 waived. It took 1,646 CPU seconds over
828 seconds of wall time.

Simulation speed
~~~~~~~~~~~~~~~~

A profile of ``top_eviction`` (the first 900,000 cycles of the ``make test``
build, sampled with perf) put 86 % of the time in the generated model, 9 % in
the simulator's runtime library (4.3 % in the assertion control query that
every assertion and cover makes each cycle, 4.2 % in wide-word inserts) and
2.9 % in the harness's models and checks. The harness's C++ is therefore left
as it is, and the CPU time of CI follows the cycles simulated and the number of
builds. The coverage build runs ``top_smoke`` in 26 CPU seconds against 18
without coverage.

The figures below are CPU seconds measured on the committed RTL of this
version while the machine carried a load of 10 to 20 on 8 cores. Wall times
under that load say little, so they are left out.

========================================== ============================================ ========================================
Part                                       Measured                                     Make target
========================================== ============================================ ========================================
Top-level build, test geometry             357 CPU s, 381 with coverage                 ``make test``, ``make test COVERAGE=1``
Top-level build, small geometry            273 CPU s                                    ``make test``
``top_smoke``                              96,143 cycles, 18 CPU s (26 with coverage)   ``make test``, ``make test COVERAGE=1``
``top_reset_traffic``                      1,265,073 cycles and 301 CPU s with two      ``make test COVERAGE=1``
                                           rounds and ``+written_reads=128``
``top_dr17_resident_uncorr_small``         1,317,504 cycles and 259 CPU s with four     ``make test``
                                           block rows, 730,702 and 136 with two
Other collector rows with two block rows   542,158 to 717,415 cycles, 103 to 134 CPU s  ``make test``
                                           each
Planted fault M31 (top level)              229 CPU s, 159 of them in the top-level      ``make mutants``
                                           build
Planted faults of unit rows                13 to 72 CPU s each, 1,006 in all for 27     ``make mutants``
                                           rows
Proofs of planted faults M09 and M32       43 and 196 CPU s                             ``make mutants``
Proofs                                     459 CPU s for the block manager (depth 37),  ``make formal``
                                           395 for the miss replay and 318 for the die
                                           scheduler, all passed
Lint, 26 builds                            56 CPU s                                     ``make lint``
Elaboration                                5 CPU s                                      ``make elab``
========================================== ============================================ ========================================

The last ``.ci/run`` on 8 cores, on the RTL before the changes listed here,
took 17,808 CPU seconds: lint 62, the test step 13,167 (100 tests), the
planted faults 3,584, the proofs 981, the coverage report 17 and elaboration
4. The whole list and the coverage report were not run again after the
changes. The steps and parts that were run, each with two jobs, give these
figures: lint 62 CPU seconds, elaboration 5, the proofs 746 (1,587 seconds
of wall time), the planted faults 2,919 (2,117 seconds of wall time, counted
then as 28 killed or proved equivalent and M07 waived, although four of the
five equivalence jobs were on rows that plant nothing and the fifth did not see
reset values), and the 62 unit tests about
1,570 CPU seconds with coverage, of which 1,457 were builds (1,419 in one run
of ``make test``, and 155 for the three builds of ``tb_iol_dir`` that an
earlier run had made). Of the planted faults, the equivalence jobs took 1,602
CPU seconds (M05 692, M17 410, M09 221, M25 212, M12 48), the test builds
1,284 and the test runs 27, so a cheaper test would save little. The top-level
build of M24 took 191 CPU seconds, less than on a fresh clone, because the
compiler cache held objects of an earlier build without coverage. The two
shortened rows save about 735 CPU seconds, and the runtime library at
``-O3`` about 4 % of the top-level runs, about 400 CPU seconds. That gives an
estimate of about 15,800 CPU seconds for the CI list of that version. The
last ``.ci/run`` of the present list, with the planted faults proved by
SymbiYosys instead, took 13,628 CPU seconds, or at least 113 minutes on 2
cores (the sum divided by two), and 34 minutes on 8 cores.

The largest remaining costs are the top-level runs with coverage (each bring-up
alone recovers for 96,035 cycles on the test geometry) and the two
wear-leveling tests. In ``make test COVERAGE=1`` ``top_wear_level`` took
2,522,187 cycles and ``top_wear_level_off`` 1,917,172. With 24 passes instead
of 32, ``top_wear_level`` moved only 4 of 72 cold blocks, so its row keeps 32
passes.

Two costs remain in the RTL and are not changed here. The power-loss unit's
image drain flattens its 336 line headers (11,760 bits) in a combinational
loop that the simulator evaluates every cycle, which took 3.4 % of a plain
``top_smoke``. The harness cannot drop the simulator's timing mode, because
the reset synchronizer's checker waits ``#1`` after the reset edge.

Coverage costs
~~~~~~~~~~~~~~

The figures below were measured on the committed RTL of this version with
``make test`` and ``make test COVERAGE=1`` (``TESTS`` set), and the binaries
of those builds run with the runner's arguments, while the machine carried a
load of 20 to 30 on 8 cores.

========================================== ============================================ ========================================
Part                                       Measured                                     Make target
========================================== ============================================ ========================================
Top-level build, test geometry             328 CPU s, 419 with coverage                 ``make test``, ``make test COVERAGE=1``
Top-level build, small geometry            328 CPU s with coverage                      ``make test COVERAGE=1``
``top_smoke``                              96,143 cycles, 15.4 CPU s (24.8 with         ``make test``, ``make test COVERAGE=1``
                                           coverage)
``top_hits`` with coverage                 131,137 cycles, 39.5 CPU s, and 39.9 with    ``make test COVERAGE=1``
                                           the model generated at the simulator's
                                           ``-O3``
Runtime library at ``-O3`` instead of       ``top_hits`` 38.4 and 37.7 CPU s against     ``make test COVERAGE=1``
``-O2``, with coverage                     42.3 and 38.6, ``top_eviction`` (1,076,001
                                           cycles) 305.7 against 317.8; the assertion
                                           control query 7.5 % of the time instead of
                                           14.3 %, wide-word inserts 5.9 % instead of
                                           2.5 %
Unit testbench build with coverage         30 to 33 CPU s once the runtime library is   ``make test COVERAGE=1``
                                           cached (``tb_iol_dir``, three parameter
                                           sets), 60 before; runs of 1 to 3 s
``top_power_cut_random``, two cuts         1,109,242 cycles, 368 CPU s with coverage    ``make test COVERAGE=1``
                                           (four cuts: 2,133,336 cycles, measured
                                           without coverage)
``top_dr21_redirty_cleaning``, two rounds  546,557 cycles, 202 CPU s with coverage      ``make test COVERAGE=1``
                                           (four rounds: 1,613,731 cycles, measured
                                           without coverage)
========================================== ============================================ ========================================

Coverage builds unroll only loops of up to 8 passes (``--unroll-count 8``). A
branch inside an unrolled loop stays a counted branch in every pass, where the
build without coverage folds the loop into word-wide logic, so at the default
limit of 64 the top level's code took 9.6 MB against 5.2 MB without coverage.
With the limit of 8 it takes 7.7 MB, and the runs take about half the CPU
time. ``top_smoke`` hit the same coverage points and printed the same log. ``top_smoke`` took
11.9 CPU seconds against 21.8 (8,076 cycles per CPU second against 4,415),
``top_gc_small`` 116 against 227 (916,291 cycles), and the top-level coverage
build about 115 CPU seconds against 166 to 220 (``make test COVERAGE=1``).
Unroll limits of 4 and 16 ran ``top_smoke`` at 7,621 and 6,407 cycles per CPU
second. The compiler's ``-O2`` for the generated code ran it slower and took
the build 1,139 CPU seconds, and the simulator's fast X assignment and inlining
of small functions changed the speed by less than 2 %. With the limit, perf
puts about 1.5 % of ``top_wear_level`` in the harness's C++ (models, reference
model and checks), so the harness is left as it is.

The paragraphs below were measured before that limit. Coverage made a top-level
run about 60 % slower. A perf profile of the
coverage build (``top_smoke`` whole, and 90 seconds of
``top_power_cut_random``) put 14 % of the time in the assertion control query
of the runtime library, against 5 % in the build without coverage. The
generated code of the coverage build calls the query from about 1,000 places
against about 250 without coverage, because the cover properties call it
too and fewer calls of neighbouring assertions are merged. Each call leaves
the model for the runtime library and loops over the assertion types. Releases of the simulator after
the installed 5.052 inline the query; whether that removes the cost here was
not measured. Every top-level test on the test geometry also begins with
96,035 cycles of recovery of a blank NAND, about 25 CPU seconds with coverage,
or about 650 CPU seconds over the 26 rows of the CI list on that geometry.

The rows added for the collector on the small geometry, the steady state and
the mapping cases were run with ``make test`` (``TESTS`` set) on the committed
RTL of this version, up to six at a time while the machine carried a load of
about 35 on 8 cores, so the wall times below are about three times the CPU
times. ``top_dr20_lookup_burst`` runs in ``make test-long``, because its run
took 80 % of the step limit.

================================== =========== ========== ==================================
Test                               Cycles      Run (s)    Result
================================== =========== ========== ==================================
``top_gc_small``                   703,748     483        pass
``top_dr8_reserve_small``          2,057,753   1,329      pass
``top_dr16_dirty_victim_small``    1,302,310   848        pass
``top_dr17_resident_uncorr_small`` 1,368,314   869        pass
``top_gc_uncorr_small``            1,304,693   852        pass, 4,096 poisoned beats
``top_dr14_gc_reprogram_small``    1,515,469   929        pass, 5 programs failed
``top_gc_program_fail_small``      1,173,034   508        pass, 13 of 437 GC programs failed
``top_gc_retire_small``            1,470,000   585        pass
``top_gc_write_race_small``        not kept    479        pass, 283 writes raced GC reads
``top_r2_2_merge_cas_small``       2,921,086   1,517      pass
``top_r2_6_gc_durable_small``      2,928,241   1,353      pass
``top_write_amp_small``            1,018,183   307        pass, no GC in the short run
``top_dr17_partial_valid``         1,755,843   401        pass, 96 of 96 targets resident
``top_dr17_partial_valid_short``   958,879     207        pass, 48 of 48 targets resident
``top_gc_steady``                  2,548,694   1,723      fails (known issue)
``top_dr18_update_before_release`` 1,999,120   1,206      pass
``top_dr19_writeback_order``       1,505,696   734        pass
``top_dr20_lookup_burst``          5,429,740   1,443      pass
``top_dr15_merge_seq_small``       3,849,303   1,065      pass, drain 13,749 cycles
================================== =========== ========== ==================================

The collector rows that joined CI with this version, and the long rows run
for it, were run with ``make test`` and ``make test-long`` (``TESTS`` set) on
the committed RTL of this version, two at a time while the machine carried a
load of about 15 to 20 on 8 cores. The CPU seconds are those of the run.
``top_dr16_dirty_victim``, ``top_dr17_resident_uncorr``, ``top_r2_2_merge_cas``
and ``top_r2_6_gc_durable`` were run on the RTL before the collector's pin
recheck and the pacing changes of this version, and the rows of
``top_dr15_merge_seq_small`` and ``top_gc_retire`` were rerun after the pin
recheck. ``top_gc`` was not run for this version, for machine time.

====================================== =========== ======= =============================================
Test                                   Cycles      CPU (s) Result, and how the log shows the case
====================================== =========== ======= =============================================
``top_gc_small`` (3,000 operations)    954,219     198     pass, 7 blocks that held data erased during
                                                           the load
``top_dr8_reserve_small``              934,277     171     pass, a die at the reserve, 23 blocks erased
``top_gc_uncorr_small``                930,676     155     pass, 440 uncorrectable NAND reads, 4,032
                                                           poisoned beats
``top_gc_program_fail_small``          664,372     108     pass, 14 of 286 GC programs failed
``top_r2_2_merge_cas_small``           1,828,216   327     pass, 9 blocks reclaimed during the load
``top_r2_6_gc_durable_small``          1,868,820   293     pass, 24 blocks reclaimed by the end of the
                                                           overwrites
``top_dr15_merge_seq_small``           1,658,565   203     pass, 240 of 256 frames copied with a fresh
                                                           number (merges and copies of pinned ways)
``top_write_amp_small``                749,200     125     pass, GC_FRAMES 703
``top_gc_uncorr``                      3,557,016   656     pass, 16 blocks erased, 622 uncorrectable
                                                           NAND reads
``top_write_amp``                      4,520,165   827     pass, GC_FRAMES 2,270, HOST_FRAMES 14,842
``top_dr15_merge_seq``                 7,077,581   1,155   pass, 240 of 512 frames merged, drain 13,561
                                                           cycles
``top_gc_program_fail``                3,414,871   509     pass, 32 of 1,196 GC programs failed
``top_dr8_reserve``                    4,315,692   625     pass, a die at the reserve, 19 blocks erased
``top_dr14_gc_reprogram``              3,844,837   586     pass, 16 programs failed, 16 blocks erased
``top_gc_retire``                      5,233,736           pass, 16 erases of blocks that held data
                                                           by cycle 4,254,668
``top_gc_write_race``                  3,487,352   629     pass, 1,626 host writes issued as GC read
                                                           their frames
``top_dr16_dirty_victim``              3,401,255   478     pass, 16 blocks reclaimed, 2,592 frames read
                                                           back
``top_dr17_resident_uncorr``           3,688,470   524     pass, 816 uncorrectable reads, no poisoned
                                                           beat
``top_r2_2_merge_cas``                 6,990,995   963     pass, 69 blocks collected
``top_r2_6_gc_durable``                7,116,986   999     pass, 70 erases of reclaimed blocks
====================================== =========== ======= =============================================

Status
------

The runner prints the result of every test. A test that fails stays in its
list and is named in ``dv/known_issues.list`` with the reason and the figures
of its latest run, until it passes. The README gives the measured figures with
the make target of each.

