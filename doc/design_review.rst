Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each finding below is a concrete case that
breaks the plan, the fix that is now in the specification, and the test or
run that covers it. A second round of cases against the revised plan follows
in the same form. "Not built" means the unit that the case concerns is later
work. Its rule is in the specification and the case is in the test plan.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A packet that arrived over a local hop has a group-table entry with one global and three local ports. The hash picks a local port, the second local hop breaks escalation, and the whole flow is contained.
     - high
     - Candidates are filtered by usability and escalation before any choice. Containment only when none is left.
     - TBD
   * - R2
     - With two buffer banks and 400 flits held, every write avoids the read bank, so the other bank fills and later writes collide with reads for about 100 cycles.
     - medium
     - Four banks. A write goes to the emptiest bank not being read, and into the read bank only when the other three are full.
     - TBD
   * - R3
     - Going non-minimal when 2 Cmin > Cval + bias sends all traffic Valiant once occupancy passes the bias, which halves global throughput.
     - high
     - Non-minimal when Cmin > 2 Cval + bias.
     - not built (adaptive selection)
   * - R4
     - With one reserved and four shared pool flits, blocked packets fill the shared space and a packet that holds an output VC moves one flit per credit loop.
     - medium
     - 64-flit pools with 4 flits reserved per VC, enough for the credit loop.
     - TBD
   * - R5
     - With 108 flits reserved, one VC can keep 413 flits in flight, 0.92 us against a 1.14 us round trip on 100 m.
     - medium
     - None within a 512-flit buffer and one packet reserved per VC. The reserved set is programmable per port and the specification states the single-VC reach.
     - TBD
   * - R6
     - After a short router reset the upstream keeps its old credits while the input advertises a full buffer, and the outputs restart at zero credits that are never re-advertised.
     - high
     - A link-enable output per port, low in reset, so both ends see the link go down. Credits are advertised only on a rising link_up.
     - TBD
   * - R7
     - A router that commits before its neighbour has closed the new bank sends it packets of an epoch it cannot route, and they are dropped as stale.
     - high
     - Banks are active, standby or open, and a fabric closes the new bank everywhere before any commit. A header naming an open bank is routed with the active bank and re-stamped.
     - TBD
   * - R8
     - A framing error or credit overflow after cut-through leaves a packet without a tail. The output VC and tile lane stay held and the dropped flits never return their credits.
     - high
     - Whole-length allocation at the header. A header that does not fit drops its whole packet. A cut packet is finished with fillers and a stomped tail, and every stray flit's credit is returned.
     - TBD
   * - R9
     - A class 0 level moves from VC 0 to VC 4 once VC 0 is idle here, and a later packet overtakes an earlier one at the next router.
     - high
     - The credit channel carries a VC-empty vector and the remap waits for it. See S2 for the revised rule.
     - not built (reconfiguration)
   * - R10
     - After a 10-cycle link flap, 96 filler writes and new arrivals need the single write port at once.
     - high
     - Fillers are made on the read side and need neither the write port nor new space.
     - TBD
   * - R11
     - Column arbitration over 96 wait counters plus the VC grant in front of it needs about 3 ns against 2.22 ns.
     - high
     - VC allocation is its own stage, a VC is re-armed when its tail is picked, arbiters use 2-bit age classes, and a lone request takes a fast path. The budget is 11 cycles.
     - TBD
   * - R12
     - With one list per input VC, a packet whose row pool is full blocks every packet behind it, and uniform throughput is about 77%.
     - high
     - Lists per VC and target column at the input (class 0 excepted, see S1).
     - TBD
   * - R13
     - Pools in flops are about a million flop bits at radix 16.
     - high
     - Pools are 1R1W register files behind the RAM wrapper, and layout runs unit by unit.
     - TBD
   * - R14
     - A group-table entry is 44 bits, wider than the 39-bit macro, and the storage figure was understated.
     - medium
     - Each bank is its own RAM, the entry layout is fixed in the specification and the wrapper maps it onto macros. About 5.5 Mbit at radix 64.
     - TBD

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Class 0 packets A and C of one VC and destination. A waits in one column list when its output goes down. C is routed with the new mask into another column list. A is re-routed and appended behind C, so either the fence hangs both or C leaves first.
     - high
     - Class 0 packets of one input VC stay in one ordered list whatever their column. A head whose output went down is routed again in its place and takes the new version, so A still leaves first.
     - TBD
   * - S2
     - A class 0 remap on a 100 m link waits for the credits of the old VC, which need about 513 cycles, so it always exceeds the 256-cycle quiesce bound under load.
     - high
     - Not built (reconfiguration). Rule under study in the ordering model.
     - TBD
   * - S3
     - A VC map that puts two levels of one class on one physical VC lets level-0 packets wait on level-1 space and back again, which closes a cycle across two groups.
     - high
     - The control plane refuses a map that gives one VC two levels. The related rule that every mapped VC needs reserved space at the peer is not yet checked.
     - TBD
   * - S4
     - A router's epoch-empty status can be clear while packets of that epoch are still on a cable or in a neighbour, so reopening the bank drops them.
     - high
     - Not built (reconfiguration status).
     - TBD
   * - S5
     - After a commit the Valiant prefetch register can still hold an entry from the old bank, so one decision mixes two banks and the packet is dropped downstream.
     - high
     - Not built (adaptive selection).
     - TBD
