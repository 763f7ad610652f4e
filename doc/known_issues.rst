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
@@UNMET@@

Known failing tests
-------------------

These tests stay in ``make test-top`` and are listed in ``TOP_XFAIL`` in
``dv/top/top.mk``, so they run and print their figures without failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
@@XFAIL@@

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
