# Chiclayo-DCC

Chiclayo-DCC is a 1 MiB, 16-way, four-bank coherent device cache with 64-byte lines for an
accelerator that shares memory with a host CPU through a home-snoop protocol. One instance serves
one compute cluster through an AXI4 slave. A 64-entry ordering table holds every victim with its
data until the home acknowledges it, so dirty evictions and fills stream without stalling a bank.
Regions of the device's own HBM can be owned by one instance, which then reaches them through an
AXI4 master without host messages.

This is release 1.0 of the block. Its layout is done at 64 KiB per instance (`Sets=16`), and the
full-size instance (`Sets=256`) is synthesized and timed.

The repository also holds `chc_home`, the host-side home agent that serves the four instances of
a die and the host. It keeps a snoop filter of the lines that the devices hold and snoops only
the devices that the filter names. The home agent is built, runs in `make test`, is synthesized
and timed at full size and laid out at 64 filter sets. It is not yet closed, and the known issues
list what is missing, among them its coverage, its proofs and its streaming target.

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

### Home agent

```
        device links x4 (REQ, EDAT, SRSP in; RSP, FDAT, SNP out; link_active)
                                     |
                  +------------------------------------------+
                  |  chc_home_link x4: receive registers,    |
                  |  REQ/EDAT/SRSP buffers split by slice,   |      host AXI4 slave
                  |  credits, RSP+FDAT and SNP arbiters      |             |
                  +------------------------------------------+      +--------------+
                     | requests, snoop responses  ^ answers,       | chc_home_host|
                     v by line address [7:6]      | snoops         | 32 reads, 32 |
   +-------------------------------------------------------+       | writes, per- |
   | chc_home_slice x4                                     |<----->| ID order     |
   |  S0 intake, S1 filter row and transaction search,     |       +--------------+
   |  S2 decide; snoop filter SfSets x 16 ways (inclusive, |
   |  back-invalidation); 128 transactions with chains and |       +--------------+
   |  the reserved entry; data buffer; memory master;      |<----->|chc_home_region|
   |  answer and snoop lanes per device                    |       |              |
   +-------------------------------------------------------+ owner | owner table, |
            |  AXI4 memory master per slice (ID = transaction) lookup| claims, walks|
            v                                                      +--------------+
      host memory and HBM                                  chc_home_regs: APB4, irq_o
```

## Contents

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `chc_dcc.f` (product file list), `chc_home.f` (the home agent) and `chc_macro_models.f` (simulation models of the 1R1W register-file macros) |
| `dv/` | unit testbenches of the primitives, the bank pipeline, the trackers with the table and the home's slice, the four-instance top-level testbench with its behavioral home, the home agent's two testbenches (`dv/home/`, four instances against `chc_home`, and `dv/home_port/`, `chc_home` alone with scripted device links), the regression lists (`dv/regress.txt`, `dv/regress_home.txt`) and their runners |
| `doc/` | `interface.rst` (ports, messages, registers, ordering), `protocol.rst`, `microarchitecture.rst`, `design_review.rst`, `verification.rst`, and for the home agent `home_interface.rst` and `home_microarchitecture.rst` |
| `model/` | Murphi models of the message protocol (with the home's back-invalidation and host port), of one bank pipeline and of one home slice |
| `formal/` | proofs of the trackers and the ordering table at eight entries |
| `syn/` | timing constraints of each block, and in `syn/pnr/` the layout configs (`chc_dcc.mk`, `chc_home.mk`, both including `common.mk`), hooks and report check |
| `sw/` | `chc_dcc_regs.h` and `chc_home_regs.h`, the software view of the APB registers |
| `mutants/` | the tables of deliberate test bugs (`table.tsv` for the device, `home_table.tsv` for the home agent), their waivers and the scripts that draw and run them |
| `tools/` | tool bindings of the Makefile and their versions (see `tools/README.rst`) |

## Use

The test command is `make lint test elab mutants formal coverage`, and `.ci/run` runs it after
checking that the tools are installed.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the device's product build (`Sets=256`) and layout-size build (`Sets=16`), and on the home agent's product build (`SfSets=2048`) and layout-size build (`SfSets=64`), with every waiver and its reason in `rtl/lint/waivers.vlt` |
| `make test` | every line of `dv/regress.txt` and `dv/regress_home.txt` in the simulator, in parallel, one line per run and a closing count, then a table of the event points summed over all runs. The full list fails when any event point stays at zero. `ONLY=regex` runs a subset |
| `make elab` | synthesis lint of the whole device and the whole home agent, both builds of each (no latch, loop, undriven or multiply driven net) |
| `make mutants` | each row of `mutants/table.tsv` of the units in `mutants/enabled.txt`, and of `mutants/home_table.tsv` of the units in `mutants/home_enabled.txt`, applied to a copy and run against its test |
| `make formal` | the SymbiYosys proofs of `formal/`, each of which must pass |
| `make coverage` | the device's list (`dv/regress.txt`) under Verilator, line and branch coverage of the device's RTL against 90%, exclusions in `dv/coverage_exclusions.txt` |
| `make test-verilator` | the device's list under Verilator without coverage |
| `make test-long` | the runs of `dv/regress_long.txt`, too long for CI, outside CI |
| `make model` | the three Murphi models with rumur, outside CI |
| `make synth` | synthesis and timing of one full-size device instance (`make synth-dcc`) and of the full-size home agent at 2,048 filter sets (`make synth-home`), outside CI. Each half fails on a missing report, an unexpected macro count, a clock `clk` other than 3,000 ps or any negative slack |
| `make pnr` | the layout of each block under the stock OpenROAD flow, outside CI: one device instance at `Sets=16` (64 KiB per instance, `make pnr-dcc`) and the home agent at 64 filter sets (`make pnr-home`), each synthesized at that size and laid out to the end from its own config and the SDC of `make synth`. Both run whatever the first gives. `syn/pnr/check_layout.py` fails each on any missing report or unmet figure (see the results), and when a layout passes, its routed netlist is checked against the RTL by `make equivalence` or `make equivalence-home`, which fail the block unless the netlist is proved equal |
| `make equivalence` | equivalence of the `Sets=16` instance with the RTL, outside CI. Without `NETLIST` a netlist that keeps the seven units is checked unit by unit. `NETLIST=FILE` checks a flat netlist (such as the layout's `6_final.v`) or a layout database in two steps: against a flat synthesis of the instance register by register, and that synthesis against the RTL |
| `make equivalence-home` | the same two steps for a flat netlist of the home agent at 64 filter sets, named by `HOME_NETLIST=FILE`, outside CI |
| `make gls` | the synthesized `Sets=16` netlist of `make pnr` in all four instances of the top-level testbench, from X, tests `hot_set` and `reset_one_instance`, with every control output checked known, outside CI |
| `make gls-home` | the synthesized 64-set home agent of `make pnr` in the testbench of the home at its ports, from X, test `port_home_reset`, with all 52 control outputs checked known, outside CI |

The last complete run of `.ci/run` on the CI machine, before the write park, took 81 minutes
(4,871 s), against an aim of half an hour. The machine's load is not
known here. A run on a clean clone of the present RTL and tests, on an eight-core machine with
an equivalence check of the device's layout beside it, passed in 64 minutes (3,846 s).
The test step starts the runs that took longest in an earlier run first, from
`dv/run_times.txt`, which `dv/run_tests.py` writes into the build folder as `times.txt` after
each list run. The tools behind each
step and their versions are listed in `tools/README.rst`. Top-level and unit runs of the tag
pipeline and the trackers start every flop of the unit from a random value drawn from the run's
seed.

## Features

The features below run in `make test`.

- AXI4 slave with INCR, WRAP and FIXED bursts of any size and length, byte strobes, zero-strobe
  beats completed without a bank access, exclusive accesses answered as normal accesses (OKAY or
  SLVERR, never EXOKAY), SLVERR for illegal bursts and for lines of a region that another instance
  owns, per-ID R and B order, reads of one ID to one line performed in AR order, 128 read
  slots and 128 write bursts in flight, and a read queue and a write queue per bank, so that a
  read never waits behind a write or behind a stalled bank.
- Four banks with a five-stage tag pipeline, MESI plus P with a local bit per way, tree
  pseudo-LRU, the same-set hold, the tag and data bypasses, separate read and write input queues,
  a read park and a write park of 128 places each that hold every rejected read and every rejected
  write with its data until a spare, a fill or an invalidation wakes it, with writes of one line
  kept in order, the response queue with its reservations, and the init walk after reset. Misses
  that wait for a table entry hold up no hit, fill or snoop.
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

The home agent's features below also run in `make test` (suites `slice` and `home`).

- Four device links with receive registers, REQ, EDAT and SRSP buffers split by slice, credits
  returned when a message enters a transaction, round-robin RSP+FDAT and SNP arbiters that send
  only with the device's credits (GO ahead of WbAck, within a bound), unexpected messages dropped,
  logged and their credits returned, and messages beyond the device's credits dropped and logged.
- Four slices interleaved by address bits [7:6], each with the three-stage filter pipeline (the
  published hashed index, pseudo-LRU in the row, bypasses of the last two row writes and the
  same-set hold), an inclusive snoop filter of `SfSets` sets by 16 ways with back-invalidation,
  128 transactions with same-line chains in arrival order and the reserved back-invalidation
  entry, every rule of the decision table, GO with its data after all snoops, one answer lane and
  one snoop lane per device so that a device without credits holds up only its own messages,
  reads ahead of evictions at the intake, the lanes and the data buffer's read ports, the end of
  a transaction only after its last link message and every memory read and write response, a
  data buffer split by entry parity, and an AXI4 memory master with the transaction index as ID.
- The I/O-coherent host port: single-beat full-line reads and writes with strobes, SLVERR for
  every other burst and for device-owned regions, per-ID order, 32 reads and 32 writes in flight,
  a read and a write to one line in acceptance order.
- The region unit with the 1,024-region owner table, claims with the recall walk and RegionAck
  only when no transaction of the region is live, releases and refusals, and the directory walk
  after a device's link falls (home rule 9, with presence masked and snoops to the device
  answered RspI until the walk ends).
- APB4 registers with counters, sticky error status, first-error capture, interrupts and the owner
  table, described in `doc/home_interface.rst` and `sw/chc_home_regs.h`, and the init walk after
  a home reset.

`dv/unit/slice` tests one slice against its own reference model. `dv/home` runs four instances
against `chc_home`, with host memory and HBM models (HBM shared with the devices' own masters,
late write responses, reads that pass writes across IDs), host AXI4 masters, the cluster masters,
the transaction-level model, scoreboard and link checkers. `dv/home_port` drives `chc_home` alone
through scripted device links, so that it can send messages that no state expects.

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| read hits, random addresses, warm cache | 0.9 lines per cycle | 0.999 | `make test`, run `top.read_hit_rate.1` |
| streaming read misses, every victim dirty, 120-cycle round trip | 0.45 lines per cycle | 0.481 | `make test`, run `top.stream_miss_read.1` |
| streaming write misses, same conditions | 0.45 lines per cycle | 0.481 | `make test`, run `top.stream_miss_write.1` |
| snoop without conflict, SNP in to SRSP out | 12 cycles | 8 | `make test`, runs `top.snoop_latency.1` and `.2` |
| race rate in hot-set runs, misses and snoops meeting a pending writeback | one per 500 cycles per instance | one per 54.1 to 91.0 cycles | `make test`, runs `top.hot_set.*` and `top16.hot_set.*` |
| read hits of all four banks while misses of bank 0 fill the table and WbAck is withheld | hits go on (test bound 64 cycles from the AR) | 12 of 12 within 31 cycles, with read misses and with write misses waiting | `make test`, runs `top.table_full_hits.1` and `top.table_full_write_hits.1`, and their `top16` twins |
| read hits of all four banks while misses of every bank fill the table (at least four waiting per bank) and WbAck is withheld | hits go on (test bound 64 cycles from the AR) | 4 of 4 within 21 cycles | `make test`, run `top.table_full_spread_hits.1` and its `top16` twin |
| write hits while write misses of bank 0 fill the table and WbAck is withheld: lines held M in bank 0 (9 misses waiting), in banks 1 to 3 (15 waiting), and in all four banks at once (18 waiting) | hits go on (test bound 64 cycles from handing the write to the master to its B) | 12 of 12, 12 of 12 and 16 of 16, longest 17, 17 and 32 cycles, at both set counts | `make test`, runs `top.table_wait_write_hit_same_bank.1`, `top.table_wait_write_hit_other_banks.1` and `top.table_full_write_miss_write_hits.1`, and their `top16` twins |
| a later read of one ID to a line against an earlier one that waits for a table entry, with a write of another ID between them | the later read returns the line as the earlier one did or newer | in order in every trial, the case reached in 4 of 11 trials (3 of 11 at 16 sets) | `make test`, run `top.read_order_one_id.1` and its `top16` twin |
| line coverage of `rtl/`, four exclusions | 90% | 100.0% (2,027 of 2,027) | `make coverage` |
| branch coverage of `rtl/`, four exclusions | 90% | 99.7% (704 of 706) | `make coverage` |
| proofs of trackers and table at eight entries | every proof passes | 19 of 19 tasks pass (k-induction), 169 s with eight jobs | `make formal` |
| mutants | every row killed, at most two waived | 29 killed, 1 waived (M22) | `make mutants` |

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| worst slack, register to register, written netlist before buffering, slow corner | met at 333 MHz (3.0 ns) | +33.8 ps, no failing endpoint | `make synth` |
| worst slack, register to register, synthesis estimate after repair | met at 333 MHz (3.0 ns) | +57.9 ps | `make synth` |
| worst slack, input to register, written netlist and estimate | met at 333 MHz | +273.0 ps and +324.0 ps | `make synth` |
| area, cells, registers | none given | 447,150 um2, 892,625 cells, 183,017 registers | `make synth` |
| macros | none given | 1,148 of 128x64 and 16 of 64x64 | `make synth` |
| layout at `Sets=16`, setup slack after extraction, WC and BC | no negative slack at 333 MHz | +394.6 ps (WC), +1130.5 ps (BC), no failing endpoint | `make pnr` (`make pnr-dcc`) |
| layout at `Sets=16`, hold slack after extraction, WC and BC | no negative slack | +26.1 ps (WC), +4.3 ps (BC), no failing endpoint | `make pnr` (`make pnr-dcc`) |
| layout at `Sets=16`, routing | every net routed, no router DRC violation | 0 unrouted nets, 0 violations, GDS written (global route overflow of 542 tracks, cleared by detailed route) | `make pnr` (`make pnr-dcc`) |
| layout at `Sets=16`, constraints | the stated clock, a minimum and a maximum delay on every port | `clk` at 3,000 ps on `clk_i`, 4,329 ports each with both delays, no unconstrained endpoint, no timing exception | `make pnr` (`make pnr-dcc`) |
| layout at `Sets=16`, size | none given | 930,357 cells without fill and tap cells, 188 macros placed, die 751.7 x 751.7 um at 28% utilization and a placement density of 0.50 | `make pnr` (`make pnr-dcc`) |
| layout netlist against the RTL | equivalent | equivalent, in two steps: the routed netlist equals its synthesized netlist register by register (414,083 compare points, 169,577 registers paired, 141 s, 4.1 GB), and that netlist equals the RTL from a reset held two ticks (27,577 compare points, 1,157 s, peak 12.5 GB). Four earlier checks held to 9 or 10 GB left one compare point undecided | `make pnr` (its step `make equivalence NETLIST=build/pnr/chc_dcc/flow/results/asap7/chc_dcc_16/base/6_final.v`) |
| synthesized `Sets=16` netlist against the RTL, unit by unit | equivalent | 11 of 11 checks equivalent (seven units, the four banks each checked, and the top) | `make equivalence` |
| synthesized `Sets=16` netlist in four-state simulation from X | one top-level test passes, every control output known after reset | `hot_set` (12,934 cycles) and `reset_one_instance` (5,806 cycles) pass on seed 1, and all 20 control outputs of each instance are known in every cycle from the first edge in reset | `make gls` |

The synthesis, layout and gate-level figures above, and those of the home agent's synthesis,
layout and gate-level runs below, are those of the present RTL, constraints and layout settings.
They were measured by `make synth`, `make pnr`, `make gls` and `make gls-home` in one clean clone.
The layouts did not run through in one go. The device's flow stopped once at fill insertion on a
full disk, and the home agent's once in global placement, because a second copy of the target had
been started in the same folder. Each then passed when its target was started again in that folder,
which resumed the flow at the stage that had stopped. The device's layout ran before `make pnr`
checked the routed netlists against the RTL, and its equivalence figures come from the same
netlist checked by `make equivalence`. The synthesis at `Sets=16` that feeds the layout keeps
+22.2 ps by the estimate and +3.2 ps in its written netlist before repair, and the one at 64 filter
sets +6.4 ps and +35.2 ps. No ECO or metal-change script is part of either layout, and each is the
stock flow from the synthesized netlist. The unit-by-unit equivalence
of the synthesized netlist was measured before the home snoop tag widened from 8 to 9 bits and
before the two parks and the port's line order stage, and was not run again.

Home agent:

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| four instances streaming reads at once through `chc_home`, every victim dirty, 120-cycle unloaded round trip | 0.45 lines per cycle per instance | 0.445 (device 0; the others 0.464 to 0.467), missed; 0.459 on device 0 before the device's write park and line order stage. REQ to GO 125.4 cycles loaded against 120.0 unloaded, memory read data to GO 4.1 against 3.0 | `make test`, run `home.stream_read.1` |
| the same with write misses | 0.45 lines per cycle per instance | 0.451 (device 2; the others 0.464 to 0.468); 0.441 on device 0 before the device's write park and line order stage. REQ to GO 125.4 cycles loaded against 120.0 unloaded | `make test`, run `home.stream_write.1` |
| full-size `chc_home` (2,048 filter sets), worst slack at the slow corner, every input driven by BUFx2 and every output loaded with 4 fF | met at 333 MHz (3.0 ns) | +35.1 ps register to register by the estimate after repair, +104.1 ps in the written netlist before repair, input to register +506.4 and +689.1 ps, register to output +1237.6 and +1537.7 ps, no failing endpoint; 1,067,971 cells, 169,504 registers, 576 macros of 128x64, 72 of 64x64 and 25 of 32x46 | `make synth` (its `chc_home` half, `make synth-home`) |
| layout of `chc_home` at 64 filter sets, setup slack after extraction, WC and BC | no negative slack at 333 MHz | +487.5 ps (WC), +1225.9 ps (BC), no failing endpoint | `make pnr` (`make pnr-home`) |
| layout at 64 filter sets, hold slack after extraction, WC and BC | no negative slack | +14.0 ps (WC), +14.7 ps (BC), no failing endpoint | `make pnr` (`make pnr-home`) |
| layout at 64 filter sets, routing | every net routed, no router DRC violation | 0 unrouted nets, 0 violations, GDS written (global route overflow of 2,432 tracks, cleared by detailed route) | `make pnr` (`make pnr-home`) |
| layout at 64 filter sets, constraints | the stated clock, a minimum and a maximum delay on every port | `clk` at 3,000 ps on `clk_i`, 13,205 ports each with both delays, no unconstrained endpoint, no timing exception | `make pnr` (`make pnr-home`) |
| layout netlist of `chc_home` at 64 filter sets against the RTL | equivalent | not proved, missed. The routed netlist equals its synthesized netlist register by register (475,143 compare points, 170,569 registers paired, 47 s, 6.2 GB), but that netlist against the RTL gave no answer within 1,800 s in two checks (up to 13.3 GB) and related no registers | `make pnr` (its step `make equivalence-home`) |
| layout at 64 filter sets, size | none given | 1,319,673 cells without fill and tap cells (1,056,542 after synthesis), 137 macros placed (112 of 64x64 and 25 of 32x46), die 842.7 x 842.7 um at 25% utilization and a placement density of 0.50 | `make pnr` (`make pnr-home`) |
| synthesized 64-set `chc_home` in four-state simulation from X | one top-level test passes, every control output known after reset | `port_home_reset` (1,775 cycles) passes on seed 1, and all 52 control outputs are known in every cycle from the first edge in reset | `make gls-home` |
| back-invalidations in hot-set runs at 16 filter sets | one per 500 cycles per slice | one per 36.3 to 263.7 cycles per slice | `make test`, runs `home.hot_set.*` |
| chained waiters in the same runs | one per 500 cycles per slice | one per 41.7 to 239.9 cycles per slice | `make test`, runs `home.hot_set.*` |
| back-invalidations and chained waiters in the slice's own hot-set runs | one per 500 cycles | 2,046 to 2,121 back-invalidations and 3,611 to 3,871 chained waiters in about 20,350 cycles (seeds 1 to 4) | `make test`, runs `slice.hot_set.*` |
| mutants of the home's table | every row killed, at most two waived | before the answer lanes: 27 killed, H03 waived, H18 and H23 survived. Since then H18 is waived as equivalent, H23 is killed by `home.host_read_fairness.1` in a hand-mutated copy, and the rows of the slice moved with the rebuilt slice; the link and host port shares are not yet in CI | `python3 mutants/run.py --table mutants/home_table.tsv --units slice,link,host,region,regs`, the script behind `make mutants` |

The synthesis tool spends spare time on area, so the written netlist's slack before repair moves
by tens of picoseconds with small changes of the RTL. The ports are timed against a virtual clock
with the latency of the clock tree, as `syn/chc_dcc.sdc` explains, and every input is driven by
BUFx2 and every output loaded with 4 fF at both corners. On eight cores shared with other work the
device's flow took 22 minutes after its synthesis with a peak of 12.0 GB, and the home agent's 46
minutes with a peak of 17.3 GB in detailed route. The two flows leave about 26 GB and 38 GB of
files in the build folder.

`make model` checks the protocol model (two instances and either the behavioral home with its
caching host agent or the filter home with back-invalidation and the host port) in 1,850,204
states, the pipeline model (one bank with two trackers and two table entries) in 1,138,798 states
and the slice model (one home slice with two instances, one filter set of two ways, two
transactions and the reserved entry) in 1,136,779 states, each with no error. The pipeline and
slice models ended within five minutes in this session's `make model` (179 s and 162 s at a load
of 40 to 75 on eight cores), while the unchanged protocol model twice reached the limit there and
passed in 244 s without it. `doc/protocol.rst` says what each model leaves out.

## Known issues

Each line is a failing check, a missed target or a part not built yet, with its reason. None is a
known data corruption or hang of the device. The home agent is not yet closed, and its lines come
first.

- `home.reset_device.1`, the device reset in mid-traffic at 2,048 filter sets, runs outside CI
  (`make test-long`) because each directory walk takes more than 8,000 cycles at that size. It
  passed once in this session (100,210 cycles, 6,026 s on the loaded machine), on a tree taken
  while the answer lanes were being built, not on the final RTL. The same test at 16 filter sets
  (`home.reset_device.2`) runs in CI.
- `home.stream_read.1` misses the home's streaming target: device 0 reaches 0.445 lines per
  cycle against 0.45, the others 0.464 to 0.467. Before the device's write park and line order
  stage it reached 0.459, while the write stream (`home.stream_write.1`) missed at 0.441 on
  device 0 and now reaches 0.451 on its slowest device. The two runs trade places with small
  changes of the device's timing, because device 0 is the one held back. With the answer lanes
  alone every device reached 0.463. The loss came with the intake's precedence of reads over
  evictions: in the last measurement device 0's REQ waited 8.3 cycles to reach the head of its
  link list against 5.0 to 5.5 for the others, because a device's messages to one slice leave its
  list in arrival order, so a read of another device that passes device 0's eviction also holds
  back the reads queued behind that eviction. That wait was not measured again on the present
  device. Precedence over evictions of other devices only, or a shorter bound, is not tried
  yet.
- `make coverage` and `make formal` do not cover the home agent yet.
- The link and host port shares of `mutants/home_table.tsv` are not yet in CI: their run over the
  rebuilt home did not finish in this session (H15 killed so far). Their new tests are in the
  list.
- Mutant H18 (a push into a full request list of the link) is equivalent: the link's credit
  counters drop a message beyond the device's credits before it reaches the list, so the list is
  never pushed when full, and `home.credit_overflow.*` shows the overflow dropped and logged. H03
  is waived: its line feeds only two assertions.
- `home.host_read_fairness.1` bounds the wait of a read behind three busy slices at its unloaded
  time plus two cycles, which the round-robin loader meets with no margin (8 against 8). A
  loader that idles a cycle or restarts its pointer elsewhere fails it without being wrong.
- In `home.hr7_fdat_credits.2` a WbAck waits behind a GO of the same slice and device while the
  device has no FDAT credit, because each slice has one answer lane per device. The interface
  allows it, and the GO and WbAck leave once FDAT credits return.
- The slice's intake lets a waiting eviction go once after four reads. Under read-heavy hot-set
  traffic most evictions wait for that bound (621 of 832 in `slice.hot_set.1`).
- The slice model covers neither a stall on a fully locked set nor a woken waiter that parks, and
  the protocol model needed more than its five-minute limit twice on the loaded machine of this
  session (it passes in 244 s without the limit).
- The SRSP buffers of the links (8 x 524 bits each) are flops rather than RAM, because four
  slices read their heads in the same cycle, as with the EDAT buffers.
- The home's testbenches compile the primitives that the device and the home share twice, which
  the simulator accepts with a warning, and they run in the simulator only, not under Verilator
  in CI.
- The home testbench still skips reads of the lines that a reset of the home or a failed memory
  write may have lost, for 2,000 to 3,000 cycles after a reset of the home and 400 cycles after a
  failed write, and then takes memory's content as their value.
  After a device reset, the reset device's own writes that completed before the reset stay legal
  values of their lines, although their data is lost, and a write accepted before an alternative
  value was formed but completed after it does not retire that alternative.
- No directed port-level test sends a snoop answer with data that is still inside the home when
  its device's link falls. The top-level device resets reach that case by chance (seed 2 of
  `home.reset_device.2`).

- A tracker or table spare refilled for a parked read or write can be taken first by a new
  operation that is already in S1 or S2 (review finding DR-23). Nothing bounds how often that
  repeats, and no test measures the wait of a parked operation under a stream of misses.
- The pipeline model keeps one replay queue for reads and writes. The two parks, the write park's
  count of older writes of a line, the split of the bank input and the port's line order stage are
  not model-checked.
- Beats of one narrow, WRAP or FIXED read burst that fall on one line now reach the banks one at a
  time, each after the data of the one before, because they share an ID and a line. Reading the
  stages gives about 12 cycles per beat on a hit, so a 16-beat narrow burst in one line takes
  about 190 cycles instead of about 16. No test measures it.
- The pins of the 128x64 register file route clean only at some horizontal offsets from the track
  grid. `syn/pnr/macro_snap.tcl` moves those macros onto offsets found by routing one macro alone,
  and the offsets must be measured again after a change of router or tracks.
- The ports are timed against one latency of the virtual clock (600 ps, the tree at WC) at both
  corners. Input hold at BC is therefore checked about 260 ps optimistically and rests on the
  100 ps input minimum. The 600 ps and 340 ps tree figures come from an earlier routed layout.
  On the present one the flow's skew report gives 657 ps and 561 ps at WC for its worst pair of
  registers, so the WC tree is no longer 600 ps everywhere, and the spread of the tree at either
  corner and its BC latency were not read off.
- The device's hold margin at BC after extraction is 4.3 ps. The repair aims at 10 ps after global
  route (the home agent's layout kept 5.8 ps at WC there), and the flow repairs nothing after
  detailed route.
- The home agent's ports are timed against the device's tree figures (600 ps at WC), as
  `syn/chc_home.sdc` says. In the home agent's own layout the flow's skew report at WC gives its
  worst pair of registers 886 ps and 520 ps of latency, so the port budgets rest on a tree that the
  home agent does not have. A new layout with the home agent's own figures was not run.
- The home agent's layout peaks at 17.3 GB in detailed route, the device's equivalence check at
  12.5 GB, and the two flows keep about 26 GB and 38 GB of stage databases. On the 24 GB machine of
  this project no other heavy job can run beside `make pnr`, and a full disk stopped the device's
  flow once.
- No DRC or LVS deck beyond the router's own check has been run on the GDS, because the platform
  has none.
- `make pnr` fails for the home agent, because its routed netlist is not proved equal to its RTL.
  Its layout passes its own check, and the routed netlist is proved equal to its synthesized
  netlist register by register, but that netlist against the RTL gave no answer within its
  1,800 s budget, twice (once held to 10 GB and once to 18 GB with a peak of 13.3 GB, on a machine
  otherwise idle for the second), and related no registers. The device's check of the same kind passed only once it
  was given 16 GB, and needed 1,157 s. A longer budget, synthesis for provability (which changes
  the netlist and needs a new layout) and a check of the home agent unit by unit are not tried
  yet. The gate-level run of the synthesized home agent passes.
- `make equivalence` without `NETLIST` proves the netlist that keeps the units, not the flat netlist
  sent to layout, and it was last run before the home snoop tag widened, the parks and the line
  order stage.
- The equivalence checks of `chc_bank`, `chc_mshr` and `chc_wbt` and every whole check treat
  unknown values of the RTL as free choices, every check pairs registers by function rather than
  by name, and no check covers clock crossings or glitches (the block has one clock).
- `make gls` and `make gls-home` run with zero delay and no timing checks, and only the synthesized
  layout-size netlists (`Sets=16` and 64 filter sets). `make gls-home` runs one test of the home
  alone at its ports. The event monitor and the line-state checker are off in the device's runs,
  so the invariant of one writer or many readers across instances is checked there only through
  the scoreboard's reads.
- Mutant M22 (the advance of the snoop engine's response arbiter in a cycle without a send) is
  waived, not killed. It changes only which answered snoop to another line leaves first, an order
  that the interface leaves free, and eqy finds it not equivalent, so it cannot be proved either.
- The pipeline model is cut down to finish within five minutes: one cluster operation in the bank
  at a time, one snoop per run (SnpInv or SnpData), and GrantS only to a RdShared that a write has
  joined. Two cluster operations on one line in the pipeline, a full park and the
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
