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
| Page writer with staged page pairs, hole lines staged in bursts, CRC computed while a frame buffer fills, poison in the spare beats, reprogram on failure, no further program on a block whose program failed | built |
| Mapping with a non-blocking L2P cache (24 miss registers, at most 8 for background clients, write-back buffer, operations on one line in arrival order), compare-and-swap, valid and reader counts with back-pressure to the block manager, journal ring in DRAM, P2L | built |
| Block manager with free pools, open blocks per stream, erase, bad blocks, victim bins, drain reserve, erase counts and bad blocks kept in NAND copies of the block table, a victim start rule that counts the GC stream's room, host pacing per die | built |
| Die scheduler with per-die queues, read retry, suspend and resume, one unfinished program per die until power failure | built |
| Garbage collector, greedy and cost-benefit victims, cache-aware relocation (resident frames copied over their valid lines after a mapping check under the pin), merges, GC-stream cleaning of dirty frames, pacing per die (four GC page pairs per block below GC_LOW, idle program slots between the watermarks) | built; the steady-state target is missed (Known issues) |
| Power-fail drain with whole and packed image frames, commit record, image reload; at power failure only page pairs already commanded are kept, and every dirty frame is imaged | built |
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
(most garbage collection, drain and recovery tests and their shorter versions,
which do not fit CI's time on two cores, the read-miss bound at the CI timings,
the full wear-leveling runs and the recovery time at 90 % fill) and
the full acceptance runs (`top_accept_power_full`, `top_miss_gc_full`,
`top_write_amp_full`), which take hours. `make formal` runs the proofs,
`make model` the protocol models (not part of CI) and `make coverage` the
coverage measurement on its own. `make synth` synthesizes the
product size. Which tool runs each step is listed in `tools/README.rst`.

## Measured results

Figures measured at the test geometry (16 dies, 32 blocks of 32 pages, 64 sets)
with the fast NAND timings of the harness (tR 200, tPROG 1,200) unless the row
says otherwise. Rows measured with `make test` come from the last CI run of
this version. Rows measured with `make test-long` were run while the RTL of
this version was being finished, and the row says so where later changes to
other units followed.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | 8 cycles worst and mean over 400 hits | `make test` (`top_hit_latency`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | 95.2 % | `make test` (`top_hit_bandwidth`) |
| Hits while full-frame write bursts wait for cleaning | at most 8 cycles | 8 cycles worst over 300 hits (on the RTL of the timing changes, before the merge of this version) | `make test-long` (`top_dr11_hit_fairness`) |
| Read miss with the host reads ahead, CI timings | the specification's bound for each miss | missed: 243 of 1,598 reads served by NAND over the bound, worst 22,079 cycles against 10,900 (two reads ahead), with the reads ahead counted as the specification defines them (Known issues) | `make test-long` (`top_miss_bound`) |
| Read-around under the same bound | the specification's bound for each read | 0 of 256 over, worst 11,488 cycles against 12,900 (three reads ahead) | `make test-long` (`top_dr10_read_around`) |
| 64 misses on distinct mapping lines, collector holding its registers, die just resumed (DR-20) | the specification's bound for each read | 0 of 260 over, worst 19,434 cycles against 20,900 (seven reads ahead) | `make test-long` (`top_dr20_lookup_burst`) |
| Program stream, first to last beat of a page pair | 1,144 cycles (specification) | 1,060 mean, 1,121 worst; 64 page pairs in 185,893 cycles (0.41 per tPROG) with one unfinished program per die, the same as with two | `make test` (`top_program_rate`) |
| 64 mapping lookups that all miss the mapping cache, DRAM round trip 100 cycles | none given | 463 cycles | `make test` (`map_rate`) |
| Steady random 4 KiB writes at 90 % fill with 12 % spare area, 8 dies of 32 blocks of 4 pages | no die at GC_RESERVE after warm-up | missed: one die at the reserve for 1,128,728 of the measured cycles, the others at 2 free blocks; host writes 5.44 bytes per cycle, write amplification 3.78 | `make test-long` (`top_gc_steady`) |
| Fill close after the packet's last beat | 150 cycles | 87 cycles worst (unit testbench, DRAM always ready) | `make test` (`miss_e8_s1`, `miss_e8_s2`, `miss_e32_rel`) |
| Drain at D = 256, CI timings | 53,000 cycles | 47,309 cycles | `make test` (`top_drain_256`) |
| Drain at D = 4,096, fast timings | 45,800 cycles | 19,841 cycles | `make test` (`top_power_fail`) |
| Drain at D = 1,024 with cleaning in flight, fast timings | 17,000 cycles at every cut | 10,361, 5,380, 7,181 and 14,744 cycles; 15,892 cycles with uneven dirty lines per set; 8,254 and 14,594 cycles around a cut recovery (8 dies of 16 blocks of 8 pages) | `make test` (`top_power_cut_random`, `top_drain_uneven_1024_fast`, `top_power_fail_in_recovery_once`) |
| Drain at D = 1,024 around cut recoveries, fast timings, 8 dies of 16 blocks of 8 pages | 17,000 cycles at every cut | 5,009, 9,296 and 12,725 cycles (on the drain designer's branch before the merge of this version) | `make test-long` (`top_power_fail_in_recovery_small`) |
| Drain at D = 256 after a frame is written again while its page pair programs (DR-21), fast timings, 8 dies of 16 blocks of 8 pages | 9,800 cycles in every round | 7,822, 9,285, 9,152 and 9,506 cycles | `make test` (`top_dr21_redirty_cleaning`) |
| Drains with a suspended program and a relocation in flight, with a merge after an older image, and in the acceptance mix, small geometries, fast timings | the specification's bound | 11,799 against 12,200; 4,103 against 12,200; 15,332 and 15,103 against 17,000 (on the drain designer's branch before the merge of this version) | `make test-long` (`top_power_suspended_relocation_small`, `top_dr15_image_vs_merge_small`, `top_accept_power_small`) |
| Drain at D = 1,024, CI timings | 125,000 cycles | 111,506 cycles (before the recovery changes of this version) | `make test-long` (`top_drain_1024`) |
| Drain at D = 2,048, CI timings | 221,000 cycles | 196,521 cycles | `make test-long` (`top_drain_2048`) |
| Drain at D = 4,096, CI timings | 413,000 cycles | 366,474 cycles on the previous version, not rerun | `make test-long` (`top_drain_4096`) |
| Recovery of a blank NAND | none given | 96,035 cycles (fast timings), 351,345 cycles (CI timings) | `make test` (`top_flush`, `top_drain_256`) |
| Recovery after a flush of 1,140 frames | none given | 282,694 cycles | `make test` (`top_flush`) |
| Recovery after a drain of 256 frames, CI timings | none given | 802,356 cycles | `make test` (`top_drain_256`) |
| Recovery after a drain at D = 4,096, CI timings | none given | 3,283,967 cycles | `make test-long` (`top_drain_4096`) |
| Erase count spread with wear leveling, 8 dies of 16 blocks of 8 pages | the rule of the specification | CI version (WEAR_DELTA 1, 32 passes): peak spread 2 on every die during the hot traffic; the full run (WEAR_DELTA 2, 100 passes) passes its checks at rest with a peak spread of 5 during the hot traffic (missed, Known issues; measured before the collector's gap was removed) | `make test` (`top_wear_level`), `make test-long` (`top_wear_level_full`) |
| Synthesis at the product size, slow corner | 2.5 ns | met by the estimate before placement with 47 ps to spare; 863,071 cells, 186,626 flops, 2,754 register-file macros | `make synth` |
| Proofs | every proof passes | block manager to depth 34 (297 CPU s), miss replay unbounded (365 CPU s), die scheduler read bound unbounded (318 CPU s), beside the tests, each under a limit of 1,200 CPU s | `make ci` (`formal`), `make formal` |
| Protocol models | no error | 19 of 20 configurations as expected, on a machine at a load of about 28: the host line and mapping cache models and every counterexample passed (mapping cache 409,075 states in 45 s), and `dir_pipe` ran into the 300-second limit (80 s on an idle machine in the previous version; its model did not change) | `make model` |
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
| Host read splitter, current line into the line table's directory operation address | 47 ps | the address compare now gates only the register's valid bit; not yet seen in a run (synthesis of the host unit alone did not list the path, and `make synth` was not rerun) |
| Host read splitter, allocation pointer into the line table's retry pick | 48 ps | the age mask is registered (a refusal comes at least four cycles after its line was allocated, so a mask a cycle old is harmless); synthesis of the host unit alone no longer lists the path, its worst host table path has 110 ps; `make synth` was not rerun |
| Block manager, wear-leveling shadow RAM into the closed-block flags | 56 ps | the word read is registered before it is folded; `make synth` was not rerun |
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
| Lines of the RTL | 90 % | 98.5 % (6,956 of 7,062), lowest unit registers 95.1 % | `make ci` (coverage step over the CI test list) |
| Branches of the RTL | 90 % | 97.0 % (3,087 of 3,183), lowest unit registers 88.5 % | `make ci` |
| Cover points of the test plan | every one | 33 of 33, `iol_miss_chk.c_orphan_replay` (by `miss_e8_late_wait`) and `iol_power_chk.c_stop_before_open` (by `top_power_fail_in_recovery_once`) among them | `make ci` |

Verilator counts no continuous assignment, so the line figure leaves those out.

## Known issues

Every test that fails for a known reason is listed with its reason in
`dv/known_issues.list`, and it still runs in `make test` or `make test-long`.
In short:

| Issue | Effect |
| --- | --- |
| Journal pages and checkpoints in NAND are not built | recovery scans every used block, so its time grows with the data in NAND (about three minutes for a full NAND at the product size, by arithmetic); flush_ack does not wait for a journal page, and the erase gate of the journal is not needed by this recovery and is not built. The block table is in no checkpoint, so erase counts restart at every reset and a retired block is taken into use again: `top_block_table_reset` (8 dies of 16 blocks of 8 pages) now opens the host port after a flush and a reset and reads every frame back, but 128 of 128 erase counts differ after the reset and the retired block is allocated again |
| DR-22 not reached | `top_dr22_drain_gc_busy` never has a program in every array at power_fail: host cleaning keeps at most 12 of 16 dies programming, and once the collector has a victim, host cleaning falls to one to four dies, so the case of the review is not tested at the top level |
| Power failure details | a kept page pair whose program fails during the drain is dropped, which only the page writer's testbench (`pgw_seed1`) reaches; `drain_done` does not wait for a kept page pair on a die that gets no image page, so a reset right after `drain_done` can cut that program (its frames are in the image); the one host line operation already offered to the directory at `pwr_stop` is still let through, and if the directory held it back until the sweep had passed its set, its write could be acknowledged without being imaged (not seen in a test); after `pwr_stop` any second program may queue behind the one in a die's array, not only image programs |
| Read-miss bound at the CI timings | `top_miss_bound` (long list): 243 of 1,598 reads served by NAND over the bound, worst 22,079 cycles against 10,900. In the traced miss two younger read-arounds reached the die first, because entries and read-arounds do not hold each other, and its R then waited behind an older read of its AXI ID. The scheduler merges the four channels into one read stream to the miss handler, so up to about fifteen other packets can be ahead of a miss instead of the channel's own. `top_miss_gc` was not rerun |
| Garbage collector tests not run on this RTL | the long versions of the collector tests were not run on the RTL of this version. The read-back stalls once seen in `top_dr16_dirty_victim` and `top_dr17_partial_valid` (64 reads outstanding) were not reproduced; a scheduler deadlock found and fixed in this version (a program suspended while the die's next program command was still to be sent) gives the same symptom, but that this was their cause is not shown |
| `top_gc_small` | since a die holds one unfinished program and the page writer streams one page pair at a time, the CI version's 2,000 operations leave 162 page pairs in NAND and the pool at GC_LOW, so no block is reclaimed and the test fails; the collector tests that drive a die to its reserve reclaimed blocks on the same RTL, and the cause is not traced further |
| Pacing per die built in part | the block manager holds host page pairs below GC_LOW while the die has a victim in progress, and collection has no time gap. A complete rule (host page pairs below GC_LOW wait for a number of GC page pairs that grows with the deficit; between the marks GC only uses idle program slots) was built for this version and not committed, because with it `top_gc_steady` kept every die at the reserve (write amplification 4.6 to 6.0, host writes 3.3 to 4.5 bytes per cycle), and two of its versions stopped all progress when a GC allocation refused on a die without a free block was retried ahead of every host allocation. `top_gc_steady` still has a die at GC_RESERVE for most of its measurement |
| Wear leveling while hot traffic runs | `top_wear_level_full` passes its checks at rest, but the erase count spread peaked at 5 against WEAR_DELTA 2 during the hot traffic, because the host hold does not engage for forced moves while a die has GC_LOW free blocks or more |
| Paths with less than 100 ps of slack before placement | the drain CRC path of the last synthesis run and two paths of the run before it have no pipeline stage or written reason yet, and the three paths that got a stage in this version were not seen in a run of the whole design (Measured results); the estimate lists only four paths of each kind, so further paths under 100 ps may not be shown |
| Count events of one block | the count queue has back-pressure now, but the block manager takes about one count event per 4 cycles for a block that changes bins on every event, so such a burst stalls the mapping pipeline |
| Relocated frames are read twice from NAND | the collector reads every valid frame's spare beats before its probe and the page writer reads the holes again; for merged and fully dirty frames the first read is not needed |
| Journal and checkpoint tests | the tests written for the journal and checkpoints (`top_flush_durable`, `top_ckpt_cycle`, `top_recovery_after_drain_ckpt`, `top_power_fail_early`, `top_recovery_fill` and their long versions) run in `make test-long` and fail on this design, which builds neither |
| Sequence limit | the page writer has the input that holds fresh sequence numbers below the journal's durable limit, tied to all ones until the journal writer exists |
| Area | the directory's and mapping's two-port RAMs and the wear-leveling shadow table map to 2,754 small register-file macros at the product size |
| CI time | The last `.ci/run`, on a fresh clone with an empty HOME on 8 cores, took 43 minutes against the half hour aimed at, and ended with 191 passed and 2 failed: lint 26 in 62 s (62 CPU s); test 99 passed and 1 failed in 2,514 s (13,167 CPU s); planted faults 27 passed and 1 failed in 2,398 s beside the other steps (3,584 CPU s); proofs 3 in 1,860 s beside the tests (981 CPU s); coverage report 35 in 17 s; elab 1 in 4 s. The failures were `top_gc_small` (listed since, see its row) and the planted fault M25, whose equivalence check could not partition the page writer because a function called from two processes was not automatic; the function is automatic now, and M25 was then run alone (see the planted-fault table). The full `.ci/run` was not repeated after these two changes. The run took 17,808 CPU seconds, so 2 cores would need at least about 148 minutes, above CI's 120-minute limit. The longest step was the run of `top_wear_level`, 1,084 s, 30 % of the runner's 3,600-second step limit |
