Known issues
============

This is the one list of what is failing, unmet or weak in this tree. Each
line gives the reason. A release needs every feature built, its targets met
and no known data corruption or hang. Every feature of the requirements is
built and no top-level test of CI is known to fail, but this tree is not a
release: timing at 450 MHz is not closed at radix 64 (the input port misses
by 542 ps, the output port by 423 ps and the tile by 301 ps after their
attempts, and the top level by 2.5 ps between two units), ``make gates`` has
no simulation result, and at radix 16 only the departure network, the
broadcast unit, the reconfiguration controller and some parts of the other
units have a clean layout. Six of 190 seeds of the radix-4 ``linkdrop`` sweep
fail on a fault of the testbench's link model, which is not yet fixed.

Unmet targets and checks
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - radix-64 top-level simulation
     - The radix-64 top level runs only outside CI, because its build takes 50.4 minutes of processor time (33 minutes at three compile jobs on a loaded machine, 2.1 GB in its largest process). On commit 83bbbc3 every radix-64 run passes: ``make latency-r64`` 12 cycles, ``make throughput`` 98.15%, ``make adaptive-r64`` UGAL 99.4% and minimal adaptive 50.0%, ``make reconfig-r64`` with a longest stall of 1 cycle and 2 of 57,663 packets not delivered, both counted as ``DROP_DISABLED``, and ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``. They were not repeated on this tree, whose input port, tile, output port and reconfiguration controller have changed since (timing attempts with the cycle behaviour at the pins unchanged, and the settled role status and peer grace), so the radix-64 figures of the README are those of commit 83bbbc3. The same tests pass at radix 4 in CI and the radix-16 set passes outside CI on this tree.
   * - make synth
     - Three units miss setup at radix 64 after their attempts, each listed with its best figure and its worst path (``doc/timing.rst``, Failing paths). The input port misses by 542 ps (``make synth-rvr_inport``) after three attempts (−2,335, −1,504 and −542 ps). The third keeps the sideband of each list's read slot in flops, registers each list's usable flag from ``lnk_live``, selects every field of the granted list with the one-hot grant and selects the advance last. Its worst path runs from a list's column register through the eligibility, the 108-list arbiter and the one-hot select of the granted read slot to the buffer's read bank and address, and fans out unbuffered to the bank's SRAM macros (``addr_in``). Closing it needs the pick and the SRAM read in separate cycles, which changes the cycle behaviour and is not built. The tile misses by 112 ps (``make synth-rvr_tile``) after four attempts (−543, −301, −146 and −112 ps), the last two on the microarchitecture with a column copy of every pick, a registered pop for the row pools' counts and the arriving column credit held in both checks. Its worst path runs from the output port's credit register (``out_ccrd_ql_q``, with the quarter-period input delay of a run of the tile alone) through the second check's lane compare, the column arbiter and the grant to the pop, whose net drives the update of every queue of the pool without a buffer tree, into a row pool's second entry. A pop decoded per queue from a one-hot copy of the pick's queue is the next step we see, and it is not built. The output port misses by 423 ps (``make synth-rvr_outport``) after three attempts on the rebuilt allocator (−736, −453 and −423 ps). The third registers the winner ahead of the VC and credit writes. Its worst path starts at the live VC map input (``cfg_vc_map``, a quarter-period input delay, a control-plane register in the router) and runs through the map veto and request forming, the handoff arbiter and the winner's shared take into ``u_vcalloc/out_win_shr_shift_q``. The shift worked out per request ahead of the arbiter would shorten it, and it is not built. The other units meet setup: ``rvr_depart`` +134 ps, ``rvr_ctrl`` +774 ps, ``rvr_reconf`` +714 ps, ``rvr_route_bcast`` +1,323 ps, ``rvr_reconf_count`` (a unit of its own for this run) +586 ps. ``rvr_tile_alloc`` meets setup alone with +54 ps on this RTL. ``rvr_route`` (+247 ps) keeps the figure of an earlier tree, and its RTL has not changed since. ``rvr_router`` with every unit as a black box (``make synth-rvr_router``) misses setup by 2.5 ps between two units: a VC map register of the control plane into the VC map input of an output port, the output port's worst path above seen from its real launching register. Hold at the top level is +31 ps. The top-level figures use boundary models with the worst bit of each bus and no wire parasitics, and the run took 39 minutes, nearly all of it OpenSTA's first timing update. Hold after synthesis (−6 ps on the output port and on the tile, a column channel or row bus input straight into a register-file macro) is left to layout.
   * - linkdrop sweep seeds
     - Six seeds of the radix-4 ``linkdrop`` test fail in the seed sweep (``make sweep-open``, seeds 82, 99, 131, 141, 174 and 183 of the 190 seeds 22 to 211), each with one packet fewer counted as ``DROP_NOROUTE``, ``DROP_LINKDOWN`` or ``DROP_DISABLED`` than the scoreboard expects (seed 82: 21 counted, 22 expected). Seeds 82 and 99 fail with the same counts on the RTL before the list manager's split. The runs were traced at every port: in each failing seed a one-flit packet leaves the falling port in the cycle right after its link falls (seed 82: link of port 1 down at cycle 1803, head-and-tail flit out at 1804). The link model receives only while its link is up, so it drops that flit, and at the fall it marks as cut only the packets it has started to receive, so the scoreboard expects this packet as a counted drop. The router sent the whole packet and counts nothing, which the interface allows (``doc/interface.rst``, Link channels: a flit on the wire when the link falls may be lost by the link layer and is not counted). This is a fault of the testbench, not of the router: the link model must give a one-flit packet in that cycle the same allowance it gives a longer packet that loses only its tail. The fix is not made. The interface also lets a flit leave in the second cycle after a fall, which the model does not allow for, and no trace showed one.
   * - make pnr
     - At radix 16 the departure network is the only large unit with a clean layout as a whole: its glue with the 16 port counters as macros (``make pnr-rvr_depart_glue``) and the counters themselves are clean at both corners on this tree's RTL and port rule, and the glue took two attempts (288 global-route overflows between macros 4 um apart, then clean with 12 um channels). Its detailed routing held 21.6 GB, nearly the whole machine, so the glue of a larger unit may not fit. The broadcast unit and the reconfiguration controller are clean whole, under the earlier port rule and, for the controller, on its RTL before the peer grace change. Clean parts on this tree: the two kinds of input list, the control plane's statistics (under this tree's port rule), the input port's credit return and ingress, the control plane's counter bank and per-port registers (under the earlier port rule, not run again). The row pool (``make pnr-rvr_pool_row``) missed in two attempts: hold at its macros' write data under the earlier port rule (-12 ps left at the resizer's buffer limit), then 251 global-route overflows at its output pins, after which global routing now passes small overflow to the detailed router; no run has followed that change. The column pool (``make pnr-rvr_pool_column``) missed hold in two attempts on an earlier tree, with a bypass register the output port's pools do not have, and its third run, on this tree without the bypass and under this tree's port rule, had its hold repaired after clock tree synthesis and 82 global-route overflows passed on, and was stopped after over 30 minutes in the incremental global routing that follows repair, with no result. The input buffer (``make pnr-rvr_inport_buf``, 48 SRAM macros) passed clock tree synthesis with its hold repaired and global routing with no overflow, and its detailed routing was killed by the kernel for lack of memory while the CI run was measured beside it, so it has no result. The output port's allocator is now laid out with its credit unit (``rvr_outport_vcalloc_credit``, 39,677 cells), which misses setup by 41 ps after synthesis on the VC map input path of the radix-64 miss and has not been laid out. ``rvr_route`` and the glue of the control plane, output port, tile and input port have not been laid out, and only the departure network's glue is set up. Three blocks are over 40,000 cells and need an RTL split before a layout: the row allocator ``rvr_tile_alloc`` (47,566 cells), the ordering unit ``rvr_inport_order`` (41,525) and what is left of the list manager ``rvr_inport_lists`` after its lists became parts (about 54,000 by a plain Yosys estimate, 30,000 of it the remap fence). Every layout on the earlier port rule would need a new run to count under this tree's SDC. The top-level glue was not attempted (``doc/timing.rst``, Layout at radix 16).
   * - gate-level check
     - ``make gates`` has no simulation result. The radix-4 netlist is synthesized (``make gates-synth``, 37 minutes, 4.7 GB) and has 1.46 million cells, and every one of its 259 cell types has a model. It does not fit in the machine's 24 GB in either simulator: Icarus held 16.7 GB while still compiling and needs about 22 GB by the per-cell figure of a pool netlist, and Verilator held 13.6 GB after 20 minutes with no C++ written. Both were stopped, so neither the basic test on the netlist (``make gates-top``) nor the reset-from-X check (``make gates-reset``) has run. The first synthesis of this tree kept every unit as a black box, because the router's black-box list of ``make synth`` reached the gate-level run, and failed in seconds. A per-unit Verilator build (``hier_block``) or a host with at least 32 GB is the next step (``doc/timing.rst``, Gate level).
   * - coverage
     - ``make coverage`` over the 135 data files of the CI run of this tree reaches 100.0% of lines (2,886 of 2,886) and 98.7% of branches (4,456 of 4,516). ``rvr_router.v``, ``rvr_ctrl_axil.v``, ``rvr_inport_crc.v`` and ``rvr_depart.v`` are excluded as whole files, because they hold no statement that carries a point. ``c_arb_oldest_wins@u_column_arb`` (the column arbiter of a tile) is listed in ``dv/coverage/known_missed.tsv`` and is reported without failing ``make coverage``. No directed test reaches it: by the Starvation bound section of the architecture a column arbiter has TILE_DIM requesters in round robin, so a request loses at most TILE_DIM - 1 times between two of its own grants and its wait count stays below the first age step of 4. A bounded cover at TILE_DIM 2 (``dv/unit/switch/fv_column_age.sby``, outside CI) reached no column request in the oldest class, within 64 steps for a harness equivalent to the committed one and up to step 43 for the committed file, whose run was stopped there. That is a bounded result, not a proof, and the point is neither proved unreachable nor removed.
   * - mutant rows
     - No row survives. Of the 53 rows of the table, 39 are killed by their tests and 8 are proved equivalent, all in CI (``make mutants-ci``), and 5 are removed because their line is gone, with their faults carried by M049 to M053. M001 is waived, one of the two rows allowed. Its argument (``doc/mutants.rst``, Waived row) is written as a k-induction miter whose base case fails after the reset cycle, where the miter leaves the inputs of the input lists free (a link event in the reset cycle wakes the empty lists of one VC in the mutant), so it is not a proof, and the run took 369 s of processor time. The proofs from reset (M020, M021, M034, M043) start storage without a reset at zero in both copies, and the structural proofs (M014, M019, M027, M039) hold from equal state in both copies, so neither kind covers a power-up state in which the copies differ.
   * - single-VC reach at 512 flits
     - ``make single-vc`` (radix 4 with 512-flit buffers, every VC reserved, 513-cycle credit delay) measures 0.785 of line rate for one VC, against 0.789 for the 45 whole 9-flit packets that its 413 flits of space hold and the "about 81%" that the Credit protocol section states. So a single VC does not reach line rate on a 100 m cable while all 12 VCs are reserved, as the specification states. A port with fewer reserved VCs gives one VC more space, which has not been measured.
   * - Murphi model times
     - Measured whole with one verifier thread: credit 22 s, order 116 s, order-buf3 145 s, columns 100 s, retag 99 s, remap-drain 103 s, remap-drain-flap 151 s of processor time. ``model-order-columns-hang`` took 310 s and is cut down to run without link changes (185 s). Seven configurations have not been measured whole.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - RADIX 64 departure network simulation
     - It runs outside CI as ``make test-depart-r64``. CI simulates the same RTL at RADIX 16 and lints and elaborates it at RADIX 64.
   * - radix-16 top-level set, radix-16 tiles, radix-64 control plane
     - They run outside CI (``make test-top-r16``, ``make test-switch-r16``, ``make test-ctrl-r64``), so that CI fits a two-core machine, and all three pass on commit 83bbbc3. ``make test-top-r16`` also passes on this tree, with the same figures. CI runs every top-level test and the throughput figure at RADIX 4, the tiles at RADIX 4 and in parts and the control plane at RADIX 4, and it lints and elaborates the RADIX 16 and 64 builds. A fault that shows only with 16 ports or 16 tiles is therefore not caught per landing.
   * - top-level gaps
     - Not tested at the top level: hint values written by local outputs (the scoreboard checks their slot numbers only). The two-pass bank reuse rule of the interface (design review P5) is a software rule with no test. ``linkdown_pick`` cannot see the internal pick cycle, so it sweeps the link fall over a window of cycles around it and judges each trial from the pins, and ``role_commit`` sweeps its write over the end of a change and takes the end cycle from the rise of ``rvr_irq_reconfig`` (``doc/verification.rst``). No test writes the role of the port of a change that has just ended, in E + 1 after an abort or E + 2 after a commit, checks the bound of E against the last header of the drain or the first route cycle that sees the new role, or checks the advertisement round at ``rvr_in_crd_*`` (design review E1, E6 and E10).
   * - 64-bit counter reads
     - No counter reaches 2^32 in a top-level test, so a torn read across a carry into the high word is exercised only in ``make test-ctrl``.
   * - interrupt lines
     - The lines are compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at sampled points in ``regmap``, ``crd_excess`` and ``remap_abort`` and checked low in reset from the second edge of each reset. There is no cycle-by-cycle check, because the status bits are not visible at the pins.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It did not come back in a sweep of ``random`` over seeds 1 to 600 at radix 4 and seeds 2 to 51 at radix 16 with every checker bound, nor in the 577 radix-4 runs of ``make sweep-top`` on this tree (``doc/verification.rst``, Checker seed sweep), and it is not attributed.
   * - formal scope
     - The pool and the quiesce bound with the output's VC allocator connected are proved (``doc/formal.rst``). The quiesce properties that involve the allocator have no bound checker in simulation. Only the credit part of the input port is proved.
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap or the session fence.

Known failing tests
-------------------

``version_wrap`` (``top-run-r4-version_wrap``) fails on this tree, with
``a_out_credits_back`` of ``rvr_router_chk`` at cycle 6,311: port 1 holds 101
of its 128 credits at quiescence. The test holds port 1's downstream credits on
purpose while a class 0 packet is stuck toward it, sends four more packets of
the flow behind it and then packet c. With the column reserve of five flits the
column pool keeps 9 flits of one (class, level) queue of a tile row instead of
20, so the router takes in one packet fewer of the stalled flow. The link model
then has no credits for the whole of c, sends nothing, and no flit crosses a
pin for 2,048 cycles while the test still holds the credits, which the checker
reads as credits lost. No flit or credit is lost (the other 50 runs of
``make test-top`` pass, and the switch and output port tests count every
credit). A copy of this tree with ``POOL_RSV`` set back to 4, and nothing
else changed, passes ``version_wrap``. With that reserve the column loop of
five cycles is not covered, so ``column_stream`` would fail, and its rate there
was not measured. The test or its checker can mask the check while it holds credits,
or a column pool of 128 flits (``doc/architecture.rst``, Credit loops) keeps
more than the old 20 flits per queue. Neither is done. The test is not in
``TOP_XFAIL``, so ``make test-top`` fails. The earlier history follows. ``role_commit``, ``peer_reset`` and ``peer_check`` failed on commit
cdbe59a, in which the interface first stated the end of a role change and the
peer grace, and pass now that ``rvr_reconf`` follows those rules.
``role_change_load`` and ``c0_session`` failed on the earlier tree
because of their own expectations, which the interface did not support (a
pending state read after the change had already ended, and credits held by
the link model counted as lost), and both tests were corrected. ``fence_wrap``
and ``session_flap`` were written for the remap fence wrap and the session
queue limit and pass with their fixes. Outside CI, every radix-64 run
passes on commit 83bbbc3. The radix-16 set (``make test-top-r16``) and the
seed sweep at radix 4 (``make sweep-top``, ``doc/verification.rst``, Checker
seed sweep) pass on commit 772ece0, the sweep once a fault of the reference
model, shown by two ``reconfig`` seeds, was fixed. Those seeds are kept as
``make sweep-keep``. None of these was repeated after the input port's third
timing attempt, the tile's second or the change of the peer grace and role
status in ``rvr_reconf``, which ``make ci`` checks at radix 4.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - state
   * - remap fence width
     - The remap fence counts and targets are 64 bits (``doc/architecture.rst``, Next router), about 2,700 flops more per input and a 64-bit compare behind the fence VC select. The input port has been synthesized whole (492,427 cells, of which the ordering unit ``rvr_inport_order`` is 45,550), but the share of the fence width in it and the timing of the fence compare were not separated.
   * - drops at the input and the remap fence
     - A class 0 packet dropped at the input counts toward the remap fence of its VC only once no class 0 packet of that VC is in the switch. A next router that breaks the remap rules and keeps a stream of later class 0 packets on that VC in the switch delays a fenced packet until the stream pauses. Under the remap rules those later packets wait behind the fenced one, so this does not arise.
   * - link down with four sessions pending
     - While four class 0 sessions of an input are pending and its link is down, ``rvr_link_en`` of the port stays low until one opens, and the next router drops or re-routes what it holds for the port meanwhile. The deadlock that holding the credit advertisement instead would cause (design review Q1) needs five routers, and no test or model runs that loop. The ordering model has no configuration with the link hold.
   * - input list advance path
     - The second attempt's worst path (``make synth-rvr_inport``, −1,504 ps). The third attempt removes the sideband lookup and the link state input from it and has no synthesis figure yet (see Unmet targets and checks).
   * - lane-turn select
     - Measured in ``make synth-rvr_tile_alloc`` (+287 ps) and ``make synth-rvr_tile`` (-543 ps), both on the RTL before the tile's second attempt. The second check, which ``doc/timing.rst`` (Lane-turn select) expected to be tight, is not among the tile's worst endpoints, and the tile's miss was on the first check (see Unmet targets and checks). The second attempt adds a check of the row bus flit per pool, whose timing is estimated from the RTL only.
   * - Valiant refill under one-half traffic
     - The prefetch reads the half of the group table that the lookup is not using. Under back-to-back headers whose targets are all in one half, Valiant intermediate groups come only from the other half.
   * - hint broadcast width
     - Kept at full width (``doc/architecture.rst``, Broadcast width). The 2,560 nets and their 163,840 sink pins are counted in the top-level netlist (``make synth-rvr_router``), but the wire length and repeater count are estimated from the unit areas, with no layout of the top level. Per-row replication of the broadcast register is not built.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz. ``make synth-rvr_ctrl`` meets timing after synthesis only, without placement.
   * - follow-on request with nothing behind the tail
     - The output's follow-on request is raised whenever the owner's tail is at the head, with or without a packet behind it, and it ages in the handoff arbiter. When it later wins a handoff it cannot commit, another row's header for the same VC is granted one cycle late and the VC idles for that cycle (design review V3). Order and the stated bounds hold. Taking the pool's second entry into the request would lengthen the arbiter's request path, whose timing has not been measured. The ``lastrace`` case of ``make test-outport`` shows it: with two reserved credits the second header leaves two cycles after the first instead of one, and the case accepts both.
   * - shared credit wait without a bound
     - A VC with no reserved space downstream has no allocation bound. A packet that needs shared credits waits as long as grants to other VCs keep the shared pool below its length (``doc/architecture.rst``, Three sources of grants). The arbiters' bounds hold, but they do not bound that wait.
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
   * - radix-64 link models
     - Each link model is a separate copy of its code in the radix-64 top-level model (22 MB of its 95 MB of C++).
   * - peer check of a remap at the command only
     - A remap is checked for ``PEER`` when it is written, not when the walk reaches each port. A listed port whose link falls and rises during the walk can be swapped onto a VC that its new session does not reserve, and a ``PORT_VC_MAP`` write with link enable clear but the link still up is checked against ``PORT_DS_POOL`` only. ``PORT_RCF`` bit 28 and ``IRQ_STATUS`` bit 8 report both, the interface states them as expected (Peer checks), and traffic on the VC runs on shared credits. No test makes either case (design review E11).
   * - disabled role counts for every packet
     - A port whose role is disabled counts as a switched-off candidate for any packet, whatever escalation allows (interface, Containment). A stale table entry that names a port disabled since reset, or a table or escalation fault that leaves a packet with such an entry, therefore gives ``DROP_DISABLED`` rather than ``DROP_NOROUTE``, and the loss falls within the disabled-port allowance of the reconfiguration target (design review K5). Judging a role-disabled port under the role it had before, 2 bits per port in the control plane's link state, would avoid this. It is not made.

Model and testbench limits
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - limit
     - state
   * - UGAL minimal exits
     - The prefetch entry that a source decision uses cannot be seen at the pins, and it may hold the destination group, which offers no Valiant candidate. The scoreboard therefore accepts every minimal exit of a source decision that takes a least-cost minimal candidate, and checks the UGAL rule only on non-minimal exits. ``make adaptive`` prints how many minimal exits every other group would have sent non-minimal. The delivered-load target is the check on how often UGAL goes non-minimal.
   * - occupancy window
     - The model costs an adaptive decision from the credits seen at the pins over cycles ``t-8`` to ``t+3`` of the header's arrival, with credits allowed to reach the router's counters up to 4 cycles late and packets to take their credits up to 12 cycles before their headers show, and accepts every choice that some cost in that range allows. A router that used levels a few cycles older or newer than the interface states would pass. The interface does not bound how long before its header a packet may take its credits, so the 12 cycles (one whole packet ahead on the link plus the output pipeline) are the testbench's assumption, and the wide range lets many decisions count as "either".
   * - link low periods of the output port's flaps runs
     - The ``flaps`` runs of ``make test-outport`` hold the link low for 1 to 40 cycles, so some low periods are shorter than the four cycles that the interface requires of ``rvr_link_up``. The design handles them, but the runs test inputs outside the interface. The ``grantfall`` case uses low periods of exactly four cycles.
   * - Valiant tie order
     - The interface gives the tie rule for minimal candidates only. The scoreboard accepts any least-cost Valiant candidate.
   * - occupancy during a VC remap
     - The router swaps a port's map at a cycle that the pins do not show, so the scoreboard does not cost adaptive decisions strictly from a remap command until 32 cycles after its walk has ended, and accepts every legal exit in that time. A router that used the wrong map for its occupancy during a walk would pass.
   * - role-change drops in the reconfiguration check
     - ``reconfig`` (and ``make reconfig-r64``, whose script changes the role of port 61 in steps 13 and 14) requires every undelivered packet to be counted as ``DROP_DISABLED`` and prints one figure for them. Drops during a role change are counted inside the disabled-port allowance with those of enable clears and disabled roles, and are not reported apart (design review K6). ``role_change_load`` does the same.
