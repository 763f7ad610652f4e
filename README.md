# Rovuma-RTR

Rovuma-RTR is a 64-port router for dragonfly fabrics. Each port moves one
512-bit flit per cycle at 450 MHz (230.4 Gb/s) and has 12 virtual channels
(four traffic classes of three levels) and a 512-flit input buffer. Packets
are switched virtual cut-through through a hierarchical switch of 8 x 8
tiles. The control port is AXI4-Lite.

```
  link layer p                                                     link layer q
  flits, credits                                                   flits, credits
      |                                                                  ^
      v                                                                  |
 +-----------------------+   row bus   +-------------------+  column   +------------------+
 | input port p          |------------>| tile (row(p), c)  |---------->| output port q    |
 |  ingress, CRC, framing|  lane p     |  row pools per VC |  channel  |  column pools    |
 |  4-bank SRAM buffer   |<------------|  row arbitration  |<----------|  VC allocation   |
 |  lists per VC/column  | row credits |  column channels  |  column   |  column arbiter  |
 |  route lookup         |             +-------------------+  credits  |  link credits    |
 |  credit return        |<----------- departure network <-------------|  link transmit   |
 +-----------------------+                                             +------------------+
            ^                                                                  ^
            |                  control plane (AXI4-Lite, registers,            |
            +------------ tables, link state, counters, totals, IRQs) ---------+
```

## Features

Built and tested in this release:

- 512 bits per port per cycle, 12 VCs per port, four traffic classes of three levels; radix 4, 16 and 64 from one RTL (the whole radix-64 router is simulated outside CI)
- input port with CRC-32 and framing checks, whole-packet allocation, a four-bank 512-flit SRAM buffer with reserved and shared pools and a programmable reserved VC set, credit return and advertisement on link up, fillers and stomp for cut packets, and a read pipeline in which the list pick ends at a read register that addresses the SRAM in the next cycle, with a header copy that sends the header of an idle input on the short path, and a row lane gate that keeps one open packet per input VC and tile column on the row bus
- route lookup from a 1,024-entry group table, a 32-entry router table and a terminal table, each in two epoch banks (active, standby, open), with re-stamping, an escalation filter ahead of the choice and containment (no route, misroute, hop limit, only route switched off)
- adaptive selection per class (deterministic, minimal adaptive, UGAL, Valiant) inside the two route cycles, with a Valiant prefetch entry per input that keeps its bank and is refilled every cycle from the half of the group table that the lookup is not reading, output occupancy levels broadcast to every input and congestion hints carried in headers on local links
- class 0 order per input VC and destination through port disables, link drops, commits, bank commands, `OWN_ID` writes, headers of either epoch and VC remaps (ordered list, a fence on per-VC segment tags that step when a decision follows another route version, a bank state or `OWN_ID` change, or is sent elsewhere by the other bank than a decision of its segment, and survive the 8-bit route version going round, a bank check in the route lookup that runs the other bank's entry through the same choice so that headers of either epoch for a destination both banks send to one output keep the VC's rate, the next router's remap fence with 64-bit counts that cannot wrap, and a session fence that holds class 0 packets of a new link session, or of the session after a reset, behind those of older sessions, with the link held down while four sessions are pending so that order holds for any number of link drops)
- input lists that keep their second packet in registers, so that one VC streams back-to-back packets to one output at one flit per cycle, and a pipelined re-route engine
- hierarchical switch of TILE_DIM x TILE_DIM tiles with 64-flit row and column pools (five flits reserved per VC in a row pool and per queue in a column pool, against a row credit loop of six cycles and a column loop of five cycles for a body flit and six for a header that waits for its output VC, see `doc/known_issues.rst`), a separable row allocator split over two cycles for 450 MHz with a copy of every pool's pick per column arbiter and a registered pop in the row pools, age-class arbiters and lane turns with a stated starvation bound (a row-pool head waits at most 524, 576 and 680 cycles ready to go at radix 4, 16 and 64, proved at TILE_DIM 2 by `make formal-long`) and a departure network
- output port with VC allocation ahead of column arbitration from registered queue heads and credit fit flags, the VC map and remap hold registered on entry, with the grant ending at a winner register and the VC ownership and credit counters written from it in the next cycle, a follow-on grant so that one queue streams back-to-back packets at one flit per cycle, whole-packet downstream credit checks, credit counters that never wrap (excess credits are discarded, counted and raise the error interrupt) and link-down drop
- reconfiguration controller: VC remaps under traffic walked port by port with a quiesce bound of at most 256 cycles (proved at radix 4, floor of 4 cycles), abort before the swap with a status code and interrupt, the class 0 header fence at the output, class-mode writes that refuse class 0, role changes of usable ports as a hardware operation (the port leaves the candidate sets, its own packets drain on per-output route counts, then the new role is put in force, with status, time-out, abort and interrupt), sticky epoch-seen flags and epoch-present flags, and peer checks (a remap or `PORT_VC_MAP` write onto a VC the next router does not reserve is refused, and a peer that reserves nothing raises an interrupt), and a `PORT_VC_MAP` write that moves a class 0 entry is refused while the link is up
- AXI4-Lite control plane with the register map of `doc/interface.rst`, bank commands, indirect table access and three interrupt lines with status, enable, write-one-to-clear and per-port link and credit-excess events
- statistics: 64-bit counters per port of packets and flits in and out and of every event code (each drop reason among them), taking every event of every port in every cycle, plus 64-bit event totals over all ports
- link-enable outputs held low in reset and until the group tables are cleared, and a link that stays up through a reset counted as down, with its link enable low, until it has gone down, so that it opens no session
- coverage in CI: line and branch coverage of the RTL and the test plan's cover points, with a format check of every RTL file against Verible in `make lint`, read with `verilator_coverage` from the runs of `make test` (`make coverage`)

This tree is not a release, because timing is not closed at radix 64: after synthesis the input port misses setup by 323 ps, the tile by 163 ps and the output port by 100 ps, and the top level misses removal at a unit reset pin by 3 ps before layout. At radix 16 `make pnr` fails, because of the units laid out as parts and glue only the departure network's glue is clean. `doc/known_issues.rst` lists every open point.

## Measured results

Figures of this tree. The radix-64 top-level figures were measured on
commit abfc5e1 and the radix-16 ones on commit abfc5e1, both with this
tree's RTL, the synthesis and gate-level figures on the RTL and scripts of
commit 2c3a0b8, which are this tree's, the radix-4 figures in this tree's CI
run (`doc/verification.rst`, CI run time), and the layouts as
`doc/timing.rst` (Layout results) gives.

| figure | target | measured | make target |
|---|---|---|---|
| zero-load latency, header in to header out | at most 12 cycles | 12 cycles at radix 4 (`make test-top`, basic), radix 16 (240 packets) and radix 64 (252 packets) | `make latency`, `make latency-r64` |
| accepted throughput, 64 ports, uniform random 1 to 9 flits, 20,000 cycles | at least 85% | 97.84% | `make throughput` |
| accepted throughput, same traffic at radix 16 (16 ports) and radix 4 | | radix 16: 94.25%; radix 4: 96.32% | `make throughput-r16`, `make test-top` (throughput, in CI) |
| adaptive routing with one slow global port, 0.5 offered | UGAL at least 75%, minimal figure beside it | radix 64: UGAL 99.4% (49.5% of it non-minimal), minimal adaptive 50.1%; radix 16: UGAL 100.9% (51.2% of it non-minimal), minimal adaptive 50.0%; radix 4: UGAL 94.4% (47.4% of it non-minimal), minimal adaptive 50.0% | `make adaptive-r64`, `make adaptive` |
| reconfiguration script at 0.8 load, 20 operations | no loss, no input stalled over 256 cycles | radix 64: longest stall 1 cycle, 57,172 packets, 3 not delivered, all counted as `DROP_DISABLED`; radix 16: 1 cycle, 13,480 packets, 3 counted as `DROP_DISABLED`; radix 4: 12 cycles, 3,419 packets, 2 counted as `DROP_DISABLED` | `make reconfig-r64`, `make test-top-r16` (reconfig), `make test-top` (reconfig) |
| single flow, one input VC to one output, lengths 1 to 9 | one flit per cycle | 1.000 for every length, classes 0 and 1, radix 4 and 16; 1.000 as well for class 0 headers of a neighbour whose epochs alternate or change every 8 headers, at 1 and 9 flits, radix 4 and 16, where both banks send the destination to that output (a destination whose output the two banks give differently runs at 0.084 and 0.450, known issue) | `make test-top` (single_flow, epoch_rate), `make test-inport` (rate, c0_bank_free) |
| one VC on reserved row credits, others holding the shared row space | one flit per cycle | 1.000 at radix 4 and 16 in the tile's testbench, whose input model keeps the row credit timing before the read pipeline; with the read pipeline the row loop is six cycles against a reserve of five, and the top level measures 0.8333 at radix 4, the stated 5 flits in 6 cycles (known issue) | `make test-switch` (stream), `make test-top` (row_shared_held) |
| one tile row queue on reserved column credits, others holding the shared column space | one flit per cycle | not met in the router (known issue): 5 flits in 7 cycles (0.714) for one-flit packets to a VC that holds fewer credits than a 9-flit packet, and 9 flits in 15 cycles (0.600) for 9-flit packets whose VC has only its 9 reserved credits at the next router, measured 0.714 and 0.600 at radix 4. The tile alone gives 1.000 at radix 4 and 16, because its testbench returns every column credit at a body flit's timing | `make test-top` (column_held), `make test-switch`, `make test-switch-r16` (column_stream, the tile alone) |
| single VC at the 100 m credit round trip | the reach the interface states (about 81%) | 0.789 of line rate at 512 flits (the figure for whole 9-flit packets); 0.053 at 128 flits | `make single-vc`, `make test-top` (single_vc) |
| single VC at the 100 m round trip, only that VC reserved at the next router | 512 flits over the 513-cycle loop (0.998), 0.982 for whole 9-flit packets | 0.955 at 512 flits (known issue) | `make single-vc-rsv1` |
| switch starvation bound | stated | row-pool head at most 524, 576 and 680 cycles ready to go at radix 4, 16 and 64, proved at TILE_DIM 2 on this tree's allocator RTL; a column request waits at most 1 cycle at radix 4 and 8 at radix 16 (k-induction) | `make formal-long`, `make formal-column-age`, `make test-switch` |
| coverage of the RTL over `make test` | 90% of lines and branches, every cover point | 100.0% of lines (3,042 of 3,042) and 99.7% of branch arms (1,027 of 1,030) over the 176 data files of this tree's unit and radix-4 top-level runs (two-core CI run of commit 8a1de24); every count checked against its run's length; every one of the 103 cover points hit except the tile column arbiter's oldest-wins point, which is excluded because `make formal-column-age` proves it unreachable at radix 4 and 16, and the counter bank's clear-and-read point, a known miss that no run reaches | `make coverage` |
| timing at 450 MHz, radix 64, after synthesis, slow corner | no negative slack | not met. Setup / hold in ps on this tree: input port −323 / +7, tile −163 / +13 and output port −100 / +13 (each after its attempts, `doc/known_issues.rst`); departure network +526 / +14, control plane +610 / +1, reconfiguration controller +292 / +14, per-output route counts +554 / +14, broadcast unit +1,235 / +48; top level with every unit as a black box +460 / −3, where the hold miss is the removal check of a reset release flop at a unit pin, before layout adds wire (`doc/timing.rst`, Results at radix 64) | `make synth-<unit>`, `make synth-rvr_router` |
| mutant table, one-line RTL faults | every survivor killed by a test or proved equivalent, at most two waived | 72 rows, all run in CI on this tree: 57 killed by their tests, 8 proved equivalent, 1 waived (M001), 6 removed with their faults carried by M049 to M053 and M070, none survived | `make mutants-ci` (in CI) |
| layout at radix 16, 450 MHz | every net routed, no DRC, no negative slack | not met. `make pnr` lays out every unit, whole or as its parts (laid out as macros) and its glue with those macros placed in it. Every part laid out on this tree, the broadcast unit and the departure network's glue with its 16 port counters are clean at both corners, and 18 layouts in all are clean. The glue of the control plane has no finished layout (its detailed routing was stopped for memory), the glue of the tile and output port miss setup by about 0.9 and 1.4 ns before routing, on paths between their macros, and the input port's glue was not attempted (`doc/known_issues.rst`, `doc/timing.rst`, Layout results). No ECO or metal change was made | `make pnr`, `make pnr-<block>`, `syn/report.sh --pnr` |
| `bash .ci/run` | under 25 minutes on 8 cores, under 60 on 2 | 8 cores: 15.4 minutes on commit ab72d2f, alone but for one radix-64 simulation in its first minutes; 2 cores (`taskset -c 0,1`): 51.4 minutes on commit 8a1de24, beside other jobs held to the other six cores | `.ci/run` |

## Contents

| path | what |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/rvr_router_r4.f`, `_r16.f`, `_r64.f` are the file lists of the three builds |
| `rtl/include/` | shared constants, sizes and the register map |
| `dv/` | bound checkers, bus-functional models, unit and top-level testbenches, formal and model-checking sources, mutants |
| `doc/` | specification (`interface.rst`), microarchitecture, verification plan, design review, known issues |
| `syn/` | synthesis and layout configuration for the OpenROAD flow with ASAP7 |
| `sw/rvr_regs.h` | register header for software |

## Build and test

The test command is

```
make ci
```

It runs `lint` (Verilator `-Wall`, slang and a `verible-verilog-format` check of every RTL file), `elab` (Yosys), `test` (unit
tests at radix 4 and 16 and two at radix 64, and every top-level test with the
throughput figure at radix 4), `coverage` (lines,
branches and cover points over the runs of `test`, whose builds are
instrumented), `formal` (SymbiYosys proofs at small sizes, see
`doc/formal.rst`) and `mutants-ci` (every row of the mutant table: the test of
each row in CI, the proof of each row proved equivalent and a count of all rows,
see `doc/mutants.rst`) in one parallel make with one job per core. The top-level
tests named in `TOP_XFAIL` in `dv/top/top.mk` and the cover points in
`dv/coverage/known_missed.tsv` are known failures, each listed in
`doc/known_issues.rst`. They run to a verdict and print their figures without
failing `make ci`. `bash .ci/run` checks the tools, installs what is missing
(ccache among them) and runs it. Its run time on two and eight cores is
recorded in `doc/verification.rst` (CI run time).

Some checks run only outside CI, because each takes more processor time than
CI can give it. `doc/verification.rst` (CI run time) lists them with their
last result.

| target | what | time | last result |
|---|---|---|---|
| `make formal-long` | row-pool head bound of the tile allocator (abc pdr, TILE_DIM 2) | 21 to 38 minutes of one core | proved on commit e375294, whose allocator RTL and harness are this tree's, in 29 minutes beside other jobs |
| `make formal-inport_order-cover_turn` | cover of a class 0 decision whose route version has gone a whole turn and reads equal again (259 steps) | 7 to 10 minutes of one core | reached in step 259 on this tree's ordering unit and harness (commit c16ec79), in 7 minutes 10 s of wall clock beside other jobs |
| `make test-top-r16` | the radix-16 top-level set: the figure runs, random traffic, the port-count tests, the role tests, `remap_walk` and the class 0 order and epoch rate tests across banks | 21 minutes of wall time for the build and the runs at three jobs, beside syntheses, a layout and gate-level runs | pass on commit abfc5e1 (this tree's RTL): 26 runs and `make latency` (12 cycles), throughput 94.25%, UGAL 100.9% with minimal adaptive 50.0%, reconfiguration stall 1 cycle with 13,480 packets and 3 counted as `DROP_DISABLED`, `epoch_rate` 1.000 in all 12 streams |
| `make -j2 sweep-top` | seed sweep at radix 4 of `random`, `backpressure`, `linkdrop`, `reconfig`, `role_change_load` and `drop_disabled` (`SWEEP_TESTS`, `SWEEP_SEEDS`, seeds 2 to 101 unless given); `make sweep-keep` repeats the seeds that once failed | about 7.5 s of processor time per run, 60 minutes of wall time for the 600 runs with the build beside other jobs | not run on this tree's RTL: its one start on commit abfc5e1 lost its build to the kernel's memory limit beside a layout and the radix-64 build, and was not repeated. On commit 668a366, before the bank check: 600 of 600 runs pass, `make sweep-keep` passes, and `epoch_mix`, `bank_reuse`, `bank_reuse_early`, `vc_class_mix`, `column_held`, `reset_link_up`, `misroute_dest`, `version_wrap`, `version_wrap4`, `linkdrop_window`, `c0_session` and `session_flap` pass on seeds 2 to 11 (120 runs). `make -j3 sweep-keep sweep-top` built the sweep binary twice at once and one build failed, so the two are run one after the other |
| `make test-switch-r16` | the tiles at radix 16 | build about 14 minutes and run about 3 minutes of processor time | pass on commit 82f1578, whose tile RTL is this tree's |
| `make test-ctrl-r64` | the control plane at radix 64 | about 5 minutes of processor time | pass on commit 82f1578, whose control plane RTL is this tree's, 49,029 checks |
| `make test-depart-r64` | departure network at radix 64 | build about 9 minutes | pass on commit 82f1578, whose departure network RTL is this tree's |
| `make top-r64`, `latency-r64`, `throughput`, `adaptive-r64`, `reconfig-r64` | radix-64 top level | build about 38 minutes of wall time, 15 runs about 70 minutes at two jobs and `latency-r64` after them, beside syntheses, a layout and CI runs (28.0 minutes at 4.2 GB and 31 minutes at four jobs on commit 73ba00b) | pass on commit abfc5e1 (this tree's RTL): the figures above and `basic`, `random`, `backpressure`, `errors`, `linkdrop`, `reset`, `role_change_load`, `c0_session`, `epoch_present`, `peer_check`, `drop_disabled` and `epoch_rate` (all 12 streams at one flit per cycle) |
| `make lint-r64-full` | Verilator lint of the whole radix-64 build | 28 minutes of wall time, with a largest process of 20.4 GB | no warning on commit 668a366, before the bank check; not run on this tree's RTL, because at 20.4 GB it cannot share the machine (`make lint-r64` runs every radix-64 unit alone in CI) |

Also outside CI: `make model` (Murphi models, `doc/models.rst`; needs the Debian
package rumur), `make latency`, `make single-vc`, `make single-vc-rsv1`, `make synth`, `make pnr`
and `make gates`. `make synth` takes each radix-64 unit alone with the OpenROAD
flow and ASAP7 (`doc/timing.rst`). `make pnr` lays out every unit of the
radix-16 router from `syn/config.mk` and `syn/constraint.sdc`. The units of
at most 40,000 cells (`rvr_route_bcast`, `rvr_reconf`) are laid out whole.
Each larger unit is laid out unit by unit: every part of it is laid out as a
macro, and then its glue, the rest of the unit, with those macros placed in
it, so that the glue's layout is the whole unit (`doc/timing.rst`, Units at
radix 16). `make pnr` attempts every layout, prints one row per layout and
fails if any is missing or not clean. `make pnr-<block>` runs one of them.
`make gates` synthesizes the radix-4 netlist (1.48
million cells), which does not fit in 24 GB whole in Verilator or Icarus, so
it is split at its units. On this tree's netlist its basic test passes
(`make gates-top`) and so does its start from X (`make gates-reset`). The radix-4, 16 and 64 testbenches are built hierarchically
(`dv/top/rvr_hier.vlt`), with each port and tile module compiled once. The
radix-64 build took 28.0 minutes on commit 73ba00b on a shared machine (4.2 GB in
its largest process), and its 15 runs take about 110 minutes of
processor time, which does not fit in CI. The test plan and results are in
`doc/verification.rst`, and `doc/known_issues.rst` lists what is open.
