Known issues
============

This is the one list of what is missing, failing or unmet in this release.
Each line gives the reason. A release needs every feature below built and
no known data corruption or hang, so this tree is not a release: a class 0
remap under traffic can reorder class 0 packets at the next router (first row
below).

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - remap fence at the next router
     - The output side of the VC remap (hold, quiesce bound, abort, swap and header fence) is built. The input side, which holds a fenced class 0 packet until the old VC's class 0 packets are gone (design review C3), is not in this tree. Until it is, a class 0 remap under traffic can reorder class 0 packets at the next router.
   * - route-version wrap
     - The class 0 fence compares 8-bit route versions for equality. A packet that waits while the version moves through exactly a multiple of 256 would let a newer packet with the same tag pass it. The review showed that the sticky bit first planned misses a packet that waits in its list before launch (design review C5). The segment tags that replace it are not in this tree.
   * - input list rate and re-route rate
     - One input list sends at most one packet every length + 2 cycles, so a single flow runs at length / (length + 2) of the link rate (``single_flow`` below). An input re-routes one waiting packet at a time in about six cycles, which is the likely cause of the long input stalls under port disables (design review C13). The pipelined list head and re-route engine are not in this tree.
   * - reserved space at the peer
     - A remap is checked against the VCs for which the next router has sent a reserved credit since link up. A map that was legal becomes illegal without any report when the next router drops a VC from its reserved set at a later link up (design review C10).
   * - epoch presence
     - The epoch-seen flags are set by headers only. A packet of an old epoch that waits in a neighbour for longer than software's wait is missed (design review C9). A flag held while any packet of the epoch is present needs the epoch in the departure notices and a count per input, and is not built.
   * - role change under traffic
     - Packets routed to a port before its role changes carry a routing word for the old hop type and can be dropped at the next router (design review C6). The specification gives a software procedure. ``PORT_RCF.idle`` covers the output only, so the wait for the inputs is software's and has no bound from the hardware.
   * - reset and class 0 order
     - A reset of this router returns the VC maps to their reset values without a fence. Class 0 packets that the next router still holds on a VC of the old map can be passed (design review C8).
   * - coverage
     - The coverage target (90% of lines and branches, and the test plan's cover points) is not built. Cover points are listed in ``doc/verification.rst`` but not collected.

Unmet targets and checks
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - reconfiguration target
     - ``top-run-r16-reconfig`` (``make test-top``, script ``dv/tests/cases/reconfig_r16.txt``, 0.8 offered load, seed 1) prints a longest input stall of 791 cycles at port 3 against the 256-cycle limit. It loses no packet: 120 of 12,002 were not delivered, and each is counted as ``DROP_DISABLED``. Two remaps finished and none aborted. The likely cause of the stall is the input's re-route rate (first table). The scoreboard also reports choices in minimal adaptive mode that are not least-cost by its occupancy window, which are not yet attributed to the model or the RTL. The radix-4 run stops at the testbench's error limit on the same kind of report. ``make reconfig-r64`` has not been run.
   * - adaptive-routing target
     - ``top-run-r4-adaptive`` prints that UGAL delivers 95.5% of the offered 0.5 (target 75%, 48.6% of it non-minimal) and minimal adaptive mode 50.0%. The scoreboard reports 16 source decisions near the end of the UGAL phase that went non-minimal where its occupancy window gives both costs as zero, so the run is a known failure until that is attributed. The radix-16 run (``make adaptive``) result is in ``doc/verification.rst``. ``make adaptive-r64`` has not been run.
   * - radix-64 top-level simulation
     - The radix-64 testbench is verilated hierarchically (``dv/top/rvr_hier.vlt``). Its 13 hierarchical blocks verilate and compile, but the top-level model, which still holds 64 copies of ``rvr_inport``, ``rvr_route``, ``rvr_outport`` and ``rvr_tile``, had not finished verilating after 45 minutes and was stopped at 5.5 GB on a machine whose memory was exhausted by other work. The smoke test (``make top-r64``) and the throughput figure of the requirement (``make throughput``) have therefore not run, and the best throughput figure is the radix-16 one in the README. Turning ``PORT_ID``, ``ROW`` and ``COL`` into tie-off inputs would let those four modules become shared hierarchical blocks.
   * - make synth
     - Only the control plane has finished at radix 64 (``make synth-rvr_ctrl``, 72,054 cells, worst setup slack +772 ps at the slow corner), and the route lookup alone meets timing with +905 ps. The tile allocator alone misses by 607 ps (head target row to pool pop, about 48 cells). The pipelining described in ``doc/timing.rst`` is not built, and a second attempt has not been made. The tile, output port, input port and departure network did not finish (ABC mapping past 90 minutes, or stopped for lack of memory on a shared machine), so their timing at 450 MHz is not known. Synthesis ran before adaptive selection, the reconfiguration controller and the per-port counters were merged, so none of them is timed.
   * - make pnr and the gate-level reset check
     - Not run. The synthesized netlist has not been simulated from X in Icarus.
   * - CI run time
     - ``bash .ci/run`` took 40.4 minutes on eight cores against 30, and used 285 minutes of processor time, so a two-core machine would need at least 143 minutes, over the 75-minute aim and over CI's 120-minute limit. The two-core run was not measured. The mutant rows that rebuild the input port testbench and the radix-64 departure network build are the largest shares. Figures and run in ``doc/verification.rst``.
   * - mutant rows of the new units
     - Rows M031 to M042 (reconfiguration controller, adaptive route, counters) are drawn and committed but have not been run, so they stay out of CI.
   * - mutant survivors
     - Four rows of the mutant table survive their tests and are neither killed nor proved equivalent: M001 (list start flags reset to one), M014 (tile launch valid reset to one), M020 and M021 (output VC queue and pick row reset to ones). All four change only a reset value. The reset-started equivalence runs in ``dv/mutants/equiv/`` did not finish within five minutes (M014, M020, M021), and M001 differs at its module's outputs while their valid is low, so a whole-input-port run is needed. None is waived. These rows stay out of CI until they are decided.
   * - single-VC reach at 512 flits
     - ``single_vc`` in ``make test-top`` measures 0.053 of line rate at 128-flit buffers, as expected for three whole packets in flight. The product-size run (``make single-vc``, radix 4 with 512-flit buffers) has not been run.
   * - Murphi model times
     - Each model configuration now runs with one verifier thread and a five-minute CPU limit. Only ``model-credit`` has run that way (14 s of CPU time). The other rows of the model results are from the earlier two-thread run, and ``make model`` has not been run as a whole since.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - top-level gaps
     - Not tested at the top level: hint values written by local outputs (the scoreboard checks their slot numbers only). The unit checkers of the control plane and of adaptive selection are bound only in their unit tests. The disabled input role, class modes 2 and 3 in the reconfiguration scripts and review cases C5, C9, C10, C13 and C15 now have tests (``role_disabled_input``, ``reconfig``, ``version_wrap``, ``epoch_late``, ``peer_rsv``, ``reroute_rate``, ``mode_reroute``), whose state is in the last table.
   * - 64-bit counter reads
     - No counter reaches 2^32 in a top-level test, so a torn read across a carry into the high word is exercised only in ``make test-ctrl``.
   * - interrupt lines
     - The lines are compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at sampled points in ``regmap``, ``crd_excess`` and ``remap_abort`` and checked low in reset from the second edge of each reset. There is no cycle-by-cycle check, because the status bits are not visible at the pins.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It has not come back on later RTL or other seeds and is not attributed.
   * - formal scope
     - The pool (nothing lost or duplicated, FIFO order) is not proved. Only the credit part of the input port is proved. The quiesce bound is proved on the controller alone, so the claim that a hold stalls no input for more than 256 cycles rests on the controller's hold length and on the reasoning in the microarchitecture, not on a proof of the whole router.
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap.
   * - model directed tests
     - The directed tests D1 and D2 of the ordering model (class 0 order through a port disable while an older packet is held) are not yet written as top-level tests.
   * - RAM macro idle output
     - The macro simulation models hold read data while the macro is idle. The stock ASAP7 macro views drive X when idle. If the real macros do that, ``rvr_sram_sp`` needs a hold register of one word per instance.

Known failing tests
-------------------

These tests stay in ``make test-top`` and are listed in ``TOP_XFAIL`` in
``dv/top/top.mk``, so they run and print their figures without failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
   * - ``single_flow`` (RADIX 4 and 16)
     - One flow from one input VC to one output reaches length / (length + 2) flits per cycle (0.333 for one-flit packets, 0.818 for nine) against one flit per cycle, because of the input list gap (first table). The output's same-queue gap is closed (``make test-outport``, ``stream``: 1.000 flits per cycle for every length).
   * - ``reconfig`` (RADIX 4 and 16)
     - The input stall limit is missed and the scoreboard disagrees with some minimal adaptive choices, see the reconfiguration target above. The scripts now also put one class into UGAL and one into Valiant mode. At RADIX 4 the scoreboard then disagrees with UGAL and Valiant choices in the same way, and the link model of port 2 reports one class 0 header on VC 0 whose fence VC is 0, after the class 0 remap of that port and its remap back. The header error also comes with the earlier script and is open with the reconfiguration controller. The RADIX 16 run with the new script has not been made.
   * - ``adaptive`` (RADIX 4 and 16)
     - See the adaptive-routing target above.
   * - ``regmap`` and ``reset_regs`` (RADIX 4 and 16)
     - The tests now follow the field text of the interface: ``PORT_STATUS`` [27:16] is compared with the ``rvr_out_vc_empty`` pins and ``PORT_RCF`` reads 0x8 on an idle output. ``reset_regs`` now resets under load at a cycle with packets in flight (40 packets at RADIX 4) and passes at RADIX 4. ``regmap`` passes every area at RADIX 4 but one: after a stray flit on every input in one cycle, ``ERR_CAPTURE`` reads zero while ``IRQ_STATUS`` bit 1 is set, where the interface has it capture port 0 with code 10. The capture works for an overflow and for credit excess on two ports. This is open with the control plane. Neither test has run at RADIX 16 yet, so both stay listed.
   * - ``stats_atomic`` (RADIX 4 and 16)
     - The balance was the test's fault, not the counters'. It cleared the flow's input port and kept its headers out at the output, so every delivered packet looked counted twice (RADIX 4: 3,444 in, 395 out, 3,444 dropped, all 3,444 drops being the unroutable stream's ``DROP_NOROUTE``). Both ends of the flow are now cleared, and the test passes at RADIX 4. It has not run at RADIX 16 yet, so it stays listed.
   * - ``fence_input`` (RADIX 4 and 16)
     - The next router's side of the remap fence is not in this tree (first table), so a fenced packet leaves ahead of older packets of the old VC, as expected. The test was compared with the microarchitecture's description of the next router and the interface's header fence rules, and now also checks an older header dropped for overflow (not counted in the target), the ignored fence bits (class 1 to 3, own VC, VC above 11), a fenced packet that is itself contained, that a class 0 packet of another VC is not held, and that fence bits are not forwarded. The microarchitecture counts every class 0 packet received on the fence VC, while the interface leaves out headers dropped for overflow and stray or bad-length ones. The test follows the interface. A run against the input port's fence, which is being built outside this tree, showed that the test's own idle check after the credit release returned before the released packets had moved, and that a later VC 0 header could reach the input before the fenced one. The test now waits for the packets and sends the later ones after the fenced header, and has not been run since.
   * - ``role_disabled_input``, ``version_wrap``, ``epoch_late``, ``peer_rsv``, ``reroute_rate``, ``mode_reroute`` (RADIX 4 and 16)
     - New tests, run at RADIX 4 only, because the RADIX 16 build did not get a build slot on the shared machine in time. They stay listed until they have passed at both radices. ``role_disabled_input``, ``epoch_late`` and ``peer_rsv`` pass at RADIX 4. ``version_wrap`` fails at RADIX 4 as the route-version wrap row of the first table predicts: after 256 version steps the newer packet leaves before the held one, in both rounds. In its first version ``reroute_rate`` passed without any re-route (148 packets waited, all of them already in the switch), and ``mode_reroute`` failed because no source decision found a Valiant group. Both were changed (more packets per input and a check that re-routes happen, and 16 Valiant groups with a settling time for the prefetch entry). At RADIX 4 ``reroute_rate`` now passes (502 packets waiting, 275 routed again, longest input stall 88 cycles), and ``mode_reroute`` meets its own bound (NONMIN 45, 37 packets left non-minimal, 8 re-routes) but fails the end-of-test checks, whose NONMIN expectation does not allow for a re-routed packet whose first decision went non-minimal and which judge by the class modes at the end of the test.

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
     - The model costs an adaptive decision from the credits seen at the pins over cycles ``t-8`` to ``t+3`` of the header's arrival and accepts every choice that some cost in that range allows. A router that used levels a few cycles older or newer than the interface states would pass.
   * - Valiant tie order
     - The interface gives the tie rule for minimal candidates only. The scoreboard accepts any least-cost Valiant candidate.
   * - DROP_DISABLED at a source decision
     - The interface does not say whether the candidates of the Valiant entry count toward ``DROP_DISABLED``. When a source decision has no legal candidate, its minimal entry has no switched-off candidate and some group the prefetch could hold has one, the model accepts either ``DROP_NOROUTE`` or ``DROP_DISABLED``.
   * - weakness
     - state
   * - tile head starvation bound
     - Each arbiter has a proven bound, but a row-pool head in a tile has none of its own, because its pool's request to a column channel can come and go with the pool's other queues.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - control-plane checkers at the top level
     - ``rvr_ctrl_chk`` and ``rvr_ctrl_cnt_chk`` are bound only in the control-plane unit test (``make test-ctrl``). The top-level testbench does not compile them, so their assertions do not run under router traffic.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz, but no synthesis or timing run has covered ``rvr_ctrl_counters`` yet. The read mux of 128 nine-bit pre-counters in front of the bank is the longest path expected.
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it.
   * - Valiant entry under back-to-back headers
     - The prefetch entry is refilled only in cycles in which no lookup reads the active bank, so a long run of back-to-back headers sends every non-minimal packet of the run through one intermediate group.
   * - hint broadcast width
     - Every route unit takes every input's 32-bit hint vector and every output's 8-bit occupancy, 2,560 bits at radix 64. Its effect on layout has not been looked at.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
   * - table read after write
     - A table read issued on the cycle after a table write to the same entry could return the old entry. The AXI path cannot issue them that close, so this has not been seen.
