# Iolite-FTL

Iolite-FTL is a persistent memory bridge. It presents NAND flash as
byte-addressable memory behind a 256-bit AXI4 slave port, keeps a write-back
cache of 4 KiB frames in DRAM behind a 256-bit AXI4 master port, maps logical
frames to NAND pages, and drives four NAND channel controllers. The RTL is
hand-written Verilog-2005 for one 400 MHz clock on ASAP7.

```
             host AXI4 slave (256 bit)                          APB4, irq
                      |                                             |
               +-------------+      +---------------+         +-----------+
               |  iol_host   |----->|    iol_dir    |         | iol_regs  |
               +-------------+      +---------------+         +-----------+
                  ^      ^            |    |      ^
                  |      |   hits     |    | miss | fill commit, close
                  |      |            v    v      |
                  |   +-----------+  +-----------+      +-------------+
                  +---| iol_dram  |<-| iol_miss  |----->|   iol_map   |
                      +-----------+  +-----------+      +-------------+
                        |    ^             |                  |
         DRAM AXI4 <----+    |             |            +-------------+
         master             |   +---------------+       |  iol_block  |
                            +---| iol_page_writer|<-----+-------------+
                            |   +---------------+         ^    |
                      +-----------+   ^    |              |    |
                      | iol_evict |   |    |       +--------+  |
                      +-----------+   +----|-------| iol_gc |  |
                                           |       +--------+  |
                      +-----------+        v                   v
  power_fail,    ---->| iol_power |-->+-------------------------------+
  drain_done          +-----------+   |           iol_sched           |
                                      +-------------------------------+
                                          |       |       |       |
                                        NAND channels 0 to 3 (command,
                                        completion, write and read streams)
```

The garbage collector and the power-loss unit also reach the directory, the
DRAM port and the mapping. The lines are left out of the drawing.

## Features

| Feature | State |
| --- | --- |
| AXI4 slave, INCR and WRAP bursts, per-ID order, same-line ordering, SLVERR and DECERR; reads and writes split by separate engines | built |
| Frame directory, 16 ways, per-line valid and dirty masks, PLRU, pipelined lookup with bypass | built |
| Miss handler, 32 frame entries, per-line fills, read-around, poison per beat, bounded stale re-lookup | built |
| DRAM port with host-first arbitration, beat-counted fairness, line hazards, poison map | built |
| Evictor with frame and line budgets, demand cleaning and persistence-flush sweep | built |
| Page writer with staged page pairs, hole lines staged in bursts, CRC computed while a frame buffer fills, poison in the spare beats, reprogram on failure | built |
| Mapping with L2P cache, compare-and-swap, valid and reader counts, journal ring in DRAM, P2L | built |
| Block manager with free pools, open blocks per stream, erase, bad blocks, victim bins, drain reserve, erase counts | built; erase counts restart at every reset |
| Die scheduler with per-die queues, read retry, suspend and resume, one unfinished program per die | built |
| Garbage collector, greedy and cost-benefit victims, cache-aware relocation, merges, GC-stream cleaning of dirty frames | built; some top-level tests still fail or were not run to an end (Known issues) |
| Power-fail drain with whole and packed image frames, commit record, image reload | built |
| Recovery after every reset | built as a scan of every used block, drain blocks read once by the image reload; journal pages and checkpoints in NAND are not built |
| APB4 registers, error log, interrupts, recovery status, GC counters, latency histograms | built |
| Static wear leveling (forced victims, worn blocks handed out last, erase count in BLOCK_INFO) | built |

The interface, register map and NAND channel contract are specified in
`doc/interface.rst`. The unit channels are described in
`doc/microarchitecture.rst`, the review of the plan in `doc/design_review.rst`,
the protocol models in `doc/protocol_models.rst` and the test plan in
`doc/testplan.rst`. Software sees the registers through `sw/iol_regs.h`.

## Building and testing

The test command is:

```
make ci
```

It runs `lint`, then `test`, the coverage report, `formal` and `elab`, with
`mutants` at a lower priority beside them from the end of lint to the end of
the run. It prints each step's progress, wall time and CPU time, and ends with
a line `N passed, N failed`. The tests of the CI list are built with coverage,
so the coverage step only merges and judges their data. Tests that differ only
in their plusargs share one build. `.ci/run` installs what the flow needs and
calls it.
Each step can be run alone. `make test` runs the list in `dv/tests.list`, the
unit tests and the top-level tests that take minutes. `make test-long` runs
`dv/tests_long.list`: the top-level tests that run for millions of cycles
(most garbage collection, drain and recovery tests, the read-miss bound at the
CI timings, the full wear-leveling runs and the recovery time at 90 % fill) and
the full acceptance runs (`top_accept_power_full`, `top_miss_gc_full`,
`top_write_amp_full`), which take hours. `make formal` runs the proofs,
`make model` the protocol models (not part of CI) and `make coverage` the
coverage measurement on its own. `make synth` synthesizes the
product size. Which tool runs each step is listed in `tools/README.rst`.

## Measured results

Figures measured at the test geometry (16 dies, 32 blocks of 32 pages, 64 sets)
with the fast NAND timings of the harness (tR 200, tPROG 1,200) unless the row
says otherwise. Rows measured with `make test` come from the CI run of the
committed RTL. Rows measured with `make test-long` were run while the RTL of
this version was being finished, and the row says so where later changes to
other units followed.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | 8 cycles worst and mean over 400 hits | `make test` (`top_hit_latency`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | 95.2 % | `make test` (`top_hit_bandwidth`) |
| Hits while full-frame write bursts wait for cleaning | at most 8 cycles | 8 cycles worst over 300 hits (before the last collector, page writer and power changes) | `make test-long` (`top_dr11_hit_fairness`) |
| Read miss with the host reads ahead, CI timings | the specification's bound for each miss | 9,130 cycles where the harness allows 8,900; a trace showed two older misses of the same die ahead of it, for which the specification allows 10,900 (the harness count of reads ahead is a known issue) | `make test-long` (`top_miss_bound`) |
| Read-around under the same bound | at most 8,900 cycles | 9,593 cycles (missed; same RTL) | `make test-long` (`top_dr10_read_around`) |
| Program stream, first to last beat of a page pair | 1,144 cycles (specification) | 1,060 mean, 1,121 worst | `make test` (`top_program_rate`) |
| Cost of one program per die (no cache program) | none given | 64 page pairs flushed in 187,477 cycles, as before the change; 2,304 frames of eviction writes took 443,317 cycles against 437,454 before (1.3 % more) | `make test` (`top_program_rate`, `top_eviction`) |
| Fill close after the packet's last beat | 150 cycles | 87 cycles worst (unit testbench, DRAM always ready) | `make test` (`miss_e8_s1`, `miss_e8_s2`, `miss_e32_rel`) |
| Drain at D = 256, CI timings | 53,000 cycles | 47,309 cycles (one program per die, before the page writer's final command rule) | `make test` (`top_drain_256`) |
| Drain at D = 4,096, fast timings | 45,800 cycles | 17,672 cycles (the run then lost a line, Known issues) | `make test` (`top_power_fail`) |
| Drain at D = 1,024 with cleaning in flight, fast timings | 17,000 cycles at every cut | 12,021, 9,814, 14,032 and 15,425 cycles | `make test` (`top_power_cut_random`) |
| Drain at D = 1,024 around cut recoveries, fast timings | 17,000 cycles at every cut | 5,238, 10,399, 16,988, 13,718 and 16,891 cycles, and 5 cycles for the two power failures during recovery | `make test-long` (`top_power_fail_in_recovery`) |
| Drain at D = 1,024, CI timings | 125,000 cycles | 111,506 cycles (before the recovery changes of this version) | `make test-long` (`top_drain_1024`) |
| Drain at D = 2,048, CI timings | 221,000 cycles | 196,521 cycles | `make test-long` (`top_drain_2048`) |
| Drain at D = 4,096, CI timings | 413,000 cycles | 364,823 cycles (one program per die, before the page writer's final command rule; the run was stopped during its recovery, so its read-back was not run) | `make test-long` (`top_drain_4096`) |
| Recovery of a blank NAND | none given | 96,035 cycles (fast timings), 351,345 cycles (CI timings) | `make test` (`top_flush`, `top_drain_256`) |
| Recovery after a flush of 1,140 frames | none given | 283,343 cycles | `make test` (`top_flush`) |
| Recovery after a drain of 256 frames, CI timings | none given | 802,356 cycles | `make test` (`top_drain_256`) |
| Recovery after a drain at D = 4,096, CI timings | none given | 3,283,967 cycles | `make test-long` (`top_drain_4096`) |
| Erase count spread with wear leveling, 8 dies of 16 blocks of 8 pages | the rule of the specification | CI version (WEAR_DELTA 1, 32 passes): peak spread 2 on every die during the hot traffic, 9 of 72 cold blocks moved; the full run (WEAR_DELTA 2, 100 passes) moved all 72 cold blocks with a peak spread of 5 on the previous version and has not been run with its final check at rest (Known issues) | `make test` (`top_wear_level`), `make test-long` (`top_wear_level_full`) |
| Synthesis at the product size, slow corner | 2.5 ns | met by the estimate before placement with 47 ps to spare; 863,071 cells, 186,626 flops, 2,754 register-file macros | `make synth` |
| Proofs | every proof passes | block manager to depth 37 in 245 to 287 s, miss replay (unbounded) in 277 and 290 s and once over 300 s, die scheduler read bound (unbounded) in 108 to 248 s, run side by side with a limit of 600 s each (300 s before, when a CI run of this version timed out on two proofs) | `make formal` |
| Protocol models | no error | not run on this version; the models did not change, and their last run gave 15 configurations as expected | `make model` |
| Top-level simulation speed, test geometry | none given | 5,357 to 6,071 cycles per CPU second without coverage (`top_smoke`, `top_hits`, `top_eviction`, `top_power_fail`; 5,250 to 5,460 before the build changes of this version) and 3,250 to 3,591 with coverage (`top_smoke`, `top_hits`), at a load of 30 to 50 on 8 cores | the binaries of `make test` and `make test COVERAGE=1`, run with their arguments (summary line) |
| Write amplification at 90 % fill with 12 % spare area | none given | not measured | `make test-long` (`top_write_amp_full`) |

The synthesis figure is an estimate before placement, and it lists only the
four latest paths of each kind. The paths that had less than 100 ps of slack
in the previous version have a pipeline stage now. WREADY is taken from
registers, with 271 ps of slack in the last run against 82 ps before. The line
table takes a new refusal into its retry pick through a register of its own.
The miss handler picks the oldest entry of each port into a register a cycle
before its request registers load. The image reload registers the home's
sequence number before its 64-bit compare, and the host computes the write and
read latencies a cycle after the B pick and the first R beat. Of these, only
the retry pick is among the latest paths of the last run, now from the
allocation pointer instead of the directory response. Because that run lists
paths between registers only down to 64 ps of slack, it does not show whether
each of the others has reached 100 ps.

These paths have less than 100 ps of slack in the last `make synth` run:

| Path | Slack | State |
| --- | --- | --- |
| Host read splitter, current line into the line table's directory operation address | 47 ps | no pipeline stage or written reason yet |
| Host read splitter, allocation pointer into the line table's retry pick | 48 ps | no pipeline stage yet; the pointer's age mask could be registered, but whether a line allocated two cycles ago can already be refused has not been checked |
| Block manager, wear-leveling shadow RAM into the closed-block flags | 56 ps | no pipeline stage yet |
| Power-loss drain, CRC buffer into the commit record CRC | 64 ps | no pipeline stage yet |
| Host AR inputs into the read splitter's conflict flags | 77 to 94 ps | not pipelined, because a stage there would add a cycle to every read hit, and hits already take the 8 cycles that the specification allows |

The run before the read latency stage listed other paths under 100 ps
instead: the directory's stage-2 forwarded data into its stage-3 response
dirty mask (59 ps), the read latency (64 ps) and the block manager's stage-1
die into the read enable of the block table RAM (66 ps). Paths whose logic did
not change come and go between runs, so the estimate varies by more than the
40 ps seen before. Place and route, the equivalence check of the routed
netlist and the gate-level test (`make pnr`) are not built.

| Coverage | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lines of the RTL | 90 % | 98.6 % (6,569 of 6,664), lowest unit power 94.5 % | `make ci` (coverage step over the CI test list) |
| Branches of the RTL | 90 % | 96.8 % (2,917 of 3,012), lowest unit registers 88.5 % | `make ci` |
| Cover points of the test plan | every one | 28 of 30; `iol_miss_chk.c_orphan_replay` and `iol_power_chk.c_stop_before_open` were never hit (Known issues). The CI test `miss_e8_late_wait` added since hits `c_orphan_replay` (39 times in a coverage run of that test alone, judged by the coverage script); the whole list was not run again | `make ci`; `make test COVERAGE=1 TESTS=miss_e8_late_wait` |

Verilator counts no continuous assignment, so the line figure leaves those out.

## Known issues

Every test that fails for a known reason is listed with its reason in
`dv/known_issues.list`, and it still runs in `make test` or `make test-long`.
In short:

| Issue | Effect |
| --- | --- |
| Journal pages and checkpoints in NAND are not built | recovery scans every used block, so its time grows with the data in NAND (about three minutes for a full NAND at the product size, by arithmetic); flush_ack does not wait for a journal page, and the erase gate of the journal is not needed by this recovery and is not built |
| Garbage collector top-level tests | `top_gc`, `top_dr8_reserve` and `top_dr17_resident_uncorr` pass now (the last two after harness faults were fixed); `top_dr16_dirty_victim` passed on the RTL before the latest collector changes (the read-back stall listed earlier did not recur) and was not run on this RTL; `top_miss_gc` missed the read bound while GC runs on the previous RTL and was not rerun; `top_r2_2_merge_cas`, `top_r2_6_gc_durable`, `top_dr15_merge_seq` and `top_write_amp` have not been run to an end on this RTL |
| Power-loss tests not run to an end on this RTL | `top_power_suspended_relocation`, `top_accept_power`, `top_r2_3_no_stale_copy`, `top_dr15_image_vs_merge`, `top_dr13_journal_gate`, three drain-bound variants; `top_power_reserve_budget` stops before its drain because the free pool never reaches the reserve with GC off |
| Line lost after a power failure | `top_power_fail` reads zero for one acknowledged line after recovery since the page writer's power stop was added. Runs with and without the drain split show that the page writer change loses it, and its cause is not found yet. This is a data loss, so the page writer change is not ready for a release |
| Read-miss bound at the CI timings | `top_miss_bound` reports 9,130 cycles against 8,900, but a cycle-by-cycle trace showed two older misses of the same die ahead of that read, where the specification's bound is 10,900: the harness counts the reads ahead only at the NAND port, where a die holds two host reads, and this count is not fixed yet. Read-arounds missed by 693 cycles on the previous RTL (not rerun), because the mapping serves the miss handler's lookups one at a time |
| Wear leveling while hot traffic runs | the erase count spread stayed above WEAR_DELTA until every cold block at the lowest count had moved, when forced moves were paced at one group per 4,096 cycles; collection now has no time gap, and the wear tests were not rerun on this RTL |
| Paths with less than 100 ps of slack before placement | four paths of the last synthesis run and two of the run before it have no pipeline stage or written reason yet (Measured results); the estimate lists only four paths of each kind, so further paths under 100 ps may not be shown |
| Block manager count events | the block manager takes count events for one block at most every other cycle, and its 16-entry count queue has no back-pressure, so a burst of events for a single block at the mapping's full rate could overflow it; seen only in a unit test with its own traffic |
| Journal and checkpoint tests | the tests written for the journal and checkpoints (`top_flush_durable`, `top_ckpt_cycle`, `top_recovery_after_drain_ckpt`, `top_power_fail_early`, `top_recovery_fill` and their long versions) run in `make test-long` and fail on this design, which builds neither |
| Sequence limit | the page writer has the input that holds fresh sequence numbers below the journal's durable limit, tied to all ones until the journal writer exists |
| Area | the directory's and mapping's two-port RAMs and the wear-leveling shadow table map to 2,754 small register-file macros at the product size |
| CI time | The last `.ci/run` on a fresh clone, before the build and coverage changes of this version, ended with 171 passed and 1 failed (`top_power_cut_random`, listed since) in about 49 minutes on 8 cores: lint 50 s, test with coverage 2,598 s and 11,541 CPU s, the planted faults beside it in 1,971 s and 3,129 CPU s, coverage report 15 s, proofs 277 s, elab 3 s. The build changes of this version (generated code at -O1, runtime library at -O2, coverage of the RTL only) were measured on a sample and not on the whole list (test plan, section Simulation speed). Scaled part by part, a run needs about 12,000 CPU seconds: test with coverage about 9,000, planted faults about 2,100, proofs about 840 and lint about 100. That is about 100 minutes on 2 cores, within the 120-minute limit, and about 36 minutes on 8 cores, above the half hour aimed at, because the longest top-level runs with coverage, which end the test step, did not get faster. The top-level coverage builds, the longest steps of that run (33 % of the runner's 3,600-second step limit), take about a third of their former CPU time, measured on the build of the main test geometry |
