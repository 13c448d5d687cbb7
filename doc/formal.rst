Formal proofs
=============

Three SymbiYosys proofs check the properties that random simulation reaches
least often: exclusive ownership of blocks in the block manager, nothing lost
or duplicated in the miss handler's replay, and the issue bound of a host read
in the die scheduler. Each proof places the unit, or the part of it that holds
the property, in a harness under ``formal/`` at small parameter values. The
harness drives every input as a legal neighbour would, keeps a shadow of what
the unit has been given, and states each property as an immediate assertion,
which is the form that the proof tools take. Where a unit checker under
``dv/sva/`` holds the concurrent form of a property for simulation, the
sections below name it.

Running the proofs
------------------

``make formal`` runs ``scripts/formal.sh``, and ``make ci`` runs it beside the
tests, while the planted faults go on at a lower priority. The script runs
every proof with ``sby -f`` in its own folder under ``build/formal/``. Each
process of a proof may use 900 CPU seconds (``FORMAL_CPU_LIMIT``), and the
whole proof 2,400 seconds of wall time (``FORMAL_TIME_LIMIT``). The limit is
set in CPU time because the proofs share the cores with the tests, and on a
loaded machine their wall time grows several times over while their work does
not. The proofs run side by side with at most one proof per core, and the
script prints one line per proof with its result, its depth (``full`` for an
unbounded proof), its wall time and its CPU time. It ends with
``N passed, N failed`` and exits non-zero if any proof failed. A failed
assertion, a tool error, a missing tool, a time-out or an undecided proof all
count as failures. You can name proofs on the command line to run only those,
for example ``scripts/formal.sh sched``.

You need SymbiYosys with a Yosys that has ``read_slang`` built in, and the
solvers abc and Yices. Each ``.sby`` file also has tasks that ``make formal``
does not run. A ``cover`` task shows that the harness reaches the case named
below, so that a proof cannot pass only because its assumptions exclude
everything. The block manager's ``reach`` task does the same job with the
faster engine, by asserting that the case never happens, so it is expected to
fail. A ``bmc`` task of an unbounded proof gives a counterexample
waveform faster than abc pdr. The block manager's ``trace`` task repeats its
bounded check with a solver that writes a waveform, because abc cannot map a
counterexample back onto the RAMs that the script flattens. It takes far
longer than the ``bmc`` task. To run a task by hand, go to ``formal/`` and
type, for example, ``sby -f -d ../build/formal/sched_cover sched.sby cover``.

Results
-------

The run times below were measured by ``scripts/formal.sh``, which ``make
formal`` calls, in one run on a shared machine. Every engine runs on one
core. The times vary with the load and with small changes to a harness (the
scheduler proof has taken from 94 s to 248 s). They also vary between runs of
an unchanged harness on an idle machine: the miss replay proof took 245 s,
277 s, 290 s and once more than 300 s, so the limit is 600 s, about twice the
longest time measured. Why the engine's time varies this much has not been
looked at.

The table gives the last run of ``make ci``, with the three proofs side by
side and beside the tests, as CPU time, because their wall time follows the
load of the machine.

======== ======================== ====================================== ========= ====== ========
Proof    Unit under proof         Sizes                                  Depth     Result CPU time
======== ======================== ====================================== ========= ====== ========
block    ``iol_block``            2 dies, 4 blocks, 4 pages              34 cycles pass   297 s
miss     ``iol_miss_replay``      2 entries, 128 read tags               full      pass   365 s
sched    ``iol_sched_die``        1 host read ahead, MIN_RUN of 8 cycles full      pass   318 s
======== ======================== ====================================== ========= ====== ========

Block manager
-------------

The harness ``formal/iol_block_formal.sv`` runs ``iol_block`` with two dies
of four blocks of four pages. The block manager cannot be built with one die,
because its erase queue is then an ``iol_fifo`` of depth one, so the second
die is present but takes part only in initialization. Every request goes to
die 0.

It asserts, in every cycle after reset:

* No block is both free and open. A block is free while it sits in its die's
  free FIFO between the head and the tail, or is the die's drain reserve. It is
  open while a stream of its die holds it with pages left to hand out.
* Every granted page lies in a block that has been erased since reset.
* The pages of a block are granted in order from page 0, each once, and never
  past the last page, until the block is erased again.
* The two allocation response ports never answer in the same cycle.

The neighbours are modelled as follows. Allocation and victim requests hold
their valid and payload until ready, and so do count events. The watermark
registers are constant, and so are CTRL bit 0 and the wear-leveling registers.
Erase counts are two bits wide in the harness. The other queued events
(program results, erase completions, victim completions) are sent only when
their queue has room. A valid count is idle
only when it is zero, and counts stay below 16. An erase completes only after
the scheduler has taken it, once. A program result names a page that was
granted and not yet reported, in page order, on one port at a time. A victim
is finished only after it was handed out.

This is a bounded proof of 34 cycles. A die now becomes ready once its erase
walk is over with its drain reserve in place, without waiting for further free
blocks, so more of the block manager's behaviour is reachable within a given
depth than before. At 37 cycles the proof no longer finished within its CPU
limit (depth 35 alone took about 450 s, and each further cycle roughly doubles
the time), so the depth was lowered to 34. Which grants the 34 cycles reach
with the new readiness rule has not been measured with the reach task; the
earlier 37-cycle proof reached the first two grants of a block. Reuse of a
block after its erase, victim choice on a filled die and retirement after a
program failure are not covered. Two unbounded attempts with abc pdr, one of
them with the victim and power-loss ports held idle, ran ten and seven minutes
without a result. The concurrent form of the free and
open rule is in ``iol_block_chk`` (``a_open_from_free``, ``a_free_not_open``
and ``a_erase_not_free_or_open``). The page order rule has no concurrent form
in ``iol_block_chk`` yet.

Miss handler
------------

The harness ``formal/iol_miss_replay_formal.sv`` runs the waiter table and
replay engine (``iol_miss_replay``) with two entries and the full 7-bit read
tag, and models the entry states that the miss handler keeps: free, open,
closed and replaying. An entry opens and closes at will, starts its replay
when the engine picks it and is freed when the engine reports it done.

It asserts:

* Every replay names a read tag that is waiting on an entry, or a read that
  found no entry (an orphan), so no read is replayed twice and none is
  replayed that never waited.
* An entry is freed only when none of its waiters is left to be replayed,
  counting the replay on the output in that cycle, so no waiter is lost.
* An entry is freed only from its replay state.
* ``mis_dir_credit`` pulses exactly once, in the cycle after each entry is
  freed.

The event pipeline of the miss handler is modelled by two assumptions: a
waiter joins an entry that is open in that cycle or was open in the cycle
before, because the waiter is recorded one stage after the frame matched, and
a read tag is in use by at most one waiter or orphan at a time, because the
host reuses a read buffer line only after its data has returned.

This is an unbounded proof. Its cover task reaches the cycle in which an entry
is freed as its last waiter is replayed, with another read still waiting, at
cycle 7. The proof does not cover the rest of ``iol_miss`` (the fill, the L2P
lookup and the event pipeline itself), and a proof of the whole unit was not
attempted. The same properties are in ``iol_miss_chk`` (``a_waiter_unique``,
``a_replay_waiter``, ``a_free_without_waiters`` and ``a_credit_after_free``).

Die scheduler
-------------

The harness ``formal/iol_sched_die_formal.sv`` runs the state of one die
(``iol_sched_die``) and models its surroundings cycle by cycle:

* The channel arbiter picks the die within one cycle of its request (k = 1)
  and the command is issued one cycle later, as in ``iol_sched``.
* A four-entry command queue, whose head the channel takes within one cycle.
* A NAND die that answers a read within tR = 2 cycles and a suspend within
  tSUS = 2 cycles, reports suspended exactly when a program or erase was
  running, and finishes a program or erase whenever it likes.
  ``start_seen`` and ``data_done`` follow the channel taking an erase, a
  resume or a program, as in ``iol_sched``.
* A host read queue in arrival order that holds at most q + 1 reads, where
  q = 1 is the number of host reads ahead of the tracked read. Background
  reads, programs and erases arrive at will, at most one program at a time.

MIN_RUN is 8 cycles. The harness tracks one host read from the cycle it joins
the die's queue with at most q reads ahead, and asserts that it is issued
within tR x (1 + q) + tSUS + MIN_RUN + 10 = 24 cycles. The 10 cycles are the
channel and pipeline steps at k = 1. It also asserts that a host read is
issued only when one is queued and that the channel never receives a third
read or a program or erase on top of a running one.

This is an unbounded proof. Its cover task reaches the issue of the tracked
read 16 cycles after it arrived, at cycle 19. A bounded run to 60 cycles with
the bound set to 22 fails, and with 23 passes, so the worst case reached is
23 cycles. In that case the tracked read arrives just after a suspension has
taken its snapshot of the waiting host reads, so it waits for the operation to
resume and run MIN_RUN again. The operation then completes in the cycle in
which the next suspend is chosen. The suspend still goes out, and the die
waits tSUS for its answer before it serves the read.

A run by hand with k = 2 and q = 2 found a wait of 31 cycles at cycle 49,
and a bound of 36 held to cycle 59, where the run reached its time limit. That
configuration is not part of ``make formal``, because abc pdr ran fifteen
minutes on it without a result.

The proof leaves out read retries and dropped frames, the power-fail stop, a
second program queued behind a running one, and the pool and channel logic of
``iol_sched`` itself. It also takes a program's page data as loaded in the
cycle after the channel takes the command. A real page pair moves 1,024 beats
first, and the die does not suspend a program before its data is loaded, so
in the design a host read that arrives during that transfer also waits for
it. The proof assumes that the host reads of a die leave its pool in arrival
order and that the channel arbiter serves a requesting die within k cycles.
There is no concurrent SVA form of the bound in ``iol_sched_chk`` yet.
