Rovuma-RTR top-level verification
=================================

The top-level testbench checks ``rvr_router`` from its pins, against
``doc/interface.rst`` alone. It is split in two, as the requirements ask. Every
port has a lower tester, a link model that stands for the link layer and the
neighbour router. One upper tester drives the AXI4-Lite port the way software
would. A transaction-level reference model predicts each packet's legal exits
or its drop reason, a scoreboard holds the router to that prediction, and a
checker bound to ``rvr_router`` watches the invariants at the pins. The
testbench is plain module-based SystemVerilog with tasks, and it was written
without reading the RTL.

.. list-table:: Testbench files
   :header-rows: 1
   :widths: 34 66

   * - file
     - contents
   * - ``dv/top/rvr_tb_top.sv``
     - the router, one link model per port, the upper tester, the watchdog and the ``bind`` of the checker
   * - ``dv/top/rvr_tb_tests.svh``
     - bring-up, traffic generation, end-of-test checks and the tests, selected with ``+TEST=``
   * - ``dv/top/rvr_tb_tests_ctrl.svh``
     - register map walk, interrupt lines, statistics readback, credit protocol errors, VC remap and the corner-case tests
   * - ``dv/top/rvr_tb_tests_route.svh``
     - the routing, adaptive selection and rate tests, and the feed of pin occupancy into the model
   * - ``dv/top/rvr_tb_tests_role.svh``
     - role writes at the end of a role change, the bound of its end, the credit advertisement round and the peer checks of a remap walk
   * - ``dv/top/rvr_tb_tests_switch.svh``
     - classes that share an input VC in one switch row, and the column credit loop with the shared column space held
   * - ``dv/top/rvr_tb_tests_iface.svh``
     - cycle figures of the interface at the pins: what a port sends after its link falls, the delay of a credit excess to its interrupt, exact credit returns and the time of a remap walk
   * - ``dv/top/rvr_tb_tests_events.svh``
     - bank reuse under traffic with the neighbour routers' epoch flags, class 0 order across the two banks, the class 0 rate across epoch changes, and the order of the ingress events against ``IRQ_STATUS`` bit 1
   * - ``dv/top/rvr_tb_pkg.sv``
     - packets and CRC-32, the reference model, the scoreboard and the per-port link controls
   * - ``dv/bfm/rvr_link_bfm.sv``
     - link model (lower tester)
   * - ``dv/bfm/rvr_upper_tester.sv``
     - register, table and bank sequences and the script runner (upper tester), on ``rvr_axil_master``
   * - ``dv/checkers/rvr_router_chk.sv``
     - pin-level invariants, bound to ``rvr_router``
   * - ``dv/checkers/rvr_link_order_chk.sv``, ``dv/top/rvr_tb_binds.sv``
     - delivery order of each link model toward the router input, bound to every link model
   * - ``dv/top/rvr_bfm_loop_tb.sv``
     - self-test of the link model, two models back to back
   * - ``dv/tests/cases/reconfig_r4.txt``, ``reconfig_r16.txt``, ``reconfig_r64.txt``
     - reconfiguration scripts, 20 operations each
   * - ``dv/top/top.mk``
     - ``test-top``, ``latency`` and ``throughput``

Link model
----------

The link model runs on the router clock and drives both directions of one
port. Toward the router input it sends packets from one queue per VC. A packet
is allocated whole before its header goes out: it takes the VC's reserved
credits when they cover its length and the shared credits otherwise, and every
flit carries the matching pool bit. Packets of different VCs interleave flit by
flit when interleaving is on. The model keeps the credits it is given and flags
a reserved count above 9 or a shared count above the buffer. Each packet goes
out with a correct CRC-32 in its tail unless the test asks for a fault.

Toward the router output the model is the input of a modelled Rovuma router.
Its buffer has the build's ``BUF_FLITS``, 9 reserved flits for each VC of its
reserved set and the rest shared. On a rising ``rvr_link_up`` it advertises one
reserved message per VC with free space and one shared message. It allocates a
packet's whole length from the pool named by the header, and reports an error
when the router sends a packet that its credits did not cover. It checks the
framing (head, length, tail, pool bit steady within the packet) and the CRC of
every tail that is not stomped. Each flit slot is freed an exact number of
cycles after the flit arrived (``crd_delay``, from 0 up to 513 for the 100 m
round trip) and returned to the pool it came from, merged per pool, one message
per cycle. A delay of 0 puts the credit on the wire at the edge that samples the
flit, so the router sees it one cycle later. The VC-empty vector it drives is
derived from the same counts, so it travels in order with the credits.
A throttle (``crd_period``) lets the model free at most one flit slot every
``crd_period`` cycles, so the peer drains at that fraction of the link rate
and the router's output sees its credits come back at the same rate. The
adaptive test uses 4, a quarter of the link rate. A test can also keep every
flit of some VCs (``crd_hold_vc``), while the frees of the other VCs pass
them and return at once.

Toward the model, the link model also keeps the credits that the router output
holds as the pins show them: every credit message it sends adds, every header
it receives takes the packet's length off its pool, and a link fall clears them.

The interface requires the link to deliver flits in the order they were sent,
across all VCs, because the remap fence of the next router relies on it.
``rvr_link_order_chk``, bound to every link model, holds the model to that.
The model notes each flit it puts on the wire toward the router, and the
checker compares the router input pins in the next cycle with the oldest
flit not yet delivered (VC, head, tail and all 512 bits). A flit that is
delivered out of turn, one that never arrives and one that was never sent
are errors. The same check runs in the link model self-test.

The link follows ``rvr_link_en``. ``rvr_link_up`` stays low while link enable is
low and rises ``up_delay`` cycles after it goes high. A test can drop the link
for a number of cycles at once, in the middle of a packet the model is sending,
or in the middle of one it is receiving. The interface lets the link layer take
the link down at its own pace after link enable falls, so a test can also keep
an up link up after the router drops ``rvr_link_en``, through ``link_en_hold``
in ``rvr_tb_top``. The hold never raises a link. Only ``peer_map_up`` uses it.

The router may still send in the first and the second cycle after
``rvr_link_up`` falls, and the link layer may lose those flits without the
router counting them (interface, Link channels). We take the fall to be the
clock edge at which the link model drives ``rvr_link_up`` low, so the first
cycle after it is the first cycle in which the pin reads low. The link model
follows the output pins through those two cycles and checks framing and CRC
as usual, but nothing it sees there enters its buffer or returns a credit.

* A packet whose tail leaves in the window was sent whole and is lost on the
  wire. The scoreboard checks its exit like any other (port, VC, routing
  word, contents, stomp bit, class 0 order) and then expects it neither
  delivered nor counted as a drop. It counts once in ``CNT_PKT_OUT``.
* A packet whose tail has not left by the end of the window was cut by the
  router. The scoreboard expects it as ``DROP_LINKDOWN`` at that output, and
  it counts both in ``CNT_PKT_OUT`` and as a drop.
* A flit on the output in the third cycle after a fall or later is an error.

For example, in ``linkdrop`` seed 82 the link of port 1 falls at cycle 1803
and a one-flit packet leaves at 1804. It is lost on the wire and the router
counts nothing for it, and that is what the scoreboard expects.

The model counts the flits it sees in each of the two cycles
(``loss_flits`` of the port's controls). On this RTL the router sends at most
one flit after a fall, in the first cycle, and none in the second
(``linkdrop_window``), so the second-cycle handling is run by the link model
self-test instead. There the sending side is a second link model whose link
falls two cycles after the receiver's. A 9-flit packet with one body flit in
each cycle of the window must end cut, and a 2-flit packet with its header in
the first cycle and its tail in the second must be lost whole on the wire.
Both ends must hold every credit again once the links are back.

.. list-table:: Faults a link model can inject
   :header-rows: 1
   :widths: 30 70

   * - fault
     - what goes on the wire
   * - bad CRC
     - one bit of the tail CRC inverted
   * - stomped tail
     - stomp bit set on the tail
   * - early tail
     - tail bit on flit k of a longer packet, nothing after it
   * - missing tail
     - no tail bit on the flit at the packet length
   * - early header
     - the packet stops after k flits and the next header on the same VC follows
   * - stray flit
     - non-head flits on a VC with no packet in progress, each with a credit of its own
   * - bad length
     - a header with length 0 followed by a stray flit
   * - overflow
     - a header in the reserved pool of a VC outside the router's reserved set
   * - link drop
     - ``rvr_link_up`` low for a given time, at once or in the middle of a packet in either direction, or once exactly k flits of a packet have left the router
   * - excess credit
     - one credit message of a given pool, VC and count, sent once the router holds every credit of that pool, so the count is above what the peer can have given
   * - credit at the fall
     - a credit message in the very cycle in which the router first sees ``rvr_link_up`` low
   * - held VC
     - the VC-empty bit of a VC held at 0, so the peer looks as if it still held a packet there

Upper tester
------------

The upper tester wraps the AXI4-Lite master and offers the operations
software uses: register reads and writes with the expected response, port
configuration, reserved sets, bank open, close and commit, table writes and
read-back through the indirect window, and the event totals. Every operation
also updates the reference model, and the response it expects comes from the
model. A refused bank command, for example, is expected to return SLVERR
exactly when the model's bank states say so. One process owns the master and
callers queue their requests, which keeps the compiled testbench small.

Reconfiguration scripts are text files with one command per line. A ``#``
starts a comment.

.. list-table:: Script commands
   :header-rows: 1
   :widths: 36 44 20

   * - command
     - action
     - status
   * - ``wait N``
     - N cycles
     - runs
   * - ``own G R``
     - own group and router
     - runs
   * - ``hop_limit N``
     - hop limit
     - runs
   * - ``port P ROLE [enable E] [link_en E] [slot S]``
     - ``PORT_CFG`` of port P (ROLE is terminal, local, global or disabled)
     - runs
   * - ``enable P E``, ``disable P``
     - port enable bit
     - runs
   * - ``link_en P E``
     - link enable bit
     - runs
   * - ``open B``, ``close B``, ``commit``
     - bank commands
     - runs
   * - ``group B G P:S ...``
     - group table entry G of bank B, up to four port:slot candidates, ``-`` for an empty one
     - runs
   * - ``router B R P ...``, ``terminal B T P``
     - router and terminal table entries
     - runs
   * - ``linkdrop P N``
     - the link model of port P drops its link for N cycles
     - runs
   * - ``rsv_vc P MASK``
     - reserved VC set (hexadecimal), only while link enable is clear
     - runs
   * - ``quiesce_bound N``
     - stored register
     - runs
   * - ``class_mode C M``, ``class_bias C N``
     - class routing mode and UGAL bias, mirrored into the model
     - runs
   * - ``vc_remap P E VC``
     - VC map change under traffic
     - runs
   * - ``role P ROLE``
     - role change of a usable port under traffic (ROLE is terminal, local or global), waits until ``ROLE_STATUS`` shows it ended
     - runs

``class_mode`` writes the register and the model, for every mode. The scripts
put one class into UGAL and another into Valiant mode, and the RADIX 4 script
adds a second remote group so that a source decision has an intermediate
group. ``vc_remap P E VC`` writes ``RCF_PORTS`` and ``RCF_CMD``,
expects the refusal the model predicts (``BAD_ARG``, ``LEVEL`` or ``PEER``),
polls ``RCF_STATUS`` until busy clears and moves the model's map entry on
``DONE``. The model predicts ``PEER`` at a listed port whose link is down or
whose link model leaves out of its reserved set any VC of the map after the
remap, the new VC or another one.

``role P ROLE`` writes ``PORT_CFG`` of port P with the new role and the
other fields unchanged. The port must be usable and the role new, so the
write starts a role change. The model takes the port out of the candidate
sets at the write's response. A watcher in the upper tester polls
``ROLE_STATUS`` every 8 cycles while the change is pending, and when busy
clears it checks the port and role fields and puts the new role in force in
the model (the old one after ``ABORT``). The model then knows that the change
ended after the last read that showed it busy was asked for, and before the
read that showed it ended returned. A change that does not end with
``DONE`` is counted as failed. ``port P ROLE`` that writes a new role for a
usable port starts a role change as well, but returns at once and leaves the
watcher to follow it. Any ``PORT_CFG`` write that a pending change would
refuse first waits for the change to end, unless the test asks for the
refusal.

A command that is not built is parsed, skipped and listed at the end of the
test.

Reference model and scoreboard
------------------------------

The model mirrors what software has programmed: own identity, roles, enables,
link state from the pins, VC maps, bank states and both banks of every table.
For each header it applies the rules of the Routing, Containment and Epochs
sections in order. The hop limit is checked first, then a misroute at a global
input, then the bank (a header from a terminal port takes the active bank, a
header naming an open bank takes the active bank and counts a re-stamp). The
candidates come from one table and go through the legality filter. The result
is either a drop reason or the set of legal ports, each with its output VC
(entry ``class*3 + level`` of the port's map) and the rewritten routing word.

The link model calls the scoreboard when a header goes out and when a packet
comes in. Each packet carries a unique number in header payload bits 127:64,
so an exit is matched without any knowledge of the route. The scoreboard checks
the following.

* The exit port, VC and routing word are those of a legal candidate that the
  class's routing mode may choose (see Choice among the candidates).
* The packet leaves exactly once, with its length, and every flit is unchanged
  apart from the routing word. A packet that was cut at the input carries
  all-zero fillers after the cut and leaves stomped.
* A packet leaves stomped only when it had a bad CRC, arrived stomped, was cut
  or had no tail bit, and it must leave stomped in the last three cases.
* Class 0 packets of one input, VC and destination leave in injection order.
  The check is on header order and tolerates dropped packets.
* At the end of each test the ``EVT_TOTAL`` registers equal the model's counts
  for every code except ``REROUTE``.

The usable set and the banks change at times the pins cannot show exactly, so
a packet whose header went in within 32 cycles of such a change, or that was in
the router while one happened, is judged against the union of both banks with
link state and enables relaxed. If such a packet does not leave, it counts
toward ``DROP_NOROUTE``, ``DROP_DISABLED`` or ``DROP_LINKDOWN``, whichever the
router chose, and the sum of the three must equal the packets that did not
leave. A packet cut at an output by a link fall is counted there as
``DROP_LINKDOWN``, and one lost whole on the wire after the fall is not
counted at all (see Link model). A bad-CRC packet is accepted as either
``DROP_CRC`` or ``STOMP_CRC``, but the totals must match what was seen.
``RESTAMP`` is checked exactly except in the reconfiguration test, where a bank
opens under traffic.

A packet with no legal candidate is predicted by the rule of the Containment
section of the interface. The model counts a candidate of the entry that the
lookup reads when it is valid, below RADIX, and either on a port whose role
is disabled or one to whose role escalation allows the hop, whatever its
link. The role is the one the lookups see, so a port with a role change
pending counts under its old role. The packet is expected as
``DROP_DISABLED`` when at least one candidate counts and every counted one is
on a switched-off port (``enable`` clear, role disabled or a role change
pending), and as ``DROP_NOROUTE`` otherwise. For example, a router entry that
holds a switched-off local port beside a terminal port gives
``DROP_DISABLED`` for a packet with the local flag clear, because the
terminal hop toward another router is never allowed and so is not counted,
and ``DROP_NOROUTE`` for one with the flag set, which counts neither port.

Once a remap command
for a port is accepted, the model accepts the old and the new VC of that pair
on the port for the rest of the test, because a packet buffered before the
swap may leave on either. The link model checks the fence bits of every
output header (class 0 only, a fence VC below 12 other than the header's own
VC, and only on a port that has had a remap) and clears them before the
scoreboard compares the routing word.

Statistics readback
~~~~~~~~~~~~~~~~~~~

At the end of every test the testbench reads every per-port counter and every
event total at quiescence.
``CNT_PKT_IN``, ``CNT_FLIT_IN``, ``CNT_PKT_OUT`` and ``CNT_FLIT_OUT`` must
equal tallies taken at the pins. Each ``CNT_EVT`` must equal the scoreboard's
count for packets that arrived at that port (``CRD_EXCESS`` the excess
messages the link model sent there). Packets whose fate the timing decides
give a range, as for the totals. Each ``EVT_TOTAL`` must equal the sum of the
ports. The counts must also balance: every header counted in is counted out
or dropped once, except bad-length headers, which start no packet, and
packets cut at an output by a link fall, which count both as sent and as
``DROP_LINKDOWN``. The number counted twice must equal the packets cut, and
each port's ``DROP_LINKDOWN`` must be at least the packets cut there. ``CNT_EVT[NONMIN]`` must read zero on every port unless a
class was in UGAL or Valiant mode since the last reset. Any mismatch is an
error and fails the test. In ``regs`` no packet is sent, so every counter
must read zero there.

Choice among the candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In deterministic mode every cost is zero, so the model knows the choice at
once: the first legal candidate in circular order from the hash slot. Every
test that leaves the class modes at reset therefore checks the exact port, not
just a legal one.

The adaptive modes choose by cost, and the cost comes from the output's
credits. The model cannot see the router's counters, so it works them out
from the pins. Each cycle it samples, for every output and class, the shared
credits plus the reserved credits of the class's three mapped VCs, as the
link model counts them, and the running sum of credits sent to that output.
The router's levels are three cycles old at its first route cycle, so a
decision for a header that went on the wire in cycle ``t`` reads the counters
of some cycle ``u`` from ``t-8`` to ``t+3``. The counters run off the pins in
both directions at once: a credit message reaches them up to 4 cycles after
the pins show it, and a packet takes its credits when the output allocates
it, up to 12 cycles before its header shows (a whole packet of another VC
ahead of it on the link, plus the output pipeline). In cycle ``u`` the
counter is therefore at most the pins' count and at least the pins' count of
cycle ``u+12`` less every credit that arrived from ``u-4`` on. A packet that
leaves before cycle ``t+15`` is costed at its exit from the cycles seen so
far, because any later header would have had to be allocated more than 12
cycles ahead of the decision. For example, with 39
credits at the pins, a 5-flit header that shows in cycle ``u+2`` and a
credit that shows in the same cycle, the pins never read below 35 while the
router's counter can read 34, which is one level higher at the reset
thresholds of a 128-flit build. Over the window each candidate gets a cost
range, the occupancy level range plus, for a local port from the group
table, the range of the stored hint. The model keeps the hint that each
local input stored from the headers its link model sent, with the time it
was stored, so it knows when the hint ages out or is cleared by a link fall.

A candidate may be chosen when, with its own cost at the low end and every
other cost at the high end, it still wins. Ties go to the first in circular
order from the hash slot for minimal candidates. The specification gives no
tie rule for Valiant candidates, so any tied Valiant candidate is accepted.
When more than one port may be chosen the decision is counted as "either".

A source decision has two parts. The minimal side is costed as above. The
Valiant side depends on the prefetch entry, which the pins cannot show, so the
model costs the Valiant candidates of every group that the prefetch could hold
(every group with a valid candidate in the packet's bank, our own group
excluded). An exit with the nonmin flag set names its Valiant group, and the
scoreboard checks that group: its entry offers the port as a least-cost legal
candidate, the routing word and VC are those of the non-minimal hop, and, in
UGAL mode, ``M > 2*V + bias`` holds for some costs in the ranges. A minimal
exit at a source decision is always legal by the rule, because the prefetch
may hold the destination group (which offers no Valiant candidate) or nothing.
The scoreboard counts the minimal exits for which every other group would
have gone non-minimal, and the tests print that count. A source decision
with no legal minimal candidate may still leave non-minimal, or be contained
with the code that its minimal entry gives alone, as the Valiant candidates
are never counted. The model accepts either outcome for such a packet (a
non-minimal exit or a drop with that code) unless
no group the prefetch can hold offers a legal Valiant candidate, in which
case the drop is certain.

Class mode, bias, threshold and hint register writes count as changes for the
32-cycle relaxation above. So does a VC remap, from its command until its walk
has ended and the model has moved its maps, because the router swaps each
port's map at a cycle the pins do not show and the occupancy of a class counts
the VCs of the map in force. With ``HINT_CFG.send`` set, the hint fields that
an output on a local port writes are left out of the routing word compare
and checked on their own (see Hint values). The ``NONMIN`` total must lie between the
non-minimal exits less the ``REROUTE`` total (a re-route reports no
``NONMIN``) and the non-minimal exits plus the packets whose fate is open.

A packet that waited at its input while its output left the live set
(``enable`` cleared, role made disabled, link down) is routed again there, at
a time the pins do not show, so its drop is one of the flexible ones above. A
pending role change leaves the port live for the packets already routed to
it, so they are not routed again. The model can still predict the code of such a
re-route from the header as received and the state after the switch-off,
without the hop-limit and misroute checks, and ``drop_disabled`` checks
that prediction where the state stays put until every packet is gone.

Hint values
~~~~~~~~~~~

With ``HINT_CFG.send`` set, an output on a local port writes a slot number and
that slot's hint into every header. The slot numbers on each such port must
count up by one per header from 0, headers lost on the wire after a link
fall included. The hint of slot s is the highest occupancy level, over the
four classes, of the global ports whose slot number is s, and 0 when there is
no such port (interface, Congestion hints). A terminal or local port with slot
s does not count, and an output whose link is down holds no credits and reads
3.

The interface does not say from which cycle's counters the output takes the
hint. The scoreboard accepts the counters of any cycle from 8 cycles before
the header shows on the output pins up to that cycle. Each counter is bounded
from the pins as for a decision (a credit message up to 4 cycles late, a
packet's length up to 12 cycles before its header), the hint's bounds are
worked out cycle by cycle as the highest level over the slot's ports and
classes, and the hint must lie between the lowest and the highest of them.
The check is made 12 cycles after the header, once the later pins are known.
It is left out while a role change is pending, and for 40 cycles after the
model changes a role, slot, map, threshold or the send bit or a remap walks,
because the router applies those at a cycle the pins do not show.

For example, at RADIX 4 with thresholds 24, 33 and 44, global port 2 (slot 2)
holding 20 credits for class 0 and 29 for the other classes is at level 3, so
a header with slot 2 must carry 3 while that lasts. A header with slot 0 must
carry 0 however full terminal port 0 is.

The check was shown to fail on a wrong value with the deliberate test faults
below, each applied to a throwaway copy of the testbench and run as
``hint_values`` at RADIX 4 on seed 1. Each run stopped at the error limit.
None of them is in the project.

.. list-table:: Deliberate test faults against the hint check
   :header-rows: 1
   :widths: 40 60

   * - fault in the copy
     - first error
   * - hint bit 1 of every output header forced to 0 between the router pins and the link models, standing for a router that writes a wrong value
     - cycle 1613, port 1 wrote 0 for slot 2 where the counters allowed only 2
   * - the model counts every port with the slot number, not only global ports
     - cycle 1323, port 1 wrote 0 for slot 0 where the copy expected only 1 (terminal port 0 was at level 1)
   * - the model takes the level of class 0 only
     - cycle 2509, port 1 wrote 1 for slot 2 during the class 2 walk where the copy expected only 0

Role changes
~~~~~~~~~~~~

While a role change is pending, the model takes the port out of the
candidate sets and counts it as switched off under its old role, so a packet
whose counted candidates are this port and other switched-off ports is
expected as ``DROP_DISABLED``. The model keeps a log of every role change:
the cycle of the write's response, the window in which it ended, the old
and new roles, and the last header that left on the port from a packet
routed before the write. Three checks use it.

* On a port with a logged change, the phase, local flag and hop count of
  every exit's routing word must be those of a role that the port had, while
  it was in the candidate sets, at some time between the packet's first
  route cycle and its header leaving. The port has its first role up to the
  first write and after each change the role that the change left in force,
  from the start of its end window to the next write. A packet that was
  re-routed can only be placed in that window as a whole, so its decision
  is accepted anywhere in it.
* A packet routed to the port before the write of a change that ended with
  ``DONE``, and carrying the old role's routing word, must have its header
  out before the end of the window.
* A change that ends with ``DONE`` must not be seen pending later than 8
  cycles after the last such header left (one cycle is allowed for sampling
  the pins), or 14 cycles after the write when that is later.

The end cycle E of a change cannot be seen at the pins. ``role_commit``,
``role_again`` and ``role_bound`` therefore take it from ``rvr_irq_reconfig``
with only ``IRQ_STATUS`` bit 6 (or bit 7 for an abort) enabled, which rises in
E + 2 (interface, End of a role change). After an abort ``role_again`` also
knows E from the write, because E is w + T, and checks that the two agree.
The cycle w of a write is the cycle after the later of its address and data
handshakes, and the first route cycle of a header is the cycle after it is on
``rvr_in_flit_*`` (interface, Registers and Cost). ``peer_walk`` cannot see
the cycle in which a remap swaps a port's map. It reads ``PORT_VC_MAP0`` and
``PORT_RCF`` of the port in turn and holds bit 28 and ``rvr_irq_link`` to the
last read of the old entry and the first read of the new one.

A ``PORT_CFG`` write that changes a role at once, such as setting a usable
port to disabled, is not a role change in this sense. Packets already in the
switch toward the port still leave on it, with the routing word of the role
it had when they were routed. The model keeps every such write with the old
role and the cycle of its response. An exit on that port of a packet whose
header came in before the write is also judged with the old role, with the
relaxed rules above. Before this was added, the RADIX 64 script failed on two
class 3 packets that left port 54 as Valiant packets over a global hop just
after step 16 set the port to disabled, because the model worked out their
routing word for a disabled port. That cause was found from the words in the
log of that run, and no RADIX 64 run has checked the fix yet.

Bound checker
-------------

``rvr_router_chk`` is bound to ``rvr_router`` and sees only its ports. Credit
counts are kept per port, VC and pool from the link-up edge, with a header
taking its whole length.

.. list-table:: Checker properties
   :header-rows: 1
   :widths: 30 70

   * - property
     - rule
   * - ``a_rsv_bound``
     - the sender never holds more than 9 reserved credits of one VC
   * - ``a_total_bound``
     - the sender never holds more credits than ``BUF_FLITS``
   * - ``a_credits_back``
     - after 2,048 cycles without a flit on any port, every input has returned all ``BUF_FLITS`` credits, except, while a test declares a credit hold, an input whose ``rvr_in_vc_empty`` shows a packet of its own still in the router
   * - ``a_crd_count``
     - a credit message has a count of 1 or more and a VC below 12 when reserved
   * - ``a_crd_link_down``
     - no credit message from the third cycle in which ``rvr_link_up`` reads low
   * - ``a_out_credit``
     - an output never sends a header that its credits for the pool do not cover; a reserved count stops at 9, as the router discards an excess
   * - ``a_out_credits_back``
     - at quiescence an output holds at least as many credits as it held at any time since the link came up, unless the test declares that it holds that port's downstream credits
   * - ``a_out_no_interleave``
     - no header inside an unfinished packet of the same output VC, no body flit outside one
   * - ``a_out_header_length``, ``a_out_tail_at_length``
     - output framing: length 1 to 9, tail exactly at the length
   * - ``a_out_vc_range``
     - output VC below 12
   * - ``a_out_link_down``
     - no output flit from the third cycle in which ``rvr_link_up`` reads low
   * - ``a_link_up_needs_en``
     - a link model never raises the link while link enable is low
   * - ``a_no_credit_before_down``, ``a_no_flit_before_down``
     - after reset no credit message and no output flit on a port until its ``rvr_link_up`` has been low, so a link left up through the reset opens no session
   * - ``a_link_en_reset``, ``a_axi_ready_reset``, ``a_no_credit_reset``
     - link enable, AXI ready and credits stay low in reset and for two cycles after it
   * - ``a_axi_resp_reset``
     - no AXI response while reset is asserted

The unit checkers of the control plane (``rvr_ctrl_chk``,
``rvr_ctrl_cnt_chk``), of adaptive selection (``rvr_route_adapt_chk``,
``rvr_route_valiant_chk``), of the reconfiguration controller
(``rvr_reconf_chk``) and its route counts
(``rvr_reconf_count_chk``), of the input's session fence
(``rvr_inport_session_chk``) and of its class 0 segments
(``rvr_inport_segment_chk``) are compiled into every top-level testbench build
as well. Each carries its own ``bind`` into its unit, so their assertions run
in every top-level test, on every instance of the unit.

``rvr_inport_segment_chk`` checks the class 0 segment rule from outside the
ordering unit. It takes the route version, the bank states and ``OWN_ID`` in a
header's first route cycle and carries them to the result itself. It counts
the changes of the bank states and of ``OWN_ID`` rather than keeping their
values, so that a bank opened and closed again between two decisions still
counts. A class 0 decision must take the tag one above the VC's last one
(``a_c0_step``) when its version, its bank or one of the change counts
differs from that decision's, or when the version has moved half a turn
since, and the same tag otherwise (``a_c0_same``). The first decision of a
VC after reset is not checked, because it has nothing to follow.

``a_output_held_time`` of ``rvr_reconf_chk`` measures a remap's held time at
the output. The output registers the controller's hold once, so the output
holds a level for the controller's held cycles plus one, and that must fit in
the largest clamped ``QUIESCE_BOUND`` seen during the hold. The controller's
unit testbench (``make test-reconf``) drives the output's activity flag
``out_ql_active`` as the output does: a packet granted in the first held cycle
shows from the second. Its cases at bounds 4, 5 and 6 and with a bound
lowered below the wait check the exact held time (controller cycles plus one)
of a swap and of an abort.

Credit conservation is suspended on a port between a credit overflow and the
next link-up, as the Credit protocol section allows. After reset the checker's
credit counts of a port start at the first rise of ``rvr_link_up`` after it has
been low, because a link left up through the reset carries credits of a
session that the reset has ended (interface, Reset). ``a_out_link_down`` and
``a_crd_link_down`` follow Link channels of the interface: a flit or a credit
message may cross the pins in the first and second cycle in which
``rvr_link_up`` reads low, and none may from the third. The link model checks
the flit side the same way (see Link model). A watchdog in the testbench fails
a test after 6,000 cycles without a flit or an AXI response while packets are
queued or still expected.

A test that holds an output's downstream credits on purpose says so with
``hold_credits(port, 1, 1)``, which also sets the port's bit of
``credit_hold_declared`` in ``rvr_tb_pkg``. The checker reads that vector on
its ``tb_credit_hold`` input, which is a testbench signal and not a router
pin. While the bit is set, ``a_out_credits_back`` leaves that port out, because
a hold and a lost credit look the same at the pins. Packets for the held port
may wait at any input, and the pins do not show which, so while any hold is
declared ``a_credits_back`` also leaves out an input whose VC-empty vector
shows a packet of its own still inside. ``hold_credits(port, 0)`` ends both
the hold and the declaration, and the next quiet spell of 2,048 cycles checks
the port again. Only ``version_wrap4``, ``row_shared_held``, ``column_held`` and the three class 0 order tests (``bank_rewrite_order``, ``restamp_order`` and ``own_id_order``) declare their holds. Note that the check
runs once per quiet spell, in the cycle in which the spell reaches 2,048
cycles, so a loss on a held port is caught only at a later quiet spell.

Tests
-----

Every test starts from random initial state (``-x-assign unique -x-initial
unique`` and ``+verilator+rand+reset+2``) with assertions on, resets the
router, reads ``ID`` in the first cycle after the release and brings the router
up as software would: wait for ``init_done``, set the identity and the port
roles, write the tables into bank 1, commit, write the same tables into bank 0
and close it, then set link enable. Ports take the roles terminal, local,
global, terminal in turn, so every tile row and column carries every role, and
at RADIX 16 and up the last port is disabled. Packets from terminal ports have a
zero routing word. Packets from local and global ports carry a Valiant routing
word (non-minimal, phase 1, Valiant group our own) that makes every next hop
legal.

.. list-table:: Top-level tests (``+TEST=``)
   :header-rows: 1
   :widths: 14 56 30

   * - test
     - stimulus and checks
     - cover points
   * - ``regs``
     - reset values of every global register and a sample of port registers, DECERR on holes, read-only registers and ports above RADIX, field widths, byte strobes, command registers with partial strobes, bank command refusals, table writes, refusals and read-back, map and reserved-set refusals while link enable is set, interrupt clear
     - every register, every bank command outcome
   * - ``basic``
     - one packet at a time from every input to every output at zero load, header latency measured, then random traffic from every input
     - every input role to every output role, own-router terminal, own-group router and remote-group destinations, lengths 1 to 9, all classes
   * - ``random``
     - random traffic on every port with multi-candidate tables, credit delays from 0 to 64, random gaps and interleaving
     - legality filter (disabled port, terminal hop to another router, global hops), interleaved VCs on input and output
   * - ``backpressure``
     - as ``random`` with some outputs at the full 100 m credit delay of 513 cycles
     - long credit round trip, shared pool exhaustion
   * - ``errors``
     - bad CRC, stomped tail, early tail, missing tail, early header, stray flits, bad length on every input, then an overflow; interrupt status and error capture
     - every row of the input outcome table
   * - ``linkdrop``
     - every link dropped under traffic, alternately while the model sends and while it receives, one 10-cycle flap in three
     - link down mid-packet in both directions, re-advertisement, re-routing
   * - ``reset``
     - reset in the middle of traffic with the links otherwise up, an AXI read in the first cycle after release, full bring-up and traffic again
     - reset under traffic, links and credits coming back
   * - ``reset_link_up``
     - nine rounds, each on an idle router whose senders hold every credit (9 reserved per VC and the shared pool). The link models keep every link up through the reset and take it low 1, 12 or 40 cycles after ``rvr_link_en`` falls, with a reset of one cycle or of 8 cycles, so that the link falls inside the reset or after it. In two rounds (40 cycles, both reset lengths) terminal input 0 has sent 3 flits of a 9-flit packet with another behind it on the same VC when the reset starts, so that the rest of the old session reaches the router after the release. In the rounds of 40 cycles the link model of port 1 also sends a reserved message of 9 credits for VC 0 after the release. In the last round the links stay up for 1,500 cycles, so software has set link enable again before they fall. The rules of the Reset section are checked for every port up to the first cycle in which its link is seen low: no credit message and no flit out, ``rvr_link_en`` low up to the cycle after, ``PORT_STATUS`` bits 2:0 and ``PORT_RCF`` bits 29:16 zero in reads after the release, no count of the old session's flits in the input's counters, and once the links are down no ``LINK_EVENT`` bit, no ``CRD_EXCESS`` and none of ``IRQ_STATUS`` bits 2, 5 and 8. After the bring-up every input must send exactly one message per pool (9 credits for each VC and ``BUF_FLITS`` - 108 shared) in consecutive cycles, and random traffic then runs with ``rvr_router_chk`` watching the credits. ``+RESET_ROUND=n`` runs one round
     - reset with a link that stays up, link falling inside and after the reset, old-session flits and credits after the release, link enable set before the link falls
   * - ``contain``
     - unprogrammed group and terminal entries, hop count above and at the limit, minimal packet in phase 1 in a foreign group, Valiant packet in its intermediate group, local flag set (at RADIX 16 a router entry with disabled port 15 beside local ports gives ``DROP_DISABLED``, as the disabled port counts and the local ones do not), then headers naming an open bank
     - every containment reason, re-stamp, escalation filter
   * - ``misroute_dest``
     - its own bring-up: ``OWN_ID`` group 40, router 6, port 3 global, port 0 terminal, terminal entry 3 of both banks on port 0. Four 2-flit class 1 packets arrive on VC 3 of port 3 with phase 1, local flag clear, epoch 0 and one hop, one at a time. Three are for group 40, router 6, terminal 3: non-minimal with Valiant group 300, minimal, and non-minimal with Valiant group 40. Each must leave on port 0 with no growth of ``DROP_MISROUTE`` of port 3. The fourth, non-minimal for group 41 with Valiant group 300, must not leave and must add exactly one to that counter
     - misroute check at a global input: destination group, Valiant group, neither
   * - ``reconfig``
     - the script ``dv/tests/cases/reconfig_rN.txt`` under 80% offered load: 20 operations (four table commits, four port disables and enables, two role changes and back, a role change to disabled and back, three class-mode changes (one class to UGAL, one to Valiant and one back to deterministic), three VC remaps including a class 0 level and its remap back). Every input whose link is up offers exactly 0.8 of its line rate in packets of 1 to 9 flits of random class and level, and each packet goes to an output drawn uniformly from those that the routes of the moment reach from its input, with a destination that the model routes there. The plan is worked out again whenever the tables or the usable ports change, and the test fails if it would offer some output more than its line rate. Drawing destinations uniformly instead would overload ports after some steps (the first commit sends terminals 1 and 2 both to port 3 at RADIX 16, which would offer it 1.6 of its line rate), and no router can serve that without stalling its inputs. The link models add no gaps of their own. Fails when an input waits more than 256 cycles with packets queued, when a packet is dropped for any reason other than ``DROP_DISABLED``, when the undelivered packets and ``DROP_DISABLED`` differ, or when a remap aborts or is refused. Prints the longest stall, the discards per reason and the highest offer to one output. With ``+NO_SCRIPT`` the same traffic runs for the script's wait cycles without the script
     - commits, mask and role changes, class modes and remaps under traffic
   * - ``order_disable``
     - ordering model case D1. One class 0 flow (terminal input, VC 0, one destination router whose entry holds a local and a global port) finds its port X from the first packet. X's downstream credits are then held and full-length packets follow until one (S) stops in the router, and more follow until the input holds a whole packet (A) that it has not read toward the switch (the sender's missing credits cover it). X's enable is cleared, the standby bank is opened, closed and committed unchanged, and C is sent. The credits come back 1,500 cycles later. No packet of the flow may leave before S, every packet must leave after the one sent before it, S through X, A and C through the other candidate, and ``ROUTE_VERSION`` must have grown by exactly 2
     - mask change and commit while a class 0 packet waits at the input for an unusable port
   * - ``order_held``
     - ordering model case D2. The same flow and stall, with the stopped packet Z in the switch (the input has returned every credit) and packets behind it until the input holds a whole packet A. X's enable is cleared and the credits come back 1,500 cycles later. No packet may leave before Z, every packet must leave after the one sent before it, Z through X and A through the other candidate
     - class 0 re-route behind an older packet still in the switch toward a disabled port
   * - ``throughput``
     - RADIX 64 only, every port injecting uniform random traffic (``make throughput``)
     - accepted throughput
   * - ``single_flow``
     - one flow of back-to-back packets from one terminal input VC to one terminal output in another tile row and column, for every length from 1 to 9, first in class 1 and then in class 0; the output rate from the header of the packet a quarter of the way in to the header of the last one is printed for each length and must be one flit per cycle
     - single-flow rate, the one-list and same-queue gaps
   * - ``single_vc``
     - one VC streams 9-flit packets to an output whose link model returns every credit 513 cycles after the flit (1.14 us, the 100 m round trip of the interface); after two round trips the rate over four is printed beside the reach that the credit protocol gives (9 reserved plus the shared pool over 513 cycles) and must be at least 97% of the rate that whole 9-flit packets in that space allow. The average credits that the output holds and flits that the input holds in the window are printed too
     - single-VC reach, the shared pool held by one VC
   * - ``single_vc_rsv1``
     - as ``single_vc``, with the output's link model reserving only the VC that the stream takes there and its ``PORT_DS_POOL`` written to match (that VC, shared size ``BUF_FLITS`` - 9) over a link-enable cycle, so the VC has the whole downstream buffer. The map keeps the other levels on VCs that the next router does not reserve, and no packet uses them. It runs outside CI (``make single-vc-rsv1``)
     - single-VC reach with one reserved VC
   * - ``row_shared_held``
     - design review N3. At RADIX 4, two VCs (6 and 7) of terminal input 0 send one-flit packets toward port 1, whose credits are held and declared with ``hold_credits``, one at a time until each keeps two packets in the input for 200 cycles, so they hold their reserved row space and the shared row space of the input's row pool in port 1's tile column. VC 3 of the same input then streams 9-flit packets to port 3 in the same column with its credits returned at once. After 300 cycles the rate at port 3's pins over 3,000 cycles must be the 5 flits in 6 cycles of Credit loops, within 2 flits over the window for its two ends. The stalled VCs must still hold the input at the end of the window and no packet may have left port 1 in it. The hold then ends and every packet must leave
     - the row credit loop with no shared row space, a declared hold
   * - ``vc_class_mix``
     - basic topology at every RADIX (terminal, terminal, local, global in each group of four ports), the group table entry of one group holding the first global port alone in both banks, credits returned at once. Ten cases, each started from an idle router. In each, the inputs send 12 packets apiece to that group, all queued in one cycle, with classes alternating between two values. Packets from local and global inputs carry the Valiant routing word. The cases are inputs 0 and 1 on VC 0 with classes 0 and 1, 0 and 2, and 0 and 3 (9 flits), inputs ``TILE_DIM`` and ``TILE_DIM`` + 1 (the next switch row) with classes 0 and 1, inputs 0 and 1 with 5-flit packets, then inputs 0 and 1 with class 0 on VC 0 and class 1 on VC 3, classes 1 and 2, and classes 2 and 3 on VC 0, inputs 0 and ``TILE_DIM`` (two rows), and input 0 alone. Every packet must leave within twice the output's time for all the flits at one flit per cycle plus the 12-cycle zero-load latency (456 cycles for 24 packets of 9 flits), exactly once, with class 0 of each input in order. A case that has not finished is watched for 1,000 cycles, the packets out, the output VCs with a packet half sent, the downstream credits the output holds and ``PORT_RCF`` are printed, and the router is reset and brought up again for the next case
     - class 0 and another class on one input VC in one switch row
   * - ``column_held``
     - every port terminal, and every next router reserving VCs 3, 6 and 9 (``PORT_DS_POOL`` written to match over a link-enable cycle). Port 1's link model keeps every flit of VCs 6 and 9, declared as a hold, and returns the others at once. Input 1 sends seven 9-flit packets on each of VCs 6 (class 2) and 9 (class 3) to port 1. Once they settle, the packets that found no credits stay in the router and hold the shared space of the column pool. Input 0 then streams one-flit and then 9-flit class 1 packets on VC 3 to port 1, and the rate at port 1's pins is taken over 3,000 cycles after 200. The same follows with the held packets sent from input ``TILE_DIM`` (the next switch row). The one-flit stream beside its own row's held packets must give the rate of Credit loops in the architecture (``COLUMN_HELD_FLITS`` in ``COLUMN_HELD_CYCLES``, 5 in 7), within 2 flits over the window, the 9-flit stream at least 9 in 15 (``COLUMN_NINE_FLITS`` in ``COLUMN_NINE_CYCLES``), and the one-flit stream beside the other row's held packets one flit per cycle.
     - the column credit loop with no shared column space, a per-VC hold
   * - ``adaptive``
     - the adaptive target. One global port, the only minimal candidate toward its group, returns credits at a quarter of the link rate. 40 more groups are reached through the other global and local ports, so a source decision always has a Valiant group. Every terminal input offers its share of 0.5 flits per cycle to the slow group in class 1, first in minimal adaptive mode and then in UGAL. Both delivered rates are printed, UGAL must deliver at least 75% of the offered 0.5, and every exit is checked against the model's choice
     - UGAL non-minimal and minimal outcomes, least-cost choice with changing occupancy, minimal adaptive mode
   * - ``valiant_off``
     - class 2 in Valiant mode to the group of one global port: first with every Valiant candidate usable (some packets must go non-minimal), then with every Valiant candidate port disabled (every packet leaves minimal through that port), then with that port disabled as well (every packet is contained and ``DROP_DISABLED`` grows by the number sent, because the only minimal candidate is on a switched-off port)
     - every Valiant candidate disabled, no legal candidate at a source decision
   * - ``hint_values``
     - ``HINT_CFG.send`` set and ``OCC_THRESH`` at 24, 33 and 44 below the idle count of a class (47 at 128 flits), so that three 9-flit packets on held credits take a class from level 0 to 3. One-flit packets from every terminal input keep every local output sending. The credits of every global and terminal output are held and three class 0 packets go to each, one per 300 cycles, then they are let go. The same follows with class 2 on the last global port, which shares its slot with another global port at RADIX 16 and up. Last, the link of a global port falls for 150 cycles. Every hint is checked (see Hint values), and the test fails unless each of the values 0 to 3 was seen on a slot with a global port where the counters allowed only that value
     - hint of every level, the highest class, a link down, terminal ports left out of the hints
   * - ``regmap``
     - before bring-up: the reset value of every register of every port (``PORT_STATUS`` [27:16] compared with the ``rvr_out_vc_empty`` pins while each link model holds two VCs busy and again with none, ``PORT_RCF`` reading 0x8 because an output with no packet is idle), every per-port counter and total, byte addresses, DECERR on holes in every range, on per-port addresses of ports at or above RADIX and on writes of read-only registers, field widths, strobes, the ``CLASS_MODE``, ``STATS_CTRL``, map and ``RCF_CMD`` refusals with their status codes. After bring-up: for each ``IRQ_STATUS`` source (overflow, framing, link change, remap abort, done, credit excess) the event is caused, then the line is compared with the status and enable bits with its bit masked, enabled alone, with the others enabled, after a clear without its byte strobe and after the clear; ``LINK_EVENT``, ``CRD_EXCESS``, ``EPOCH_SEEN`` and ``ERR_CAPTURE``, the lowest port captured when errors meet in one cycle
     - every register, every interrupt source and line
   * - ``stats_drops``
     - one packet per input with every header in the same cycle, four times: no route everywhere, mixed reasons (no route, hop limit, misroute), bad CRC everywhere, and the only route switched off; then 60 unroutable one-flit packets per input, a drop per cycle on every port; counters read back at the end
     - four events per port per cycle, every port at once
   * - ``stats_atomic``
     - a full-rate flow into one input and an unroutable packet every cycle at another; 120 reads of ``CNT_FLIT_IN`` (low word first), each between the pin tally 4 cycles before its address handshake and the tally at its data handshake; a clear of the port under traffic, after which reads lie between the counts since the clear's response and since its address. Both ends of the flow are cleared again once idle, so that the end-of-test balance sees neither the flow's headers in nor its headers out
     - the read rule of the Statistics section, clear under traffic
   * - ``crd_excess``
     - a reserved message of one credit when VC 3 holds 9, then 14 one-flit packets with the credits held (a tenth reserved packet would overflow the link model); a shared excess after ``PORT_DS_POOL`` is set to the real size; a reserved message for a VC outside the peer's reserved set. Counter, ``CRD_EXCESS0``, ``IRQ_STATUS`` bit 5, ``rvr_irq_error`` and ``ERR_CAPTURE`` are checked
     - credit excess, reserved, shared and outside the set
   * - ``crd_linkdown``
     - a credit message in the cycle the router first sees the link low, reserved at the limit and shared, with the link idle and with a packet half sent; afterwards the credits are held and the router may use only the advertisement; no ``CRD_EXCESS``
     - corner case: credit return in the same cycle as a link-down event
   * - ``epoch_mid``
     - 9-flit class 0 packets back to back from one input while six commits swap the flow between two ports; at least one commit must land between a header and its tail on the input pins; every packet whole, once, on a port of one bank, in order
     - corner case: epoch commit between a packet's header and tail
   * - ``linkdrop_window``
     - a 9-flit packet from a terminal input to local port X on an idle router, alone and beside a 9-flit packet of another class from a second input. X's link falls for 30 cycles once 1 to 8 flits of a packet have left, then 0 to 24 cycles after the first header is on the input, one trial each (66 falls). Each packet must leave whole, be lost whole on the wire or be counted once, as ``DROP_LINKDOWN`` at X or ``DROP_NOROUTE`` at its input. The flits that X's link model saw in the first and second cycle after each fall are printed, and at least one fall must catch a flit in the first
     - link down while the body of a packet is leaving, the loss window
   * - ``linkdrop_half``
     - the output link falls once 4 flits of a 9-flit packet have left, then with six more packets for that output queued; exactly one ``DROP_LINKDOWN`` for the single packet, the next packet leaves after the advertisement
     - corner case: link drop while the output holds half a packet
   * - ``remap_buffered``
     - class 0 packets buffered toward a port whose credits are held, remap of class 0 level 0 to VC 3 with the old VC kept busy at the peer: every class 0 header on VC 3 fenced with the old VC; remap back before the new VC has drained (fence VC becomes 3); no fence once both have drained; a remap that meets a link drop (``DONE`` or ``PEER``), fenced headers after the link returns
     - corner case: VC remap with packets of that class buffered, remap back before drain, remap meeting a link drop
   * - ``reset_regs``
     - reset under 0.9 offered load at a cycle with packets in the router and on the links (the test fails if there are none), a per-port counter read as the first access after the release, every reset value again, a second reset with a write as the first access, bring-up and traffic
     - reset alone, in mid-traffic, first access after it
   * - ``remap_chain``
     - review case C1: a level moved from a to VC 3 while a is kept busy at the peer, ``PORT_RCF`` shows the fence, a second move to VC 6 is refused with ``FENCE``, the move back to a is accepted
     - remap while a fence is pending
   * - ``remap_reuse``
     - review case C2: with the fence on a pending, class 0 level 1 and class 1 level 1 onto a are refused with ``FENCE``, then accepted once a has drained
     - another level onto a fence VC
   * - ``remap_abort``
     - review cases C4 and C11: a remap of class 1 level 0 over three ports, the last with a packet stuck in progress because its upstream stopped after three flits, ``QUIESCE_BOUND`` 64: ``ABORT`` at that port, ``RCF_DONE0`` lists the first two and their maps read the new VC, the aborted port's map and ``PORT_RCF`` fence fields unchanged, ``IRQ_STATUS`` bit 3 set and bit 4 clear, ``rvr_irq_reconfig`` high with the abort bit enabled and low after its clear; the packet finishes when its upstream resumes. Then a class 0 remap with bound 16 while the peer keeps every credit and the old VC's empty bit: ``DONE`` with the fence set, because the quiesce waits only for the tail of the packet in progress
     - abort in a walk, no rollback
   * - ``remap_drain``
     - review cases C7 and D6: class 0 level 0 remapped and remapped back on a link with the 513-cycle credit delay under 0.8 load; both ``DONE``, order kept, fenced headers counted
     - remap on a long link under load
   * - ``map_write_link_down``
     - review case C8: with link enable clear and the peer showing the old VC busy, a ``PORT_VC_MAP`` write moving class 0 level 0 off it is refused, then accepted once the peer's bit is set
     - map write against a VC the peer still holds
   * - ``role_change_c0``
     - review case C6: a class 0 packet held toward X, X changes role between local and global, ``ROUTE_VERSION`` grows by one, the next packet of the flow must leave after the held one
     - role change of a usable port
   * - ``disable_only_route``
     - a destination whose only route is switched off under 0.5 load: every packet to it is ``DROP_DISABLED``, delivered again after the enable; an entry with a switched-off local port and a terminal port toward another router gives ``DROP_DISABLED``, because the terminal hop is never allowed there and is not counted, and ``DROP_DISABLED`` must grow by one and ``DROP_NOROUTE`` not at all
     - the containment rule for switched-off ports
   * - ``drop_disabled``
     - a router entry holds local port L beside terminal port X, for a router other than ours. With L's enable clear, four packets (1, 3, 5 and 7 flits) from every other input must each be counted as ``DROP_DISABLED`` with the local flag clear and as ``DROP_NOROUTE`` with it set (no counted candidate), and with L enabled and its link down as ``DROP_NOROUTE``. Then ``BUF_FLITS`` one-flit packets per input, spread over the 12 VCs, wait for L with its credits held, and L is switched off as the credits are let go. Packets in the switch leave on L, and those that waited at an input are routed again and dropped. ``DROP_DISABLED`` must grow by the undelivered packets that the model predicts as ``DROP_DISABLED`` from the header as received and the state after the switch-off (every one of them), ``DROP_NOROUTE`` must not grow, ``REROUTE`` must grow by at least the number of waiting packets dropped, and at least one must have waited
     - the counted-candidate rule at the first routing and on a re-route (the case of the RADIX 64 reconfiguration run)
   * - ``epoch_seen``
     - review case S4: ``EPOCH_SEEN`` set by a terminal header (active bank), by a header keeping a standby epoch, and for the active bank by a re-stamped header; 20 clears under traffic after which the flag comes back
     - epoch flags
   * - ``fence_input``
     - design review D5 and C3: six class 0 packets of VC 0 wait toward a port whose credits are held, then a class 0 header on VC 3 with the fence bit and fence VC 0 arrives for another port, then another packet of VC 0 and a class 0 packet of VC 5. The fenced packet must leave after every older packet of VC 0 and is not held by the later one, the VC 5 packet leaves while the fence waits, and no fence bit is forwarded. Variants: an older packet with a bad CRC, an older packet contained, an older header dropped for overflow (which the target must not count, so the fenced packet must still leave), and four in which nothing may hold the header (fence bit on class 1, fence VC equal to its own VC, fence VC 12, the fenced packet itself contained, whose ``DROP_NOROUTE`` must be counted while the older packets still wait)
     - the input fence, a counted packet dropped at the input, ignored fence bits
   * - ``role_disabled_input``
     - a local port's role is set to disabled with its link up: ``ROUTE_VERSION`` grows by one, ``PORT_STATUS`` shows link up and not usable, four packets from it to every other output are delivered, one packet toward it from every other input is counted as ``DROP_DISABLED``, and the link stays up
     - an input whose role is disabled
   * - ``version_wrap``
     - review case C5: the class 0 flow of ``order_disable`` with packet A held toward X, then X disabled and a spare port toggled 255 times, so ``ROUTE_VERSION`` is back at its value when A was routed; the next packet C, routed with the same 8-bit version, must leave after A. A second round keeps three more packets waiting behind A during the 256 steps
     - route-version wrap with a class 0 packet held
   * - ``version_wrap4``
     - ``version_wrap`` with four packets behind A in the second round, the case as first written. The source then has no credits for C until the hold ends, no flit moves for over 2,048 cycles, and the test declares its hold on X to ``rvr_router_chk`` (see Bound checker). C must go in before the last of the four has left, so that it still meets an older packet of its version in the router, and must leave after it
     - route-version wrap behind a queue of four, declared credit hold
   * - ``epoch_late``
     - review case C9: a header stamped before a commit is kept in the link model for 2,000 cycles after ``EPOCH_SEEN`` was cleared, so its bit stays clear. Sent while its bank is open, it is re-stamped (one ``RESTAMP``) and sets only the active bit; a second one sent after the bank is closed with a new terminal entry follows the new entry and sets its own bit. The test shows the limit that the known issues list, it does not fix it
     - late header of an old epoch
   * - ``peer_rsv``
     - review case C10: with the credits held, the peer's reserved space of VC 3 is full across a link drop, so ``PORT_RCF`` [19] stays clear and a remap of class 2 level 0 onto VC 3 is refused with ``PEER``; once the credits come back it is accepted. The peer then drops VC 3 from its reserved set at a link up: ``PORT_RCF`` follows, the map keeps VC 3, no error, abort or status change is reported, and class 1 and 2 packets still leave through the shared pool
     - peer reserved set at link up, conservative refusal
   * - ``reroute_rate``
     - review case C13: one-flit class 1 packets from every input pile up toward a local port X whose credits are held, with a second candidate Y in the same entry, then 0.8 offered load of one-flit packets to the ports other than X and Y starts and X is switched off (its credits released in the same cycle); every waiting packet is routed again to Y. Y carries the whole backlog, so the load leaves it out, and Y is never offered more than its line rate. Prints the number waiting, the ``REROUTE`` count and the longest input stall, which must be at most 256 cycles
     - re-route rate under load
   * - ``mode_reroute``
     - review case C15: class 1 packets decided in Valiant mode wait toward a global and a local port whose credits are held, then class 1 goes back to deterministic and the global port is switched off, so the packets waiting for it are routed again under the new mode. ``NONMIN`` counts source decisions, so it must be at least the number of packets that left non-minimal (the re-routes run in deterministic mode) and at most that number plus the ``REROUTE`` count, because a packet whose first decision went non-minimal and which a re-route sent minimal counts once and leaves minimal. The end-of-test checks of the total and of each port's counter allow the general range, from the non-minimal exits less the re-routes to the exits plus the re-routes and the packets that never left; every exit is checked by the scoreboard
     - class-mode change before a re-route
   * - ``role_change_load``
     - the Role change under traffic section at 0.8 offered load: a local port changes to global and back through two role changes, then a terminal port becomes disabled and terminal again, 300 cycles apart. Right after the first write a role write to a global port must be refused with SLVERR and leave that port's ``PORT_CFG`` unchanged. ``PORT_CFG`` and ``PORT_STATUS`` of the changing port are then read, followed by ``ROLE_STATUS``. When that read still shows busy, the change was pending at both reads, so ``PORT_CFG`` must hold the old role, ``PORT_STATUS`` must read not usable and pending, and after the refused write the code must read ``BUSY`` with busy, port and role still those of the pending change. When it shows the change ended, it must read ``DONE`` with the port and role. A change can be put in force 14 cycles after its write when little is routed to the port, which is often the case at RADIX 4, so the test prints how many changes it saw pending. At the end ``ROLE_STATUS`` must read ``DONE``, ``PORT_CFG`` the new role, ``IRQ_STATUS`` bit 6 set and ``ROUTE_VERSION`` the model's. Every exit is checked against the role log (see Role changes), every packet not delivered must be counted as ``DROP_DISABLED``, no other drop is allowed and no input may stall over 256 cycles
     - role change under load, second role change refused, switched-off role and back
   * - ``epoch_present``
     - ``EPOCH_PRESENT`` reads 0 when idle. A class 1 packet is held toward a terminal port whose credits are held, the bank is made standby by a commit and ``EPOCH_SEEN`` cleared, and for 1,200 cycles the bit of the packet's bank must stay set while ``EPOCH_SEEN`` stays clear. A packet of the new active bank is then sent behind it, and both bits must read 1 12 cycles after its header went in. In round 0 the credits come back and the bits must read 0 8 cycles after the last of the two headers left; in round 1 the output link goes down for 400 cycles and the bits must clear while the link is down
     - presence of a held packet of a standby bank, cleared by its exit and by a link-down drop
   * - ``c0_session``
     - class 0 across link sessions: a terminal input sends class 0 on VC 0 toward a port whose credits are held until it holds two whole packets, then its link drops for 40 cycles. In the new session it sends one class 0 packet on each of VCs 6, 8 and 10 to the same port, which fit the credits that the held packets leave, and one on VC 7 to a free port, and class 1 to the free port: the class 1 packet must leave within 800 cycles and no class 0 packet of the session may. A third session sends class 0 on VC 9 to the free port while the second is held. Once the credits come back, every packet of a session must leave after every packet of the earlier one. Then the router is reset while it holds class 0 packets, and after the bring-up four class 0 packets must each leave within 400 cycles
     - session target, several sessions pending, classes 1 to 3 not held, reset of the router
   * - ``peer_check``
     - the link model of a local port leaves VC 7 out of its reserved set at a link up: ``PORT_RCF`` bit 28 sets, ``IRQ_STATUS`` bit 8 and ``rvr_irq_link`` (with bit 8 alone enabled) go high, the clear takes them low and bit 28 stays. Then the peer reserves no VC at all: bit 29 sets with bit 28 and [27:16] clear, bit 8 is raised again, and class 1 to 3 packets still leave. With link enable clear, class 3 level 0 is moved to VC 0, ``PORT_DS_POOL`` leaves VC 9 out of the reserved set, and ``PORT_VC_MAP1`` writes that would put an entry on VC 9 are refused with SLVERR and leave the map unchanged, while a write within the set is accepted. With the map and ``PORT_DS_POOL`` restored and bit 8 cleared, the link comes up with every VC reserved at the peer, and 40 cycles later bits 28 and 29, ``IRQ_STATUS`` bit 8 and ``rvr_irq_link`` must all read 0
     - peer reserved miss interrupt, peer that reserves nothing, map writes against the peer's reserved set
   * - ``fence_wrap``
     - the next router's remap fence after the gone count has run more than 1,024 past the target. Six class 0 packets of VC 0 wait toward a port whose credits are held, and class 0 packets of VC 3 are sent toward a second held port until one waits in the input. A one-flit class 0 header on VC 3 with the fence bit and fence VC 0 queues behind it. The first port is let go, its older packets leave, and 1,100 one-flit class 0 packets of VC 0 pass. VC 0 then goes quiet and the second port is let go. The fenced packet, whose fence opened when the older packets had gone, must leave within 2,000 cycles and after the packet ahead of it. If it does not, 1,100 more packets of VC 0 are sent so that the run drains
     - remap fence compare past half its range, fence VC quiet
   * - ``session_flap``
     - a terminal input holds class 0 packets of VC 0 toward a port whose credits are held, and its link goes down and up six times, 30 cycles down each time. After each rise three two-flit class 0 packets for the same destination arrive on a VC of their own (1 to 6), and one class 1 packet for a free port. The class 1 packets after the first four rises must leave while the credits are held, and none of the class 0 packets after them may. Once the credits come back, every class 0 packet must leave exactly once and after every packet that arrived before its rise, and a new class 0 packet must then leave within 400 cycles. This is class 0 order per input and destination across all six rises, which the four pending sessions of the Class 0 order section do not give for the fifth and sixth. The test does not check when the link layer gets its credits after each rise
     - more link sessions than the input keeps pending
   * - ``role_commit``
     - a role change of a local port with no traffic, then a ``PORT_CFG`` write that would start a role change at a global port, written 2 to 40 cycles after the first, one trial per offset. The end cycle E of the first change is taken from ``rvr_irq_reconfig`` with only ``IRQ_STATUS`` bit 6 enabled, which rises in cycle E + 2 (interface, End of a role change), and the second write's cycle from the later of its address and data handshakes, the register file taking it one cycle later. A write whose later handshake is two or more cycles before the rise is taken in E + 1 or earlier and must be refused with SLVERR and leave the port's ``PORT_CFG`` unchanged, and a later one must start the second change, which must end ``DONE``. After a refusal ``ROLE_STATUS`` must read exactly the first change's port and role, ``DONE`` and busy clear. The sweep must produce both outcomes and at least one refusal taken in E or E + 1. ``ROUTE_VERSION`` is checked against the model after each trial
     - role write in the cycle in which another role change is put in force
   * - ``linkdown_pick``
     - a 3-flit and a 9-flit packet from a terminal input toward a local port on an idle router, and the output's link is dropped for 30 cycles 2 to 28 cycles after the first header is on the input, one trial per offset, which covers the cycles in which the output picks either header and sends either tail. Each packet must leave whole or be counted once, as ``DROP_LINKDOWN`` at the output or, when its header is routed while the link is down, as ``DROP_NOROUTE`` at the input, and a packet sent after the link is back must leave within 400 cycles on the new advertisement. Credits are checked at the link model and by ``rvr_router_chk`` as in every test
     - link down in the cycle in which an output picks a header
   * - ``peer_reset``
     - ``PORT_RCF`` bits 28 and 29 of every port read 0 140 cycles after the bring-up, and ``IRQ_STATUS`` bit 8 has stayed clear since reset, because every peer reserves every VC and sends its whole advertisement within the grace of the Peer checks section. The link model of a local port then leaves VC 7 out of its reserved set, bit 28 and bit 8 set, and the router is reset with the miss live. ``PORT_RCF`` of that port must read 0x8 in the first access after the reset, and bits 28 and 29 of every port and ``IRQ_STATUS`` bit 8 must read 0 before any link is up and, as above, after the next bring-up with every VC reserved at the peers
     - peer check state and interrupt from reset

   * - ``role_again``
     - design review E1. A local port with no traffic changes its role, and 6 to 18 cycles after that write a write of a third role to the same port follows, one trial per offset. Nothing drains, so E must be exactly w + 13. A write taken up to E + 1 must be refused with SLVERR and leave ``ROLE_STATUS`` at ``DONE`` of the first change and ``PORT_CFG`` at its new role, and a write taken from E + 2 must start a change from that role to the third one, which must end ``DONE``. Then a packet held toward the port makes every change of it abort, with ``ROLE_TIMEOUT`` at 40, and the same role is written again 34 to 44 cycles after the first write. ``rvr_irq_reconfig`` must rise in w + 42. A write taken up to E must be refused and leave ``ABORT``, and a write taken from E + 1 must start a new change, read at once as busy with ``ABORT`` and the port pending, which aborts 40 cycles after its own write. Both sweeps must hit the last refused and the first accepted cycle, and ``ROUTE_VERSION`` is checked against the model after each trial
     - role write to the port of the change that has just ended
   * - ``role_bound``
     - design review E6. A global port X changes to local while packets routed to it from a terminal input wait for its credits, which come back 60 cycles after the write. From the cycle after the write's response a local input sends one one-flit packet per cycle whose only candidate is X, in turn an A packet (phase 1, local flag clear), which X can take only as a local port, and a B packet (phase 0, local flag set), which X can take only as a global port. E must be at least w + 13, no later than the later of w + 13 and h + 7 (h the cycle of the last header on X of a packet routed before the write), and after the first credit message on X's credit pins after the release. ``ROLE_STATUS`` must read busy in three reads after w + 17. No B packet may leave, no A packet with its first route cycle up to E may leave, and every A packet with its first route cycle at E + 3 or later must leave on X as a local hop. The input's ``DROP_DISABLED`` must grow by the B packets routed up to E plus at most those routed in E + 1 and E + 2, and ``DROP_DISABLED`` and ``DROP_NOROUTE`` together by every packet of the stream that was dropped. The stream must have packets of both kinds on both sides of E
     - bound of E against the drain, first route cycle that sees the new role, no route to the old role during the change
   * - ``crd_round``
     - design review E10. The credit messages of a terminal input at ``rvr_in_crd_*`` are collected from the rise of its link to the first cycle without one. An idle input must send 13 messages in 13 consecutive cycles, one per pool, with 9 credits for each VC and 20 shared. Then the input holds packets toward a port whose credits are held, with the reserved pool of VC 4 full, and its link drops for 10 cycles. The round must hold exactly the pools that have free space, each once with the credits its sender held before the fall, so VC 4 sends nothing. Next the link stays down for 400 cycles while the held packets leave, and the round must give back the whole buffer once. With ``PORT_RSV_VC`` at 0x0F3 the round is 6 reserved messages and 74 shared credits, and with every VC reserved again it is 13 messages. No message may follow any of these rounds within 30 cycles. Last, the release of the held credits is swept over 16 cycles around the rise, so that credits free while the round runs. In every trial each pool that had space at the fall must send in the part of the run before any pool repeats, with at least that space, and at least one trial must have a freed credit inside the round
     - advertisement round at a rise of the link, full reserved pool, credits freed while the link was down and during the round, smaller reserved set
   * - ``peer_walk``
     - design review E11, first case. Class 3 level 0 of global port P2 is moved to VC 6 with link enable clear, so that VC 9 is free there. A remap of class 1 level 0 to VC 9 over local port P1 and P2 is accepted and waits at P1, where a packet on the old VC stopped after three flits because its upstream stopped. Meanwhile the link of P2 falls and rises, and its new session reserves every VC but VC 9. Once the grace has passed, ``PORT_RCF`` of P2 must show that set with bits 28 and 29 clear, both maps must still hold the old entry, ``RCF_STATUS`` must read busy and ``IRQ_STATUS`` bit 8 clear. The upstream then resumes, and ``PORT_VC_MAP0`` and ``PORT_RCF`` of P2 are read in turn until both have changed. Bit 28 must read 0 in every read up to the last read of the old entry and 1 in every read after the first read of the new one, and ``rvr_irq_link``, with bit 8 alone enabled, must rise between 3 cycles after that last read and 2 cycles after that first read. The remap must end ``DONE`` with both ports in ``RCF_DONE0``, bit 28 and ``IRQ_STATUS`` bit 8 must be set, and class 1 packets to P2 must leave on VC 9 on shared credits
     - swap at a port whose link flapped during the walk
   * - ``peer_map_up``
     - design review E11, second case. The map of local port X is moved off VC 9 with link enable clear, and the next session of X reserves every VC but VC 9. Link enable is then cleared while the link model keeps the link up. A ``PORT_VC_MAP1`` write that puts class 3 level 0 back on VC 9 must be accepted, ``PORT_RCF`` bit 28 must read 1 in the next read, and ``rvr_irq_link``, with bit 8 alone enabled, must rise exactly in w + 3. Once the link falls, bits 28 and 29 and bits 27:16 must read 0, and a new session with every VC reserved must leave bit 28 and ``IRQ_STATUS`` bit 8 clear
     - map write with link enable clear while the link is up
   * - ``peer_cmd_map``
     - design review E11, bit 28 against the remap command. The next session of global port X reserves every VC but VC 9, with class 3 level 0 of X first moved to VC 6 with link enable clear. A remap of class 1 level 0 to VC 9 on X must be refused with ``PEER`` and X, and bit 28 of X must read 0 in every read from before the command to 12 reads after its status. X is then put back on VC 9 with link enable clear, so bit 28 reads 1 and ``IRQ_STATUS`` bit 8 is set and cleared. A remap of class 1 level 0 to VC 0, which is advertised, must still be refused with ``PEER``, because the map after it keeps VC 9. A remap that moves class 3 level 0 of local port P1 and X to VC 6, with ``QUIESCE_BOUND`` 40, must end ``ABORT`` at P1, which holds a packet whose upstream stopped, with ``RCF_DONE0`` clear and X still on VC 9. The same remap of P1 alone must end ``DONE``. Bit 28 of X must read 1 in every read during both walks. The remap of X alone must end ``DONE`` and leave bit 28 at 0. ``IRQ_STATUS`` bit 8 and ``rvr_irq_link`` (bit 8 alone enabled) must stay low from the clear to the end, because bit 28 only falls
     - ``PORT_RCF`` bit 28 against a refused command, a walk held at an earlier port, an abort before the port, a walk of another port
   * - ``crc_cut``
     - a 9-flit class 1 packet from a terminal input to a local port X with one bit of its tail CRC flipped, and X's link falls for 40 cycles once 1 to 8 flits of it have left X, one trial each. Then the source stops after three flits, X's link falls once 1 or 2 of them have left, and the source goes on while X is down or once it is up again. The header has been read toward the switch in every trial, so the input's ``STOMP_CRC`` must grow by one and its ``DROP_CRC`` not at all (interface, Input framing and errors), and X's ``DROP_LINKDOWN`` must grow by one when the link model saw the packet cut and stay when the whole packet left, stomped, before the fall or in the two cycles after it (interface, Link down at an output). A packet sent after each trial must leave within 400 cycles
     - a packet cut at an output with a bad tail CRC, the CRC found before and after the cut
   * - ``remap_first_hold``
     - design review H8. A one-flit and then a nine-flit class 1 packet from a terminal input to an idle local port X, with a remap of class 1 level 0 at X between VCs 3 and 6 and ``QUIESCE_BOUND`` 4, one trial per cycle, with the header arriving from 24 cycles before to 16 cycles after the cycle w in which the command is taken. A remap with no packet, with ``PORT_VC_MAP0`` read back to back, gives the cycles in which the map reads the old and the new entry. A packet on the new VC needs ``DONE`` and may leave 0 to 3 cycles later than the 12 of zero load, a packet on the old VC must leave on time, and an ``ABORT`` leaves the map and ``RCF_DONE0`` alone and its packet on the old VC. Every held header must leave in the same cycle P after w. The header due at P - 4 was granted in the controller's first held cycle, and it must leave on the old VC with the remap aborted. The header due at P - 3 must leave on the new VC 3 cycles late. Every swap with its packet on the old VC must have the tail out before the tail of any aborted trial
     - header at an empty output pool in the controller's first held cycle, quiesce bound 4, swap and abort against the tail on the old VC
   * - ``link_fall_credit``
     - Link channels, credit side. Terminal input 0 streams class 1 packets toward local port 1 while port 1's credits are held, until the input holds six whole packets. The credits then come back, and 20 cycles later the link of port 0 falls for 30 cycles k cycles after a header is on ``rvr_in_flit_*``, for k = 0 to 8, with 9-flit and then one-flit packets (18 falls). With f the first cycle in which ``rvr_link_up`` reads low, no credit message may be on ``rvr_in_crd_*`` from f + 2 up to r + 2, r being the first cycle of the link high again. The input must have received a flit in f - 4 to f - 1, hold at least 18 flits at f (flits in less flits out of port 1 since the trial began) and port 1 must send at least 8 flits in f - 4 to f + 11, so that credits free in f, f + 1 and f + 2. The sender must hold the whole buffer again once the input is idle. The cycle of the last message is printed
     - credits due in the cycles after a fall, the last message of a session
   * - ``link_fall_flit``
     - Link channels, flit side. Local port 1 sends 9-flit packets from terminal input 0, then from inputs 0 and 3 on two classes that interleave on the link, then the same while input 1 receives a stream of its own, and its link falls for 30 cycles k cycles after a header is on ``rvr_out_flit_*``, for k = 0 to 8 (27 falls). No flit may be on ``rvr_out_flit_*`` from f + 1 while the link is low, and the output must have sent a flit in f - 1 or f. The rule for credit messages is checked at the same falls
     - the last flit of a session, a fall with both directions busy
   * - ``excess_irq``
     - Credit excess and Interrupts. With only ``IRQ_STATUS`` bit 5 enabled and every credit of the pool home, each port in turn gets one reserved message of 1 credit (VC 3) and of 9 credits (VCs 7 to 10), and one shared message of 1 credit and of the whole shared pool, each started 0 to 3 cycles after the first of 12 reads of ``CRD_EXCESS0`` and ``IRQ_STATUS`` (64 messages). With c the cycle of the message on ``rvr_out_crd_*``, ``rvr_irq_error`` must rise in c + 1 to c + 5, every read taken up to c must read 0, every read taken from c + 5 must read the port's bit in ``CRD_EXCESS0`` and bit 5 alone in ``IRQ_STATUS`` (the link change bit is left out), and ``CNT_EVT[CRD_EXCESS]`` must grow by one. The spread of the rise and of the reads is printed
     - the stated bound of a credit excess at the pins and in both registers
   * - ``excess_exact``
     - Credit excess, the exact case. The test keeps local port 1's credits as the pins show them (messages less the length of each header sent) and notes every message that brings a counter exactly to its limit (9 on a reserved VC, the shared size of ``PORT_DS_POOL`` on the shared pool). The advertisement after a link-enable cycle must bring all 13 counters to their limit, and then 2, 9 and 14 one-flit packets and three 9-flit packets go out while the credits are held, so that the returned credits come back merged and bring the reserved and then the shared counter back to the limit. No message may go above the limit at the pins, and ``CRD_EXCESS0``, ``IRQ_STATUS`` bit 5, ``rvr_irq_error`` and ``CNT_EVT[CRD_EXCESS]`` must stay clear
     - credit returns that fill a counter exactly, the advertisement
   * - ``remap_walk``
     - VC remap under traffic, the walk time on an idle router. Every port of the build takes part (the disabled last port at RADIX 16 has its link enabled for the test). Class 1 level 0 moves from VC 3 to VC 6 and back over every single port, the first n ports for every n from 2 up, the last two, all but port 0, and the even and the odd ports, and then onto the VC it already uses over every port. The time of a walk runs from the cycle in which ``RCF_CMD`` is taken to the rise of ``rvr_irq_reconfig`` with ``IRQ_STATUS`` bit 4 alone enabled. Every walk must end ``DONE`` with its last port, ``RCF_DONE0`` must list the ports and their maps must read the new VC. Every one-port walk must take the same time T1, and a walk over n ports must take T1 + 19 (n - 1) cycles exactly. The interface does not give T1, so it is printed and not checked. Runs at RADIX 4 in CI and at RADIX 16 outside it, where the last walks cover all 16 ports
     - walk time over every port count, a walk that leaves the entry in place
   * - ``bank_reuse``
     - design review P5. The link models of the local and global ports stand for neighbour routers: each stamps its packets with its own active bank and keeps the seen and present flags that software would read there (a packet is present while it waits in the neighbour, and the seen flag is set by the packets it stamps and the headers it receives). Both banks get generation 0 of a set of terminal, router and group entries before traffic, and every generation moves each entry to another port. Under 50% offered load of random classes and lengths from every input, software then does four rounds: it waits for the standby bank by the two-pass rule, opens it, writes the next generation entry by entry 10 to 40 cycles apart, closes it and commits on every router, one at a time in a random order 20 to 200 cycles apart. One neighbour keeps a packet of the old bank for 400 to 1,200 cycles after each fabric-wide commit. The rule clears ``EPOCH_SEEN`` of the bank on every router, waits 2 cycles (the link model delivers a flit one cycle after it drives it), reads ``EPOCH_SEEN`` and ``EPOCH_PRESENT`` of every router one at a time, waits 18 cycles after its last read and reads them all again, and starts over when a read shows the bank. Every header is judged at the pins against the exits that the closed banks gave when it came in (a header from a terminal port takes the active bank, one from a neighbour its epoch's bank or, if that bank is open, the active bank re-stamped), and both states of a bank command are accepted for a header on the pins from the call of the command to its response. The test fails when an exit matches none of them, when the rule passes at its first try after round 0, when a packet of the bank is still in the router or a neighbour once the rule has passed, when any header is re-stamped or ``RESTAMP`` grows, when a packet is routed with other entries of its bank than the ones its neighbour stamped it for, when a packet does not leave or any drop is counted, and when no read of our flags showed the bank. Prints the commits, the headers routed with each bank, the tries of the rule and the longest wait
     - bank reuse by the two-pass rule under traffic, a packet of the old bank held in a neighbour, writes to a bank under traffic, commits meeting headers
   * - ``bank_reuse_early``
     - the same traffic and neighbours, with the rule broken. After the standby bank is written and committed, the neighbours commit 1,500 cycles late, and software opens the bank that has just gone standby at once, writes its next generation entry by entry 40 cycles apart and closes it before they commit. The same follows after the commit back. The headers that the neighbours stamp with the open bank must leave re-stamped with the active bank's exits (interface, Containment), those that they stamp after its close must leave with its new entries (interface, Epochs and table banks), and at least one of each must occur in each round. ``RESTAMP`` and each neighbour port's ``CNT_EVT[RESTAMP]`` must grow by exactly the headers that left re-stamped, and no packet may be lost or dropped. The interface states no other outcome for a reopen that breaks the rule
     - a bank opened under headers of its epoch, late headers routed by a rewritten bank, ``RESTAMP`` per header
   * - ``bank_epoch_order``
     - Class 0 order when one input VC meets both banks in one route version. ``OWN_ID`` is group 5, router 3. At RADIX 4 ports 0 and 1 are terminal, port 2 local and port 3 global, and at RADIX 16 the test takes the first two terminal ports and the first local port of the usual layout. Terminal entry 20 names the first terminal port X in bank 0 and the second, Y, in bank 1, and entries 21 and 22 name X and Y in both banks. Bank 0 is active and bank 1 standby, both closed, and no register is written after that. The next router behind X keeps every credit, and 9-flit class 0 packets on VC 0 from terminal input Y to terminal 21 take the 9 reserved credits of VC 0 at X and then shared ones until a 9-flit packet fits in neither pool (three packets at 128 flits, which leave 2 shared credits). Packet A (class 0, 9 flits, terminal 20, routing word 0x00008004, epoch 0) then arrives on VC 0 of the local input, is routed with bank 0 to X and waits there. Packet B (one flit, routing word 0x0000C004, epoch 1) follows on the same VC 40 cycles later, and its bank names Y. The next router returns X's credits 300 cycles after B's header. B must leave after A, by the scoreboard's class 0 order check and by the cycles of the two headers at the output pins, and A must not leave while X's credits are kept. The case then runs again with the banks swapped, with A of epoch 1 waiting at Y and B of epoch 0 going to X. Prints the cycles in and out of A and B
     - a class 0 packet routed with the other bank than an older one of its input VC that waits at a stalled output, epochs kept at a local input
   * - ``framing_stream``
     - one-flit stomped class 1 packets at line rate on VC 3 of terminal input 0 to the last terminal port, 300 of them, then a stray flit on VC 5 of the same input, then 300 more. ``IRQ_STATUS`` bit 1 is enabled alone, so ``rvr_irq_error`` shows it in its own cycle. Each flit on the input pins is logged with the lower-code ingress events it brings (a stomped tail, a packet cut by a header). The input must not idle from the first stomped flit to the last, bit 1 must not rise before the fault and must rise no later than 5 cycles after it plus one for each lower-code event from the flit before the fault to the last one (interface, Interrupts), and ``ERR_CAPTURE`` must name the input and ``FRAMING``. ``CNT_EVT[FRAMING]`` and ``CNT_EVT[STOMP_FILL]`` are read in turn every 20 cycles during the stream and printed. At the end the input's ``CNT_EVT[STOMP_ARRIVED]`` must equal the stomped tails, ``CNT_EVT[FRAMING]`` must be 1 and ``CNT_EVT[STOMP_FILL]`` 0, besides the end-of-test counter check
     - a framing fault in a line-rate stream of one lower-code event per flit
   * - ``framing_cut``
     - as ``framing_stream``, with the fault a stomped one-flit header on VC 6 that cuts a 9-flit packet sent four flits long before it, so the fault brings ``STOMP_FILL`` and ``STOMP_ARRIVED`` beside ``FRAMING``. Lower-code events then come faster than one per cycle, so by the order of the Interrupts section ``FRAMING`` cannot pass while the stream goes on. Bit 1 must not rise up to the last stomped flit and must rise within the same bound, no read of ``CNT_EVT[FRAMING]`` whose data handshake came before the last stomped flit may return 1, and at the end ``STOMP_ARRIVED`` must equal the stomped tails, ``FRAMING`` 1 and ``STOMP_FILL`` 1
     - a ``FRAMING`` event held by lower-code events, released when the stream stops
   * - ``framing_idle``
     - three cases on an idle terminal input with the same checks and bound: a stray flit alone (bit 1 within 5 cycles), a stray flit on VC 3 right behind 20 stomped one-flit packets on it (within 6), and the cut of ``framing_cut`` alone (within 7)
     - the stated delay of bit 1 with no, one and two lower-code events ahead
   * - ``bank_rewrite_order``
     - Class 0 order across a change that leaves ``ROUTE_VERSION`` alone. Basic topology at any RADIX, ``OWN_ID`` group 5 and router 3, bank 0 active and bank 1 standby, terminal entry 7 on terminal port 0 in both banks. Port 0's link model keeps every flit and returns no credit. Terminal input 1 sends 1 + (``BUF_FLITS`` - 108) / 9 class 0 packets of 9 flits on VC 0 for terminal 7 (three at 128 flits), which take the 9 reserved credits of VC 0 and leave fewer than 9 shared ones, and the test checks that count at the pins. Local input 2 then sends class 0 packet A (9 flits, VC 0, endpoint (5, 3, 20), phase 0 with the local flag set, epoch 1). Terminal entry 20 is port 0 in bank 1 and port 1 in bank 0, so A is routed with bank 1 to port 0 and must still be inside 60 cycles after its header. Bank 1 is opened, entry 20 of it is written to port 1 and the bank is closed, with no header arriving meanwhile. B (4 flits, same VC, endpoint and epoch) follows and is routed with the new entry to port 1. Port 0 returns its credits 300 cycles after B's header. A must leave port 0 and B port 1 with B's header after A's, ``ROUTE_VERSION`` must read the same before and after the commands, and the scoreboard checks the order as in every test
     - a bank rewritten between two class 0 decisions of one input VC that both read it
   * - ``restamp_order``
     - the stall and packet A of ``bank_rewrite_order``. Bank 1 is then opened and left open, and B of epoch 1 follows, so it is re-stamped and routed with bank 0 to port 1. The same checks, and the input's ``CNT_EVT[RESTAMP]`` must grow by exactly one
     - a re-stamped header behind an older one of its VC that was routed with the bank just opened
   * - ``own_id_order``
     - the same stall, with terminal entry 20 on port 0 and the group entry of group 5 on global port 3 in both banks. A (epoch 0) goes by the terminal table to port 0 and waits. ``OWN_ID`` is then written to group 6 and router 3, which leaves ``ROUTE_VERSION`` alone, and B for the same endpoint goes by the group entry of group 5 to port 3, a global hop that phase 0 allows. The interface gives no cycle from which a header sees a new ``OWN_ID``, so B is sent 60 cycles after the write's response. The same checks as ``bank_rewrite_order``
     - an ``OWN_ID`` change between two class 0 decisions of one input VC that moves the endpoint from the terminal table to the group table
   * - ``epoch_moved``
     - the stall of ``bank_rewrite_order``. Terminal entry 20 (Y) is port 0 in bank 0 and port 1 in bank 1, terminal 22 (X) is port 1 in both, and the group entry of group 9 (W) is the first global port in both. A (Y, 9 flits, epoch 0) from the local input waits at port 0. Sixteen X and W packets of 1 to 4 flits, epochs 0 and 1 in turn, follow on VC 0, then B (Y, 4 flits, epoch 1). Every X and W packet must leave by its port within 200 cycles while A waits, because its decision is bank-free and keeps A's tag (architecture, Class 0 ordering inside the router). B must leave port 1 after A, by the scoreboard and by pin cycles. Then, with nothing held, X and W streams of 192 packets with alternating epochs must run at one flit per cycle at 1 and 9 flits. This is case D9 of ``doc/models.rst``
     - bank-free packets of both epochs passing a held bank-bound one of their VC, a moved destination kept in order, the bank check on the terminal flops and the group RAM
   * - ``epoch_candidates``
     - group entries with several candidates, read from the local input with phase 0 and the local flag clear. P is the first global port and Q the second local port, or the input itself at RADIX 4. Swap: bank 0 holds [P, Q] and bank 1 holds [Q, P], and the hash slot is 2. Streams with alternating epochs leave by P and Q in turn, in order, and the rate is printed. Tail: the banks differ only in the candidate after the one chosen (slot 0). Skip: the banks differ only in a candidate that escalation (a terminal port) or the port range (port RADIX) removes (slot 1). Both must run at one flit per cycle. P's ``enable`` is then cleared, and the swap stream must leave by Q alone at one flit per cycle. The expected port is worked out from the hash slot and checked at every exit
     - the other bank's candidates through the same filter and deterministic choice, agreement once a candidate is switched off, the rate of a destination whose exit the banks give differently
   * - ``epoch_pair_rate``
     - terminal 20 (Y) is port 0 in bank 0 and port 1 in bank 1, and terminal 23 (Z) the other way round. Y always comes with epoch 0 and Z with epoch 1, in turn on one VC, so both leave by port 0 and every decision steps the segment. The rate at 1 and 9 flits is printed and not checked (known issues)
     - the cost of binding per segment rather than per destination
   * - ``epoch_rate``
     - the class 0 rate of one input VC across epoch changes (interface, Class 0 order). VC 0 of the first local port sends 192 class 0 packets back to back with a minimal routing word (phase 0, local flag set), to the last terminal port or in turn to the last and the first terminal port. Both banks are closed and hold the entries of the bring-up, so every decision is bank-free, and every link model returns credits at once. The headers carry epoch 0 throughout (pattern a), epochs 0 and 1 in turn (b), or an epoch that changes every 8 headers (c), each with 1-flit and 9-flit packets. The rate is taken at the output pins from the header of packet 48 to the last header out, and the cycles that each epoch change adds are printed. Every packet must leave with its epoch's bank and in order per destination. With one destination every pattern must run at one flit per cycle at both lengths. With two destinations, patterns b and c may take at most 2 cycles more than pattern a, because a bank-free decision never steps the segment and the window ends on headers of two outputs. Runs at RADIX 4 in CI and at RADIX 16 outside it
     - headers of both epochs for destinations that both banks send to one output, at the rate of one epoch
   * - ``epoch_mix``
     - class 0 order with neighbour headers of either bank (interface, Epochs and table banks and Class 0 order). Both banks get entries for up to three terminals of our router, three routers of our group and three other groups, one candidate each, and every entry names another port in bank 0 than in bank 1. Every input offers 60% load to these destinations, 70% of it class 0 on VCs 0 and 1 and the rest classes 1 to 3, with credit delays from 0 to 64 cycles and random gaps. Every header from a local or global port names bank 0 or 1 at random, which is legal because both banks are closed. One output at a time returns no credits for 100 to 600 cycles, 50 to 400 cycles apart, so that packets wait for it. Eight times, 1,500 to 2,500 cycles apart, software opens the standby bank, moves 2 to 6 of its entries to a port that the active bank does not give them, 20 to 120 cycles apart, closes it and commits, so headers that name the open bank meanwhile are re-stamped. ``OWN_ID`` is left alone. Every header is judged at the pins as in ``bank_reuse`` and the scoreboard checks class 0 order. Every packet must leave, no drop may be counted, and ``RESTAMP`` and each neighbour port's ``CNT_EVT[RESTAMP]`` must grow by exactly the neighbour headers that left with the other epoch. The test prints how many consecutive class 0 headers of one neighbour input, VC and destination named different banks, how many of those found the older packet still in the router, and how many of these the banks sent to different ports. It fails when the second count is zero
     - class 0 headers of one VC routed with both banks in one route version while the older one waits, a bank opened, rewritten, closed and committed between class 0 headers of a VC

``make test-top`` builds RADIX 4 and 16 once each and runs, on seed 1, every
test above but ``throughput`` on the RADIX 4 build, the tests of
``TOP_R16_TESTS`` in ``dv/top/top.mk`` and ``throughput`` on the RADIX 16
build, and the link model self-test (see CI run time). The RADIX 64 build runs outside CI.
``make top-r64`` runs ``basic`` on it as the smoke test, ``top-run-r64-<test>``
runs any other test, and ``make throughput``, ``make latency-r64``, ``make
adaptive-r64`` and ``make reconfig-r64`` take the figures. A run passes when it prints ``PASS`` and exits
with status 0. ``TOP_SEED`` changes the seed. A test named in ``TOP_XFAIL`` in ``dv/top/top.mk`` is a known failure listed in ``doc/known_issues.rst``. It still runs and must print its figures, its failure is reported as a known issue and does not stop ``make test-top``, and a run that crashes before printing them fails as usual.

The RADIX 64 testbench is verilated hierarchically. Every input port, output
port and tile takes its number on tie-off inputs (``cfg_port_id``,
``cfg_tile_row``, ``cfg_tile_col``) that ``rvr_router`` ties to constants, so
the 64 instances of each have one parameter set. ``dv/top/rvr_hier.vlt`` makes
``rvr_inport`` (with its route unit), ``rvr_outport`` and ``rvr_tile``
hierarchical blocks, each verilated and compiled once. The single instances of
``rvr_ctrl``, ``rvr_reconf`` and ``rvr_depart`` are blocks too, so that they
compile in parallel with the rest. RADIX 4 and 16 are built the same way.

The earlier RADIX 64 builds (the first rows of the table below) were large
because Verilator 5.052 does not link the libraries of parameterized
hierarchical blocks into the final top-level run. Every block has ``RADIX`` as
a parameter, so the final run verilated the whole router again inside the
top-level model, after compiling each block on its own as well. A flat model
has one copy of a module's code per instance, and the code of one input port
or tile grows with ``RADIX`` too (13 MB and 6 MB at RADIX 64 against 3.6 MB
and 2.5 MB at RADIX 16), so the flat top-level model would hold about 1.5 GB
of C++ at RADIX 64, seven times the RADIX 16 one. We found this with
``--stats`` and the sizes of the generated C++ on the RADIX 4 and 16 builds.
The RADIX 16 top-level model came out at 214 MB of C++ with the blocks and
without them, and the block wrappers were nowhere in it. The build now passes
an empty ``--hierarchical-params-file`` to every run, which makes the final run
use the block libraries. Earlier, while the port and tile numbers were
parameters, the build either produced 193 blocks and 1.8 GB of C++ or left a
top-level model that had not finished verilating after 45 minutes.

.. list-table:: Generated C++ and Verilator memory (verilation only, ``--stats``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - build
     - C++
     - Verilator peak
     - Verilator time
   * - RADIX 4, flat
     - 54 MB
     - 0.5 GB
     - 35 s
   * - RADIX 16, flat
     - 214 MB
     - 1.5 GB
     - 185 s
   * - RADIX 16, six blocks, before the fix (top-level model only)
     - 214 MB
     - 1.5 GB
     - 181 s
   * - RADIX 16, six blocks, with the parameter file (top-level model only)
     - 35 MB
     - 0.6 GB
     - 26 s
   * - RADIX 64, with the parameter file, top-level model
     - 95 MB
     - 1.4 GB
     - 82 s
   * - RADIX 64, with the parameter file, the six blocks
     - 124 MB (departure network 85 MB, input port 13 MB, control plane 11 MB, tile 6 MB, output port 5 MB, reconfiguration controller 3 MB)
     - 1.1 GB (departure network)
     - 176 s (departure network), under 20 s each for the others

What is left in the RADIX 64 top-level model is mostly one copy per port of
the testbench and of the block wrappers: the 64 link models (22 MB, their
tasks are inlined per instance), the wrappers of the 192 port and tile blocks
with the bound router checker (31 MB), and the tests with the upper tester,
whose tasks Verilator inlines at every call (40 MB). Making the link model one
class with its code once would save about a fifth of the top-level model. It
was not done, because the build meets its target without it.

Four more settings belong to the hierarchical build. The block wrappers treat
every output as combinational, so the registered outputs make false loops
through the blocks and ``UNOPTFLAT`` is turned off for this build. The
generated main starts one thread, so ``--hierarchical-threads`` must stay at
1, or the binary stops at once because the model asks for more threads than
its context has. Verilator joins the C++ files into one per build job by
default, which gave compilers of 2.8 GB in the earlier build, so this build
keeps them in groups of a few MB (``--output-groups 40``). The number of
blocks verilated and files compiled at once is ``TOP_JOBS_r64``, up to four
and one per 3 GB of the memory available when make starts, and
``TOP_OPT_r64`` is the C++ optimisation (``-O1`` unless set). A RADIX 4
build with the same hierarchical settings, made by hand as a check, gave the
flat build's figures exactly: ``basic`` 12 cycles, ``throughput`` 0.9616,
``reconfig`` 143 cycles with 4,006 packets of which 145 were counted as
``DROP_DISABLED``, ``adaptive`` 93.7%, and ``backpressure``, ``errors``,
``linkdrop`` and ``reset`` passed.

.. list-table:: RADIX 64 testbench build
   :header-rows: 1
   :widths: 28 18 20 18 16

   * - make target and settings
     - wall time
     - processor time
     - peak memory
     - result
   * - ``make BUILD=build TOP_JOBS=3 build/top/r64/Vrvr_tb_top``, ``-O1``, blocks ignored by the final run
     - 25.2 minutes
     - 30.1 minutes (1,556 s user, 252 s system)
     - 4.2 GB in one process, 5.6 GB for the build
     - stopped, not finished
   * - the same with ``TOP_JOBS=2``
     - 10.8 minutes
     - not recorded
     - 3.5 GB for the build
     - stopped while ``rvr_depart`` compiled, before the top-level model
   * - ``make BUILD=/tmp/r64b TOP_JOBS=3 /tmp/r64b/top/r64/Vrvr_tb_top`` with the six blocks of ``rvr_hier.vlt``, ``-O1``, blocks ignored by the final run
     - about 45 minutes until stopped
     - not recorded
     - 8.6 GB in the top-level Verilator process, 2.8 GB in each compiler of the top-level model
     - stopped during the C++ compile of the top-level model, because the machine ran out of memory beside other builds
   * - ``make VL_JOBS=1 build/top/r64/Vrvr_tb_top`` on this tree, ``TOP_JOBS_r64`` 4 from 12 GB available, ``-O1``
     - 30.3 minutes
     - 71.5 minutes (4,091 s user, 194 s system)
     - 1.45 GB in one process (the top-level Verilator run), 4.4 GB for the build (its processes summed every 5 s)
     - built

That build ran under the big-job lock on the shared machine of 8 cores and
24 GB, while other work kept the load average between 15 and 20 and left 1 to
4 GB free for most of it, so the build alone would be shorter. A first start
of the same build had found only 4 GB available, took one job and was stopped
after three minutes for a restart. On two cores the processor time gives at
least 36 minutes, and the verilation of the departure network (3 minutes) and
of the top-level model (1.5 minutes) run alone, so the build should stay under
an hour there too. That was not measured. The binary is about 45 MB in memory
and simulates about 90 RADIX 64 cycles per second of processor time while
the router is idle (``basic`` set-up), so several runs can go side by side.

A RADIX 64 run does not fit in CI. The build alone takes 71.5 minutes of
processor time, about half of the 135.8 minutes that the whole CI run used on
six cores, and the two-core CI run is already expected to miss its 75
minutes without it.

Input port cases
~~~~~~~~~~~~~~~~

The input port has a testbench of its own (``dv/unit/inport``), which ``make
test-inport`` runs at RADIX 4 with 128-flit buffers. A link sender drives the
input pins from one queue per VC and keeps the credits it is given. A stand-in
tile takes the row bus, checks every flit against the packet it belongs to and
returns the row pool credits. Like a tile, it queues the flits per column and
input VC, and each column grants the oldest flit at the heads of its queues. A
case can hold a whole column (``tile_hold``), one queue (``row_hold``) or the
departure notices. The tile also checks that every queue holds whole packets
with at most one open packet behind them, which is what the row lane gate
gives (``doc/architecture.rst``, Input port), so a case fails on a mixed
queue even without ``rvr_inport_lane_chk``.

.. list-table:: Input port cases (``+TEST=``)
   :header-rows: 1
   :widths: 14 10 76

   * - case
     - seeds
     - stimulus and checks
   * - ``smoke``
     - 1
     - one header at an idle input, which must reach the row bus 6 edges after the pins, then every class at every length
   * - ``random``
     - 1, 2, 3
     - 1,500 packets on random VCs and classes, 4% with a bad CRC and 3% stomped, under random column holds, row credit delays of 0 to 12 cycles, link credit delays of 0 to 8 cycles and sender gaps
   * - ``bank``
     - 1
     - the row bus stopped until the buffer is 80% full, then read at a random rate. Prints the read cycles lost to bank conflicts above 80% fill
   * - ``forced``
     - 1, 2
     - the buffer filled to within two slots and read at a random rate while the sender refills freed slots, then a second fill read one row credit at a time while stray flits arrive. Prints the holds of the read register
   * - ``early_hdr``
     - 1
     - a header arrives on a VC whose cut packet has already started toward the switch
   * - ``crc``
     - 1, 2
     - bad tail CRCs at every distance between the header's start and the tail, with and without column holds. Both the drop and the stomp must be seen
   * - ``overflow``
     - 1
     - headers that fit neither their reserved nor the shared pool while the row bus is stopped, each counted as ``DROP_OVERFLOW``
   * - ``fill``
     - 1
     - an early tail, missing tails, stray flits and bad lengths, each finished with fillers and counted as a framing event
   * - ``link_flap``
     - 1
     - the link drops with a partial packet on every VC and comes back, three times
   * - ``advert``
     - 1
     - the credit advertisement at a rising link, with packets held in the buffer, and a new reserved set
   * - ``localhop``
     - 1
     - packets that came over a local hop, which may leave only on the global port of their entry
   * - ``reroute``
     - 1, 2
     - class 0 order through a re-route, when the head's output becomes unusable while it waits
   * - ``reset``
     - 1
     - a reset in mid-traffic, no route lookup out of reset in either bank state, then traffic again
   * - ``reset_up``
     - 1
     - a reset while the link stays up. No flit of the old session is taken and no credit is returned until the link has been low, and the next rise advertises the whole buffer once
   * - ``rate``
     - 1
     - one flow from one VC to one output at every length, classes 1 and 0, at one flit per cycle on the row bus from the fifth header to the last tail
   * - ``version_wrap``
     - 1
     - class 0 tags through a wrap of the 8-bit route version, before and after the older packet has entered the switch
   * - ``remap_fence``
     - 1
     - design review D5, C3 and O2. A fenced class 0 packet waits for the older packets of its fence VC and not for a later one, a dropped packet counts as gone and a later drop does not
   * - ``reroute_rate``
     - 1
     - 48 one-flit packets wait toward a port whose row credits are used up, the port becomes unusable, and every one must be routed again within 104 cycles
   * - ``session``
     - 1
     - class 0 packets of a new link session wait until those of the old session have gone, class 1 does not wait, and a second session waits for the first
   * - ``session_full``
     - 1
     - six link drops within one drain, the fifth and sixth with four sessions pending, so ``rvr_link_en`` must stay low until the oldest session opens
   * - ``fence_wrap``
     - 1
     - a fenced packet behind a head without row credits while 1,100 class 0 packets of its fence VC pass, which would wrap 11-bit counts
   * - ``vc_mix``
     - 1
     - classes 0 and 1 in turn on VC 4 toward tile column 1 at line rate, class 0 of 9 and class 1 of 5 flits and then 5 and 9, 160 packets, while the queue of VC 4 in column 1 is held for 5 to 30 cycles after every 10 to 40. The same follows with classes 0 and 2, with 0 and 3, and with 0 and 1 beside 160 packets of the other VCs toward column 0. Every packet must leave whole, class 0 in order per destination, and no queue may take a flit of a second open packet. In every phase the gate must hold at least one header, and no header may wait on the gate while more than AGE_T3 + NLISTS - 1 (51) packets of the other list finish. Prints the headers held, the most packets of the holding list in one wait (the one open when the wait starts included) and the longest wait
   * - ``c0_bank_step``
     - 1
     - class 0 headers of VC 6 toward one output, in nine phases. In each, X is in the switch with its departure notice held when Y is routed, and Y must stay out exactly when the two differ in route state: epochs 0 and 1 in either order, bank 1 opened in Y's first route cycle, a cycle before it or a cycle after it (then Y goes in and the next header waits), bank 1 opened and closed again between them, and ``OWN_ID`` changed in Y's first route cycle or a cycle before it. X's notice is then let through alone and a second header must follow Y in Y's state. 24 headers with the epoch changing every second one close the case. The testbench takes a header's route state from the pins and the cycle after them, and checks on the row bus that no class 0 packet of the VC enters while an older one of another state is in the switch. Prints the headers held and the headers let in beside their own state
   * - ``c0_bank_free``
     - 1
     - class 0 headers of one VC from a local input with the real route lookup's bank check. Group 0 has the same exit in both banks and a moved group another port in bank 1. Alternating epochs to group 0 must keep one tag and fill the row lane at one flit per cycle at 1 and 9 flits. A moved packet of bank 1 must wait for the departure of one of bank 0. A bank-free decision and a drop of bank 0 between two bank-bound decisions of bank 1 keep the segment, and a bank-bound one of bank 0 after them steps and waits. A bank-free decision of bank 1 after a bank-bound one of bank 0 keeps the binding, so a bank-bound one of bank 1 steps and waits. A version step starts an unbound segment that the next bank-bound decision binds, and a segment stepped by a bank-bound decision is bound by it. With bank 1 open a header of epoch 1 is re-stamped and bank-bound. Each decision's tag, bank and same bit are checked

Faults for the role tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``rvr_tb_tests_role.svh`` were each run on copies of ``rtl/``
with one deliberate fault, planted after the tests were written. These are
test bugs made on purpose to show that the checks can fail. They are not
part of the design or of the mutant table (``doc/mutants.rst``). Each copy was
built at RADIX 4 without coverage and all five tests ran on it, as
``make BUILD=<copy>/build RTL_DIR=<copy>/rtl COVERAGE=0 MUTANT_COPY=1
top-run-r4-<test>``.

The last fault passed all five, and ``peer_cmd_map`` was written for it from
the interface alone. The fault makes bit 28 follow the map that a remap command
would give rather than the port's own map. The two differ for a port whose map
uses a VC that the next router has not advertised, or whose command names such
a VC. In ``peer_walk`` every VC of the command's map is advertised when it is
written, and ``peer_map_up`` writes no command, so neither meets the case.
``peer_cmd_map`` makes both kinds at a port with VC 9 missing at its peer. On
the copy it fails in the first of them, a command refused with ``PEER``: bit 28
read 0 in every ``PORT_RCF`` read, but ``IRQ_STATUS`` bit 8 and ``rvr_irq_link``
rose, so the bit read 1 for a time too short for the reads. Its later errors
follow from bit 8 staying set. The copy's RTL was opened only to plant the fault.

.. list-table:: Deliberate faults, each in a copy of the RTL
   :header-rows: 1
   :widths: 16 30 30 24

   * - file
     - line in the design
     - line in the copy
     - tests that fail
   * - ``rvr_ctrl_ports.v``
     - ``wire role_blocked = rcf_role_busy_q || rcf_role_wr_valid_q;``
     - ``wire role_blocked = rcf_role_busy_q;``
     - ``role_again`` (a role write in E + 1 accepted, ``ROUTE_VERSION`` off)
   * - ``rvr_ctrl_link.v``
     - ``off_next[p] = !cfg_port_enable_q[p] || rcf_role_pend_q[p] ||``
     - ``off_next[p] = !cfg_port_enable_q[p] ||``
     - ``role_bound`` (packets routed to the pending port under its old role, stopped by the scoreboard's role check before the test's own), ``role_again`` (``ROUTE_VERSION``)
   * - ``rvr_reconf.v``
     - ``wire role_drained = (role_state_q == R_DRAIN) && !(|(cnt_port_busy_q & rcf_role_pend_q));``
     - ``wire role_drained = (role_state_q == R_DRAIN);``
     - ``role_bound`` (``ROLE_STATUS`` not busy while the drain is held), ``role_again`` (the changes that should abort are put in force)
   * - ``rvr_inport_credit.v``
     - ``crd_ptr_q <= (crd_pick == SHARED_INDEX[POOL_BITS-1:0]) ? {POOL_BITS{1'b0}} : crd_pick + 1'b1;``
     - ``crd_ptr_q <= {POOL_BITS{1'b0}};``
     - ``crd_round``, in its sweep only (a pool with a freed credit sends twice in the round). Its four exact rounds pass, because an idle round keeps the order either way
   * - ``rvr_reconf.v``
     - ``rcf_irq_peer_q <= |((peer_miss_shown & ~peer_miss_q) | (peer_none_shown & ~peer_none_q));``
     - ``rcf_irq_peer_q <= |((peer_miss_q & ~peer_miss_shown) | (peer_none_shown & ~peer_none_q));``
     - ``peer_walk`` and ``peer_map_up`` (no ``rvr_irq_link`` for bit 28)
   * - ``rvr_outport_fence.v``
     - ``end else if (!out_link_up_q) begin``, which clears the advertised set while the link is down
     - ``end else if (1'b0) begin``
     - ``peer_walk`` and ``peer_map_up`` (``PORT_RCF`` bits 27:16 keep VC 9 from the earlier session, so bit 28 never reads 1)
   * - ``rvr_reconf.v``
     - ``peer_miss[p] = |(used_all & ~out_rsv_seen_q[p*VCS+:VCS]);``
     - ``peer_miss[p] = |(used_after & ~out_rsv_seen_q[p*VCS+:VCS]);``
     - ``peer_cmd_map`` (``IRQ_STATUS`` bit 8 and ``rvr_irq_link`` set by a command refused with ``PEER``). ``peer_walk`` and ``peer_map_up`` pass on it

Faults for the event tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``rvr_tb_tests_events.svh`` other than ``epoch_rate``, which
has had no such run, were each run on a throwaway copy of the testbench with
one deliberate fault in its expectation, chosen by
``+EXPECT_FAULT=n`` in the copy only. These are test bugs made on purpose to
show that each test can fail, and they are not in the project. The copy was
built at RADIX 4 without coverage (``make BUILD=<copy>/build COVERAGE=0
<copy>/build/top/r4/Vrvr_tb_top``, 6.5 minutes of wall time) and run on seed 1.
The same copy without a fault passes every test but ``bank_reuse_early``.

.. list-table:: Deliberate faults in a copy of the testbench
   :header-rows: 1
   :widths: 18 42 40

   * - test
     - fault in the expectation
     - outcome
   * - ``bank_reuse``
     - a neighbour's header of a standby bank is expected with the active bank
     - fails at the first neighbour header of the old bank after a commit (packet 457, header in at 1995, left port 0 where port 3 was expected)
   * - ``bank_reuse_early``
     - a header of an open bank is expected with that bank, not re-stamped
     - fails at the first re-stamped header to leave (packet 406, header in at 1980, 5 cycles after the open was taken)
   * - ``framing_stream``
     - the stray flit's ``FRAMING`` is expected to wait for the whole stream, as the known issue first said
     - fails, bit 1 at 1539 with stomped tails up to 1835
   * - ``framing_cut``
     - the bound counts only the fault's own lower-code events, not those of the stream behind it
     - fails, bit 1 at 1846 against 1546
   * - ``framing_idle``
     - the delay of bit 1 is taken as 4 cycles
     - fails in the stray case (bit 1 5 cycles after the fault) and the cut case (7 against 6)

Faults for the link-down and credit-hold checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link-down window and the declared credit hold of ``rvr_router_chk`` were
tried on throwaway copies of the tree with one deliberate fault each. These
are test bugs made on purpose, not part of the design or of the mutant table.
Each copy was built at RADIX 4 without coverage (``make VL_JOBS=1
build/top/sweep/Vrvr_tb_top`` in the copy) and its binary was run on seed 1
with the plusargs given below.

.. list-table:: Deliberate faults, each in a copy
   :header-rows: 1
   :widths: 34 30 36

   * - fault
     - run
     - outcome
   * - RTL copy: ``rvr_router`` renamed and wrapped by a module that adds a shared message of one credit on ``rvr_in_crd_*`` in cycle N after every fall of ``rvr_link_up`` (1 is the first cycle in which the pin reads low)
     - ``linkdrop_half`` and ``crd_linkdown`` with ``+FAULT_OFFSET=3``, 2 and 1
     - N = 3: both stop on ``a_crd_link_down`` at the first fall. N = 2 and 1: both pass, as the interface allows
   * - the same RTL copy with the checker's earlier bound (``LOSS_CYCLES`` = 3)
     - the same runs with ``+FAULT_OFFSET=3``
     - both pass, so the earlier checker missed a credit in the third cycle
   * - link model copy: the first credit message of port P at or after cycle C carries one credit fewer than the model frees
     - ``version_wrap4`` with ``+FAULT_PORT=2 +FAULT_CYCLE=3800``, so that port 2, the flow's other candidate, loses one credit at cycle 3829 after the first round
     - ``a_out_credits_back`` stops the run on port 2 (127 credits at quiescence, 128 before) at cycle 6320, while the hold on port 1 is declared (it ends at cycle 6715)
   * - the same copy
     - ``version_wrap4`` with ``+FAULT_PORT=1 +FAULT_CYCLE=6715``, the held port's first message after its hold ends
     - ``a_out_credits_back`` stops the run on port 1 (127 of 128) at cycle 8846, in the quiet spell at the end of the test
   * - the same copy without the fault, with ``hold_credits`` made to drop the declaration (``+NO_DECLARE``)
     - ``version_wrap4``
     - ``a_out_credits_back`` on port 1 (101 of 128) and ``a_credits_back`` on port 0, the flow's source (101 of 128), both at cycle 6320, as the four-packet case failed before. The same copy with the declaration and without a fault passes

Fault for the row lane gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row lane gate was taken out of a throwaway copy of ``rtl/`` to show that
``vc_mix`` fails without it. This is a test bug made on purpose, not part of
the design or of the mutant table. The copy was built without coverage
(``make BUILD=<copy>/build RTL_DIR=<copy>/rtl COVERAGE=0 test-inport-build``)
and every input port run of ``make test-inport`` was made on its binary, once
as usual and once with ``+verilator+error+limit+100000``, so that an
assertion does not stop the run before the testbench's own checks.

.. list-table:: Deliberate fault, in a copy of the RTL
   :header-rows: 1
   :widths: 16 30 18 36

   * - file
     - lines in the design
     - lines in the copy
     - runs that fail
   * - ``rvr_inport_lists.v``
     - ``assign list_lane = !(lst_open[C0_BASE+LIST_VC] && lst_col[(C0_BASE+LIST_VC)*TILE_BITS+:TILE_BITS] == COL_CONST);`` for a class 1-3 list and ``assign list_lane = !vc_open[hd_port_q[l][TILE_BITS-1:0]];`` for a class 0 list
     - ``assign list_lane = 1'b1;`` in both
     - ``vc_mix`` stops on ``a_lane_header_alone`` of ``rvr_inport_lane_chk`` at cycle 1322 of its first phase, where the header of class 0 packet 2 follows class 1 packet 1 of VC 4 into column 1 while packet 1 is open. With the stop lifted the stand-in tile reports the same header in the queue of VC 4 and column 1, and the run ends at the testbench's error limit. ``random`` (seeds 1 to 3) and ``overflow`` fail the same way, by chance of their traffic, and the other 22 runs pass

Faults for the interface cycle tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``rvr_tb_tests_iface.svh`` take the cycle of a pin value to be
the cycle in which it is on the pin, as the link model does for a fall, and
the cycle of a register access to be the one of Registers in the interface.
They were also run on one throwaway copy of the testbench in which the
expectation of each test was moved by one cycle, or by one credit for
``excess_exact``. These are test bugs made on purpose to show that the checks
can fail. They are not part of the project. The copy was built at RADIX 4
without coverage (``make BUILD=<copy>/build COVERAGE=0
<copy>/build/top/r4/Vrvr_tb_top``) and each test ran on seed 1.

.. list-table:: Deliberate test bugs, all in one copy of the testbench
   :header-rows: 1
   :widths: 40 18 42

   * - expectation in the copy
     - test
     - outcome
   * - a credit message allowed up to f, not f + 1
     - ``link_fall_credit``
     - fails with 12 errors, one for each fall whose last message was in f + 1, the first at the fall in cycle 1720
   * - a flit allowed up to f - 1, not f
     - ``link_fall_flit``
     - stops at the error limit, the first error at the fall in cycle 1295, whose last flit left in f
   * - the excess bound 4 cycles, not 5
     - ``excess_irq``
     - stops at the error limit, the first error on the message in cycle 1251, with ``rvr_irq_error`` high from 1256
   * - the shared limit of the pin count one below the size in ``PORT_DS_POOL``
     - ``excess_exact``
     - fails with 2 errors: the advertisement brings 12 of the 13 counters to their limit, and one message goes above it
   * - 18 cycles for each further port of a walk, not 19
     - ``remap_walk``
     - fails with 15 errors, the first on the walk over ports 0 and 1, which took 25 cycles against 6 for one port

Measured figures
----------------

.. list-table:: Figures
   :header-rows: 1
   :widths: 22 18 22 38

   * - figure
     - target
     - measured
     - make target and conditions
   * - zero-load latency, header in to header out
     - at most 12 cycles
     - 12 cycles (min, max and mean over 240 packets) at RADIX 16, and 12 cycles over 252 packets at RADIX 64
     - ``make latency``: RADIX 16, ``basic`` test, every input to every output, one packet in the router at a time; the same 12 cycles at RADIX 4 (``top-run-r4-basic``). ``make latency-r64``: the same test on the RADIX 64 build, where every active input sends four packets to random outputs
   * - accepted throughput
     - at least 85% of port bandwidth
     - 97.84% at RADIX 64 and 94.25% at RADIX 16 on commit 82f1578, 96.32% at RADIX 4 on commit 9f950f0
     - ``make throughput``: RADIX 64, 64 ports, uniform random destinations over every output, 1 to 9 flits, full offered load (each input keeps 16 packets queued), credit delay 0, 20,000-cycle window after 2,000 cycles of warm-up. The RADIX 16 figure is ``+TEST=throughput`` on the RADIX 16 binary with the same settings and 16 ports
   * - longest input stall in the reconfiguration script
     - at most 256 cycles
     - 1 cycle at RADIX 64 on commit 73ba00b and 1 at RADIX 16 on commit 668a366 (``make reconfig-r64``, ``make test-top-r16``), and 12 cycles at RADIX 4 in the CI runs of commit 9452cbf (``make test-top``), met. The RADIX 4 stall was 1 cycle on commit 9f950f0, before the class 0 segment stepped on bank and bank state changes. A segment step after each commit of the script makes a class 0 head wait until its VC has drained (``doc/architecture.rst``, Class 0 ordering inside the router), which would account for it, but the stalled input was not traced
     - ``top-run-r16-reconfig``, ``top-run-r4-reconfig`` and ``make reconfig-r64``: 80% offered load as planned above, credit delays 0 to 12, the scripts in ``dv/tests/cases/``; ``+NO_SCRIPT`` for the figure without the script
   * - packets lost in the reconfiguration script
     - none but ``DROP_DISABLED``, each counted
     - none lost uncounted: 3 of 57,172 packets not delivered at RADIX 64 on commit 73ba00b, 3 of 13,480 at RADIX 16 on commit 668a366, and 2 of 3,419 at RADIX 4 on commit 9452cbf, each counted as ``DROP_DISABLED``, met
     - as above; the run prints the discards per reason
   * - adaptive routing with one slow global port
     - UGAL delivers at least 75% of an offered 0.5 load; minimal figure printed beside it
     - 99.4% with UGAL (49.5% of it non-minimal) and 50.1% in minimal adaptive mode at RADIX 64, 100.9% (51.2% non-minimal) and 50.0% at RADIX 16 (commit 82f1578), 94.4% (47.4% non-minimal) and 50.0% at RADIX 4 (``top-run-r4-adaptive``, commit 9f950f0); all pass
     - ``make adaptive`` (RADIX 16, in ``make test-top-r16``; RADIX 4 in ``make test-top``) and ``make adaptive-r64`` (RADIX 64, outside CI): ``+TEST=adaptive``, class 1, slow port's link model frees one flit every 4 cycles, 20,000-cycle window (10,000 at RADIX 64) after 2,000 cycles of warm-up, minimal adaptive phase then UGAL phase
   * - single-flow rate
     - one flit per cycle for every length from 1 to 9
     - 1.000 flits per cycle for every length in classes 1 and 0 at RADIX 4 and 16
     - ``top-run-r16-single_flow`` and ``top-run-r4-single_flow`` (``+TEST=single_flow``), classes 1 and 0, credit delay 0
   * - one VC on its reserved row credits, the shared row and column space held by stalled VCs
     - one flit per cycle (design review R4)
     - 1.000 at RADIX 4 (seeds 1 to 3) and 16 (0.800 at RADIX 4 and 16, seed 1, with four reserved flits per VC)
     - ``make test-switch``, case ``stream``: 2,000-cycle window, row credits reach the lane drivers three cycles after the tile returns them, as at the input port
   * - one (class, level) queue on its reserved column credits, the shared column space held by stalled queues
     - one flit per cycle (design review R4)
     - 1.000 in the tile alone at RADIX 4 (seeds 1 to 3) and 16 (0.572 at RADIX 4, seed 1, with four reserved flits and the credit counted a cycle after it arrives). Not met in the router, which gives 5 flits in 7 cycles for one-flit packets whose output VC holds fewer credits than a 9-flit packet (``doc/known_issues.rst``)
     - ``make test-switch``, case ``column_stream``: 2,000-cycle window, column credits returned three cycles after the flit is on the column channel, as the output port returns them for a body flit or a header granted on its arrival, and a rate below 0.99 fails the run. A header that waits for its output VC returns its credit a cycle later in the router, which the test does not model
   * - single-VC rate at the 100 m round trip
     - the reach of the Credit protocol section (about 81% of line rate at 512 flits)
     - 0.789 of line rate at 512 flits, the figure for the 45 whole 9-flit packets that 413 flits hold; 0.053 at 128 flits, the expected figure for three whole packets in flight (RADIX 4 and 16)
     - ``make single-vc`` (RADIX 4 with 512-flit buffers, outside CI) and ``top-run-r16-single_vc`` (128 flits, where the same rule gives 5.6%), credit delay 513 on the output
   * - single-VC rate at the 100 m round trip with only that VC reserved at the next router
     - the reach of the Credit protocol section, 512 flits of space over 513 cycles (0.998), or 0.982 for the 56 whole 9-flit packets that the space holds
     - 0.955 at 512 flits, within the test's 97% of 0.982 (see ``doc/known_issues.rst``)
     - ``make single-vc-rsv1`` (RADIX 4 with 512-flit buffers, outside CI), credit delay 513 on the output
   * - one input VC on its reserved row credits, the shared row space of its pool held by other VCs of the input
     - 5 flits in 6 cycles (Credit loops, design review N3)
     - 0.8333 flits per cycle at RADIX 4
     - ``make test-top`` (row_shared_held): 3,000-cycle window after 300 cycles, credit delay 0 on the streaming output
   * - one tile row queue on its reserved column credits at the top level, the shared column space held by packets of its row
     - 5 flits in 7 cycles and 9 in 15 (Credit loops)
     - 0.714 flits per cycle at RADIX 4 with one-flit packets and 0.600 with 9-flit packets, as stated, against the one flit per cycle of the README (known issue); one-flit packets beside the other row's held packets 1.000
     - ``make test-top`` (column_held): 3,000-cycle window after 200 cycles, credit delay 0 on the streaming output
   * - last credit message of an input after its link falls
     - none after f + 1 (interface, Link channels)
     - in f + 1 at 12 of 18 falls, in f at 5, none from f at 1, met
     - ``top-run-r4-link_fall_credit``: terminal input 0 receiving and holding 34 to 66 flits at the fall, swept over 9 cycles after a header
   * - last flit of an output after its link falls
     - none after f (interface, Link channels)
     - in f at 26 of 27 falls and earlier at 1, met
     - ``top-run-r4-link_fall_flit``: local port 1 sending 9-flit packets, swept over 9 cycles after a header
   * - credit excess to ``rvr_irq_error``, ``CRD_EXCESS0`` and ``IRQ_STATUS`` bit 5
     - no later than 5 cycles after the message (interface, Interrupts)
     - 5 cycles at all 64 messages, the registers reading 0 up to c + 4 and set from c + 5, met
     - ``top-run-r4-excess_irq``: reserved and shared messages of 1 credit and of a whole pool on every port
   * - remap walk on an idle router
     - 19 cycles a port (interface, VC remap under traffic)
     - 19 cycles for each port beyond the first at RADIX 4 and 16, met; one port 6 cycles from the command to ``rvr_irq_reconfig``, which the interface does not state, and all 16 ports 291 cycles
     - ``top-run-r4-remap_walk``, 23 walks over 1 to 4 ports, and ``top-run-r16-remap_walk`` (outside CI, in ``make test-top-r16``), 71 walks over 1 to 16 ports

Class 0 rate across epoch changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A neighbour that forwards packets of both epochs on one VC while the fabric
commits makes the VC's class 0 decisions read both banks. With the bank
check a decision that both banks send to one output keeps the segment, so
the VC keeps its rate (architecture, Class 0 ordering inside the router).
``make top-run-r4-epoch_rate`` measures it at RADIX 4 with 128-flit buffers,
with both banks holding the entries of the bring-up. The table gives flits
per cycle at the output pins over 143 packets, for one destination: before
the segment stepped on the bank (commit e2fad78), with the step at every
change of bank (commit 380b58d), and with the bank check (this tree), and
the cycles that each epoch change adds with the bank check.

.. list-table:: Class 0 rate of one input VC across epoch changes
   :header-rows: 1
   :widths: 22 10 14 14 14 26

   * - epochs of consecutive headers
     - length
     - before the bank step
     - bank step
     - bank check
     - cycles per epoch change (bank check)
   * - all 0 (a)
     - 1 flit
     - 1.000
     - 1.000
     - 1.000
     - none
   * - 0, 1, 0, 1 (b)
     - 1 flit
     - 1.000
     - 0.084
     - 1.000
     - none
   * - changing every 8 (c)
     - 1 flit
     - 1.000
     - 0.432
     - 1.000
     - none
   * - all 0 (a)
     - 9 flits
     - 1.000
     - 1.000
     - 1.000
     - none
   * - 0, 1, 0, 1 (b)
     - 9 flits
     - 1.000
     - 0.450
     - 1.000
     - none
   * - changing every 8 (c)
     - 9 flits
     - 1.000
     - 0.873
     - 1.000
     - none

Seeds 1 to 3 give the same figures, and RADIX 16 the same on seed 1. With the
step at every change, each change cost about 11 cycles whatever the packet
length, so a stream that changed epoch every k headers of L flits ran at
about kL / (kL + 11) flits per cycle. With two destinations on different
outputs, patterns b and c now take the cycles of pattern a over the same
packets, where the test allows 2 more for the ends of its window. The test
checks one flit per cycle for every pattern with one destination. The cost
that remains is for a destination whose exit the banks give differently:
``epoch_candidates`` measures 0.084 and 0.450 flits per cycle for alternating
one-flit and 9-flit packets there, and ``epoch_pair_rate`` the same for two
such destinations whose headers come with different epochs (known issues).

Results
-------

Each row names its commit or tree and its seeds, seed 1 where none is given.
The first rows ran on this tree's RTL, with the class 0 bank check (commit
2c3a0b8 and later, whose RTL is the same). The rows below them down to the
radix-64 set of commit 73ba00b ran on commits 380b58d to 3fe63da, before the
bank check, those below them down to the five event tests on the RTL of
commit e2fad78, before the class 0 segment stepped on bank and ``OWN_ID``
changes, and the rest on earlier trees, as each says.

.. list-table:: Runs
   :header-rows: 1
   :widths: 40 60

   * - run
     - result
   * - the layouts of ``make pnr`` on this tree, each by ``make pnr-<block>``, three or four at a time
     - 18 layouts clean at both corners: the broadcast unit, every part of the departure network, control plane, tile and output port, five of the eight parts of the input port, and the departure network's glue (``doc/timing.rst``, Layout results). The output port's allocator first ended at -7 ps as a macro and is clean at +32 ps with its repair margin raised. The glue of the tile and of the output port were stopped during clock tree synthesis at -904 and -1,386 ps. The control plane's glue ended its first pass of detailed routing with 4,878 violations and was stopped in the second for memory, beside a CI run, and a second start was stopped at 90% of its first pass for lack of time
   * - ``make pnr-synth-rvr_inport_glue`` with the lists boxed by kind, and the glue of commit 12896ed for comparison
     - 37,313 cells with 88 boxes and 3 macros, each list box named after its kind with the ports of its own instance. The earlier list manager's glue (26,497 cells on commit 12896ed) had cut the class 0 lists' ports to the widths of a class 1 to 3 list, because slang gives one black box the ports of the first instance it meets
   * - ``make -j3 COVERAGE=0 test-top-r16 latency`` on commit abfc5e1, this tree's RTL
     - pass, 26 runs in 20.8 minutes with the build (2.3 GB) beside syntheses, layouts and gate-level runs: ``latency`` 12 cycles (240 packets), ``throughput`` 0.9425 out, ``adaptive`` UGAL 100.9% (51.2% of it non-minimal), ``reconfig`` longest stall 1 cycle with 13,480 packets and 3 counted as ``DROP_DISABLED``, ``role_change_load`` 4,687 packets with 81 counted as ``DROP_DISABLED`` and a longest stall of 61 cycles, ``epoch_mix`` 23,276 headers (12,673 routed with bank 0, 10,603 with bank 1, 1,165 re-stamped, 8 commits). ``epoch_rate`` runs all 12 streams at 1.000 flits per cycle; ``epoch_moved`` lets 16 of 16 bank-free packets out while A waits (A out at 2200, B at 2219) and runs X and W at 1.000; ``epoch_candidates`` gives 0.084 and 0.450 for the swapped entries and 1.000 for tail, skip and the swap with port 3 off; ``epoch_pair_rate`` prints 0.084 and 0.450
   * - the new top-level checks on the RTL before the bank check (route result tied to bank-bound), ``make COVERAGE=0 top-run-r4-<test>``
     - fail as they must: ``epoch_rate`` with 8 errors (pattern b 0.084 at 1 flit and 0.450 at 9, pattern c 0.432 and 0.873, and two destinations 1,711 cycles against 143), ``epoch_moved`` with 14 of 16 bank-free packets still in while A waits, and ``epoch_candidates`` at 0.084 and 0.450 in the tail, skip and port-off streams. The order of A and B held
   * - ``make COVERAGE=0 TOP_SEED=<n> top-run-r4-<test>`` for seeds 1 to 3 of ``bank_epoch_order``, ``epoch_rate``, ``epoch_mix``, ``bank_rewrite_order``, ``restamp_order``, ``own_id_order``, ``bank_reuse``, ``bank_reuse_early``, ``epoch_moved``, ``epoch_candidates`` and ``epoch_pair_rate`` on the merged tests and RTL
     - all 33 runs pass with no assertion message, and the new tests print the same figures on every seed: at RADIX 4 ``epoch_moved`` A out at 1804 and B at 1823, the rest as at RADIX 16
   * - ``make test-inport`` on commit 8a1de24 (29 cases)
     - pass. ``c0_bank_free``: the alternating stream 36 flits in 36 cycles at 1 flit and 324 in 324 at 9, 97 decisions, last tag 9, 2,861 cycles. ``c0_bank_step`` 8 packets held behind another route state and 10 let in beside their own. With the route result tied to bank-bound, ``c0_bank_free`` fails at 0.103 flits per cycle and the other cases pass
   * - ``make test-route`` (RADIX 4 and 16) on commit dc1fadb
     - pass. At RADIX 16, 41,433 results, 263 worked by hand, 15,786 bank checks: 13,584 bank-free (4,542 of them forwarded) and 2,202 bank-bound; 13,830 bank-bound forwards, 2,202 of them checked. All ten bank check cover points hit. RADIX 64 was not run
   * - ``dv/mutants/run.sh`` on M058 to M072, row by row
     - 14 killed and M060 removed (``doc/mutants.rst``, Bank check lines). M071 and M072 survived ``c0_bank_free`` as first written, which then gained a phase for each
   * - ``make formal-inport_order-prove``, ``-cover`` and ``-cover_turn`` on the harness of commit c16ec79
     - proved by k-induction at depth 2 in 12 to 26 s, 71 covers reached in 20 to 24 s (yices), and the whole-turn cover in step 259 in 7 to 10 minutes, beside other jobs. With M071 or M072 applied the induction fails and a bounded run finds the reorder (``doc/formal.rst``)
   * - the class 0 tag proof of the ordering unit: ``make formal-inport_order-prove``, ``make formal-inport_order-cover``, ``make formal-inport_order-cover_turn`` and ``make test-inport`` with ``rvr_fv_inport_order_chk`` bound in
     - pass. The proof closed by k-induction at depth 2 in 6 s of wall clock, the 63 covers of ``-cover`` were reached by step 5 in 17 s, both at 0.05 GB, and the whole-turn cover in step 259 in 7 minutes. ``test-inport`` passed its 28 runs (build and runs 123 s of wall clock, 2.9 GB peak in the build). On the ordering unit as it was before the bank and configuration step rules the proof is undecided and a bounded run fails at step 4 (``doc/formal.rst``). On a copy whose tag ignores the bank, ``c0_bank_step`` stops on ``a_c0_step`` and ``a_fv_order_same`` at 2,933 ns. No RTL file changed, so lint, ``elab``, the top-level tests and the rest of ``make formal`` were not run
   * - ``make MODEL_JOBS=4 model`` on commit 366ee99
     - every one of the 22 runs gives its expected result, in 17.7 minutes (``doc/models.rst``, Results). The wrong binding rule (``model-order-bank-free-last``) reports the reorder
   * - ``make -j4 synth`` and ``make synth-rvr_route`` on commit 2c3a0b8
     - the input port -323 / +7 ps (539,025 cells), every other unit and the top level as on commit 380b58d, the route lookup alone +234 / +14 ps (64,773 cells) (``doc/timing.rst``)
   * - ``make gates-synth`` and ``make gates-reset`` on commit 2c3a0b8
     - the radix-4 netlist of 1,482,065 instances of 511 types, each with a model, in 38 minutes at 5.3 GB; ``gates-reset`` PASS after 6 rounds, every control output known in reset and 64 cycles after, in 46 minutes at 3.3 GB
   * - the RADIX 64 set on commit abfc5e1, this tree's RTL: ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check``, ``drop_disabled``, ``reconfig``, ``adaptive`` and ``epoch_rate``, ``make throughput`` and ``make latency-r64``, without coverage
     - every run passes with the figures of commit 73ba00b: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest stall 1 cycle with 57,172 packets and 3 counted as ``DROP_DISABLED``. ``epoch_rate`` runs all 12 streams at one flit per cycle. The build took about 38 minutes and the runs about 70 at two jobs, beside a layout, the gate-level basic test and a CI run; one start of the runs lost its job wrapper to the machine's memory and the build went on
   * - ``make gates-top`` on the netlist of commit 2c3a0b8
     - PASS, 96 of 96 packets in 5,015 cycles, zero-load latency 12 cycles; unit libraries 95 minutes at 5.5 GB, top-level build 207 s at 2.6 GB, run 32 s. Its first start was stopped by the kernel for memory and it was started again
   * - ``make pnr-rvr_route`` on commit 2c3a0b8
     - clean: 36,920 cells and 8 macros, setup +60 / hold +60 ps at the slow corner and +921 / +17 ps at the fast one, no DRC, no unrouted net. The first run was stopped by the kernel in detailed routing, and the second went on from global routing in 68 minutes at 12.2 GB
   * - ``make -j3 sweep-top`` on commit abfc5e1
     - not run to a result: the kernel stopped its build for memory beside a layout and the radix-64 build, and the sweep was not started again. The sweep figures of this document are those of commit 668a366, before the bank check
   * - ``make pnr-rvr_inport_order_vc`` on commit 2c3a0b8
     - clean: 4,298 cells, setup +509 / hold +47 ps at the slow corner and +1,107 / +20 ps at the fast one, no DRC, no unrouted net, 8.4 minutes at 1.9 GB
   * - the RADIX 64 set on commit 73ba00b, before the bank check: ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, four at a time beside syntheses and gate-level runs
     - every run passes with the figures of commit 82f1578: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest input stall 1 cycle, 3 remaps done and none aborted, 57,172 packets with 3 counted as ``DROP_DISABLED``, ``role_change_load`` 20,537 packets with 91 ``DROP_DISABLED`` and a longest stall of 20 cycles. The build with ``basic`` took 28.0 minutes of wall time at 4.2 GB, the other 13 runs 31 minutes at four jobs and ``latency-r64`` 7.5 minutes, 110 minutes of processor time for the runs
   * - ``make -j4 test-top-r16`` and ``make latency`` on commit 668a366, before the bank check, without coverage
     - pass. ``test-top-r16`` 22 runs in 18.4 minutes with the build (2.3 GB), ``latency`` 12 cycles (240 packets), ``throughput`` 0.9425 out, ``adaptive`` UGAL 100.9% (51.2% of it non-minimal) and minimal adaptive 50.0%, ``reconfig`` longest stall 1 cycle with 13,480 packets and 3 counted as ``DROP_DISABLED`` (5 cycles and 13,483 packets on commit 82f1578). ``bank_epoch_order``, ``bank_rewrite_order``, ``restamp_order``, ``own_id_order`` and ``epoch_mix`` pass at RADIX 16
   * - ``make -j2 -k model`` on commit 668a366, and ``make model-order-buf3`` and ``make model-order`` on commit 3fe63da
     - on commit 668a366 every run gave its expected outcome but ``model-order-buf3``, which stopped on a read of the undefined epoch of a queued arrival: with header epochs off the arrival queue still copied the field. Commit 3fe63da copies it only with header epochs on, and there ``model-order-buf3`` passes after 505,422 states and ``model-order`` after 161,351, as in Results of ``doc/models.rst``. The other runs are not repeated on 3fe63da. The change alters nothing with header epochs on, and a run with them off that passed never reached the copy, which would have stopped it the same way
   * - ``make lint-r64-full`` on commit 668a366
     - no warning, 28 minutes of wall time with a largest process of 20.4 GB beside other jobs
   * - ``make single-vc`` and ``make single-vc-rsv1`` on commit 668a366, before the bank check (RADIX 4 with 512-flit buffers)
     - pass, with the figures of commit 82f1578: 0.789 of line rate with every VC reserved (0.789 expected for 45 whole 9-flit packets) and 0.955 with only the measured VC reserved (0.982 expected for 56 whole packets). Build and both runs 15.3 minutes, 4.4 GB
   * - the class 0 segment checker (``rvr_inport_segment_chk``) and the input port case ``c0_bank_step`` on the bank, bank state and ``OWN_ID`` step rules: ``make test-inport``, ``make lint-r4``, ``make mutant-M054`` to ``make mutant-M057``, and ``top-run-r4-basic`` and ``top-run-r4-bank_reuse`` with ``TOP_SEED=3``
     - pass. ``test-inport`` 28 runs in 28 s of wall time after a build of 74 s (2.9 GB), ``c0_bank_step`` 8 headers held behind another route state and 10 let in beside their own, in 3,067 cycles. On a copy of ``rtl/`` with the ordering unit and its wiring as they were before the step rules, ``c0_bank_step`` fails: ``a_c0_step`` fires 18 times, and the testbench sees a header enter beside another route state in every phase in which the two states differ. ``lint-r4`` has no warnings (no RTL file changed). M054 to M057 are killed (``doc/mutants.rst``, Class 0 step lines). ``basic`` passes with a latency of 12 cycles, after a build of 9.6 minutes (1.5 GB) beside other jobs, and ``bank_reuse`` passes (it stays in ``TOP_XFAIL``) with 3,994 headers, 2,149 of them routed with bank 0 and 1,845 with bank 1, and no assertion fires. The other top-level tests, RADIX 16 and 64, ``make coverage`` and the rest of ``make mutants-ci`` were not run
   * - The three class 0 order tests (``bank_rewrite_order``, ``restamp_order``, ``own_id_order``) with ``make COVERAGE=0 TOP_SEED=<n> top-run-r4-<test>``, first on the RTL of commit e2fad78 (seed 1) and then on this tree's RTL (seeds 1 to 6), and ``top-run-r16-<test>`` on this tree's RTL (seed 1). The dispatch change was checked with ``vc_class_mix``, ``framing_idle`` and ``role_again`` on this tree's RADIX 4 build
     - On commit e2fad78 all three fail with the reorder alone: B leaves 13 cycles after its header and before A (``bank_rewrite_order``: B out of port 1 in cycle 1456, A out of port 0 in cycle 1750), and the scoreboard's order check fails with it. On this tree all 21 runs pass, and B leaves 19 cycles after A at both RADIX values. The seed changes only the initial state, so every seed gives the same cycles. RADIX 4 builds 8.3 and 7.9 minutes of wall time (424 s and 390 s of user processor time, 1.6 GB), RADIX 16 build 11.5 minutes (561 s, 2.1 GB), all without coverage and beside other jobs. Runs take 5 to 12 s at RADIX 4 and 21 to 27 s at RADIX 16, under 35 MB. ``vc_class_mix``, ``framing_idle`` and ``role_again`` pass
   * - ``make top-run-r4-bank_epoch_order`` and ``make top-run-r16-bank_epoch_order`` on commit 9bc0472, whose RTL is that of e2fad78, and again after the merge of the class 0 segment step on a bank change (commit 71649bb), at RADIX 4 on seeds 1 to 6 and at RADIX 16 on seed 1. On the merged tree also ``top-run-r4-bank_reuse`` and ``top-run-r4-bank_reuse_early`` on seeds 1 to 6. All builds without coverage (``COVERAGE=0``) at one job
     - Before the merge ``bank_epoch_order`` fails at both radices in both cases with the reorder. At RADIX 4, A's header is in at cycle 1359 and B's at 1400, B leaves port 1 at 1412 while A waits, and A leaves port 0 at 1706, 6 cycles after the credits come back. After the merge it passes on every seed with the same cycles in each run, and B leaves 19 cycles after A at both radices. ``bank_reuse`` and ``bank_reuse_early`` pass on all six seeds (on seed 1, 4,158 and 3,198 headers), and both stay in ``TOP_XFAIL``. The RADIX 4 build took 8.1 and 8.4 minutes of wall time and 1.5 GB, the RADIX 16 build 10.4 and 11.5 minutes and 2.0 GB. A run takes 6 s at RADIX 4 and 29 s at RADIX 16
   * - ``make TOP_SEED=<n> top-run-r4-epoch_rate`` for seeds 1, 2 and 3 on the instrumented RADIX 4 build of commit 380b58d, and seed 1 on the same build of commit e2fad78 with this test added
     - pass on both. The figures are those of Class 0 rate across epoch changes, the same on every seed. Each build took 9 to 17 minutes of wall time and 465 to 500 s of user processor time beside other jobs, with a peak of 1.5 GB, and each run 35 to 42 s and at most 53 MB. No other test was run on these builds
   * - the RADIX 64 set on commit 82f1578, whose RTL is that of commit e2fad78: ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, five at a time beside layouts and syntheses
     - every run passes with the figures of commit 76dc019: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest input stall 1 cycle, 3 remaps done and none aborted, 57,172 packets with 3 counted as ``DROP_DISABLED``, ``role_change_load`` 20,537 packets with 91 ``DROP_DISABLED`` and a longest stall of 20 cycles, ``drop_disabled`` 26,948 packets routed again and counted at the switch-off. The first build took 11.4 minutes of wall time and failed at its link on the departure network's block library (CI run time). The next make built the model again in 15.9 minutes (3.4 GB, 34.4 minutes of processor time) and linked it. 14 runs took 43 minutes at five jobs and ``latency-r64`` 9 minutes alone, 101 minutes of processor time for the 15, on a machine loaded to about twice its cores
   * - ``epoch_mix`` on the instrumented RADIX 4 build, seeds 1 to 6 with the RTL of commit e2fad78 and seeds 1 to 10 with this tree's RTL, which steps the class 0 segment as in commit 380b58d, each run with the plusargs of ``make TOP_SEED=<n> top-run-r4-epoch_mix``, and ``make top-run-r16-epoch_mix`` with this tree's RTL
     - With the RTL of commit e2fad78 all six seeds fail on the scoreboard's class 0 order check alone and stop at the error limit, the first error between cycles 1,577 and 2,217. On seed 1, class 0 packet 117 from global input 2 on VC 0 for group 39, router 1, terminal 0 names bank 1, is on the input pins in cycle 1671 and leaves port 1 in 2217, while packet 128 of the same input, VC and destination names bank 0, comes in at 1711 and leaves port 2 in 1774. Bank 0 sends that group to port 2 and bank 1 to port 1, and no bank command was near. With this tree's RTL all ten seeds pass in 48 to 64 s of wall time each, at most 56 MB, with 7,920 to 11,064 packets in 31,155 to 35,048 cycles. Consecutive class 0 headers of one input, VC and destination named different banks 1,261 to 1,725 times, 432 to 540 of them found the older packet still inside and 326 to 395 of these went to different ports, and 424 to 712 headers were re-stamped. RADIX 16 passes in 2.7 minutes at 195 MB with 23,276 packets, 4,266 pairs of different banks, 1,288 with the older packet inside, 1,008 to different ports and 1,165 re-stamped. The RADIX 4 build took 9.6 minutes of wall time at 1.6 GB and the RADIX 16 build 18.9 minutes at 2.1 GB, beside other jobs
   * - the RADIX 64 set on commit 82f1578, whose RTL is this tree's: ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, five at a time beside layouts and syntheses
     - every run passes with the figures of commit 76dc019: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest input stall 1 cycle, 3 remaps done and none aborted, 57,172 packets with 3 counted as ``DROP_DISABLED``, ``role_change_load`` 20,537 packets with 91 ``DROP_DISABLED`` and a longest stall of 20 cycles, ``drop_disabled`` 26,948 packets routed again and counted at the switch-off. The first build took 11.4 minutes of wall time and failed at its link on the departure network's block library (CI run time). The next make built the model again in 15.9 minutes (3.4 GB, 34.4 minutes of processor time) and linked it. 14 runs took 43 minutes at five jobs and ``latency-r64`` 9 minutes alone, 101 minutes of processor time for the 15, on a machine loaded to about twice its cores
   * - ``make -j4 test-top-r16``, ``make latency``, ``make test-switch-r16``, ``make test-ctrl-r64`` and ``make test-depart-r64`` on commit 82f1578, without coverage
     - pass. ``test-top-r16`` 16 runs in 20.4 minutes with the build (1.7 GB), ``latency`` 12 cycles (240 packets), ``throughput`` 0.9425 out, ``adaptive`` UGAL 100.9% (51.2% of it non-minimal) and minimal adaptive 50.0%, ``reconfig`` longest stall 5 cycles with 13,483 packets and 3 counted as ``DROP_DISABLED``, all as on commit 9621a42. ``test-ctrl-r64`` 49,029 checks. The three unit sets took 16.5 minutes
   * - ``make -j2 sweep-top`` (seeds 2 to 101), ``make sweep-keep`` and ``make -j2 sweep-top SWEEP_TESTS="vc_class_mix column_held reset_link_up misroute_dest version_wrap version_wrap4 linkdrop_window c0_session session_flap" SWEEP_SEEDS="$(seq 2 11)"`` on commit 82f1578, RADIX 4
     - all 600, 8 and 90 runs pass, and no checker assertion fires. The first sweep took 53.5 minutes of wall time with its build, beside other jobs, and 7.5 s of processor time per run. The first start of the 90 runs had a quoting slip that named a test ``vc_class_mix;``, which does not exist and failed, so ``vc_class_mix`` seed 2 was made again alone and passed (7,216 cycles)
   * - ``make single-vc`` and ``make single-vc-rsv1`` on commit 82f1578 (RADIX 4 with 512-flit buffers)
     - pass, with the figures of the earlier tree: 0.789 of line rate with every VC reserved (0.789 expected for 45 whole 9-flit packets) and 0.955 with only the measured VC reserved (0.982 expected for 56 whole packets). Build and both runs 11.9 minutes, 3.8 GB
   * - ``make -j2 test-top`` on commit 9f950f0, with the tests of ``rvr_tb_tests_iface.svh`` and ``rvr_tb_tests_events.svh`` and ``TOP_XFAIL`` as shipped
     - 76 runs and the link model self-test in 14.6 minutes with the build. 75 pass, ``bank_reuse`` among them (it stays in ``TOP_XFAIL``), and ``bank_reuse_early`` fails on seed 1 as listed in ``doc/known_issues.rst`` (class 0 order across a neighbour's commit)
   * - ``make test-inport`` before and after ``vc_mix`` and the stand-in tile's queues per column and VC, then ``vc_mix`` on seeds 2 to 8 and every input port run on the copy without the row lane gate (Fault for the row lane gate), ``VL_JOBS=1``
     - pass, 27 runs. The 26 earlier runs print the same lines with the same figures and cycle counts as before, and their logs differ only in the simulator's run-time lines and the line of ``$finish``. ``vc_mix``: 617 headers held on the gate (158, 156, 156 and 147 in its four phases), at most 1 packet of the holding list per wait against the bound of 51, longest wait 38 cycles, 800 packets in 9,601 cycles. Seeds 2 to 8 give 612 to 617 headers held, 1 packet and 38 cycles. Build and runs took 1.9 minutes of wall time before (104 s of user processor time) and 2.0 minutes after (110 s) on a loaded machine, with a peak of 2.5 GB in the C++ compile, and the 27 runs 22 s of simulation (20 s for the 26 before). On the copy without the gate ``vc_mix``, ``random`` (three seeds) and ``overflow`` fail
   * - On the interface cycle tests of ``dv/top/rvr_tb_tests_iface.svh``: ``make top-run-r4-<test>`` for ``link_fall_credit``, ``link_fall_flit``, ``excess_irq``, ``excess_exact`` and ``remap_walk`` on the instrumented RADIX 4 build, ``make top-run-r16-remap_walk`` on the instrumented RADIX 16 build, and ``crd_excess``, ``peer_cmd_map``, ``reset_link_up`` and ``column_held`` at RADIX 4 for the changed dispatch, each build at ``TOP_JOBS=1 VL_JOBS=1``
     - pass. The RADIX 4 build took 8.0 minutes of wall time and 417 s of user processor time, its largest process 1.3 GB, and the RADIX 16 build 9.8 minutes, 498 s and 1.8 GB, both beside other jobs. ``link_fall_credit`` 19.8 s: last credit message in f + 1 at 12 of 18 falls, in f at 5, none from f at 1, with 34 to 66 flits held at f. ``link_fall_flit`` 13.4 s: last flit in f at 26 of 27 falls. ``excess_irq`` 12.0 s: ``rvr_irq_error`` in c + 5 at all 64 messages, ``CRD_EXCESS0`` and ``IRQ_STATUS`` read 0 up to c + 4 and set from c + 5. ``excess_exact`` 7.7 s: 19 messages, each to its limit exactly, no ``CRD_EXCESS``. ``remap_walk`` 8.2 s at RADIX 4 (one port 6 cycles, four ports 63) and 61.8 s at RADIX 16 (16 ports 291 cycles). Each run held under 0.2 GB. The deliberate test bugs of Faults for the interface cycle tests fail each test. ``make test-top`` as a whole and the other tests of ``make test-top-r16`` were not run
   * - The five tests of ``rvr_tb_tests_events.svh`` (``top-run-r4-<test>`` on the RADIX 4 build of commit e2fad78's RTL, 8 minutes of wall time at one job, with ``TOP_XFAIL`` as shipped and each verdict read from its log), seed 1, and ``bank_reuse`` and ``bank_reuse_early`` on seeds 2 to 6 (``make TOP_SEED=<n> top-run-r4-<test>``). The dispatch change was checked with ``epoch_seen``, ``epoch_late``, ``epoch_present``, ``errors``, ``column_held``, ``role_again`` and ``reset_link_up`` on the same build, which pass. No other test was run and ``make test-top`` was not run whole
     - ``framing_stream``, ``framing_cut`` and ``framing_idle`` pass, about 7 s of wall time each and 50 MB. ``framing_stream``: bit 1 5 cycles after the stray flit, while 300 stomped tails still followed it, and ``CNT_EVT[FRAMING]`` read 1 during the stream. ``framing_cut``: bit 1 307 cycles after the fault and 7 after the last stomped tail, exactly the bound, with ``CNT_EVT[FRAMING]`` and ``CNT_EVT[STOMP_FILL]`` at 0 in every read during the stream. ``framing_idle``: 5, 5 and 7 cycles against bounds of 5, 6 and 7. ``bank_reuse`` passes on seeds 1, 2 and 4 (16 s on seed 1: 4,457 headers, 34 of them in a command window, 43 tries of the rule, longest wait 1,221 cycles, no re-stamp and no stale route) and fails on seeds 3, 5 and 6. ``bank_reuse_early`` passes on seeds 2, 3, 5 and 6 (on seed 2: 271 headers re-stamped, 893 routed with the new entries of their bank after its close, ``RESTAMP`` 271) and fails on seeds 1 and 4. Every failure is the scoreboard's class 0 order check alone (``doc/known_issues.rst``, Known failing tests), and the bank checks pass on all twelve runs
   * - On the remap check from the output's live activity flag: ``make test-reconf``, ``make test-outport``, ``make -j4 test-top`` (RADIX 4, ``TOP_XFAIL`` empty), ``make formal-quiesce-prove``, ``-quiesce-cover``, ``-reconf-prove``, ``-reconf-cover``, ``make lint-format``, ``make lint-r4``, ``make lint-r16``, ``make elab-r4``, ``make elab-r16``, ``make lint-r64-rvr_outport``, ``make elab-r64-rvr_outport``, Verilator lint and Yosys elaboration of ``rvr_reconf`` at RADIX 64, and the mutant rows of ``rvr_reconf.v``
     - pass. ``test-top``: 61 runs and the link model self-test in 15.1 minutes at four jobs beside other work, peak 0.86 GB, and ``remap_first_hold`` passes with held headers leaving in w + 9. ``test-reconf`` passes its new cases at bounds 4, 5 and 6 and the lowered bound. The quiesce proof took 8 s and the controller's proof 1 s, both unbounded at depth 3. M031, M032, M044 and M049 are killed by ``test-reconf`` and M034 and M043 proved equivalent. ``make synth-rvr_reconf`` and ``make mutants-ci`` as a whole were not run, and ``make formal`` was run only for the two harnesses that read ``rvr_reconf``
   * - On the VC state split out of the output VC allocator: ``make test-outport``, ``make -j4 test-top`` (RADIX 4, with ``TOP_XFAIL`` as shipped), ``make lint-format``, ``make lint-r4``, ``make lint-r16``, ``make lint-r64-rvr_outport``, ``make elab-r4``, ``make elab-r64-rvr_outport``, ``make formal-outport-alloc``, ``-outport-cover``, ``-outport_link-prove``, ``-outport_link-cover``, ``-quiesce-prove`` and ``-quiesce-cover``, and ``make mutant-M<nnn>`` for M019 to M024
     - pass. ``test-outport``: 50 runs, 2.6 minutes. ``test-top``: 61 runs and the link model self-test pass in 19.2 minutes beside other jobs, and ``remap_first_hold`` fails with its four known errors. ``elab-r4`` 222,149 cells and ``elab-r64-rvr_outport`` 30,656 cells, with nothing flagged. ``outport-alloc``, ``outport_link-prove`` and ``quiesce-prove`` prove by induction (140, 162 and 15 s), and every cover is reached (``quiesce-cover`` within 24 cycles, the others within 16). M019, M020 (on ``rvr_outport_vcstate.v``) and M021 are proved equivalent, and M022 to M024 are killed by ``mt-outport4-latency.1``. The other rows of the table were not run, as their lines are in files that the split does not change. ``make pnr-synth-rvr_outport_vcalloc``, ``pnr-synth-rvr_outport_vcstate_credit`` and ``pnr-synth-rvr_outport_glue`` give 29,053, 11,523 and 8,267 cells, and the two parts meet setup by 309 and 489 ps at the slow corner and hold by 34 ps at the fast corner before placement (the flow's ``run`` target with ``syn/timing.tcl``), as in ``doc/timing.rst``. ``make elab-r16`` has no result on the split: it was stopped at 2.6 GB beside the other jobs and again at 4.1 GB after 3 minutes inside a 4 GB reservation, and a larger reservation was not free before the work had to close.
   * - ``make -j4 test-top`` with ``row_shared_held`` added and ``single_vc`` printing the credits and flits held in its window (RADIX 4 build made before, 13.1 minutes of wall time at one job and 0.9 GB)
     - pass, 62 runs and the link model self-test, with ``remap_first_hold`` failing as its known issue. 8.6 minutes of wall time and 21 minutes of user processor time on a loaded machine. ``row_shared_held`` 0.8333 flits per cycle over 3,000 cycles (stated 0.8333, tolerance 0.0007), 56 one-flit packets sent toward the held port before both stalled VCs backed up, 21 s of processor time. ``single_vc`` 0.053 (3 whole packets), with the output holding 2.5 credits and the input 26.8 flits on average. The other figures are those of this tree before the change: latency 12 cycles (16 packets), throughput 0.9632 out, ``adaptive`` UGAL 94.4% and minimal adaptive 50.0%, ``reconfig`` longest stall 1 cycle with 3,423 packets and 2 counted as ``DROP_DISABLED``, ``single_flow`` 18 of 18 flows at one flit per cycle
   * - ``make single-vc`` and ``make single-vc-rsv1`` (RADIX 4 with 512-flit buffers, build 15.9 minutes of wall time and 3.0 GB), on the test before it printed the credits and flits held
     - both pass. ``single_vc`` 0.789 of line rate, the figure for 45 whole packets. ``single_vc_rsv1`` 0.955 on seeds 1, 2 and 3, against 0.982 for 56 whole packets and a reach of 0.998, above the test's bound of 0.953. Each run takes about 6 s. The build with the print was not made, because no memory reservation was free before the deadline
   * - ``+TEST=single_vc_rsv1`` on the RADIX 4 build (128 flits)
     - pass, 0.246 of line rate, the figure for 14 whole packets, with the output holding 4.5 credits and the input 26.1 flits on average
   * - ``make -j2 VL_JOBS=1 test-top`` with the five tests of ``rvr_tb_tests_role.svh`` (RADIX 4 build already made), then each of those five on the same binary under ``/usr/bin/time``
     - pass, 55 runs and the link model self-test, 7.5 minutes of wall time and 6.1 minutes of user processor time on a loaded machine. ``role_again`` 4.5 s of processor time: after a change put in force 7 writes refused (one in E + 1) and 6 accepted (one in E + 2), after an abort 5 refused (one in E) and 6 accepted (one in E + 1). ``role_bound`` 3.7 s: write taken in cycle 1625, held credits back in 1686, last drained header in 1709, E = 1711 (w + 86, h + 2), 42 A packets routed up to E and none out, 21 from E + 3 and all out on port 2, one in E + 1 or E + 2, B packets 41 up to E, 1 in E + 1 or E + 2 and 23 after, none out, input 1 counted 42 ``DROP_DISABLED`` and 66 ``DROP_NOROUTE`` for 108 packets dropped. ``crd_round`` 12.0 s: rounds of 13, 12 (VC 4 full), 13, 7 and 13 messages as expected, 13 of the 16 sweep rounds with a freed credit inside. ``peer_walk`` 3.5 s: map read old in 1432 and new in 1438, bit 28 read 0 in 1426 and 1 in 1435, ``rvr_irq_link`` rose in 1437. ``peer_map_up`` 3.3 s: map write taken in 1315, ``rvr_irq_link`` rose in 1318. ``make test-top-r16`` was not run
   * - the five tests of ``rvr_tb_tests_role.svh`` on copies of the RTL with one deliberate fault each (see Faults for the role tests)
     - each copy built in 197 to 294 s of user processor time and 0.76 GB without coverage. Six of the seven faults fail at least one of the tests, as the table gives. The fault in ``peer_miss`` passes all five. On this tree's RTL its copy (built in 313 s of user processor time beside other jobs) fails ``peer_cmd_map`` with 6 errors and passes ``peer_walk`` (10.8 s) and ``peer_map_up`` (8.8 s)
   * - the six tests added to ``TOP_R16_TESTS`` (``top-run-r16-<test>`` on one RADIX 16 build without coverage, this tree's RTL and the testbench before ``peer_cmd_map``, ``crc_cut`` and ``remap_first_hold``), two runs at a time on a loaded machine
     - pass. The build took 11.1 minutes of wall time, 548 s of user and 57 s of system processor time at one job, and its largest process held 1.8 GB. ``hint_values`` 37.7 s of processor time: 11,727 headers with hints, 11,621 checked and 106 left out next to a change, hints 0 to 3 seen 1,264, 292, 299 and 322 times on slots with a global port (1,239, 269, 280 and 311 of them the only value allowed), with the last two global ports on one slot. ``role_again`` 28.6 s (7 refused with one in E + 1 and 6 accepted, then 5 refused with one in E and 6 accepted). ``role_bound`` 26.8 s (E = w + 86 = h + 2). ``crd_round`` 57.4 s (rounds of 13, 11, 13, 7 and 13 messages, 14 of the 16 sweep rounds with a freed credit inside). ``peer_walk`` 26.4 s and ``peer_map_up`` 25.2 s
   * - ``peer_cmd_map``, ``crc_cut`` and ``remap_first_hold`` on seeds 1 to 3 (``make TOP_SEED=<n> top-run-sweep-<test>``, RADIX 4 without coverage), with ``peer_walk``, ``peer_map_up``, ``peer_rsv``, ``peer_check`` and ``remap_abort`` on seed 1 after the model's ``PEER`` rule took in the whole map
     - ``peer_cmd_map`` passes (about 6 s of processor time). ``crc_cut`` passes (about 6 s): of 12 packets with a bad CRC, 10 were cut at the output, one left whole and stomped (fall after 8 flits) and one was lost whole on the wire, and the totals read 12 ``STOMP_CRC``, 10 ``DROP_LINKDOWN`` and no ``DROP_CRC`` on every seed. ``remap_first_hold`` fails on every seed with the same four errors (13 s): of 82 trials 23 swapped with the packet on the old VC, 11 aborted and 48 left on the new VC, held headers left in w + 10, and the map read old in w + 3 and new in w + 6 (see ``doc/known_issues.rst``). The five earlier tests pass. On the instrumented RADIX 4 build of CI (``top-run-r4-<test>``, seed 1) ``peer_cmd_map`` and ``crc_cut`` pass and ``remap_first_hold`` reports as a known failure of ``TOP_XFAIL``. ``make sweep-keep`` on the final testbench: the 2 ``reconfig`` and 6 ``linkdrop`` seeds pass. The CI run time was not measured again with the three new runs
   * - ``make -j2 test-top`` (RADIX 4) and ``make sweep-keep`` with the link model's loss window and the hint check, RTL of commit a1ebada
     - pass. ``make test-top``: 51 runs and the link model self-test, 9.6 minutes of wall time with the build at two jobs beside other jobs. ``hint_values``: 3,032 headers with hints, 3,004 checked and 28 left out next to a change. On the slot of the global port the hints 0 to 3 were seen 66, 38, 38 and 46 times, and 63, 34, 36 and 46 of them were the only value that the counters allowed. ``linkdown_pick``: 27 falls, 18 packets left whole, 4 lost whole on the wire and 32 cut or dropped. ``make sweep-keep``: the 2 ``reconfig`` and 6 ``linkdrop`` seeds pass
   * - every test of ``TOP_TESTS`` (``make COVERAGE=0 top-run-r16-<test>``, ``top-run-r4-<test>``), before the output allocator's one-hot take: RADIX 16 on commit 4fca6d6 (hierarchical build), RADIX 4 on commit 78a200f (flat build), both without coverage
     - 47 of 48 pass at RADIX 16 and 47 of 48 at RADIX 4. ``session_flap`` failed at both, at RADIX 16 because the test waited for a link that the router rightly held down with four sessions pending, and at RADIX 4 in an earlier form of the test. The test now lets x go after checking the hold, from the third cycle after the fall, when link enable has fallen. On commit d4e5769 (this RTL, with the one-hot take) ``session_flap``, ``random``, ``single_flow``, ``linkdrop``, ``backpressure`` and ``reconfig`` pass at RADIX 4, ``session_flap`` passes at RADIX 16, ``make latency`` gives 12 cycles (240 packets, min, max and mean 12), and the whole suite runs in CI
   * - ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present`` and ``peer_check`` on commit 78a200f (RTL of this tree but the output allocator's one-hot take, which keeps the cycle behaviour)
     - latency 12 cycles (252 packets, min, max and mean 12). Throughput 0.9815 of port bandwidth out, 0.9985 in. Adaptive: UGAL 0.497 flits per cycle, 99.4% of 0.5 (49.6% of it non-minimal), minimal adaptive 0.250, 50.0%. ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present`` and ``peer_check`` pass (359 to 507 s each). ``reconfig`` fails: longest input stall 1 cycle at port 0 (limit 256), 3 remaps, no abort, 57,663 packets, 2 not delivered and counted as ``DROP_NOROUTE`` after a re-route (see the known issues). Run times 525 s for the latency, 825 s for the throughput, 1,054 s for the adaptive and 586 s for the reconfiguration run, two at a time on a loaded machine
   * - ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled`` on commit 83bbbc3 (this RTL and testbench), five runs at a time on a loaded machine
     - every run passes. Latency 12 cycles (252 packets). Throughput 0.9815 of port bandwidth out, 0.9985 in. Adaptive: UGAL 99.4% of 0.5 (49.6% of it non-minimal), minimal adaptive 50.0%. ``reconfig``: longest input stall 1 cycle at port 0 (limit 256), 3 remaps, no abort, 57,663 packets, 2 not delivered, both counted as ``DROP_DISABLED``, and 2 re-routes. ``role_change_load``: 20,142 packets, 90 counted as ``DROP_DISABLED``, longest stall 20 cycles. ``drop_disabled``: 248, 124 and 248 packets in the three first-routing cases with the codes the model predicts, and 26,916 packets routed again and counted as ``DROP_DISABLED`` at the switch-off. The build took 50.4 minutes of processor time and the 15 runs 95 minutes
   * - ``make test-inport``, ``make -j2 test-top``, ``make latency``, ``make lint-r4``, ``make lint-r16``, ``make lint-r64-rvr_inport``, ``make lint-format``, ``make elab-r4`` and ``make mutant-M<nnn>`` for the rows on ``rtl/inport``, on the RTL with the input port's read register and header copy
     - pass. ``test-inport``: 25 runs, 6 edges from the pins to the row bus at zero load, ``rate`` 1.000 flits per cycle at every length in classes 0 and 1, ``reroute_rate`` 48 re-routes in 100 cycles, ``bank`` 2 of 190 read cycles lost above 80% fill (0 of 188 before), and the new ``forced`` case 2 and 4 cycles held on seeds 1 and 2 (the longest 1), 141 and 129 cycles with a pick kept off, and on seed 2 one read of the last open bank passing a stray. All of these were run again on the RTL in which each list works out its own append place, which changed no cycle: ``test-inport`` printed the same figures and cycle counts in all 25 runs, ``test-top`` passed its 50 runs, ``latency`` gave 12 cycles, lint, ``lint-format`` and ``elab-r4`` were clean, and the mutant rows gave the same results. Outside CI, on the RTL before that change, seeds 4 to 8 of ``random``, 3 to 6 of ``forced`` and a second or third seed of ``bank``, ``link_flap``, ``crc``, ``fill``, ``early_hdr``, ``reroute``, ``overflow``, ``reset`` and ``rate`` also pass. ``test-top`` at RADIX 4: 50 runs pass, ``single_flow`` 1.000 for all 18 flows, latency 12 cycles, throughput 0.9477. ``make latency`` at RADIX 16: 12 cycles (240 packets, min, max and mean 12). M002, M004 to M008, M045, M046 and M050 are killed, and M001 survives as before (its waiver). M003 is a removed row and was not run
   * - ``make -j2 test-top-r16`` and ``make latency`` on this tree (the input port's third timing attempt, the tile's second, the output port's winner register and the settled role status and peer grace)
     - pass, 10 runs, 10.9 minutes of wall time for the build and the runs beside other jobs. ``latency`` 12 cycles (240 packets, min, max and mean 12). ``throughput`` 0.9638 of port bandwidth out (0.9643 in). ``adaptive``: UGAL 101.2% of 0.5 (50.9% of it non-minimal), minimal adaptive 50.0%. ``reconfig``: longest input stall 1 cycle at port 0 (limit 256), 3 remaps done, none aborted, 13,480 packets, 3 not delivered and counted as ``DROP_DISABLED``. ``role_change_load``: 4,780 packets, 75 ``DROP_DISABLED``, longest stall 118 cycles. ``single_flow`` 1.000 for all 18 flows. ``valiant_off``, ``random``, ``backpressure``, ``contain`` and ``linkdrop`` pass
   * - ``make -j2 test-top-r16`` on commit 772ece0 (the input port's list advance split per list, before its third timing attempt), from an empty build
     - pass, 10 runs, 10.9 minutes of wall time for the build and the runs on a loaded machine. ``throughput`` 0.9638 of port bandwidth out (0.9643 in). ``adaptive``: UGAL 0.506 flits per cycle, 101.2% of 0.5 (50.9% of it non-minimal), minimal adaptive 0.250, 50.0%. ``reconfig``: longest input stall 1 cycle at port 0 (limit 256), 3 remaps done, none aborted, 13,510 packets, one not delivered and counted as ``DROP_DISABLED``, highest planned offer 0.867 of line rate. ``role_change_load``: 4,780 packets, 75 ``DROP_DISABLED``, longest stall 118 cycles. ``single_flow`` 1.000 for all 18 flows. ``valiant_off``: 84 of 84 non-minimal, 84 minimal, 84 counted as ``DROP_DISABLED``. ``random`` (1,200 packets), ``backpressure`` (600), ``contain`` and ``linkdrop`` (750 injected, 664 delivered, the rest counted) pass. Every figure equals that of commit 83bbbc3
   * - ``make test-top-r16``, ``make test-switch-r16`` and ``make test-ctrl-r64`` on commit 83bbbc3
     - pass. RADIX 16: throughput 0.9638, UGAL 101.2% (50.9% non-minimal) with minimal adaptive 50.0%, ``reconfig`` longest stall 1 cycle with 13,510 packets and one counted as ``DROP_DISABLED``, and the other seven tests pass. The RADIX 16 tiles pass seed 1, and the RADIX 64 control plane seed 64 with 45,011 checks
   * - ``bash .ci/run`` on a clean clone of commit 9a4bf49 (the integrated tree), six cores
     - every unit test, every top-level run of RADIX 4 and 16, lint, every formal proof but the pool and every CI mutant row (29 of 29 killed) pass. ``elab-r4``, ``elab-r64-rvr_inport``, ``formal-pool-prove``, ``formal-pool-cover`` and ``coverage`` failed, and the later commits fix them: a loop index of the input list driven from two processes, the pool proof's path to the bypass register, and three RTL files without any coverage point, now excluded as whole files. On this run ``reconfig`` passes at RADIX 16 (longest input stall 1 cycle, 13,603 packets, one not delivered and counted as ``DROP_DISABLED``, highest planned offer 0.867 of line rate) and at RADIX 4 (1 cycle, 3,517 packets, one ``DROP_DISABLED``), ``reroute_rate`` passes at RADIX 16 (2,614 waiting, 1,412 routed again, 178 cycles) and RADIX 4, ``mode_reroute`` passes at both (RADIX 16: 60 packets, 44 non-minimal, ``NONMIN`` 45, one re-route), ``role_change_load`` passes at RADIX 16 (4,866 packets, 71 ``DROP_DISABLED``, longest stall 15 cycles, two role changes in force) and fails at RADIX 4, ``epoch_present`` and ``peer_check`` pass at both, and ``c0_session`` fails at both. Throughput at RADIX 16 is 0.9552, adaptive 100.5% with UGAL and 50.1% minimal, and zero-load latency 12 cycles at RADIX 16 and 4
   * - ``make elab-r4 elab-r16 elab-r64-rvr_inport formal-pool-prove formal-pool-cover lint-r4`` and ``dv/coverage/report.py`` over the 151 data files of the run above, on the fixed tree
     - pass: elaboration clean (128,632 cells at RADIX 4, 841,181 at RADIX 16, 26,204 for the RADIX 64 input port), the pool proved unbounded by k-induction and its covers reached, and coverage as in the table below
   * - ``top-run-r4-c0_session`` with the test's session 2 on VCs 6, 8 and 10, on the RTL before the session link hold, the 64-bit remap fence counts and the held drops
     - pass (30 packets, 24 delivered). The RADIX 16 build did not finish on the shared machine, so ``c0_session`` stays in ``TOP_XFAIL``
   * - ``make test-inport`` runs on the RTL with the session link hold, the 64-bit remap fence counts and the held drops, with the new session and order checkers bound
     - the 21 earlier runs, ``session_full`` and ``remap_fence`` with its third case pass. ``fence_wrap`` passes: F leaves 2 cycles after H with 1,101 class 0 packets of its fence VC gone meanwhile. The new runs were not tried on the earlier RTL
   * - ``make lint-r4``, ``make formal-inport_credit-prove formal-inport_credit-cover`` on the same RTL
     - lint clean. ``inport_credit`` proved unbounded (``rvr_inport_credit`` is unchanged) and its covers reached. ``lint-r16`` was stopped after 15 minutes on the shared machine and has no result. No top-level run, ``elab`` or synthesis has been made on this RTL
   * - the RADIX 4 testbench with the session and route count checkers bound, plain (``top-run-r4-<test>``) and instrumented (``COVERAGE=1``), on the tests of ``rvr_tb_tests_edge.svh`` before their last changes
     - ``role_change_load`` passes in both builds (plain: 1,268 packets, 81 ``DROP_DISABLED``, longest stall 12 cycles, both changes seen pending at the port registers; instrumented: 1,231 packets, 69 ``DROP_DISABLED``, 16 cycles, one change seen pending). ``role_commit`` passes (10 writes refused, 29 accepted, 5 within 4 cycles before the commit; refusals up to 2 cycles before the rise of ``rvr_irq_reconfig``, acceptances from 1 cycle before it). ``linkdown_pick`` passes (27 falls, 18 packets whole, 36 cut or dropped, each counted once). The earlier forms of ``fence_wrap`` and ``session_flap`` passed, and ``peer_reset`` failed on ``IRQ_STATUS`` bit 8 after an ordinary bring-up (see ``doc/known_issues.rst``). ``backpressure`` and ``random`` pass in the instrumented build, and no run hit ``c_arb_oldest_wins@u_column_arb``. Each of these runs takes about 3 s of processor time. The committed forms of ``fence_wrap``, ``session_flap`` and ``peer_reset`` and every RADIX 16 run of the new tests had not been run when this was written
   * - ``make -j2 mutants-ci`` on commit 03871b2 (the whole mutant table, with the five removed faults back as M049 to M053)
     - pass: 40 rows killed, 7 proved equivalent (M014, M019, M020, M021, M027, M034, M039, 254 s of processor time in all), 1 waived (M001), 5 removed, none survived, undecided or not run. 27.7 minutes and 2,650 s of processor time on two jobs (``doc/mutants.rst``)
   * - ``make mutant-M043`` to ``mutant-M048`` (rows drawn over the new RTL)
     - M044 to M048 killed. M043 survived, and was killed by ``test_peer_at_reset`` of ``tb_reconf`` until the advertisement grace made it equivalent (``doc/mutants.rst``)
   * - ``make test-reconf``, ``make test-ctrl``, ``make test-top`` (RADIX 4, with ``TOP_XFAIL`` empty), ``make lint-r4``, ``make elab-r4``, Yosys elaboration (``syn/elab.tcl``) and Verilator lint of ``rvr_reconf`` alone at RADIX 64, and ``dv/mutants/run.sh --row`` for the six rows of ``rvr_reconf.v``, on the RTL with the peer grace and the end-of-change status
     - pass. ``make test-top``: 50 runs and the link model self-test, ``role_commit`` with 10 writes refused, 29 accepted and 2 refused in the end or commit cycle, ``peer_reset`` and ``peer_check`` with no bit 8 after a bring-up. ``tb_reconf`` checks bits 28 and 29 cycle by cycle from t + 1 to t + 18, a whole advertisement, a fall within the grace and the rules at reset, and the end cycles of a role change (13 busy cycles for an idle port, 40 and 32 for time-outs, a ``ROLE_TIMEOUT`` write raising and lowering the limit, refusals in E and E + 1). ``tb_ctrl`` swept the ``PORT_CFG`` write over the commit cycle with 10 writes before it, 1 in it and 1 after it. ``elab-r4`` 171,628 cells, ``rvr_reconf`` at RADIX 64 11,778 cells. M031, M032, M044 and M049 killed by ``test-reconf``, M034 and M043 proved equivalent (91.8 s and 74.6 s of processor time). ``tb_reconf`` was also run against a copy of the RTL with the old ``BUSY`` write on every refusal (5 errors) and one with a grace of 15 cycles (3 errors)
   * - ``make test-inport test-outport test-route test-switch test-ctrl test-reconf test-wrappers formal``
     - pass (31 minutes of processor time, 12 minutes at ``-j3`` beside other builds)
   * - ``make formal-switch``
     - pass on the lane-turn RTL: tile allocator and lane turns proved by k-induction, turn covers reached, row-pool head bound (144 at TILE_DIM 2 with two queues) proved by abc pdr in 29 minutes (now ``make formal-long``, outside CI)
   * - ``top-run-r4-mode_reroute``, ``top-run-r4-reroute_rate`` and ``top-run-r4-reconfig`` on the lane-turn RTL, with the testbench before the class 0 plan of the reconfiguration traffic
     - ``mode_reroute`` pass (``NONMIN`` 45, 37 packets left non-minimal, 8 re-routes); ``reroute_rate`` pass, longest stall 34 cycles (502 waiting, 276 routed again); ``reconfig`` fail on its own offer check (1.067 of line rate at port 0 while a switched-off port's input still offered load, which the final test stops), longest stall 1 cycle, 1,676 packets, none lost. The RADIX 16 runs and the rest of ``TOP_TESTS`` were not run on the lane-turn RTL
   * - On the tile's fourth timing attempt (column copies, registered row pool pop, arriving column credit, ``POOL_RSV`` = 5): ``make test-switch``, ``make test-switch-r16``, ``make test-outport``, ``make -j2 test-top``, ``make latency``, ``make throughput-r16``, ``make formal-tile``, the four ``formal-pool-*`` tasks, ``make formal-long``, ``make lint-r4``, ``lint-r16``, ``lint-format``, ``elab-r4``, ``elab-r16``, ``lint-r64-rvr_tile``, ``elab-r64-rvr_tile``
     - pass, except ``top-run-r4-version_wrap`` (see ``doc/known_issues.rst``). ``column_stream`` 1.000 at RADIX 4 (seeds 1 to 3) and 16, ``stream`` 1.000, zero-load 3 edges, longest row-pool head wait 34 cycles at RADIX 4 and 32 at RADIX 16. 50 top-level runs pass, ``basic`` 12 cycles, ``single_flow`` 18 of 18 flows at one flit per cycle, throughput 95.51% at RADIX 4 and 96.27% at RADIX 16, ``make latency`` 12 cycles. ``elab-r4`` 218,448 cells, ``elab-r16`` 1,480,109 cells (7.5 GB of memory). All 50 output port runs pass. ``make mutant-M014`` proved equivalent, and M015, M017, M018, M047, M048, M052 and M053 killed by ``mt-switch-r4.1``
   * - ``make test-switch``, ``make test-inport``, ``make lint-r4``, ``formal-pool-prove``, ``formal-pool-cover``, and the allocator proof and the ``turns`` and ``cover`` tasks of ``make formal-switch``, on the RTL with ``ROW_POOL_RSV`` = 5
     - pass. ``stream`` 1.000 at RADIX 4 (seeds 1 to 3) and 16, against 0.800 at both with the old reserve. ``column_stream`` 0.666 at every run, reported as a known issue. Longest row-pool head wait 31, 22 and 30 cycles at RADIX 4 (bound 524) and 31 at RADIX 16 (bound 576). All 21 input port runs pass, after the advertisement test was changed to go on once its sender stops (with the old test, seeds 1 and 3 of ``advert`` reached the cycle limit). The row-pool head bound task of ``make formal-switch`` was not run again, because neither ``rvr_tile_alloc.v`` nor its harness changed. The top-level runs (RADIX 4 and 16) and ``make latency`` and ``make throughput-r16`` were not run on this RTL
   * - ``make test-switch`` on the lane-turn RTL
     - pass (parts on two seeds, RADIX 4 on three, RADIX 16 and the RADIX 16 departure network on one); longest row-pool head wait ready to go 30, 31 and 31 cycles at RADIX 4 (bound 524) and 36 at RADIX 16 (bound 576); ``lane_share``: the second input gets through with at most 9 stream flits between two of its flits (the same case on the RTL without turns waits for the whole 1,760-flit stream)
   * - every ``top-run-r4-*`` test of ``TOP_TESTS``, and ``throughput`` at RADIX 4
     - pass, except ``mode_reroute`` (known failure); ``single_flow`` 1.000 for all 18 flows, ``basic`` 12 cycles, ``reconfig`` 143-cycle longest stall, ``reroute_rate`` 32 cycles, ``version_wrap`` and ``fence_input`` pass
   * - every ``top-run-r16-*`` test of ``TOP_TESTS``, and ``throughput`` at RADIX 16
     - pass, except ``reconfig``, ``reroute_rate`` and ``mode_reroute`` (known failures, see ``doc/known_issues.rst``); ``adaptive`` passes with the figures above
   * - ``make latency``
     - pass, 12 cycles (``top-run-r16-basic`` and ``top-run-r4-basic``)
   * - ``make single-vc``
     - pass, 0.789 of line rate (RADIX 4, 512-flit buffers), the whole-packet figure, on this tree (0.785 on the testbench before the route tests wrote ``PORT_DS_POOL``)
   * - ``top-run-r4-regmap`` and ``top-run-r16-regmap`` after the test waits for the framing status bit before it reads ``ERR_CAPTURE``
     - pass. The test used to read ``ERR_CAPTURE`` one cycle before the framing events of its stray flits reached the control plane (a probe in a copy of the RTL showed the capture load in the cycle after the read), so the earlier failure was the test's
   * - every RADIX 4 test of ``TOP_TESTS`` on the tree with the hardware role change, epoch presence, session fence and peer checks, with ``rvr_ctrl_chk``, ``rvr_ctrl_cnt_chk``, ``rvr_route_adapt_chk``, ``rvr_route_valiant_chk`` and ``rvr_link_order_chk`` bound
     - pass, except ``mode_reroute`` (known failure) and the first runs of ``epoch_present`` and ``c0_session``, which ``a_out_credits_back`` stopped because the tests held an output's credits for longer than the checker's 2,048-cycle quiescence window. The tests now hold for shorter phases and have not been run since. ``role_change_load`` passes (1,257 packets, 75 not delivered and 75 counted as ``DROP_DISABLED``, longest input stall 13 cycles, both role changes ``DONE``), ``peer_check`` passes, ``reconfig`` passes with a longest stall of 240 cycles
   * - the same tests at RADIX 16
     - not run on this tree. The RADIX 16 build with the checkers bound stopped every test at its first clock edge on ``a_reset_quiet`` of ``rvr_ctrl_chk``, which sampled before flops that start from random state had taken the reset. The property now starts at the first edge inside reset, and the build after that fix did not get a build slot in time
   * - ``top-run-r4-basic``, ``-random``, ``-errors``, ``-throughput`` and ``-reconfig`` on a flat RADIX 4 build made after the job-count and RADIX 64 changes to the makefiles
     - pass with the figures above (12 cycles, 0.9616, 143 cycles with 4,006 packets and 145 ``DROP_DISABLED``). The RADIX 16 tests were not run again, because these changes leave the flat builds' Verilator options unchanged apart from the job count
   * - ``make top-r64`` and ``make latency-r64`` (``basic`` at RADIX 64)
     - pass, 1,512 packets, latency 12 cycles (min, max and mean over 252 packets), 25,678 cycles in 288 s of processor time
   * - ``top-run-r64-random``, ``-backpressure``, ``-errors``, ``-linkdrop`` and ``-reset``
     - pass. ``random`` 1,008 packets, ``backpressure`` 2,520, ``errors`` 948 injected and 933 delivered with 14 CRC and 1 overflow drop counted, ``linkdrop`` 3,150 injected with 257 ``DROP_NOROUTE`` and 86 ``DROP_LINKDOWN`` counted, ``reset`` 7,276 injected over its two rounds. Each ran 20,000 to 24,000 cycles in 220 to 265 s of processor time
   * - ``make throughput`` (RADIX 64)
     - pass, 0.9830 of port bandwidth accepted at the outputs (0.9992 at the inputs), 281,630 packets, 43,138 cycles in 583 s of processor time
   * - ``make adaptive-r64``
     - pass, UGAL 99.4% of 0.5 (49.8% of it non-minimal), minimal adaptive 50.0%, 3,680 packets, 64,289 cycles in 707 s of processor time
   * - ``top-run-r4-reconfig``, ``top-run-r4-random`` and ``top-run-r4-role_change_load`` on a RADIX 4 build without coverage, after the model learned the old role of a port whose role was written at once
     - pass. ``reconfig`` gives the figures of the CI run (longest stall 1 cycle, 3,517 packets, one ``DROP_DISABLED``). The other tests of ``TOP_TESTS`` were not run on this change
   * - ``top-run-r4-<test>`` for ``drop_disabled``, ``disable_only_route``, ``contain``, ``reconfig``, ``role_change_load``, ``order_disable``, ``reroute_rate``, ``mode_reroute``, ``linkdrop``, ``random`` and ``basic``, and ``top-run-r16-<test>`` for ``contain``, ``reconfig``, ``role_change_load``, ``random`` and ``drop_disabled``, on builds without coverage, after the model took the counted-candidate rule of the interface
     - pass. ``drop_disabled`` at RADIX 4 counted 12, 4 and 12 packets with the expected code in its three first-routing cases, and of 384 packets for port 1, 292 waited when it was switched off and 29 of them were routed again and counted as ``DROP_DISABLED`` (``REROUTE`` 29). At RADIX 16 the figures are 56, 28 and 56, then 1,700 of 1,792 waiting and 612 routed again and counted. ``reconfig`` at RADIX 16: longest stall 1 cycle, 13,510 packets, one ``DROP_DISABLED``, and at RADIX 4 the figures of the CI run. ``role_change_load`` at RADIX 16: 4,780 packets, 75 ``DROP_DISABLED``, longest stall 118 cycles, and at RADIX 4 1,227 packets, 69 and 13 cycles. ``contain`` at RADIX 16 counted no ``DROP_DISABLED`` with the default seed, so it was also run with ``+verilator+seed+N`` for N from 2 to 7: seeds 6 and 7 counted 2 and 1 ``DROP_DISABLED`` as the model predicted, the others none, and all passed. The other tests of ``TOP_TESTS`` were not run on this change
   * - ``make reconfig-r64`` (``reconfig`` is in ``TOP_XFAIL``, so make reports a known failure)
     - fail with 6 errors. Longest input stall 744 cycles at port 34 (limit 256). 61,774 packets, 88 not delivered and every one counted: 35 ``DROP_DISABLED`` and 53 ``DROP_NOROUTE``, which the test counts as loss because the requirement allows only packets whose only route was a switched-off port. Two remaps done, none aborted, one refused. Two class 3 packets from port 4 left on port 54 with routing word 0x0000c339 (phase 1, hops 1) where the model expected a minimal exit on port 18 or a Valiant exit with 0x00004338, at cycles 7,240 and 7,242, about when the script sets port 54 to the disabled role (step 16, timed from the remaps that finish at cycles 6,084 and 7,737 in a second run with ``+VERBOSE +TRACE_PORT=54``). The two exits were later traced to the model (see Role changes). The stall and the drops have not been traced
   * - ``make test-outport`` (RADIX 4 and 16), ``make test-reconf``, ``make test-ctrl``, ``make test-top`` (RADIX 4, ``-j2``), ``make formal-outport-alloc``, ``-outport-cover``, ``-outport_link-prove``, ``-outport_link-cover``, ``-quiesce-prove``, ``-quiesce-cover``, ``-reconf-prove`` and ``-reconf-cover``, ``make lint-r4``, ``make lint-r16``, ``make lint-format``, ``make elab-r4`` and ``make mutant-M<nnn>`` for the rows of ``rtl/outport``, ``rvr_reconf.v`` and ``rvr_ctrl_ports.v``, on the RTL with the map and hold registered in the output VC allocator, the remap check from the third held cycle and the class 0 map write refused with the link up
     - pass. ``test-outport`` 25 runs at each radix. ``test-top`` 50 runs and the link model self-test, latency 12 cycles (16 packets), throughput 0.9644 of port bandwidth, ``single_flow`` 1.000 for all 18 flows, ``reconfig`` longest input stall 1 cycle with 3 remaps done, ``remap_abort``, ``peer_check`` and ``map_write_link_down`` pass. The proofs pass unbounded and the covers are reached. ``elab-r4`` 218,893 cells. M022, M023, M024, M025, M026, M031, M032, M044 and M049 killed, M019, M020, M021, M027, M034 and M043 proved equivalent. ``tb_reconf`` (late busy and idle ports held 4 cycles) fails on a copy of the RTL that checks from the second held cycle, where ``formal-quiesce-prove`` is left undecided, and ``tb_ctrl`` fails on a copy without the link term of the class 0 map check. ``make latency`` (RADIX 16) and the RADIX 16 and 64 top-level tests were not run
   * - the RADIX 64 set on commit 142ae5d, whose RTL is that of this tree with the input port's read pipeline, the tile's column copies and registered pop and the output port's registered map and hold together: ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, six at a time beside other jobs
     - every run passes. Latency 12 cycles (252 packets, min, max and mean 12). Throughput 0.9784 of port bandwidth out, 0.9974 in. Adaptive: UGAL 99.4% of 0.5 (49.5% of it non-minimal), minimal adaptive 50.1%. ``reconfig``: longest input stall 1 cycle at port 0 (limit 256), 3 remaps done, none aborted, 57,172 packets, 3 not delivered, all counted as ``DROP_DISABLED``, one re-route. ``role_change_load``: 20,537 packets, 91 counted as ``DROP_DISABLED``, longest stall 20 cycles. ``drop_disabled``: 31,744 packets for port 1 and 26,948 routed again and counted as ``DROP_DISABLED`` at the switch-off. The build took 8.8 minutes of wall time at four jobs (34 minutes of processor time, 2.4 GB), the runs 25 minutes of wall time and 117 minutes of processor time
   * - ``make test-top-r16`` and ``make latency`` on commit 142ae5d, without coverage, at two jobs
     - pass, 10 runs, 18 minutes of wall time for the build and the runs. ``latency`` 12 cycles (240 packets). ``throughput`` 0.9425 of port bandwidth out (0.9426 in), against 0.9638 before the read pipeline and the column reserve of five. ``adaptive``: UGAL 100.9% of 0.5 (51.2% of it non-minimal), minimal adaptive 50.0%. ``reconfig``: longest input stall 5 cycles at port 14 (limit 256), 3 remaps, none aborted, 13,483 packets, 3 counted as ``DROP_DISABLED``. ``role_change_load``: 4,687 packets, 81 ``DROP_DISABLED``, longest stall 61 cycles. ``single_flow`` 1.000 for all 18 flows. ``random``, ``backpressure``, ``contain``, ``linkdrop`` and ``valiant_off`` pass. The role tests and ``hint_values`` are not in ``TOP_R16_TESTS`` and have run at RADIX 4 only
   * - ``make COVERAGE=0 -j4 sweep-top SWEEP_SEEDS="$(seq 2 51)"`` and then ``make sweep-keep`` on commit de5ad48 (the RTL and testbench), RADIX 4
     - 300 of 300 runs pass (50 seeds of each test of ``SWEEP_TESTS``), no assertion message, and ``sweep-keep`` passes its 8 seeds (``reconfig`` 38 and 50, ``linkdrop`` 82, 99, 131, 141, 174 and 183). The same sweep passed on commit 37e1048, where ``sweep-keep`` started in the same make failed to build, because both targets built the sweep binary at once and one read the other's precompiled header, so the two run one after the other. Seeds 22 to 211 (1,140 runs) passed on commit a1ebada with the link model's loss window, before the timing changes of this tree
   * - ``make test-inport``, ``mt-inport-smoke.1``, ``lint-r4``, ``lint-r16``, ``lint-r64-rvr_inport``, ``lint-format``, ``elab-r4``, ``elab-r16`` and ``elab-r64-rvr_inport`` after the ordering unit was split into ``rvr_inport_order_vc``
     - pass. All 25 ``test-inport`` runs print the same lines as on the single module, with the same figures and cycle counts, and their logs differ only in the simulator's run-time lines. Every line and branch of ``rvr_inport_order.v`` and ``rvr_inport_order_vc.v`` is hit by these runs alone. ``elab-r4`` 218,041 cells, ``elab-r16`` 1,462,698 (7.4 GB) and ``elab-r64-rvr_inport`` 79,834 (79,526 before). The top-level tests were not run on this change.
   * - ``make -j2 sweep-top SWEEP_TESTS="version_wrap version_wrap4 linkdrop_window" SWEEP_SEEDS="1 2 3"`` and ``top-run-r4-<test>`` for the same three tests on seeds 1 to 3 (``TOP_SEED``), on this tree's RTL with the link-down checks at the interface's bound and the declared credit hold
     - all pass. Processor time per run on the instrumented RADIX 4 build: ``version_wrap4`` 8.0 to 9.9 s, ``linkdrop_window`` 11.3 to 13.0 s, ``version_wrap`` 9.2 s (7.4 to 13.0 s without coverage). ``version_wrap4``: in the second round packet C is still at the source when the hold ends, and it goes in before the fourth queued packet has left. ``linkdrop_window``: 66 falls, 37 flits in the first cycle after a fall and none in the second, 99 packets of which 4 left whole, 3 were lost whole on the wire and the rest were counted as drops. ``top-run-r4-linkdrop``, ``-linkdrop_half`` and ``-crd_linkdown`` pass on seed 1
   * - ``make test-top-loop`` with the loss-window cases
     - pass. The 9-flit packet has one body flit in each cycle of the window and ends cut, the 2-flit packet has its header in the first cycle and its tail in the second and is lost whole on the wire, and both ends hold every credit afterwards
   * - ``make lint-format`` and ``make lint-r4``
     - pass (no RTL file was changed)
   * - the RADIX 64 set on commit 76dc019 (this tree's RTL, with the output VC state split and the live remap check): ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, five at a time beside the two-core CI run
     - every run passes with the same figures as on commit 9621a42: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest input stall 1 cycle, 3 remaps done and none aborted, 57,172 packets with 3 counted as ``DROP_DISABLED``, ``role_change_load`` 20,537 packets with 91 ``DROP_DISABLED`` and a longest stall of 20 cycles, ``drop_disabled`` 26,948 packets routed again and counted at the switch-off. The build took 27.8 minutes of wall time at four jobs (2.8 GB) and the runs 38.6 minutes at five jobs (168 minutes of processor time)
   * - the RADIX 64 set on commit 9621a42 (this tree's RTL, with the layout splits of the row allocator, ordering unit and remap fence): ``make latency-r64``, ``make throughput``, ``make adaptive-r64``, ``make reconfig-r64`` and ``top-run-r64-<test>`` for ``basic``, ``random``, ``backpressure``, ``errors``, ``linkdrop``, ``reset``, ``role_change_load``, ``c0_session``, ``epoch_present``, ``peer_check`` and ``drop_disabled``, without coverage, six at a time
     - every run passes, with the figures of commit 142ae5d: latency 12 cycles (252 packets), throughput 0.9784 of port bandwidth out and 0.9974 in, UGAL 99.4% of 0.5 (49.5% of it non-minimal) and minimal adaptive 50.1%, ``reconfig`` longest input stall 1 cycle with 57,172 packets and 3 counted as ``DROP_DISABLED``, ``role_change_load`` 20,537 packets with 91 ``DROP_DISABLED`` and a longest stall of 20 cycles, ``drop_disabled`` 26,948 packets routed again and counted at the switch-off. The build took 8.1 minutes of wall time at four jobs (2.8 GB), the runs 19.4 minutes
   * - ``make -j6 test-top-r16 latency`` on commit 9621a42, without coverage
     - pass, 16 runs (the ten of before, ``hint_values`` and the five role tests), 13 minutes of wall time for the build and the runs. ``latency`` 12 cycles (240 packets), ``throughput`` 0.9425 out, ``adaptive`` UGAL 100.9% and minimal adaptive 50.0%, ``reconfig`` longest stall 5 cycles with 13,483 packets and 3 counted as ``DROP_DISABLED``
   * - a link that stays up through a reset counted as down until it has been low: ``make test-inport``, ``test-ctrl-r4``, ``test-reconf``, ``test-outport``, ``lint-format``, ``lint-r4``, ``lint-r16``, the sby runs of ``outport``, ``outport_link``, ``inport_credit``, ``reconf`` and ``quiesce`` (prove and cover), the mutant rows on the changed files, and ``make -j2 test-top`` with ``reset_link_up`` and ``misroute_dest``
     - pass. ``test-inport`` 26 runs with the new ``reset_up``, ``test-ctrl-r4`` 9,345 checks with ``test_link_reset_up``, ``test-reconf`` with ``test_peer_at_reset`` changed to the new rule, ``test-outport`` 50 runs. The three new unit cases fail on the RTL before the change (``a_flit_after_down`` of ``rvr_inport_chk`` in ``reset_up``, link status, events and enables in ``test_link_reset_up``, bit 28 on the old session in ``test_peer_at_reset``). Every proof proved and every cover reached. M005, M006, M022 to M024, M031, M032, M042, M044 and M049 killed, M019, M021, M034 and M043 proved equivalent. ``test-top`` 64 runs and the link model self-test, throughput 0.9632, latency 12 cycles. ``lint-r64`` and the RADIX 16 and 64 top-level sets were not run
   * - the row lane gate proof: ``make formal-inport_lane-prove``, ``make formal-inport_lane-cover`` and ``make test-inport`` with ``rvr_fv_inport_lane_chk`` bound in
     - pass. The proof closed by k-induction at depth 2 in 20 s of wall clock, the five covers were reached at steps 3 and 4 in 106 s, both at 0.17 GB, and ``test-inport`` passed its 27 runs (build and runs 105 s of wall clock, 2.6 GB peak in the build). On a copy of ``rvr_inport_lists.v`` with both ``list_lane`` assigns tied to 1'b1, the induction failed, a bounded run of 12 cycles found a row bus header on an open lane at step 4, and ``vc_mix`` stopped on ``a_fv_lane_header``. No RTL file changed, so lint, ``elab``, the top-level tests and the rest of ``make formal`` were not run

Coverage
--------

The builds that ``make test`` runs in CI are instrumented for coverage, so
``make coverage`` needs no build and no run of its own. These are the unit
testbenches at RADIX 4 and 16 (``test-inport``, ``test-outport``,
``test-reconf``, ``test-switch``, ``test-ctrl-r4``, ``test-route-r16``,
``test-wrappers``) and the RADIX 4 and 16 top-level testbenches. Each is
verilated once with ``--coverage-line --coverage-user``, and every run writes
its own data file beside its log (``+verilator+coverage+file+``). The RADIX 64
builds and the mutant copies are not instrumented (``COVERAGE=0``). The
testbench code itself is left out of line coverage by
``dv/coverage/rvr_cov_dv.vlt``. The end-of-run hooks of
``dv/coverage/rvr_cov_exit.cpp`` take the place of the runtime's ``vl_fatal``
and ``vl_finish``. A run that stops in ``$fatal`` still writes its data, so the
runs of the known failures in ``TOP_XFAIL`` count as well, and every data file
also holds the simulated time at the end of its run, as a point of page
``v_run/time``.

The top-level testbenches are verilated hierarchically, and every block of
``dv/top/rvr_hier.vlt`` deletes its model, coverage counters included, in its
final block. The main that ``--binary`` generates writes the data after the
final blocks, so it reads those counters from freed memory. The instrumented
top-level builds therefore take their main from
``dv/coverage/rvr_cov_main.cpp``, which writes the data before the final
blocks run (``TOP_COV_MAIN`` in ``dv/top/top.mk``).

Up to commit 489e4e0 the data of the top-level runs held counts of the
hierarchical blocks far above the cycles of their run, which changed between
two starts of the same binary with the same seed. In ``regs`` (2,289 cycles)
``rvr_reconf_chk.c_role_commit`` read 4,166,620,628 and 3,917,026,772 in two
starts. Valgrind on that run finds 64,632 invalid reads, all in the coverage
write of the generated main, of block models that the blocks' final blocks had
deleted. Every block of ``rvr_hier.vlt`` deletes its model this way, so every
block was affected. The counts of ``rvr_inport`` only looked plausible because
its freed memory had not been reused yet, and a small design of one block in
four instances, built the same way, also counted exactly until glibc's
``glibc.malloc.perturb`` tunable overwrote freed memory. With the main of
``rvr_cov_main.cpp`` two starts of ``regs`` write the same data, valgrind
finds no invalid read, and ``c_role_commit`` reads 0 in that test. The main
costs nothing measurable: the instrumented RADIX 4 build
(``make VL_JOBS=1 TOP_JOBS=1 build/top/r4/Vrvr_tb_top``, without ccache) took
8.0 minutes of wall time and 421 s of user processor time with it and 8.1
minutes and 428 s with the generated one, both with a largest process of
1.49 GB.

``make coverage`` hands the data files that those runs must have left
(``COV_DATA`` in ``dv/coverage/coverage.mk``) to
``dv/coverage/report.py``. It merges them with ``verilator_coverage --write``,
turns the merged file into line and branch records with ``verilator_coverage
--write-info``, and counts the lines and branches of the files in the shipped
file lists ``rtl/rvr_router_r4.f`` and ``rtl/rvr_router_r16.f``, summed over
every instance and build. A line counts as hit when any point on it was hit.
A branch is one arm of an ``if`` or of a ``?:``, a point of type ``branch`` in
the merged data, told apart by its file, line, column and arm, and counted
once however many parameter sets and instances hold it. Case items and
statement blocks are line points. The target fails when a data file is
missing, when a line of the merged data or of the records cannot be parsed,
when a data file has no run length or holds a count that its run cannot make
(below), when a file of the lists has no data, when lines or branches are
under 90%, when a cover point of ``dv/coverage/cover_points.tsv`` was not hit,
or when the data holds a cover property that the list does not name. It
writes ``build/coverage/report.txt`` with the figures per file and
``build/coverage/unhit.txt`` with every line and branch that no run reached.

Every count is checked against its own run before the merge. The run's cycles
are taken as its simulated time over two time units of its testbench, because
no instrumented testbench toggles its clock more often than once per time
unit, so the figure can only be too high (2,544 for ``regs``, which runs 2,289
cycles). A cover property of one instance, with no ``*`` in its hierarchy,
samples once per cycle and may not count more than the cycles. Every other
point adds up the instances of its module and counts each evaluation of its
block, and a statement in a ``for`` loop counts each iteration, so it gets the
loose bound of 65,536 per cycle (``COUNT_PER_CYCLE`` in
``dv/coverage/report.py``). The highest valid count on this tree is 10,637 per
cycle, line 418 of ``rvr_inport_lists.v`` in ``regs``. On the ``regs`` data
written before that fix, the check fails 823 counts, up to 6 x 10^7 per
cycle. It catches a broken write like that one, but a wrong count under its
bound passes.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one line or branch
per row with the text that must still be on that line and the reason. A row
whose text has moved fails the target, so an exclusion never silently covers
other code.
A row of kind ``cover`` excludes a cover point that is proved unreachable in
every build that coverage reads. It names the point, and the instance after
the point's ``@`` must still be on the given line. The report shows the point
as excluded, and fails if a run hits it or if it is not in the list of cover
points.

.. list-table:: Coverage on this tree
   :header-rows: 1
   :widths: 30 14 14 42

   * - runs read
     - lines
     - branches
     - state
   * - every run of ``make coverage`` in the eight-core CI run of commit 9452cbf (172 data files)
     - 3,020 of 3,020 (100.0%)
     - 1,023 of 1,026 (99.7%)
     - one line excluded, and the whole files named in the known issues. The same three arms as below are not reached, and the two new arms of ``rvr_inport_order_vc.v`` and lines of the ordering unit are all reached. All 87 cover points are hit except ``c_arb_oldest_wins@u_column_arb``, which is excluded, and ``rvr_ctrl_cnt_chk.c_clear_and_read``, a known miss. The CI run of commit fa25661 failed here, because the six points of ``rvr_fv_inport_order_chk`` were in the data and not in the list
   * - every run of ``make coverage`` (165 data files of ``make test-inport``, ``test-outport``, ``test-reconf``, ``test-switch``, ``test-ctrl-r4``, ``test-route-r16``, ``test-wrappers`` and ``test-top`` at one job, on commit d17096e, whose top-level data is written before the final blocks and whose report counts each branch arm once)
     - 3,009 of 3,009 (100.0%)
     - 1,021 of 1,024 (99.7%)
     - one line excluded, and the whole files named in the known issues. No run reaches the ``if`` of line 50 or the ``?:`` of line 67 of ``rvr_inport_evtq.v``, or the ``?:`` of line 96 of ``rvr_inport_reroute.v``. Every count is within its run's bound. All 75 cover points are hit except ``c_arb_oldest_wins@u_column_arb``, which is excluded, and ``rvr_ctrl_cnt_chk.c_clear_and_read``, a known miss that no run reaches
   * - the same 165 data files, read by ``dv/coverage/report.py`` of commit 489e4e0, which counts every BRDA record of ``verilator_coverage --write-info`` as a branch
     - 3,009 of 3,009 (100.0%)
     - 4,790 of 4,865 (98.5%)
     - These records repeat each arm once for every parameter set and hierarchy that holds it, and they include the line and cover points, so the figure is not one of branches
   * - the 89 unit test data files of the same run alone
     - 2,925 of 2,943 (99.4%)
     - 980 of 1,006 (97.4%)
     - measured with a copy of ``dv/coverage/report.py`` that lets a file without data pass, because ``rvr_reconf_count.v`` has data only in the top-level runs (its own testbench, ``tb_reconf_count``, is not instrumented). The BRDA records give 4,467 of 4,581 (97.5%)
   * - every run of ``make coverage`` (155 data files of ``make test-inport``, ``test-outport``, ``test-reconf``, ``test-switch``, ``test-ctrl-r4``, ``test-route-r16``, ``test-wrappers`` and ``test-top`` at one job, read by ``dv/coverage/report.py`` with the arguments of ``make coverage``, on commit 14fcf3b)
     - 3,009 of 3,009 (100.0%)
     - 4,798 of 4,865 (98.6%)
     - one line excluded, and the whole files named in the known issues. All 75 cover points of the list (41 before) are hit except ``c_arb_oldest_wins@u_column_arb``, which is excluded, and ``rvr_ctrl_cnt_chk.c_clear_and_read``, a known miss whose only hits were counts read from freed memory
   * - every run of ``make coverage`` (154 data files of the eight-core CI run on commit 8e2925b, before the unit checker points were listed)
     - 3,009 of 3,009 (100.0%)
     - 4,798 of 4,865 (98.6%)
     - one line excluded, and the whole files named in the known issues. Every cover point is hit except ``c_arb_oldest_wins@u_column_arb``, which is excluded as before
   * - every run of ``make coverage`` (143 data files of the two-core CI run on commit 37e1048, before the layout splits)
     - 3,001 of 3,001 (100.0%)
     - 4,785 of 4,855 (98.6%)
     - one line excluded, and the whole files named in the known issues. Every cover point is hit except ``c_arb_oldest_wins@u_column_arb``, which is excluded as a ``cover`` row because ``make formal-column-age`` proves it unreachable at radix 4 and 16
   * - every run of ``make coverage`` (135 data files of the CI runs on commit 59e1f49, before the read pipeline, the tile cut and the output port's registered map)
     - 2,886 of 2,886 (100.0%)
     - 4,456 of 4,516 (98.7%)
     - one line excluded, and the whole files named in the known issues. Every cover point is hit except the tile column arbiter's oldest-wins point (known issue). The branch count grew by 327 with the split of the input port's list manager into one module per list. The rows below are from earlier trees
   * - every run of ``make coverage`` (135 data files of the CI runs on commits 22d4f48 and 70bf11a, before that split)
     - 2,894 of 2,894 (100.0%)
     - 4,136 of 4,189 (98.7%)
     - one line excluded
   * - every unit test run of ``make coverage`` (63 data files)
     - 2,238 of 2,260 (99.0%)
     - 3,631 of 3,727 (97.4%)
     - measured with ``dv/coverage/report.py`` on the unit data files alone, one line excluded
   * - the unit runs and twelve RADIX 16 top-level runs (75 data files)
     - 2,247 of 2,260 (99.4%)
     - 3,857 of 3,933 (98.1%)
     - the runs ``basic``, ``linkdrop_half``, ``crd_linkdown``, ``epoch_mid``, ``errors``, ``contain``, ``valiant_off``, ``role_change_c0``, ``role_disabled_input``, ``remap_buffered``, ``random`` and ``throughput`` on the instrumented RADIX 16 build, each passing. ``rvr_router.v`` holds no coverage point of its own
   * - every run of ``make coverage`` (151 data files of the CI run on commit 9a4bf49)
     - 2,595 of 2,596 (100.0%)
     - 7,544 of 7,638 (98.8%)
     - one line excluded, and ``rvr_router.v``, ``rvr_ctrl_axil.v`` and ``rvr_inport_crc.v`` excluded as whole files because they hold no statement that carries a point. Every cover point is hit except ``c_arb_oldest_wins@u_column_arb``, which ``dv/coverage/known_missed.tsv`` lists

Below the first three rows, branches are BRDA records. The rows of commits
22d4f48 to 14fcf3b read RADIX 4 top-level runs of a hierarchical build, so
they rest partly on counts read from freed memory.

The paragraph below was written before the whole run. With the unit runs and
those twelve top-level runs, every cover point of the list is hit except three. ``c_mode_min_adaptive`` and ``c_mode_ugal`` need
``adaptive`` or ``reconfig``, which were not among the runs. The tile column
arbiter's point ``c_arb_oldest_wins@u_column_arb`` was not hit in any run,
``throughput`` and ``random`` included, so ``make coverage`` is expected to
fail on it unless ``backpressure`` or ``single_vc`` reaches it. No test was
added for coverage on this tree, because the data of every top-level run is
not yet in.

The exclusion file holds one row: the ``default`` arm of the re-route
engine's state register in ``rvr_inport_reroute.v``, whose five named states
leave three codes that no transition reaches.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are SVA ``cover property`` statements in
checkers of their own, bound by ``dv/coverage/rvr_cover_bind.sv`` in every
instrumented build that holds the unit. Verilator counts them with
``--coverage-user``, and the report reads the counts from the merged data by
name. Each arbiter's point is named after the arbiter instance. A point that
is missing from the data, or was never hit, fails ``make coverage`` unless
``dv/coverage/known_missed.tsv`` lists it with the known issue that gives its
reason.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 44 22

   * - cover point
     - event
     - checker
   * - ``c_drop_crc``
     - A packet dropped for its CRC (DROP_CRC)
     - ``rvr_cover_router``
   * - ``c_drop_overflow``
     - A header dropped for credit overflow (DROP_OVERFLOW)
     - ``rvr_cover_router``
   * - ``c_drop_noroute``
     - A packet contained with no route (DROP_NOROUTE)
     - ``rvr_cover_router``
   * - ``c_drop_misroute``
     - A packet contained as misrouted (DROP_MISROUTE)
     - ``rvr_cover_router``
   * - ``c_drop_hoplimit``
     - A packet contained at the hop limit (DROP_HOPLIMIT)
     - ``rvr_cover_router``
   * - ``c_drop_linkdown``
     - A packet dropped at an output whose link is down (DROP_LINKDOWN)
     - ``rvr_cover_router``
   * - ``c_drop_disabled``
     - A packet whose counted candidates are all switched off (DROP_DISABLED)
     - ``rvr_cover_router``
   * - ``c_mode_deterministic``
     - A header enters while its class is deterministic
     - ``rvr_cover_router``
   * - ``c_mode_min_adaptive``
     - A header enters while its class is minimal adaptive
     - ``rvr_cover_router``
   * - ``c_mode_ugal``
     - A header enters while its class is in UGAL mode
     - ``rvr_cover_router``
   * - ``c_mode_valiant``
     - A header enters while its class is in Valiant mode
     - ``rvr_cover_router``
   * - ``c_remap_done``
     - A VC remap walk ends with DONE
     - ``rvr_cover_reconf``
   * - ``c_remap_abort``
     - A VC remap aborts at the quiesce bound
     - ``rvr_cover_reconf``
   * - ``c_remap_refused_busy``
     - A remap command refused with BUSY
     - ``rvr_cover_reconf``
   * - ``c_remap_refused_bad_arg``
     - A remap command refused with BAD_ARG
     - ``rvr_cover_reconf``
   * - ``c_remap_refused_level``
     - A remap command refused with LEVEL
     - ``rvr_cover_reconf``
   * - ``c_remap_refused_peer``
     - A remap command refused with PEER
     - ``rvr_cover_reconf``
   * - ``c_remap_refused_fence``
     - A remap command refused with FENCE
     - ``rvr_cover_reconf``
   * - ``c_remap_buffered``
     - A remap holds a queue while a packet of its class and level waits at the output
     - ``rvr_cover_vcalloc``
   * - ``c_role_change_link_up``
     - A port changes role with its link up
     - ``rvr_cover_router``
   * - ``c_role_to_disabled``
     - A port's role is set to disabled
     - ``rvr_cover_router``
   * - ``c_role_from_disabled``
     - A disabled port takes another role
     - ``rvr_cover_router``
   * - ``c_commit_mid_packet``
     - An epoch commit lands between a header and its tail at an input
     - ``rvr_cover_router``
   * - ``c_linkdrop_out_half``
     - A link falls while its output has sent part of a packet
     - ``rvr_cover_router``
   * - ``c_credit_at_link_fall``
     - A credit message arrives in the cycle the link is first seen down
     - ``rvr_cover_router``
   * - ``c_valiant_all_disabled``
     - A source decision whose every Valiant candidate is on a port that is not usable
     - ``rvr_cover_route``
   * - ``c_back_to_back_len1``
     - An output sends a 1-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len2``
     - An output sends a 2-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len3``
     - An output sends a 3-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len4``
     - An output sends a 4-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len5``
     - An output sends a 5-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len6``
     - An output sends a 6-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len7``
     - An output sends a 7-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len8``
     - An output sends a 8-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_back_to_back_len9``
     - An output sends a 9-flit packet and the next header on the same VC in the next cycle
     - ``rvr_cover_router``
   * - ``c_arb_oldest_wins@u_lists.u_arb``
     - A request of the oldest age class is granted while a younger one waits
     - ``rvr_cover_arb``
   * - ``c_arb_oldest_wins@u_vcalloc.u_arb``
     - A request of the oldest age class is granted while a younger one waits
     - ``rvr_cover_arb``
   * - ``c_arb_oldest_wins@u_xmit.u_arb``
     - A request of the oldest age class is granted while a younger one waits
     - ``rvr_cover_arb``
   * - ``c_arb_oldest_wins@u_pool_arb``
     - A request of the oldest age class is granted while a younger one waits
     - ``rvr_cover_arb``
   * - ``c_arb_oldest_wins@u_column_arb``
     - A request of the oldest age class is granted while a younger one waits. Unreachable at radix 4 and 16 and excluded (see below)
     - ``rvr_cover_arb``
   * - ``c_role_op_done``
     - A role change run by the reconfiguration controller ends with DONE
     - ``rvr_cover_role``

No run of a build that coverage reads can hit
``c_arb_oldest_wins@u_column_arb``. ``make formal-column-age`` proves that a
column request waits at most 1 cycle at radix 4 and 8 cycles at radix 16,
below the oldest class (``doc/formal.rst``, Column arbiter age classes). The
point stays in the list, and ``dv/coverage/exclusions.tsv`` excludes it with
that proof as its reason. The highest class that a column request reaches at
radix 16 is covered in the formal harness and not in simulation: task
``cover4`` of ``dv/unit/switch/fv_column_age.sby`` reaches class 1 at TILE_DIM
4 with six VCs per pool and four-flit row pools. Class 2 is allowed by the
bound and no run has reached it (``doc/known_issues.rst``, coverage).

``c_role_change_link_up`` and the two disabled-role points cover role changes
written to ``PORT_CFG``. The role change that the reconfiguration controller
runs in hardware is not in this tree. Its cover point ``c_role_op_done``
(``rvr_cover_role``) is bound to the route count block ``rvr_reconf_count``
that comes with it and reads the end of the change on ``rvr_router``'s
``rcf_irq_role_done_q``. The report requires the point only when
``rvr_reconf_count.v`` is in the file lists, and otherwise lists it as not
built.

Unit checker points
~~~~~~~~~~~~~~~~~~~

The bound checkers of the units carry cover properties of their own beside
their assertions. The list names each of them as checker.point
(``rvr_inport_chk.c_rd_hold``), because several checkers use one name
(``c_drop_noroute`` is a point of ``rvr_cover_router`` and of
``rvr_route_chk``), and the report sums a point over every instance of its
checker. A point is counted only in the builds that bind its checker. The
checkers of the input port's read pipeline, buffer and ordering unit are bound
in ``make test-inport`` alone, and ``rvr_route_chk`` and the hint checker in
``make test-route-r16`` alone. The table gives the hits of each point in the run of the
first row of the coverage table, by unit run and by RADIX 4 top-level run. The
top-level counts of the control plane and the reconfiguration controller are
not valid (see Coverage), so the table gives none for them.
The hits of the ``rvr_inport_segment_chk`` points are from ``make
test-inport`` and from ``top-run-r4-basic`` and ``top-run-r4-bank_reuse`` at
``TOP_SEED=3`` on the tree that added the checker. No other top-level run has
been made with it, so "none" in the last column covers those two runs alone.

.. list-table:: Unit checker cover points and their hits
   :header-rows: 1
   :widths: 24 34 22 20

   * - cover point
     - event
     - unit runs
     - RADIX 4 top-level runs
   * - ``rvr_inport_chk.c_rd_hold``
     - The input's read register holds its flit for a cycle, because a write is forced into the bank that it reads (``lst_rd_hold``)
     - ``forced.1`` 2, ``forced.2`` 4
     - not bound
   * - ``rvr_inport_chk.c_rd_early_copy``
     - A header goes from the input's header copy straight into the row bus register, a cycle ahead of the SRAM
     - ``smoke.1`` 2, ``random.1`` 280, ``random.2`` 257, ``random.3`` 212, ``bank.1`` 3, ``forced.1`` 6, ``forced.2`` 8, ``early_hdr.1`` 5, ``crc.1`` 102, ``crc.2`` 104, ``overflow.1`` 1, ``fill.1`` 1, ``link_flap.1`` 14, ``advert.1`` 3, ``localhop.1`` 1, ``reroute.1`` 3, ``reroute.2`` 3, ``reset.1`` 2, ``reset_up.1`` 2, ``rate.1`` 18, ``version_wrap.1`` 4, ``remap_fence.1`` 5, ``reroute_rate.1`` 14, ``session.1`` 1, ``session_full.1`` 3, ``fence_wrap.1`` 16, ``vc_mix.1`` 15
     - not bound
   * - ``rvr_inport_chk.c_rd_early_fill``
     - A filler goes from the input's read register straight into the row bus register
     - ``early_hdr.1`` 4, ``link_flap.1`` 87
     - not bound
   * - ``rvr_inport_chk.c_rd_late_fill``
     - A filler goes through the input's output stage, behind a flit read from the SRAM
     - ``early_hdr.1`` 18, ``fill.1`` 7, ``link_flap.1`` 179
     - not bound
   * - ``rvr_inport_buf_chk.c_keep_off``
     - An input list is read while a bank is kept off for the forced write (``buf_keep_off``)
     - ``forced.1`` 112, ``forced.2`` 123
     - not bound
   * - ``rvr_inport_order_chk.c_drop_waits``
     - A class 0 discard at the input waits to count toward its VC's remap fence while class 0 packets of that VC are in the switch
     - ``remap_fence.1`` 55
     - not bound
   * - ``rvr_inport_session_chk.c_two_pending``
     - Two class 0 sessions or more are pending at an input
     - ``session.1`` 105, ``session_full.1`` 250
     - ``c0_session`` 483, ``session_flap`` 613
   * - ``rvr_inport_session_chk.c_block``
     - An input with four sessions pending and its link down keeps its link enable low (``ses_block_q``)
     - ``session_full.1`` 128
     - ``session_flap`` 246
   * - ``rvr_inport_segment_chk.c_step_version``
     - A class 0 decision takes a new segment only because its route version differs from the VC's last decision
     - ``reroute.1`` 2, ``reroute.2`` 2, ``reroute_rate.1`` 12, ``version_wrap.1`` 1
     - none
   * - ``rvr_inport_segment_chk.c_step_half``
     - A class 0 decision takes a new segment only because the route version has moved half a turn since the VC's last decision
     - ``version_wrap.1`` 2
     - none
   * - ``rvr_inport_segment_chk.c_step_bank``
     - A class 0 decision takes a new segment only because it is routed with the other bank than the VC's last decision (before the bank check; the point now counts a bank-bound decision in a segment bound to the other bank, see the table of the bank check below)
     - ``c0_bank_step.1`` 14
     - ``bank_reuse`` 6
   * - ``rvr_inport_segment_chk.c_step_bank_state``
     - A class 0 decision takes a new segment only because a bank has changed state since the VC's last decision
     - ``c0_bank_step.1`` 7
     - ``bank_reuse`` 80
   * - ``rvr_inport_segment_chk.c_step_own_id``
     - A class 0 decision takes a new segment only because ``OWN_ID`` has changed since the VC's last decision
     - ``c0_bank_step.1`` 3
     - none
   * - ``rvr_inport_segment_chk.c_bank_state_back``
     - A class 0 decision takes a new segment for a bank state change although the bank states are back where the VC's last decision read them
     - ``c0_bank_step.1`` 1
     - none
   * - ``rvr_inport_hint_chk.c_hint_held``
     - A local input holds a hint from its neighbour that has not aged out
     - ``tb_adapt`` 504
     - not bound
   * - ``rvr_route_chk.c_back_to_back``
     - The route lookup answers in two cycles in a row
     - ``tb_route`` 20,981, ``tb_adapt`` 1,143
     - not bound
   * - ``rvr_route_chk.c_restamp``
     - The route lookup reports an event (``RESTAMP`` or ``NONMIN``)
     - ``tb_route`` 2,363, ``tb_adapt`` 548
     - not bound
   * - ``rvr_route_chk.c_drop_noroute``
     - The route lookup drops a packet with ``DROP_NOROUTE``
     - ``tb_route`` 6,777, ``tb_adapt`` 16
     - not bound
   * - ``rvr_route_chk.c_drop_disabled``
     - The route lookup drops a packet with ``DROP_DISABLED``
     - ``tb_route`` 2,613, ``tb_adapt`` 1
     - not bound
   * - ``rvr_route_chk.c_drop_misroute``
     - The route lookup drops a packet with ``DROP_MISROUTE``
     - ``tb_route`` 1,413
     - not bound
   * - ``rvr_route_chk.c_drop_hoplimit``
     - The route lookup drops a packet with ``DROP_HOPLIMIT``
     - ``tb_route`` 1,861
     - not bound
   * - ``rvr_route_chk.c_global_hop``
     - The route lookup forwards a packet to a global port
     - ``tb_route`` 3,963, ``tb_adapt`` 1,697
     - not bound
   * - ``rvr_route_chk.c_local_hop``
     - The route lookup forwards a packet to a local port
     - ``tb_route`` 6,530, ``tb_adapt`` 1,573
     - not bound
   * - ``rvr_route_chk.c_terminal_hop``
     - The route lookup forwards a packet to a terminal port
     - ``tb_route`` 108
     - not bound
   * - ``rvr_route_chk.c_nonmin``
     - The route lookup forwards a packet with the non-minimal bit set in its header
     - ``tb_adapt`` 583
     - not bound
   * - ``rvr_route_adapt_chk.c_ugal_nonmin``
     - A UGAL decision takes the Valiant candidate while a minimal candidate is legal
     - ``tb_adapt`` 27
     - ``adaptive`` 1,003
   * - ``rvr_route_adapt_chk.c_ugal_minimal``
     - A UGAL decision with a Valiant candidate found takes a minimal one
     - ``tb_adapt`` 260
     - ``reconfig`` 2, ``adaptive`` 1,051
   * - ``rvr_route_adapt_chk.c_tie``
     - A decision outside deterministic mode with two legal minimal candidates or more takes one other than the hash slot
     - ``tb_adapt`` 1,039
     - ``reconfig`` 180, ``mode_reroute`` 21
   * - ``rvr_route_valiant_chk.c_pf_beside_lookup``
     - The Valiant prefetch reads the group table in a cycle in which a lookup reads the active bank
     - ``tb_route`` 10,846, ``tb_adapt`` 2,861
     - 40 of the 66 runs, most in ``throughput`` (4,219)
   * - ``rvr_route_valiant_chk.c_pf_cleared_by_commit``
     - The prefetch entry is cleared in the cycle after its bank stops being active
     - ``tb_route`` 86, ``tb_adapt`` 2
     - ``reconfig`` 14, ``adaptive`` 2, ``order_disable`` 2, ``valiant_off`` 2, ``regmap`` 1, ``epoch_mid`` 5, ``disable_only_route`` 3, ``epoch_present`` 4
   * - ``rvr_reconf_chk.c_role_commit``
     - The reconfiguration controller commits a role change (``rcf_role_wr_valid_q``)
     - ``test-reconf`` 4
     - not valid (control plane and controller blocks)
   * - ``rvr_reconf_chk.c_abort``
     - The reconfiguration controller raises its abort interrupt
     - ``test-reconf`` 6
     - not valid (control plane and controller blocks)
   * - ``rvr_reconf_chk.c_swap``
     - A remap swaps a port's map entry and starts a fence at the output
     - ``test-reconf`` 6
     - not valid (control plane and controller blocks)
   * - ``rvr_ctrl_cnt_chk.c_full_pre``
     - The pre-counter of the flits sent by the first port of a counter bank holds more than 64 before it is drained
     - ``test-ctrl-r4`` 2,906
     - not valid (control plane and controller blocks)
   * - ``rvr_ctrl_cnt_chk.c_clear_and_read``
     - A software read of a counter bank in the cycle in which a port's counters are cleared
     - none
     - not valid (control plane and controller blocks)
   * - ``rvr_rf_1r1w_chk.c_same_word``
     - A register file reads the word that it writes in the same cycle
     - flop build 1,927, ASAP7 build 2,039
     - not bound
   * - ``rvr_rf_1r1w_chk.c_write_then_read``
     - A register file reads the word that it wrote in the cycle before
     - flop build 1,944, ASAP7 build 1,988
     - not bound
   * - ``rvr_sram_sp_chk.c_write``
     - An SRAM wrapper is written
     - ``tb_route`` 11,471, ``tb_adapt`` 6,154, flop build 37,684, ASAP7 build 37,456
     - not bound
   * - ``rvr_sram_sp_chk.c_read_after_write``
     - An SRAM wrapper is read in the cycle after a write
     - ``tb_route`` 138, ``tb_adapt`` 1, flop build 14,018, ASAP7 build 14,055
     - not bound
   * - ``rvr_sram_sp_chk.c_read_burst``
     - An SRAM wrapper is read in two cycles in a row
     - ``tb_route`` 27,623, ``tb_adapt`` 8,067, flop build 13,932, ASAP7 build 14,097
     - not bound

The points of the bank check, and those whose meaning it changed, were
counted in the two-core CI run of commit 8a1de24 as a sum over every run of
``make test`` that binds their checker, not by run. The segment checker is
bound in ``make test-inport`` and in every top-level build, the ordering
unit's bound checker in ``make test-inport`` alone, and the route checker in
``make test-route`` alone.

.. list-table:: Cover points of the class 0 bank check, hits in the CI run of commit 8a1de24
   :header-rows: 1
   :widths: 30 54 16

   * - cover point
     - event
     - hits
   * - ``rvr_inport_segment_chk.c_step_bank``
     - A bank-bound class 0 decision takes a new segment because its segment is bound to the other bank, and for no other reason
     - 1,723
   * - ``rvr_inport_segment_chk.c_free_kept``
     - A bank-free class 0 decision routed with the other bank than its segment is bound to keeps the segment
     - 779
   * - ``rvr_inport_segment_chk.c_free_unbound``
     - A bank-free class 0 decision keeps a segment that no bank-bound decision has bound yet
     - 11,773
   * - ``rvr_inport_segment_chk.c_bind``
     - A bank-bound class 0 decision binds an unbound segment to its bank without a step
     - 28
   * - ``rvr_inport_segment_chk.c_step_unbound``
     - A bank-free class 0 decision takes a new segment for a version, half-turn, bank state or OWN_ID change, and the new segment starts unbound
     - 152
   * - ``rvr_inport_segment_chk.c_step_bound``
     - A bank-bound class 0 decision takes a new segment for a version, half-turn, bank state or OWN_ID change, and the new segment is bound to its bank
     - 581
   * - ``rvr_fv_inport_order_chk.c_fv_order_bank``
     - A bank-bound class 0 decision takes a new tag because its segment is bound to the other bank, alone
     - 18
   * - ``rvr_fv_inport_order_chk.c_fv_order_pair_across``
     - Two forwarded class 0 decisions of one VC and destination with one tag, routed with different banks
     - 79
   * - ``rvr_route_chk.c_same_unchosen``
     - A class 0 decision is bank-free while the entries of the two banks differ in a candidate that neither choice takes
     - 1,351
   * - ``rvr_route_chk.c_same_group``
     - A class 0 decision from a group table entry is bank-free, with a candidate found in both banks
     - 3,598
   * - ``rvr_route_chk.c_same_router``
     - A class 0 decision from a router table entry is bank-free, with a candidate found in both banks
     - 966
   * - ``rvr_route_chk.c_same_terminal``
     - A class 0 decision from a terminal table entry is bank-free, with a candidate found in both banks
     - 128
   * - ``rvr_route_chk.c_same_none_found``
     - A checked class 0 decision is dropped and bank-free because neither bank has a legal candidate
     - 6,104
   * - ``rvr_route_chk.c_differ_port``
     - A checked class 0 decision is bank-bound because the two banks choose different ports
     - 2,221
   * - ``rvr_route_chk.c_same_one_found``
     - A checked class 0 decision is forwarded and bank-free because the other bank has no legal candidate
     - 1,199
   * - ``rvr_route_chk.c_same_drop``
     - A dropped class 0 decision without the bank check is bank-free
     - 2,494
   * - ``rvr_route_chk.c_other_open``
     - A forwarded class 0 decision from a local or global input is bank-bound because the other bank is open
     - 1,077
   * - ``rvr_route_chk.c_terminal_input``
     - A forwarded class 0 decision from a terminal input is bank-bound although the two banks do not choose different ports
     - 1,207

``rvr_ctrl_cnt_chk.c_clear_and_read`` is not hit by any unit run, because the
control plane test never issues a counter read in the cycle in which a
``STATS_CTRL`` clear takes effect. The interface leaves the outcome of that
meeting free (Requests that meet). The point is listed in
``dv/coverage/known_missed.tsv``, so the report shows it as a known miss and
does not fail. The hold of the read register, ``rvr_inport_chk.c_rd_hold``, is
reached only by ``forced``, in six cycles over its two seeds.

CI run time
-----------

``make ci`` runs ``test``, ``coverage``, ``formal``, ``lint``, ``elab`` and
``mutants-ci`` in one make with one job per core (``nproc``), so that the long
builds overlap. ``coverage`` adds no build and no run, because the builds of
``test`` are instrumented and it reads the data files of their runs (see
Coverage). Every row of the mutant table that runs, a test or an equivalence
proof, is a job of a make that ``mutants-ci`` starts with the job slots of
``make ci`` (``make mutant-M002`` runs one row), so the rows share the job count
with the other targets. Each
Verilator build compiles its C++ with ``VL_JOBS`` processes, 1 on a machine of
one or two cores, where make already runs a job per core, and 2 above that.
The RADIX 4 and 16 top-level builds take one job (``TOP_JOBS``). With more, a
CI run failed to link the RADIX 4 model: Verilator 5.052 let the top-level
model's make build the output port's block library while the hierarchy's own
make was still archiving it, and the two ``ar`` runs left a malformed archive.
One job was not enough. The makes that Verilator starts inherit the job server
of ``make -j``, and an eight-core run of ``.ci/run`` on commit c4b1c62 failed
the same way on the departure network's library (its link missed the block's
functions, and an ``ar`` temporary file was left beside the library). These
builds now start Verilator without ``MAKEFLAGS`` (``TOP_SERIAL_<build>`` in
``dv/top/top.mk``), so its makes run one step at a time. The RADIX 64 build,
outside CI, keeps ``TOP_JOBS_r64`` and has met the same fault twice. The
first time a rerun after deleting the broken library cleared it, and on
commit 82f1578 the departure network's library was still being written when
the top level linked, and the next make built the whole model again (15.9
minutes) and linked it. The longest RADIX 4 top-level runs come first in ``test-top``,
so that they start as soon as the build is done.

The RADIX 4 and 16 top-level models are built hierarchically with the blocks
of ``dv/top/rvr_hier.vlt``, as the RADIX 64 one is. The instrumented flat
RADIX 16 build was 227 MB of C++, compiled as two translation units of about
100 MB at 1.9 GB per compiler, and its Verilator process held up to 6.5 GB.
One flat build on the shared machine was stopped by the kernel for memory.
The hierarchical build has about 90 MB of C++ (47 MB in the six blocks, 44 MB
in the top level, almost all of it testbench), and its largest process held
1.1 GB. At RADIX 4 the blocks hold 23 MB and the top level 24 MB. Coverage
works through the blocks: Verilator writes the points of a block's instances
as it does for a flat model, with the instances joined in the hierarchy name.

Because the blocks hold all of the router and the top-level model holds the
testbench, the two are compiled at different levels: the blocks at ``-O1``
and the top-level model at ``-O0``. Verilator 5.052 passes one ``OPT_FAST`` to
every make of a hierarchical build, so ``dv/top/top.mk`` passes it
unexpanded, as a make conditional on ``VM_PREFIX``, which each block's make
sets on its own command line (``TOP_SPLIT_OPT``). The top-level model's largest file, the
testbench's initial process (a 4.5 MB coroutine that Verilator does not
split), took 188 s of processor time at ``-O1`` and 66 s at ``-O0``.

The C++ compile goes through ccache, whose store is ``build/ccache``, so CI
needs nothing outside the clone. ``.ci/run`` installs ccache from apt. The
Verilator runtime is then compiled once per run. The model's initialisation
code is compiled at ``-O0`` (``VL_OPT``). It goes to Verilator's make as
``OPT_SLOW``, because the generated g++ line puts Verilator's own ``-O`` flags
ahead of the ``-CFLAGS`` ones. The unit testbenches keep Verilator's default
``-Os``, except the input port's (see What CI runs). ``-O1`` made the RADIX 16 output port build no cheaper (91 s against
87 s of processor time), and ``-O0`` made the instrumented RADIX 4 output port
test dearer, because its runs slowed more than its build gained (194 s against
112 s for the build and its runs). On ``test-reconf``, whose run is short,
``-O0`` took 75 s against 89 s, which is too little to give the unit tests two
levels.

A mutant copy is built without coverage, with all of its C++ at ``-O0`` and
with ``--output-groups 0`` (``COVERAGE=0 MUTANT_COPY=1``), and runs the one
short test that kills it (see ``doc/mutants.rst``). The rows tried one test
at a time (M002, M004, M015, M017 and M022 to M024) were killed within 4 s of
processor time of simulation at ``-O0``, so a row costs its build. The first row of each unit compiles the whole model, and the other rows
of that unit start after it, so that ccache gives them every file that their
changed line leaves alone. On this tree's input port, ``--output-split-cfuncs
5000`` leaves the largest file as it is (19.6 MB): it holds the testbench's
test process, one coroutine of 276,000 lines that Verilator does not split.
A mutant leaves that file unchanged, so ccache serves it to every row after the
first, and the option is not used.

The unit tests that build several configurations have one target per
configuration (``test-outport-r4``, ``test-outport-r16``, ``test-route-r16``,
``test-route-r64``, ``test-ctrl-r4``, ``test-ctrl-r64``), so the
configurations run side by side and a mutant row builds only the one that
catches it (see ``doc/mutants.rst``).

What CI runs
~~~~~~~~~~~~

CI keeps every kind of check: lint and elaboration of every shipped build,
every unit testbench, every top-level test, coverage over those runs, the
short proofs and the whole mutant table: the test of every row marked ``ci``,
the proof of every row proved equivalent, and a summary that counts every row,
waived and removed ones included (``doc/mutants.rst``). To fit a two-core machine, each
top-level test runs in one configuration and the checks whose build alone
costs five minutes or more of one core run only outside CI, each with a make
target of its own and its last result in the table below.

Every top-level test of ``TOP_TESTS`` runs once at RADIX 4, where a run takes
a few seconds, and so does the throughput figure over its 20,000-cycle window
(``top-run-r4-throughput``, 96.32% on commit 9f950f0, 37 s of processor
time). ``adaptive`` and ``reconfig`` run at RADIX 4 at the lengths of their
targets. The RADIX 16 set, ``TOP_R16_TESTS`` (the figure runs, ``random``,
``backpressure``, ``single_flow``, ``valiant_off``, ``contain``, ``linkdrop``
``role_change_load``, ``hint_values``, the five role tests, ``remap_walk``,
``bank_epoch_order``, ``epoch_mix`` and the three tests of
``rvr_tb_tests_order.svh``), runs outside CI with ``make test-top-r16``. In the profile
below, made when it had ten tests, its build took 842 s of processor time and
its ten runs 918 s,
while the whole RADIX 4 set of 49 runs took 462 s. No run was shortened.

The unit tests keep one configuration in CI where a second one costs more
than its share: the tiles run at RADIX 4 and in parts (``test-switch``), and
at RADIX 16 with ``make test-switch-r16`` (a 14-minute build and a 3-minute
run of processor time). The control plane runs at RADIX 4 in CI and at RADIX
64 with ``make test-ctrl-r64`` (about 5 minutes). CI still lints and
elaborates both units at RADIX 64, and the route lookup and adaptive
selection keep their RADIX 64 unit tests in CI.

``make formal`` runs ``formal-column-age``, the proofs and covers of the
column arbiter age classes, in 62 s of one core on this tree. The row lane
gate of the input lists (``formal-inport_lane-prove`` and ``-cover``) adds
about 2 minutes of one core and 0.17 GB, so it runs in CI. The class 0 tag
proof of the ordering unit (``formal-inport_order-prove`` and ``-cover``) adds
about 25 s and runs in CI too, and its whole-turn cover runs outside it.

The input port testbench is compiled at ``-O0``. Its test process becomes one
coroutine of about 300,000 lines of C++, which g++ compiled in 761 s of
processor time at ``-Os`` and in 57 s at ``-O0``, and its 23 runs take about
three seconds in all.

Coverage over the runs that CI keeps was checked on the profile run below by
leaving the RADIX 16 data files out of the report: 100.0% of lines and 98.5% of
branches, and the same cover points hit as with them. The report counts the
branch points found in the data files, and without the RADIX 16 builds about
4,000 remain of about 8,000, because the generate branches and per-instance
points of the larger configuration are no longer in any file.

To add a top-level test to CI, add its name to ``TOP_TESTS`` (or
``TOP_CTRL_TESTS``) in ``dv/top/top.mk``. It then runs at RADIX 4 in
``make test-top``, and ``make coverage`` reads its data file. Add it to
``TOP_R16_TESTS`` as well if its outcome depends on the number of ports or
tiles, so that ``make test-top-r16`` runs it. A name in that list that is not
in ``TOP_TESTS`` stops make, and ``TOP_R16_ONLY`` must stay empty, because CI
runs no RADIX 16 top-level test. A known failure also goes in ``TOP_XFAIL``.

The RADIX 64 unit testbenches (``test-ctrl-r64``, ``test-route-r64``) are
not instrumented, so they compile every file at ``-O0`` (``UNIT_R64_OPT`` in
the ``Makefile``). On the route lookup pair this took the build from 216 s to
137 s of processor time, and the two runs from 0.5 s to 2.8 s.

The mutant rows M008, M045 and M046 name one input port test
(``mt-inport-random.1``, ``mt-inport-smoke.1``) and M047 and M048 one seed of
the RADIX 4 tiles (``mt-switch-r4.1``) instead of the whole unit test. Each was
run against that test as a mutant copy and killed by it (M008 by the
testbench's error limit, the others by an assertion of the unit checker).

.. list-table:: Checks outside CI
   :header-rows: 1
   :widths: 24 36 16 24

   * - target
     - check and reason
     - time
     - last result
   * - ``make formal-long``
     - row-pool head bound of the tile allocator at TILE_DIM 2 (task ``bound`` of ``fv_tile_alloc_bound.sby``, abc pdr). It is the longest proof by far, and the lane-turn properties and covers of the same wrapper stay in CI (``formal-tile``). ``make formal-switch`` runs both
     - 21 to 38 minutes of one core
     - proved by abc pdr in 29 minutes of wall clock (1,745 s) on commit e375294, whose allocator RTL and harness are this tree's (the row allocator in its layout parts), beside other jobs. It took 38 minutes on the RTL before the split and 41 on the tile's third attempt
   * - ``make formal-inport_order-cover_turn``
     - the cover of a class 0 decision whose route version has gone a whole turn and reads equal again. It needs 259 steps, and ``formal-inport_order-prove`` and ``-cover`` stay in CI
     - 7 to 10 minutes of one core
     - reached in step 259 on this tree's ordering unit and harness (commit c16ec79), in 7 minutes 10 s of wall clock beside other jobs
   * - ``make test-top-r16``
     - the RADIX 16 top-level set (``TOP_R16_TESTS`` and the throughput figure). Every one of these tests runs at RADIX 4 in CI
     - build about 14 minutes and runs about 15 minutes of processor time
     - pass on commit abfc5e1 (this tree's RTL): 26 runs and ``make latency`` (12 cycles, 240 packets), throughput 94.25%, UGAL 100.9% with minimal adaptive 50.0%, reconfiguration stall 1 cycle with 13,480 packets and 3 counted as ``DROP_DISABLED``, the class 0 epoch tests as in Results
   * - ``make -j2 sweep-top``
     - seed sweep of the stressing top-level tests at RADIX 4 (Checker seed sweep)
     - about 7.5 s of processor time per run, 11 s for ``reconfig``
     - see Checker seed sweep
   * - ``make test-switch-r16``
     - the tiles at RADIX 16, one seed. CI runs the parts and three seeds at RADIX 4
     - build about 14 minutes and run about 3 minutes of processor time
     - pass on commit 82f1578, whose tile RTL is this tree's (seed 1, longest row-pool head wait 32 cycles against the bound of 576, ``stream`` and ``column_stream`` at 1.000)
   * - ``make test-ctrl-r64``
     - the control plane at RADIX 64. CI runs it at RADIX 4 and lints and elaborates it at RADIX 64
     - about 5 minutes of processor time
     - pass on commit 82f1578, whose control plane RTL is this tree's (49,029 checks)
   * - ``make test-depart-r64``
     - departure network at RADIX 64, whose build took about nine minutes. CI simulates it at RADIX 16 and lints and elaborates it at RADIX 64
     - build about 9 minutes
     - pass on commit 82f1578, whose departure network RTL is this tree's
   * - ``make top-r64`` and the RADIX 64 figures
     - the RADIX 64 top level, whose build took 34.4 minutes of processor time on commit 82f1578 and 28.0 minutes of wall time at 4.2 GB on commit 73ba00b beside other jobs (see RADIX 64 testbench build)
     - about 35 minutes of processor time for the build
     - see Results
   * - ``make lint-r64-full``
     - Verilator lint of the whole RADIX 64 build. CI lints its top level with slang and each unit with Verilator
     - 28 minutes of wall time at 20.4 GB
     - no warning on commit 668a366, before the bank check, not run on this tree, with a largest process of 20.4 GB

The pieces below were measured alone with ``/usr/bin/time -v`` on a shared
machine that was heavily loaded, so only processor time (user plus system) is
given. Peak memory is that of the largest single process. "Before" is the
tree before these changes with a cold build directory, and "after" is this
tree.

.. list-table:: Processor time of the CI pieces
   :header-rows: 1
   :widths: 34 30 12 12 12

   * - piece
     - make target
     - before (s)
     - after (s)
     - peak (MB)
   * - input port unit test, build and 16 runs
     - ``test-inport``
     - 292
     - not measured
     - 1,136
   * - output port unit test, RADIX 4 and 16, 30 runs
     - ``test-outport``
     - 190
     - not measured
     - 447
   * - output port testbench build, RADIX 16
     - ``build/outport/r16/Vtb_outport``
     - 99
     - 87
     - 447
   * - output port runs, RADIX 16, 15 runs
     - ``test-outport-r16`` after its build
     - 11
     - 10
     - 5
   * - switch unit tests without the RADIX 64 departure network
     - ``test-switch``
     - 338
     - not measured
     - 520
   * - RADIX 64 departure network build and run
     - ``test-depart-r64`` (was part of ``test-switch``)
     - not measured, its build took about nine minutes of the last CI run
     - outside CI
     -
   * - one mutant row of the input port
     - ``mutant-M002``
     - 292 (a cold build and the runs, as ``test-inport``)
     - 45
     - 322
   * - one mutant row of the reconfiguration controller
     - ``mutant-M031``
     - 46 (the build alone)
     - 4
     - 129
   * - one mutant row of the route lookup, RADIX 16 configuration
     - ``mutant-M036``
     - not measured (four cold builds)
     - 20
     - 178
   * - link model self-test
     - ``test-top-loop``
     - not measured
     - not measured
     -
   * - Murphi credit model (outside CI)
     - ``model-credit``
     - 22
     - 22
     - 98

Most of the input port build is one generated C++ file of 14 MB, which holds
the whole evaluation function, while every other unit model is split into
files of at most 2 MB. A mutant whose line lands in that file therefore
recompiles most of the build even with ccache. Splitting the function with
Verilator's ``--output-split-cfuncs`` has not been tried yet.

The top-level builds, ``test-route``, ``test-ctrl``, ``test-reconf``,
``test-wrappers``, ``lint``, ``elab`` and ``formal`` could not be measured
alone here: the machine's build slots were taken by other work for the whole
period. On an earlier tree of this branch ``lint-r4`` took 16 s of processor
time, ``lint-r16`` 94 s, ``lint-r64`` 16 s and ``elab-r4`` 25 s.

The pieces that coverage and the mutant changes touch were measured again
on this tree, alone under ``/usr/bin/time``, on the same shared machine while
it ran three to four times more work than it has cores. Processor time is
user plus system. Builds marked "no ccache" ran before ccache was installed
on the machine or with ``CCACHE_DISABLE=1``.

.. list-table:: Processor time of the pieces changed on this tree
   :header-rows: 1
   :widths: 44 30 26

   * - piece
     - make target
     - processor time (s)
   * - output port testbench build, RADIX 16, without and with coverage, no ccache
     - ``build/outport/r16/Vtb_outport`` with ``COVERAGE=0`` and ``1``
     - 127 and 147 (+16%)
   * - one output port run, RADIX 16, ``random`` seed 1, without and with coverage
     - the binaries above
     - 0.75 and 0.91 (+21%)
   * - the instrumented unit tests, builds and runs, no ccache
     - ``test-inport test-outport test-switch test-route-r16 test-wrappers``
     - 2,174 (58 minutes elapsed at ``-j3``)
   * - control plane unit test at RADIX 4, instrumented, build and run
     - ``test-ctrl-r4``
     - 166
   * - one input port mutant row, later rows of the unit, ``-O0``, one test
     - ``mutant-M002``, ``mutant-M004``
     - 24 and 31 (was 45 for a row on the whole ``test-inport``)
   * - one input port mutant copy built whole at ``-O0``, no ccache
     - ``mt-inport-smoke.1-build`` on the copy of M002
     - 104
   * - RADIX 16 top-level testbench build, instrumented, ``TOP_JOBS=2``, no ccache
     - ``build/top/r16/Vrvr_tb_top``
     - 2,761 (46 minutes, 108 minutes elapsed, 3.7 GB in its largest process)
   * - long RADIX 16 top-level runs, instrumented
     - ``top-run-r16-throughput``, ``top-run-r16-random``
     - 134 and 39 (simulation alone, from the run logs)
   * - RADIX 16 top-level build and one long run without coverage
     - ``COVERAGE=0``
     - not measured, no medium job slot was free in time

The cost of instrumentation on the RADIX 16 top-level build and on one of its
long runs is therefore not known, because the same build without coverage
was not made. On the output port it is about a sixth of the build and a fifth
of a run. The instrumented RADIX 16 top-level build alone took 46 minutes of
processor time, a third of the 135.8 minutes of the whole last CI run. With coverage, the whole run on six cores took 41.6 minutes and 220.6 minutes
of processor time (table below).

Processor time by group
~~~~~~~~~~~~~~~~~~~~~~~

The set above was chosen from a profile of ``make ci`` on commit a12f702,
the tree before it, in which every recipe ran under ``/usr/bin/time``. That
machine had no ccache installed (``.ci/run`` installs it, ``make ci`` alone
does not), so every mutant copy compiled its whole model, and it shared the
eight cores with a synthesis, a layout and other builds at a load of 14 to
21, which inflates processor time as well. The figures are therefore only a
ranking.

.. list-table:: Processor time of ``make ci`` on commit a12f702, by group
   :header-rows: 1
   :widths: 44 14 42

   * - group
     - minutes
     - largest pieces
   * - unit test builds and runs
     - 60
     - input port build 15.4 (one C++ file of 761 s), RADIX 16 tiles build 14.9 and run 3.1, control plane at RADIX 64 build 1.8 and run 3.2, output port builds 6.2
   * - mutant rows, without ccache
     - 60
     - the first row of each unit compiles its whole model
   * - top-level builds
     - 25
     - RADIX 4 10.6, RADIX 16 14.0
   * - top-level runs
     - 23
     - ten RADIX 16 runs 15.3 (``adaptive`` 4.9, ``throughput`` 3.3), 49 RADIX 4 runs 7.7
   * - elaboration, formal proofs, lint
     - 21
     - 8.1, 7.1 and 6.0
   * - total
     - 189
     -

The RADIX 16 top-level set, the RADIX 16 tiles, the RADIX 64 control plane
and the input port's ``-Os`` compile came to about 50 of these minutes, and
CI drops them as What CI runs describes.

.. list-table:: ``bash .ci/run`` on a clean clone with an empty HOME, this tree
   :header-rows: 1
   :widths: 24 16 16 44

   * - cores
     - target
     - measured
     - run
   * - 2 (``taskset -c 0,1``)
     - under 60 minutes
     - 51.4 minutes (3,085 s), met
     - commit 8a1de24 (this tree's RTL and tests), with a layout, the gate-level basic test and the radix-64 testbench held to the other six cores (``taskset -c 2-7``) and sharing the memory; processor time not measured
   * - 8
     - under 25 minutes
     - 15.4 minutes (925 s), met
     - commit ab72d2f (this tree's RTL and tests; later commits change documents only), alone on the machine but for the last radix-64 run in its first minutes, 114 minutes of processor time and a largest process of 8.3 GB

The tree since commit 12896ed changes only the flow scripts under ``syn/`` and
the documents, which CI does not read, so the figures above stand for its CI.
Its own eight-core run (commit d77ebd4) passed in 32.8 minutes (1,967 s),
beside the control plane glue's detailed routing with four threads and up
to 11 GB, with the same results as below. The two-core run was not repeated
on it.

Both runs pass 85 top-level runs at RADIX 4 and the link model self-test,
with ``TOP_XFAIL`` empty, and every row of the mutant table (57 killed, 8
proved equivalent, 1 waived, 6 removed), and ``make coverage`` passes with
100.0% of lines (3,042) and 99.7% of branch arms (1,027 of 1,030) over 176
data files. The two-core run grew from 39.7 minutes and the eight-core run
from 13.7 minutes on commit 9452cbf, both alone on the machine, with the
bank check's 15 mutant rows (about 22 minutes of processor time), its three
top-level tests and its longer proof. The two-core run is within 9 minutes
of its limit. The RADIX 4 reconfiguration stall stays at 12 cycles (limit
256). The two-core run
grew from 32.7 minutes on commit e1f93b5 and the eight-core run from 10.8
minutes on commit af49619 with the six class 0 order tests (``epoch_mix``
about a minute and ``epoch_rate`` about 40 s of them), the input port's
``c0_bank_step`` case, the four mutant rows of the ordering unit and the
ordering unit's proof. An eight-core run of commit fa25661 failed in
``coverage``, because six cover points of the ordering unit's checker were
in the data and not in the test plan's list, and commit 9452cbf lists them.

The two-core run of commit e1f93b5 took 32.7 minutes, against 29.3 minutes on commit
3352b99 before the ten interface and event tests, the row lane proof, the
input port's ``vc_mix`` case and the coverage data written before the final
blocks. The run of commit 76dc019 took
56.3 minutes with the radix-64 build and runs, the gate-level reset check
and three layouts pinned to the six other cores, and 110 minutes of
processor time, so most of that figure was the load on the shared memory
and caches. The margin to 60 minutes is therefore wide on a quiet machine
and thin on a loaded one. On commit 37e1048 the two-core run grew from 27.3 minutes on commit 59e1f49 to 34.4 minutes,
with six more top-level tests (the five role tests and ``hint_values``),
``formal-column-age`` (about a minute), the pool proofs of the registered pop
and the format check. Earlier figures: commit 59e1f49 took 27.3 minutes on two
cores (54.1 minutes of processor time, other processes pinned elsewhere) and
16.4 on eight under memory pressure from a stopped layout.

The 70bf11a runs
took 27.4 minutes on two cores (54.4 minutes of processor time) and 9.8 on
eight, and a two-core run on commit 22d4f48, before the testbench builds ran
Verilator's makes without the job server, 32.4 minutes (64.3 minutes of
processor time).

Earlier figures: commit 83bbbc3 took 39.2 minutes on two cores (77.3 minutes
of processor time) and commit 0f42be0 11.3 minutes on eight, both on the same
RTL and testbench, before the timing work on the input port, the tile and
the output port and the settled role status and peer grace.

.. list-table:: ``bash .ci/run`` on earlier trees
   :header-rows: 1
   :widths: 24 16 16 44

   * - cores
     - target
     - measured
     - run
   * - 6 (``taskset -c 2-7``)
     - under 25 minutes on 8
     - 41.6 minutes (2,495 s), missed
     - commit 9a4bf49, beside the two-core run below. 220.6 minutes of processor time, largest process 6.5 GB
   * - 2 (``taskset -c 0,1``)
     - under 60 minutes
     - not finished after 63 minutes, missed
     - commit 9a4bf49, started with the run above
   * - 6 (``taskset -c 2-7``)
     - under 25 minutes on 8
     - 40.6 minutes (2,438 s), missed
     - commit 4198b85, beside the two-core run below and radix-64 runs and a synthesis. 167.7 minutes of processor time, largest process 6.7 GB. The quiesce proofs failed on their harness and coverage on its exclusion list, both fixed in commits 0ae71fb and 20d7145
   * - 2 (``taskset -c 0,1``)
     - under 60 minutes
     - not finished, missed
     - commit 4198b85, started with the run above. The machine was shut down about 60 minutes into the run, when 8 top-level runs and 19 mutant rows had finished

Checker seed sweep
------------------

One seed shows a credit leak, a hang or an order break only if its timing
happens to reach it, so the top-level tests are also run on many seeds with
every checker bound and the scoreboard on. ``make sweep-top`` runs each test
of ``SWEEP_TESTS`` once on each seed of ``SWEEP_SEEDS`` on a RADIX 4 build
without coverage (``build/top/sweep``), two at a time with ``-j2``:

::

  make -j2 sweep-top
  make -j2 sweep-top SWEEP_TESTS="c0_session session_flap fence_wrap" SWEEP_SEEDS="$(seq 2 11)"
  make TOP_SEED=38 top-run-sweep-reconfig

The defaults are the six tests whose traffic is drawn from the seed
(``random``, ``backpressure``, ``linkdrop``, ``reconfig``,
``role_change_load`` and ``drop_disabled``) on seeds 2 to 101. Many directed
tests (``c0_session``, ``session_flap``, ``fence_wrap``, ``epoch_mid``,
``linkdrop_half`` and ``order_disable`` among them) run the same stimulus and
the same number of cycles on every seed, so for them the seed varies only the
random initial state. A run passes when it prints ``PASS``, exits with status
0 and its log holds no assertion message or error. The sweep fails when any
run fails and prints the first error line of each failed run. A run is made
again only when the binary is newer than its verdict file. ``make
sweep-keep`` repeats the seeds that once failed (``SWEEP_KEEP_RECONFIG`` and
``SWEEP_KEEP_LINKDROP`` in ``dv/top/top.mk``).

.. list-table:: Seed sweeps
   :header-rows: 1
   :widths: 30 14 56

   * - tests
     - seeds
     - result
   * - ``random``, ``backpressure``, ``linkdrop``, ``reconfig``, ``role_change_load``, ``drop_disabled``, RADIX 4, commit 668a366, before the bank check
     - 2 to 101
     - all 600 pass, and no checker assertion fires (``make -j2 sweep-top``, 60.0 minutes of wall time with the build beside syntheses and other runs, 1.7 GB). ``make sweep-keep`` passes its 8 seeds
   * - ``epoch_mix``, ``bank_reuse``, ``bank_reuse_early``, ``vc_class_mix``, ``column_held``, ``reset_link_up``, ``misroute_dest``, ``version_wrap``, ``version_wrap4``, ``linkdrop_window``, ``c0_session``, ``session_flap``, the same build
     - 2 to 11
     - all 120 pass, no assertion fires (18.4 minutes of wall time at two jobs, 36.5 minutes of processor time)
   * - ``random``, ``backpressure``, ``linkdrop``, ``reconfig``, ``role_change_load``, ``drop_disabled``, RADIX 4, commit 82f1578 (RTL of commit e2fad78)
     - 2 to 101
     - all 600 pass, and no checker assertion fires (``make -j2 sweep-top``, 53.5 minutes of wall time with the build beside other jobs). ``make sweep-keep`` passes its 8 seeds
   * - ``vc_class_mix``, ``column_held``, ``reset_link_up``, ``misroute_dest``, ``version_wrap``, ``version_wrap4``, ``linkdrop_window``, ``c0_session``, ``session_flap``, the same build
     - 2 to 11
     - all 90 pass, no assertion fires
   * - ``linkdrop``, RADIX 4, RTL of commit d87da08, ``a_out_link_down`` and ``a_crd_link_down`` at the interface's bound and the declared credit hold
     - 2 to 41
     - all 40 pass, no assertion fires (``make -j2 sweep-top SWEEP_TESTS=linkdrop``, 4.0 minutes of wall time). Over the 160 link falls, 62 flits left in the first cycle after a fall and none in the second. ``make sweep-keep`` passes its 8 seeds on the same build
   * - ``linkdrop_half``, ``crd_linkdown``, ``linkdown_pick``, ``linkdrop_window``, ``session_flap``, ``c0_session``, ``epoch_present``, ``crd_round``, ``remap_buffered``, ``peer_walk``, ``peer_check``, ``peer_reset``, ``map_write_link_down``, ``hint_values``, ``version_wrap``, ``version_wrap4``, the same build
     - 2 to 6
     - all 80 pass, no assertion fires (10.1 minutes of wall time at two jobs). These are the directed tests that drop a link or hold credits. On the final build ``linkdown_pick``, ``linkdrop_half`` and ``crd_linkdown`` were run again on these seeds: 165 falls, 75 flits in the first cycle after a fall and none in the second
   * - ``random``, ``backpressure``, ``linkdrop``, ``reconfig``, ``role_change_load``, ``drop_disabled``, RADIX 4, RTL of commit a1ebada, testbench with the link model's loss window
     - 22 to 211
     - all 1,140 pass, and no checker assertion fires. In 28 ``linkdrop`` runs one packet of 1 to 3 flits left whole with its tail in the first cycle after a fall and was lost on the wire. No run sent a flit in the second cycle after a fall. ``make -j2 sweep-top SWEEP_SEEDS="$(seq 22 211)"`` took 66.7 minutes of wall time with the build, at two jobs beside other jobs, and 87.5 minutes of processor time. ``make sweep-keep`` passes too
   * - the same tests, RADIX 4, RTL of commit a1ebada, testbench before the loss window
     - 22 to 211
     - 1,134 of 1,140 pass, and no checker assertion fires. ``linkdrop`` failed on seeds 82, 99, 131, 141, 174 and 183, each one packet short on the drop count, because the link model expected a counted drop for a one-flit packet that the router sent whole in the cycle after a fall (design review T1). Seeds 82 and 99 failed the same way on the RTL before the list manager's split
   * - the same tests, RADIX 4, RTL before the split of the list manager
     - 2 to 21
     - all 120 pass, no assertion fires (``make -j2 sweep-top SWEEP_SEEDS="2 ... 21"``, 8.7 minutes of wall time beside other jobs)
   * - ``random``, ``backpressure``, ``linkdrop``, ``role_change_load``, ``drop_disabled``, RADIX 4, RTL of commit 772ece0
     - 2 to 60 (``random``, ``backpressure`` and ``linkdrop`` to 61)
     - all 298 pass, no assertion fires. ``role_change_load``: longest input stall 154 cycles over all seeds (limit 256). These runs were made on the testbench before the remap change described below, which none of these tests reaches
   * - ``reconfig``, RADIX 4, RTL of commit 772ece0, testbench before the remap change
     - 2 to 60
     - 57 of 59 pass. Seeds 38 and 50 fail on the scoreboard's choice check, a fault of the reference model (see below)
   * - ``reconfig``, RADIX 4, RTL of commit 772ece0
     - 2 to 101
     - all 100 pass (seeds 38 and 50 through ``make sweep-keep``). Longest input stall 1 cycle on 97 seeds and 3, 4 and 5 cycles on the other three (limit 256), 3 remaps done and none aborted on every seed, and 348,113 packets in all, of which 260 were not delivered and every one was counted as ``DROP_DISABLED``, with no other discard
   * - every test of ``TOP_TESTS`` and ``throughput``, RADIX 4, RTL of commit 772ece0
     - 1
     - all 50 pass
   * - ``c0_session``, ``session_flap``, ``fence_wrap``, RADIX 4, RTL of commit 772ece0
     - 2 to 11
     - all 30 pass
   * - ``errors``, ``reset``, ``contain``, ``remap_buffered``, ``remap_drain``, ``remap_chain``, ``linkdown_pick``, ``crd_linkdown``, RADIX 4, RTL of commit 772ece0
     - 2 to 6
     - all 40 pass
   * - ``random``, RADIX 4
     - 1 to 600
     - all pass, no assertion fires. 800 packets and about 5,840 cycles per seed, 2.5 s of processor time each, on the RTL of commit 4d4f70c (before the output allocator, row reserve and order changes of this tree), run by hand before ``sweep-top`` existed
   * - ``random``, RADIX 16
     - 2 to 51
     - all pass, no assertion fires, about 15 s each, three at a time, on an earlier tree, before the input port's list advance was split per list (the hierarchical RADIX 16 build without coverage), run by hand

No run of the sweep lost a credit, hung or broke class 0 order. The credit
assertions of ``rvr_router_chk`` (``a_credits_back`` and
``a_out_credits_back`` among them), the cycle limit, the 6,000-cycle watchdog
and the scoreboard's order and once-only checks passed in every run, the two
failed ones included, and ``a_rsv_bound`` did not fire.

``reconfig`` seeds 38 and 50 failed with the same message, for seed 38
``ERROR @3027: packet 1053 from port 1 left on port 2 VC 4 ... port 2 is
legal but mode 2 takes one of ports 0000000000000002``. Both candidates of the
class 1 packet (UGAL mode, not a source decision) cost 0 in the model, so the
tie rule of the Adaptive selection section gives port 1. A debug print of the
model's window, in a scratch copy of the testbench, showed why. Step 7 of the script moves class 1 level 0 of port
1 from VC 3 to VC 6, and the model changes its map only when the upper tester
reads ``DONE`` from ``RCF_STATUS``, which it polls every 8 cycles. The router
swaps the map earlier (VC remap under traffic), and the Cost section counts
the reserved credits of the VCs that the map gives to the class. The window
of this decision straddled the swap, so the model took the old VCs and its
sum of returned credits across the change came out at -22, which hid every
level above 0. VC 6 carries class 2 level 0 on that port as well, so with the
new map port 1 can be at level 1 and port 2 a legal choice. The swap cycle is
not visible at the pins, so the upper tester now counts a remap as a change
for the 32-cycle relaxation of the scoreboard, from the command through every
poll to the update of its maps. Both seeds pass with that change (``make
sweep-keep``). The router's own counter in those cycles was not traced.

Planned cases for units not built
---------------------------------

These cases come from the design review and the ordering model. Their rules
are in the microarchitecture, and each becomes a test when its unit is built. S2 and D3 are
now written as ``remap_drain`` and ``remap_buffered``, D4 as the link-drop part
of ``remap_buffered``, D5 as ``fence_input`` and S4 as ``epoch_seen``, none of
them run yet.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - case
     - stimulus and expected outcome
     - unit
   * - S2, D3
     - A class 0 level is remapped from VC a to VC b on a link with the full 513-cycle credit delay at 0.8 load, then remapped back while the next router still holds a class 0 packet on VC a. Every remap finishes within the quiesce bound, every packet arrives once and in order, and nothing hangs.
     - reconfiguration controller, input fence
   * - D4
     - As D3, with the link dropped in the cycle the first class 0 packet after the remap back is sent. Packets sent after link up still carry the fence, and none overtakes the older packet held on the other VC.
     - reconfiguration controller
   * - D5
     - The input holds two class 0 packets on VC a, then receives a fenced packet on VC b (fence VC a), then a third packet on VC a. The fenced packet leaves after the first two and is not held by the third.
     - input fence
   * - D6
     - A link drops while the next router holds a shared-pool packet of VC v, comes back, and a remap of v's level is requested. The shared credits never exceed the shared size, and the drain of v does not complete before every shared credit is home.
     - reconfiguration controller
   * - S4
     - After a fabric-wide commit, a packet of the old epoch is held on a cable while software clears the epoch flags and waits. The bank is not reopened until the flags stay clear over the window, and the packet is routed with its own bank.
     - reconfiguration status
   * - S5
     - A commit lands between two back-to-back one-flit packets at a terminal input with UGAL on. The second packet's Valiant candidates come from the new bank or it goes minimal, and no packet is dropped downstream.
     - adaptive selection

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - issue
     - reason
   * - ``reconfig`` at RADIX 64
     - ``make reconfig-r64`` failed on the earlier tree with a 744-cycle input stall, 53 ``DROP_NOROUTE``, one refused remap and two exits on port 54 that the model did not allow (see Results). The refused remap was the script's step 7 and the two exits were the model's fault (see Role changes), and both are fixed. The run has not been repeated on this tree, so the stall and the drops are not traced
   * - RADIX 64 runs outside CI
     - the RADIX 64 build takes 71.5 minutes of processor time, so its tests run only by hand (see RADIX 64 testbench build)
   * - coverage not measured in full
     - ``make coverage`` has not run to its end on this tree, see Coverage
   * - interrupt lines sampled
     - ``regmap``, ``crd_excess`` and ``remap_abort`` compare the ``rvr_irq_*`` lines with the status and enable bits at sampled points; there is no cycle-by-cycle check
   * - output credit check at quiescence is weak
     - the pins do not show the downstream buffer size, so ``a_out_credits_back`` compares with the largest count since the link came up rather than with the advertisement
