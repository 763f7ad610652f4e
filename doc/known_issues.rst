Known issues
============

This is the one list of what is missing, failing or unmet in this release.
Each line gives the reason. A release needs every feature below built and
no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - adaptive selection
     - Minimal adaptive, UGAL and Valiant modes, the Valiant prefetch and the congestion hints are not built. Class modes and biases are stored, and every class is routed deterministically. The adaptive-routing target (UGAL at least 75% of an offered 0.5 load with one slow global port) is therefore not measured.
   * - remap fence at the next router
     - The output side of the VC remap (hold, quiesce bound, abort, swap and header fence) is built. The input side, which holds a fenced class 0 packet until the old VC's class 0 packets are gone, belongs to the input port and is not built here. Until it is, a class 0 remap under traffic can reorder class 0 packets at the next router.
   * - class modes in the route lookup
     - ``CLASS_MODE`` refuses class 0 writes and is kept for the route lookups, but the route lookup does not read it yet, so every class is still routed deterministically.
   * - reserved space at the peer
     - A remap is checked against the VCs for which the next router has sent a reserved credit since link up. A map that was legal becomes illegal without any report when the next router drops a VC from its reserved set at a later link up (design review C10).
   * - epoch presence
     - The epoch-seen flags are set by headers only. A packet of an old epoch that waits in a neighbour for longer than software's wait is missed (design review C9). A flag held while any packet of the epoch is present needs the epoch in the departure notices and a count per input, and is not built.
   * - role change under traffic
     - Packets routed to a port before its role changes carry a routing word for the old hop type and can be dropped at the next router (design review C6). The specification gives a software procedure. ``PORT_RCF.idle`` covers the output only, so the wait for the inputs is software's and has no bound from the hardware.
   * - reset and class 0 order
     - A reset of this router returns the VC maps to their reset values without a fence. Class 0 packets that the next router still holds on a VC of the old map can be passed (design review C8).

Unmet checks and runs
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - make synth
     - Only the control plane has finished at radix 64 (``make synth-rvr_ctrl``, worst setup slack +772 ps at the slow corner). The tile was still in ABC mapping after 90 minutes and the output port (173,451 cells) had not finished its timing run, and the input port and the departure network were stopped for lack of memory on the shared machine, so their timing at 450 MHz is not known. The route lookup alone meets timing with +905 ps. The tile allocator alone misses by 607 ps (head target row to pool pop, about 48 cells), and the pipelining described in ``doc/timing.rst`` is not built. The input port's list pick to write-bank choice has not been timed. No failing path has been fixed yet.
   * - make pnr
     - Not run.
   * - make synth, make pnr
     - Not run. Timing at 450 MHz is not known for any unit. The longest logic paths counted in generic gates are the tile allocator (77 to 79 two-input gates at TILE_DIM 8, with the pool bypass in front), the route selection stage (about 35 levels at radix 64 before adaptive selection, which adds the hint select, the cost adder, the least-cost tree and the UGAL compare to the same cycle) and the input port's list pick to write-bank choice. These are likely to need another pipeline stage.
   * - radix-64 top-level simulation
     - The radix-64 testbench is now verilated hierarchically (``dv/top/rvr_hier.vlt``). Its 13 hierarchical blocks verilated and compiled, but the top-level model, which still holds 64 copies of ``rvr_inport``, ``rvr_route``, ``rvr_outport`` and ``rvr_tile``, had not finished verilating after 30 minutes on the shared machine and was stopped at 4.4 GB. The smoke test (``make top-r64``) and the throughput figure of the requirement (``make throughput``) have therefore still not run. Both stay outside CI, because the build alone is longer than the CI time allows on two cores. CI runs the top-level tests at radix 4 and 16 and the radix-16 throughput, and radix 64 is covered there by lint, elaboration and the route, control-plane and departure-network unit tests. Turning ``PORT_ID``, ``ROW`` and ``COL`` into tie-off inputs would let the four port and tile modules become shared hierarchical blocks too.
   * - reconfiguration target
     - ``reconfig`` now runs the 20-operation scripts (table commits, disables and enables, role changes, class modes 0 and 1, VC remaps) and fails on a stall over 256 cycles, on any discard other than ``DROP_DISABLED`` and on a remap that aborts or is refused. It is listed as failing (``TOP_XFAIL`` in ``dv/top/top.mk``) because the RTL of this tree has no reconfiguration registers and no ``DROP_DISABLED``. The new scripts have not been run yet, so no stall figure exists for them. With the earlier partial script, ``top-run-r16-reconfig`` printed a longest input stall of 822 cycles at port 11 and ``top-run-r4-reconfig`` 163 cycles, and the cause of the 822 was not found. The RADIX 64 run (``make reconfig-r64``) has not been run.
   * - control, statistics and reconfiguration tests not run
     - The 18 tests of ``dv/top/rvr_tb_tests_ctrl.svh`` (``regmap``, ``stats_drops``, ``stats_atomic``, ``crd_excess``, ``crd_linkdown``, ``epoch_mid``, ``linkdrop_half``, ``remap_buffered``, ``reset_regs``, ``remap_chain``, ``remap_reuse``, ``remap_abort``, ``remap_drain``, ``map_write_link_down``, ``role_change_c0``, ``disable_only_route``, ``epoch_seen``, ``fence_input``) pass Verilator lint with the testbench at RADIX 4 but have not been simulated, because the testbench build did not finish on the shared machine. Each reads the per-port counters at its end. Most also use what the RTL of this tree lacks (the reconfiguration range, ``EPOCH_SEEN``, ``DROP_DISABLED``, the role-change version step, the input fence), so all are listed in ``TOP_XFAIL`` and run in ``make test-top`` without failing it. ``stats_atomic``, ``crd_excess``, ``crd_linkdown``, ``epoch_mid`` and ``linkdrop_half`` need only the statistics unit, which is now in the tree, and leave ``TOP_XFAIL`` once they have run and passed. The other top-level tests run the per-port readback only with ``+PORT_COUNTERS``.
   * - 64-bit counter reads
     - ``stats_atomic`` checks the timing rule of a counter read, but no counter reaches 2^32 in simulation, so a torn read across a carry into the high word, and the high-word latch itself, are not exercised.
   * - interrupt lines
     - The lines are compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at sampled points in ``regmap`` (each source masked, enabled, others enabled, cleared), and checked low in reset. There is no cycle-by-cycle check, because the status bits are not visible at the pins.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It has not come back on later RTL or other seeds and is not attributed.
   * - top-level gaps
     - Not tested yet: an input whose role is disabled, class modes 2 and 3 in the reconfiguration script (the model does not predict non-minimal routes, so such a line is listed as not built), and review cases C5, C9 (a flag held while a packet of the epoch is present), C10, C13 and C15. The pin checker's credits-back property compares with the highest count since link up, because the pins do not show the peer's buffer size.
   * - mutant survivors
     - Four rows of the mutant table survive their tests and are neither killed nor proved equivalent: M001 (list start flags reset to one), M014 (tile launch valid reset to one), M020 and M021 (output VC queue and pick row reset to ones). All four change only a reset value. The reset-started equivalence runs in ``dv/mutants/equiv/`` did not finish within five minutes (M014, M020, M021), and M001 differs at its module's outputs while their valid is low, so a whole-input-port run is needed. None is waived. These rows stay out of CI until they are decided.
   * - reconfiguration controller checks not run
     - On the RTL with the reconfiguration controller, the top-level tests (``make test-top``), the input, output, route and control-plane unit tests (``make test-inport``, ``make test-outport``, ``make test-route``, ``make test-ctrl``) and ``formal-outport-alloc`` have not been run to the end, because their builds did not finish on the shared machine. ``make test-reconf``, ``formal-reconf-prove``, ``formal-reconf-cover``, ``formal-outport_link-prove``, ``make lint-r4``, slang on the whole radix-64 build and Verilator lint of ``rvr_ctrl``, ``rvr_outport``, ``rvr_inport`` and ``rvr_reconf`` at radix 64 passed. ``make lint-r16`` and ``make elab-r16`` ran only on an earlier state of the same change. ``make elab-r4`` reports one undriven net, bit 5 of the interrupt set in ``rvr_ctrl_regs``, which comes from the credit-excess interrupt bit in the register header whose logic is not in this tree yet.
   * - runs on the adaptive selection change
     - On the tree with adaptive selection, ``make lint-r4``, ``make lint-r16`` and ``make test-route`` (both route testbenches at radix 16 and 64) pass. ``make elab-r4`` and ``make elab-r16`` passed on it before two later changes: the class mode output of ``rvr_ctrl`` was widened to all four classes, and the main line was merged, whose only RTL change is in ``rvr_depart``. ``make test-top``, ``make test-outport``, ``make test-inport``, ``make latency`` and ``make formal`` have not been run on it, so the top-level results in the verification plan predate adaptive selection. The radix-16 reconfiguration script sets class 2 to UGAL, which can now send a packet non-minimal where the reference model, which still routes every class deterministically, expects a drop.
   * - adaptive selection coverage
     - The hint insertion in the output register is not exercised by any unit test (the output port test runs with ``HINT_CFG.send`` clear), and the mode, occupancy and hint paths through ``rvr_inport``, ``rvr_outport`` and ``rvr_router`` have been linted and elaborated but not simulated with an adaptive class. The top-level tests still run every class deterministically. The adaptive checkers (``rvr_route_adapt_chk``, ``rvr_route_valiant_chk``, ``rvr_inport_hint_chk``) are bound only in the route unit test.
   * - ``NONMIN`` total
     - The route unit reports ``NONMIN`` (code 15), but ``EVT_TOTAL`` registers exist only for codes 1 to 12, so the count cannot be read yet.
   * - gate-level reset check
     - The synthesized netlist has not been simulated from X in Icarus.
   * - coverage
     - The coverage target (90% of lines and branches, and the test plan's cover points) is not built yet. Cover points are listed in ``doc/verification.rst`` but not collected.
   * - CI run time
     - The run time targets (under 30 minutes on eight cores and under 75 minutes on two) are not shown to be met. The two-core run of ``bash .ci/run`` is recorded in ``doc/verification.rst``. It ran on a machine whose memory was exhausted by other work and was stopped after 73 minutes, still building the top-level testbenches, so it gives no figure. The eight-core time has not been measured since the CI changes, because the machine was never idle. The last eight-core figure is 31 minutes, before the changes.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap. Each configuration's verifier is now limited to five minutes of CPU time with one thread. Only ``model-credit`` has been run that way so far (14 s of CPU time), so the other rows of the model results are from the earlier two-thread run.
   * - model directed tests
     - The directed tests D1 and D2 of the ordering model (class 0 order through a port disable while an older packet is held) are not yet written as top-level tests. D3 to D6 need the reconfiguration controller.
   * - formal scope
     - The pool (nothing lost or duplicated, FIFO order) is not proved. Only the credit part of the input port is proved. The quiesce bound is proved on the controller alone, so the claim that a hold stalls no input for more than 256 cycles rests on the controller's hold length and on the reasoning in the microarchitecture, not on a proof of the whole router.
   * - RAM macro idle output
     - The macro simulation models hold read data while the macro is idle. The stock ASAP7 macro views drive X when idle. If the real macros do that, ``rvr_sram_sp`` needs a hold register of one word per instance.

Known failing tests
-------------------

These tests stay in ``make test-top``. ``single_flow`` is listed in
``TOP_XFAIL`` in ``dv/top/top.mk``, so it runs and prints its figures without
failing CI. The others are not listed there and fail CI if they fail.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
   * - ``single_flow``, ``single_vc``, ``adaptive``, ``valiant_off`` and the adaptive model
     - Verilator lints the testbench with these tests and the adaptive prediction clean at RADIX 4 (128 and 512 flits) and RADIX 16, but no top-level build with them has completed yet, so none of them has run. The stricter model (exact deterministic choice, ``DROP_DISABLED``, totals up to code 15) has not run against the existing tests either. Until a run, each of them counts as failing.
   * - ``single_flow`` (RADIX 4 and 16)
     - Listed as failing because the one-list gap of the input (one packet every length + 2 cycles) and the same-queue gap at the output (see Design weaknesses) keep one flow below one flit per cycle. The test was written against that target and had not completed a run on this tree when this list was written.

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
   * - hint values on local outputs
     - With ``HINT_CFG.send`` set, the scoreboard checks the slot numbers that local outputs write but not the hint values, and no top-level test sets ``send`` yet.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - state
   * - one list's packet rate
     - An input list leaves two idle cycles between its packets while the next head loads. Other lists fill those cycles, but one list alone sends at most one packet every length + 2 cycles.
   * - tile head starvation bound
     - Each arbiter has a proven bound, but a row-pool head in a tile has none of its own, because its pool's request to a column channel can come and go with the pool's other queues.
   * - re-route rate
     - An input re-routes one packet at a time, in about six cycles each.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - control-plane checkers at the top level
     - ``rvr_ctrl_chk`` and ``rvr_ctrl_cnt_chk`` are bound only in the control-plane unit test (``make test-ctrl``). The top-level testbench does not compile them, so their assertions do not run under router traffic.
   * - runs after the per-port counters
     - With the per-port counters, the credit-excess check and the new registers in place, ``make lint-r4``, ``make lint-r16``, ``make elab-r4``, the eleven top-level tests at radix 4 (seed 1), the radix-4 control-plane unit test (seed 7, before the counter bank checker ``rvr_ctrl_cnt_chk`` was added, which has only been linted) and the radix-4 output-port tests ``latency``, ``crdfall``, ``shared``, ``tie``, ``linkdown``, ``stream``, ``contend`` and ``reset`` have passed. The top-level tests at radix 16, the radix-64 control-plane unit test, the rest of ``make test-outport``, ``make elab-r16`` and the radix-64 lint and elaboration have not been run on this RTL yet.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz, but no synthesis or timing run has covered ``rvr_ctrl_counters`` yet. The read mux of 128 nine-bit pre-counters in front of the bank is the longest path expected.
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it.
   * - route version wrap
     - The class 0 fence compares 8-bit route versions for equality. A packet held in the switch while the version moves through exactly a multiple of 256 would let a newer packet with the same tag pass it. The fix (a sticky per-VC bit, see the microarchitecture) is not built.
   * - Valiant entry under back-to-back headers
     - The prefetch entry is refilled only in cycles in which no lookup reads the active bank, so a long run of back-to-back headers sends every non-minimal packet of the run through one intermediate group.
   * - hint broadcast width
     - Every route unit takes every input's 32-bit hint vector and every output's 8-bit occupancy, 2,560 bits at radix 64. Its effect on layout has not been looked at.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
   * - table read after write
     - A table read issued on the cycle after a table write to the same entry could return the old entry. The AXI path cannot issue them that close, so this has not been seen.
