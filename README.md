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
| Page writer with staged page pairs, CRC computed while a frame buffer fills, poison in the spare beats, reprogram on failure | built |
| Mapping with L2P cache, compare-and-swap, valid and reader counts, journal ring in DRAM, P2L | built |
| Block manager with free pools, open blocks per stream, erase, bad blocks, victim bins, drain reserve | built |
| Die scheduler with per-die queues, read retry, suspend and resume | built |
| Garbage collector, greedy and cost-benefit victims, cache-aware relocation, merges, GC-stream cleaning of dirty frames | built; several top-level tests still fail (Known issues) |
| Power-fail drain with whole and packed image frames, commit record, image reload | built |
| Recovery after every reset | built as a scan of every used block; journal pages and checkpoints in NAND are not built |
| APB4 registers, error log, interrupts, recovery status, GC counters, latency histograms | built |
| Static wear leveling | not built (WEAR_DELTA and CTRL bit 2 have no effect) |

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

It runs `lint`, `test`, `elab` and `mutants`, prints each step's progress and
time, and ends with a line `N passed, N failed`. `.ci/run` installs what the
flow needs and calls it. Each step can be run alone. `make test` runs the list
in `dv/tests.list`, the unit tests and the top-level tests that take minutes.
`make test-long` runs `dv/tests_long.list`: the top-level tests that run for
millions of cycles (most garbage collection, drain and recovery tests, the
read-miss bound at the CI timings) and the full acceptance runs
(`top_accept_power_full`, `top_miss_gc_full`, `top_write_amp_full`), which
take hours. `make model` runs the protocol models, `make formal` the proofs and
`make coverage` the coverage measurement; these are not part of CI. `make synth`
synthesizes the product size. Which tool runs each step is listed in
`tools/README.rst`.

## Measured results

Figures measured at the test geometry (16 dies, 32 blocks of 32 pages, 64 sets)
with the fast NAND timings of the harness (tR 200, tPROG 1,200) unless the row
says otherwise. A figure measured on an earlier state of the RTL than the
committed one says so.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | 8 cycles worst and mean over 400 hits | `make test` (`top_hit_latency`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | 95.2 % | `make test` (`top_hit_bandwidth`) |
| Read miss with the host reads ahead as the harness counts them, CI timings | at most 8,900 cycles | 9,162 cycles (missed; RTL before the last page writer and scheduler changes) | `make test-long` (`top_miss_bound`) |
| Read-around under the same bound | at most 8,900 cycles | 15,728 cycles (missed; same RTL) | `make test-long` (`top_dr10_read_around`) |
| Hits while full-frame write bursts wait for cleaning | at most 8 cycles | 100 cycles worst, measured before the harness was corrected to take the host read's own DRAM read; not run since | `make test-long` (`top_dr11_hit_fairness`) |
| Program stream, first to last beat of a page pair | 1,144 cycles (specification) | 1,060 mean, 1,121 worst | `make test` (`top_program_rate`) |
| Fill close after the packet's last beat | 150 cycles | 87 cycles worst (unit testbench, DRAM always ready) | `make test` (`miss_e8_s1`, `miss_e8_s2`, `miss_e32_rel`) |
| Drain at D = 256, CI timings | 53,000 cycles | 47,929 cycles | `make test` (`top_drain_256`) |
| Drain at D = 4,096, fast timings | 45,800 cycles | 27,143 cycles | `make test` (`top_power_fail`) |
| Drain at D = 1,024, CI timings | 125,000 cycles | 127,140 cycles (missed; RTL before the drain's program-tag fix; not run since) | `make test-long` (`top_drain_1024`) |
| Recovery of a blank NAND | none given | 163,311 cycles (fast timings), 421,723 cycles (CI timings) | `make test` (`top_flush`, `top_drain_256`) |
| Recovery after a flush of 1,140 frames | none given | 348,925 cycles | `make test` (`top_flush`) |
| Synthesis at the product size, slow corner | 2.5 ns | met by the estimate before placement with 67 ps to spare; 832,408 cells, 180,270 flops, 2,498 register-file macros | `make synth` |
| Protocol models | no error | 15 configurations as expected, 4 min 55 s | `make model` |
| Write amplification at 90 % fill with 12 % spare area | none given | not measured | `make test-long` (`top_write_amp_full`) |

The synthesis figure is an estimate before placement. Four paths have less
than 100 ps of slack in it: the drain's DRAM request address (67 ps), the host
read splitter into the line table (69 ps), the directory's forward into its
line-pending flags (73 ps) and the host AR inputs into the read splitter's
conflict flags (96 ps). They are not pipelined yet and stand in the known
issues. Place and route, the equivalence check of the routed netlist and the
gate-level test (`make pnr`) are not built. Coverage was not measured on this
RTL. Of the three SymbiYosys proofs (`make formal`), the block manager's
bounded proof (37 cycles) and the miss replay proof pass, and the die
scheduler's read-issue bound did not finish within its 300-second limit after
the scheduler began to count a program's minimum run from the channel taking
the command. `doc/formal.rst` describes the proofs.

## Known issues

Every test that fails for a known reason is listed with its reason in
`dv/known_issues.list`, and it still runs in `make test` or `make test-long`.
In short:

| Issue | Effect |
| --- | --- |
| Journal pages and checkpoints in NAND are not built | recovery scans every used block, so its time grows with the data in NAND (about three minutes for a full NAND at the product size, by arithmetic); the erase gate of the journal is not needed by this recovery and is not built |
| Data lost after a flush and reset in mid-traffic | `top_reset_traffic`: lines of a cached frame read back as zeros after the second reset; the cache frame in DRAM already held zeros when it was cleaned, so another DRAM writer overwrote it; the writer is not found yet |
| Reads stall after recovery from a drain | `top_power_fail`: the drain meets its bound and the port opens, then host reads stop completing with 64 outstanding |
| Garbage collector top-level tests | `top_gc` does not finish; `top_dr14_gc_reprogram`, `top_dr17_resident_uncorr`, `top_gc_uncorr` and `top_gc_program_fail` fail (a hole read of a source that is uncorrectable at every level is retried without end; reads stop after GC program failures); host writes crawl at the GC reserve (`top_dr8_reserve`, `top_dr16_dirty_victim`); several GC and power tests have not been run on the final RTL |
| Read-miss bound at the CI timings | missed by 262 cycles; read-arounds by far more |
| Static wear leveling | not built |
| Four paths with less than 100 ps of slack before placement | not pipelined yet |
| The die scheduler's formal bound | undecided within 300 seconds |
| CI time | `.ci/run` passed with 133 passed and 0 failed in about 42 minutes on 8 cores (lint 39 s, test 1,399 s, elab 3 s, planted faults 1,066 s), against the 20 minutes aimed at; the longest single test (`top_dr3_gc_pin`, 5.3 million cycles) and the rebuilds of the top level for planted faults dominate |
| Area | the directory's and mapping's two-port RAMs map to 2,498 small register-file macros at the product size |
