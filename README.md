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
                            |   +---------------+             |
                      +-----------+        |                  |
                      | iol_evict |        v                  v
                      +-----------+   +-------------------------------+
                                      |           iol_sched           |
                                      +-------------------------------+
                                          |       |       |       |
                                        NAND channels 0 to 3 (command,
                                        completion, write and read streams)
```

## Features

| Feature | State |
| --- | --- |
| AXI4 slave, INCR and WRAP bursts, per-ID order, same-line ordering, SLVERR and DECERR | built |
| Frame directory, 16 ways, per-line valid and dirty masks, PLRU, pipelined lookup with bypass | built |
| Miss handler, 32 frame entries, per-line fills, read-around, poison per beat | built |
| DRAM port with host-first arbitration, beat-counted fairness, line hazards, poison map | built |
| Evictor with frame and line budgets, demand cleaning and persistence-flush sweep | built |
| Page writer with staged page pairs, spare beats and CRC-32C, reprogram on failure | built |
| Mapping with L2P cache, compare-and-swap, valid and reader counts, journal, P2L | built |
| Block manager with free pools, open blocks per stream, erase, bad blocks, victim bins | built |
| Die scheduler with per-die queues, read retry, suspend and resume | built |
| APB4 registers, error log, interrupt | built; latency histograms not yet |
| Garbage collector | not built |
| Power-fail drain, checkpoints and recovery | not built |

The interface, register map and NAND channel contract are specified in
`doc/interface.rst`. The unit channels are described in
`doc/microarchitecture.rst`, the review of the plan in `doc/design_review.rst`
and the test plan in `doc/testplan.rst`. Software sees the registers through
`sw/iol_regs.h`.

## Building and testing

The test command is:

```
make ci
```

It runs `lint`, `test`, `elab` and `mutants`, prints each step's progress and
ends with a line `N passed, N failed`. `.ci/run` installs what the flow needs
and calls it. Each step can be run alone. `make model` runs the protocol
models, `make formal` the proofs and `make coverage` the coverage measurement;
these are not part of CI. `make synth` synthesizes the product size. Which tool
runs each step is listed in `tools/README.rst`.

## Measured results

Figures measured at the test geometry (16 dies, 32 blocks of 32 pages, 64 sets)
unless the row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | 8 cycles worst and mean over 400 hits | `make test` (`top_hit_latency`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | 96.4 % | `make test` (`top_hit_bandwidth`) |
| Read miss with one host read ahead, CI timings | at most 8,900 cycles | 9,632 cycles (missed) | `make test` (`top_miss_bound`) |
| Hits under full-frame write bursts | at most 8 cycles | 17,643 cycles (missed) | `make test` (`top_dr11_hit_fairness`) |
| Synthesis at the product size, slow corner | 2.5 ns | met by the synthesis estimate with 13 ps to spare; 496,023 cells, 106,694 flops, 2,445 register-file macros | `make synth` |
| Line and branch coverage of the unit tests | 90 % each | 99.6 % of lines and 99.4 % of branches of the 39 files the unit tests reach | `make coverage` |
| Formal proofs at small sizes | proved | block manager bounded to 37 cycles; miss replay and a die's host read bound proved in full | `make formal` |

The synthesis figure is an estimate before placement. Place and route, the
equivalence check of the routed netlist and the gate-level test (`make pnr`)
are not built yet. The coverage figures come from a run of `make coverage`
over the unit tests, before the top-level tests wrote coverage data. That run
failed its own check, because the top level, the page writer and the register
block had no data, and it has not been run again since. Coverage and the formal
proofs are not part of `make ci` yet; `doc/formal.rst` describes the proofs.

## Known issues

Every test that fails for a known reason is listed with its reason in
`dv/known_issues.list`, and it still runs in `make test`. In short:

| Issue | Effect |
| --- | --- |
| The garbage collector is not built | no block is reclaimed; `top_gc` and the tests of relocation fail |
| The power-loss unit is not built | `drain_done` never rises, and a reset formats the mapping table, so data made durable before a reset reads as zero after it |
| Read misses exceed their bound by about 700 cycles at CI timings | a read that meets a program on its die waits for the page data to arrive before the program can be suspended |
| Reads wait behind write bursts in the host interface | bursts are split into lines in acceptance order, so a hit waits behind full-frame writes that wait for cleaning |
| The page writer moves about one page pair per 1,700 cycles | the program stream computes each frame's CRC in a pass of its own; jobs wait long when many page pairs close with few frames |
| The directory's and mapping's two-port RAMs map to 2,445 small register-file macros at the product size | area; single-port 2,048-deep macros would need a banked write-back |
| Static wear leveling and the latency histograms are not built | the registers exist and have no effect |
| Poison of a cached frame is not carried into the spare beats when the frame is cleaned | a beat lost in NAND and then cleaned from the cache reads back as zero with OKAY |
