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
| DRAM port with host-first arbitration, beat-counted fairness, line hazards, poison map, error responses logged | built |
| Evictor with frame and line budgets, demand cleaning and persistence-flush sweep | built |
| Page writer with staged page pairs, hole lines staged in bursts, CRC computed while a frame buffer fills, poison in the spare beats, a fresh sequence number for each frame of new data when its job is taken, reprogram on failure, no further program on a block whose program failed | built |
| Mapping with a non-blocking L2P cache (24 miss registers, at most 8 for background clients, write-back buffer, operations on one line in arrival order), compare-and-swap, valid and reader counts with back-pressure to the block manager, journal ring in DRAM, P2L | built |
| Block manager with free pools, open blocks per stream, erase, bad blocks, victim bins, drain reserve, erase counts and bad blocks kept in NAND copies of the block table, a victim start rule that counts the GC stream's room, host pacing per die | built |
| Die scheduler with per-die queues, read retry, suspend and resume, one unfinished program per die until power failure | built |
| Garbage collector, greedy and cost-benefit victims, cache-aware relocation (resident frames copied over their valid lines after a mapping check under the pin), merges, GC-stream cleaning of dirty frames, pacing per die (four GC page pairs per block below GC_LOW, idle program slots between the watermarks) | built; the steady-state target is missed (Known issues) |
| Power-fail drain with whole and packed image frames, commit record, image reload; at power failure only page pairs already commanded are kept, every dirty frame is imaged, and a die holds one unfinished drain page pair at a time | built |
| Recovery after every reset | built as a scan of every used block, drain blocks read once by the image reload; journal pages and checkpoints in NAND are not built |
| APB4 registers with field-sized registers and fixed DRAM region bases, an error log that takes every unit's entries in the cycle they arrive, interrupts, recovery status, GC counters, latency histograms | built |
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

`make pnr` runs outside CI and lays the design out unit by unit, because the
top has about a million cells, far past the 40,000 cells up to which a block
is laid out whole. Each unit of `syn/units.mk` is synthesized, placed and
routed by the OpenROAD flow scripts with one configuration (`syn/layout.mk`)
and the constraints of the top (`syn/constraints.sdc`), so every port of a
unit has the top's minimum and maximum delays, and timed at the slow and fast
corners. A unit passes when every net is routed, the router reports no DRC
violation, no setup or hold slack is negative at either corner, and its routed
netlist is proved equal to its RTL. Beside the layouts, the top is synthesized
at the small test geometry, runs the top-level test
`top_dr17_partial_valid_short` as a netlist, and is checked to leave reset
with every control output known when it starts from unknown values. The
target prints a line for each unit and check, ends with `N passed, N failed`
and fails if any check failed. It needs `FLOW_HOME` (the flow scripts),
runs three jobs at a time (`PNR_JOBS`) and leaves its results in `build/pnr/`.

Every unit is laid out at the product size except three, whose tables would
map to hundreds or thousands of register-file macros at that size: the
directory is laid out with 64 sets, and the mapping and the block manager at
the small test geometry of 8 dies of 16 blocks of 8 pages. The top's own
logic, the power-stop register and the gate that stops host operations at the
directory, is not laid out on its own.

## Measured results

Figures measured at the test geometry (16 dies, 32 blocks of 32 pages, 64 sets)
with the fast NAND timings of the harness (tR 200, tPROG 1,200) unless the row
says otherwise. Rows measured with `make test` come from the CI run of the
previous version. This version changed the unit-level timing of the DRAM port,
page writer, collector, mapping and power-loss units, and its CI run passed the
same rows, but their figures were not copied from it. Rows measured with `make test-long` were run while the RTL of
this version was being finished, and the row says so where later changes to
other units followed.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | 7 cycles worst and mean over 400 hits that start at a line's first beat | `make test` (`top_hit_latency`) |
| Read hits that start at a line's second beat (1-beat and 2-beat INCR, 2-beat WRAP), DRAM latency 10 to 40 cycles | at most 8 cycles | 7 cycles worst and mean over 600 hits | `make test` (`top_hit_second_beat`) |
| Read hits of 1 or 2 beats from either beat, two at a time on different line offsets, with a DRAM of 10 to 40 cycles that reorders IDs and interleaves their beats | at most 8 cycles | 8 cycles worst (one beat from beat 1), 7 for the other kinds, over 800 hits | `make test` (`top_hit_interleave`) |
| Read hits on frames with poisoned beats, one at a time, DRAM of 10 to 40 cycles that reorders IDs, against the longer of the line and poison map reads | at most 8 cycles | 8 cycles worst over 300 hits, 296 of them served with a cached poison map (7 cycles) and 4 with a map read (8 cycles) | `make test` (`top_poison_hit_order`) |
| Read hits on frames with poisoned beats, eight in flight, AR offered every cycle | at most 8 cycles | 8 cycles worst, mean 7.09, over 400 hits, all with a cached poison map | `make test` (`top_poison_hit_concurrent`) |
| Read hits back to back, up to 64 in flight, DRAM of 10 to 40 cycles returning bursts whole: one beat from beat 1, one beat from beat 0, whole lines | at most 8 cycles | 7 cycles worst and mean for each kind over 600 hits | `make test` (`top_hit_load_whole`) |
| The same three loads with a DRAM that interleaves beats of different IDs | at most 8 cycles | 7 cycles worst and mean for each kind over 600 hits | `make test` (`top_hit_load_interleave`) |
| Hits of eight shapes (1- to 4-beat INCR, 2- and 4-beat WRAP) at a tenth of the port, up to 16 in flight | at most 8 cycles | 8 cycles worst, mean 7.07, over 600 hits | `make test` (`top_hit_load_shapes`) |
| One-beat reads of either beat, up to 64 in flight, DRAM of 10 to 200 cycles that interleaves | every beat equal to the reference model | 2,000 of 2,000 beats on each of four seeds | `make test` (`top_stale_slot` to `top_stale_slot_seed4`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | 99.6 % | `make test` (`top_hit_bandwidth`) |
| Hits while full-frame write bursts wait for cleaning | at most 8 cycles | 8 cycles worst over 300 hits (on an earlier RTL, not rerun) | `make test-long` (`top_dr11_hit_fairness`) |
| Read miss with the host reads ahead, CI timings | the specification's bound for each miss | missed: 178 of 2,000 reads over the bound (1,575 served by NAND), worst 17,582 cycles against 20,900 (seven reads ahead), largest excess 6,706 cycles (Known issues) | `make test-long` (`top_miss_bound`) |
| Read misses while the collector runs, CI timings | the specification's bound for each miss | missed: 51 of 2,158 reads over the bound (2,008 served by NAND), largest excess 9,168 cycles, 4 blocks erased during the measurement | `make test-long` (`top_miss_gc`) |
| Acceptance run of the read-miss bound, at least 20,000 misses under random writes that keep the collector busy, CI timings | the specification's bound for each miss | missed: 429 of 20,684 reads over the bound (19,954 served by NAND), worst 25,974 cycles against 10,900, 41 blocks erased, 37,351,352 cycles (6,183 CPU s), run on the RTL before the miss entries and read-arounds took one age order, not rerun | `make test-long` (`top_miss_gc_full`) |
| Read-around under the same bound | the specification's bound for each read | 0 of 256 over, worst 11,489 cycles against 12,900 | `make test-long` (`top_dr10_read_around`) |
| 64 misses on distinct mapping lines, collector holding its registers, die just resumed (DR-20) | the specification's bound for each read | 0 of 260 over, worst 19,434 cycles against 20,900 (seven reads ahead) | `make test-long` (`top_dr20_lookup_burst`) |
| Program stream, first to last beat of a page pair | 1,144 cycles (specification) | 1,056 mean, 1,121 worst; 80 page pairs in 271,205 cycles (0.35 per tPROG) with one unfinished program per die. A trial build that allowed two gave the same rate on an earlier version of this test | `make test` (`top_program_rate`) |
| 64 mapping lookups that all miss the mapping cache, DRAM round trip 100 cycles | none given | 463 cycles | `make test` (`map_rate`) |
| Steady random 4 KiB writes at 90 % fill with 12 % spare area, 8 dies of 32 blocks of 4 pages | no die at GC_RESERVE after warm-up | missed: a die at the reserve for 979,950 of 979,944 measured cycles; host writes 6.27 bytes per cycle, write amplification 3.617, per-die free counts 1 to 3 (Known issues) | `make test-long` (`top_gc_steady`) |
| The same on 8 dies of 64 blocks of 4 pages, GC_LOW 4, GC_HIGH 6, GC_RESERVE 1 | no die at GC_RESERVE after warm-up | missed: a die at the reserve for 1,811,265 of 1,896,012 measured cycles; 6.48 bytes per cycle, write amplification 2.764, every die collected 19 to 27 blocks (Known issues) | `make test-long` (`top_gc_steady_64`) |
| Write amplification, random writes with the collector running, 16 dies of 32 blocks of 32 pages | none given | 1.062 from the NAND ports, 1.136 from the GC counters (GC_FRAMES 2,032, HOST_FRAMES 14,966; not at the acceptance fill), on the RTL before this version's page writer and drain changes | `make test-long` (`top_write_amp`) |
| Fill close after the packet's last beat | 150 cycles | 87 cycles worst (unit testbench, DRAM always ready) | `make test` (`miss_e8_s1`, `miss_e8_s2`, `miss_e32_rel`) |
| Drain at D = 256, CI timings | 53,000 cycles | 47,461 cycles | `make test` (`top_drain_256`) |
| Drain at D = 4,096, fast timings | 45,800 cycles | 21,272 cycles | `make test` (`top_power_fail`) |
| Drain at D = 1,024 with cleaning in flight, fast timings | 17,000 cycles at every cut | 10,364 and 5,383 cycles (`top_power_cut_random`); 8,257 and 14,564 cycles around a cut during recovery (`top_power_fail_in_recovery_once`); 8,257, 12,649 and 14,044 cycles with the DRAM stalling during recovery (`top_power_fail_in_reload`); 15,066 and 15,193 cycles in the acceptance mix on 256 frames (`top_accept_power_short`); 15,733 cycles with uneven dirty lines per set (`top_drain_uneven_1024_fast`) | `make test` |
| Drains with the collector running, 8 dies of 16 blocks of 8 pages, fast timings | the specification's bound | 5,473 cycles against 12,200 after GC relocated frames (`top_r2_3_no_stale_copy_small`); 5,948 against 12,200 with a merge after an older image (`top_dr15_image_vs_merge_small`); 11,139 against 12,200 with a suspended program and a relocation in flight (`top_power_suspended_relocation_short`, seed 1; seed 2 by hand gave 12,063 on the RTL before the DRAM port's wider background ID field, not rerun); 3,775 against 9,800 with the free pool at the reserve (`top_power_reserve_budget_small`) | `make test` |
| Drain after an image page pair's program fails, D = 384, tPROG 60,000, 8 dies of 16 blocks of 8 pages | 305,000 cycles | 247,443 cycles, no program of the failed block, the other 376 frames read back | `make test` (`top_drain_image_fail`) |
| Drain at D = 256 after a frame is written again while its page pair programs (DR-21), fast timings, 8 dies of 16 blocks of 8 pages | 9,800 cycles in every round | 7,828 and 9,163 cycles | `make test` (`top_dr21_redirty_cleaning`) |
| Drain with a program in every array and the collector busy (DR-22), 8 dies, tPROG 40,000 | 165,000 cycles at D = 256, 1,365,000 at D = 4,096 | 81,062 cycles at D = 256 (16 blocks of 8 pages); 437,873 and 434,129 cycles at D = 4,096 (32 blocks of 16 pages, two seeds); all measured on the RTL before pacing per die was merged, after which the D = 256 row no longer reaches its case (Known issues) | `make test` (`top_dr22_drain_gc_busy_256_dies8`), `make test-long` (`top_dr22_drain_gc_busy_4096_dies8`, `_seed4`) |
| Drains of sparse and uneven frames | the specification's bound | 32,221 cycles against 45,800 at D = 4,096 (`top_drain_sparse_4096_short`, fast timings); 23,836 against 26,600 at D = 2,048 (`top_drain_uneven_2048_fast`) | `make test` |
| Drains at the test geometry, fast timings | the specification's bound | 5,686 cycles against 12,200 with a suspended program and a relocation in flight (`top_power_suspended_relocation`, on an earlier RTL and before its reads swept the displaced frames, not rerun); 15,056 and 15,425 against 17,000 in the acceptance mix (`top_accept_power`) | `make test-long` |
| Drains at D = 1,024, 2,048 and 4,096, CI timings | 125,000, 221,000 and 413,000 cycles | 111,425 cycles with uneven lines at D = 1,024 (`top_drain_uneven_1024`), 197,239 at D = 2,048 (`top_drain_uneven_2048`), 49,447 with sparse frames at D = 4,096 (`top_drain_sparse_4096`), on the RTL of an earlier version; 364,825 at D = 4,096 with whole frames on this version's drain (`top_drain_4096`) | `make test-long` |
| Recovery after a drain of 256 frames, CI timings | none given | 764,934 cycles | `make test` (`top_drain_256`) |
| Recovery after a drain at D = 4,096, fast timings | none given | 449,003 cycles | `make test` (`top_power_fail`) |
| Recovery of a blank NAND | none given | 96,046 cycles (fast timings) | `make test` (`top_flush`) |
| Recovery after a flush of 1,140 frames | none given | 303,836 cycles | `make test` (`top_flush`) |
| Erase count spread with wear leveling, 8 dies of 16 blocks of 8 pages | the rule of the specification | CI version (WEAR_DELTA 1, 32 passes): peak spread 2 on every die during the hot traffic; the full run (WEAR_DELTA 2, 100 passes) passes its checks at rest, with a peak spread of 6 during the hot traffic (missed, Known issues) | `make test` (`top_wear_level`), `make test-long` (`top_wear_level_full`) |
| Synthesis at the product size, slow corner | 2.5 ns | met by the estimate before placement with 24 ps to spare; 1,128,424 cells, 208,636 flops | `make synth` |
| Proofs | every proof passes | block manager to depth 34 (106 CPU s), miss replay unbounded (158 CPU s), die scheduler read bound unbounded (63 CPU s), beside the tests, each under a limit of 900 CPU s a process and 2,400 s of wall time |  `make ci` (`formal`), `make formal` |
| Protocol models | no error | 19 of 20 configurations as expected in the last run, which was not repeated for this version because no model changed, on a machine at a load of about 28: the host line and mapping cache models and every counterexample passed (mapping cache 409,075 states in 45 s), and `dir_pipe` ran into the 300-second limit (80 s on an idle machine in the previous version; its model did not change) | `make model` |
| Top-level simulation speed | none given | 3,548 to 5,236 cycles per CPU second with coverage over the 87 top-level rows of the last CI run (median 4,069), with the runs of planted faults and proofs sharing the 8 cores | the binaries of `make test COVERAGE=1` (summary line of each run) |

| Coverage | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lines of the RTL | 90 % | 98.7 % (7,865 of 7,967), lowest unit power-loss 95.8 % | `make ci` (coverage step over the CI test list) |
| Branches of the RTL | 90 % | 97.9 % (3,505 of 3,579), lowest unit power-loss 94.3 % | `make ci` |
| Cover points of the test plan | every one | 36 of 36 | `make ci` |

Verilator counts no continuous assignment, so the line figure leaves those out.
The coverage of the last CI run leaves out the data of the seven tests that
failed in it as listed known issues.

The synthesis figure is an estimate before placement, run on the RTL of this
version before the last change to the image reload (which registers the line
it writes next). The paths closest to the limit run from the host's burst type
input into the read splitter's conflict vector (24 ps), from the block
manager's table RAM row select into the write enables of its list RAMs (about
30 ps) and from the host read path's straight-through beat to RVALID (32 ps).
The estimate moves for paths whose logic did not change: the RVALID path gave
between 10 and 98 ps on earlier versions, because the estimated clock arrival
at its first register changed.

Layouts (`make pnr`), in picoseconds of worst slack at the slow (WC) and fast
(BC) corners against the 2.5 ns clock and the port delays of the top. Every
row had every net routed, no router DRC violation and no wiring fault, and its
routed netlist was proved equal to its RTL, unless the row says otherwise.
Cells are standard cells without fill and tap cells.

| Unit | Size laid out | Cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `iol_host` | product | 348,091 | 26 | 12.8 | 53.1 | 319.4 | 27.2 |
| `iol_dir` | 64 sets | 66,495 | 128 | 82.9 | 39.8 | 310.2 | 29.6 |
| `iol_miss` | product | 115,571 | 48 | 395.4 | 65.4 | 1,006.3 | 26.9 |
| `iol_dram` | product | 108,401 | 0 | 54.9 | 60.8 | 300.0 | 33.4 |
| `iol_evict` | product | 4,047 | 0 | 806.7 | 45.6 | 1,164.5 | 40.2 |
| `iol_page_writer` | product | 97,006 | 64 | 32.8 | 40.6 | 278.4 | 27.4 |
| `iol_map` | 8 dies, 16 blocks of 8 pages | 138,830 | 176 | **-72.8** (missed) | 43.2 | 706.7 | 28.1 |
| `iol_block` | 8 dies, 16 blocks of 8 pages | 74,324 | 0 | 100.3 | 62.5 | 306.5 | 29.1 |
| `iol_gc` | product | 61,356 | 0 | 460.6 | 55.9 | 1,008.7 | 32.9 |
| `iol_sched` | product | 103,897 | 0 | 336.5 | 71.5 | 966.7 | 31.2 |
| `iol_power` | product | 304,490 | 104 | **-168.5** (missed) | 3.5 | 274.9 | 21.8 |
| `iol_regs` | product | 31,188 | 0 | 345.4 | 52.3 | 433.2 | 30.0 |
| `iol_rst_sync` | product | 58 | 0 | 1,355.4 | 66.7 | 1,433.8 | 31.0 |
| `iol_sync` | 2 bits | 28 | 0 | 1,343.3 | 59.0 | 1,428.4 | 31.7 |

The rows come from several runs of `make pnr` with `PNR_UNITS` on this
version, not from one run of the whole target: the power-loss unit, the
mapping, the page writer and the collector were laid out after their last RTL
change, and the other units after theirs, with the same settings. The power-loss
unit was laid out with no hold margin (`syn/units.mk`); with the default 30 ps
margin, on the RTL before the image reload registered its next line, it missed
by 366.1 ps.

The gate-level checks did not run on this version's final RTL. The reset check
passed on the top synthesized before the image reload's last change (all 37
control outputs known after reset from unknown values). The netlist test
`top_dr17_partial_valid_short` passed on the RTL before this version's timing
repairs of the DRAM port and the page writer and before the two-port RAM
wrapper dropped the 128-word register file (548,393 cycles, 22 minutes); a run
on the final RTL was still going when this version landed.

## Known issues

Every test that fails for a known reason is listed with its reason in
`dv/known_issues.list`, and it still runs in `make test` or `make test-long`.
The list also holds weaknesses found by reasoning that no test reaches yet.
In short:

| Issue | Effect |
| --- | --- |
| Journal pages and checkpoints in NAND are not built | recovery scans every used block, so its time grows with the data in NAND (about three minutes for a full NAND at the product size, by arithmetic), and the tests written for the journal and checkpoints (`top_flush_durable`, `top_ckpt_cycle`, `top_recovery_after_drain_ckpt`, `top_recovery_fill` and their long versions) fail. A journal writer, a checkpoint writer and a recovery from them were built apart from this version and not merged, because with them two collector tests never settled, a system block was programmed out of order, a drain missed its bound and the recovery lost data in two power tests (`power_journal`). The block table is kept in NAND copies of its own instead of in a checkpoint; a drain writes no copy, so erases after the last flush are not counted after a reset |
| Acceptance fill at 12 % spare area | `top_accept_power_spare` (8 dies of 16 blocks of 4 page pairs, 90 % of the logical capacity filled one line a frame) stops host writes for 100,000 cycles during the fill, before its power cut. Not traced |
| Read-miss bound at the CI timings | missed in `top_miss_bound`, `top_miss_gc` and the acceptance run `top_miss_gc_full` (Measured results). Most late reads wait only for an older read of the same AXI ID, whose R must go first; the others were reached first by reads that the harness does not count ahead of them |
| Steady state at the reserve | `top_gc_steady` and `top_gc_steady_64` (dies of 64 blocks, where the spare area is not the limit): a die still reaches GC_RESERVE after the warm-up; on the 64-block dies the free pool settles one to two blocks below GC_LOW and a die is at the reserve for 95 % of the measurement. A trial that also held host page pairs on a die waiting for a collector slot cut that to 38 % at a higher write amplification, but kept the collector moving frames at rest in `top_write_amp_small`, so it was taken out. Not traced further |
| DR-22 | since pacing per die was merged, the CI row on 8 dies at D = 256 no longer reaches its case (no cycle with the collector moving frames while all dies program); before the merge it was reached on 8 dies at D = 256 and D = 4,096, and it was never reached on 16 dies: the page writer gives the host stream at most 12 of its 16 page-pair descriptors, and host cleaning slows to a few dies while the collector holds victims |
| Wear leveling while hot traffic runs | `top_wear_level_full` passes its checks at rest, but the erase count spread peaked at 6 against WEAR_DELTA 2 during the hot traffic |
| Found by reasoning, not reached by a test | the abort of a running image reload is reached by no test, because a power failure during recovery lets the reload finish (`power_reload_abort`) |
| Poison map cache | every map write and every poisoned host write empties the whole cache, so under frequent poisoned writes few hits use it (`poison_cache_whole_flush`); two of its safeguards are reached by no test and were found unreachable by reasoning (`poison_cache_flush_paths`) |
| First beats behind other reads | a first beat goes ahead of queued beats of other reads only while no beat of its ID is queued and its two-entry queue has room, so after RREADY was low or right behind an older read of its ID it can wait longer (`first_beat_same_id`) |
| Hit timing in the harness | a hit is matched to the DRAM read of its first beat by its offset in a cache frame, so tests with several reads in flight must keep them on distinct offsets or map the frames first (`hit_match_by_offset`) |
| Long read bursts under load | a read burst of more than 16 lines is split whole in order, so its first line can wait behind other bursts' lines and miss the hit bound under load; no test times it (`long_read_bursts_in_order`) |
| Page writer error lanes | a failed program and a lost hole read in one cycle now reach the log on two lanes, but no test makes them coincide (`pgw_error_lanes`) |
| Flush of sparse frames | a persistence flush of frames with one dirty line each takes about three times the programs of whole frames (`flush_one_line_frames`). Not traced |
| Shortened CI rows | five top-level rows read a sample of frames whole and only the written lines of the others, and the wear rows sample their read-back, so a stray write into an unwritten line of a frame not sampled goes unseen there (`sampled_read_backs`); `top_wear_level_off` stops at pass 19 once every die passed WEAR_DELTA (`wear_level_off_early_stop`); the read-backs of `top_dr14_gc_reprogram_small` and `top_dr16_dirty_victim_small` are served by the cache, not by the copies in NAND (`dr14_dr16_readback_cached`). The `_long` rows keep the full versions |
| Page writer testbench seeds | seed 68 of two page writer tests fails: four relocations finish about 54,000 cycles after they were taken, over the testbench's limit of 50,000 (`pgw_other_seeds`). Not traced |
| Count events of one block | the count queue has back-pressure, but the block manager takes about one count event per 4 cycles for a block that changes bins on every event, so such a burst stalls the mapping pipeline |
| Relocated frames are read twice from NAND | the collector reads every valid frame's spare beats before its probe and the page writer reads the holes again; for merged and fully dirty frames the first read is not needed |
| Sequence limit | the page writer has the input that holds fresh sequence numbers below the journal's durable limit, tied to all ones until the journal writer exists |
| Area | the two-port RAMs map to 11,746 small register-file macros at the product size (11,416 of 32 words by 46 bits and 330 of 64 by 64), because the wrapper no longer uses the 128-word register file, whose pins the router cannot reach cleanly |
| Layout coverage | the directory, the mapping and the block manager are laid out at reduced sizes, so their timing at the product size rests on the synthesis estimate (`layout_reduced_units`); the top's own logic belongs to no unit and is not laid out (`layout_top_logic`); four units are proved equal to their RTL with an x of the reference taken as any value, because their RTL reads past the end of arrays whose length is no power of 2 (`equivalence_open_x`) |
| Power-loss unit layout | misses setup at the slow corner by 168.5 ps on the path from the scheduler's read data through the frame CRC into the recovery scan's frame FIFO, which shares the input's hold buffer chains, so `make pnr` fails (`layout_power_setup`) |
| Mapping unit layout | misses setup at the slow corner by 72.8 ps on the path from the page writer's request valid through hold buffer chains into the input arbiter, so `make pnr` fails (`layout_map_setup`) |
| Hold chains on unit inputs | a unit's clock tree reaches its registers some 500 ps after the clock port while its inputs may change 100 ps after the edge, so hold repair puts long buffer chains on input paths, which lengthen the setup paths that share them; the power-loss unit is laid out with no hold margin for that reason (`layout_input_hold_chains`) |
| CI time | The last `.ci/run`, on a fresh clone with an empty HOME on 8 cores, took 45 minutes against the half hour aimed at, with two layouts and a gate-level run beside it at the lowest priority, and ended with 248 passed and 0 failed: lint 26 in 88 s; test 151 passed in 2,561 s (15,432 CPU s), with the seven listed known issues that failed failing as listed; planted faults 29 in 771 s beside the other steps (2,359 CPU s); proofs 3 in 1,292 s beside the tests (821 CPU s); coverage report 38 in 16 s (98.7 % of lines, 97.9 % of branches, 36 of 36 cover points); elab 1 in 7 s. The run took 18,716 CPU s, so 2 cores need at least about 155 minutes, over CI's 120-minute limit: the requirement is not met |
