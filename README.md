# Chiclayo-DCC

Chiclayo-DCC is a 1 MiB, 16-way, four-bank coherent device cache with 64-byte lines for an
accelerator that shares memory with a host CPU through a home-snoop protocol. One instance serves
one compute cluster through an AXI4 slave. A 64-entry ordering table holds every victim with its
data until the home acknowledges it, so dirty evictions and fills stream without stalling a bank.
Regions of the device's own HBM can be owned by one instance, which then reaches them through an
AXI4 master without host messages.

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
| `dv/` | unit testbenches of the primitives, the bank pipeline and the trackers with the table, and the four-instance top-level testbench with its behavioral home |
| `doc/` | `interface.rst` (ports, messages, registers, ordering), `protocol.rst`, `microarchitecture.rst`, `design_review.rst` |
| `syn/` | timing constraints |
| `sw/` | `chc_dcc_regs.h`, the software view of the APB registers |
| `mutants/` | the table of deliberate test bugs and the scripts that draw and run them |
| `tools/` | tool bindings of the Makefile and their versions (see `tools/README.rst`) |

## Use

The test command is `make lint test elab mutants`, and `.ci/run` runs it after checking that the
tools are installed. `make lint` runs Verilator `-Wall` and slang on the product build
(`Sets=256`) and the layout-size build (`Sets=16`), with every waiver and its reason in
`rtl/lint/waivers.vlt`. `make test` runs every line of `dv/regress.txt` in parallel and prints one
line per run and a closing count. `make elab` reads the whole design through synthesis lint for
both builds. `make mutants` applies the mutants of the units listed in `mutants/enabled.txt`.
`make synth` synthesizes one full-size instance and runs outside CI. The tools behind each step and
their versions are listed in `tools/README.rst`.

## Features

The features below run in `make test`.

- AXI4 slave with INCR, WRAP and FIXED bursts of any size and length, byte strobes, zero-strobe
  beats completed without a bank access, exclusive accesses answered OKAY, SLVERR for illegal
  bursts and for lines of a region that another instance owns, per-ID R and B order, 128 read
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
- An ownership unit with the 1,024-region owner table, the six-step flip sequencer, the HBM master
  for lines of owned regions, and the APB registers described in `doc/interface.rst` and
  `sw/chc_dcc_regs.h`.

The top-level testbench runs four instances against one behavioral home with a directory, a host
agent, host memory and HBM models, configurable latency (a fixed 120-cycle round trip among its
modes) and the home rules of `doc/protocol.rst`. A transaction-level model and scoreboard check
every read, and checkers watch the link and the line states of every agent for the invariants
(one writer or many readers, no request while the line's writeback is pending, one tracker and
one table entry per line). Top-level runs start every flop of the instances from a random value.

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| read hits, random addresses, warm cache | 0.9 lines per cycle | 0.999 | `make test`, run `top.read_hit_rate.1` |
| streaming read misses, every victim dirty, 120-cycle round trip | 0.45 lines per cycle | 0.482 | `make test`, run `top.stream_miss_read.1` |
| streaming write misses, same conditions | 0.45 lines per cycle | 0.482 | `make test`, run `top.stream_miss_write.1` |
| snoop without conflict, SNP in to SRSP out | 12 cycles | 8 | `make test`, runs `top.snoop_latency.1` and `.2` |

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| worst slack, register to register, synthesis estimate after repair, slow corner | met at 333 MHz (3.0 ns) | +4.7 ps | `make synth` |
| worst slack, register to register, written netlist before buffering | met at 333 MHz (3.0 ns) | -430.3 ps | `make synth` |
| area, cells, registers | none given | 407,448 um2, 684,386 cells, 152,137 registers | `make synth` |
| macros | none given | 1,104 of 128x64 and 16 of 64x64 | `make synth` |

The synthesis tool spends spare time on area, so its estimate lands near zero when the clock is
met. The written netlist has no buffers on nets of high fanout, which layout adds, and its figure
is pessimistic. Sign-off timing needs layout, which is not built yet.

## Known issues

Each line is a failing check, a missed target or a part not built yet, with its reason.

- Six mutants survive their tests. M18 and M20 (drain tracking of the read path for a flip, in
  `chc_port_read.sv`) need a flip while reads to the region are in flight at the port, which no
  test runs yet. M22 (the round-robin advance of the snoop engine's response choice) and M24
  (`has_data` set on a response sent without a lookup, in `chc_snoop.sv`) are not reached by the
  smoke and hot-set runs. M28 (the write enable of `IRQ_ENABLE`) and M30 (the error flag cleared at
  a flip start, in `chc_own_regs.sv`) need register tests. The shares of the port, snoop engine and
  ownership unit are therefore not in `mutants/enabled.txt`, and CI runs the shares of the
  primitives, banks, trackers, table and link.
- Line and branch coverage is not measured (no `make coverage` yet). The top-level testbench
  compiles under Verilator in about 26 minutes, and the cluster tests with snoop traffic failed
  there with directory errors in the behavioral home that the simulator does not show. The cause
  is not found.
- The written netlist of `make synth` fails timing by up to 430 ps on register-to-register paths
  (per-ID order heads of the port, the table's and trackers' round-robin picks and free pools),
  while the synthesis estimate after repair meets 3.0 ns. Layout (`make pnr`), equivalence
  checking of the netlists and gate-level simulation are not built, so timing is not signed off.
- Directed top-level tests not written yet: a snoop in the cycle its line enters the table, a miss
  and a snoop against a posted writeback in both orders with each snoop type, four secondary reads
  on one tracker with the other banks hitting under R backpressure, reads to a region held in the
  replay queue during a flip (DR-8), a flip with a multi-beat write burst half issued (DR-14), a
  read joining a tracker between its fill's S0 and S2 with a full response queue (DR-18), the
  unexpected-message and reserved-opcode cases, and the cover points of every snoop rule row.
- A refused claim is checked through the flip status and the home's owner, but the instance's
  owner table is not read back over APB (DR-15). No test yet checks the reset values, access types
  and PSLVERR of every register, or `irq_o`.
- The Murphi models of the message protocol and of one bank pipeline (`make model`) and the
  SymbiYosys proofs of the trackers and the table at eight entries (`make formal`) are not in the
  repository yet, so `doc/protocol.rst` reports no model results and no counterexample has become a
  directed test.
- The top-level tests run at `Sets=256` only. The layout-size build (`Sets=16`) is linted and read
  by synthesis lint, and was run by hand but is not in the regression.
- A flush step compares the region bits of each way but not the window base, so a home line whose
  address bits [30:21] equal the region is flushed as well. The port holds bursts starting in the
  region below the flipped one too, and the trackers' and table's drain checks compare only the
  region bits. Each of these delays or widens a flip but loses no data.
