Rovuma-RTR interface specification
===================================

Rovuma-RTR is a dragonfly router with RADIX ports, each with a 512-bit flit
channel and a credit channel in each direction, and one AXI4-Lite control port.
Everything runs on one clock, ``clk``, at 450 MHz (2.222 ns), so one flit per
cycle is 230.4 Gb/s per port. This document describes what can be seen at the
pins and through the registers. It is the reference for the testbench and the
transaction-level model, and it decides wherever the RTL and a test disagree.

The product build has RADIX 64 and 512-flit input buffers. The same RTL is
built at RADIX 16 with 128-flit buffers (layout) and at RADIX 4 with 128-flit
buffers (fast tests and formal proofs). Sizes below that depend on the build
are written with the parameter names ``RADIX`` and ``BUF_FLITS``.

Ports
-----

Per-port signals are packed vectors. Port ``p`` owns bits
``[p*W +: W]`` of a vector whose per-port width is ``W``.

.. list-table:: Top-level ports of ``rvr_router``
   :header-rows: 1
   :widths: 28 8 12 52

   * - name
     - dir
     - width per port
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside
   * - ``rvr_in_flit_valid``
     - in
     - 1
     - a flit is on the receive channel this cycle
   * - ``rvr_in_flit_data``
     - in
     - 512
     - flit contents
   * - ``rvr_in_flit_vc``
     - in
     - 4
     - virtual channel, 0 to 11
   * - ``rvr_in_flit_head``
     - in
     - 1
     - first flit of a packet (the header)
   * - ``rvr_in_flit_tail``
     - in
     - 1
     - last flit of a packet (set together with head on a one-flit packet)
   * - ``rvr_in_flit_pool``
     - in
     - 1
     - 0 reserved, 1 shared: the receive pool this flit was counted against
   * - ``rvr_in_flit_stomp``
     - in
     - 1
     - on a tail, the packet is known bad; ignored on other flits
   * - ``rvr_in_crd_valid``
     - out
     - 1
     - a credit message is on the credit channel this cycle
   * - ``rvr_in_crd_vc``
     - out
     - 4
     - VC of the credits (ignored by the sender for shared credits)
   * - ``rvr_in_crd_pool``
     - out
     - 1
     - 0 reserved credits of ``rvr_in_crd_vc``, 1 shared credits
   * - ``rvr_in_crd_count``
     - out
     - 10
     - number of flit credits, 1 or more
   * - ``rvr_in_vc_empty``
     - out
     - 12
     - bit v set when no packet received on VC v remains in the router; valid every cycle. Bit v reads 0 no later than the third cycle after an accepted header of VC v is on ``rvr_in_flit_*``, and may read 1 again from the cycle in which that packet's tail is on ``rvr_out_flit_*``
   * - ``rvr_out_flit_valid`` ... ``rvr_out_flit_stomp``
     - out
     - as the receive channel
     - transmit flit channel, same fields as ``rvr_in_flit_*``
   * - ``rvr_out_crd_valid``, ``rvr_out_crd_vc``, ``rvr_out_crd_pool``, ``rvr_out_crd_count``
     - in
     - 1, 4, 1, 10
     - credit messages from the next router's input
   * - ``rvr_out_vc_empty``
     - in
     - 12
     - VC-empty vector of the next router's input
   * - ``rvr_link_up``
     - in
     - 1
     - the link layer has a trained link
   * - ``rvr_link_en``
     - out
     - 1
     - the router allows the link to come up
   * - ``rvr_axi_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data (see below)
   * - ``rvr_irq_error``
     - out
     - 1 (not per port)
     - level, credit overflow, framing error or credit excess pending and enabled
   * - ``rvr_irq_link``
     - out
     - 1 (not per port)
     - level, a link came up or went down
   * - ``rvr_irq_reconfig``
     - out
     - 1 (not per port)
     - level, a reconfiguration finished or was aborted

The AXI4-Lite port has the usual channels with the ``rvr_axi_`` prefix:
``awvalid``, ``awready``, ``awaddr[15:0]``, ``awprot[2:0]``, ``wvalid``,
``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``, ``bready``,
``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[15:0]``, ``arprot[2:0]``,
``rvalid``, ``rready``, ``rdata[31:0]`` and ``rresp[1:0]``. ``awprot`` and
``arprot`` are ignored.

Link channels
-------------

The flit channel has no ready signal. The link layer sends a flit only when it
holds a credit for it, and the router accepts every flit that arrives while
``rvr_link_up`` is high. Flits of different VCs may interleave on the link.
The link delivers flits in the order they were sent, across all VCs, so a
header sent on one VC after a tail on another arrives after that tail. The
remap fence (see VC remap under traffic) relies on this. Flits
that arrive while ``rvr_link_up`` is low are ignored and return no credit.

The credit channel carries at most one message per cycle, with a VC, a pool
bit and a count of 1 to 1,023 flits. Reserved credits belong to one VC.
Shared credits belong to the port, so the VC field of a shared message carries
no meaning. ``rvr_in_vc_empty`` is driven every cycle. The link layer delays the
credit channel and the VC-empty vector by the same number of cycles, so the
vector stays in order with the credits. While the link is down, the link layer
keeps driving the last vector it received.

``rvr_link_en`` is low during reset, whenever the port's ``link_en``
register bit is clear, and while the port's input has four class 0 sessions
pending with its link down (see Class 0 order). After ``rvr_link_en`` falls,
the link layer takes ``rvr_link_up`` low at its own pace, and it does not
raise it while ``rvr_link_en`` is low. Its pace must be finite whatever the
far end does, because after a reset a port waits for that fall (see Reset).
The link layer keeps ``rvr_link_up`` low for at least four cycles after it
falls, and may raise it at any time after that while ``rvr_link_en`` is high.
A link joins two ends, and it trains only while
``rvr_link_en`` is high at both of them, so neither end sees ``rvr_link_up``
rise while the other end holds its link enable low. ``rvr_link_up`` can fall at any time, including in the middle of a
packet in either direction. The link layer must show every drop to both
ends, retrain only after both ends have seen the link down, and deliver no
flit or credit of a new link session to an end before that end's
``rvr_link_up`` has risen. Otherwise an advertisement can be lost and the
sender stays at zero credits. With f the first cycle in which
``rvr_link_up`` reads low, no flit leaves the port after cycle f, and no
credit message after cycle f + 1. A packet whose tail left by cycle f is not
counted as ``DROP_LINKDOWN``, and the link layer may lose it.

An input whose role is disabled still receives and routes what arrives
while its link is up. The role only takes the port out of the usable set as
an output. Software keeps ``link_en`` low on a port it does not use.

Packet format
-------------

A packet is one header flit followed by 0 to 8 payload flits (1 to 9 flits).
Bit ``i`` of a flit is bit ``i`` of ``*_flit_data``. Byte ``k`` of a flit is
bits ``[8k+7:8k]``.

.. list-table:: Header flit
   :header-rows: 1
   :widths: 18 16 66

   * - bits
     - field
     - meaning
   * - 4:0
     - terminal
     - destination terminal (endpoint) at its router
   * - 9:5
     - router
     - destination router within its group
   * - 19:10
     - group
     - destination group (0 to 1,023; a fabric uses up to 513)
   * - 21:20
     - class
     - traffic class 0 to 3
   * - 25:22
     - length
     - packet length in flits, header included, 1 to 9
   * - 31:26
     - reserved
     - sent as zero, not checked
   * - 63:32
     - routing word
     - rewritten by every router, see below; excluded from the CRC
   * - 479:64
     - header payload
     - end-to-end data, carried unchanged
   * - 511:480
     - CRC
     - on a one-flit packet, the packet CRC; otherwise header payload

The 20-bit destination endpoint is bits 19:0. It is read as group, router
and terminal, so every table index is a bit field.

.. list-table:: Routing word (header bits 63:32; bit numbers below are within the word)
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - meaning
   * - 1:0
     - phase
     - global hops taken so far, 0 to 2
   * - 2
     - local
     - a local hop has been taken in the current phase
   * - 3
     - nonmin
     - the packet follows a Valiant path; set once at the source router
   * - 13:4
     - Valiant group
     - intermediate group of a non-minimal packet
   * - 14
     - epoch
     - route table bank that the packet is routed with
   * - 18:15
     - hops
     - router-to-router links taken so far
   * - 20:19
     - hint
     - congestion level (0 to 3) of one global slot of the sending router, see Congestion hints
   * - 24:21
     - hint slot
     - the global slot that ``hint`` describes
   * - 25
     - fence
     - set on a class 0 header sent on a VC whose level was remapped away from another VC that has not drained yet (see VC remap)
   * - 29:26
     - fence VC
     - the VC that the level used before; zero when the fence bit is clear
   * - 31:30
     - reserved
     - sent as zero

An endpoint injects a packet with a routing word of zero. The hop type of the
next hop is not a header field of its own. It follows from the phase, the local
flag and the port role of the chosen output.

The tail flit (the header itself on a one-flit packet) carries the CRC-32 in
bits 511:480, least significant byte in byte 60. The CRC is the common CRC-32
of IEEE 802.3: polynomial 0x04C11DB7, reflected input and output, initial value
0xFFFFFFFF and final XOR 0xFFFFFFFF (the check value of the ASCII string
"123456789" is 0xCBF43926). It is computed over the bytes of the packet in
order, flit by flit and byte 0 first, with two changes: bytes 4 to 7 of the
header (the routing word) are taken as zero, and the four CRC bytes 60 to 63
of the tail are left out. A 9-flit packet therefore covers 8 x 64 + 60 = 572
bytes.

Credit protocol
---------------

Each input has a buffer of ``BUF_FLITS`` flits. A reserved pool of
``MAX_PKT`` = 9 flits belongs to each VC of the port's reserved set (register
``PORT_RSV_VC``, all 12 VCs after reset), and the rest of the buffer is the
shared pool. With every VC reserved, the shared pool is 404 flits at 512 and
20 flits at 128.

A sender allocates a whole packet before it sends the header. The packet uses
its VC's reserved credits when they cover its length and the shared credits
otherwise, and every flit of the packet carries the matching pool bit. The
receiving input allocates the packet's whole length from the pool named by
the header's pool bit when the header arrives. Space that a packet has
allocated counts as used until each flit is read out, so a packet that is cut
short still holds its whole length until the input has finished it. Each flit
slot that is freed returns one credit to the pool it came from. The input
returns credits as they free, at up to one message per cycle, and merges the
credits of one pool into one message where several are waiting.

When ``rvr_link_up`` rises, the input advertises its free space: one reserved
message for each VC of the reserved set that has free reserved flits, and one
shared message for the free shared flits. Credits that freed while the link
was down are part of the advertisement and are never sent twice.

The input sends the advertisement as one round over its 13 pools (12 reserved
and one shared). When some pool has space to advertise, the first message is
on ``rvr_in_crd_*`` in the third cycle after the first cycle in which
``rvr_link_up`` reads high (cycle r + 3 for a rise in cycle r). From then on
the input sends a message in every cycle, one pool after another, until every pool
that has credits to return has sent once, so the round is at most 13
messages in consecutive cycles. A credit freed during the round is added to
its pool. It goes out in that pool's message of the round when the pool has
not sent yet, and in a message after the round otherwise. A pool that had
nothing to advertise, because its reserved space was full, sends in the round
only when a credit of it frees before its turn. No pool sends twice in the
round, and no message comes between two messages of the round. Later frees
are returned as usual.

When ``rvr_link_up`` falls, the output sets every credit counter of the port
to zero. A credit message that arrives in the same cycle as the fall, or while
the link is down, is ignored. The input stops returning credits while the
link is down.

Credit conservation holds at every cycle while the link and both ends are
up and no credit overflow has happened. For each reserved VC, the reserved
credits held by the sender plus the reserved flits allocated in the input
plus the reserved flits and credits in flight equal 9. For the shared pool
the same sum equals the shared size. A packet counts by its whole length from
the moment the sender allocates it until its header is allocated in the
input, and from then on as allocated space.

The reserved space bounds what one VC alone can keep in flight. With all 12
VCs reserved at 512 flits, one VC can use its 9 reserved and 404 shared flits,
413 flits or 0.92 us, against 1.14 us for the credit round trip of a 100 m
cable and the pipeline. A single VC therefore reaches line rate on links up
to about 78 m and about 81% of line rate at 100 m. A port that carries fewer
VCs can reserve fewer and give the shared pool the difference (8 reserved VCs
give 440 flits to one VC).

Input framing and errors
------------------------

The input follows each VC's packet framing with the header's length. The
table gives the outcome of every case. An event with a code is counted in the
event totals (see Statistics).

.. list-table:: Input outcomes
   :header-rows: 1
   :widths: 40 45 15

   * - case
     - outcome
     - event
   * - header whose length fits the free space of the pool named by its pool bit
     - accepted, whole length allocated
     - none
   * - header whose length does not fit its pool
     - the whole packet (header and the flits that follow on that VC up to the tail or the length) is dropped without storing it; no credit is returned for it; error interrupt. The packet counts ``DROP_OVERFLOW`` alone, whatever framing faults its flits carry. A header that arrives on the VC before the dropped packet's tail or length ends the drop, counts ``FRAMING`` and is then handled as a header
     - ``DROP_OVERFLOW``
   * - header with length 0 or above 9
     - the flit and the flits that follow on that VC until the next header are stray
     - ``FRAMING`` per flit
   * - flit without head on a VC with no packet in progress
     - stray: discarded, its credit returned to the pool named by its pool bit, error interrupt
     - ``FRAMING``
   * - header on a VC whose packet is not finished
     - the unfinished packet is cut short and finished with fillers (below); the new header is then handled as a header
     - ``FRAMING`` and ``STOMP_FILL``
   * - tail bit set before the packet's length is reached
     - the flit is stored, the packet is cut short and finished with fillers
     - ``FRAMING`` and ``STOMP_FILL``
   * - flit at the packet's length without the tail bit
     - the flit is stored as the tail, and the tail leaves stomped
     - ``FRAMING`` and ``STOMP_FILL``
   * - ``rvr_link_up`` falls while a packet is partly received
     - the packet is finished with fillers
     - ``STOMP_FILL``
   * - tail with the stomp bit set
     - forwarded with the stomp bit; its CRC is not checked
     - ``STOMP_ARRIVED``
   * - tail CRC fails and the header has not been read toward the switch
     - the packet is dropped
     - ``DROP_CRC``
   * - tail CRC fails after the header has been read toward the switch
     - the tail leaves with the stomp bit set
     - ``STOMP_CRC``

Which of the last two applies depends on timing inside the router. The
testbench accepts either for a packet whose CRC was corrupted, provided
exactly one of them happens.

A packet that is finished with fillers leaves the router with its full
length. Fillers are flits of all-zero data sent in place of the missing
flits, and the last flit leaves with the tail and stomp bits set. A packet
cut short after its tail was received but before it was read is not affected.

Routing
-------

A router knows its own group and router numbers (register ``OWN_ID``) and the
role of each port: terminal, local, global or disabled. A port is usable when
its ``enable`` bit is set, its role is not disabled and its link is up. The
candidate sets hold every usable port except one whose role change is pending
(see Role change under traffic), and ``PORT_STATUS`` bit 1 shows whether a
port is in them.

The target group is the Valiant group while a non-minimal packet is in
phase 0, and the destination group otherwise. The rule is applied as written
even when the Valiant group is our own group, which a correct source never
produces. The candidates come from one
table, read in the bank named by the packet's epoch:

* target group other than our own: the group table entry of the target group
  (up to 4 candidates, each a port and the global slot it reaches at the next
  router);
* our own group, destination router other than our own: the router table
  entry of the destination router (up to 4 ports);
* our own router: the terminal table entry of the destination terminal (one
  port).

A candidate is legal when it is valid, its port number is below ``RADIX``,
the port is in the candidate sets and the hop is allowed by escalation:

* a hop to a local port is allowed when the local flag is clear;
* a hop to a global port is allowed when the phase is below 1 for a minimal
  packet and below 2 for a non-minimal packet;
* a hop to a terminal port is allowed only when the destination group and
  router are our own.

The output is one of the legal candidates, chosen by the routing mode of the
packet's class (see Adaptive selection). Class 0 always uses deterministic
minimal routing. Each routing decision uses the mode that its header sampled
in the first route cycle, so a change of mode takes effect between two
headers and one decision never mixes two modes. A packet with no legal
candidate is contained (below).

The level of a hop is the packet's phase before the hop. The packet leaves on
the VC that the output's map gives for its (class, level), entry
``class*3 + level`` of ``PORT_VC_MAP``. Every hop moves to a higher channel
in the order local level 0, global level 0, local level 1, global level 1,
local level 2, terminal, so no cycle of channel dependencies can form,
whatever the tables hold, as long as every physical VC of a port carries one
level only. The control plane refuses a map that gives two levels one VC.

On the way out, the router rewrites the routing word. The hop count grows by
one on a local or global hop and stays at 15 once it gets there. A local hop sets the local flag. A global hop
adds one to the phase and clears the local flag. A terminal hop leaves them
unchanged. The epoch bit is the bank the packet was routed with. The nonmin
flag and Valiant group are carried unchanged, except at the source decision
of Adaptive selection, which may set them. The input writes the hint fields as
zero, and an output on a local port may then fill them in (see Congestion
hints).

Adaptive selection
------------------

Each class has a routing mode, set in ``CLASS_MODE``. Class 0 is always
deterministic and minimal, whatever the register holds. ``CLASS_MODE`` resets
to zero, so every class is deterministic after reset.

.. list-table:: Routing modes
   :header-rows: 1
   :widths: 8 20 72

   * - mode
     - name
     - choice
   * - 0
     - deterministic
     - the first legal minimal candidate in circular order from the hash slot
   * - 1
     - minimal adaptive
     - the legal minimal candidate of least cost
   * - 2
     - UGAL
     - at the source decision, minimal or non-minimal by the UGAL rule below; at every other hop, the legal candidate of least cost
   * - 3
     - Valiant
     - at the source decision, non-minimal whenever a legal Valiant candidate exists; at every other hop, the legal candidate of least cost

The hash slot is the XOR of the ten 2-bit slices of the destination endpoint.
Ties in cost go to the first of the tied candidates in circular order from the
hash slot, so with equal costs every mode picks what the deterministic mode
picks. For example, a destination with hash slot 2 whose legal candidates 0, 1
and 3 all cost 1 goes to candidate 3. The minimal candidates are the ones
listed under Routing. The mode is read once per decision, in the first route
cycle, so a mode write that meets a packet's decision applies either wholly or
not at all.

Source decision
~~~~~~~~~~~~~~~

The choice between a minimal and a non-minimal path is made once, at the
source decision, and written into the header. A decision is a source
decision when all of these hold:

* the input's role is terminal;
* the routing word has phase 0 and the nonmin flag clear;
* the destination group is not our own group;
* the class mode is UGAL or Valiant.

At every other router the nonmin flag and the Valiant group are followed as
received, and the packet is never offered a Valiant candidate again.

At a source decision the router also offers up to four Valiant candidates.
They are the group table entry of one intermediate group ``v`` (the prefetch
entry, see the microarchitecture), filtered by the same legality rules as a
non-minimal packet in phase 0. The set is empty when no entry is held, when
the entry was read from a bank other than the one that routes the packet,
when ``v`` is our own group or when ``v`` is the destination group.

With ``M`` the least cost among the legal minimal candidates and ``V`` the
least cost among the legal Valiant candidates, the packet goes non-minimal when

* UGAL mode: a legal Valiant candidate exists and either no minimal
  candidate is legal or ``M > 2*V + bias``, where ``bias`` is the class's
  field of ``CLASS_BIAS`` (unsigned);
* Valiant mode: a legal Valiant candidate exists.

A packet that goes non-minimal takes the least-cost legal Valiant candidate,
and the routing word leaves with nonmin set and Valiant group ``v``, besides
the usual rewrite of the hop. Otherwise it takes the least-cost legal minimal
candidate, with nonmin clear. When every Valiant candidate is filtered out,
the packet goes minimal. When no candidate of either set is legal, the packet
is contained, and its minimal entry alone decides between ``DROP_DISABLED``
and ``DROP_NOROUTE`` (see Containment). For example, with ``bias`` 0, ``M`` = 3 and
``V`` = 1 the packet stays minimal (3 is not above 2), and with ``M`` = 4 it
goes non-minimal. A bias of 7 or more keeps UGAL minimal whenever a minimal
candidate is legal.

A source decision that sends a packet non-minimal reports ``NONMIN`` on the
route event output in the cycle of its result. A re-route of a waiting packet
makes a new decision from the header as received but reports no ``NONMIN``,
just as it reports no ``RESTAMP``. The two events never meet, because a
re-stamp needs an input that is not terminal.

Cost
~~~~

The cost of a candidate is a number from 0 to 6: the occupancy level of its
output for the packet's class, plus the stored hint of the candidate's global
slot when the candidate's port is local and the candidate comes from the group
table. Deterministic mode treats every cost as 0.

The occupancy level of output ``o`` for class ``c`` is taken from the credits
``o`` holds for the next router: ``held`` is the shared credits plus the
reserved credits of the three VCs that ``o``'s map gives to class ``c``. The
level is the number of the thresholds ``T1``, ``T2`` and ``T3`` of register
``OCC_THRESH`` that ``held`` is below, so 0 means room and 3 means nearly
full. An output whose link is down holds no credits and reads 3, and it is
unusable anyway. The level that a decision uses was computed from the credit
counters three cycles before the decision's first route cycle, and from the
map that ``PORT_VC_MAP`` held four cycles before it.

The counters do not follow the pins exactly. An output takes a packet's
whole length from its counter when it grants the packet a VC, and the
counter shows it two cycles before the header appears on ``rvr_out_flit_*``
(more when other VCs of the port are sending). A credit message is added two
cycles after it appears on ``rvr_out_crd_*``. For a header on
``rvr_in_flit_*`` in cycle t, whose first route cycle is t + 1, ``held`` is
therefore the credits received on the pins up to cycle t - 4, less every
packet whose header has appeared on the output pins by cycle t, or that
will appear later but was granted by cycle t - 3. Because a grant is seen
earlier and a credit later than at the pins, ``held`` can be lower than any
count that the pins show in the cycles around t. For example, with ``T3`` =
35, an output that holds 39 credits and sends a 5-flit header in cycle 100
while a 1-credit message arrives in the same cycle reads 35 at the pins from
cycle 100 on, but its counter holds 34 in cycles 98 to 101, so a header that
arrives in cycle 100 sees level 1.

Congestion hints
~~~~~~~~~~~~~~~~

The hint of global slot ``s`` of a router is the highest occupancy level, over
the four classes, of its global ports whose ``PORT_CFG`` slot number is ``s``,
and 0 when it has no such port. When ``HINT_CFG.send`` is set, an output whose
role is local writes the hint of one slot and that slot's number into the
hint fields of every header it sends. The slot number starts at 0 after reset
and moves on by one, modulo 16, after each header sent on that port, whatever
the port's role and the send bit. Outputs
of other roles, and every output while ``send`` is clear, send the hint fields
as the input wrote them (zero).

An input whose role is local keeps a vector of 16 hints, one per global slot
of the neighbour. The hint fields of every header it receives while its link
is up overwrite the named slot. A stored hint reads as 0 once ``HINT_CFG.age``
cycles have passed since it was stored, and every stored hint is cleared
after reset and when the link goes down. An age of 0 therefore turns the use
of hints off.

Adaptive registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0060
     - ``HINT_CFG``
     - RW
     - 0x0000_0400
     - [11:0] age, lifetime of a stored hint in cycles; [16] send, insert hints on local outputs
   * - 0x0064
     - ``OCC_THRESH``
     - RW
     - see below
     - [9:0] ``T1``, [19:10] ``T2``, [29:20] ``T3``, occupancy thresholds in flit credits

``OCC_THRESH`` resets to ``k*(BUF_FLITS-81)/4`` for ``Tk`` (rounded down),
which is a quarter, a half and three quarters of the credits an output holds
for one class toward an idle peer of the same build with every VC reserved.
At 512 flits that is 107, 215 and 323, and at 128 flits 11, 23 and 35.
Software sets the thresholds for the peer's buffer. Offsets 0x0068 to 0x007F
hold no register.

Containment
-----------

A packet is contained when it cannot go on. It is read out of the input buffer
at line rate, never enters the switch, and is counted with its reason.

.. list-table:: Containment
   :header-rows: 1
   :widths: 45 20 35

   * - case
     - event
     - note
   * - no legal candidate, at least one counted candidate, and every counted candidate on a switched-off port
     - ``DROP_DISABLED``
     - counted candidates are defined below
   * - no legal candidate otherwise
     - ``DROP_NOROUTE``
     - also an invalid or empty entry, an entry with no counted candidate, and one with a counted candidate on a port that is only down
   * - arrives over a global port in a group that is neither its Valiant group (non-minimal in phase 1) nor its destination group
     - ``DROP_MISROUTE``
     - checked only at global inputs
   * - hop count on arrival above ``HOP_LIMIT``
     - ``DROP_HOPLIMIT``
     - checked first
   * - header whose epoch names an open bank
     - ``RESTAMP``
     - routed with the active bank and re-stamped; never dropped

A packet with no legal candidate is dropped with ``DROP_DISABLED`` or
``DROP_NOROUTE``, decided from the candidates of the entry that its lookup
reads (see Routing). A candidate is counted when it is valid, its port number
is below ``RADIX`` and escalation allows a hop to the role of its port,
whatever the state of the port's link. A port whose role is disabled has no
hop type and is always counted, for any packet whatever its phase and local
flag. A stale table entry that names a port disabled since reset therefore
gives ``DROP_DISABLED``, not ``DROP_NOROUTE``. The role is the one the route
lookups see, so a port with a role change pending is judged under its old
role. A port is switched off while its ``enable`` bit is clear, its role is
disabled or a role change is pending on it. A port that is only down is not
switched off, so a counted candidate on it makes the drop ``DROP_NOROUTE``.

For example, take a router table entry that holds local port 21 and terminal
port 36, and a packet for that router with the local flag clear. The entry is
read only for a destination router other than ours, where escalation never
allows a terminal hop, so port 36 is never counted. While port 21 is switched
off the packet is dropped with ``DROP_DISABLED``, and while it is only down
with ``DROP_NOROUTE``. The same packet with the local flag set is dropped
with ``DROP_NOROUTE`` while port 21 has its ``enable`` bit clear, has a role
change pending or is only down, because escalation rules out the local hop
and no candidate is counted. If port 21 is switched off by a write of role
disabled instead, it counts for this packet as well, and the packet is
dropped with ``DROP_DISABLED``. A minimal packet in phase 1 whose entry holds
a global port and a port with role disabled is dropped with
``DROP_DISABLED``, because the disabled port is counted while the global hop
is not allowed.

At a source decision only the minimal entry is counted. The Valiant candidates
of the prefetch entry never are, so a source decision with no legal candidate
in either set is dropped with the code that its minimal entry gives alone.

The live set is the set of usable ports. A packet that waits at its input is routed again there when
its output leaves the live set, that is when the output's ``enable`` bit is
cleared, its role is made disabled or its link goes down. A pending role
change keeps the port live, so it routes no waiting packet again, although
the port is switched off for new headers (see Role change under traffic). A
re-route is judged by the same rule, from the header as received, and counts
one ``REROUTE`` whatever its result. The hop-limit and misroute checks are
not made again, so such a packet is dropped only with ``DROP_DISABLED`` or
``DROP_NOROUTE``. The state that a re-route sees is bounded in Requests that
meet.

Epochs and table banks
----------------------

Each table has two banks, and the bank that routes a packet is its epoch bit.
A bank is active, standby or open. Exactly one bank is active, and after
reset bank 0 is active and bank 1 is standby, both with every entry invalid.
A header that arrives on a terminal port is stamped with the active bank.
A header from another router keeps its epoch if that bank is active or
standby, and is routed with the active bank and re-stamped if its bank is open.
A packet keeps one bank for its whole decision in a router.

Software opens a bank, writes it, and closes it, which makes it standby.
Commit makes the standby bank active and the old active bank standby. A
commit takes effect at the next header on each input. A packet whose header
has been routed keeps that result.

.. list-table:: Bank commands (register ``BANK_CMD``)
   :header-rows: 1
   :widths: 20 40 40

   * - command
     - allowed when
     - result
   * - open bank b
     - b is standby
     - b is open; headers of epoch b are re-stamped from now on
   * - close bank b
     - b is open
     - b is standby
   * - commit
     - the other bank is standby
     - it becomes active, the old active bank standby; the route version grows by one

A refused command returns SLVERR and changes nothing. Table entries can be
written and read only in an open bank.

Class 0 order
-------------

Class 0 packets that enter on one input port and VC and go to one destination
leave the router in the order they arrived, through every change of the
candidate sets, every bank command and ``OWN_ID`` write, and whatever epochs
their headers carry. An endpoint must send its class 0 packets for
one destination on one VC, so the order holds from end to end for each source
and destination. The route version is an 8-bit count of
candidate-set changes and commits (register ``ROUTE_VERSION``). Each input VC tags every
class 0 route decision with a segment number. The segment moves on when the
route version has stepped since the VC's previous class 0 decision, however
many steps that was, when a bank has changed state or ``OWN_ID`` has changed
value since then, or when the two banks would send the packet to different
outputs and the segment already holds such a decision routed with the other
bank. A header from another router is routed with the bank of its epoch, so
headers of one VC can be routed with both banks in one route version. Those
for a destination that both banks send to one output stay in one segment, so
a VC whose class 0 decisions take no step keeps its rate with headers of
either epoch. An input lets a class 0 packet into the switch only when
every older class 0 packet of its VC that is still in the switch carries the
same tag. A class 0 packet whose output left the live set while it waited
(``enable`` cleared, role made disabled or link down, see Containment) is
routed again in its place in the queue. A pending role change routes no
packet again. Classes 1 to 3 carry no order.

The order is also kept across link sessions. A class 0 packet of input p is
gone when it has left through an output, been dropped at an output, or been
dropped at the input. At every rise of ``rvr_link_up`` of port p at which
some class 0 packet accepted by input p is not yet gone, the input opens a
session, whose target is the number of class 0 headers that it has accepted
so far on all VCs together (a header dropped for overflow, or a stray or
bad-length one, is not counted). The session is pending until that many
class 0 packets of p are gone. A class 0 header that input p accepts while a
session is pending belongs to the newest pending session and is held: it
does not enter the switch, and is not dropped at the input either, before
that session is no longer pending. Sessions stop pending in the order they
were opened. Once a held packet has been let go it stays free. This holds
whatever VC map the router at the other end came back with, so it covers a
reset of that router and a map written there with link enable clear. Such a
write can move a class 0 entry only while the link is down (see the per-port
registers), so the packets of the old map are all of an earlier session. For
example, if input 4 has accepted 120 class 0 headers, 115 of them are gone
and its link goes down and up, the class 0 packets of the new session on
every VC wait until 120 are gone. A rise with every earlier class 0 packet
gone opens no session and holds nothing.

At most four sessions of one input are pending at a time. When
``rvr_link_up`` of port p falls while four sessions of input p are pending,
the router keeps ``rvr_link_en`` of port p low from the second cycle after
the fall until one of them is no longer pending. The link cannot come up
again at either end before then, so every rise finds room for its session and
the order holds for any number of link drops. The far end must stay down as
well, because a far end that came up on its own would count the port as
usable with no credits and wait for it instead of dropping. The next router sees the link down for
that time and drops or re-routes what it holds for the port, as it does at
any link drop. For example, if input 4 has four sessions pending and its
link falls, ``rvr_link_en`` of port 4 stays low until the class 0 packets
that the oldest session waits for have gone, and only then may the link
layer train the link again.

Reset
-----

``rst_n`` is asserted asynchronously and released through a synchronizer.
While it is asserted and for two cycles after it is released, every
``rvr_link_en`` is low, no credit is sent, every AXI ready and response valid
signal (including ``bvalid`` and ``rvalid``) is low and arriving flits are
ignored. After release every register holds its reset value, and the first AXI
access after release completes normally. After reset the router clears its
group tables, which takes 1,024 cycles. Until ``BANK_STATUS.init_done`` is set,
``rvr_link_en`` stays low and table commands return SLVERR. Register accesses
work at once. From then on each link-enable output follows its ``link_en``
register bit (all clear after reset), except while the port waits for its link
to go down as described below.

A reset in the middle of traffic loses every packet inside the router. The
link enables fall with ``rst_n``, so the link layer takes every link down. The
neighbours drop their credits, and each link comes back as a new session that
opens with a full advertisement.

The link layer takes a link down at its own pace, so a link can still be up
when reset ends. Its flits and credits belong to a session whose state the
reset has cleared, so the port counts such a link as down until it has seen
``rvr_link_up`` low. Let d be the first cycle, from the third cycle after
release on, in which ``rvr_link_up`` of the port reads low. Up to and including
cycle d the port:

* ignores every arriving flit, returns no credit for it and counts it in no
  counter,
* sends no credit message and no flit, and ignores every credit message,
* is in no live or candidate set, and reads 0 in ``PORT_STATUS`` bits 0 to 2
  and in ``PORT_RCF`` bits 16 to 29,
* sets no ``LINK_EVENT`` bit and neither ``IRQ_STATUS`` bit 2 nor bit 8, at
  release or when the link falls,
* keeps ``rvr_link_en`` low.

``rvr_link_en`` can rise from cycle d + 2, when ``init_done`` and the
``link_en`` bit allow it. The next rise of ``rvr_link_up`` is an ordinary rise.
It sets the port's ``LINK_EVENT`` bit, starts a new link session and is
answered with a full advertisement, and credit conservation holds again from
that rise. A link
that is down when reset ends reads low in the third cycle after release, so for
it nothing changes. Everywhere else in this document the link state of a port,
and each rise or fall of ``rvr_link_up``, means the link as the port counts it.

For example, ``rst_n`` is low for one cycle, and the link layer takes
``rvr_link_up`` low 12 cycles after ``rvr_link_en`` falls. The link is then
still up for about ten cycles after release. The port sends nothing in that time and
ignores what arrives, while the far end, which will see the link fall, keeps
the credits of the old session until then and zeroes them at the fall. Once
software sets ``link_en`` after ``init_done``, the link trains again and the
port advertises its whole buffer to a neighbour that holds no credit for it.
A link layer that never takes the link down keeps the port out of service,
and ``PORT_STATUS`` reads as for a link that is down.

Registers
---------

All registers are 32 bits at 4-byte aligned byte addresses. The two low
address bits are ignored, so any byte address inside a register names that
register. Writes honour ``wstrb`` byte by byte, except that command registers
(``BANK_CMD``, ``TBL_CMD``, ``STATS_CTRL``) act only on a write with all four
strobes set. Unused bits read as zero and ignore writes. A read of a
write-only register returns zero with OKAY.

Where a rule below names the cycle of a register access, it is the cycle in
which the register file takes the access. That is the cycle after the later of
a write's address and data handshakes, and the cycle after a read's address
handshake, when no earlier access of the same kind is waiting and the
response channel has room. A read returns the register as it stands in that
cycle, and a write acts on the edge at its end.

The map is divided into ranges. An address inside a range that holds no
register answers like an address outside every range.

.. list-table:: Address ranges
   :header-rows: 1
   :widths: 26 74

   * - byte offsets
     - contents
   * - 0x0000 to 0x005F
     - global registers, interrupts and statistics control
   * - 0x0060 to 0x007F
     - adaptive routing settings
   * - 0x0080 to 0x00FF
     - reconfiguration commands and status
   * - 0x0100 to 0x01FF
     - event totals over every port
   * - 0x1000 to 0x17FF
     - per-port registers, 0x20 bytes for each port p below ``RADIX`` at 0x1000 + 0x20*p
   * - 0x4000 to 0x7FFF
     - per-port statistics, 0x100 bytes for each port p below ``RADIX`` at 0x4000 + 0x100*p

Every access receives exactly one of the responses below. A refused write
changes nothing, and a refused read returns zero.

.. list-table:: Responses
   :header-rows: 1
   :widths: 60 12 28

   * - access
     - response
     - rdata
   * - read or write of a register, accepted
     - OKAY
     - register value
   * - read of a write-only register
     - OKAY
     - zero
   * - read or write of an address that holds no register, including every per-port address of a port at or above ``RADIX`` and every unused offset inside a range
     - DECERR
     - zero
   * - write of a read-only register (every statistics counter and event total among them)
     - DECERR
     - 
   * - write of a command register with any strobe clear
     - SLVERR
     - 
   * - command or field value that is refused (listed with each register)
     - SLVERR
     - 

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x52565231
     - block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - [7:0] RADIX, [19:8] BUF_FLITS, [23:20] number of VCs (12)
   * - 0x0008
     - ``OWN_ID``
     - RW
     - 0
     - [9:0] own group, [20:16] own router
   * - 0x000C
     - ``HOP_LIMIT``
     - RW
     - 5
     - [3:0] largest hop count accepted on arrival
   * - 0x0010
     - ``QUIESCE_BOUND``
     - RW
     - 256
     - [8:0] remap quiesce bound in cycles; a value above 256 acts as 256 and one below 4 as 4
   * - 0x0014
     - ``CLASS_MODE``
     - RW
     - 0
     - [2c+1:2c] routing mode of class c (0 deterministic, 1 minimal adaptive, 2 UGAL, 3 Valiant); class 0 bits read as zero, and a write that would set them is refused with SLVERR and changes nothing
   * - 0x0018
     - ``CLASS_BIAS``
     - RW
     - 0
     - [8c+7:8c] UGAL bias of class c, unsigned
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] credit overflow, [1] framing error, [2] link change, [3] reconfiguration abort, [4] reconfiguration done, [5] credit excess, [6] role change done, [7] role change abort, [8] peer reserved miss
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x0028
     - ``ROUTE_VERSION``
     - RO
     - 0
     - [7:0] route version
   * - 0x002C
     - ``STATS_CTRL``
     - WO
     - 
     - [0] clear every event total, [1] clear the counters of every port, [2] clear the counters of the port in [21:16]
   * - 0x0030
     - ``BANK_CMD``
     - WO
     - 
     - [1:0] command (1 open, 2 close, 3 commit), [4] bank for open and close
   * - 0x0034
     - ``BANK_STATUS``
     - RO
     - 0x0000_0004
     - [1:0] state of bank 0, [3:2] state of bank 1 (0 active, 1 standby, 2 open), [4] active bank, [8] init_done
   * - 0x0038
     - ``TBL_ADDR``
     - RW
     - 0
     - [9:0] entry index, [17:16] table (0 group, 1 router, 2 terminal), [20] bank
   * - 0x003C
     - ``TBL_DATA0``
     - RW
     - 0
     - entry bits 31:0
   * - 0x0040
     - ``TBL_DATA1``
     - RW
     - 0
     - [11:0] entry bits 43:32
   * - 0x0044
     - ``TBL_CMD``
     - WO
     - 
     - 1 write the entry at ``TBL_ADDR`` from ``TBL_DATA``, 2 read it into ``TBL_DATA``
   * - 0x0048
     - ``ERR_CAPTURE``
     - RO
     - 0
     - [5:0] port of the first error since the error bits were cleared, [11:8] its event code, [31] valid
   * - 0x0050
     - ``LINK_EVENT0``
     - W1C
     - 0
     - bit p set when ``rvr_link_up`` of port p rises or falls, ports 0 to 31
   * - 0x0054
     - ``LINK_EVENT1``
     - W1C
     - 0
     - the same for ports 32 to 63 (bit p-32)
   * - 0x0058
     - ``CRD_EXCESS0``
     - W1C
     - 0
     - bit p set when output p discards excess credits, ports 0 to 31
   * - 0x005C
     - ``CRD_EXCESS1``
     - W1C
     - 0
     - the same for ports 32 to 63 (bit p-32)
   * - 0x0100 + 8e
     - ``EVT_TOTAL[e]``
     - RO
     - 0
     - 64-bit total of event code e over every port, low word at +0, high word at +4

Bits of ``LINK_EVENT`` and ``CRD_EXCESS`` for ports at or above ``RADIX``
read as zero. At ``RADIX`` 32 or below, ``LINK_EVENT1`` and ``CRD_EXCESS1``
still exist and read as zero.

``BANK_STATUS`` after reset reads bank 0 active (0), bank 1 standby (1), so
bits [3:0] are 0x4, and bit 8 sets once the tables are clear. A ``BANK_CMD``
write with command 0 is refused with SLVERR, and commit ignores the bank bit.
Bank commands do not wait for ``init_done``.

A ``TBL_CMD`` write completes (its B response is sent) only after the table
operation has finished, so a read of ``TBL_DATA`` after a read command returns
the entry. A table command is refused with SLVERR when the bank named in
``TBL_ADDR`` is not open, when the table field is 3, when the index is out of
range for the table (above 31 for the router and terminal tables), or before
``init_done``. A ``TBL_CMD`` value other than 1 or 2 is refused with SLVERR.
Entries are written to every input's copy of the table and read back from
port 0's copy.

A ``STATS_CTRL`` write may set any of bits 2:0 together, and a write with all
three clear does nothing and returns OKAY. A write with bit 2 set and a port
field at or above ``RADIX`` is refused with SLVERR, and then none of its
clears is done.

``EVT_TOTAL[e]`` exists for the event codes e = 1 to 15, at 0x0108 to 0x017F.
Offsets 0x0100 to 0x0107 and 0x0180 to 0x01FF hold no register.

.. list-table:: Table entries (``TBL_DATA1``:``TBL_DATA0`` bits)
   :header-rows: 1
   :widths: 18 82

   * - table
     - layout
   * - group
     - four candidates k = 0 to 3 at bits [11k+10:11k]: [11k+5:11k] port, [11k+9:11k+6] global slot at the next router, [11k+10] valid
   * - router
     - four candidates k = 0 to 3 at bits [7k+6:7k]: [7k+5:7k] port, [7k+6] valid
   * - terminal
     - [5:0] port, [6] valid

A read command sets every bit of ``TBL_DATA0`` and ``TBL_DATA1`` outside the
table's layout to zero.

.. list-table:: Per-port registers, at 0x1000 + 0x20*p for port p below RADIX
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - +0x00
     - ``PORT_CFG``
     - RW
     - 0
     - [1:0] role (0 disabled, 1 terminal, 2 local, 3 global), [4] enable, [5] link_en, [11:8] global slot number of this port
   * - +0x04
     - ``PORT_RSV_VC``
     - RW
     - 0xFFF
     - [11:0] reserved VC set of this input; takes effect at the next rising ``rvr_link_up`` at which no flit is allocated in the input's buffer (until then the previous set stays in force)
   * - +0x08
     - ``PORT_VC_MAP0``
     - RW
     - 0x76543210
     - map entries 0 to 7, 4 bits each; entry i = class*3 + level holds the output VC
   * - +0x0C
     - ``PORT_VC_MAP1``
     - RW
     - 0x0000BA98
     - [15:0] map entries 8 to 11
   * - +0x10
     - ``PORT_STATUS``
     - RO
     - 0, [27:16] live
     - [0] link up, [1] in the candidate sets (usable and no role change pending, see Routing), [2] link enable (the ``PORT_CFG`` bit once ``init_done`` is set and, after a reset, once the link has been seen down, see Reset; the hold of the session rule shows only as a link that stays down), [3] role change pending, [27:16] VC-empty vector received from the next router (live, so it reads the neighbour's value rather than zero after reset)
   * - +0x14
     - ``PORT_RCF``
     - RO
     - 0x8
     - remap state of the output (see VC remap under traffic)
   * - +0x18
     - ``PORT_DS_POOL``
     - RW
     - 0x0FFF_0194
     - [9:0] shared pool size of the next router's input (404), [27:16] its reserved VC set; the limits for credit excess and the remap fence

A write of ``PORT_RSV_VC``, ``PORT_VC_MAP0``, ``PORT_VC_MAP1`` or
``PORT_DS_POOL`` is refused with SLVERR while the port's ``link_en`` bit is
set, and a write of the first three also while a remap runs. A map write is
also refused with SLVERR while a remap fence of the port is set, whatever
entries it moves. It is refused as well when the resulting map gives one VC
to two different levels, or maps any entry to VC 12 to 15, or uses a VC that
is not in the reserved set of the port's ``PORT_DS_POOL`` (bits 27:16), or
moves a class 0 entry off a VC a while the vector on ``rvr_out_vc_empty`` in
the cycle before the write's cycle has bit a clear (the vector that
``PORT_STATUS`` bits 27:16 read in the write's cycle), or moves a class 0
entry while the port's link is up (``PORT_STATUS`` bit 0). With the
link up, the VC-empty vector does not yet show a packet sent in the last
cable round trip, and nothing would order the new VC behind it at the next
router. A map change under
traffic goes through ``RCF_CMD``. A reset of the router brings the maps back
to their reset values without a fence, and the next router keeps class 0
order through the session rule of Class 0 order. ``PORT_CFG`` can be written at any
time. Clearing ``enable`` or setting the role to disabled takes the port out
of the usable set, and so out of the candidate sets, for every header whose
first route cycle is after the write's response (see Requests that meet). Packets already in the switch
toward it still leave while the link is up, and packets waiting at inputs are
routed again.
A write that changes the role of a usable port to another role that is not
disabled starts a role change (see Role change under traffic), and the role
field keeps the old role until the change commits.
``ROUTE_VERSION`` grows by one in every cycle in which the candidate sets
change (a port leaving them for a role change and returning at its end
included), the role of a port that is in the candidate sets before and after
the change changes, or a commit is accepted, and by one only when several
happen in the same cycle. For example, a commit accepted in the cycle in
which the link of a port in the candidate sets goes down adds one.

The reset value of ``PORT_DS_POOL`` describes a neighbour of the product
build (512-flit buffer, every VC reserved), whatever this router's own
``BUF_FLITS``. Software that connects a port to a different input writes the
neighbour's values before it sets ``link_en``. A wrong shared size never
ends a remap fence early. It keeps the fence set. A ``PORT_DS_POOL`` write is
not checked against the map, so for a neighbour that reserves fewer VCs
software writes the map first and then the pool. Until the map has moved
off a VC that the neighbour does not reserve, ``PORT_RCF`` bit 28 reports
it once the advertisement grace after link up has passed (see Peer checks).

.. list-table:: Per-port statistics, at 0x4000 + 0x100*p for port p below RADIX
   :header-rows: 1
   :widths: 14 20 8 8 50

   * - offset
     - name
     - access
     - reset
     - counts
   * - +0x08*e
     - ``CNT_EVT[e]``
     - RO
     - 0
     - events of code e (1 to 15) reported by this port, see Statistics
   * - +0x80
     - ``CNT_PKT_IN``
     - RO
     - 0
     - header flits received while ``rvr_link_up`` is high
   * - +0x88
     - ``CNT_FLIT_IN``
     - RO
     - 0
     - flits received while ``rvr_link_up`` is high
   * - +0x90
     - ``CNT_PKT_OUT``
     - RO
     - 0
     - header flits sent on ``rvr_out_flit_*``
   * - +0x98
     - ``CNT_FLIT_OUT``
     - RO
     - 0
     - flits sent, fillers included

Each counter is 64 bits, low word at +0 and high word at +4. Offsets +0x00 to
+0x07 and +0xA0 to +0xFF hold no register. For example, the ``DROP_NOROUTE``
count of port 5 is at 0x4518 (low) and 0x451C (high), and its flits out are at
0x4598 and 0x459C.

VC remap under traffic
----------------------

A level can move to another VC while the link carries traffic. Software
writes the list of ports to ``RCF_PORTS0`` and ``RCF_PORTS1`` and then a
remap command to ``RCF_CMD`` with the map entry ``e = class*3 + level`` and
the new VC b. The router visits the ports of the list in ascending order. At
each port it stops granting new packets of that (class, level), waits until
the packet in progress on the old VC a has sent its tail, then writes entry
e of ``PORT_VC_MAP`` to b and lets the level go again on b from the cycle
after the first one in which ``PORT_VC_MAP`` reads b, once the new entry is
in force at the output. No header of the level is
granted between the stop and that cycle, so no header of the level leaves on
a after the swap. The held time is the quiesce, including that last cycle. It
is bounded by ``QUIESCE_BOUND`` (at most 256 cycles). Between two ports the
router leaves 15 cycles without a hold, so on an idle router the walk takes 19
cycles a port. When the list is done,
``RCF_STATUS`` reads ``DONE`` with the last port and ``IRQ_STATUS`` bit 4 is
set. A bound below 4 acts as 4, because the router needs two cycles to see
that the level has no packet in progress (the first held cycle, in which the
output can still grant, and one to see that grant) and two more to put the
new entry in force. A port whose level is idle when its hold starts is held
for 4 cycles. The output takes the hold one cycle after the router raises it, so a
header of the level can still be granted in the first held cycle, for example
one that reaches an empty column pool then. It leaves on a, and the quiesce
waits for its tail. With a bound of 4 such a grant always aborts the remap at
that port. When the level is busy anyway, the swap comes in the same cycle as
it would without that grant.

When the swap cannot be finished within the bound, the remap is aborted. This
happens when the level still has a packet in progress in the last cycle in
which the swap would fit, so with a bound of 40 the port is held for 40
cycles at most, whether it swaps or aborts. That
port's map and fence stay exactly as they were, ports earlier in the list
keep the new VC, and later ports are not visited. ``RCF_STATUS`` reads
``ABORT`` with the port, ``RCF_DONE`` lists the ports that swapped, and
``IRQ_STATUS`` bit 3 is set. For example, a remap of entry 0 to VC 4 on
ports 2, 5 and 9 that times out at port 5 leaves port 2 on VC 4 and ports 5
and 9 on their old VC, and ``RCF_DONE0`` reads 0x4. A remap is never undone
after its swap.

A command is checked for every port of its list when it is written and is
refused as a whole with SLVERR when any check fails. The status then gives
the first check of the table that fails at any listed port, with the lowest
port at which that check fails. The checks, in order:

.. list-table:: Remap command checks
   :header-rows: 1
   :widths: 50 20 30

   * - check
     - status when it fails
     - port field
   * - all four strobes set, command 1, entry and VC below 12, at least one port in the list
     - ``BAD_ARG``
     - 0
   * - no remap running
     - ``BUSY``
     - 0
   * - at every listed port, no entry of another level maps to b
     - ``LEVEL``
     - lowest failing port
   * - at every listed port, if the fence of a class 0 level l is set with fence VC f: the command does not move level l to a VC other than f, and does not move an entry of another level to f
     - ``FENCE``
     - lowest failing port
   * - at every listed port, the next router has advertised reserved space since the link came up (any reserved credit message for the VC) for b and for every other VC that the port's map would use after the remap
     - ``PEER``
     - lowest failing port

A remap to the VC the entry already uses is accepted and changes nothing but
the walk itself. A port whose link is down has had no advertisement, so a
remap there is refused with ``PEER``. Maps of such ports are written through
``PORT_VC_MAP`` with link enable clear. The checks are made once, when the
command is written, and not again when the walk reaches a port.

Peer checks
~~~~~~~~~~~

The output learns the next router's reserved set from the reserved credit
messages it receives. ``PORT_RCF`` bit 16+v reads 1 from the second cycle
after a reserved credit message for VC v is on ``rvr_out_crd_*`` while the
link is up, and it stays set until the link falls. The remap checks above use
these bits at once. Bits 28 and 29 report a next router whose reserved set
does not cover the port's map, and they first give the advertisement time to
arrive.

That time is the advertisement grace. It starts with the first credit message
of the link session, reserved or shared. Cycles in this section count at the
pins, and a read shows the state of its own cycle (see Registers). When the
first message is on the pins in cycle t and f is the first cycle in which
``rvr_link_up`` is low again, bits 28 and 29 read 0 up to cycle t + 17. From
cycle t + 18 up to and including cycle f they read as follows.

* Bit 28 (peer miss) reads 1 while bits 27:16 show at least one VC and the
  port's map uses a VC that they do not show.
* Bit 29 (peer reserves nothing) reads 1 while bits 27:16 show no VC. It can
  only read 1 when the first message was a shared one.

The two bits never read 1 together. A message that arrives no later than
cycle t + 16 is shown in bits 27:16 by cycle t + 18, so it is inside the grace.
An input of this router sends its advertisement in one round of at most 13
messages in consecutive cycles (see Credit protocol), so a whole
advertisement from such an input, carried by a link layer that keeps the
messages one cycle apart, ends in cycle t + 12 and never makes either bit
read 1. The grace is
counted from the first message rather than from the rise of
``rvr_link_up``, because on a long cable the advertisement arrives a cable
delay after the rise.

When either bit of any port reads 1 in cycle c and that same bit read 0 in
cycle c - 1, ``IRQ_STATUS`` bit 8 reads 1 from cycle c + 2. Each bit is taken
on its own, so a fall of bit 29 and a rise of bit 28 of one port in the same
cycle set bit 8. The two ``PORT_RCF`` bits themselves are live and are not
cleared by software.

When ``rvr_link_up`` falls, bits 28 and 29 still read as above in cycle f,
because they follow the link state registered from the pins, and read 0
from cycle f + 1. Bits 27:16 read 0 from cycle f + 2. A credit message in
cycle f is ignored (see Credit protocol). The next session
starts its grace again with its own first message. A link that falls within
the grace therefore sets neither bit, and no interrupt is raised for that
session.

A bit can also read 1 for a next router that reserves every VC of the map.
One whose reserved space of a mapped VC was full at link up sends no
message for that VC, so bit 28 reads 1 from cycle t + 18 until a reserved
credit of the VC comes back. One whose reserved space was all full shows bit
29 in the same way. A link layer that spreads the advertisement over more than
17 cycles has the same effect. Each case sets bit 8, so software confirms
either bit with another read of ``PORT_RCF`` after a credit round trip. When
the first reserved message arrives while bit 29 reads 1, bit 29 clears, and
bit 28 sets in the same cycle if the map uses a VC not yet shown, which sets
bit 8 again.

The next router can also leave a VC out of its reserved set at a later link
up, which makes a map that was accepted before use a VC with no reserved
space there. Bit 28 then reads 1 after the grace, and every remap on that
port is refused with ``PEER`` until the map no longer uses the VC or a
reserved credit for it arrives. During the grace a remap is refused by the
same check, although bit 28 still reads 0. Traffic on the VC goes on using
shared credits.

Two map changes can also make bit 28 rise after the grace, and each sets
``IRQ_STATUS`` bit 8 as above. This is expected, and software reads
``PORT_RCF`` again to see whether the map still misses.

* A ``PORT_VC_MAP`` write needs ``link_en`` clear, not the link down, and is
  checked against ``PORT_DS_POOL`` and not against bits 27:16. The link layer
  takes ``rvr_link_up`` low at its own pace after ``rvr_link_en`` falls, and
  the router does not bound that time. A map write taken in cycle w while the
  link is still up, whose map uses a VC that bits 27:16 do not show, makes
  bit 28 read 1 from cycle w + 1. Software that wants no interrupt waits for
  ``PORT_STATUS`` bit 0 to read 0 before it writes the map.
* A remap is checked for ``PEER`` when it is written only. When the link of a
  listed port falls and rises again before the walk reaches it, and the new
  session does not advertise a VC of the port's new map, the swap goes ahead
  and bit 28 reads 1 from the first cycle in which ``PORT_VC_MAP`` reads the
  new entry, or from cycle t + 18 of the new session if that is later.

The examples below are for port 5, whose map uses all 12 VCs, with
``rvr_link_up`` rising in cycle 200 and the first credit message in the same
cycle.

* The next router reserves every VC. Its reserved messages for VCs 0 to 11
  arrive in cycles 200 to 211 and its shared message in cycle 212. Bits 27:16
  fill from cycle 202 to 213, bits 28 and 29 read 0 throughout, and bit 8 is
  not set.
* The next router no longer reserves VC 7, and entry 7 maps to VC 7. Its 11
  reserved messages and the shared one arrive in cycles 200 to 211. Bit 28
  reads 1 from cycle 218 and ``IRQ_STATUS`` bit 8 from cycle 220. A remap of
  entry 0 on port 5 is refused with ``PEER`` and port 5, and a remap that
  moves entry 7 to an advertised VC of its level is accepted, after which bit
  28 reads 0.
* The next router reserves nothing and sends its shared message alone, in
  cycle 200. Bit 29 reads 1 from cycle 218 and bit 8 from cycle 220.
* The link of the first case falls in cycle 210, inside the grace. Neither
  bit reads 1 in that session, and after the next rise the grace waits for
  the first message again.

Header fence
~~~~~~~~~~~~

A class 0 remap must not let a packet on the new VC b overtake, in the next
router, an older class 0 packet still held there on the old VC a. After the
swap, every class 0 header of that level that the output sends on b carries
the fence bit (routing word bit 25) and fence VC a (bits 29:26), until VC a
has drained: the output holds all 9 reserved credits of a (when a is in the
reserved set of ``PORT_DS_POOL``), its shared credits equal the shared pool
size in ``PORT_DS_POOL``, and a VC-empty vector with bit a set has been
received with them. Seen at the pins, a class 0 header of the level carries
the fence up to and including the cycle in which the pins have shown VC a
drained (all of its credits back and a VC-empty vector with bit a set), and
may leave on b without it from the next cycle. Classes 1 to 3 are never
fenced. The fence state is kept
through a link drop, so packets sent after the link comes back are still
marked. The fence bits of a received header are not forwarded.

An input that receives a class 0 header with the fence bit on VC b stores a
target, the number of class 0 headers accepted on VC a so far (a header
dropped for overflow, or a stray or bad-length one, is not counted). A class 0
packet of VC a is gone when it has left through an output or been dropped
at an output. A class 0 packet of VC a that is dropped at the input (CRC,
containment) counts as gone for this fence only once no class 0 packet of VC
a is in the switch, that is, entered from this input and not yet left or
dropped at its output. Otherwise a later packet of VC a dropped at the input
could make up the count for an older one that is still in the switch. The fenced
packet does not enter the switch before the number of gone class 0 packets
of VC a has reached the target. The counts are 64 bits wide, which do not go
round in the life of the part (2^63 packets at one per cycle take over 600
years), so a fenced packet leaves once its target is reached however long it
waited behind other packets and however many packets of VC a went meanwhile.
Once the fence of a packet has opened it stays open. A fenced
packet that is itself dropped at the input does not wait. For example, with 40 class 0 headers received on VC 3 so far and 37 of
them gone, a fenced header on VC 7 with fence VC 3 waits until three more
are gone, whatever arrives on VC 3 after it. Packets of other VCs and classes are not held by it. A
fence bit on a header of class 1 to 3, or with a fence VC equal to its own
VC or above 11, is ignored.

Epoch-seen flags
~~~~~~~~~~~~~~~~

``EPOCH_SEEN`` bit e is set by every header with epoch e that an input sends
into the switch, after any re-stamp, and stays set until software writes 1
to it.

``EPOCH_PRESENT`` bit e reads 1 while a packet that a route decision with
bank e sent toward an output is in the router, and is not sticky. A packet
counts from that decision until its header has been on ``rvr_out_flit_*``,
or has been dropped at the output because the link was down, or until the
packet has been dropped at the input or routed again. A packet routed again
counts under the bank of its new decision. A packet whose decision dropped
it (containment) does not count. The bit reads 1 no later than 12 cycles
after the header of such a packet is on ``rvr_in_flit_*``, stays 1 at least
until the header is on ``rvr_out_flit_*``, and reads 0 no later than 8 cycles
after the last such header has gone.

Software reads the routers one at a time, so bank e is reopened after two
passes. After a fabric-wide commit, software clears ``EPOCH_SEEN`` bit e on
every router and waits longer than the longest link delay. It then reads
``EPOCH_SEEN`` and ``EPOCH_PRESENT`` on every router, waits longer than the
longest link delay plus 16 cycles after its last read, and reads both on
every router again. It opens bank e only when in both passes every router
showed bit e of ``EPOCH_SEEN`` clear and bit e of ``EPOCH_PRESENT`` at 0. A
packet that moves between two routers during the first pass is present in,
or has set the seen flag of, a router by the second. The router does not
enforce this.

.. list-table:: Reconfiguration registers
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0080
     - ``RCF_CMD``
     - WO
     - 
     - [1:0] command (1 remap), [11:8] map entry, [19:16] new VC; all four strobes required
   * - 0x0084
     - ``RCF_PORTS0``
     - RW
     - 0
     - bit p selects port p (ports 0 to 31; bits of ports at or above RADIX read zero)
   * - 0x0088
     - ``RCF_PORTS1``
     - RW
     - 0
     - bit p selects port 32 + p
   * - 0x008C
     - ``RCF_STATUS``
     - RO
     - 0
     - [0] busy, [7:4] status code, [13:8] port
   * - 0x0090
     - ``EPOCH_SEEN``
     - W1C
     - 0
     - [0] a header of epoch 0 was seen, [1] epoch 1
   * - 0x0094
     - ``RCF_DONE0``
     - RO
     - 0
     - bit p set when port p swapped in the last remap (ports 0 to 31); cleared when a remap starts
   * - 0x0098
     - ``RCF_DONE1``
     - RO
     - 0
     - the same for port 32 + p
   * - 0x009C
     - ``ROLE_STATUS``
     - RO
     - 0
     - [0] busy, [7:4] status code, [13:8] port, [17:16] requested role (see Role change under traffic)
   * - 0x00A0
     - ``ROLE_TIMEOUT``
     - RW
     - 0x0001_0000
     - [23:0] role change time-out in cycles; a value below 32 acts as 32
   * - 0x00A4
     - ``EPOCH_PRESENT``
     - RO
     - 0
     - [0] a packet routed with bank 0 is in the router, [1] bank 1
   * - 0x1000 + 0x20*p + 0x14
     - ``PORT_RCF``
     - RO
     - 0x8
     - [2:0] fence set for class 0 level 0 to 2, [3] idle (no packet in the output's column pools and none being sent), [15:4] fence VC of level 0 to 2 (4 bits each, meaningful while the fence is set), [27:16] VCs for which the next router has advertised reserved space since the link came up, [28] peer miss (after the advertisement grace, some reserved space advertised, but none for a VC that the port's map uses), [29] peer reserves nothing (after the advertisement grace, no reserved space advertised); see Peer checks

.. list-table:: ``RCF_STATUS`` codes
   :header-rows: 1
   :widths: 10 16 74

   * - code
     - name
     - meaning
   * - 0
     - ``NONE``
     - no command since reset
   * - 1
     - ``DONE``
     - the last remap finished on every port of its list
   * - 2
     - ``ABORT``
     - the quiesce of the named port reached the bound
   * - 3
     - ``BUSY``
     - a command was refused because a remap was running
   * - 4
     - ``BAD_ARG``
     - a command was refused for its strobes, command, entry, VC or empty list
   * - 5
     - ``LEVEL``
     - a command was refused because another level of the named port uses the new VC
   * - 6
     - ``PEER``
     - a command was refused because the next router of the named port has not advertised reserved space, since its link came up, for a VC that the port's map would use after the remap (the new VC or any other)
   * - 7
     - ``FENCE``
     - a command was refused by the fence rules at the named port

Busy reads 1 from the write of an accepted command until its status is
written. A refusal writes its code even while a remap runs, and busy still
reads 1 then. The other offsets from 0x0080 to 0x00FF hold no register.

Role change under traffic
-------------------------

The role of a usable port (see Routing) can change while the router carries
traffic. A ``PORT_CFG`` write to such a port whose role field names another
role that is not disabled, with ``enable`` still set in the written value,
starts a role change. The other fields of the write take effect at once, and
the role field keeps reading the old role. Below, w is the cycle of the write
and E is the end cycle of the change, the last cycle in which ``ROLE_STATUS``
reads busy (see End of a role change). The router then works as follows.

* The port leaves every candidate set at once. A header whose first route
  cycle is after the write's response is not routed to the port. The port
  counts as switched off and keeps its old role for the rule of Containment.
  ``PORT_STATUS`` bit 1 reads 0 and bit 3 reads 1.
* Packets already routed to the port are not routed again. They leave on it
  with the routing word they were given under the old role.
* The new role is put in force once no packet that was routed to the port
  before it left the candidate sets is left in the router ahead of its header
  leaving on the port. Every such packet has had its header sent on the port
  (or dropped there because the link is down), or has been routed again or
  dropped at its input. Packets routed to other ports do not delay it. E is
  at least w + 13, because the router first waits for the route decisions
  already under way to be counted. When the last such packet has its header on
  ``rvr_out_flit_*`` of the port in cycle h, E is no later than the later of
  w + 13 and h + 7. ``ROLE_STATUS`` reads ``DONE`` from cycle E + 1,
  ``PORT_CFG`` reads the new role and ``IRQ_STATUS`` bit 6 is set from
  E + 2, and ``PORT_STATUS`` bit 3 reads 0 from E + 2 and bit 1 reads 1 from
  E + 3 when the port is usable (see End of a role change). Headers whose
  first route cycle is E + 3 or later see the port with its new role, and no
  header sees it in the candidate sets with its old role.
* Let T be the value of ``ROLE_TIMEOUT`` (32 when it is below 32). If the
  drain has not ended by cycle w + T, the change is aborted with E = w + T.
  The port keeps its old role and returns to the candidate sets,
  ``ROLE_STATUS`` reads ``ABORT`` from E + 1, and ``IRQ_STATUS`` bit 7 is set
  from E + 2. When the drain ends in cycle w + T itself, the change is put in
  force and is not aborted. A ``ROLE_TIMEOUT`` write taken while the change
  is pending applies from the next cycle, so the change is aborted in the
  first cycle after the write that is at or past w plus the new T.

The change stalls no input and holds no grant. ``ROUTE_VERSION`` steps when
the port leaves the candidate sets and again when it returns, so class 0
order is kept across the change. A packet whose counted candidates are all
switched off (see Containment) is dropped with ``DROP_DISABLED`` for as long
as the change lasts. The reconfiguration target of the requirements allows
the loss of packets whose only route was a disabled port. For that target a
port under a role change counts as disabled for the whole change, so these
drops are among the allowed losses. An
accepted write loads the port and role fields of ``ROLE_STATUS`` and sets
busy. The code keeps its old value until the change ends, and then the
outcome (``DONE`` or ``ABORT``) is written with busy clear. ``ROLE_STATUS``
never reads ``BUSY`` with busy clear, so with busy clear the code always
names the outcome of the last change.

.. list-table:: ``ROLE_STATUS`` codes
   :header-rows: 1
   :widths: 10 16 74

   * - code
     - name
     - meaning
   * - 0
     - ``NONE``
     - no role change since reset
   * - 1
     - ``DONE``
     - the last role change is in force
   * - 2
     - ``ABORT``
     - the last role change reached ``ROLE_TIMEOUT`` and the old role is in force
   * - 3
     - ``BUSY``
     - a ``PORT_CFG`` write was refused because a role change was pending

One role change runs at a time. A role write is a ``PORT_CFG`` write that
would start a role change, at any port, or a write to the pending port that
changes its role field (to disabled included). While a change is pending, a
role write is refused with SLVERR and changes nothing. Such a write is also refused in the end cycle of the
change and, when the change is put in force, in the cycle after it (see End
of a role change). A refusal while the change stays pending writes ``BUSY``
into the code field, and busy, port and role still describe the pending
change. A refusal in the end cycle or in the cycle after it leaves the code
alone, so the outcome of the change is not hidden. A write to the pending port that
changes only other fields acts at once. For example, clearing ``enable``
takes the port out of the usable set, so its waiting packets are routed
again, and the role change goes on and commits as usual. A write that makes
a usable port disabled, or that changes the role of a port that is not
usable, acts at once as before. Once a role write is accepted again after the
end of a change (see End of a role change), it starts a new change at any
usable port, the port of the change that has just ended included.

For example, port 6 is local and carries traffic when software writes
``PORT_CFG`` of port 6 with role 3 (global) and ``enable`` and ``link_en``
set. Packets that were routed to port 6 before the write leave on port 6 as
local packets, other new packets for the same destinations take other
candidates, and once the last packet that arrived before the write has gone,
``PORT_CFG`` reads role 3, ``ROLE_STATUS`` reads 0x0003_0610 (role 3, port 6,
``DONE``, not busy) and ``IRQ_STATUS`` bit 6 is set.

End of a role change
~~~~~~~~~~~~~~~~~~~~

The end cycle E of a change is the last cycle in which ``ROLE_STATUS`` reads
busy. Cycles are those of register accesses (see Registers), and role writes
are those of Role change under traffic.

.. list-table:: Cycles at the end of a role change
   :header-rows: 1
   :widths: 12 44 44

   * - cycle
     - change put in force
     - change aborted
   * - before E
     - ``ROLE_STATUS`` reads busy. A role write is refused and ``ROLE_STATUS`` reads ``BUSY`` from the next cycle
     - the same
   * - E
     - ``ROLE_STATUS`` reads busy. A role write is refused and does not change the code
     - the same
   * - E + 1
     - ``ROLE_STATUS`` reads ``DONE`` with busy clear, ``PORT_CFG`` still reads the old role and ``PORT_STATUS`` bit 3 still reads 1. A role write is refused, because the new role is written into ``PORT_CFG`` on this edge, and ``ROLE_STATUS`` keeps reading ``DONE``. A ``PORT_CFG`` write to the port that leaves its role field at the old role is accepted, its other fields are written, and the role field takes the new role
     - ``ROLE_STATUS`` reads ``ABORT`` with busy clear, and ``PORT_STATUS`` bit 3 reads 0. A role write is accepted and can start the next change
   * - E + 2
     - ``PORT_CFG`` reads the new role, ``PORT_STATUS`` bit 3 reads 0, ``IRQ_STATUS`` bit 6 reads 1, and ``rvr_irq_reconfig`` is high when bit 6 is enabled. A role write is accepted
     - ``PORT_STATUS`` bit 1 reads 1 when the port is usable, ``IRQ_STATUS`` bit 7 reads 1, and ``rvr_irq_reconfig`` is high when bit 7 is enabled
   * - E + 3
     - ``PORT_STATUS`` bit 1 reads 1 when the port is usable
     - 

For example, a change of port 1 to role 3 (global) has its end cycle in
cycle 100 and is put in force. A write that would start a change at port 2,
taken in cycle 100 or 101, is answered with SLVERR. ``ROLE_STATUS`` reads
0x0003_0110 (role 3, port 1, ``DONE``, not busy) from cycle 101 whichever
of the two it was, and ``rvr_irq_reconfig`` rises in cycle 102. The same
write taken in cycle 102 starts the change of port 2. Had the change of port
1 been aborted in cycle 100, a write taken in cycle 100 would be refused and
``ROLE_STATUS`` would read 0x0003_0120 (``ABORT``, not busy) from cycle 101,
and the same write taken in cycle 101 would start the change of port 2.
A write taken in cycle 101 that sets ``enable`` and the slot of port 1 and
leaves its role field at local is accepted after the change put in force,
and ``PORT_CFG`` reads role 3 with the new slot from cycle 102.

Interrupts
----------

Each interrupt line is the OR of its ``IRQ_STATUS`` bits that are enabled in
``IRQ_ENABLE``. The line is driven from a flop and changes in the same cycle
as the bits it follows.

.. list-table:: Interrupt lines
   :header-rows: 1
   :widths: 22 20 58

   * - line
     - status bits
     - events
   * - ``rvr_irq_error``
     - 0, 1, 5
     - credit overflow at an input, framing error, credit excess at an output
   * - ``rvr_irq_link``
     - 2, 8
     - a link came up or went down, or a next router's reserved set misses a VC
   * - ``rvr_irq_reconfig``
     - 3, 4, 6, 7
     - reconfiguration or role change aborted or done

A status bit is set by its event and cleared by writing 1. When an event and
a clearing write meet in one cycle, the bit stays set, and the same holds for
every bit of ``LINK_EVENT`` and ``CRD_EXCESS``. A write of 1 acts only in the
bytes whose strobe is set. ``IRQ_STATUS`` bit 2 and the per-port
``LINK_EVENT`` bits are set by the same events but cleared separately, and
likewise bit 5 and ``CRD_EXCESS``. Software normally reads the per-port
register, clears the bits it has handled, and then clears the summary bit.

An event's ``IRQ_STATUS`` bit, and its ``LINK_EVENT`` or ``CRD_EXCESS`` bit,
reads 1 no later than 4 cycles after the first cycle in which
``rvr_link_up`` shows a change, and no later than 5 cycles after the credit
message of an excess is on ``rvr_out_crd_*``. Bit 0 reads 1 no later than 5
cycles after a header that does not fit its pool is on ``rvr_in_flit_*``.
An input passes its ``DROP_OVERFLOW``, ``STOMP_ARRIVED``, ``STOMP_FILL`` and
``FRAMING`` events on one per cycle, lowest code first, so bit 1 reads 1 no
later than 5 cycles after the flit of a framing fault plus one cycle for each
event of a lower code of the same input that goes first. That includes
events of later flits, so under a steady stream of them the router does not
bound the delay of bit 1.

.. list-table:: Interrupt status events
   :header-rows: 1
   :widths: 10 30 60

   * - bit
     - name
     - set when
   * - 0
     - credit overflow
     - any input reports ``DROP_OVERFLOW``
   * - 1
     - framing error
     - any input reports ``FRAMING``
   * - 2
     - link change
     - any ``rvr_link_up`` rises or falls, whether or not the port is usable
   * - 3
     - reconfiguration abort
     - a remap ends with status ``ABORT``
   * - 4
     - reconfiguration done
     - a ``BANK_CMD`` commit is accepted, or a remap ends with status ``DONE``
   * - 5
     - credit excess
     - any output discards excess credits (event ``CRD_EXCESS``)
   * - 6
     - role change done
     - a role change is put in force
   * - 7
     - role change abort
     - a role change ends with status ``ABORT``
   * - 8
     - peer reserved miss
     - ``PORT_RCF`` bit 28 or bit 29 of any port changes from 0 to 1, each bit taken on its own (see Peer checks)

``ERR_CAPTURE`` loads the port and code of the error that sets bit 0, 1 or 5
while all three were clear. When several errors are reported in the same
cycle, the lowest-numbered port is captured, and at one port an input error
(code 2 or 10) is captured ahead of ``CRD_EXCESS`` (code 14). It keeps that
value while any of the three bits stays set, and later errors do not change
it, even one that meets the clearing write of the earlier one. Once all three
bits are clear it reads as zero.

Statistics
----------

Every port has its own 64-bit counters of packets and flits in and out and of
each event code, and the router also keeps a 64-bit total of each event code
over every port. Software reads both over AXI. A counter starts at zero after
reset and counts up by one per event. Even at four events in every cycle a
counter needs more than 300 years at 450 MHz to wrap, so wrap is not handled.

Each port reports, in every cycle, up to one flit and one header received,
one flit and one header sent, one event from each of its ingress, read side,
route lookup and output, and one credit excess. An event is counted against
the port that reported it. ``DROP_LINKDOWN`` and ``CRD_EXCESS`` are reported
by the output port, and every other code by the input port at which the
packet arrived. A port reports a flit or a header in the cycle in which it is
on ``rvr_in_flit_*`` or ``rvr_out_flit_*``. Every drop counts one packet.
``FRAMING`` counts stray flits and framing faults, ``STOMP_FILL`` counts
packets finished with fillers, including one that is then contained at its
input, ``RESTAMP`` counts re-stamped headers, including a header that is then
contained, and ``REROUTE`` counts waiting packets routed again. A contained
packet whose CRC fails counts its containment code and no ``DROP_CRC``.

.. list-table:: Event codes
   :header-rows: 1
   :widths: 10 30 60

   * - code
     - name
     - counted when
   * - 1
     - ``DROP_CRC``
     - a packet is dropped for a failed CRC
   * - 2
     - ``DROP_OVERFLOW``
     - a header does not fit its pool
   * - 3
     - ``DROP_NOROUTE``
     - a packet has no legal candidate and is not counted as ``DROP_DISABLED`` (see Containment)
   * - 4
     - ``DROP_MISROUTE``
     - a packet arrives in a wrong group
   * - 5
     - ``DROP_HOPLIMIT``
     - a packet arrives over the hop limit
   * - 6
     - ``DROP_LINKDOWN``
     - an output drops a packet because its link went down
   * - 7
     - ``STOMP_CRC``
     - a tail leaves stomped after a failed CRC
   * - 8
     - ``STOMP_ARRIVED``
     - a tail arrives stomped
   * - 9
     - ``STOMP_FILL``
     - a cut packet is finished with fillers
   * - 10
     - ``FRAMING``
     - a stray flit or a framing fault
   * - 11
     - ``RESTAMP``
     - a header naming an open bank is re-stamped
   * - 12
     - ``REROUTE``
     - a waiting packet is routed again
   * - 13
     - ``DROP_DISABLED``
     - a packet has no legal candidate, and its counted candidates are all on switched-off ports (see Containment)
   * - 14
     - ``CRD_EXCESS``
     - an output discards credits beyond what it gave (one per credit message)
   * - 15
     - ``NONMIN``
     - a source decision sends a packet non-minimal (see Adaptive selection)

Sustained rate. Every counter of every port absorbs up to four events per
cycle in every cycle, so every port can report all of the above in every
cycle, and all ports at once, without limit of time. No event is lost or
held back. A read of a per-port counter includes every event that the port
reported at least 4 cycles before the read's address handshake, and none that
it reported after the read's data handshake.
An event total includes an event from the fourth cycle after the cycle in
which the port reported it.

Reading 64 bits. Software reads the low word first. A read of the low word of
a per-port counter returns the low 32 bits and latches the high 32 bits of the
same value. The next read of the high word of the same counter returns the
latched word, so the pair is one 64-bit value. A read of a high word whose
counter is not the one latched by the most recent low-word read of a per-port
counter returns that counter's current high word. The event totals follow the
same rule, each with its own latch, and a high-word read of a total whose
low word has not been read since reset or a clear returns zero.

Clearing. A ``STATS_CTRL`` write clears every event total (bit 0), the
counters of every port (bit 1), or the counters of one port (bit 2 with the
port in [21:16]). A clear takes effect at once on every counter it names,
which then counts from zero. It also drops the per-port latch when the
latched counter is cleared, and a clear of the totals zeroes their latches.
Events that the ports report between the write's address handshake and its
response may or may not be counted. Events reported after the response are
counted. Software that needs exact counts clears while the ports are idle.

The per-port counters do not replace the event totals. Both are kept, so
software that wants one code over every port reads one total rather than
``RADIX`` counters.

Credit excess
-------------

Every output limits what the next router's input can have given it. A
reserved message for VC v is accepted up to 9 (``MAX_PKT``) credits held on
that VC when v is in the reserved set of ``PORT_DS_POOL``, and up to 0 when
it is not. A shared message is accepted up to the shared pool size of
``PORT_DS_POOL``. A credit message that would take its counter above the
limit is an excess. The counter is set to the limit and the rest is
discarded, so a counter never wraps. The output reports one ``CRD_EXCESS``
event for the message, which counts against the port, sets its bit in
``CRD_EXCESS`` and ``IRQ_STATUS`` bit 5, and raises ``rvr_irq_error`` when
enabled. Credits taken by a grant in the same cycle are subtracted before
the comparison.

For example, with the reset ``PORT_DS_POOL``, a port holding 9 credits on
VC 3 that receives a reserved message of 1 credit for VC 3 keeps 9 credits,
and counts one ``CRD_EXCESS``. A port holding 400 shared credits that
receives a shared message of 10 keeps 404.

Link down at an output
----------------------

When ``rvr_link_up`` of a port falls, the output zeroes its credits and drops
the rest of every packet it has started on that link. With f the first cycle
in which ``rvr_link_up`` reads low, no flit leaves after cycle f. While the
link is down, every packet that reaches the output is dropped whole. Each
dropped packet is counted once as ``DROP_LINKDOWN``, when its last flit has
drained through the output, which can be well after the fall. A packet whose
tail left by cycle f is not counted, and the link layer may lose it. When the
link comes up again, the output waits for the credit advertisement.

Requests that meet
------------------

.. list-table:: Outcome where two requests meet on one resource
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - credit message in the same cycle as the fall of ``rvr_link_up``
     - ignored
   * - credit message in the first cycle of ``rvr_link_up`` high
     - accepted (the link layer sends none before the advertisement)
   * - table write against a lookup
     - never in one bank: writes go only to an open bank and lookups never use an open bank
   * - table read-back against a lookup
     - read-back reads only an open bank, so they never meet
   * - commit against a header in progress
     - the header keeps the bank its route decision used; the commit applies from the next header on that input
   * - open of a bank against a header of that epoch in the route pipeline
     - a header routed before the open keeps its result; later headers are re-stamped
   * - open of the other bank against a class 0 header in the route pipeline
     - the class 0 order rule compares the two banks as they stood in the header's first route cycle; a forwarded header whose first route cycle sees the other bank open counts as routed differently by the two banks
   * - two requests for one output VC in one cycle
     - one is granted, by age class and then round robin; the order is free
   * - two outputs returning departures for one input in one cycle
     - both are counted; nothing is lost
   * - buffer write and read on one SRAM bank
     - the write goes to another bank unless the other three are full; then the write is done and the read waits, with its slot's credit, for a cycle without such a write, and the input sends no other flit meanwhile
   * - VC map write against a packet holding the VC
     - a ``PORT_VC_MAP`` write is refused while the link is enabled; a remap holds the level and swaps only once its packet in progress has finished
   * - ``RCF_CMD`` write while a remap runs
     - refused with SLVERR, status ``BUSY``; the running remap goes on
   * - ``PORT_RSV_VC`` or ``PORT_VC_MAP`` write while a remap runs
     - refused with SLVERR, whatever the port
   * - ``PORT_VC_MAP`` write while a remap fence of the port is set, whatever entries it moves, or one that moves a class 0 entry off VC a while the vector on ``rvr_out_vc_empty`` in the cycle before the write's cycle has bit a clear, or while the port's link is up
     - refused with SLVERR
   * - link of the held port falls during a quiesce
     - the packet in progress is dropped as usual, which ends it, and the swap goes ahead
   * - remap of a level whose fence is still set
     - allowed; the fence VC becomes the VC just left
   * - fence start and fence end for one level in one cycle
     - the fence stays set with the new fence VC
   * - ``QUIESCE_BOUND`` write during a quiesce
     - the new bound applies from the next cycle. When the port has been held, that cycle included, for at least the new bound less one cycle, the remap is aborted at that port in that cycle and the port is held for one cycle more, which is at most the old bound. Otherwise the quiesce goes on against the new bound
   * - header of an epoch and an ``EPOCH_SEEN`` clear in one cycle
     - the flag stays set
   * - ``CLASS_MODE`` write against headers being routed
     - a header whose first route cycle is after the write's response uses the new mode; earlier headers use the old one
   * - ``OWN_ID`` write against headers being routed
     - a header whose first route cycle is after the write's response uses the new value; earlier headers use the old one. Class 0 order holds across the write (Class 0 order)
   * - ``PORT_CFG`` write that clears or sets ``enable``, or makes a role disabled or not disabled, against headers and re-routes being routed
     - a header or re-route whose first route cycle is after the write's response sees the new state, for its choice and for the rule of Containment. One whose first route cycle is at or before the response may see the old state or the new one
   * - fall or rise of ``rvr_link_up`` of an output against headers and re-routes being routed
     - a header or re-route sees the output's link as ``rvr_link_up`` shows it in the cycle before its first route cycle. For a new header that is the cycle in which it is on ``rvr_in_flit_*``
   * - role change of an output while a packet routed to it waits at an input
     - the change routes the packet nowhere else and counts no ``REROUTE``. It leaves on the port with the routing word of the old role, unless the port leaves the live set meanwhile (``enable`` cleared or link down), when the next rows apply
   * - output leaves the live set while a packet routed to it waits at an input
     - the packet is routed again. A packet whose header had entered the switch before the change is not, and leaves on the old output or is dropped there as ``DROP_LINKDOWN``. A packet routed again can still wait behind packets of its input VC that are in the switch toward the old output in the same switch column, so a next router that stops returning credits with its link up holds them until the link goes down
   * - re-route against the change that started it and any later change of ports, roles, enables or tables
     - the order is free. The re-route waits for a cycle in which its input receives no header, so the pins bound neither its cycle nor the state it sees. Its outcome is the one that the rules of Routing and Containment give for the tables, roles, enables and links as they stood in some cycle between the change that started it and its result. The result comes before the packet's header leaves or its drop is counted
   * - outcomes of a re-route that a verifier must accept
     - a forward to a candidate that is legal in such a state, ``DROP_DISABLED`` or ``DROP_NOROUTE`` as Containment gives for such a state, ``DROP_LINKDOWN`` at the new output when its link falls before the packet has left, and a further re-route when the new output leaves the live set in turn. ``REROUTE`` counts one for every re-route, including one that ends in a drop
   * - AXI read and write to one register in one cycle
     - the read returns the value before the write
   * - interrupt event and a clearing write in one cycle
     - the status bit stays set
   * - two writes to one register or one table entry
     - never in one cycle: writes are done one at a time in the order of their address handshakes, and the later one wins
   * - ``STATS_CTRL`` clear and an event in one cycle
     - the counter or total restarts at zero and the event is lost from it
   * - ``STATS_CTRL`` clear and a read of a counter it clears
     - the order is free: the read returns either the value before the clear or a count from zero after it
   * - low-word read of a counter and an event of that counter in one cycle
     - the low word and the latched high word are taken from one value, which includes the event or not as the rule for reads above gives
   * - ``LINK_EVENT`` or ``CRD_EXCESS`` event and a clearing write of its bit in one cycle
     - the bit stays set
   * - credit message and a grant taking credits of the same counter in one cycle
     - both apply; the excess check uses the count after both
   * - credit message in the same cycle as the fall of ``rvr_link_up``, above the limit
     - ignored like any message in that cycle; no ``CRD_EXCESS``
   * - ``PORT_DS_POOL`` write against a credit message of that port
     - cannot meet while the link is enabled, because the write is refused
   * - end of the drain in the cycle in which ``ROLE_TIMEOUT`` expires
     - the change is put in force with ``DONE``
   * - ``ROLE_TIMEOUT`` write while a role change is pending
     - the new value applies from the next cycle; when the change is already older than the new value, it is aborted in the cycle after the write
   * - role write of either kind (one that would start a role change, or one to the pending port that changes its role field) in the end cycle E of the pending change, or in E + 1 when the change is put in force
     - refused with SLVERR. ``ROLE_STATUS`` reads the outcome of the change that ends (``DONE`` or ``ABORT``) with busy clear, never ``BUSY`` (see End of a role change)
   * - ``PORT_CFG`` write to the port of a change put in force, taken in E + 1, that leaves the role field at the old role
     - accepted. The written fields take effect, and the role field takes the new role of the change, which is written on the same edge
   * - role write to the port of the change that has just ended, once role writes are accepted again (E + 1 after an abort, E + 2 after a change put in force)
     - starts a new change of that port like any other. The port is back in the candidate sets for one cycle between the two changes when the write is taken in the first cycle it is accepted
   * - role change and a remap of the same port
     - both go ahead; the remap's hold and the role change share no state
   * - role write of either kind taken before the end cycle of the pending change
     - refused with SLVERR, ``ROLE_STATUS`` ``BUSY`` with busy set; the pending change goes on
   * - fall of ``rvr_link_up`` within the advertisement grace of ``PORT_RCF`` bits 28 and 29
     - neither bit reads 1 in that session and ``IRQ_STATUS`` bit 8 is not set by it; the next session starts its own grace with its first credit message
   * - first reserved credit message of a session after the grace, while bit 29 reads 1
     - bit 29 clears and, if the map uses a VC still not advertised, bit 28 sets in the same cycle, which sets ``IRQ_STATUS`` bit 8
   * - ``PORT_VC_MAP`` write with ``link_en`` clear while ``rvr_link_up`` is still high, onto a VC that ``PORT_RCF`` bits 27:16 do not show
     - accepted when ``PORT_DS_POOL`` allows it; ``PORT_RCF`` bit 28 reads 1 from the cycle after the write and sets ``IRQ_STATUS`` bit 8 (see Peer checks)
   * - link of a port in a remap's list falls and rises before the walk reaches it, and the new session does not advertise a VC of the new map
     - the swap goes ahead, because the ``PEER`` check is made at the command only; ``PORT_RCF`` bit 28 reads 1 after the swap and sets ``IRQ_STATUS`` bit 8
   * - link of the pending port falls during a role change
     - packets toward it are dropped at its output as usual, which ends them, and the change commits; the port is back in the candidate sets with the new role when the link is up
   * - commit or candidate-set change during a role change
     - both apply; ``ROUTE_VERSION`` steps once in a cycle whatever meets in it
   * - reset during a role change
     - the change is lost with the traffic; every role returns to its reset value
   * - rise of ``rvr_link_up`` while class 0 packets of an earlier session are held
     - each held packet keeps the target noted before its arrival; the new target covers the held packets too
   * - class 0 header in the same cycle as the rise of ``rvr_link_up``
     - the header belongs to the new session: the target is noted before the header is counted
   * - fall of ``rvr_link_up`` while four sessions of the input are pending
     - ``rvr_link_en`` of the port is low from the second cycle after the fall until one of them is no longer pending
   * - the oldest pending session ends in the cycle of a fall with four pending
     - ``rvr_link_en`` is low for at most one cycle
   * - rise of ``rvr_link_up`` that finds four sessions pending (a link layer that broke the rule above)
     - no session is opened; the class 0 packets that follow wait for every session pending, but not for the packets of the newest one
   * - class 0 packet of VC a dropped at the input while a class 0 packet of VC a is in the switch
     - it counts as gone for the remap fence once no class 0 packet of VC a is in the switch

Zero-load latency
-----------------

A header that arrives at an idle router, on an idle input and for an idle
output with credits, leaves 12 cycles after it arrived: if it is on
``rvr_in_flit_*`` in cycle t, it is on ``rvr_out_flit_*`` in cycle t + 12.
The requirement is at most 12 cycles.

Switch starvation bound
-----------------------

The inputs ``r*TILE_DIM`` to ``r*TILE_DIM + TILE_DIM - 1`` share one switch
row (TILE_DIM is 2, 4 and 8 at RADIX 4, 16 and 64). Within a row, the packets
of one class and level bound for one output pass one at a time, and the
input VCs take turns. A packet that waits for another to finish there goes
after at most one packet of every
other input VC of its row that is waiting for the same output, class and
level, so after at most TILE_DIM * 12 - 1 packets.

A flit's wait inside the switch is bounded as well. Counted are the cycles in
which the output has space reserved in the switch for the flit's class and
level (5 flits for each switch row) and, for a header, no other packet holds
the class and level toward that output and no other input VC's turn has come.
A header counts its cycles while it could still lose the free class and level
to another header, as well as those after its turn has come. A flit has been
held for at most 524, 576 and 680 counted cycles at RADIX 4, 16 and 64 when
it leaves. The reserved space and the turns cannot be seen at the pins, so
this bound is checked inside the switch by the bound checker of the tile
(``rvr_tile_chk``, ``a_head_bound``), and the top-level tests print the
longest count they see.
