Known issues
============

This is the one list of what is failing, unmet or weak in this tree. Each
line gives the reason. A release needs every feature built, its targets met
and no known data corruption or hang. Every feature of the requirements is now
built, but this tree is not a release: timing at 450 MHz is not closed at
radix 64, no unit has a finished layout, the reconfiguration target has been
met at radix 4 and 16 but not shown at radix 64 on this RTL, and two new
top-level tests fail.

Unmet targets and checks
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - reconfiguration target
     - The scripts were corrected (step 7 moved a level 0 entry onto a VC of a level 1 entry, which the specification refuses with ``LEVEL``, so the remap moves to VC 6), role changes 13 and 14 now go through the controller's role change (``role`` command), and the test offers exactly 0.8 per input with no output offered more than its line rate (``doc/verification.rst``, reconfiguration traffic). The RADIX 64 script has both corrections, and every port it names has the role that its table entries and commands need at RADIX 64 (21, 33 and 61 local, 42, 50 and 54 global, 36 terminal). The tile gained lane turns, which removed a lane that one streaming input could keep for a whole stream. The 720-cycle figure of the earlier radix-16 run came from outputs offered up to 1.6 of their line rate and from that lane. On this tree ``top-run-r16-reconfig`` passes with a longest input stall of 1 cycle (13,603 packets, one not delivered and counted as ``DROP_DISABLED``) and ``top-run-r4-reconfig`` with 1 cycle (3,517 packets, one ``DROP_DISABLED``). ``make reconfig-r64`` ran only on the tree before these changes and failed: longest stall 744 cycles at port 34, 88 of 61,774 packets not delivered, all counted, but 53 of them as ``DROP_NOROUTE``, one refused remap (the step 7 fault above), and two class 3 exits on port 54 with routing word 0x0000c339. Those two exits were a fault of the reference model, now fixed: step 16 sets port 54 to the disabled role at once, the two packets were already in the switch toward it and left with the global hop's word (phase 1, hops 1), as the interface allows, but the model computed the word for a disabled port (0x00004338). The run has not been repeated on this tree, because the RADIX 64 testbench build did not finish in time, so the stall and the ``DROP_NOROUTE`` count are not traced. The stall came with the earlier uniform destinations, which offered outputs more than their line rate as at RADIX 16. A likely source of the ``DROP_NOROUTE`` count, not confirmed, is the multi-candidate tables of the test: a router entry can hold a switched-off local port beside a terminal port of another router, which the escalation rule never allows, and the Containment section then counts the packet as ``DROP_NOROUTE``, although its only route was the switched-off port.
   * - radix-64 top-level simulation
     - ``make VL_JOBS=1 build/top/r64/Vrvr_tb_top`` builds in 30.3 minutes on a shared eight-core machine (71.5 minutes of processor time, 4.4 GB for the build, 1.45 GB in its largest process). Verilator 5.052 had flattened the hierarchical blocks again into the top-level model, and the build now passes an empty ``--hierarchical-params-file``. ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``throughput`` (98.3%), ``adaptive`` and the 12-cycle latency pass at radix 64 on the RTL before this tree's lane turns, role change, session fence and timing changes. They have not been repeated on this tree. A build of this tree with ``VL_JOBS=2 TOP_JOBS_r64=3`` under the big-job lock had not finished after 1 hour 55 minutes on the loaded shared machine (103 of the 158 files of the top-level model compiled), partly because a testbench edit made during the build made it verilate the six blocks again (every block depends on every source file, the testbench included). No radix-64 run is in CI, because the build's processor time does not fit, and the two-core build time was not measured.
   * - make synth
     - At radix 64, ``make synth-rvr_outport`` misses setup by 1,147 ps after two attempts (first −4,562 ps), on the path from ``til_col_ql_s8`` through the pool head, the VC requests, the 96-request arbiter and the credit subtract into ``u_credit/g_rsv[6].rsv_q[0]``, a whole VC allocation in the cycle a header arrives. ``make synth-rvr_route_bcast`` gives +1,323 ps and ``make synth-rvr_route`` +247 ps. ``rvr_inport`` whole, ``rvr_depart`` and ``rvr_reconf`` (stopped after 19 minutes in ABC mapping) have no figure, and the tile (+70 ps) and control plane (+830 ps) figures are from the earlier RTL. ``make synth-rvr_router`` (the top level with the units as black boxes) has not run, so the paths between units are not timed. Hold after synthesis (−6 ps on the output port, a port into a register-file macro) is left to layout.
   * - make pnr
     - No unit has a finished layout at radix 16. ``make pnr-rvr_reconf`` reached detailed routing with −545 ps setup after global routing, from the held-queue select of the controller (since rewritten as an AND-OR tree, not laid out again), and the kernel stopped it for lack of memory on a shared machine. ``make pnr-rvr_route_bcast`` stopped in hold repair after clock tree synthesis at −106 ps on inputs registered at once, because the port delays are timed against the ideal clock while the capturing flops sit about 120 ps behind the clock tree. A virtual I/O clock with source latency is the intended fix and is not written. ``rvr_depart``, ``rvr_ctrl``, ``rvr_outport``, ``rvr_inport`` and ``rvr_tile`` are over 40,000 cells at radix 16, and no part of them has been laid out. The top-level glue was not attempted. Each unit has had at most one attempt.
   * - gate-level check
     - ``make gates`` has no result. The radix-4 netlist synthesis did not finish on the shared machine (the flat run was stopped at 4.4 GB, the run with the hierarchy kept was paused for memory), so neither the basic test on the netlist nor the reset-from-X check has run.
   * - coverage
     - ``make coverage`` over the 151 data files of the CI run reaches 100.0% of lines (2,595 of 2,596) and 98.8% of branches (7,544 of 7,638). ``rvr_router.v``, ``rvr_ctrl_axil.v`` and ``rvr_inport_crc.v`` are excluded as whole files, because they hold no statement that carries a point. ``c_arb_oldest_wins@u_column_arb`` (the column arbiter of a tile) is listed in ``dv/coverage/known_missed.tsv``: no run has made an older column request wait behind a younger one there, and no directed test for it is written. It is reported, and it does not fail ``make coverage``.
   * - CI run time
     - ``bash .ci/run`` took 41.6 minutes on six cores (``taskset -c 2-7``, beside the two-core run), 220.6 minutes of processor time, against the aim of 30 minutes on eight. The two-core run had not finished when this list was written. From the processor time it needs at least 110 minutes, which misses the 75-minute aim and is at CI's 120-minute limit on a two-core machine. Coverage instrumentation and the row-pool head bound proof (about 29 minutes on one core) are the new costs. Hierarchical Verilator builds of the RADIX 16 top level (35 MB of C++ against 214 MB flat, see RADIX 64 testbench build) are the largest saving not yet taken.
   * - mutant rows
     - M020, M021 and M039 are proved equivalent (M039 only at a reduced counter-bank size, 2 ports and 3 slots, because the full size did not finish in 20 minutes). M001 and M014 are the two waived rows, each with its reason in ``doc/mutants.rst``. M033 is removed because its line is gone. Of the six rows drawn over the new RTL, M044 to M048 are killed and in CI, and M043 (reset value of ``peer_miss_q`` in the controller) survives ``make test-reconf`` and has no test or proof yet.
   * - single-VC reach at 512 flits
     - ``make single-vc`` (radix 4 with 512-flit buffers, every VC reserved, 513-cycle credit delay) measures 0.785 of line rate for one VC, against 0.789 for the 45 whole 9-flit packets that its 413 flits of space hold and the "about 81%" that the Credit protocol section states. So a single VC does not reach line rate on a 100 m cable while all 12 VCs are reserved, as the specification states. A port with fewer reserved VCs gives one VC more space, which has not been measured.
   * - Murphi model times
     - Measured whole with one verifier thread: credit 22 s, order 116 s, order-buf3 145 s, columns 100 s, retag 99 s, remap-drain 103 s, remap-drain-flap 151 s of processor time. ``model-order-columns-hang`` took 310 s and is cut down to run without link changes (185 s). Seven configurations have not been measured whole.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - RADIX 64 departure network simulation
     - It runs outside CI as ``make test-depart-r64``. CI simulates the same RTL at RADIX 16 and lints and elaborates it at RADIX 64.
   * - top-level gaps
     - Not tested at the top level: hint values written by local outputs (the scoreboard checks their slot numbers only). ``rvr_reconf_count_chk`` and ``rvr_inport_session_chk`` are bound in unit tests only. A role write in the commit cycle of another role change and a link-down header pick at an output are not run in any test. The two-pass bank reuse rule of the interface (design review P5) is a software rule with no test.
   * - 64-bit counter reads
     - No counter reaches 2^32 in a top-level test, so a torn read across a carry into the high word is exercised only in ``make test-ctrl``.
   * - interrupt lines
     - The lines are compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at sampled points in ``regmap``, ``crd_excess`` and ``remap_abort`` and checked low in reset from the second edge of each reset. There is no cycle-by-cycle check, because the status bits are not visible at the pins.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It is not attributed. A seed sweep of ``random`` on this tree with every checker bound did not bring it back: RADIX 4 seeds 1 to 600 all pass with no assertion firing (``doc/verification.rst``, Checker seed sweep). The RADIX 16 sweep of at least 50 seeds has not run, because its build did not finish in time.
   * - formal scope
     - The pool and the quiesce bound with the output's VC allocator connected are proved (``doc/formal.rst``). The quiesce properties that involve the allocator have no bound checker in simulation. Only the credit part of the input port is proved.
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap or the session fence.

Known failing tests
-------------------

These tests stay in ``make test-top`` and are listed in ``TOP_XFAIL`` in
``dv/top/top.mk``, so they run and print their figures without failing CI.
The results are those of the CI run recorded in ``doc/verification.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
   * - ``role_change_load`` (RADIX 4)
     - It passes at RADIX 16 (4,866 packets, 71 counted as ``DROP_DISABLED``, longest stall 15 cycles, two role changes in force). At RADIX 4 every packet is accounted for (1,225 packets, 69 ``DROP_DISABLED``, longest stall 16 cycles), but the test reads ``PORT_CFG`` as 0x00000133 and ``PORT_STATUS`` as 0x0b7f0007 for port 1 while its role change is pending, against the values it expects from the interface. Not yet attributed to the test or the design.
   * - ``c0_session`` (RADIX 4 and 16)
     - ``a_out_credits_back`` fires: an output holds 101 of the 128 credits it held before, at the quiescence the test creates after its link session (port 3 at RADIX 4, port 12 at RADIX 16). Not yet attributed. Delivery order was not the failing check.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - state
   * - remap fence wrap
     - A fenced packet waiting behind a blocked head while more than 1,024 class 0 packets of its fence VC go can find its 11-bit compare wrapped, and is held until about 1,024 more go (for ever if that VC goes quiet). The session fence avoids this with session numbers checked every cycle. The remap fence does not.
   * - session queue limit
     - The input keeps four pending sessions. A fifth link rise within one drain of held class 0 packets opens no session, so the new packets wait for the older sessions but not for the previous one itself.
   * - input list advance path
     - Per-list flags for more than one and more than two packets and a one-hot select of the third slot are in, but not timed, because ``rvr_inport`` was not synthesized whole.
   * - lane-turn select
     - The timing of the lane-turn select in ``rvr_tile_alloc`` has not been measured (``make synth-rvr_tile_alloc`` not run on it).
   * - Valiant refill under one-half traffic
     - The prefetch reads the half of the group table that the lookup is not using. Under back-to-back headers whose targets are all in one half, Valiant intermediate groups come only from the other half.
   * - hint broadcast width
     - Kept at full width (``doc/architecture.rst``, Broadcast width), from an estimate based on RTL counts and the output port's area, not a synthesized top. Per-row replication of the broadcast register is not built.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz. ``make synth-rvr_ctrl`` meets timing after synthesis only, without placement.
   * - row credit loop through the tile
     - The two-cycle row allocator makes the row credit loop five cycles, one more than the row pools' reserved share of four flits per VC. A VC that runs on reserved row credits alone, because other VCs hold the shared row space, is limited to four flits in five cycles. This comes from counting the loop and is not measured.
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
   * - radix-64 link models
     - Each link model is a separate copy of its code in the radix-64 top-level model (22 MB of its 95 MB of C++).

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
   * - Valiant tie order
     - The interface gives the tie rule for minimal candidates only. The scoreboard accepts any least-cost Valiant candidate.
   * - DROP_DISABLED at a source decision
     - The interface does not say whether the candidates of the Valiant entry count toward ``DROP_DISABLED``. When a source decision has no legal candidate, its minimal entry has no switched-off candidate and some group the prefetch could hold has one, the model accepts either ``DROP_NOROUTE`` or ``DROP_DISABLED``.
