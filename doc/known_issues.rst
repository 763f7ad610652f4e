Known issues
============

This is the one list of what is failing, unmet or weak in this tree. Each
line gives the reason. A release needs every feature built, its targets met
and no known data corruption or hang. Every feature of the requirements is
built, and no top-level test is a known failure. This tree is not a release
because timing at 450 MHz is not closed: after synthesis at radix 64 the
input port misses setup by 323 ps, the tile by 163 ps and the output
port by 100 ps, and the top level misses removal at a unit reset pin by 3 ps
before layout. At radix 16 ``make pnr`` fails, because the glue layouts of
the control plane, tile, output port and input port are not clean or not
made. The gate-level checks pass on this tree's netlist.

Unmet targets and checks
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - radix-64 top-level simulation
     - The radix-64 top level runs only outside CI, because its 15 runs take about 110 minutes of processor time. On commit abfc5e1, whose RTL is this tree's, the build took about 38 minutes of wall time, the 15 runs and ``make throughput`` about 70 minutes at two jobs and ``make latency-r64`` after them, beside syntheses, a layout and CI runs, and every radix-64 run passes: ``make latency-r64`` 12 cycles over 252 packets, ``make throughput`` 97.84%, ``make adaptive-r64`` UGAL 99.4% and minimal adaptive 50.1%, ``make reconfig-r64`` with a longest stall of 1 cycle and 3 of 57,172 packets not delivered, all counted as ``DROP_DISABLED``, ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, and ``epoch_rate`` with all 12 streams at one flit per cycle. The role tests and ``hint_values`` do not run at radix 64. They run at radix 16 outside CI, where ``make test-top-r16`` passes all 26 of its runs on commit abfc5e1, whose RTL is this tree's.
   * - make synth
     - Not met. Three units miss setup at radix 64 on this tree, each from one run on commit 2c3a0b8 under this tree's constraints, in which the unit timing buffers every port and repairs the design, the broadcast outputs carry their loads and the models have hold and reset arcs (``doc/timing.rst``, Results at radix 64). Earlier trees were timed without these, so their figures and best figures (Failing paths) are not comparable. The input port misses by 323 ps (``make synth-rvr_inport``, 539,025 cells), on a path from the buffer's keep-off flag ``u_buf/fl_low_q`` through the 108-list arbiter into the remap fence registers. It had two attempts on its read pipeline and three on the earlier microarchitecture. A copy of the keep-off flag per group of lists would take 356 ps off the path and is not built. The tile misses by 163 ps (``make synth-rvr_tile``, 428,186 cells), from the output's column credit register (``out_ccrd_ql_q``, with the quarter-period input delay) through the credit compare, the column arbiter and the pop into a row pool's update, after two attempts on the earlier microarchitecture and two on the column copies and registered pop. In the top-level run that register launches from the output port's model and every path between units has 213 ps to spare, but the tile's own figure stays the miss until a layout shows it closed. The output port misses by 100 ps (``make synth-rvr_outport``, 273,384 cells), from the registered map ``u_vcalloc/out_map_hot_q`` through the VC state's per-queue view, request forming and the handoff arbiter into its age register, after three attempts on the rebuilt allocator and two on the registered map and hold. Working out the handoff condition of the granted request inside the arbiter would shorten it, and it is not built, because it changes ``rvr_arb``, which every unit uses. The other units meet setup: ``rvr_depart`` +526 ps, ``rvr_ctrl`` +610 ps, ``rvr_reconf`` +292 ps, ``rvr_reconf_count`` +554 ps and ``rvr_route_bcast`` +1,235 ps, and the route lookup (+280 ps) and row allocator (+11 ps) alone. Hold is met in every unit, with 1 ps in the control plane. The top level with every unit as a black box (``make synth-rvr_router``) meets setup by 460 ps and misses hold by 3 ps at a unit reset pin (removal, see the next row).
   * - removal margin at the unit reset pins
     - Missed by 3 ps before layout. The top-level run (``make synth-rvr_router``) times removal at every one of the 197 unit ``rst_n`` pins, and the worst, from the release flop ``u_reset_sync.g_copy[5].sync_q`` into an input port, arrives 2.6 ps before the 44 ps after the edge that the unit assumes, because the flop's clock-to-output at the fast corner is that short and the run has no wire. It is the top level's only negative slack. The router's own layout adds wire or a hold buffer on each release net, and has not been made.
   * - row credit loop of the input's read pipeline
     - The read register added a cycle to the row credit loop, which is now six cycles for a flit read from the SRAM against a reserve of ``ROW_POOL_RSV`` = 5 (``doc/architecture.rst``, Credit loops). A VC whose row pool has no shared space left, because other VCs of its input hold it, sends 5 flits in 6 cycles instead of one per cycle. A reserve of 6 needs 72 flits for 12 VCs in a 64-flit pool. A single flow alone keeps one flit per cycle (``make test-inport`` rate, ``make test-top`` single_flow). ``row_shared_held`` in ``make test-top`` makes the held case at radix 4 (design review N3). Two VCs of input 0 back up toward port 1, whose credits are held, until they fill the row pool of that input in port 1's tile column, and VC 3 of the same input then streams 9-flit packets to port 3 in the same column. It measures 0.8333 flits per cycle over 3,000 cycles at port 3, which is the stated 5 in 6.
   * - column credit loop of a header
     - The column loop is five cycles for a body flit and six for a header that the output port does not grant on its arrival, against a reserve of ``POOL_RSV`` = 5 flits per (class, level) queue (``doc/architecture.rst``, Credit loops). An arriving header is granted only while its VC is free and holds credits for a 9-flit packet. A tile row queue on its reserved column credits alone, while other queues of its tile row hold the shared column space, therefore sends one-flit packets at 5 flits in 7 cycles (0.714) to a VC that has fewer credits than that, because the pick made on the fifth credit is dropped and made again on the returning credit. In the case of the architecture (the next router keeps the flits of the other queues, which also hold its shared space, so the streaming VC has only its 9 reserved credits), 9-flit packets leave at 9 flits in 15 cycles (0.600), one cycle per packet more than the next router's credits allow. ``column_held`` in ``make test-top`` makes this case at radix 4 and measures 0.714 and 0.600 over 3,000 cycles, and 1.000 and 0.643 with the stalled traffic sent from the other tile row. It checks the stated 5 in 7 and 9 in 15, so it passes while the one flit per cycle that the README targets is missed. The loop does not depend on the radix, and no radix-16 run was made. The tile's own test (``make test-switch``, ``column_stream``) measures 1.000, because it returns every column credit at a body flit's timing and models no downstream credits. A reserve of 6 needs a 128-flit column pool (about 0.19 mm\ :sup:`2` of register-file macros and 1.5 million flops more at radix 64), and a loop one cycle shorter needs the output's column credit register loaded from its pop, which adds a select behind the output's column arbiter in a unit that misses timing, so neither is built.
   * - forced-bank hold of the input's read register
     - A read of the last open bank that meets the first write of a burst holds the read register, and no list of the input is picked while the burst goes on, up to the free slots of that bank (a quarter of the buffer at most). The keep-off of the lists prevents it whenever a write was done in the cycle before, so it needs a pick after a cycle without a write (``make test-inport`` forced: 2 and 4 cycles held on seeds 1 and 2, the longest 1). The test's sender cannot keep a burst going long enough to show a long hold, so no run measures the bound.
   * - make pnr
     - Not met. ``make pnr`` lays out every unit, the two small ones whole and each larger one as its parts, laid out as macros, and a glue with those macros placed in it (``doc/timing.rst``, Layout at radix 16). It fails on this tree, because only the departure network's glue has a clean layout. Every part and unit laid out on this tree is clean at both corners (``doc/timing.rst``, Layout results). The output port's allocator missed setup by 7 ps as a macro, routed up to M5, and is clean at +32 ps with its repair aimed 60 ps past zero. The control plane's glue had three attempts. The first two ended global routing with overflow (1,464 and 58), after which the flow's incremental global routing did not finish. The third, with its pins spread along the die edges, routed globally with no overflow and +27 ps of setup, and its detailed routing was stopped for memory in the second pass beside a CI run. A second start of it was stopped at 90% of its first pass, at 11.2 GB, for lack of time, so it has no finished layout. The tile's glue had one attempt, stopped during clock tree synthesis at -904 ps, on paths from the column allocator across a 483 um die into the pools' pop requests. The output port's glue had one attempt, stopped during clock tree synthesis at -1,386 ps on paths into the allocator's head inputs across a 490 um die. In both, a path between two macros has a quarter period of budget at each end in the part runs, and the two budgets do not add up across such a die, so the budget or the floorplan of these units must change first. The input port's glue, with 88 parts as macros, was not attempted, and three of its parts (the ingress, the buffer and the route lookup) have no layout as macros on this tree, although each is clean as an ordinary part on the earlier runs listed there. The reconfiguration controller was not laid out again, because its RTL and constraints are those of its clean run on commit 82f1578. ``make pnr`` itself was not run from end to end on this tree. Each layout ran by its own ``make pnr-<block>`` in one build tree, three or four at a time. The detailed routing of a glue takes far more memory than its size suggests (17.3 GB for the departure network's glue), which limits a glue of a larger die on this 24 GB machine. The router's own layout with every unit as an abstract was not attempted. No ECO or metal change was made.
   * - gate-level check
     - ``make gates-reset`` and ``make gates-top`` pass on the radix-4 netlist of commit 2c3a0b8, whose RTL is this tree's (``doc/timing.rst``, Gate level). The 182 unit ports left X after reset were not each checked against their valids. Only the basic test runs on the netlist, because its unit libraries take 79 minutes to build.
   * - coverage
     - The report of ``make coverage`` over the 172 data files of this tree's unit and RADIX 4 top-level runs (eight-core CI run of commit 9452cbf) reaches 100.0% of lines (3,020 of 3,020) and 99.7% of branch arms (1,023 of 1,026). On commit d17096e the 89 unit data files alone gave 99.4% (2,925 of 2,943) and 97.4% (980 of 1,006). No run reaches the ``if`` of line 50 or the ``?:`` of line 67 of ``rvr_inport_evtq.v``, or the ``?:`` of line 96 of ``rvr_inport_reroute.v``. ``rvr_reconf_count.v`` has data only from the top-level runs, because its own testbench (``tb_reconf_count``) is not instrumented. Every one of the 87 cover points of the list is hit except ``rvr_ctrl_cnt_chk.c_clear_and_read``, a software counter read in the cycle of a ``STATS_CTRL`` clear. Neither the control plane test nor any top-level run makes that meeting (its top-level hits before commit d17096e were read from freed memory), so it is listed in ``dv/coverage/known_missed.tsv``. ``rvr_router.v``, ``rvr_ctrl_axil.v``, ``rvr_inport_crc.v`` and ``rvr_depart.v`` are excluded as whole files, because they hold no statement that carries a point. ``c_arb_oldest_wins@u_column_arb`` (the column arbiter of a tile) is no longer a known miss. ``make formal-column-age`` proves by k-induction that a column request waits at most 1 cycle at radix 4 and 8 cycles at radix 16, so it never reaches the oldest class in a build that coverage reads (``doc/formal.rst``, Column arbiter age classes). The point stays in the list and is excluded in ``dv/coverage/exclusions.tsv`` with that proof as its reason, and the report fails if a run hits it. The reason given here before, that a request loses at most TILE_DIM - 1 times between two of its own grants, holds only while the request stays up, because a dropped pick keeps its pool's wait count. At radix 16 the bound allows class 2, the formal harness reaches class 1 (task ``cover4``), and no run has reached class 2, so the highest class reached at radix 16 is not settled. At radix 64 the bound allows the oldest class, and whether a column request reaches it there is not shown.
   * - coverage counts of the top-level blocks
     - The top-level data is now written before the final blocks free the hierarchical blocks (``doc/verification.rst``, Coverage), and ``dv/coverage/report.py`` fails on a count that its run cannot make. That check bounds a cover property of one instance by the cycles of its run, but every other point only by 65,536 per cycle, because such a point sums the instances of its module and counts every evaluation and loop iteration, so a wrong count under that bound passes. The hierarchical top-level runs also read uninitialised memory. Valgrind finds 69,659 uses of uninitialised values in ``regs``, all from the objects that Verilator's block wrappers allocate, read in the first evaluations of the top level. With glibc's ``glibc.malloc.perturb`` tunable the same binary and seed print the same log and pass, but 77 RTL counts change, most by well under 1%, and the ``if`` points of lines 115 and 116 of ``rvr_reconf_count.v`` count 0 instead of 3. A point hit only in those first evaluations can therefore depend on memory contents. The use inside the wrappers has not been traced.
   * - mutant rows
     - No row survives. Of the 72 rows of the table, 57 are killed by their tests and 8 are proved equivalent, all in CI (``make mutants-ci``), and 6 are removed because their line is gone, five with their faults carried by M049 to M053 and M060 by M070. M001 is waived, one of the two rows allowed. Its argument (``doc/mutants.rst``, Waived row) is written as a k-induction miter whose base case fails after the reset cycle, where the miter leaves the inputs of the input lists free (a link event in the reset cycle wakes the empty lists of one VC in the mutant), so it is not a proof, and the run took 369 s of processor time. The proofs from reset (M020, M021, M034, M043) start storage without a reset at zero in both copies, and the structural proofs (M014, M019, M027, M039) hold from equal state in both copies, so neither kind covers a power-up state in which the copies differ.
   * - single-VC reach at 512 flits
     - ``make single-vc`` (radix 4 with 512-flit buffers, every VC reserved, 513-cycle credit delay) measures 0.789 of line rate for one VC on this tree (0.785 on an earlier testbench), which is the figure for the 45 whole 9-flit packets that its 413 flits of space hold, against the "about 81%" that the Credit protocol section states. So a single VC does not reach line rate on a 100 m cable while all 12 VCs are reserved, as the specification states. ``make single-vc-rsv1`` runs the same stream with only the measured VC reserved at the next router and 503 shared flits, so the VC has 512 flits of space. The Credit protocol rule (space over the 513-cycle loop) gives 0.998, and 0.982 for the 56 whole 9-flit packets that the space holds. The run measures 0.955, which passes the test's rule of 97% of the whole-packet figure by a small margin. It is 2.7% below that figure, where the run with every VC reserved and the run of the same test at 128 flits (0.246 for 14 packets) meet theirs exactly. We have not found where the difference comes from. The test now prints the credits that the output holds and the flits that the input holds in the window, which tell the credit loop from the router, and that version has run only at 128 flits.
   * - Murphi model times
     - Every configuration has been measured whole with one verifier thread (``make model-...``, ``doc/models.rst``, Results): credit 22 s, order 116 s, order-buf3 145 s, columns 100 s, retag 100 s, remap-drain 103 s, remap-drain-flap 151 s, remap-first 70 s, remap-first-snapshot 79 s, remap-first-snapshot-flap 102 s, remap-until 84 s, remap-until-snapshot 75 s, remap-until-snapshot-flap 115 s and order-remap 151 s of processor time, and later order-epoch-version 86 s, order-epoch 268 s, order-rewrite-bank 101 s and order-rewrite 215 s. ``model-order-rewrite`` took 333 s with link changes, so both bank command configurations run without them. ``model-order-columns-hang`` took 310 s and is cut down to run without link changes (185 s), so link changes in that rejected design are not explored.
   * - Verilator lint of the whole radix-64 build
     - On commit 668a366, before the class 0 bank check, it passed with no warning in 28 minutes of wall time with a largest process of 20.4 GB, most of the machine, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI, and it has not been run on this tree's RTL, which CI lints unit by unit.
   * - RADIX 64 departure network simulation
     - It runs outside CI as ``make test-depart-r64``. CI simulates the same RTL at RADIX 16 and lints and elaborates it at RADIX 64.
   * - radix-16 top-level set, radix-16 tiles, radix-64 control plane
     - They run outside CI (``make test-top-r16``, ``make test-switch-r16``, ``make test-ctrl-r64``), so that CI fits a two-core machine, and all three pass: ``make test-top-r16`` on commit 668a366, and the tiles and the control plane on commit 82f1578, whose RTL of those units is this tree's. CI runs every top-level test and the throughput figure at RADIX 4, the tiles at RADIX 4 and in parts and the control plane at RADIX 4, and it lints and elaborates the RADIX 16 and 64 builds. A fault that shows only with 16 ports or 16 tiles is therefore not caught per landing.
   * - top-level gaps
     - The two-pass bank reuse rule of the interface (design review P5) is run by ``bank_reuse`` under traffic at RADIX 4, with the link models of the local and global ports standing for the neighbour routers, whose epoch flags the testbench keeps, and ``bank_reuse_early`` breaks it (``doc/verification.rst``). What remains: the fabric is one router and modelled neighbours, whose flags follow the interface by construction, so only this router's ``EPOCH_SEEN`` and ``EPOCH_PRESENT`` are under test. The longest link delay is the link model's one cycle, so the waits of the rule are 2 and 18 cycles and a long cable is not tried. The tests do not run at RADIX 16. The interface does not say in which route cycle a header samples the bank states, so both states are accepted for a header on the pins from the call of a bank command to its response (on seed 1 a header on the pins in the cycle in which a commit, open or close was taken went by the new state). ``bank_reuse`` does not hold a packet inside this router for longer than the rule's passes, so ``EPOCH_PRESENT`` shows a late packet only while it crosses the router. ``linkdown_pick`` cannot see the internal pick cycle, so it sweeps the link fall over a window of cycles around it and judges each trial from the pins, and ``role_commit`` sweeps its write over the end of a change and takes the end cycle from the rise of ``rvr_irq_reconfig`` (``doc/verification.rst``). ``role_again``, ``role_bound`` and ``crd_round`` now cover the role write to the port of a change that has just ended, the bound of E and the first route cycle that sees the new role, and the advertisement round at ``rvr_in_crd_*`` (design review E1, E6 and E10). They take E from ``rvr_irq_reconfig`` as well. The interface does not say whether a header whose first route cycle is E + 1 or E + 2 sees the port, so ``role_bound`` accepts either outcome there. ``crd_round`` cannot see which pool's turn a freed credit meets, so in its sweep it checks only that every pool with space at the fall sends once, with at least that space, before any pool repeats.
   * - 64-bit counter reads
     - No counter reaches 2^32 in a top-level test, so a torn read across a carry into the high word is exercised only in ``make test-ctrl``.
   * - interrupt lines
     - The lines are compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at sampled points in ``regmap``, ``crd_excess`` and ``remap_abort`` and checked low in reset from the second edge of each reset. There is no cycle-by-cycle check, because the status bits are not visible at the pins.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It did not come back in a sweep of ``random`` over seeds 1 to 600 at radix 4 and seeds 2 to 51 at radix 16 with every checker bound, nor in the 1,140 radix-4 runs of ``make sweep-top`` over seeds 22 to 211 on commit a1ebada, nor in the 600 runs over seeds 2 to 101 on commit 82f1578 (``doc/verification.rst``, Checker seed sweep), and it is not attributed.
   * - formal scope
     - The pool and the quiesce bound with the output's VC allocator connected are proved (``doc/formal.rst``). The quiesce properties that involve the allocator have no bound checker in simulation. Of the input port only the credit return and the list manager's row lane gate are proved.
   * - class 0 rate while headers of both epochs arrive
     - A class 0 decision that both banks send to one output keeps its VC's segment, so headers of both epochs for such destinations stream at one flit per cycle (``epoch_rate``, ``epoch_moved`` and ``epoch_candidates`` in ``make test-top``). Two costs remain while a neighbour forwards headers of both epochs on one VC. For a destination whose exit the change moved, each change of epoch between its headers waits about 11 cycles for the VC's older class 0 packets to leave the switch (0.084 flits per cycle for alternating one-flit packets and 0.450 for 9-flit ones, ``epoch_candidates``), and every class 0 packet of the VC behind such a header waits with it, which is not measured. The step is what keeps that destination in order. The binding is kept per segment, not per destination, so two moved destinations whose headers come with different epochs step at every header although their order could not break: ``epoch_pair_rate`` in ``make test-top`` prints 0.084 and 0.450 flits per cycle for them at radix 4 and 16. Binding per hash slot of the destination would remove most of the second cost and is not built (``doc/architecture.rst``, Class 0 ordering inside the router; ``doc/design_review.rst``, G4).
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap or the session fence. The ordering model has no ``OWN_ID``, so the segment step for an ``OWN_ID`` change is not model-checked, and it takes a bank state change at the next decision rather than through the ordering unit's two-cycle delay. Header epochs and bank commands run only at the sizes of ``model-order``, and bank commands without link changes.

Known failing tests
-------------------

``reset_link_up`` failed until a port counted a
link that is still up as reset ends as down until it had been low (interface,
Reset). Before that, with the link taken low 12 cycles after ``rvr_link_en``
falls and a one-cycle reset, every input advertised its whole buffer from the
sixth cycle after the release although its ``rvr_link_up`` never fell, so the
link models held 18 reserved credits on a VC and ``a_rsv_bound`` of
``rvr_router_chk`` fired.

``misroute_dest`` failed until a non-minimal packet in phase 1 was accepted
in its destination group. Before that it was dropped and counted as
``DROP_MISROUTE`` there whenever its Valiant group was another group.

``remap_first_hold`` failed until the
controller read the output's queue activity live (``out_ql_active``) from its
second held cycle. The registered flag that it read before showed a grant two
edges late, so an idle level swapped a cycle late and was held for 5 cycles
instead of 4.

The radix-64 synthesis, the layouts and the gate-level checks of this tree
are given under Unmet targets and checks. The output port's allocator with its
credit unit (45,355 cells at radix 16) is split into two parts of 29,053 and
11,523 cells, so no part of the output port is over 40,000 cells.

``TOP_XFAIL`` in ``dv/top/top.mk`` is empty, and every top-level test of CI
passes at RADIX 4 (CI run time, ``doc/verification.rst``).
``vc_class_mix``,
``reset_link_up`` and ``misroute_dest`` failed on the tree before their
mends and pass, and ``column_held`` checks the column loop figures that the
microarchitecture states. On an
idle router with ``QUIESCE_BOUND`` at 4, ``remap_first_hold`` remaps class 1
level 0 at local port 1 in cycle w, the command's cycle, with one class 1
packet from terminal port 0 in each trial. The testbench notes a packet's
injection one cycle before its header is on ``rvr_in_flit_*``, so a header
leaves 13 cycles after its injection at zero load. On seed 1, headers
injected in w - 7 to w - 4 all leave in w + 9 on the new VC, 3, 2, 1 and 0
cycles late, and the header injected in w - 8 leaves on time in w + 5 on the
old VC and the remap aborts. That is the same for 1-flit and 9-flit packets.
Before the fix the same headers left in w + 10, 4 to 1 cycles late, because
the swap came a cycle later. ``PORT_VC_MAP0`` still reads the old entry in
w + 3 and the new one in w + 6 when read back to back, which the read latency
of the register bus does not resolve to the cycle.
``version_wrap`` failed once the tile's column reserve went from four
to five flits, on ``a_out_credits_back`` of ``rvr_router_chk`` (port 1 held
101 of its 128 credits at quiescence). The test holds the downstream credits
of port 1 on purpose while a class 0 packet is stuck toward it, and it queued
four more packets of the flow behind that one and then packet c. With four
shared flits in a column pool instead of 16 the router takes in one packet
fewer of the stalled flow, so the source had no credits for the whole of c,
sent nothing, and no flit crossed a pin for 2,048 cycles while the test still
held the credits, which the checker reads as credits lost. How many packets
of a stalled flow the router takes in is not stated by the interface, so the
test now queues three packets behind the held one, which keeps its case (a
newer packet of the flow with the same 8-bit version behind a queue of older
ones) and passes. The four-packet case runs again as ``version_wrap4``,
which declares its hold to ``rvr_router_chk`` (``doc/verification.rst``,
Bound checker) and passes. The earlier history follows. ``role_commit``, ``peer_reset`` and ``peer_check`` failed on commit
cdbe59a, in which the interface first stated the end of a role change and the
peer grace, and pass now that ``rvr_reconf`` follows those rules.
``role_change_load`` and ``c0_session`` failed on the earlier tree
because of their own expectations, which the interface did not support (a
pending state read after the change had already ended, and credits held by
the link model counted as lost), and both tests were corrected. ``fence_wrap``
and ``session_flap`` were written for the remap fence wrap and the session
queue limit and pass with their fixes. Six ``linkdrop`` seeds of the radix-4 sweep (82,
99, 131, 141, 174 and 183) failed on the drop count because the link model
expected a counted drop for a one-flit packet that the router sent whole in
the cycle after its link fell. The model now allows for what leaves in the
first two cycles after a fall (``doc/verification.rst``, Link model), and the
six seeds pass and are kept in ``make sweep-keep``. Outside CI, every radix-64 run and the
radix-16 set (``make test-top-r16``) pass on commit abfc5e1, whose RTL is this
tree's. The seed sweep at radix 4 (``make sweep-top``, ``doc/verification.rst``,
Checker seed sweep) passed on commit 668a366, before the class 0 bank check,
and has not been run on this tree's RTL: its one start lost its build to the
machine's memory beside a layout and was not repeated. Two ``reconfig`` seeds that once showed a
fault of the reference model are kept as ``make sweep-keep``.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - state
   * - row lane gate
     - An input starts a header only while the other kind of list of its VC has no packet open toward the header's tile column (``doc/architecture.rst``, Input port). The class 0 list is ordered across columns, so a slow class 1-3 packet of VC v toward column c holds every class 0 packet of v queued behind a class 0 head for column c, including packets for idle columns. The bound of AGE_T3 + NLISTS - 1 packets of the holding list (51 at radix 4) comes from the arbiter's age classes. ``vc_mix`` in ``make test-inport`` measures at most 1 packet of the holding list per wait over 617 headers held at radix 4, so in that case every held header was granted before the holding list started another packet. The case does not make the held list lose at the arbiter, so no run comes near the bound or shows that it holds in the worst case. ``rvr_inport_lane_chk`` checks the gate's outcome on the row lane in every top-level and input port run, the input port testbench's stand-in tile checks it from the row bus as well, and ``make formal-inport_lane-prove`` proves it unbounded on the list manager at radix 4 with a 16-flit buffer, on the flits as they leave the read register (``doc/formal.rst``, Row lane gate). The step from the read register to the row bus pins and the bound on the wait are not proved. ``make synth-rvr_inport`` on commit 82f1578 has the gate off its worst path (``doc/timing.rst``, Results at radix 64).
   * - credit hold in a test
     - A test declares a credit hold with ``hold_credits(port, 1, 1)``. ``rvr_router_chk`` then leaves the held port out of ``a_out_credits_back`` and, while any hold is declared, leaves out of ``a_credits_back`` every input whose VC-empty vector shows a packet of its own inside, because the pins do not show which inputs hold packets for the held port. A credit lost at such an input or at the held port during the hold is caught only at the first quiet spell of 2,048 cycles after the hold ends. Only ``version_wrap4`` declares its hold, and a test that holds credits without declaring it still fails the checker when no flit moves for 2,048 cycles.
   * - header copy and the body behind it
     - A header sent from the input's header copy at an idle input leaves on the row bus a cycle ahead of the SRAM path, and the body flits behind it follow from the SRAM, so at zero load a packet's first body flit trails its header by one idle cycle. The 12-cycle latency is that of the header and holds (``make latency``). The radix-4 throughput of ``make test-top`` went from 96.44% to 95.51% with the header copy and is 96.32% on this tree (``make -j2 test-top`` on commit 9f950f0), which also carries the tile's smaller shared column space.
   * - input request gate
     - The lists' request gate of the forced bank uses the ingress valid flag, because it must be early, so a stray flit in the ingress register while three banks are full can cost a pick (seen once in ``make test-inport`` forced, seed 2). The SRAM address of a bank is a two-way select of the read register and the write, whose select includes the hold, not a bare register output. The margins of the pick and advance paths are not reported, only the worst path.
   * - remap hold floor
     - A ``QUIESCE_BOUND`` below 4 now acts as 4 (it was 3), and an idle port is held 4 cycles. A header granted in the controller's first held cycle leaves on the old VC, so the swap waits for its tail, and with a bound of 4 the remap aborts there. The occupancy levels follow a map change one cycle later than before. The interface states both, and no test checks the occupancy cycle. The new ``make test-ctrl`` case of the class 0 map write raises ``link_up`` while ``link_en`` is clear without first taking ``link_en`` low.
   * - shared column space
     - With ``POOL_RSV`` = 5 a 64-flit column pool keeps 4 shared flits (16 before), so one (class, level) queue of a tile row can hold at most 9 flits of a column pool (20 before). A stalled output therefore absorbs less of a flow before its sources stop. The reserved credit that arrives is counted in the same cycle by both checks, which puts the output's credit register, across the column wires, on the tile's worst path (``make synth-rvr_tile``). A 128-flit column pool with a reserve of 6 is the alternative (``doc/architecture.rst``, Credit loops) and is not built.
   * - remap held time at a lowered bound
     - A ``QUIESCE_BOUND`` written below the wait so far aborts the remap in the first cycle in which the controller sees it, so the port is held for the wait so far plus one, up to the old bound (interface, Requests that meet). ``a_output_held_time`` and the quiesce proofs therefore check the held time against the largest bound in force during the hold, not against the last one. ``make test-reconf`` runs one such case (bound 256 lowered to 10 in the twentieth held cycle, held 21 cycles).
   * - activity flag across the top level
     - ``out_ql_active`` leaves each output port unregistered and ends at the controller's swap registers, so the path crosses the top level from a flop of the output's allocator through an OR over 8 tile rows and the controller's select of one port and entry (``doc/timing.rst``, Reconfiguration controller). ``make synth-rvr_router`` on commit 82f1578 times every path between units through the unit models, and the worst of them has 213 ps to spare, but the figure of this path alone was not taken from that run.
   * - remap fence width
     - The remap fence counts and targets are 64 bits (``doc/architecture.rst``, Next router), about 2,700 flops more per input and a 64-bit compare behind the fence VC select. In ``make synth-rvr_inport`` on commit 380b58d (540,354 cells) the 12 remap fences are 32,400 cells and the ordering unit 44,404, and the input port's worst path ends at the fence registers (see Unmet targets and checks), but the share of the 64-bit width in it was not separated.
   * - drops at the input and the remap fence
     - A class 0 packet dropped at the input counts toward the remap fence of its VC only once no class 0 packet of that VC is in the switch. A next router that breaks the remap rules and keeps a stream of later class 0 packets on that VC in the switch delays a fenced packet until the stream pauses. Under the remap rules those later packets wait behind the fenced one, so this does not arise.
   * - link down with four sessions pending
     - While four class 0 sessions of an input are pending and its link is down, ``rvr_link_en`` of the port stays low until one opens, and the next router drops or re-routes what it holds for the port meanwhile. The deadlock that holding the credit advertisement instead would cause (design review Q1) needs five routers, and no test or model runs that loop. The ordering model has no configuration with the link hold.
   * - input list advance path
     - The second attempt's worst path (``make synth-rvr_inport``, −1,504 ps). The third attempt removes the sideband lookup and the link state input from it, and ``make synth-rvr_inport`` on commit 82f1578 has the path off its worst paths (see Unmet targets and checks).
   * - lane-turn select
     - Measured in ``make synth-rvr_tile_alloc`` (+287 ps) and ``make synth-rvr_tile`` (-543 ps), both on the RTL before the tile's second attempt. On that RTL the tile's miss was on the first check. On commit 82f1578 the row allocator alone meets setup by 11 ps (``make synth-rvr_tile_alloc``), and the tile misses by 163 ps (``make synth-rvr_tile``) on the second check's path, from the arriving column credit through the credit compare and the column arbiter into the pop (see Unmet targets and checks).
   * - Valiant refill under one-half traffic
     - The prefetch reads the half of the group table that the lookup is not using. Under back-to-back headers whose targets are all in one half, Valiant intermediate groups come only from the other half.
   * - hint broadcast width
     - Kept at full width (``doc/architecture.rst``, Broadcast width). The 2,560 nets and their 163,840 sink pins follow from the broadcast widths and were not counted in this tree's top-level netlist, and the wire length and repeater count are estimated from the unit areas, with no layout of the top level. Per-row replication of the broadcast register is not built.
   * - link left up through a reset
     - After a reset a port counts a link that is still up as down until ``rvr_link_up`` has been low, and keeps ``rvr_link_en`` low until then (interface, Reset). A link layer that never takes the link down keeps the port out of service, and ``PORT_STATUS`` reads exactly as for a link that is down and training, so software cannot tell a stuck link layer from a slow one (design review LR-2). No register shows the pin itself. The interface makes the fall within a finite time a duty of the link layer.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz. ``make synth-rvr_ctrl`` meets timing after synthesis only, without placement.
   * - follow-on request with nothing behind the tail
     - The output's follow-on request is raised whenever the owner's tail is at the head, with or without a packet behind it, and it ages in the handoff arbiter. When it later wins a handoff it cannot commit, another row's header for the same VC is granted one cycle late and the VC idles for that cycle (design review V3). Order and the stated bounds hold. Taking the pool's second entry into the request would lengthen the arbiter's request path, whose timing has not been measured. The ``lastrace`` case of ``make test-outport`` shows it: with two reserved credits the second header leaves two cycles after the first instead of one, and the case accepts both.
   * - shared credit wait without a bound
     - A VC with no reserved space downstream has no allocation bound. A packet that needs shared credits waits as long as grants to other VCs keep the shared pool below its length (``doc/architecture.rst``, Three sources of grants). The arbiters' bounds hold, but they do not bound that wait.
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it. The ingress queue passes its events on lowest code first, so a ``FRAMING`` event, and with it ``IRQ_STATUS`` bit 1, waits as long as the input keeps reporting ``DROP_OVERFLOW``, ``STOMP_ARRIVED`` or ``STOMP_FILL`` events, for example under a stream of stomped one-flit packets at line rate (interface, Interrupts). ``framing_stream``, ``framing_cut`` and ``framing_idle`` (``make test-top``) make it and check the bound of the Interrupts section at the pins. Such a stream brings one lower-code event per cycle and the queue passes one per cycle, so a stray flit, which brings none, leaves a cycle for its ``FRAMING``: on seed 1 bit 1 rose 5 cycles after the stray flit with 300 stomped tails still behind it. The wait happens when lower-code events come faster than one per cycle. A stomped header that cuts a packet brings ``STOMP_FILL`` and ``STOMP_ARRIVED`` with its ``FRAMING``, and in the same stream (``framing_cut``) bit 1 rose 307 cycles after the fault, 7 after the last stomped tail and exactly at the bound, while ``CNT_EVT[FRAMING]`` and ``CNT_EVT[STOMP_FILL]`` read 0 throughout, so ``STOMP_FILL`` waits as well. Every event was counted once at the end. The delay stays unbounded under such a stream, as the interface states, and no test sends a stream of ``DROP_OVERFLOW`` events.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
   * - radix-64 link models
     - Each link model is a separate copy of its code in the radix-64 top-level model (22 MB of its 95 MB of C++).
   * - peer check of a remap at the command only
     - A remap is checked for ``PEER`` when it is written, not when the walk reaches each port. A listed port whose link falls and rises during the walk can be swapped onto a VC that its new session does not reserve, and a ``PORT_VC_MAP`` write with link enable clear but the link still up is checked against ``PORT_DS_POOL`` only. ``PORT_RCF`` bit 28 and ``IRQ_STATUS`` bit 8 report both, the interface states them as expected (Peer checks), and traffic on the VC runs on shared credits. ``peer_walk`` and ``peer_map_up`` (``make test-top``) make both cases and check the bit, the interrupt and the shared-credit traffic (design review E11). ``peer_walk`` cannot see the swap cycle, so it bounds bit 28 and the interrupt by reads of the map.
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
   * - hint check
     - The interface does not say from which cycle's counters a local output takes the hint it writes, so the scoreboard accepts the level of any cycle from 8 cycles before the header shows up to that cycle, with the pin bounds of the occupancy window. A router that used counters a few cycles older than that would fail, and one that used any cycle inside it passes. Hints are not checked while a role change is pending or for 40 cycles after a role, slot, map, threshold, send bit or remap change. At RADIX 4 one global port carries its slot, so the highest level over several global ports of one slot is exercised only by ``hint_values`` at RADIX 16, which runs outside CI (``make test-top-r16``). The scoreboard counts the slot number from 0 from the first header with ``send`` set, and ``hint_values`` sets it before any header has left, so no test checks that the number also moves on while ``send`` is clear or the role is not local, as the interface states.
   * - link loss window
     - With f the first cycle in which ``rvr_link_up`` reads low, the interface allows no flit after cycle f and no credit message after f + 1 (Link channels). The link model takes what leaves in f and f + 1 as lost on the wire and flags a flit from f + 2, and ``a_out_link_down`` and ``a_crd_link_down`` of ``rvr_router_chk`` flag a flit or a credit message from f + 2, so the other tests would pass a router that sends a flit in f + 1. ``link_fall_flit`` holds the flit rule exactly at 27 falls of one local port whose output is sending, and ``link_fall_credit`` the credit rule at 18 falls of a terminal input that is receiving, and both read the pins of that port alone. The router sends at most one flit after a fall, in f (``linkdrop_window``, 66 falls, and 325 falls of ``linkdrop``, ``linkdown_pick``, ``linkdrop_half`` and ``crd_linkdown`` in the seed sweep), so the link model's handling of a flit in the second cycle runs only in the link model self-test (``make test-top-loop``), with a second link model as the sender.
   * - credits due after a fall
     - Whether the input has a credit to return in f + 2 cannot be seen at the pins. ``link_fall_credit`` makes it likely rather than certain: the input holds at least 18 flits at f, has received a flit in the four cycles before, and its output sends at least 8 flits in f - 4 to f + 11, so slots free around the fall. At one of the 18 falls the input sent no message in f or f + 1 although it held 47 flits, which the interface allows, since it bounds only the last message.
   * - remap walk time
     - The interface gives a walk on an idle router 19 cycles a port, but not the time from the command to the end of a one-port walk. ``remap_walk`` checks the 19 cycles for each further port exactly and prints the one-port time, which it does not check (6 cycles from the cycle in which ``RCF_CMD`` is taken to the rise of ``rvr_irq_reconfig``). A router whose every walk started or ended the same number of cycles late would pass. The walk over all 16 ports runs only at RADIX 16, outside CI (``make test-top-r16``), where it took 291 cycles.
   * - occupancy during a VC remap
     - The router swaps a port's map at a cycle that the pins do not show, so the scoreboard does not cost adaptive decisions strictly from a remap command until 32 cycles after its walk has ended, and accepts every legal exit in that time. A router that used the wrong map for its occupancy during a walk would pass.
   * - role and peer tests
     - ``role_again``, ``role_bound``, ``crd_round``, ``peer_walk`` and ``peer_map_up`` run at RADIX 16 only outside CI, and ``peer_cmd_map`` runs at RADIX 4 only. The fault that takes ``PORT_RCF`` bit 28 from the remap command's map is caught by ``peer_cmd_map`` through ``IRQ_STATUS`` bit 8 alone, because no read of ``PORT_RCF`` saw the bit wrong (``doc/verification.rst``, Faults for the role tests).
   * - remap grant in the first held cycle at the top level
     - The controller's first held cycle cannot be seen at the pins. ``remap_first_hold`` finds it from the cycle in which the held headers leave, which is the same in every trial of an idle router, and it relies on the 12-cycle zero-load latency to tell a held header from one on time. With traffic on other ports the case is not made, and the test would not find the cycle if the hold started at a different point after the command in different trials.
   * - role-change drops in the reconfiguration check
     - ``reconfig`` (and ``make reconfig-r64``, whose script changes the role of port 61 in steps 13 and 14) requires every undelivered packet to be counted as ``DROP_DISABLED`` and prints one figure for them. Drops during a role change are counted inside the disabled-port allowance with those of enable clears and disabled roles, and are not reported apart (design review K6). ``role_change_load`` does the same.
