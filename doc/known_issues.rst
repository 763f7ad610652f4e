Known issues
============

This is the one list of what is missing, failing or unmet in this release.
Each line gives the reason. A release needs every feature below built and
no known data corruption or hang, so this tree is not a release: features
below are missing and the reconfiguration stall limit is missed.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - reserved space at the peer
     - A map that a later link up makes illegal (the next router drops a VC from its reserved set, design review C10) is now shown in ``PORT_RCF`` bit 28 and refuses every remap of the port with ``PEER`` (``make test-reconf``). Three parts are not built: no interrupt is raised when the bit sets, a next router that advertises no reserved VC at all is not flagged (the bit needs one reserved message to tell an advertised session from a link that is down), and ``PORT_VC_MAP`` writes, which are made with link enable clear, are not checked against the reserved set of ``PORT_DS_POOL``. Traffic on such a VC keeps using shared credits, so a cycle of full shared pools is not excluded. The top-level testbench does not exercise the bit.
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
     - ``top-run-r16-reconfig`` (script ``dv/tests/cases/reconfig_r16.txt``, 0.8 offered load, seed 1) prints a longest input stall of 720 cycles at port 7 against the 256-cycle limit, and one of its remaps is refused by the check that the model also predicts, which the test counts as an error because the script means every remap to succeed. It loses no packet: 105 of 12,191 were not delivered, and each is counted as ``DROP_DISABLED``. Two remaps finished and none aborted. ``top-run-r4-reconfig`` passes with a longest stall of 143 cycles (4,006 packets, 145 counted as ``DROP_DISABLED``, three remaps, none aborted). The pipelined re-route engine cut the radix-16 stall from 791 cycles, and re-routes alone are not the cause any more (``make test-inport``, ``reroute_rate``: 48 re-routes in 99 cycles). Pin traces of an earlier radix-4 run showed an input waiting on its class 0 packets while a remap of that class at the output it fed was in progress, but the stall at port 7 has not been traced to its cause. ``make reconfig-r64`` has not been run.
   * - radix-64 top-level simulation
     - The port and tile numbers are tie-off inputs now, so ``dv/top/rvr_hier.vlt`` builds ``rvr_inport``, ``rvr_outport``, ``rvr_tile``, ``rvr_depart``, ``rvr_ctrl`` and ``rvr_reconf`` once each as hierarchical blocks. On this tree all six blocks compiled and the top-level model verilated in about 25 minutes, but that Verilator process held 8.6 GB and each compiler of the top-level model 2.8 GB, and the build was stopped during the C++ compile when the shared machine ran out of memory (see RADIX 64 testbench build in ``doc/verification.rst``). The smoke test (``make top-r64``), the throughput figure (``make throughput``), ``make reconfig-r64`` and ``make adaptive-r64`` have therefore still not run, and the best throughput figure is the radix-16 one in the README. The build needs a machine with about 16 GB free for itself. A radix-64 smoke test does not fit in CI on this evidence.
   * - make synth
     - At radix 64 the tile (``make synth-rvr_tile``, +70 ps setup), the control plane with its counters (``make synth-rvr_ctrl``, +830 ps), the row allocator alone (``make synth-rvr_tile_alloc``, +414 ps, was −607 ps before its two-cycle split) and the route lookup with adaptive selection alone (``make synth-rvr_route``, +303 ps) meet setup at the slow corner after synthesis. The tile's hold slack is −6 ps at the fast corner on a row-bus input into a register-file macro, which is left to hold repair in layout. The whole input port, the output port, the departure network and the reconfiguration controller have no figure from this release, so their timing at 450 MHz is not known. The input port run was stopped for lack of memory on a shared machine, and the others were not run in the time available. The figures in ``doc/timing.rst`` are after synthesis only, with ideal clocks.
   * - make pnr and the gate-level reset check
     - Not run. The synthesized netlist has not been simulated from X in Icarus.
   * - CI run time
     - ``bash .ci/run`` on a clean clone took 23.6 minutes on six cores (``taskset -c 2-7``) and 135.8 minutes of processor time, so the eight-core aim of 30 minutes is met. The two-core run (``taskset -c 0,1``) of the same commit had not finished when this list was written. From the processor time it needs at least 68 minutes, and after 55 minutes it had finished only 11 of its 78 top-level runs, so the 75-minute aim is expected to be missed, although well inside CI's 120-minute limit. The two largest shares left are the top-level testbench builds and the input port's mutant rows, whose model is one 14 MB C++ file that ccache cannot split (``--output-split-cfuncs`` not tried). The run writes about 10 GB under ``build/``.
   * - mutant rows of the new units
     - Rows M031 to M042 have run. M031, M032, M035 to M038 and M040 to M042 are killed and in CI, M033 and M034 are proved equivalent, and M039 survives ``test-ctrl-r4`` (see the next row).
   * - mutant survivors
     - Four reset-value rows are neither killed nor proved equivalent: M001 (list start flags), M014 (tile launch valid), M020 (output VC queue) and M021 (output pick row). Their whole-unit reset miters do not finish, and at module level each differs in a data field while its valid is low. M021 qualified by its valid ran past 30 minutes, and M001 qualified still differs on the buffer lookup address. None is waived, and they stay out of CI until decided. M039 (counter bank stage-3 address reset value) also survives ``test-ctrl-r4``. The address is read only together with a valid bit that resets to zero in both copies, so the row is expected to be equivalent, but its reset miter did not end in 15 minutes.
   * - single-VC reach at 512 flits
     - ``make single-vc`` (radix 4 with 512-flit buffers, every VC reserved, 513-cycle credit delay) measures 0.785 of line rate for one VC, against 0.789 for the 45 whole 9-flit packets that its 413 flits of space hold and the "about 81%" that the Credit protocol section states. So a single VC does not reach line rate on a 100 m cable while all 12 VCs are reserved, as the specification states. A port with fewer reserved VCs gives one VC more space, which has not been measured.
   * - Murphi model times
     - ``model-credit``, ``model-order`` and ``model-order-buf3`` were measured whole with one verifier thread (22 s, 193 s and 222 s of processor time). The other twelve configurations share the ordering model's translation and compile (about 180 s) and are expected under four minutes each from the verifier times of the earlier run, but have not been measured whole, and ``make model`` has not run as a whole since.
   * - Verilator lint of the whole radix-64 build
     - It takes about 11 minutes and 5 GB, so CI lints each radix-64 unit alone with Verilator and the whole radix-64 build with slang. ``make lint-r64-full`` runs the whole-build Verilator lint outside CI.
   * - RADIX 64 departure network simulation
     - It runs outside CI as ``make test-depart-r64``, because its build took about nine minutes of the last CI run. CI simulates the same RTL at RADIX 16 and lints and elaborates it at RADIX 64. It passed (``tb_depart`` RADIX 64, seed 1) in a ``make test-switch`` run on the row allocator's two-cycle split, before the port numbers became tie-off inputs. ``rvr_depart.v`` has not changed since, but the run has not been repeated on this tree.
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
   * - ``reconfig`` (RADIX 16)
     - The input stall limit is missed (720 cycles at port 7) and one remap of the script is refused, see the reconfiguration target above. The radix-4 run passes.
   * - ``reroute_rate`` (RADIX 16)
     - Design review case C13. With 2,614 one-flit packets waiting toward port 1 when it is switched off, 1,409 are routed again and input 14 stalls for 300 cycles against 256. The radix-4 run passes (502 waiting, 277 routed again, longest stall 32 cycles). The cause is not traced. Every input re-routes its own packets at one per free lookup slot, and at radix 16 more inputs share each output than at radix 4.
   * - ``mode_reroute`` (RADIX 4 and 16)
     - Design review case C15. The test's own bound holds (at RADIX 4, ``NONMIN`` 45 with 37 packets leaving non-minimal and 8 re-routes), but the end-of-test counter checks expect ``NONMIN`` to equal the packets that left non-minimal. The interface (Adaptive selection) counts the source decision, so a packet whose first decision went non-minimal and which a re-route then sent minimal is counted once and leaves minimal. The router follows the interface, and the test's expectation must change.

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
   * - weakness
     - state
   * - input list advance path
     - When the scheduler picks a list, the tail bit of the granted slot decides whether the list advances, and the advance selects the list's packet count and the slot of its third packet for the descriptor store's read address. This path starts at the same grant as the pick-to-bank path, runs longer and has not been timed. Per-list flags for more than one and more than two packets and a one-hot select of the third slot would shorten it.
   * - tile head starvation bound
     - Each arbiter has a proven bound, but a row-pool head in a tile has none of its own, because its pool's request to a column channel can come and go with the pool's other queues.
   * - credit excess on the shared pool
     - An output detects excess shared credits against ``PORT_DS_POOL``, whose reset value describes a peer of the product build with every VC reserved (404 flits). A peer with a smaller shared pool can over-return by up to the difference unnoticed until software writes the peer's size. Reserved credits are checked exactly.
   * - control-plane checkers at the top level
     - ``rvr_ctrl_chk`` and ``rvr_ctrl_cnt_chk`` are bound only in the control-plane unit test (``make test-ctrl``). The top-level testbench does not compile them, so their assertions do not run under router traffic.
   * - per-port counter timing
     - The counter banks split the 64-bit add into two registered 32-bit halves for 450 MHz. ``make synth-rvr_ctrl`` now includes ``rvr_ctrl_counters`` and meets timing (``doc/timing.rst``), but only after synthesis, without placement.
   * - row credit loop through the tile
     - The two-cycle row allocator makes the row credit loop five cycles, one more than the row pools' reserved share of four flits per VC. A VC that runs on reserved row credits alone, because other VCs hold the shared row space, is limited to four flits in five cycles. This comes from counting the loop and is not measured. A reserved share of five for row pools would remove it, but it needs a new size in ``rvr_sizes.vh`` and a change to the input's row credits.
   * - dropped picks and the pool arbiter
     - The pool arbiter counts a queue as served when its pick is registered. A pick that then fails the second check is dropped and its queue's age starts again, so a header that keeps losing its lane race to other pools has no bound from the arbiter (see the tile head row above).
   * - event queue depth
     - The input's event queues saturate at 255 pending events per code. A sender that breaks the credit protocol on every flit can reach that limit. An assertion flags it.
   * - Valiant entry under back-to-back headers
     - The prefetch entry is refilled only in cycles in which no lookup reads the active bank, so a long run of back-to-back headers sends every non-minimal packet of the run through one intermediate group.
   * - hint broadcast width
     - Every route unit takes every input's 32-bit hint vector and every output's 8-bit occupancy, 2,560 bits at radix 64. Its effect on layout has not been looked at.
   * - hint sample point
     - Valiant candidates read the hint vectors in the first route cycle and minimal candidates in the second, so one decision can see hints one cycle apart.
