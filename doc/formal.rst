Formal
======

We prove the properties that simulation misses most easily with SymbiYosys, on
the units themselves at radix 4. Each proof is a property wrapper in
``dv/formal`` that instantiates the unit, drives every input freely except
where an input contract says otherwise, and keeps a few ghost registers that
count what the specification counts. The properties are immediate assertions
over those registers and the unit's own state, which is what Yosys can prove.
Every run starts in reset, and rst_n is free after the first cycle, so a
reset in mid-operation is part of every proof. The same properties are written again as concurrent SVA in the bound checkers
``dv/checkers/rvr_fv_*_chk.sv``, which run in the unit testbenches under
Verilator.

``make formal`` runs every sby task and the checkers in simulation, and fails
when a property fails, a proof is undecided, a cover is not reached or a
simulation run fails. It writes under ``build/formal``. It is not part of
``make test``. Two runs take minutes each and are left out of it and of CI:
``make formal-long`` (the row-pool head bound) and ``make
formal-inport_order-cover_turn`` (a cover that needs a whole turn of the
route version).

Proofs
------

Every property below is proved by k-induction or, for the row-pool head
bound, by abc pdr, which both hold for every reachable state, so none of the
proofs is bounded. Where the induction needs
helper invariants, they are proved alongside it in the same run. The run
times are wall-clock times of ``make formal`` on the shared build machine,
measured with other builds running. The whole of ``make -j3 formal`` took
about 7 minutes, most of it in the two Verilator builds, before the quiesce
and pool proofs were added. Those two were timed alone.

.. list-table::
   :header-rows: 1
   :widths: 16 18 36 16 14

   * - make target
     - unit and size
     - properties
     - result
     - engine, time
   * - ``formal-arb-n4``, ``formal-arb-n8``
     - ``rvr_arb``, N = 4 and 8
     - grant one-hot or zero, only to a requester, some grant whenever there
       is a request, a lone request granted, and the starvation bound of the
       file header (at most AGE_T3 + N - 1 grants accepted for others while a
       request stays asserted)
     - unbounded, k-induction depth 4
     - smtbmc yices, 2 s each
   * - ``formal-outport-alloc``
     - ``rvr_outport``, RADIX 4, whole unit with its column pools
     - no output VC granted to a second packet before the tail of the first
       is picked, and per pool (12 reserved, 1 shared) the unit's credit
       counter equals the ghost count of credits received while the link is
       up minus credits taken in the write cycle of their grant, is never
       negative and is zero two cycles after link_up falls, credits are taken
       only for grants made while the link is up, and every fit vector that a
       request can read is exact
     - unbounded, k-induction depth 3
     - smtbmc yices, 20 to 60 s
   * - ``formal-outport_link-prove``
     - ``rvr_outport_vcalloc``, ``rvr_outport_vcstate``, ``rvr_outport_xmit``
       and ``rvr_outport_credit`` at TILE_DIM 2, column pools replaced by
       their contract
     - on every link VC the flits the next router sees while the link is up
       are whole packets, a header exactly when no packet is open, and the
       column arbiter pops only queues that hold a flit
     - unbounded, k-induction depth 2
     - smtbmc bitwuzla, 40 to 90 s
   * - ``formal-inport_credit-prove``
     - ``rvr_inport_credit``, RADIX 4, BUF_FLITS 128
     - per pool, sender credits + allocated flits + pending returns + the
       credit message on the wire = pool size while the link is up, the unit's
       free space = pool size - allocated, allocated flits never exceed the
       pool, and the sender holds no credit while the link is down
     - unbounded, k-induction depth 3
     - smtbmc yices, 30 to 90 s
   * - ``formal-inport_lane-prove``
     - ``rvr_inport_lists`` with its 36 lists, remap fences and arbiter, RADIX 4
       (two tile columns, 12 VCs), BUF_FLITS 16
     - of the flits that leave the read register for the row bus, a header
       goes only to an input VC and tile column with no packet open, and a body
       flit only to one with a packet open and with that packet's output row,
       level and class. Among the lists, the class 1-3 list of a VC and column
       and the class 0 list of that VC never both hold a packet open toward the
       column
     - unbounded, k-induction depth 2
     - smtbmc yices, 20 to 25 s
   * - ``formal-inport_order-prove``
     - ``rvr_inport_order`` with its 12 ``rvr_inport_order_vc``, RADIX 4, and
       abstract tables of 4 destinations with 2-bit entries in two banks
     - for every VC, a class 0 decision takes the tag of the VC's previous
       decision exactly when, between the first route cycles of the two, the
       route version has neither changed nor moved 128 or more, neither the
       bank states nor ``OWN_ID`` changed, and the decision is bank-free, the
       segment is unbound or the segment is bound to the decision's bank, and
       otherwise that tag plus one. The segment steps by one at a decision
       with a new tag and holds in every other cycle. Over the abstract
       tables, two forwarded decisions of one VC for one destination that
       carry one tag, with no other tag of the VC between them, read one entry
     - unbounded, k-induction depth 2
     - smtbmc bitwuzla, 12 to 26 s (``make formal-inport_order-prove``)
   * - ``formal-reconf-prove``
     - ``rvr_reconf``, RADIX 4, every input free (register writes, bound, maps, busy queues, fences)
     - no output is held for more than 256 consecutive cycles, which is the quiesce bound, at most
       one output is held at a time, and the controller's held cycles plus the one the output adds fit in
       the largest clamped bound in force during the hold; helper invariants tie the ghost count of held
       cycles to the controller's wait counter and the bound
     - unbounded, k-induction depth 3
     - smtbmc yices, under 5 s (``make formal-reconf-prove``)
   * - ``formal-quiesce-prove``
     - ``rvr_reconf``, RADIX 4, with the VC allocator (``rvr_outport_vcalloc`` and ``rvr_outport_vcstate``, TILE_DIM 2) of output 1 on its hold and activity signals
     - no output is held for more than 256 consecutive cycles and at most one is held at a time, the held time counted at
       the output fits in the largest clamped bound in force during the hold, no header of a queue is
       granted while the allocator's registered copy of its hold is up (the controller's hold of the cycle before), at the
       map write no packet of the held (class, level) is in progress at the output, and the hold lasts until the new map
       entry is in the map register and then in the allocator's registered copy
     - unbounded, k-induction depth 3
     - smtbmc yices, 8 s on the RTL with the live activity flag
   * - ``formal-pool-prove``
     - ``rvr_pool``, DEPTH 4, QUEUES 2, 1-bit data and sideband
     - the flit written with the mark leaves exactly once, one cycle after its pop, and only after every flit written before
       it to its queue, head and second valid bits equal the stored count of each queue (with the write bypass of an empty
       queue), the stored head and second flags equal the count, and the head and second sideband name the stored entries
     - unbounded, k-induction depth 2
     - smtbmc yices, 19 to 26 s
   * - ``formal-pool-prove_pop``
     - ``rvr_pool`` as the row pools use it: DEPTH 4, QUEUES 2, no bypass, queue counts and free list on the registered pop (``POP_STAGE`` 1)
     - as ``formal-pool-prove``, with the count of a queue one high in the cycle after its pop, the popped slot held out of the free list for that cycle, and the stored head and second flags equal to the count less that pop
     - unbounded, k-induction depth 2
     - smtbmc yices, 11 s
   * - ``formal-switch``
     - ``rvr_tile_alloc``, radix 4 (two pools, two column channels), the two-cycle pick and recheck
     - a pool feeds one column channel per cycle and every pop is a launch, a header takes only a
       free lane, per column channel the shared and reserved credits held plus those out equal
       the pool (a credit may come back in the cycle it is taken again), and every column arbiter's
       copy of a pick names the pick's column and lane
     - unbounded, k-induction depth 6
     - smtbmc yices, about 10 s
   * - ``formal-switch`` (``fv_tile_alloc_bound``, tasks ``turns`` and ``cover``)
     - ``rvr_tile_alloc`` at TILE_DIM 2 with two queues, row pools replaced by their contract on the stored entries and the row bus flit, with the head view built from them as ``rvr_pool`` builds it
     - only the turn holder's header takes a lane that has a turn, a turn's holder is a header for
       that lane at the head of its queue, and a row-pool head that is ready to go in its own
       stretch stays ready until it pops; covers reach a turn and a holder's launch
     - unbounded, k-induction depth 8
     - smtbmc yices, about 10 s
   * - ``formal-switch`` (``fv_tile_alloc_bound``, task ``bound``)
     - the same wrapper
     - every row-pool head has been ready to go for at most HEAD_BOUND cycles (144 at this size),
       with the turn properties and helper invariants above
     - unbounded
     - abc pdr, 38 minutes on the RTL with the column copies and the arriving column credit, beside other jobs
   * - ``formal-column-age`` (``fv_column_age.sby``, tasks ``arb2``, ``arb4`` and ``arb8``)
     - ``rvr_arb`` on its own at N = 2, 4 and 8, with ``accept`` tied high and every request free
     - the service-order bound on the wait counters of a column arbiter (see Column arbiter age
       classes), and from it the highest class that a request can reach (class 0 at N = 2, class 2
       at N = 4) and at most N - 2, N - 3 and N - 4 requests in class 1 or above, class 2 or
       above and class 3
     - unbounded, k-induction depth 2
     - smtbmc yices, under 10 s each
   * - ``formal-column-age`` (task ``tile2``)
     - ``rvr_tile_alloc`` at TILE_DIM 2 with six VCs per pool and four-flit ``rvr_pool`` row
       pools, every column arbiter
     - the same properties on both column arbiters of the tile, so a column request stays in
       class 0 at radix 4
     - unbounded, k-induction depth 2
     - smtbmc yices, 4 s

Each sby file has a ``cover`` task (``formal-arb-cover``,
``formal-outport-cover``, ``formal-outport_link-cover``,
``formal-inport_credit-cover``, ``formal-inport_lane-cover``, ``formal-inport_order-cover``,
``formal-reconf-cover``,
``formal-quiesce-cover``, ``formal-pool-cover``, ``formal-pool-cover_pop``) that must reach a
few states deep enough to show that the assumptions leave the interesting behaviour possible, for
example a grant to a VC in the cycle its tail is picked, a grant from the
shared pool, two packets in a row on one link VC, a rising link_up while
flits are still allocated, a hold of 20 cycles, an abort and a finished
remap walk, a swap while another queue of the output holds a VC, and a full
pool whose marked flit leaves last.
``formal-inport_lane-cover`` reaches a header held on the row lane gate in a
class 0 list and in a class 1-3 list (step 3), a body flit of the holding
packet leaving on the lane of a held header, and a held header of either kind
granted for the row lane, not as a discard, in the cycle after the holding
packet's tail was granted (step 4). It takes about 2 minutes.
``formal-inport_order-cover`` reaches, on every VC, a decision that keeps the
tag of the VC's previous one and decisions whose tag moves on for one cause
alone: another version, a bank-bound decision in a segment bound to the
other bank, a configuration change at the first route cycle of the decision
(step 4) and one earlier in the window (step 5). On VC 11 it also reaches a
change of the bank states alone, of the group of ``OWN_ID`` alone and of its
router alone. On VC 0 (destination 0) and VC 11 (destination 3) it reaches,
in step 4, two forwarded decisions for one destination with one tag and
different banks, bank-free then bank-bound and the other way round, a drop
with a bank that has no candidate, which keeps the segment, and a decision of
the other bank whose entry differs, which must step. The covers run on yices
and take 20 to 24 s. The version that has
gone a whole turn and reads equal again needs 256 steps of the version, so
its cover has a task of its own, ``formal-inport_order-cover_turn``, which
checks steps 256 to 262 only and reaches it in step 259 in 7 to 10 minutes.
That run is outside ``make formal``.
``formal-column-age`` has three covers. Two reach the longest wait that its
bound allows, a request that waits 8 cycles on ``rvr_arb`` alone at N = 4
(task ``arbcover4``, step 23, 37 s) and a column request of the tile that
waits 1 cycle at TILE_DIM 2 (task ``cover2``, step 3). The third reaches a
column request of the tile in class 1 at TILE_DIM 4, and one that wins while
a younger request waits (task ``cover4``, step 8, 13 s). A column request of
the tile in class 2 at TILE_DIM 4 is allowed by the bound and has not been
reached (see Not covered).

The allocator's harnesses read its lane, turn, credit and pick registers
through the wires of ``rvr_tile_alloc``, which gathers them from its pool and
column modules, and ``fv_column_age`` reaches the column arbiters inside
``u_columns``. After the split, ``make formal-tile`` and ``make
formal-column-age`` passed again. The unbounded ``bound`` task of
``formal-long`` was not run again; a copy of its sby file with a two-step
bounded check in its place (smtbmc yices) passed, which shows only that the
wrapper elaborates with its assertions on the split RTL.

We checked that the runs can fail by repeating them on copies of the RTL with
one-line faults, and the class 0 tag proof also on the ordering unit as it was
before its bank and configuration step rules. Each fault below made its proof fail or stay undecided, so
``make formal`` would fail, and a bounded run of the same wrapper found the
counterexample at the cycle given, except for the quiesce fault, whose real
counterexample lies 257 cycles deep and was not searched for. The faults in
``rvr_outport_vcalloc`` were run on the allocator before the winner register
and not repeated on this RTL. On this RTL one fault was run: the one-flit
reserved vector of ``rvr_outport_credit`` made equal to the plain vector,
which fails the induction of ``outport-alloc`` on the exactness of that
vector. No bounded search was made for it.

.. list-table::
   :header-rows: 1

   * - fault, in a copy of
     - failing run
     - counterexample
   * - ``rvr_outport_vcalloc``: commit a grant without waiting for the tail pick of a busy VC
     - ``outport-alloc``
     - cycle 4, a second packet on a VC
   * - ``rvr_outport_vcalloc``: shared credits cover a packet one flit longer than they hold
     - ``outport-alloc``
     - cycle 3, shared credits below zero
   * - ``rvr_outport_xmit``: a flit picked while the registered link state is down is not dropped
     - ``outport_link-prove``
     - cycle 7, a body flit on a VC with no packet open (bounded run with the
       VC map fixed to identity and two live queues per tile row)
   * - ``rvr_inport_credit``: the advertisement at a rising link_up ignores allocated flits
     - ``inport_credit-prove``
     - cycle 7, credits exceed the pool size
   * - ``rvr_inport_lists``: both ``list_lane`` assigns tied to 1'b1, so there is no row lane gate
     - ``inport_lane-prove``
     - cycle 4, a one-flit class 0 header of VC 8 for column 0 leaves while the
       class 1-3 list of VC 8 and column 0 has its packet open (bounded run
       without the helper invariants, whose gate invariant fails in the same cycle)
   * - ``rvr_inport_order`` and ``rvr_inport_order_vc`` as they were before the
       bank, bank state and ``OWN_ID`` step rules (the wrapper without the ports
       and helper invariants that this RTL lacks)
     - ``inport_order-prove``
     - induction fails on the tag property, so the proof is undecided. A bounded
       run of 12 cycles fails it at step 4: VC 8 decides in steps 3 and 4, both
       with version 128 and bank 1, ``cfg_bank_state`` goes from 7 to 15
       between their first route cycles, and the second decision keeps tag 1
       where 2 is due. With the configuration held fixed it fails at step 4 on
       the bank alone (bank 0, then bank 1). This run was made on the harness
       before the bank check
   * - ``rvr_inport_order_vc``: the binding taken from every decision (``if (1'b1)`` for ``if (seg_new || !trk_c0_same)``)
     - ``inport_order-prove``
     - induction fails, undecided. A bounded run of the one-entry property
       fails at step 5: VC 11 forwards destination 3 with bank 0 (bank-bound,
       tag 0) and drops it, then forwards it with bank 1 to another port with
       tag 0 where 1 is due
   * - ``rvr_inport_order_vc``: a stepped segment left unbound by its own decision (``seg_bound_q <= !trk_c0_same && !seg_new``)
     - ``inport_order-prove``
     - induction fails. A bounded run fails at step 4: VC 11 steps at a
       version change with bank 0, then forwards the same destination with
       bank 1 to another port with tag 1
   * - ``rvr_arb``: the oldest age class needs a wait above AGE_T3
     - ``arb-n4``
     - cycle 17, a helper invariant of the age classes
   * - ``rvr_outport_vcalloc``: a held queue still asks for a VC
     - ``quiesce-prove``
     - cycle 5, a header of the held queue granted
   * - ``rvr_reconf``: swap without waiting for the queue to go idle
     - ``quiesce-prove``
     - cycle 6, a packet of the entry in progress at the map write
   * - ``rvr_pool``: after a pop from a queue of three or more, the second slot is taken from the tail
     - ``pool-prove``
     - cycle 7, wrong second sideband (bounded run without the helper invariants, which fail first)
   * - ``rvr_pool``: a released slot is not returned to the free list
     - ``pool-prove``
     - cycle 7, the marked flit read back as unmarked (bounded run without the helper invariants)
   * - ``rvr_pool`` with ``POP_STAGE`` 1: the one-entry test ignores the pop held back
     - ``pool-prove_pop``
     - cycle 3, a second valid bit that disagrees with the count
   * - ``rvr_pool`` with ``POP_STAGE`` 1: the stored second flag set after a pop from a queue of two
     - ``pool-prove_pop``
     - cycle 4, a stored second entry that the queue does not hold
   * - ``rvr_reconf``: abort only when the wait is above the bound, not at it
     - ``reconf-prove``
     - no base-case trace within its depth of 3; the induction step fails on
       the helper invariant that keeps the wait counter at or below 256, so
       the proof is undecided and the run fails (run on the RTL before the
       live activity flag, not run again)
   * - ``rvr_reconf``: the swap and abort limits of the earlier RTL (wait below the bound, wait at the bound)
     - ``quiesce-prove``, ``reconf-prove``
     - both undecided on a helper invariant of the bound; ``quiesce-prove`` as a bounded run to depth 16
       without the bound helpers fails the held time at the output in step 8
   * - ``rvr_arb``: a lone grant leaves the round-robin pointer at its reset place
     - ``column-age`` tasks ``arb2`` and ``tile2``
     - cycle 3, the pointer helper. Without the helper invariants, cycle 12, a column request
       of the tile in class 1 at TILE_DIM 2
   * - ``rvr_arb``: the round-robin pointer does not move on a grant
     - ``column-age`` tasks ``arb2`` and ``tile2``
     - cycle 3, the pointer helper. Without the helper invariants, cycle 6, a column request
       of the tile in class 1 at TILE_DIM 2

Ghosts and input contracts
--------------------------

Starvation bound
   The wrapper counts, per request, the grants accepted for other requests
   while the request stays asserted, and clears the count when the request
   drops or is served. With ``accept`` high every cycle this is the wait in
   cycles. The induction needs three helper invariants: the age class is a
   function of the wait counter, a waiting request below the oldest class has
   seen at most as many grants as its wait count, and in the oldest class the
   count plus the round-robin distance to the request is at most the bound.
   The bound is not tight. A bounded run at N = 4 found no request passed
   over more than 6 times within 30 cycles, and we have not proved a smaller
   figure.

Column arbiter age classes
   A column arbiter is an ``rvr_arb`` with N = TILE_DIM and ``accept`` tied
   high, so in every cycle with a request exactly one request is served and its
   wait counter clears. The wrapper ranks the requests by service. Rank 0 is
   the request served last, rank 1 the one served before it among the others,
   and so on. At reset request N - 1 counts as served last, because that is
   where the reset round-robin pointer stands. The invariant is that a request
   of rank r has waited at most W(r) cycles, with W = 0, 1, 4, 8 and 16 for
   r = 0, 1, 2, 3 and 4 or more, and that the pointer stands just past the
   request of rank 0.

   It holds for the following reason. A wait count grows only in a cycle in
   which its request is up and another request is served. The served request
   takes rank 0, and every request that was served more recently than it moves
   up one rank. Such a request gains at most one cycle, and W(r + 1) is at
   least W(r) + 1 up to rank 4, beyond which the count stops at AGE_T3 = W(4),
   so it stays within its new limit. A request of higher rank
   than the served one keeps its rank, so its count must stay within W(r). The
   served request had the oldest class present, which is at least the class of
   the loser, and its own count was at most W(r - 1). For r of 2 or more, W(r)
   is the first age step above the class of W(r - 1), so the loser was below
   W(r) before the cycle. For r = 1 the served request is the one of rank 0,
   whose count is 0, and because the pointer stands just past it, every other
   request of class 0 comes before it in round robin. A request of rank 1
   therefore never loses to it.

   With TILE_DIM requests the ranks run from 0 to TILE_DIM - 1, so no wait
   count passes W(TILE_DIM - 1). That is 1 cycle at radix 4 (TILE_DIM 2),
   where a column request stays in class 0, and 8 cycles at radix 16 (TILE_DIM
   4), where it reaches class 2 at most and never the oldest class. At radix
   64 (TILE_DIM 8) the same argument gives 16 cycles, which allows the oldest
   class for the requests of rank 4 to 7 only. At most four of the eight
   requests can then be in the oldest class at once, and the argument does not
   rule out ``c_arb_oldest_wins`` at that size. For any N it also gives at most
   N - 2 requests in class 1 or above, N - 3 in class 2 or above and N - 4 in
   class 3.

   The argument uses only these facts about ``rvr_arb``: one grant in every
   cycle with a request, to a request of the oldest class present, round robin
   from the pointer within that class, and a wait counter that clears when its
   request is served, grows by one in a lost cycle, holds while the request is
   low and stops at AGE_T3. The tasks ``arb2``, ``arb4`` and ``arb8`` prove it
   by k-induction on ``rvr_arb`` alone with every request free, so the TILE_DIM
   8 bound rests on its own proof at N = 8 and not on a lemma proved at
   TILE_DIM 2. What is taken from the tile is that it ties ``accept`` high and
   gives each column arbiter one request per pool. Both are written in
   ``rvr_tile_alloc`` independently of TILE_DIM, and ``tile2`` checks them in
   the tile at TILE_DIM 2 only.

   Note that a request loses at most TILE_DIM - 1 times in a row only while it
   stays up. A pick that fails its second check is dropped, its pool's wait
   count at the column arbiter holds, and the pool's next pick to the same
   column channel starts from that count. This is how a column request at
   TILE_DIM 4 can wait more than 3 cycles.

Column age wrapper
   ``fv_column_age`` connects ``rvr_tile_alloc`` to four-flit ``rvr_pool`` row
   pools as ``rvr_tile`` does, so the row pools are the RTL and not a contract.
   Each pool has six VCs, and VC v is of class v / 3 as in the router, so a
   column channel has six lanes. The row bus is free under the input port's
   contract: every VC sends whole packets of 1 to 9 flits on one output row and
   lane, and a pool is written only while it has a free slot. The column pools
   hold one reserved flit per lane and two shared flits, and the output returns
   only credits that the tile has taken. The small column pools only shorten
   the covers, because their states are those that the radix-16 pools reach
   while the output holds the other credits.

Row pools of the tile allocator
   The lane-turn wrapper replaces the row pools by their contract: a head stays
   until it is popped, the entry behind it moves up on a pop, the flits of a
   queue are whole packets on one lane (a ghost open bit and lane per queue,
   set by a popped header that is not a tail), and the entry behind a head is a
   header exactly when the head is a tail. Column credits come back only after
   they were taken. The induction needs helper invariants that tie the open
   packets to the busy lanes (an open packet's lane is busy, one open packet
   per lane, a busy lane has its open packet) and the column credit counts to
   the credits out.

Output credits
   The ghost follows the unit's one-cycle input register on the credit channel,
   so a credit message at the pins in cycle t counts in cycle t + 2, and a
   message in a cycle where link_up is low never counts. Credits are taken
   in the write cycle of each grant, from the take that the allocator decodes
   from its winner register (``out_take_rsv_vc``, ``out_take_shr``,
   ``out_take_len``). The ghost therefore keeps the credits of the cycle
   before with that cycle's message, and the credits of a cycle are that less
   the pending take. The only input contract is that the next router never
   holds more than 512 credits in one pool and that every VC map entry names
   one of the 12 VCs. VC exclusivity is stated with a ghost count per VC of
   packets written to it and not yet finished, which with the pending grant
   must stay at 0 or 1. The induction needs helper invariants of the winner
   register (one-hot, its (class, level) and pool folded from it, a one-hot
   shared shift, a take only when ``win_link_q`` is set), a pending VC that is
   not busy in its registers, a one-hot registered map and, per pool, the
   flags and the count against the ghost. The depth stayed at 3.

Whole packets at the link
   The ghost is one open bit per VC, set by a flit that is not a tail, cleared
   by a tail and cleared in every cycle where link_up is low, because the next
   router then drops its partial packets. The column pools are replaced by
   their contract: a queue head stays until it is popped, the popped flit
   appears at the pool output the cycle after, and the flits popped from one
   queue are whole packets with a header length from 1 to 9, whose header is
   also its tail exactly when its length is 1. The allocator ends a pending
   packet by its granted length, so the last condition, which the tile keeps,
   is part of the contract. The VC map is free. The induction needs helper
   invariants that follow the link state back through the output register and
   the pick register to the picks themselves: queue ownership matches the VCs
   busy in the merged view, an open queue is owned, and wherever the state the
   link has seen differs from the state of the picks, the packet in progress
   is already being dropped. Further invariants state the winner register, a
   pending VC that is not busy in its registers and a winner queue whose
   registered head is a header of the granted length. The depth stayed at 2. A bounded search of the same property
   on the whole unit with its real pools reached only 6 to 9 cycles in three
   minutes, which is why the pools are replaced. The yices solver did not
   finish the induction step in 15 minutes, so this task uses bitwuzla, which
   finishes it in about a minute.

Input credits
   The wrapper keeps, per pool, the credits the sender holds (credit messages
   sent while the link is up, minus flits the sender used), the flits
   allocated in the buffer and the pool size taken from ``cfg_rsv_vc`` at the
   last rising link_up with an empty buffer. A stray flit counts as one credit
   used by the sender and one pending return. The input contract is that
   link_rise is the rising edge of link_s1, that flits arrive only while the
   link is up, that the sender spends only credits it holds (a header's whole
   length, or one credit for a stray flit), that a header and a stray flit
   never come in the same cycle, that a header length is 1 to 9, and that the
   reader frees only allocated flits. A sender that breaks its
   credits is outside this proof. The ingress drops a header that does not
   fit, but it sees the free space, not the sender's credits.

Class 0 segment tags
   The wrapper drives every input of ``rvr_inport_order`` freely. It keeps
   the version and the configuration (the bank states and the two fields of
   ``OWN_ID``) one, two and three cycles back, so that for a decision in
   cycle n it knows what the route unit read in the first route cycle n - 2
   and whether that differs from cycle n - 3. Per VC the ghost holds the tag
   and version of the previous decision, the bank that the segment is bound
   to (a segment is bound by its first bank-bound decision, and one that
   steps starts unbound), the number of version steps
   since that decision's first route cycle (held at 128) and a bit for any
   configuration change since then. A configuration that changes and changes
   back counts as a change, because a bank can be opened, rewritten and
   closed between two decisions. The first decision of a VC after reset has
   no previous decision, so only the segment property is checked for it.

   For the one-entry property the wrapper adds an abstract destination, a
   drop bit and a table ``entries_s1`` of 4 destinations in two banks, given
   in the timing of the first route cycle. An entry names a port or no
   candidate. We assume that the table changes only where the version or the
   configuration changes at s1, because an entry is rewritten only while its
   bank is open and no decision reads an open bank. We also assume that a
   decision whose entry has no candidate is a drop, and that ``trk_c0_same``
   is set on a forwarded decision only where the other bank names the same
   port or none. Per VC and destination the ghost keeps the tag, bank and
   entry of the last forwarded decision, and a bit that is set when the VC
   takes another tag. A tag comes round again after 4,096 steps, so we compare
   only within one run of a tag, and the list manager's sticky bit covers the
   rest. The helper invariant says that, until the route state moves, the bank
   of that decision still holds its entry, and the other bank holds the same
   port or none, unless the segment is bound to the decision's bank.

   The input contract is the following:

   * the route version steps by at most one in a cycle, as ``ROUTE_VERSION``
     does (it grows by one in a cycle whatever meets in it),
   * ``trk_c0_version`` equals ``lnk_version`` two cycles earlier, because the
     route unit samples the version in the first route cycle and its pipeline
     does not stall,
   * a result comes only in the third cycle out of reset or later and names
     one of the 12 VCs.

   The first rule is what gives the 8-bit version its meaning. Because the
   count steps by one, it passes 128 versions past a decision before it can
   come back to the same value, and the guard bit of the unit fires there.
   The wrapper therefore counts steps, and a version equal after a whole turn
   must still take a new tag. A version that jumped by 128 or more at once
   would break the rule of the specification as well as the unit. The two
   other rules are checked in simulation (see below).

   The induction needs helper invariants, proved in the same run: the unit's
   copy of the configuration and its two change flags equal the wrapper's
   delayed copies, the delayed versions step by at most one, and for every VC
   with a previous decision the segment equals the ghost tag, the stored
   version and bank equal the ghost's, the version three cycles back is the
   stored version plus the step count while that count is below 128, and the
   guard bit is set exactly when the configuration has changed in the window
   or the count with the two latest steps reaches 128. The fence counts of the
   unit drive no tag and are removed from the proof. RADIX only sizes the
   departure inputs, and 4 is the size of the other proofs. The solver yices
   had not finished the induction step after 30 minutes, and bitwuzla takes
   5 s.

Row lane gate
   The proof runs on the list manager, because the row bus pins of
   ``rvr_inport`` sit behind the SRAM buffer and the route lookup. A flit
   leaves the read register (``lst_out_*_s5``) in a cycle in which it is valid
   and ``lst_rd_hold`` is low, and a held flit blocks every grant. The output
   stage of ``rvr_inport`` passes the flits that leave to ``inp_row_*_s6`` in
   that order with the same lane fields, so the wrapper follows the flits as
   they leave the read register. That last step is read from the RTL and is
   not part of the proof. ``rvr_inport_lane_chk`` checks the same properties
   at ``inp_row_*_s6`` in simulation. The ghost keeps per lane (input VC and
   tile column) an open bit, set by a header that is not a tail and cleared by
   a tail, and the output row, level and class of the header.

   Every input is free except for the contract of the re-route engine and the
   tracker, which the wrapper assumes:

   * a mark names the candidate that the lists offer in that cycle, as
     ``rvr_inport_reroute`` marks only ``lst_rr_cand_list`` and only while
     ``lst_rr_cand_valid`` is set,
   * a pop names a class 1-3 list whose head is marked, because the engine
     pops only the head it has marked,
   * an in-place update names a class 0 list whose head is marked, because the
     tracker updates in place only the re-route result of a class 0 head,
   * an append names one of the 36 lists and finds fewer than 16 packets in
     it, because every packet holds at least one buffer slot. Without this the
     packet count would wrap and a started list would look empty.

   Descriptors, sideband lookups, link and cut events, row credits, fences,
   session state, the live mask and the hold inputs are all free, so the proof
   covers any packet length, CRC outcome, cut, discard and credit state. The
   induction needs helper invariants, proved in the same run: a started list
   holds a packet, a marked head has not started, the flit in the read register
   is on one of the 24 lanes, and for every lane the ghost as it will be once
   that flit has left equals the lists' open packet with its row, level and
   class, where a tail in the read register leaves no list of its lane open.
   The run needs 0.17 GB. VCS is a constant of ``rvr_defs.vh``, so the lists
   cannot be made fewer than 36. RADIX 4 is the smallest size with two tile
   columns, and the 16-flit buffer narrows only the slot fields, which the gate
   does not read.

Quiesce with the output connected
   The controller and the VC allocator of output 1 run together, with the
   allocator's ``out_ql_active`` on the controller's activity input for that port
   and the controller's hold decoded per queue as ``rvr_outport`` does. The
   activity inputs of the other three outputs stay free, which the controller
   treats exactly as it treats output 1. The port VC map register of
   ``rvr_ctrl_ports`` is modelled in the wrapper: the controller's entry write
   lands on the edge after ``rcf_map_wr_valid_q``, and a software write of any
   map is taken only while no walk runs, as the register refuses it
   otherwise. The column arbiter is replaced by its contract (at most one
   pick per cycle, of a VC whose owner has a flit at its head), and the column
   pools by free head inputs. The ghosts are the held-cycle count, the held
   queues of the two previous cycles, the map of the previous cycle, and the
   entry and VC of the last swap. The previous cycle's grant is the
   allocator's winner register (``win_ql_q``), which must not name a queue held
   by the controller two cycles before, because the allocator registers the
   hold on entry. The swap property reads the allocator's ``queue_active_q``,
   which is set by a grant and cleared by the tail pick. Helper invariants tie
   the allocator's input and second copies of the hold and its input copy of
   the map to the ghosts. The held time is also counted at the output: the
   cycles in which the allocator's input copy of the hold is up, plus the
   controller's first held cycle, must fit in the largest clamped
   ``QUIESCE_BOUND`` in force while the controller held the port. The bound
   is a free input, so a bound written lower or higher during a hold is
   covered. The first cycle after reset, in which that copy resets to ones,
   is left out. The same count against the bound runs in simulation as
   ``a_output_held_time`` of ``rvr_reconf_chk``, from the controller's hold
   plus the cycle the output adds, in ``make test-reconf`` and every
   top-level test. With the swap and abort limits of the earlier RTL (the
   wait below the bound, the wait at the bound) a bounded run of this
   harness to depth 16 fails the held-time assertion in step 8.

Pool
   One write, chosen by the solver, carries the mark (all ones in data and
   sideband) and every other write carries zeros. The pool never looks at the
   data, so one arbitrary marked flit that leaves once, in its place, stands
   for every flit. The wrapper counts the flits of each queue and, for the
   marked flit, its queue and the number of flits ahead of it. The input
   contract is the pool's own: a write only with space left (the sender's
   credits), a pop only from a queue with a head. The helper invariants walk
   each list from its head and second registers through the next pointers,
   require every slot to be in exactly one list or in the free FIFO, and tie
   the stored sideband and data of every list position, the tail pointer and
   the free FIFO fill to the ghost counts. The small memories are mapped to
   flops for the proof (``memory_map``), because the list walk reads the
   next-pointer memory with addresses taken from itself. Without the helpers
   neither a bounded search (10 cycles in three minutes) nor ``abc pdr``
   (undecided after 15 minutes) came near a result.

Bound checkers in simulation
----------------------------

``make formal-sva`` builds the output port testbench at radix 4 and 16 and the
input port testbench with ``rvr_fv_arb_chk``, ``rvr_fv_outport_chk``,
``rvr_fv_inport_credit_chk``, ``rvr_fv_inport_lane_chk`` and ``rvr_fv_inport_order_chk`` bound in, and runs the tests of those
testbenches. In simulation the input contracts of the input credit proof are
assertions, so the simulation also checks that the ingress and the read side
keep them. The arbiter checker binds to every ``rvr_arb`` in those
testbenches, the VC allocator (N = 24 at radix 4) and the column arbiter
(N = 12) among them. The output port checker states the link property for the
whole unit with its real pools, which the formal proof replaces by their
contract. The pool checker ``rvr_pool_chk`` states the pool properties over a
queue model with the full data, and binds to every pool of the output port
and tile testbenches (``make formal-sva-pool`` runs ``test-outport`` and
``test-switch``). The quiesce properties that involve the allocator have no
bound checker yet, and only the bound itself (``a_quiesce_bound`` in
``rvr_reconf_chk``) runs in simulation.

``rvr_fv_inport_lane_chk`` binds to ``rvr_inport_lists`` and states the
properties of ``formal-inport_lane-prove`` on the read register and the gate
over the lists' open flags, in every run of ``make test-inport``. On a copy of
the RTL without the gate, the ``vc_mix`` case stops on ``a_fv_lane_header``
at 2,643 ns.

``rvr_fv_inport_order_chk`` binds to ``rvr_inport``, where the destination and
the route result are seen, and states the tag and binding properties of
``formal-inport_order-prove`` with the same ghost, and the input contract of
the proof as assertions (``a_fv_order_version_step``, ``a_fv_order_result``),
in every run of ``make test-inport``. It also checks ``a_fv_order_pair``: two
forwarded class 0 decisions of one VC and destination with one tag and no
other tag between them name one port, on the testbench's real tables. The segment
properties compare with registered copies of the cycle before rather than
``$past``, because with ``$past`` Verilator 5.052 reported ``a_fv_order_hold``
failing in the cycle after a decision on a correct unit. On a copy of
``rvr_inport_order.v`` whose tag ignores the bank, the ``c0_bank_step`` case
stops at 2,933 ns on ``a_c0_step`` of ``rvr_inport_segment_chk``, and run again
with ``+verilator+error+limit+20`` it fails ``a_fv_order_same`` and
``a_fv_order_tag`` in the same cycle. The 27 other cases pass on that copy. ``rvr_inport_segment_chk``
states the same rule from outside the unit, with the route state of the first
route cycle carried down the route pipeline instead of the contract.

``rvr_arb_age_chk`` states the column arbiter properties of
``formal-column-age`` (ranks, pointer, wait limit per rank, classes and their
counts) as concurrent SVA. It binds to every ``rvr_arb`` of the tile
testbenches (``make test-switch``) and checks an arbiter until it first leaves
a grant untaken. A column arbiter never does, so the column arbiters are
checked throughout, and a pool arbiter only until its first held pick. On a
copy of the RTL in which a lone grant leaves the round-robin pointer at its
reset place, ``make test-switch-quick`` stops on ``a_pointer`` of this checker
in the first RADIX 4 run, at a pool arbiter that had taken every grant so
far, while ``tb_parts`` passes.

Not covered
-----------

* The quiesce proof connects the allocator of one output, with the column
  arbiter and the pools replaced by their contracts and the map register
  modelled. That no input waits more than 256 cycles for a hold rests on that
  bound and on the microarchitecture, not on a proof of the whole router.
* The whole-packet property of the output port assumes that the column pools
  keep their contract. The pool is proved on its own at 4 slots and 2 queues,
  not at the sizes of the router (64 slots and 12 queues in a column pool).
* Of the input port only the credit return and the row lane gate of the list
  manager are proved. In the credit proof, allocation and freeing are free
  inputs under its contract. The ingress, the buffer, the re-route engine and
  the output stage between the read register and the row bus are in neither
  proof.
* The row lane gate is proved for safety only. That a header held on the gate
  is granted within AGE_T3 + NLISTS - 1 packets of the holding list is an
  argument from the arbiter, not a proof.
* The input credit proof runs with BUF_FLITS 128, the smallest power of two
  that holds the default reserved set of 12 VCs of 9 flits.
* Of class 0 ordering, the ordering unit's tag rule and the one-entry
  property over abstract tables are proved. The route unit's first-cycle
  timing and two-cycle pipeline, the rule that the bank check never calls two
  different ports bank-free, and the single hop state per input VC are the
  contract of that proof, not part of it. Of these, simulation checks the
  bank check against the route checker's own model of both banks
  (``a_same_bit``) and the pairing at the input port (``a_fv_order_pair``). The
  route-version fence in the list manager, which lets a packet into the
  switch only beside packets of its own tag, and the order of the switch and
  output are not proved.
* A column request of the tile in class 2 at radix 16 (TILE_DIM 4) is allowed
  by the service-order bound, and the arbiter alone reaches it at N = 4, but no
  run has reached it in the tile. The highest class reached there is class 1
  (``cover4``). An unguided cover of a wait of 8 at TILE_DIM 4, on an earlier
  form of ``fv_column_age`` with two VCs per pool, was stopped after 38
  minutes while it checked step 33. Whether class 1 or class 2 is the highest
  class at radix 16 is therefore not settled.
* Whether a column request of the tile reaches the oldest age class at radix
  64 is not shown. The service-order argument allows it there, for up to four
  of the eight requests, and no run was made at that size.
