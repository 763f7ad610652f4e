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
     - stated in the specification; ``make single-vc`` (RADIX 4 with 512-flit buffers) and ``single_vc`` in ``make test-top`` measure it, and ``make single-vc-rsv1`` measures it with only the streaming VC reserved at the next router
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
     - The version steps on a role change of a port usable before and after, and the route lookups see the role registered with the version. A role write to a usable port is now a hardware operation of the reconfiguration controller: the port leaves the candidate sets at once, packets already routed to it leave under their routing word, and the new role is put in force once the port's route count is zero (see the presence review below).
     - ``make test-top`` (role_change_c0, RADIX 4 and 16) for the version step; ``make test-reconf`` (role_change, reconf_count) and ``make test-top`` (role_change_load) for the operation
   * - C7
     - The output does not know the next router's shared pool size, and the largest count seen since link up reports a drained VC while a shared packet of a is still on the cable.
     - medium
     - The size comes from ``PORT_DS_POOL``. A wrong size keeps the fence set and never ends it early.
     - ``make test-top`` (remap_drain, RADIX 4 and 16)
   * - C8
     - A ``PORT_VC_MAP`` write with link enable clear, or a reset of this router, changes a class 0 map with no fence while the next router holds old packets.
     - medium
     - The fence state survives link drops. A register write that moves a class 0 entry is refused while the last VC-empty bit of the old VC is 0 or a fence is set. For a reset of this router or any new link session, the next router's input holds class 0 packets of the new session until every class 0 packet of the older sessions has gone (session fence).
     - ``make test-ctrl`` (class 0 entry refused while its VC is not empty), ``make test-top`` (map_write_link_down, RADIX 4 and 16), ``make test-inport`` (session) and ``make test-top`` (c0_session)
   * - C9
     - A packet of the old epoch held in a neighbour for longer than the software wait is not seen by any epoch-seen flag.
     - medium
     - ``EPOCH_PRESENT`` reads 1 for a bank while any packet routed with it is in this router, from the per-output route counts, beside the sticky seen flags. Bank reuse reads both on every router in two passes (presence review P5).
     - ``make test-top`` (epoch_late, RADIX 4 and 16), ``make test-reconf`` (reconf_count) and ``make test-top`` (epoch_present)
   * - C10
     - A VC whose reserved space was full at link up gets no advertisement, so a legal remap is refused. A peer that drops a VC from its reserved set at a link up makes an accepted map illegal without an error.
     - medium
     - The first is accepted as conservative (software retries). For the second, the peer check covers every VC of the resulting map, ``PORT_RCF`` bit 28 shows the mismatch and raises ``IRQ_STATUS`` bit 8, bit 29 flags a peer that reserves no VC, and a ``PORT_VC_MAP`` write onto a VC outside the reserved set of ``PORT_DS_POOL`` is refused with SLVERR.
     - ``make test-reconf`` (``PEER``, peer bits), ``make test-ctrl`` (map check) and ``make test-top`` (peer_rsv, peer_check)
   * - C11
     - A walk aborts at port k after earlier ports swapped, and undoing them is itself a remap that can time out.
     - medium
     - No rollback. ``RCF_DONE`` lists the ports that swapped and the status names the port that stopped the walk.
     - ``make test-reconf`` (abort) and ``make test-top`` (remap_abort, RADIX 4 and 16)
   * - C12
     - Stopping grants for up to 256 cycles breaks the 256-cycle input stall limit by itself.
     - medium
     - No change. The hold refuses only grants that the old VC, owned by the level's packet in progress, refuses anyway, plus three or four cycles. The reasoning is in the microarchitecture.
     - ``make formal`` (hold at most 256 cycles, radix 4); ``make test-top`` (reconfig) stall figure
   * - C13
     - 100 re-routes at 0.8 load with one-flit packets need more lookup slots and SRAM reads than are free.
     - medium
     - The re-route engine is pipelined. It takes one head whose output became unusable in every cycle in which the lookup is free, and several re-routes are in flight.
     - ``make test-inport`` (reroute_rate: 48 re-routes in 99 cycles) and ``make test-top`` (reroute_rate). The 300-cycle stall at RADIX 16 came from the test's background load, which offered the re-route target Y about 1.27 of its line rate. The background now leaves Y out (see the known issues for the RADIX 16 figure)
   * - C14
     - The interface let the link reorder VCs, so a fenced packet can arrive before an older packet on the fence VC.
     - medium
     - Link channels now require delivery in the order sent across VCs.
     - ``rvr_link_order_chk``, bound to every link model in ``make test-top`` and ``make test-top-loop``
   * - C15
     - A re-route after a class-mode change gives a packet a second decision under another mode, and ``EVT_NONMIN`` can count a packet that leaves minimal.
     - low
     - One mode per route decision is specified. The counting belongs to adaptive selection.
     - ``make test-top`` (mode_reroute, RADIX 4 and 16). Its count expectation now follows the interface (the source decision is counted)
   * - C16
     - ``QUIESCE_BOUND`` holds 257 to 511.
     - low
     - Kept as a 9-bit field for software. Values above 256 act as 256, and values below 4 as 4 (the output registers the hold, so the queue is seen idle in the third held cycle at the earliest, and the hold stays up for the cycle after the swap).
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
     - The row pools reserve five flits per VC (``ROW_POOL_RSV``), which covers the five-cycle loop. The shared row space goes from 16 to 4 flits, and no register width changes.
     - ``make test-switch`` (stream, with the input's row credit timing: 0.800 before the change, 1.000 after)
   * - A10
     - The zero-load latency stays at 11 only if the launch register goes, and a separate recheck cycle makes it 13.
     - low
     - The launch register stays and the recheck shares the arbitration cycle, so the latency is 12, the limit.
     - ``make latency`` (12 cycles)

Presence and lane-turn review
-----------------------------

The hardware role change, the presence flags, the class 0 session fence, the
peer checks and the lane turns of the row allocator were reviewed against the
requirements and their documents before their RTL was written. Each case was
worked by hand. P8 was declined: ``PORT_DS_POOL`` describes the peer as it is,
so software writes the map first, and bit 28 with interrupt bit 8 reports a
mismatch. The lane-turn row L1 is the fault that the stall trace found and that
the turns fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A marked class 0 packet waits behind a blocked head while the input's gone count runs 8,192 past its session target, so its compare at the head comes out negative and it and every class 0 packet behind it on its VC are held for ever.
     - high
     - Packets carry a 3-bit session number. A queue of four pending sessions is checked against the live gone count every cycle, and a packet is free once its session has opened.
     - ``make test-inport`` (session) and the assertions of ``rvr_inport_session_chk``. The 8,192-departure case cannot arise by construction and is not run
   * - P2
     - The drain waited for every packet of the old colour in the router, so one output blocked by its credits made every role change time out, and packets whose only route was the changing port were dropped for the whole time-out.
     - medium
     - Per-output route counts (added at the route result, moved by a re-route, subtracted at an input discard and at the output's header pick). The drain waits for the changing port's count only.
     - ``make test-reconf`` (reconf_count against a random model, role_change) and the route-notice monitor of ``make test-inport``
   * - P3
     - The interface and the architecture named different drain sets, so a model built from the interface predicted ``DONE`` where the hardware gave ``ABORT``.
     - low
     - Both documents state the drain set of P2's fix.
     - ``make test-reconf`` (role_change)
   * - P4
     - The colour and epoch of a departure notice had no source for a packet dropped whole at a link-down output, and a per-VC copy could be overwritten by a back-to-back grant, leaving ``EPOCH_PRESENT`` stuck.
     - medium
     - The output reports its own header picks, link-down drops included, with the packet's port and epoch.
     - ``make test-reconf`` (reconf_count model). Link-down picks are not checked in a unit test
   * - P5
     - Software reading the epoch flags one router at a time can miss a packet of the old epoch moving from an unread router to one already read, and reopen the bank under it.
     - medium
     - Bank reuse reads ``EPOCH_SEEN`` and ``EPOCH_PRESENT`` on every router in two passes, the second more than the longest link delay plus 16 cycles after the first.
     - software rule in the interface. ``bank_reuse`` in ``make test-top`` runs it under traffic with modelled neighbour routers and ``bank_reuse_early`` breaks it
   * - P6
     - Three meetings had no stated outcome: the drain ending in the cycle of the time-out, a role write in the commit cycle, and ``ROLE_STATUS`` while a change is pending.
     - low
     - Outcomes are stated in Requests that meet: the commit wins over the time-out, a role write in the end cycle or the commit cycle after it is refused and leaves the outcome in ``ROLE_STATUS`` (interface, End of a role change), and the write loads port and role with busy set.
     - ``make test-reconf`` (commit against time-out, status at the write, refusals in the end and commit cycles). ``role_commit`` in ``make test-top`` sweeps a role write over the end of a change
   * - P7
     - ``PORT_RCF`` bit 29 set when a peer sent its shared advertisement before its reserved ones, raising interrupt bit 8 at every link up with no fault.
     - low
     - Bits 28 and 29 both read 0 until 18 cycles after the first credit message of the session, of either pool (interface, Peer checks), and the interface says that a reserved VC full at link up can also raise bit 8.
     - ``make test-reconf`` (peer bits, exact first cycle of each bit); ``peer_reset`` and ``peer_check`` in ``make test-top`` (no bit 8 at a bring-up with every VC reserved)
   * - P8
     - A ``PORT_DS_POOL`` write is not checked against the current map and can leave the map on a VC the next router does not reserve.
     - low
     - Declined, see above.
     - ``make test-ctrl`` (map check against ``PORT_DS_POOL``)
   * - S1
     - The starvation bound was stated over turns and reserved switch space, which a testbench cannot see, and it was unclear whether a header's cycles on a free lane without a turn count.
     - low
     - The interface states which cycles count, including those on a free lane without a turn, and names the checker that counts them.
     - ``a_head_bound`` of ``rvr_tile_chk`` in ``make test-switch`` and the top-level testbench, ``make formal-switch``
   * - L1
     - An input streaming back-to-back packets on one lane hands the lane to its own next header one cycle before another input can see it free, so another input's header waits through the whole stream (1,760 flits in the unit case).
     - high
     - Lane turns: when a tail leaves a lane, the lane goes to the next waiting queue in circular order, and only that queue's header may take it.
     - ``make test-switch`` (lane_share), ``make formal-switch`` (row-pool head bound proved at TILE_DIM 2)


Review of the tile cut and the column credit loop
-------------------------------------------------

The column copies of each pick, the row pools' registered pop and a column
reserve of five flits (``doc/architecture.rst``, Tile and Credit loops) were
reviewed against the requirements and the project's documents before their
RTL was written, with the cases worked by hand. The reviewer showed the two
faults below and asked for five points to be stated. The fix of T1 is not the
one that was reviewed, because both ways out that the review named lie outside
the tile (the output port's credit register) or cost a 128-flit column pool.
The tests and proofs named below were run on the RTL built after the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - The column loop was counted with the output popping a flit in the cycle it arrives, through a bypass that its column pools do not have. The output pops one cycle after the write and returns the credit two cycles after the pop, so the loop is six cycles, and with a reserve of five a queue on reserved column credits sends 5 flits in 7 cycles. The switch test returned column credits one cycle early and could not show it.
     - medium
     - Both checks count a reserved column credit in the cycle it arrives on ``out_ccrd_*_q``, which makes the loop five cycles, and the column pools reserve five flits per queue. The switch test returns column credits at the output's timing for a body flit (three cycles after the flit is on the column channel). The fix does not cover a header that the output does not grant on its arrival, whose loop is six cycles (``doc/known_issues.rst``, column credit loop of a header).
     - ``make test-switch`` and ``make test-switch-r16``, case ``column_stream`` (0.572 flits per cycle at radix 4 on the RTL before the change with the corrected credit timing, 1.000 after at radix 4 and 16), ``a_rsv_not_negative``, ``make formal-tile``
   * - T2
     - The interface (Switch starvation bound) counts cycles with 4 reserved flits per switch row, as do the parameter table and a known issue. A model written from the interface disagrees with the design on every cycle in which a lane holds exactly its fifth reserved credit.
     - low
     - The interface and the parameter table say 5 flits, and the known issue is closed.
     - Document only
   * - T3
     - The copies are loaded with the pick and cleared when it pops or is dropped. If the clear wins when a pick pops and the next one loads in the same cycle, every stream runs at half rate.
     - none shown
     - The load wins, as for the pick itself, and the architecture says so. ``a_pick_copies`` checks that every copy names its pick's column and lane.
     - ``make test-switch`` (``stream`` and ``column_stream`` at 1.000), ``a_pick_copies``, the same invariant in ``make formal-tile``
   * - T4
     - A copy or a registered pop left set at reset would spend a column credit or pop an empty queue in the first cycle.
     - none shown
     - Every new register has the active-low reset.
     - ``make test-switch`` (``reset_mid_traffic``, a flit in the first cycle after reset)
   * - T5
     - The count update of a queue when a registered pop and a write meet, and which count the empty, one and two entry tests read, were not stated.
     - none shown
     - The count takes its write and the pop of the cycle before, and the tests read the count less that pop. The stored head and second flags are registers of their own, updated from the pop and write of the cycle.
     - ``make formal-pool-prove_pop`` and ``formal-pool-cover_pop``, ``rvr_pool_chk`` in every switch test
   * - T6
     - The remaining second-check path had no estimate against the period.
     - none shown
     - Counted in ``doc/timing.rst`` (Failing paths) and measured: -146 ps, then -112 ps after a second attempt, both on a path from the arriving credit, so the tile still misses.
     - ``make synth-rvr_tile``, ``make synth-rvr_tile_alloc``
   * - T7
     - The column pools' shared space drops from 16 to 4 flits, and the throughput target was not run again for it.
     - none shown
     - Measured: 95.51% at radix 4 and 96.27% at radix 16 (96.38% before). The radix-64 figure needs the radix-64 top level, which was not built. A stalled class 0 flow now fills the router with one packet fewer, and ``version_wrap`` fails on that (known issues).
     - ``make test-top`` (``r4-throughput``), ``make throughput-r16``

Output VC allocation review
---------------------------

The output port missed 450 MHz at radix 64 on a whole VC allocation in the
header's arrival cycle, and the allocation was split into a grant cycle that
reads registered credit fit flags and an update cycle that takes the credits
(``doc/architecture.rst``, VC allocation). The first version of that design
was reviewed against the requirements, the specification, the
microarchitecture and the earlier allocator RTL, with the cases worked by
hand. O1 and O2 were already addressed by the revised design posted a few
minutes after the first, which the review did not see: the owner's follow-on
and other queues' handoffs share one arbiter, and the arbiters read a
registered copy of the map with a live path for the first cycle after a
hold. O4 was found while the unit tests were written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - O1
     - Two tile rows feed one VC. Row 0 streams 9-flit packets, and the follow-on, decided outside any arbiter and only when the arbiter is idle, grants the VC back to row 0 at every tail, so row 1's header never has a request and waits as long as the stream lasts.
     - high
     - The follow-on of the owner and the headers of other queues that wait for the same VC are requests of one age-class handoff arbiter, granted in the cycle the tail is picked.
     - ``make test-outport`` (followfair: the other row's header waits 8 cycles at radix 4)
   * - O2
     - A queue asked only when its map entry was unchanged from the cycle before, so the level stayed blocked in the first cycle after the controller's hold dropped, one cycle beyond ``QUIESCE_BOUND``.
     - low
     - No map-change condition on requests. The registered arbiters veto a grant whose map entry differs from their registered copy, and in the cycle a hold falls the released queue's stored headers ask through the arrival path. Both read the allocator's input copies of the map and the hold, which are registered on entry.
     - ``make test-outport`` (holdrise: the waiting header leaves five edges after the hold and map change at the port's inputs, as a zero-load grant in the cycle the input copies change would)
   * - O3
     - A message and a grant in one cycle: the update added the message before the take of that cycle's grant, so 9 held, 5 granted and 3 returned gave an excess and 4 credits against the 7 and no excess that the specification states.
     - low
     - The count keeps the held credits plus the message, and the clamp and excess check come one cycle later, after the take of the grant of the message's cycle. The held credits are exactly those of the earlier counters, and ``CRD_EXCESS`` comes one cycle later. The claim of an improved excess case was withdrawn.
     - ``make test-outport`` (crdmeet, message one cycle before, in and after the grant), ``a_excess_reported`` and ``a_excess_only_then`` of ``rvr_outport_chk``
   * - O4
     - Packets of two tile rows on one VC no longer took turns without a gap, because the first design gave up handoffs to queues other than the owner. The unit test's two-row stream requires 1.000 flits per cycle.
     - medium
     - Restored through the handoff arbiter of O1.
     - ``make test-outport`` (stream: two rows at 1.000)
   * - O5
     - The review could not say whether the grant cycle meets 2,185 ps, because the design gave no delay figure and nothing was synthesized.
     - open
     - The arbiters read only registers, and only the small arrival path starts at the column channel. The synthesis result is in ``doc/timing.rst``.
     - ``make synth-rvr_outport``
   * - O6
     - Whether the class 0 fence mark is taken on a follow-on grant, which no longer passes the arbiter's winner select, was not checked.
     - none found
     - The mark is taken from the granted queue's level for every source.
     - ``make test-outport`` (random and flaps runs with the bound checkers), not a directed test

Class 0 order review
--------------------

The fix of the session queue limit and of the remap fence wrap was reviewed
against the requirements, the interface and the architecture before its RTL
was written. Both cases were worked by hand. The first design held the
credit advertisement of a rise that found four sessions pending, and Q1 is
why the link is now kept down instead. The 64-bit remap fence counts were
checked and no fault was found in them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - Link W to X rises a fifth time while a class 0 packet a, which feeds the four pending sessions, waits at X for credits of a congested global link. X holds its whole advertisement, so W's output toward X has no credit on any VC. Valiant class 2 packets for X's terminal fill W's input from Z, class 2 fills Z's input from Y, class 1 fills Y's input from X, and a never gets its credits. Four waits close a cycle through the held link.
     - high
     - No held advertisement. While four sessions are pending and the link is down, ``rvr_link_en`` of the port is low, so the fifth rise waits for a free entry and the next router drops or re-routes what it holds for the port.
     - ``make test-inport`` (session_full) and ``a_rise_room`` of ``rvr_inport_session_chk``. The five-router loop itself is not run, and the ordering model has no configuration with the hold
   * - Q2
     - P0 of VC 3 is in X's switch. F arrives on VC 7 with fence VC 3 and target 1. The level moves back to VC 3, and P2 arrives there fenced against VC 7 and is dropped at the input for CRC. The drop makes the gone count of VC 3 reach 1, F leaves, and it can pass P0 in the row pool.
     - medium
     - A class 0 drop at the input counts toward the remap fence only once no class 0 packet of its VC is in the switch.
     - ``make test-inport`` (remap_fence, third case)

Review of the revised order and allocation designs
--------------------------------------------------

The designs as revised after the two reviews above (the link enable hold, the
held drops and the 64-bit fence counts at the input, and the allocator with
its handoff arbiter) were reviewed again against the requirements, the
interface, the architecture and the RTL, with the cases worked by hand. The
grant-cycle timing, the pool's pop-while-write case without bypass and the
five-router loop of Q1 were not examined.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - One class 0 packet of VC 3 is held in the switch while 4,096 one-flit class 0 packets of VC 3 are dropped at the input. The 12-bit count of drops waiting for the VC to drain wraps to zero, the gone count of VC 3 stays 4,096 short, and a packet fenced against VC 3 waits until reset.
     - high
     - The count of waiting drops is as wide as the fence counts (64 bits), so it cannot wrap in the life of the part.
     - ``make lint-r4``, ``make test-inport`` (remap_fence) on the wider count. No test drops 4,096 packets behind a held one.
   * - V2
     - The interface kept the link of a port down only at the end whose ``rvr_link_en`` was low. A link layer that followed it could bring the far end up alone, and the far router would then count the port as usable with no credits and wait on it, which brings back the loop of Q1.
     - high
     - The interface states that a link trains only while ``rvr_link_en`` is high at both ends (Link interface).
     - None. The link models of the testbench are single-ended, so the rule is one for the link layer and is not checked in simulation.
   * - V3
     - The owner's follow-on request is raised when its tail is at the head even with no packet behind it. It ages in the handoff arbiter, later wins a handoff it cannot commit, and another row's header for the same VC is granted one cycle late, with one idle cycle on the VC.
     - low
     - Not changed. Requesting the follow-on only with a packet behind the tail puts the pool's second entry on the arbiter's request path, whose timing is not yet measured. Order and the stated bounds hold. Listed in the known issues.
     - None

Drop reason of a switched-off route
-----------------------------------

The radix-64 reconfiguration run counted two packets as ``DROP_NOROUTE``
whose only route was a switched-off port. The case below was traced from the
route unit's RTL, the interface and the test's tables and script, without a
radix-64 run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - The testbench gives each router table entry up to three extra candidates, some of them terminal ports. The script switches off local port 21 (router 5) and puts local port 61 (router 16) through a role change. A packet for such a router whose other candidates are terminal ports has no legal candidate, and escalation never allows a terminal hop toward another router, so its only route was the switched-off port. The route unit counted every valid candidate below ``RADIX`` and gave ``DROP_NOROUTE``, at the first routing and when a waiting packet was routed again, and the run failed its check that every lost packet is counted as ``DROP_DISABLED``.
     - medium
     - Only candidates that escalation allows are counted, a disabled role always counts, and ``DROP_DISABLED`` needs at least one counted candidate on a switched-off port and none on any other port. The Valiant entry of a source decision is not counted (interface, Containment). The route unit sorts the candidates from each candidate's role and three escalation bits registered in the first cycle, beside the choice.
     - ``make test-route`` (switched-off candidates: the case as a first routing and as a re-route, with escalation, down-port, disabled-role and terminal variants; adaptive test: source decisions with a switched-off minimal entry). ``make test-top`` (``drop_disabled``: the same entry at the top level, at the first routing and when waiting packets are routed again). ``make reconfig-r64`` has not been run on the fix

Review of the counted-candidate rule
------------------------------------

The rule of K1 was worked through the interface, the route unit, the input
lists (``lnk_live_q`` at the re-route check) and the link state of the
control plane, case by case. All five findings held, and every fix below is
to the documents only. No test or run was made for them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - K2
     - A router table entry holds local ports 6 and 7, and packet X waits at input 3, routed to port 6. A role change of port 6 from local to global starts. Containment said a waiting packet is routed again when its output is switched off, which now includes a pending role change, so it predicted one ``REROUTE`` and an exit on port 7. The input lists see the live mask, which keeps a pending port, and Role change under traffic says such packets are not routed again: X leaves on port 6 and no ``REROUTE`` is counted. Class 0 order said "became unusable", and ``PORT_STATUS`` bit 1 reads 0 while the change is pending, so it had the same fault.
     - medium
     - Containment and Class 0 order say that a waiting packet is routed again when its output leaves the live set (``enable`` cleared, role made disabled, link down), and that a pending role change routes no packet again. Requests that meet has a row for the role change. The architecture names the live mask at the re-route engine and the class 0 fence.
     - Document only. ``role_change_load`` and ``role_change_c0`` (``make test-top``) run packets that wait toward a port when its role change starts, and ``role_change_load`` checks each exit's routing word against a role its port had, but neither checks that such a packet stays on its port or that ``REROUTE`` does not grow
   * - K3
     - A ``PORT_CFG`` write that clears ``enable`` of port 21 is taken in cycle w. ``PORT_CFG`` changes on the next edge and the masks that the route lookups read one edge later, so a header whose first route cycle is w + 1 is still routed to port 21 or given the old drop code, where the interface said "at once". For an edge of ``rvr_link_up`` no cycle was given. A re-route was judged by "the state at the moment it is routed again", which the pins do not show and nothing bounds, because the engine issues only in cycles in which its input receives no header.
     - medium
     - Requests that meet gives the write's response as the boundary for enable and disabled-role writes (either state before it), and for a link edge the value of ``rvr_link_up`` in the cycle before the first route cycle, read from ``rvr_ctrl_link``. It makes the state of a re-route free within the window from the change that started it to its result, and lists the outcomes a verifier must accept: a forward legal in such a state, ``DROP_DISABLED``, ``DROP_NOROUTE``, ``DROP_LINKDOWN`` at the new output, a further re-route, and one ``REROUTE`` per re-route. The architecture gives the edges.
     - None, document only. ``drop_disabled`` (re-routes after an enable clear, state held until every packet is gone) and ``linkdown_pick`` (a link fall swept over a window of cycles) exercise the behaviour. No test routes a header in the boundary cycles of a ``PORT_CFG`` write
   * - K4
     - Port 6 is local with a change to global pending, router entry [6], and a header with the local flag set. Role change under traffic said that a packet whose only candidate is the port is dropped with ``DROP_DISABLED``. Containment and the RTL judge port 6 under its old local role, which escalation rules out, so nothing is counted and the drop is ``DROP_NOROUTE``.
     - low
     - Role change under traffic and the architecture say that packets whose counted candidates are all switched off are dropped with ``DROP_DISABLED`` while the change lasts.
     - ``make test-route`` (switched-off candidates: a switched-off port that escalation rules out gives ``DROP_NOROUTE``; the route unit sees a pending port only as switched off under its old role). No top-level test sends a packet with the local flag set during a role change
   * - K5
     - The Containment example said the packet with the local flag set is dropped with ``DROP_NOROUTE`` whenever port 21 is switched off or down. When port 21 is switched off by a write of role disabled, the disabled role counts for every packet and the drop is ``DROP_DISABLED``.
     - low
     - The example names enable clear, a pending role change and link down for ``DROP_NOROUTE`` and adds the disabled-role case. Containment states that a role-disabled port counts for every packet, so a stale entry that names a port disabled since reset gives ``DROP_DISABLED``. That is listed as a weakness. Judging a role-disabled port under its previous role (2 bits per port) would remove it and is not made.
     - ``make test-top-r16`` (``contain``: random router entries can hold port ``RADIX`` - 1, disabled since reset, beside local ports, and packets after a local hop are then counted as ``DROP_DISABLED``; the default seed draws no such case, seeds 6 and 7 gave 2 and 1). ``make test-route`` checks a disabled-role candidate with the local flag clear only. The example itself is document only
   * - K6
     - The reconfiguration target of the requirements allows losses "whose only route was a disabled port". During a role change the port leaves the candidate sets, and packets whose counted candidates are all on it are dropped with ``DROP_DISABLED``. The radix-64 reconfiguration script has role changes (steps 13 and 14, port 61), and no document said how those drops stand against the target.
     - low
     - Role change under traffic states the reading: a port under a role change counts as disabled for the target for the whole change. The known issues list that the reconfiguration test counts role-change drops inside the disabled-port allowance and does not report them apart.
     - None, document only. ``make reconfig-r64`` and ``role_change_load`` count these drops together with those of disabled ports

Review of the end of a role change and the peer grace
-----------------------------------------------------

The interface rules for the cycles at the end of a role change and for the
advertisement grace of ``PORT_RCF`` bits 28 and 29 were worked case by case
from the interface and the architecture. In the rows, E is the end cycle of a
role change, w the cycle of a register write, t the cycle of the first credit
message of a link session and f the first cycle with ``rvr_link_up`` low.
Every finding held. For E2, E4, E7 and E8 the RTL of ``rvr_reconf`` and
``rvr_ctrl_ports`` was read, and the documents now state what it does. E11
was declined as an RTL change, because checking the peer again at each port
of a walk would need a refusal path in the middle of a walk.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - A role change of port 5 is aborted in cycle E, and a role write to port 5 is taken in E + 1. Routing and Role change under traffic called a port usable when its link is up, ``enable`` is set and its role is not disabled, while ``PORT_STATUS`` bit 1 ("usable") reads 0 until E + 2 and ``ROUTE_VERSION`` said that a role change leaves the usable set. The write could be read as starting a change or as acting at once.
     - medium
     - Usable is defined once, in Routing. The candidate sets are the usable ports without a pending role change, and ``PORT_STATUS`` bit 1, ``ROUTE_VERSION`` and Class 0 order name them. The live set of Containment is the usable set. Requests that meet says that an accepted role write to the port of the change that has just ended starts a new change.
     - ``role_again`` (``make test-top``): role writes to the port of the change swept over E, refused up to E + 1 and accepted from E + 2 after a change put in force, refused up to E and accepted from E + 1 after an abort, with ``ROUTE_VERSION`` checked after each. ``role_commit`` writes the role of a second port
   * - E2
     - A ``PORT_CFG`` write that sets the slot of the pending port and keeps its old role field is taken in E + 1 of a change put in force, on the edge on which the commit writes the new role. The interface did not say which role ``PORT_CFG`` reads afterwards.
     - medium
     - The written fields take effect and the role field takes the new role (End of a role change, Requests that meet). ``rvr_ctrl_ports`` already wrote the commit after the register write in one block, so the RTL is unchanged and a comment there states the order.
     - ``make test-ctrl`` (``test_role_commit_write``: the write swept over the commit cycle of the testbench's role model, before, in and after it)
   * - E3
     - The table of End of a role change did not give ``PORT_STATUS`` bit 3 in E + 1 of a change put in force.
     - low
     - It still reads 1, because the pending bit clears on the commit edge.
     - Document only
   * - E4
     - "Aborted if not put in force ``ROLE_TIMEOUT`` cycles after the write" fits both E = w + T and E + 1 = w + T. A ``ROLE_TIMEOUT`` write while a change is pending had no rule, where ``QUIESCE_BOUND`` has one.
     - low
     - E = w + T with T the value in force, at least 32. A ``ROLE_TIMEOUT`` write applies from the next cycle and ends a change already that old in that cycle (Role change under traffic, Requests that meet). Both follow ``role_timer_q``, which is 1 in w + 1, and ``role_limit``, read in every cycle.
     - ``make test-reconf`` (busy for exactly 40 and 32 cycles, a time-out raised to 60 in w + 10, one lowered to 40 in w + 50 that ends the change in w + 51)
   * - E5
     - The row "second role change while one is pending" (``BUSY`` with busy set) also covered a write in E, which the end-cycle row refuses without ``BUSY``, and the end-cycle row named only writes that would start a change.
     - low
     - The first row now covers writes before the end cycle, and the end-cycle row names both kinds of role write. The RTL writes ``BUSY`` only for a refusal that meets a change that stays pending.
     - ``make test-reconf`` (a refusal before E writes ``BUSY``, one in E or E + 1 keeps ``DONE``, one in E of an abort keeps ``ABORT``); ``role_commit`` in ``make test-top`` (``ROLE_STATUS`` after refusals taken in E and E + 1)
   * - E6
     - "At least 14 cycles after the write", "no more than 8 cycles after the last header" and "headers whose first route cycle is after that" were not tied to E.
     - low
     - E is at least w + 13 and no later than the later of w + 13 and h + 7, h being the cycle of the last such header on ``rvr_out_flit_*``, and headers whose first route cycle is E + 3 or later see the new role. These are the earlier figures with the change put in force in E + 1.
     - ``make test-reconf`` (an idle port is busy for exactly 13 cycles). ``role_again`` and ``role_bound`` (``make test-top``): E of an idle port is w + 13, and with a held drain E lies between w + 13 and the later of w + 13 and h + 7 and after the drain's credits. Packets whose only candidate is the port are not routed to it with its old role from the write's response on, and are routed to it with its new role from a first route cycle of E + 3. The interface leaves E + 1 and E + 2 open, and the test accepts either there
   * - E7
     - Bits 28 and 29 in cycle f: the bullets said "while the link stays up" (0 in f), the fall paragraph said 0 from f + 1, and the architecture ANDs them with the registered link, which shows them in f.
     - low
     - They read as the rules give from t + 18 up to and including f, and 0 from f + 1, as the RTL does.
     - ``make test-reconf`` (bit 28 reads 1 in f and 0 in f + 1)
   * - E8
     - Bit 8 read as a rise of bit 28 OR bit 29, so a fall of bit 29 and a rise of bit 28 in one cycle would set nothing, against "which sets bit 8 again".
     - low
     - Each bit of each port is taken on its own (Peer checks and the interrupt table). ``rcf_irq_peer_q`` already did so.
     - ``make test-reconf`` (bit 29 falls as bit 28 rises, one interrupt)
   * - E9
     - The ``RCF_STATUS`` code ``PEER`` read "no reserved space for the new VC", but the check covers every VC of the map after the remap.
     - low
     - Reworded to name any VC of the resulting map.
     - ``make test-reconf`` (``PEER`` at port 1 for VC 7, which the remap does not touch)
   * - E10
     - The grace relies on an advertisement of at most 13 messages in consecutive cycles, which was stated in Peer checks only. The Credit protocol said one message per cycle and not whether a freed credit can go between advertisement messages.
     - low
     - The Credit protocol states the advertisement as one round over the 13 pools in consecutive cycles, with no message between those of the round, and a freed credit merged into its pool's message or sent after the round, as ``rvr_inport_credit`` does.
     - ``crd_round`` (``make test-top``): the round at ``rvr_in_crd_*`` of an idle input, of one with a full reserved pool, after credits freed while the link was down and with six reserved VCs, each pool once in consecutive cycles with its free space, and the release of held credits swept over the round. ``peer_reset`` and ``peer_check`` see no bit 8 at a bring-up through the router's own inputs
   * - E11
     - Two map changes raise bit 28 after the grace: a ``PORT_VC_MAP`` write with ``link_en`` clear onto a VC not advertised in this session, taken before ``rvr_link_up`` falls (the time from ``rvr_link_en`` low to ``rvr_link_up`` low is the link layer's), and a remap walk that reaches a port whose link has flapped since the command and whose new advertisement leaves out the new VC.
     - low
     - Declined as an RTL change. Peer checks states both as expected causes of bit 8, with the cycle from which bit 28 reads 1, and that software waits for ``PORT_STATUS`` bit 0 to read 0 before a map write. VC remap under traffic says that the checks are made once, when the command is written.
     - ``peer_walk`` and ``peer_map_up`` (``make test-top``): the swap at a listed port whose link flapped during the walk, with bit 28 read against the map and ``rvr_irq_link`` bracketed between reads, and the map write with link enable clear while the link is up, with ``rvr_irq_link`` in w + 3 exactly. Both remain expected causes of bit 8, as the fix states
   * - E12
     - This document was stale: P7 still said that bit 29 is decided 16 cycles after the first shared credit message, and P6 that a write in the commit cycle is not run, which ``role_commit`` now sweeps.
     - low
     - P6 and P7 are updated.
     - Document only

Review of the winner register
-----------------------------

The output VC allocator with a winner register ahead of the VC and credit
writes (``doc/architecture.rst``, VC allocation) was reviewed against the
requirements, the interface and the architecture before its RTL was written,
with the cases worked by hand. Every fix went into the architecture first.
The unit tests, assertions and proofs named below were run on the RTL built
after the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The follow-on was defined by ownership, while the write cycle decodes the VC from the winner's entry of the registered map. With the link down, queue 3 of row 0 (entry 3) owns VC 3 with packet X and has header Y behind it, and queue 6 of row 1 (entry 6) owns VC 6 with packet Z still arriving. A ``PORT_VC_MAP`` write, allowed while ``link_en`` is clear, moves entry 3 to VC 6. When X's tail is picked, Y is granted as a follow-on on VC 3, and its write cycle writes row 0, queue 3 as the owner of VC 6. Z's remaining flits are never picked, queue 6 of row 1 stays active, ``out_ql_busy_q`` for entry 6 stays high, and every later remap of entry 6 aborts.
     - high
     - A queue asks for a follow-on only when its entry of the registered map names the ending VC that it owns, and the live-map veto applies to it as to the other stored requests. Y then waits as a header for VC 6. Assertions ``a_pending_vc`` (the VC written is the VC the grant tested) and ``a_follow_vc`` (for a follow-on, the VC the queue owned). The allocator before the winner register found the follow-on through the registered map as well, so it did not have this fault.
     - ``make test-outport`` (mapmove: the case above, with every queue idle at the end), ``a_pending_vc`` and ``a_follow_vc`` in every run. The same case was run on the earlier allocator RTL and passed
   * - F2
     - The depth table used 620 ps for request forming and 760 ps for the handoff arbiter, where the runs measured 670 and 800 ps, and it did not carry its own conclusion that the radix-16 layout part is about 50 ps short on its handoff path before wire delay. With the measured steps the radix-64 handoff path has about +20 ps before wire delay.
     - medium
     - The estimate uses the measured steps and says that it leaves no margin. The layout part cannot show whether the port closes, and we propose laying out the allocator with ``rvr_outport_credit`` inside it.
     - Document only. ``make synth-rvr_outport`` on this RTL will give the figure and has not run
   * - F3
     - A 1-flit packet P1 is picked in its write cycle, which clears its queue's ownership, and the follow-on for P2 of the same queue is granted in that cycle, which sets it. Which of the two wins at that edge was not stated.
     - low
     - The set wins, and the architecture says so. ``a_owners`` checks that the owned queues equal in number the VCs that are busy or pending.
     - ``make test-outport`` (crdstep, stream and turns), ``a_owners`` in every run
   * - F4
     - The pool of an arrival was not given. A VC holds 5 reserved and 100 shared credits, and a 3-flit header arrives. It is covered at the maximum length only by the shared pool, but it must take reserved credits, because they cover its own length. The path that forms this pool bit and feeds the shared take of an arrival into ``win_shr_shift_q`` was missing from the depth table.
     - low
     - An arrival's pool is the reserved bit at its own length from the live header. The path is in the depth table (1,840 ps, +445 ps by the estimate).
     - ``make test-outport`` (sharedrace: the 3-flit arrival leaves on reserved credits). The depth is an estimate only
   * - F5
     - The waiting-header bound was given as a bound in cycles and elsewhere as a count of grants, with different wording. A request sees at most AGE_T3 + N - 1 = 111 grants to others.
     - low
     - The architecture gives once that a waiting header whose request stays asserted waits at most 111 cycles at radix 64.
     - Document only. ``make formal`` (``arb-n4``, ``arb-n8``) proves the grant count at N = 4 and 8
   * - F6
     - The link-fall case with the link up again one cycle later, and the planned ``grantfall`` check, used a low period of one cycle, which the interface forbids (``rvr_link_up`` low for at least four cycles).
     - low
     - The case uses a low period of 4 cycles and adds a header granted in the last low cycle with the rise in its write cycle, which is granted with ``win_link_q`` clear and dropped whole.
     - ``make test-outport`` (grantfall: headers from 3 edges before to 8 after the fall, the link low for 4 cycles). The ``flaps`` runs still hold the link low for 1 to 40 cycles, so some of their low periods are shorter than the interface allows
   * - F7
     - The shared fit that assumes a pending take of 9 flits was rejected because short shared grants could hold a long shared packet back with no bound. The chosen design has no bound there either, since a VC with no reserved space downstream has no allocation bound in either design.
     - low
     - The reason is now the grants it loses on the shared pool. The architecture states that no allocation bound holds for a VC with no reserved space downstream.
     - Document only

Link loss window and hint values in the testbench
-------------------------------------------------

Two points of the top-level testbench were closed against the interface. The
first came from the radix-4 seed sweep, the second was a gap in the
scoreboard. Neither changes the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - ``linkdrop`` seed 82: the link of port 1 falls at cycle 1803 and a one-flit packet leaves on it at 1804. The link model received only while its link was up and, at the fall, marked as cut only the packets it had started to receive, so the scoreboard expected this packet as a counted drop. The router sent it whole and counted nothing, as Link channels allows, and the run failed one drop short. Seeds 99, 131, 141, 174 and 183 failed the same way. The model also had no rule for a flit in the second cycle after a fall, and it accepted a longer packet that lost only its tail as either counted or not.
     - medium
     - The link model follows the output pins through the first and second cycle after a fall. A packet whose tail leaves there is checked like any exit and then expected neither delivered nor counted, a packet still without its tail at the end is expected as ``DROP_LINKDOWN`` at that output, and a flit in the third cycle is an error. The drop totals and the counter balance are now exact.
     - ``make sweep-keep`` (the six seeds), ``make -j2 sweep-top`` over seeds 22 to 211, and ``linkdrop``, ``linkdrop_half`` and ``linkdown_pick`` in ``make test-top``
   * - T2
     - A local output could write any value into the hint field and pass, because the scoreboard checked only the slot numbers, and no top-level test set ``HINT_CFG.send``.
     - medium
     - The scoreboard checks each hint against the occupancy of the slot's global ports over the 8 cycles before the header, with the pin bounds of the occupancy window (``doc/verification.rst``, Hint values). The interface gives no cycle for the hint, and that window is the testbench's assumption.
     - ``hint_values`` in ``make test-top``. Three deliberate test faults on a throwaway copy of the testbench (``doc/verification.rst``, Hint values) each made it fail

Output port timing cut
----------------------

The output port missed 450 MHz at radix 64 on a path from the VC map input
through the veto, and the remap walk had to change with it (the map and the
hold registered on entry to the VC allocator, the shared take selected from
per-request terms, the remap check from the third held cycle). The design
was reviewed before its RTL was written, against the requirements, the
interface and the architecture, with the cases worked by hand. H1 is a fault
of the control plane's map write that the change widened by one cycle. The
tests and proofs named below were run on the RTL built after the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - Software clears ``link_en`` of port 5, and the link layer keeps the link up. Class 0 packet X (9 flits) of input 2 is granted VC 0 at output 5, and a ``PORT_VC_MAP0`` write three cycles later moves entry 0 to VC 3. The VC-empty vector still shows VC 0 empty, because the next router cannot report X within a cable round trip, so the write is accepted. Y, the next class 0 packet of the same flow, leaves on VC 3 with no fence and can overtake X at the next router. With the map registered at the output, a header granted in the first cycle the register reads VC 3 still goes on VC 0.
     - high
     - A ``PORT_VC_MAP`` write that moves a class 0 entry is refused while the port's link is up. Once the link is down every packet on the old VC is dropped at the output, and the next session is held by the session rule.
     - ``make test-ctrl`` (a class 0 move refused with the link up and every VC empty, a class 1 move taken, the class 0 move taken once the link is down), ``make test-top`` (regs, and the map write of case C8)
   * - H2
     - The interface was to say that every swap and abort comes one cycle later and that a swap at the bound now aborts. With ``QUIESCE_BOUND`` 10 and the level busy to g + 6, both designs swap at wait 9 and hold 10 cycles. Only the first check and the floor move, and a header granted in the first held cycle now leaves on the old VC and must drain first.
     - low
     - The interface (VC remap under traffic) gives the floor of 4, the grant in the first held cycle and its cost, and the release one cycle after ``PORT_VC_MAP`` reads the new VC.
     - ``make test-reconf`` (walk: a busy port held 32 to 34 cycles as before, idle ports held 4; a grant two edges late delays the swap past it)
   * - H3
     - Statements made false by the change were not listed: the hold from the next cycle on, two or three cycles of delay, the floor of 3, the check from the second held cycle, the live veto, the ``a_hold`` row, C12, C16, O2 and the quiesce proof row.
     - low
     - Each is rewritten in the architecture, this table and the formal plan.
     - Document only
   * - H4
     - If the abort were an equality test, a bound lowered from 100 to 10 at wait 50 would never abort and the wait would wrap past 256.
     - low
     - The abort is at a wait at or above the bound, as the RTL compares, and the architecture says so.
     - ``make formal`` (``reconf-prove``, bound writes free)
   * - H5
     - The proposal gave no timing estimate. The former worst path starts about 500 ps later (about 2,230 ps by the earlier count), and the handoff arbiter's pointer path (about 2,265 ps estimated) is not changed by the cut.
     - low
     - The estimate is in the architecture (Grant cycle depth).
     - ``make synth-rvr_outport`` (see Synthesis and timing). ``make synth-rvr_router`` is not run here
   * - H6
     - At an abort the text had the waiting header Q granted on VC a in the cycle the input copy of the hold falls, but the packet that kept the level busy usually still owns a, and its follow-on waits one cycle more for ``hold_q``.
     - low
     - The architecture states the cycle after an abort as it is.
     - Document only
   * - H7
     - The map cycle that the occupancy levels use was not given, and the change moves it by one cycle.
     - low
     - The interface gives it: the map that ``PORT_VC_MAP`` held four cycles before the decision's first route cycle.
     - Document only. No test checks that cycle
   * - H8
     - The case the walk change exists for, a header granted in the controller's first held cycle, runs against the real allocator only in the quiesce proof. The controller's unit test drives a busy model, and no top-level remap test places a header at an empty pool in that cycle.
     - low
     - The top-level case has a test, ``remap_first_hold``. It failed until the controller read the output's live activity flag (see Review of the remap hold at an idle output).
     - ``make formal`` (``quiesce-prove``: no grant while the allocator's hold copy is up, no packet of the level in progress at the map write, the hold until the new entry is in ``map_in_q``), ``make test-reconf`` (late busy), ``make test-top`` (``remap_first_hold``, which passes since the live activity flag, and before it failed because an idle level is held one cycle longer than the interface states)

Review of the input read pipeline
---------------------------------

The input port's read register, header copy and held read (``doc/architecture.rst``,
Read pipeline and Forced bank) were reviewed against the requirements, the
interface and the architecture before their RTL was written, with the cases
worked by hand and nothing run. Every fix went into the architecture first.
The cases worked with no fault were back-to-back one-flit packets on one
list, two lists alternating on one column, the early path against every mix
of SRAM flit, copied header, filler and discard, the forced bank in the
cycle of a registered read, a link fall on the picked packet, a re-route pop
meeting an append, a stomped packet discarded while its successor is picked,
credit conservation and reset in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - N1
     - Banks A, B and C are full and bank F has 8 free slots. List L1's read slot is in F and list L2's is in A. L1 is picked, and one flit arrives in each of the next 8 cycles. The proposal held the read register for all 8 cycles and granted no list, although L2 could read A and end the forced condition. The input sent nothing for up to a quarter of the buffer's cycles.
     - high
     - The lists keep off a bank a cycle ahead while a write was done in the cycle before and the other three banks each have one free slot or none (``buf_keep_off``, from flops). Lists of other banks go on. The hold stays for a burst that starts right after a pick of the last open bank, and it lasts while that burst goes on.
     - ``make test-inport`` (forced, seeds 1 and 2: the buffer kept within a slot of full and read at a low rate, which prints the cycles kept off and held and the longest hold), ``a_hold_forced``, ``a_forced_bank_not_read`` and ``a_bank_one_access`` in every run
   * - N2
     - The hold was worked out from the ingress valid flag. Stray flits are never written and return their credits, so a stream of them while three banks are full held the read register with no end.
     - high
     - The hold is taken from the buffer's write enable. Only the request gate, which must be early, uses the ingress valid flag, and it costs at most a pick per held read.
     - ``make test-inport`` (forced, seed 2: a read of the last open bank passes a stray in the ingress register with no hold, and the strays leave no hold at all), ``a_hold_forced`` (a hold only with a write) in every run. The check ``a_forced_bank_not_read`` fired on that case until it was limited to a written flit
   * - N3
     - With the SRAM cycle the row credit loop is six cycles and ``ROW_POOL_RSV`` stays 5. VC 3 of input 5 streams to one column while other VCs of the input hold the pool's shared row space. It sends 5 flits in 6 cycles, where it sent one per cycle before (A9 and the example of Credit loops).
     - medium
     - None in this change. A reserve of 6 needs 72 flits for 12 VCs in a 64-flit row pool, and the pool belongs to the tile. Credit loops states 5 in 6, and the known issues list it. A single flow alone still sends one flit per cycle, because the shared space covers the sixth cycle.
     - ``make test-inport`` (rate) and ``make test-top`` (single_flow) for the single flow. ``make test-top`` (row_shared_held) for the case with the shared space held: two VCs of the input fill its row pool toward an output with held credits, and a third VC streams to an output of the same tile column at 0.8333 flits per cycle at radix 4, the stated 5 in 6. ``make test-switch`` (stream, A9) models the input's row credit timing before this change and was not changed
   * - N4
     - The pick-cycle estimate named only the path into the read register (1,930 ps). The list advance and the re-route pop into the list counts stay in the pick cycle and come to about 2,130 ps with the measured steps, about 2,180 ps with the new gate, against 2,272 ps.
     - low
     - The estimate names the advance as the longest path with these figures (Why this cut).
     - ``make synth-rvr_inport`` (see the timing notes)
   * - N5
     - Points left open: the cycle of the class 0 launch against a later discard's drop, the reset of the new valid flags, whether the copy loads on ingress valid or on the write, what a filler returns, and a copied header that was held only for an SRAM read that the checker needed.
     - low
     - The launch is counted when the read register sends, and no list is picked while it holds, so a launch is counted before a later drop. The valid flags are reset. The copy loads on the buffer's header write. A filler returns its credit in the cycle after the pick and frees no slot. A copied header is not read from the SRAM, so it never holds.
     - ``make test-inport`` (all 25 runs, with ``a_copy_in_use``, ``a_row_one_source`` and ``a_fill_not_head``)

Review of the remap hold at an idle output
------------------------------------------

An idle level was held one cycle longer than the interface states, because
the controller read the output's registered busy flag, two edges behind a
grant, and so first checked in its third held cycle. The fix gives the
controller the output's unregistered activity flag (``out_ql_active``, the OR
of ``queue_active_q`` over the tile rows), checks it from the second held
cycle, swaps while the wait plus 2 is within the bound and aborts when the
wait plus 1 reaches it. The review worked the walk table, the abort, a
lowered bound and the timing of the new flag by hand and found no functional
fault in the fix. Its findings are below, and the tests were run on the RTL
built after them.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - QH-1
     - The change moves rules that several documents state: the interface's reason for the floor of ``QUIESCE_BOUND``, the queue ownership text, the walk table and the controller's port table of the architecture, the formal harness, the known issues, the controller's unit testbench and the controller's path notes.
     - low
     - Each document is brought to the new rule.
     - Document only
   * - QH-2
     - The failing-case arithmetic of the known issues (headers arriving in w - 7 to w - 4 against the 12-cycle pin latency) does not add up unless "arrive" means one cycle before the pins.
     - low
     - Redone from the test's log after the fix. The testbench notes an injection one cycle before the header is on the pins, and the known issues now say so and give 13 cycles from that note.
     - ``make test-top`` (``remap_first_hold``, seed 1, run again with its notes printed)
   * - QH-3
     - The earlier RTL held a level one cycle past ``QUIESCE_BOUND`` (6 cycles at a bound of 5 with a grant in the first held cycle, B + 1 on an abort), and nothing checked the held time at the output.
     - medium
     - The new swap and abort limits keep the held time within the bound. ``a_output_held_time`` of ``rvr_reconf_chk``, now bound at the top level too, and both quiesce proofs check it against the largest clamped bound of the hold.
     - ``make test-reconf`` (bounds 4, 5 and 6, swap and abort, exact held times), ``make formal`` (``quiesce-prove``, ``reconf-prove``), ``make test-top`` (every test with the checker bound)
   * - V1
     - The new flag crosses the top level unregistered, from the output's allocator to the controller's swap registers, and its timing at radix 64 was not stated.
     - medium
     - Estimated from the RTL in ``doc/timing.rst`` (about 100 to 150 ps in the output, about 400 ps left for the wire within the quarter period of the unit constraint).
     - No run. ``make synth-rvr_reconf`` was not repeated on this RTL, and the path is listed in the known issues
   * - V2
     - The swap and abort compares must use the clamped bound, or a bound below 4 would abort an idle level.
     - low
     - Both compares read the clamped bound.
     - ``make test-reconf`` (bound 0 acts as 4), ``make formal`` (``reconf-prove``, bound free)
   * - V3
     - The interface did not state what a bound written below the present wait does during a walk.
     - low
     - The interface states it (Requests that meet): the remap aborts at that port in the first cycle of the new bound, and the port is held for one cycle more, at most the old bound.
     - ``make test-reconf`` (bound lowered to 10 in the twentieth held cycle, held 21 cycles, ``ABORT``)
   * - V4
     - Mutant rows on changed lines must follow the change.
     - low
     - Rows on changed lines keep their fault and take the new line. A row whose line is gone leaves the table by its rule, with the reason given.
     - ``make mutants-ci`` on the rows of the changed files

Review of a link that stays up through a reset
----------------------------------------------

The rule that a port counts a link still up as reset ends as down until it
has seen ``rvr_link_up`` low (interface, Reset, and the microarchitecture's
Links left up through a reset) was reviewed before its RTL was written. The
cases worked were a one-cycle reset with the link falling 12 cycles after the
enable, a long reset with the link falling inside it, a link that falls in the
first cycle after reset, credit messages and flits of the old session after
reset, the link enable and the session rule, and the control plane's events
and interrupts. The review found no fault in the rule or in where it is
enforced. Its findings are below, and the tests named were run on the RTL
built after them.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - LR-1
     - The reconfiguration unit test of a peer miss live as reset ends keeps the link up through the reset and expects the first credit message after the release to start the grace, then bit 28 and one interrupt. Under the new rule that message belongs to no session, so the test fails.
     - medium
     - The test follows the rule. A message on the link left up through reset gives no bit and no interrupt, and once the link has fallen and risen the first message starts the grace, which ends in bit 28 and one interrupt.
     - ``make test-reconf`` (``test_peer_at_reset``)
   * - LR-2
     - A link layer that does not take the link down after the enable falls, for example one that reads the enable only as leave to train, keeps a port that was reset with its link up out of service for good. ``PORT_STATUS`` then reads exactly as for a link that is down and training, so software cannot tell a stuck link layer from a slow one.
     - low
     - No new register bit. The interface (Link channels) makes it the link layer's duty to take the link down within a finite time after the enable falls, and the Reset section states the outcome. The reading that cannot be told apart is listed in the known issues.
     - Document only
   * - LR-3
     - The interface did not say that link events, ``PORT_STATUS``, ``PORT_RCF`` and the flits-in counters follow the port's view of the link, when the link enable may rise after the first low sample, or from when credit conservation holds again.
     - low
     - The Reset section states them. The flits-in and headers-in counters take the gated pin itself, not its registered copy, so a flit in the cycle of a rise is counted. The router checker starts its credit counts at the first rise after the link has been low.
     - ``make test-ctrl`` (``test_link_reset_up``), ``make test-top`` (``reset_link_up``)
   * - LR-4
     - The credit model has no reset of a receiver, so this case is not model-checked.
     - low
     - Not added. The models document lists it among what the models leave out.
     - Document only

Review of the row lane gate
---------------------------

Two inputs of one switch row that sent classes 0 and 1 on one input VC to
one global port deadlocked, because the input interleaved the class 0 list
and the class 1-3 list of that VC and column on the row bus. The gate of one
open packet per input VC and column (``doc/architecture.rst``, Input port)
was reviewed before its RTL against the requirements and the
microarchitecture, with the cases worked by hand against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - The proposed checker asserted that a body flit of a (VC, column) belongs to the open packet, but the row bus carries no packet identity. A body flit of a class 0 packet with a class 1 packet of the same VC and column open would pass it.
     - low
     - ``rvr_inport_lane_chk`` keeps the open packet's output row, class and level per VC and column, and checks every body flit against them, besides no header while a packet is open and no body flit while none is. ``make formal-inport_lane-prove`` proves the same properties on the list manager's read register.
     - ``make test-top`` (every test with the checker bound), ``make test-inport``, ``make formal-inport_lane-prove``
   * - L2
     - The progress argument said that the flits of a lane's holder are at the head of its queue. While the holder's sender pauses mid-packet they are still in its input or on its link, and the queue is empty.
     - low
     - The argument now adds that those flits are in the holder's own open list, which nothing of its VC and column can pass, and that the empty queue's reserved row credits let the input send them.
     - ``vc_class_mix`` in ``make test-top`` (the issue case and its variants)
   * - L3
     - A slow class 1 packet of VC v toward column c holds every class 0 packet of v behind a class 0 head for column c, including those for other columns, and the held list's starvation bound was not stated.
     - low
     - Stated as a cost, with the bound of AGE_T3 + NLISTS - 1 packets of the holding list.
     - ``vc_mix`` in ``make test-inport`` measures at most 1 packet of the holding list per wait against 51 at radix 4. No run comes near the bound

Class 0 segment and table banks
-------------------------------

The segment rule of class 0 order was found short after the RTL was built:
the segment moved on only with the route version, but a header from another
router is routed with the bank of its epoch. The mend (``doc/architecture.rst``,
Class 0 ordering inside the router) was reviewed against the requirements,
the microarchitecture and its RTL, with the cases below worked by hand, and
B1 and B2 were then run in the Murphi ordering model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - Terminal entry 20 names port 0 in bank 0 and port 1 in bank 1, both banks closed. Port 0 holds no credit of VC 0. Packet A (class 0, VC 0, epoch 0) from a local input is routed with bank 0 to port 0 and waits. Packet B, same input, VC and destination with epoch 1, is routed with bank 1 to port 1 under the same tag and leaves first.
     - high
     - The segment also moves on at a decision routed with the other bank than the VC's previous class 0 decision.
     - ``bank_epoch_order`` (both epoch orders, RADIX 4 and 16) and ``bank_reuse``, ``bank_reuse_early`` and ``epoch_mix`` in ``make test-top``, ``c0_bank_step`` in ``make test-inport``, ``make formal-inport_order-prove`` (the tag rule of the ordering unit, unbounded), ``make model-order-epoch`` (``model-order-epoch-version`` shows the reorder under the old rule)
   * - B2
     - A (epoch 1) is routed with standby bank 1 to port 0 and waits. Bank 1 is opened, entry 20 rewritten to port 1 and closed, and no class 0 header of the VC is routed meanwhile. B (epoch 1) reads the rewritten bank 1 in the same route version and bank as A and leaves first.
     - high
     - The segment also moves on when a bank state has changed between the first route cycles of the two decisions. A bank is rewritten only while open.
     - ``bank_rewrite_order`` and ``restamp_order`` in ``make test-top``, ``c0_bank_step`` in ``make test-inport`` (the change in, one cycle before and one cycle after a header's first route cycle), ``make formal-inport_order-prove``, ``make model-order-rewrite`` (``model-order-rewrite-bank`` shows the reorder without the step)
   * - B3
     - A for group 5, router 3, terminal 20 goes by the terminal table to a port without credits. ``OWN_ID`` is written to group 6, and B for the same destination goes by the group table to a global port and leaves first. ``OWN_ID`` writes step no route version.
     - medium
     - The same step for a change of ``OWN_ID``. The interface now states when a write reaches the headers being routed (Requests that meet).
     - ``own_id_order`` in ``make test-top``, ``c0_bank_step`` in ``make test-inport``, ``make formal-inport_order-prove``. Not in the Murphi model
   * - B4
     - One neighbour forwards class 0 headers of one VC with epochs 0, 1, 0, 1 during a fabric-wide commit, to outputs with credits, and both banks hold the same entries for the destinations. Every decision steps the segment, so each header waits until the VC's older class 0 packets have left the switch, although no route changed.
     - medium
     - The route lookup checks the other bank for every class 0 header from another router, and a decision that both banks send to one output keeps the segment (G1 below).
     - ``epoch_rate`` in ``make test-top`` (one flit per cycle with alternating epochs)

Class 0 bank check
------------------

The segment rule of B1 stepped at every decision routed with the other bank
than the one before, whether or not the banks differed for the destination
(B4). The bank check of ``doc/architecture.rst`` (Class 0 ordering inside the
router, Bank check) replaces it. Its first draft was reviewed against the
requirements and the microarchitecture before its RTL, with the cases below
and the ones that held worked by hand. Nothing was run for the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - One local input, VC 0, destination X whose terminal entry names port 1 in both banks, headers of epochs 0, 1, 0, 1, both banks closed. Under B1's rule every header steps the segment and waits about 11 cycles: 0.084 flits per cycle for one-flit packets against the one flit per cycle of the single-flow figure.
     - medium
     - The route lookup reads the other bank too and runs the same filter and deterministic choice on it. A decision that both banks send to one output is bank-free, and the segment is bound to the bank of its first bank-bound decision, so bank-free decisions of either epoch keep it.
     - ``epoch_rate``, ``epoch_moved`` and ``epoch_candidates`` in ``make test-top`` (one flit per cycle, failing under B1's rule), ``c0_bank_free`` in ``make test-inport``, ``test-route`` (``bank_check``, ``random_banks``) with ``a_same_bit`` of the route checker, ``make formal-inport_order-prove`` (equal tags give one destination one entry)
   * - G2
     - The draft called a decision bank-bound when one bank finds no candidate or the packet is dropped. A (destination d1, epoch 0) is dropped at the hop limit and binds the segment to bank 0, and B (d3, epoch 1) then steps and waits for the switch, though A never entered it. A destination with no candidate in bank 1 steps at every change of epoch.
     - low
     - A drop never enters the switch and is not held by the fence, and within a segment a bank that finds no candidate for a destination drops every decision of it. Every drop is bank-free, and so is a checked decision unless both banks find a candidate on different ports.
     - ``test-route`` (hand cases for a one-sided miss and a hop-limit drop, ``c_same_one_found`` and ``c_same_drop``), mutant M070, ``make formal-inport_order-prove`` (entries with a no-candidate value)
   * - G3
     - A class 0 header of the standby epoch whose group falls in half h: the check reads the active bank's half h, and the Valiant prefetch, moved only for a lookup of the active bank, reads the same RAM in the same cycle. The address mux gives one of the two reads the wrong word.
     - high
     - The prefetch counts the active bank busy when a lookup or a check reads it. The route checker asserts that at most one of the clear, a write, a read-back, a lookup, a check and the prefetch reaches a group RAM in a cycle, from its own model of each access.
     - ``a_ram_one_access`` in ``rvr_route_chk`` under ``test-route`` and every top-level test, mutants M061 to M063
   * - G4
     - A(d1, epoch 0) and B(d1, epoch 0) with C(d3, epoch 1) between, where d1 and d3 both moved: tags S, S + 1, S + 2. Two waits of 11 cycles, though A and B read the same bank and C has another destination.
     - low
     - None in this release. The cost is stated in the microarchitecture and listed in the known issues. A binding per hash slot of the destination (4 x 2 bits per VC) would keep the invariant and remove most of it.
     - ``epoch_pair_rate`` in ``make test-top`` (prints 0.084 and 0.450 flits per cycle), listed in ``doc/known_issues.rst``
   * - G5
     - The draft compared the other bank's choice with the port of the adaptive choice, after the cost compare, which is the long path of the second route cycle with +280 ps at radix 64.
     - medium
     - Two copies of the zero-cost deterministic choice, one per bank, are compared, beside the adaptive choice. The cost of the check is stated.
     - ``make synth-rvr_route`` and ``make synth`` (``doc/timing.rst``)
   * - G6
     - The interface promised that headers of a destination that both banks send to one output keep the VC's rate. A moved destination's step holds every packet of the VC behind it in the one ordered list, so those headers lose rate too.
     - low
     - The interface keeps the rate only while no class 0 decision of the VC steps, and the architecture states the cost.
     - Not measured: the wording is in ``doc/interface.rst`` (Class 0 order) and the cost in the known issues

