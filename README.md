# Chiclayo-DCC

Chiclayo-DCC is a 1 MiB, 16-way, four-bank coherent device cache with 64-byte lines for an
accelerator that shares memory with a host CPU through a home-snoop protocol. One instance serves
one compute cluster through an AXI4 slave. A 64-entry ordering table holds every victim with its
data until the home acknowledges it, so dirty evictions and fills stream without stalling a bank.
Regions of the device's own HBM can be owned by one instance, which then reaches them through an
AXI4 master without host messages.

This is release 1.0 of the block. Its layout is done at 64 KiB per instance (`Sets=16`), and the
full-size instance (`Sets=256`) is synthesized and timed.

```
                 cluster AXI4 slave (512-bit data, 48-bit address, 6-bit ID)
                                     |
                              +-------------+      owner lookup      +------------------+
                              |  chc_port   |<---------------------->|     chc_own      |
                              | split, read |                        | owner table, flip|
                              | buffer, B/R |                        | sequencer, HBM   |
                              +-------------+                        | master, APB regs |
                        ops  |  ^ responses                          +------------------+
          +------------------+--+-----------------+                    |  ^       |   |
          v                  v                    v                    |  |      APB irq
    +-----------+     +-----------+         +-----------+              |  |
    | chc_bank 0| ... | chc_bank 2|         | chc_bank 3|  five-stage tag pipelines,
    | + data    |     | + data    |         | + data    |  data arrays 4,096 x 512
    +-----------+     +-----------+         +-----------+              |  |
       |  ^  searches, updates, fills, victims, snoops                  |  |  HBM AXI4
       v  |                                                             v  |  master
    +-----------------+    +------------------+    +--------------+     |
    | chc_mshr        |    | chc_wbt          |    | chc_snoop    |     |
    | 64 trackers,    |    | 64-entry ordering|    | snoop queue, |     |
    | fill buffer     |    | table, victim    |    | rule table,  |     |
    |                 |    | data             |    | SRSP data    |     |
    +-----------------+    +------------------+    +--------------+
             \                     |                      /
              +-------------------------------------------+
              |  chc_link: REQ, EDAT, SRSP out; RSP,      |
              |  FDAT, SNP in; credits, link_active_o     |
              +-------------------------------------------+
                                   |
                              host home agent
```

## Contents

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `chc_dcc.f` (product file list) and `chc_macro_models.f` (simulation models of the 1R1W register-file macros) |
| `dv/` | unit testbenches of the primitives, the bank pipeline and the trackers with the table, the four-instance top-level testbench with its behavioral home, the regression list and its runners |
| `doc/` | `interface.rst` (ports, messages, registers, ordering), `protocol.rst`, `microarchitecture.rst`, `design_review.rst`, `verification.rst` |
| `model/` | Murphi models of the message protocol and of one bank pipeline |
| `formal/` | proofs of the trackers and the ordering table at eight entries |
| `syn/` | timing constraints, and the layout config, hooks and report check in `syn/pnr/` |
| `sw/` | `chc_dcc_regs.h`, the software view of the APB registers |
| `mutants/` | the table of deliberate test bugs, its waivers and the scripts that draw and run them |
| `tools/` | tool bindings of the Makefile and their versions (see `tools/README.rst`) |

## Use

The test command is `make lint test elab mutants formal coverage`, and `.ci/run` runs it after
checking that the tools are installed.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the product build (`Sets=256`) and the layout-size build (`Sets=16`), with every waiver and its reason in `rtl/lint/waivers.vlt` |
| `make test` | every line of `dv/regress.txt` in the simulator, in parallel, one line per run and a closing count, then a table of the event points summed over all runs. The full list fails when any event point stays at zero. `ONLY=regex` runs a subset |
| `make elab` | synthesis lint of the whole design for both builds (no latch, loop, undriven or multiply driven net) |
| `make mutants` | each row of `mutants/table.tsv` of the units in `mutants/enabled.txt`, applied to a copy and run against its test |
| `make formal` | the SymbiYosys proofs of `formal/`, each of which must pass |
| `make coverage` | the whole list under Verilator, line and branch coverage of `rtl/` against 90%, exclusions in `dv/coverage_exclusions.txt` |
| `make test-verilator` | the whole list under Verilator without coverage |
| `make model` | the two Murphi models with rumur, outside CI |
| `make synth` | synthesis and timing of one full-size instance, outside CI |
| `make pnr` | synthesis of one instance at `Sets=16` (64 KiB per instance) and its layout under the stock OpenROAD flow from one config (`syn/pnr/config.mk`) and the SDC of `make synth`, outside CI. It stops after global route unless `PNR_STAGE=finish` is given, and `syn/pnr/check_layout.py` fails it on any missing report or unmet figure |
| `make equivalence` | equivalence of the `Sets=16` instance with the RTL, outside CI. Without `NETLIST` a netlist that keeps the seven units is checked unit by unit, and `NETLIST=FILE` checks a flat netlist (such as the layout's `6_final.v`) or a layout database whole |
| `make gls` | the synthesized `Sets=16` netlist of `make pnr` in all four instances of the top-level testbench, from X, tests `hot_set` and `reset_one_instance`, with every control output checked known, outside CI |

A run of `.ci/run` on a clean clone took 23 minutes on eight cores, while an equivalence check
ran beside it. The tools behind each
step and their versions are listed in `tools/README.rst`. Top-level and unit runs of the tag
pipeline and the trackers start every flop of the unit from a random value drawn from the run's
seed.

## Features

The features below run in `make test`.

- AXI4 slave with INCR, WRAP and FIXED bursts of any size and length, byte strobes, zero-strobe
  beats completed without a bank access, exclusive accesses answered as normal accesses (OKAY or
  SLVERR, never EXOKAY), SLVERR for illegal bursts and for lines of a region that another instance
  owns, per-ID R and B order, 128 read
  slots and 128 write bursts in flight.
- Four banks with a five-stage tag pipeline, MESI plus P with a local bit per way, tree
  pseudo-LRU, the same-set hold, the tag and data bypasses, the replay queue and the response queue
  with their reservations, and the init walk after reset.
- 64 miss trackers shared by the banks, each with up to four secondary requests, RdShared and
  RdOwn with the upgrade rules, and a 64-line fill buffer.
- A 64-entry ordering table that holds every victim with its data until WbAck or the HBM write
  response, and answers snoops from the held data.
- A snoop engine with the conflict rule table, retry of rejected snoops from the queue entry, and
  snoop responses that never wait for request credits.
- A credited host link with six channels and `link_active_o`.
- An ownership unit with the 1,024-region owner table, the six-step flip sequencer matching the
  whole window address, the HBM master for lines of owned regions, and the APB registers described
  in `doc/interface.rst` and `sw/chc_dcc_regs.h`.

The top-level testbench runs four instances against one behavioral home with a directory, a host
agent, host memory and HBM models, configurable latency (a fixed 120-cycle round trip among its
modes) and the home rules of `doc/protocol.rst`. A transaction-level model and scoreboard check
every read, and checkers watch the link and the line states of every agent for the invariants
(one writer or many readers, no request while the line's writeback is pending, one tracker and
one table entry per line). The hot-set runs put 24 to 40 shared lines and private lines of every
instance on a few aliasing sets of each bank, so that lines are evicted all the time, and each run
fails unless a miss or a snoop meets a pending writeback at least once per 500 cycles per instance.
Directed runs (`top.race_*`, `top.own_*`, `top.flip_*`, `top.err_*`, `top.reset_*`) cover the
corner cases of the specification, errors that meet in one cycle or one burst, and the findings of
`doc/design_review.rst`. Hot-set and flip runs also run at `Sets=16`, the layout size (suite
`top16`).

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| read hits, random addresses, warm cache | 0.9 lines per cycle | 0.999 | `make test`, run `top.read_hit_rate.1` |
| streaming read misses, every victim dirty, 120-cycle round trip | 0.45 lines per cycle | 0.482 | `make test`, run `top.stream_miss_read.1` |
| streaming write misses, same conditions | 0.45 lines per cycle | 0.482 | `make test`, run `top.stream_miss_write.1` |
| snoop without conflict, SNP in to SRSP out | 12 cycles | 8 | `make test`, runs `top.snoop_latency.1` and `.2` |
| race rate in hot-set runs, misses and snoops meeting a pending writeback | one per 500 cycles per instance | one per 49 to 108 cycles | `make test`, runs `top.hot_set.*` and `top16.hot_set.*` |
| line coverage of `rtl/`, four exclusions | 90% | 100.0% (1,919 of 1,919), 99.5% without exclusions | `make coverage` |
| branch coverage of `rtl/`, four exclusions | 90% | 99.7% (648 of 650), 99.1% without exclusions | `make coverage` |
| proofs of trackers and table at eight entries | every proof passes | 19 of 19 tasks pass (k-induction), 213 s with eight jobs | `make formal` |
| mutants | every row killed, at most two waived | 29 killed, 1 waived (M22) | `make mutants` |

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| worst slack, register to register, written netlist before buffering, slow corner | met at 333 MHz (3.0 ns) | +61.4 ps | `make synth` |
| worst slack, register to register, synthesis estimate after repair | met at 333 MHz (3.0 ns) | +8.3 ps | `make synth` |
| worst slack, input to register, written netlist | met at 333 MHz | +278.5 ps | `make synth` |
| area, cells, registers | none given | 407,985 um2, 685,410 cells, 152,436 registers | `make synth` |
| macros | none given | 1,104 of 128x64 and 16 of 64x64 | `make synth` |
| layout at `Sets=16`, setup slack after extraction, WC and BC | no negative slack at 333 MHz | +459.2 ps (WC), +1197.4 ps (BC), no failing endpoint | `make pnr PNR_STAGE=finish` |
| layout at `Sets=16`, hold slack after extraction, WC and BC | no negative slack | +26.4 ps (WC), +7.2 ps (BC), no failing endpoint | `make pnr PNR_STAGE=finish` |
| layout at `Sets=16`, routing | every net routed, no router DRC violation | 0 unrouted nets, 0 violations, GDS written | `make pnr PNR_STAGE=finish` |
| layout at `Sets=16`, size | none given | 699,928 cells without fill and tap cells, 144 macros placed, die 546.8 x 546.8 um | `make pnr PNR_STAGE=finish` |
| layout netlist against the RTL | equivalent | equivalent, 699,928 cells, 21,152 compare points, the 144 macros compared at their pins, 1,302 s on two threads | `make equivalence NETLIST=build/pnr/flow/results/asap7/chc_dcc_16/base/6_final.v` |
| synthesized `Sets=16` netlist against the RTL, unit by unit | equivalent | 11 of 11 checks equivalent (seven units, the four banks each checked, and the top) | `make equivalence` |
| synthesized `Sets=16` netlist in four-state simulation from X | one top-level test passes, every control output known after reset | `hot_set` (12,590 cycles) and `reset_one_instance` (4,957 cycles) pass on seed 1, and all 20 control outputs of each instance are known in every cycle from the first edge in reset | `make gls` |

The synthesis tool spends spare time on area, so the written netlist's slack moves with equivalent
RTL and constraints (+39.9 to +126.3 ps seen before, +61.4 ps now). The ports are timed against a
virtual clock with the latency of the clock tree, as `syn/chc_dcc.sdc` explains. The layout run
above took 26 minutes on eight cores shared with other work, with a peak of 9.7 GB.

`make model` checks the protocol model (two instances, the home and one line, with evictions,
snoop conflicts, region claims and releases and a reset) in 1,699,004 states and the pipeline
model (one bank with two trackers and two table entries) in 1,138,798 states, each with no error
and each within five minutes. `doc/protocol.rst` says what each model leaves out.

## Known issues

Each line is a failing check, a missed target or a part not built yet, with its reason. None is a
known data corruption, hang or missing feature.

- The register-to-register margin of `make synth` (+61.4 ps in the written netlist, +8.3 ps by the
  estimate after repair) is thin at full size. The layout at `Sets=16` keeps +459.2 ps at WC.
- The pins of the 128x64 register file route clean only at some horizontal offsets from the track
  grid. `syn/pnr/macro_snap.tcl` moves those macros onto offsets found by routing one macro alone,
  and the offsets must be measured again after a change of router or tracks.
- The ports are timed against one latency of the virtual clock (600 ps, the tree at WC) at both
  corners. Input hold at BC is therefore checked about 260 ps optimistically and rests on the
  100 ps input minimum. The 600 ps and 340 ps tree figures come from the routed layout and must be
  measured again when the clock tree changes.
- The hold margin at BC after extraction is 7.2 ps. The repair keeps 10 ps after global route, and
  the flow repairs nothing after detailed route.
- No DRC or LVS deck beyond the router's own check has been run on the GDS, because the platform
  has none.
- `make equivalence` without `NETLIST` proves the netlist that keeps the units, not the flat netlist
  sent to layout. The flat synthesized netlist ended with no answer after 25 minutes while the
  machine was short of memory. The layout netlist is proved whole, which needs 25 to 30 minutes
  and 7 to 10 GB.
- The equivalence checks of `chc_bank`, `chc_mshr` and `chc_wbt` and every whole check treat
  unknown values of the RTL as free choices, every check pairs registers by function rather than
  by name, and no check covers clock crossings or glitches (the block has one clock).
- `make gls` runs with zero delay and no timing checks, and only the synthesized `Sets=16` netlist.
  The event monitor and the line-state checker are off in those runs, so the invariant of one
  writer or many readers across instances is checked there only through the scoreboard's reads.
- Mutant M22 (the advance of the snoop engine's response arbiter in a cycle without a send) is
  waived, not killed. It changes only which answered snoop to another line leaves first, an order
  that the interface leaves free, and eqy finds it not equivalent, so it cannot be proved either.
- The pipeline model is cut down to finish within five minutes: one cluster operation in the bank
  at a time, one snoop per run (SnpInv or SnpData), and GrantS only to a RdShared that a write has
  joined. Two cluster operations on one line in the pipeline, a full replay queue and the
  victim-register check against evictions in S3 and S4 are not model-checked.
- `make formal` takes as given that a victim line never has a tracker (a rule of the banks), does
  not prove that the home answers every request, follows only bits 0 and 511 of line data, and its
  progress bounds hold only while the link or HBM channel stays ready for the whole bound.
- Hot-set runs reach a miss or snoop against a pending writeback mostly through host and cluster
  accesses that chase evictions seen on the link. Without them, seeds 1 and 6 reached one per
  1,340 and 3,830 cycles per instance, below the one per 500 that the runs require. The rate is
  checked in the `hot_set` runs only, not in `host_hotset`, `evict_stream` or the reset tests.
- `top.race_fill_snoop` and `top.race_write_fill_edge` find their race by sweeping, and see it on
  the pipeline's own events. Under latency jitter from the home a sweep can miss. With
  `+JITTER=8`, which the list does not use, `race_fill_snoop` reached its race in 4 of 6 seeds.
- Review finding DR-18 (a read joining a fill's list late with one response-queue place left) is
  run in the bank testbench only (`bank.rsp_window`), not at the top level.
- The error tests drive the home's RegionAck and GO_ERR timing by setting the due cycle of its
  queue, and none of them runs with latency jitter. `irq_o` proves the cycle of the earliest error
  of a trial, not of the others. Not checked: that an HBM read error is recorded once, FLIP_COUNT
  for a flip of a home region, and an unexpected GO to a tracker that has not sent its request.
- The reset tests `top.reset_snoop_inv` and `top.reset_snoop_data` discard a request that has
  exactly one snoop open. A discarded RdOwn that snooped several sharers is not tested, nor is a new
  request from the reset instance that reaches the home while the old one still collects its
  snoops.
- The directory errors once seen under Verilator in the cluster tests with snoop traffic did not
  reproduce, and their cause is unknown. Later runs of `hot_set` (256 and 16 sets), `evict_stream`
  and `host_hotset` with the list's plusargs all passed, each from a random start state: 167 runs
  under Verilator (seeds 101 to 142, 1,520,913 cycles, 268,501 snoops) and 202 in the simulator
  (seeds 101 to 151, 2,051,814 cycles, 350,720 snoops). The behavioral home's check for a link
  sample taken after the device outputs changed never fired.
- Under Verilator, which is two-state, the RAM testbench cannot check that a read during a write
  returns an unknown word. The simulator runs of `prims.tb_ram` check it.
- Coverage exclusions quote the text of each excluded line, so an edit that moves a statement fails
  `make coverage`, but an edit that keeps the quoted text and changes what the line does is not
  caught. `make coverage` always runs the whole list and ignores `ONLY`.
