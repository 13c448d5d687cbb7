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
and calls it. Each step can be run alone, and `make model` runs the protocol
models, which are not part of CI. Which tool runs each step is listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency beyond the DRAM latency | at most 8 cycles | not measured yet | `make test` (top-level test `hit_latency`) |
| Random 64-byte hit bandwidth | at least 90 % of the port | not measured yet | `make test` (top-level test `hit_bandwidth`) |

## Known issues

See `dv/known_issues.list` for the tests that fail for a known reason. The
following features are not built yet: the garbage collector, the power-fail
drain, checkpoints and recovery (a reset formats the mapping table), and the
latency histograms.
