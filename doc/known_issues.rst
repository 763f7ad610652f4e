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
   * - reconfiguration controller
     - VC remaps with a bounded quiesce and abort, class-mode change sequencing, the sticky epoch flags for bank reuse and the remap header fence (design review S2) are not built. VC maps and reserved sets can be changed only while the port's link is disabled. The reconfiguration target (20 reconfigurations at 0.8 load) is not measured, and the quiesce bound is not proved.
   * - reserved space at the peer
     - The rule that every mapped VC needs reserved space at the peer is not checked by hardware.

Unmet checks and runs
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - make synth, make pnr
     - Not run. Timing at 450 MHz is not known for any unit. The longest logic paths counted in generic gates are the tile allocator (77 to 79 two-input gates at TILE_DIM 8, with the pool bypass in front), the route selection stage (about 35 levels at radix 64) and the input port's list pick to write-bank choice. These are likely to need another pipeline stage.
   * - radix-64 top-level simulation
     - The radix-64 testbench did not finish compiling on this machine (after about 25 minutes, and out of memory at three compile jobs), so the radix-64 smoke test (``make top-r64``) and the throughput figure of the requirement (``make throughput``, 64 ports) have not run. CI runs the top-level tests at radix 4 and 16 and the radix-16 throughput. Radix 64 is covered in CI by lint, elaboration and the route, control-plane and departure-network unit tests.
   * - input stall during reconfiguration
     - ``make test-top`` (reconfig at radix 16, script ``dv/tests/cases/reconfig_r16.txt``, seed 1, 0.8 offered load) prints a longest input stall of 822 cycles at port 11 against the 256-cycle limit. The run passes because the reconfiguration target belongs to the controller that is not built, but the cause has not been found. Radix 4 gives 163 cycles.
   * - one unexplained checker firing
     - Early in development one radix-4 random run fired ``a_rsv_bound`` (more than 9 reserved credits returned on one VC). It has not come back on later RTL or other seeds and is not attributed.
   * - top-level gaps
     - Not tested yet: a single VC at the full 100 m round trip, the interrupt pins against ``IRQ_STATUS``, an input whose role is disabled, and the rest of the reconfiguration script (class modes, VC remaps). The pin checker's credits-back property compares with the highest count since link up, because the pins do not show the peer's buffer size.
   * - mutant survivors
     - Four rows of the mutant table survive their tests and are neither killed nor proved equivalent: M001 (list start flags reset to one), M014 (tile launch valid reset to one), M020 and M021 (output VC queue and pick row reset to ones). All four change only a reset value. The reset-started equivalence runs in ``dv/mutants/equiv/`` did not finish within five minutes (M014, M020, M021), and M001 differs at its module's outputs while their valid is low, so a whole-input-port run is needed. None is waived. These rows stay out of CI until they are decided.
   * - gate-level reset check
     - The synthesized netlist has not been simulated from X in Icarus.
   * - coverage
     - The coverage target (90% of lines and branches, and the test plan's cover points) is not built yet. Cover points are listed in ``doc/verification.rst`` but not collected.
   * - CI run time
     - ``bash .ci/run`` on a clean clone took 31 minutes on an 8-core machine (lint and elaboration 8, tests and formal proofs 16, 24 mutant rows 7), against an aim of ten minutes. Verilator compiles of the testbenches take most of it.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - ordering model size
     - The credit model runs with one VC and the ordering model with the second input idle, because larger runs did not finish in five minutes. Neither model covers the route-version wrap.
   * - model directed tests
     - The directed tests D1 and D2 of the ordering model (class 0 order through a port disable while an older packet is held) are not yet written as top-level tests. D3 to D6 need the reconfiguration controller.
   * - formal scope
     - The pool (nothing lost or duplicated, FIFO order) is not proved. Only the credit part of the input port is proved. The quiesce bound is not proved because the reconfiguration controller is not built.
   * - RAM macro idle output
     - The macro simulation models hold read data while the macro is idle. The stock ASAP7 macro views drive X when idle. If the real macros do that, ``rvr_sram_sp`` needs a hold register of one word per instance.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - state
   * - one list's packet rate
     - An input list leaves two idle cycles between its packets while the next head loads. Other lists fill those cycles, but one list alone sends at most one packet every length + 2 cycles.
   * - same-queue gap at the output
     - Back-to-back packets from one column pool queue on one output VC leave a one-cycle gap (0.751 flits per cycle measured with 3-flit packets by ``make test-outport``), because the pool shows only each queue's head.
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
   * - table read after write
     - A table read issued on the cycle after a table write to the same entry could return the old entry. The AXI path cannot issue them that close, so this has not been seen.
