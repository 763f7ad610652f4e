Design review
=============

The plan was reviewed before any RTL was written, against the requirements
and the plan alone. Each finding below is a concrete case that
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
     - ``make test-route`` (local hop then global port, every hash value) and ``make test-inport`` (localhop)
   * - R2
     - With two buffer banks and 400 flits held, every write avoids the read bank, so the other bank fills and later writes collide with reads for about 100 cycles.
     - medium
     - Four banks. A write goes to the emptiest bank not being read, and into the read bank only when the other three are full.
     - ``make test-inport`` (bank: no read cycle lost in 210 at 80% fill or more; a small sample)
   * - R3
     - Going non-minimal when 2 Cmin > Cval + bias sends all traffic Valiant once occupancy passes the bias, which halves global throughput.
     - high
     - Non-minimal when Cmin > 2 Cval + bias.
     - ``make test-route`` (adaptive test: costs at, below and above the threshold, biases 0, 1 and 7, random decisions against the model)
   * - R4
     - With one reserved and four shared pool flits, blocked packets fill the shared space and a packet that holds an output VC moves one flit per credit loop.
     - medium
     - 64-flit pools with 4 flits reserved per VC, enough for the credit loop.
     - ``make test-switch`` (one VC at 1.000 flit per cycle while blocked VCs hold the shared space; column fill)
   * - R5
     - With 108 flits reserved, one VC can keep 413 flits in flight, 0.92 us against a 1.14 us round trip on 100 m.
     - medium
     - None within a 512-flit buffer and one packet reserved per VC. The reserved set is programmable per port and the specification states the single-VC reach.
     - stated in the specification; ``make single-vc`` (RADIX 4 with 512-flit buffers) and ``single_vc`` in ``make test-top`` measure it
   * - R6
     - After a short router reset the upstream keeps its old credits while the input advertises a full buffer, and the outputs restart at zero credits that are never re-advertised.
     - high
     - A link-enable output per port, low in reset, so both ends see the link go down. Credits are advertised only on a rising link_up.
     - ``make test-top`` (reset in mid-traffic with the links otherwise up, access in the first cycle after release)
   * - R7
     - A router that commits before its neighbour has closed the new bank sends it packets of an epoch it cannot route, and they are dropped as stale.
     - high
     - Banks are active, standby or open, and a fabric closes the new bank everywhere before any commit. A header naming an open bank is routed with the active bank and re-stamped.
     - ``make test-route`` (restamp, open and commit between back-to-back headers); no top-level neighbour test yet
   * - R8
     - A framing error or credit overflow after cut-through leaves a packet without a tail. The output VC and tile lane stay held and the dropped flits never return their credits.
     - high
     - Whole-length allocation at the header. A header that does not fit drops its whole packet. A cut packet is finished with fillers and a stomped tail, and every stray flit's credit is returned.
     - ``make test-inport`` (early header on a cut-through VC) and ``make test-top`` (errors)
   * - R9
     - A class 0 level moves from VC 0 to VC 4 once VC 0 is idle here, and a later packet overtakes an earlier one at the next router.
     - high
     - The credit channel carries a VC-empty vector and the remap waits for it. See S2 for the revised rule.
     - ``make test-top`` (remap_buffered and remap_drain, RADIX 4 and 16) for the output side; the next router's side is not built (see S2)
   * - R10
     - After a 10-cycle link flap, 96 filler writes and new arrivals need the single write port at once.
     - high
     - Fillers are made on the read side and need neither the write port nor new space.
     - ``make test-inport`` (10-cycle flap with a partial packet on every VC)
   * - R11
     - Column arbitration over 96 wait counters plus the VC grant in front of it needs about 3 ns against 2.22 ns.
     - high
     - VC allocation is its own stage, a VC is re-armed when its tail is picked, arbiters use 2-bit age classes, and a lone request takes a fast path. The budget was 11 cycles, and the row allocator's split (Tile allocator review) made it 12.
     - ``make latency`` (12 cycles); ``make synth-rvr_tile`` (+70 ps)
   * - R12
     - With one list per input VC, a packet whose row pool is full blocks every packet behind it, and uniform throughput is about 77%.
     - high
     - Lists per VC and target column at the input (class 0 excepted, see S1).
     - ``make test-top`` (radix-16 throughput, 96.6%); ``make throughput`` at radix 64 not run
   * - R13
     - Pools in flops are about a million flop bits at radix 16.
     - high
     - Pools are 1R1W register files behind the RAM wrapper, and layout runs unit by unit.
     - ``make elab`` (no array over 4,096 bits outside the wrappers), ``doc/macros.rst``; ``make synth`` not run
   * - R14
     - A group-table entry is 44 bits, wider than the 39-bit macro, and the storage figure was understated.
     - medium
     - Each bank is its own RAM, the entry layout is fixed in the specification and the wrapper maps it onto macros. About 5.5 Mbit at radix 64.
     - ``doc/macros.rst`` (macro list from an elaboration); ``make synth`` not run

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
     - ``make test-inport`` (reroute, two seeds) and ``make model`` (ordering model)
   * - S2
     - A class 0 remap on a 100 m link waits for the credits of the old VC, which need about 513 cycles, so it always exceeds the 256-cycle quiesce bound under load.
     - high
     - The remap uses a header fence on every class 0 packet of the level until the old VC has drained, and the next router holds a fenced packet against a snapshot of the old VC's class 0 departures. No round trip is waited for. Both sides are built.
     - ``make model`` (remap configurations of the ordering model) and ``make test-top`` (remap_drain, remap_buffered), and ``fence_input`` (RADIX 4 and 16) for the next router's side
   * - S3
     - A VC map that puts two levels of one class on one physical VC lets level-0 packets wait on level-1 space and back again, which closes a cycle across two groups.
     - high
     - The control plane refuses a map that gives one VC two levels. A remap is refused with status ``PEER`` when the resulting map uses a VC for which the next router has advertised no reserved space since link up.
     - ``make test-ctrl`` (map legality refusals), ``make test-reconf`` (``PEER``), ``make test-top`` (peer_rsv)
   * - S4
     - A router's epoch-empty status can be clear while packets of that epoch are still on a cable or in a neighbour, so reopening the bank drops them.
     - high
     - A sticky per-router flag per epoch, cleared by software after the fabric-wide commit, and a wait longer than the longest link delay and residence time before the bank is reopened. The reconfiguration review (C9) found that the residence time has no bound, which is listed.
     - ``make test-top`` (epoch_seen, RADIX 4 and 16)
   * - S5
     - After a commit the Valiant prefetch register can still hold an entry from the old bank, so one decision mixes two banks and the packet is dropped downstream.
     - high
     - The prefetched entry keeps its bank and is cleared at every commit, and only a packet routed with that bank uses it.
     - ``make test-route`` (adaptive test: headers in the commit cycle and the next go minimal, a later one takes the new bank's entry); ``a_pf_bank_current`` and ``a_val_same_bank`` in ``rvr_route_valiant_chk``; no top-level test yet

Reconfiguration review
----------------------

The reconfiguration controller's plan (VC remap with header fence, quiesce
bound and abort, class modes, port roles, epoch-seen flags) was reviewed
against the requirements and the microarchitecture alone. The first remap
RTL had been written before the findings arrived and was changed for C1, C2,
C4 and C11. The cases were worked by hand from the documents. A case is
covered only where a test is named. C3, C5 and C13 belong to the input port.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - Level L moves from VC a to b and then from b to c before a has drained. Packets on c carry fence VC b only and can pass an old packet that the next router holds on a.
     - high
     - While a fence of L is set, L may only move back onto its fence VC. Other moves are refused with status ``FENCE``.
     - ``make test-reconf`` (fence rules) and ``make test-top`` (remap_chain, RADIX 4 and 16)
   * - C2
     - Another level is mapped onto VC a while L's fence on a is pending. Its class 0 departures count toward L's snapshot, and the next router's VC a holds two levels.
     - high
     - A pending fence VC keeps its level. A remap of another level onto it is refused with ``FENCE``.
     - ``make test-reconf`` (fence rules) and ``make test-top`` (remap_reuse, RADIX 4 and 16)
   * - C3
     - A counted class 0 packet of VC a is dropped at the next router's input and sends no departure notice, so the fenced packet waits for ever. Several notices in one cycle can step over an equality target.
     - high
     - The target is the count of class 0 headers accepted on VC a. Input drops count as gone. The compare is a signed difference modulo 2^11.
     - ``make test-inport`` (remap_fence: D5 and the dropped-packet variant), with the input port's fence
   * - C4
     - The bound expires after the swap, and the restore puts the level back on a without a fence while fenced packets wait downstream.
     - high
     - An abort is possible only before the swap. The remap is done at the swap, and the fence drain runs on after it, unbounded and stalling nothing.
     - ``make test-reconf`` (walk, abort) and ``make test-top`` (remap_drain, RADIX 4 and 16)
   * - C5
     - A class 0 packet that waits 256 version steps in its list before launch looks new at launch, so a newer packet with the same tag passes it.
     - high
     - Per-VC segment tags in place of the version compare (12 bits), with a sticky bit that closes the fence once the segment has moved 2,048 past the tag in flight.
     - ``make test-inport`` (version_wrap) and ``make test-top`` (version_wrap, RADIX 4 and 16)
   * - C6
     - A role change of a usable port does not step the route version, so a newer class 0 packet routed under the new role passes an older one. Packets routed before the change carry a routing word for the old hop type.
     - high
     - The version steps on a role change of a port usable before and after, and the route lookups see the role registered with the version. The routing-word part has no hardware fix. The specification gives a three-step procedure (disable, wait for idle, write the role) and the known issues list it.
     - ``make test-top`` (role_change_c0, RADIX 4 and 16) for the version step; the routing-word part is not covered
   * - C7
     - The output does not know the next router's shared pool size, and the largest count seen since link up reports a drained VC while a shared packet of a is still on the cable.
     - medium
     - The size comes from ``PORT_DS_POOL``. A wrong size keeps the fence set and never ends it early.
     - ``make test-top`` (remap_drain, RADIX 4 and 16)
   * - C8
     - A ``PORT_VC_MAP`` write with link enable clear, or a reset of this router, changes a class 0 map with no fence while the next router holds old packets.
     - medium
     - The fence state survives link drops. A register write that moves a class 0 entry is refused while the last VC-empty bit of the old VC is 0 or a fence is set. The reset case is stated in the specification and not fixed.
     - ``make test-ctrl`` (class 0 entry refused while its VC is not empty) and ``make test-top`` (map_write_link_down, RADIX 4 and 16)
   * - C9
     - A packet of the old epoch held in a neighbour for longer than the software wait is not seen by any epoch-seen flag.
     - medium
     - None yet. The fix (a flag held while a packet of the epoch is present, which needs the epoch in the departure notices and a count per input) is in the known issues.
     - ``make test-top`` (epoch_late, RADIX 4 and 16) shows the flag missing a held header and how that header is then routed
   * - C10
     - A VC whose reserved space was full at link up gets no advertisement, so a legal remap is refused. A peer that drops a VC from its reserved set at a link up makes an accepted map illegal without an error.
     - medium
     - The first is accepted as conservative (software retries). For the second, the peer check covers every VC of the resulting map and ``PORT_RCF`` bit 28 shows the mismatch; no interrupt, see the known issues.
     - ``make test-reconf`` (``PEER``) and ``make test-top`` (peer_rsv, RADIX 4 and 16, both parts, the second showing that nothing is reported)
   * - C11
     - A walk aborts at port k after earlier ports swapped, and undoing them is itself a remap that can time out.
     - medium
     - No rollback. ``RCF_DONE`` lists the ports that swapped and the status names the port that stopped the walk.
     - ``make test-reconf`` (abort) and ``make test-top`` (remap_abort, RADIX 4 and 16)
   * - C12
     - Stopping grants for up to 256 cycles breaks the 256-cycle input stall limit by itself.
     - medium
     - No change. The hold refuses only grants that the old VC, owned by the level's packet in progress, refuses anyway, plus two or three cycles. The reasoning is in the microarchitecture.
     - ``make formal`` (hold at most 256 cycles, radix 4); ``make test-top`` (reconfig) stall figure
   * - C13
     - 100 re-routes at 0.8 load with one-flit packets need more lookup slots and SRAM reads than are free.
     - medium
     - The re-route engine is pipelined. It takes one head whose output became unusable in every cycle in which the lookup is free, and several re-routes are in flight.
     - ``make test-inport`` (reroute_rate: 48 re-routes in 99 cycles) and ``make test-top`` (reroute_rate), which passes at RADIX 4 (longest stall 32 cycles) and fails at RADIX 16 (300 cycles, known issue)
   * - C14
     - The interface let the link reorder VCs, so a fenced packet can arrive before an older packet on the fence VC.
     - medium
     - Link channels now require delivery in the order sent across VCs.
     - link model check not written
   * - C15
     - A re-route after a class-mode change gives a packet a second decision under another mode, and ``EVT_NONMIN`` can count a packet that leaves minimal.
     - low
     - One mode per route decision is specified. The counting belongs to adaptive selection.
     - ``make test-top`` (mode_reroute, RADIX 4 and 16), a known failure whose end-of-test count expectation disagrees with the interface (known issues)
   * - C16
     - ``QUIESCE_BOUND`` holds 257 to 511.
     - low
     - Kept as a 9-bit field for software. Values above 256 act as 256, and values below 3 as 3 (the hold stays up for the cycle after the swap).
     - ``make test-reconf`` (bounds 300 and 0)

Tile allocator review
---------------------

The row allocator missed 450 MHz by 607 ps, and a two-cycle split was
planned in ``doc/timing.rst``: a registered queue pick whose register-file
read is issued at once, with the column arbitration, a recheck and the pop
one cycle later. The plan was reviewed against the requirements, the
microarchitecture and the allocator RTL before the split was written. The
cases were worked by hand. The split that was built reads the register file
at the pop rather than at the pick and keeps the launch register, which
answers A1 and A2 by construction and costs the zero-load latency one cycle
(A10).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - A pick that loses its column keeps waiting while the read of the next flit of its queue has already been issued, so the waiting flit leaves with the next flit's data.
     - high
     - The register file is read at the pop, after the column is won. Nothing is read for a pick that has not won.
     - ``make test-switch`` (flit compare in every case)
   * - A2
     - The empty-pool bypass keyed on the pop never fires, and a slot read in the cycle it is written returns the old word, so every header at zero load is corrupted.
     - high
     - Every flit is stored before its pick can pop, so the bypass is not needed on this path.
     - ``make test-switch`` (zero_load) and the head assertion of ``rvr_tile_chk``
   * - A3
     - The recheck keeps the first cycle's choice of reserved or shared column credit. Another pool takes the last reserved credit in between and the reserved counter wraps from 0.
     - high
     - The second cycle chooses the column pool again from the current counters.
     - reserved-credit assertion of ``rvr_tile_chk``, ``make formal-switch``
   * - A4
     - A recheck after the column arbiter, or one without the lane check, gives a header a lane that another pool took one cycle earlier, and two packets interleave on one output VC.
     - high
     - The second check gates the column request ahead of the arbiter and includes the lane.
     - lane assertion of ``rvr_tile_chk``, ``make formal-switch``
   * - A5
     - A pick that fails the recheck and is held freezes its pool, for example a stream at its last column credit, and higher-level VCs wait on a lower-level credit.
     - high
     - A pick that fails the second check is dropped, never held.
     - ``make test-switch`` (hot_column, random)
   * - A6
     - Two pools hold picks on each other's lanes and lock once a pool may pick another queue while its own pick waits.
     - medium
     - As A5: a failing pick is dropped, so no pool holds a lane it has not won.
     - ``make test-switch`` (random)
   * - A7
     - A following-flit chain that runs past a tail starves the pool's other queues, and an unchanged arbiter ages the queue picked now rather than the one that won.
     - medium
     - The pool arbiter sees every queue in every cycle, the waiting queue through its second entry, and a queue counts as served when its pick is loaded. A dropped pick has no age bound of its own (known issues).
     - ``make test-switch`` (random); bound not proved
   * - A8
     - One queue of back-to-back packets runs at L/(L+1), and 0.5 for one-flit packets.
     - medium
     - A waiting tail frees its lane for the next header of the same pick's lane.
     - ``make test-switch`` (stream, 1.000 flits per cycle)
   * - A9
     - The row credit loop grows from 4 to 5 cycles against ``POOL_RSV`` = 4, so a VC that runs on reserved row credits alone gets 0.8 of a flit per cycle.
     - low
     - Not fixed. The fix is a larger reserved row pool in ``rvr_sizes.vh`` and the matching input row credits (known issues).
     - not covered
   * - A10
     - The zero-load latency stays at 11 only if the launch register goes, and a separate recheck cycle makes it 13.
     - low
     - The launch register stays and the recheck shares the arbitration cycle, so the latency is 12, the limit.
     - ``make latency`` (12 cycles)
