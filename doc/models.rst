Protocol models
===============

Two Murphi models check the link credit protocol and the class 0 ordering
rules at the smallest sizes at which requests collide. ``dv/model/credit_link.m``
holds the link credit protocol between one output and the next router's
input, as messages. ``dv/model/ordering.m`` holds the class 0 ordering
pipeline of one router and its next router, cycle by cycle. ``make model``
runs every configuration below outside CI. Each run is translated by Rumur
(the Debian package ``rumur``), compiled with ``-O2 -mcx16`` and checked with
one verifier thread. A run whose verifier uses more than five minutes of CPU
time is stopped and counts as failed. We limit CPU time rather than elapsed
time so that a busy machine cannot fail a run, and a stuck run is still
stopped after 20 minutes. A configuration either must pass or must report one
named counterexample, so the runs that reproduce a rejected design stay useful
as regressions. The configurations are independent, and ``make model`` runs
them in parallel, one per core.

``dv/model/run.sh`` runs one configuration. It copies the model into
``build/model/``, overrides its constants there and compares the verifier's
result with the expected one. For example, the run below must end with a
hang.

::

   bash dv/model/run.sh dv/model/ordering.m build/model order_columns_hang \
     "the routers do not drain" IN1_TRAFFIC=0 R_LIST=1 REMAPS=0 \
     LIST_DESIGN=1 RETAG=0 CHECK_ORDER=0

Results
-------

Every configuration gave its expected result in one ``make model`` run on the
project machine, with ``MODEL_JOBS=4`` and one verifier thread per run, on
the tree with the bank check. Other jobs kept the load average of its 8 cores
between 8 and 12. The run took 17 minutes 40 seconds in all and 50 minutes of
user time, most of it translating and compiling the generated C. The table
gives each configuration's states, the processor time of its verifier, which
the five-minute limit of ``dv/model/run.sh`` applies to, and its elapsed time
whole. A configuration that ends in a counterexample stops at the first error
it finds, so its state count depends on the search order. The processor time
of one verifier moves by about a quarter with the load of the machine.

.. list-table:: ``make model`` configurations
   :header-rows: 1
   :widths: 26 38 14 10 6 6

   * - target
     - what it checks
     - expected and seen
     - states
     - verifier (s)
     - whole (s)
   * - ``model-credit``
     - credit protocol, one reserved VC, MAX_PKT 2, 2 reserved and 2 shared flits
     - pass
     - 804,452
     - 11
     - 20
   * - ``model-order``
     - ordered lists with mask and epoch changes, two changes, two packets of buffer
     - pass
     - 161,351
     - 14
     - 177
   * - ``model-order-buf3``
     - the same with three packets of buffer
     - pass
     - 505,422
     - 45
     - 208
   * - ``model-order-columns``
     - lists per column, a re-routed packet keeps its tag
     - reorder at the router
     - 47,537
     - 2
     - 159
   * - ``model-order-columns-retag``
     - lists per column, a re-routed packet is re-tagged
     - reorder at the router
     - 20,686
     - 0
     - 153
   * - ``model-order-columns-hang``
     - lists per column, tag kept, order check off, no link changes
     - hang
     - 1,016,046
     - 92
     - 258
   * - ``model-remap-drain``
     - remap that waits for the old VC to drain, two remaps
     - pass
     - 11,583
     - 0
     - 133
   * - ``model-remap-drain-flap``
     - the same with two link changes on either output
     - pass
     - 307,372
     - 30
     - 157
   * - ``model-remap-first``
     - header fence on the first packet, next router waits for an empty old VC
     - hang
     - 21,726
     - 1
     - 130
   * - ``model-remap-first-snapshot``
     - header fence on the first packet, next router waits for a snapshot
     - pass
     - 19,450
     - 1
     - 135
   * - ``model-remap-first-snapshot-flap``
     - the same with two link changes
     - reorder at the next router
     - 389,899
     - 32
     - 177
   * - ``model-remap-until``
     - header fence until the old VC drains, next router waits for an empty old VC
     - hang
     - 22,102
     - 1
     - 130
   * - ``model-remap-until-snapshot``
     - header fence until the old VC drains, snapshot
     - pass
     - 19,826
     - 1
     - 141
   * - ``model-remap-until-snapshot-flap``
     - the same with two link changes
     - pass
     - 563,144
     - 51
     - 191
   * - ``model-order-remap``
     - ordered lists and header fence with snapshot together, every event kind, two changes and one remap
     - pass
     - 836,084
     - 79
     - 224
   * - ``model-order-epoch-version``
     - ordered list, every header brings its own epoch, segment steps on a version change only
     - reorder at the router
     - 44,417
     - 2
     - 124
   * - ``model-order-epoch``
     - the same with the segment rule of the design (``SEGMENT_RULE`` 3), one destination
     - pass
     - 946,113
     - 136
     - 275
   * - ``model-order-rewrite-bank``
     - header epochs, standby bank opened, closed and rewritten, no link changes, segment steps on a version or bank change
     - reorder at the router
     - 64,319
     - 4
     - 109
   * - ``model-order-rewrite``
     - the same with the segment rule of the design, one destination
     - pass
     - 753,773
     - 105
     - 242
   * - ``model-order-bank-free``
     - header epochs and a second destination that both banks send to ``Y``, no link changes, one change, segment rule of the design
     - pass
     - 248,900
     - 42
     - 166
   * - ``model-order-bank-free-last``
     - the same with a bank-bound decision judged against the bank of the last decision
     - reorder at the router
     - 95,623
     - 10
     - 134
   * - ``model-order-bank-free-rewrite``
     - two destinations, bank commands only, a close may rewrite either destination's entry
     - pass
     - 621,073
     - 122
     - 226

The translation and compile take about 100 s of user time for the ordering
model and about 10 s for the credit model. In earlier runs of one
configuration at a time, the largest process of every run was the C compiler,
at up to 598 MB. ``model-order-epoch`` and ``model-order-rewrite`` explore
fewer states than under the rules they ran with before (1,236,855 with
``SEGMENT_RULE`` 1 and 902,990 with ``SEGMENT_RULE`` 2).

Some configurations are cut down because they ran past the limit or came too
close to it.

* ``model-order-columns-hang`` runs without link changes. With them it took
  310 s of user time whole and 202 s in its verifier (2,271,013 states). The
  hang it must show needs only a mask change and a commit (see Findings).
* ``model-order-rewrite`` and ``model-order-rewrite-bank`` run without link
  changes. With them, under ``SEGMENT_RULE`` 2, ``model-order-rewrite`` took
  333 s of user time whole and 244 s in its verifier (1,742,909 states). It
  has not been run with link changes under ``SEGMENT_RULE`` 3.
* ``model-order-bank-free`` runs without link changes and allows one change.
  With two changes it passed after 1,226,713 states, but its verifier took
  229 s on the loaded machine, too close to the limit for a run that must
  pass every time.
* ``model-order-bank-free-rewrite`` allows bank commands only, which use both
  changes. With mask changes and commits as well it was stopped at 299 s of
  verifier time, with 1,790,000 states explored and 420,406 still queued.

Credit model
------------

The model has one sender (the output port of a router) and one receiver (the
input port of the next router), a flit channel and a credit channel. Both
channels are in-order queues, and every step of either end is its own rule,
so any link and credit delay is covered. We use the smallest sizes at which
the pools collide, which are one VC in the reserved set with 2 reserved flits, a shared
pool of 2 flits and packets of 1 or 2 flits. Two 1-flit packets can then sit
in the reserved pool and a third in the shared pool, and a 2-flit packet finds
its reserved space taken. The flit channel holds up to four flits, which is
every credit there is, and the credit channel up to four messages. The
receiver keeps its returns while the credit channel is full. Its switch holds
two packets per VC and stalls the read side when full, and packets carry a
sequence number modulo 4.

The sender allocates a whole packet at its header from the VC's reserved
credits if they cover the length and from the shared credits otherwise, and
every flit carries that pool bit. The receiver allocates the whole length at
the header from the named pool. It reads flits into its switch and frees one
slot per flit or filler read, and the packet leaves the router later, when its
departure notice comes back. Each freed slot returns one credit to its pool.
Credit messages carry a VC, a pool bit, a count and the VC-empty vector of
the moment they were sent. A message with a count of zero is sent whenever
the vector changes.

The physical link fails in one rule, and each end sees the failure later in a
rule of its own. A down sender zeroes its credits, drops the rest of the
packet it was sending and ignores every credit message. A down receiver loses
the flits still on the link, drops its pending credit returns, and finishes a
packet cut short with fillers on the read side. The link trains again only
after both ends have seen it down, and each end then sees it up in its own
rule. On link up the receiver sends one message per reserved VC with its free
reserved flits and one with its free shared flits, and space allocated to a
packet but not yet written counts as used.

A message that a state does not expect stops the run. That covers a header
on a VC whose packet is still open, a body flit with no open packet, a flit
with the wrong index or pool bit, a tail bit that disagrees with the length,
a header that does not fit its pool (credit overflow) and a credit count
above the pool size at the sender.

.. list-table:: Credit model properties
   :header-rows: 1
   :widths: 35 65

   * - property
     - statement
   * - reserved credit conservation
     - while the link and both ends are up, the sender's reserved credits, the reserved flits allocated at the receiver, the length of every reserved packet whose header is on the link, the reserved credits on the credit channel and the reserved credits waiting to be returned add up to the reserved size
   * - shared credit conservation
     - the same sum for the shared pool adds up to the shared size
   * - no lost or duplicated flit
     - while the receiver has not seen the link down, packets arrive in sequence and the flits of each in order
   * - drained VC
     - when the sender counts a VC as drained, the receiver holds none of its packets and none of its flits is on the link
   * - return to idle (liveness)
     - from every state, a state can be reached with the link up, both channels empty, the receiver empty and every credit at the sender

A packet counts in the conservation sums by its whole length until its header
is allocated at the receiver. After that its body flits on the link are
already part of the receiver's allocation. The sums hold only while the link
and both ends are up, because a down sender holds no credits while the
receiver still holds allocated space.

The sender counts a VC as drained when the VC is idle, its reserved credits
are all home, every shared credit of the port is home and a VC-empty vector
with the VC's bit set arrives with or after that point. This is the test that
the remap handshake of the architecture needs.

The properties were also run against five deliberate faults of the protocol,
each applied to a copy of the model and not kept in the project: a sender
that takes credits while down, a receiver that keeps its pending returns
across a link drop, a VC-empty bit that forgets packets in the switch, a cut
packet that is not finished with fillers, and an advertisement that counts
only written flits as used. Each one failed a property.

Ordering model
--------------

The model is one router with two inputs and two outputs (``X`` and ``Y``) and
the next router behind ``X``, stepped one clock at a time. Each step reads the
registered state of the last cycle and writes the next one, and the
environment chooses in every cycle the arrivals, at most one reconfiguration
event and which packet each output takes, if any. Every class 0 packet goes to
destination 0, which both outputs reach minimally. When both are usable the
destination hashes to ``X`` in bank 0 and to ``Y`` in bank 1, so an epoch
commit moves the route. When one is usable the packet takes it, and when none
is the packet is discarded as unroutable. With ``DESTS`` 2 unmarked packets of
input 0 may also go to destination 1, which both banks send to ``Y``. Their
decisions then fall between those of destination 0, whose order is checked.

By default the inputs face endpoints, so every header is routed with the
active bank. With ``ALLOW_HDR_EPOCH`` 1 they face another router, and each
class 0 header brings an epoch bit that the environment chooses freely for
every packet. Without bank commands both banks are active or standby, so a
header is routed with the bank of its epoch, at its first decision and whenever it is routed
again. While both outputs are usable, epoch 0 goes to ``X`` and epoch 1 to
``Y`` in one route version, and a commit only steps the version.

With ``ALLOW_BANK_CMD`` 1 the environment may also open the standby bank and
close it again, and a close may leave the entry of one destination in that bank
rewritten to name the other output. Open and close each use one of the
run's changes and step no route version. While the standby bank is open a
commit is refused, and a header whose epoch names the open bank is routed
with the active bank.

.. list-table:: Ordering model pipeline
   :header-rows: 1
   :widths: 25 75

   * - stage
     - behaviour
   * - arrival
     - a header enters the route stage queue of its input if the buffer has room
   * - route stage
     - one decision per input and cycle, with the mask, active bank and version of the last cycle, or with the header's own epoch in place of the active bank. Re-routing the ordered list's head goes ahead of a new header. The packet is tagged with its input's segment (below) and appended to its list
   * - read scheduler
     - one list head per input and cycle. A head whose output is unusable is marked for re-routing and routed again in place in the next cycle. Otherwise it is launched when the fence is open and its switch queue has room. The fence is open when ``inflight0``, the count of the VC's class 0 packets launched and not yet reported gone, is zero or the head's tag equals ``launched_version``, the tag of the last one launched. A launch adds one to ``inflight0`` and sets ``launched_version``
   * - switch
     - one queue per input and output, one packet deep, which stands for the row and column pools
   * - output
     - takes the head of either input's queue, or nothing. With its link down it drops the packet. Otherwise the packet leaves, and ``X`` needs a credit for the VC its class 0 level maps to. Either way a departure notice reaches the input one cycle later
   * - link to the next router
     - one cycle each way. Credits and the VC-empty vector come back in one slot. On a link drop the packet on the link is lost and the output's credits go to zero. On link up the output gets the free list space of the next router as credits
   * - next router
     - one ordered list per VC with one packet of credit each, one row pool per VC, and an output that takes either row pool or neither

Usable-mask changes (port enable or link, for either output) and epoch commits
each add one to the route version and take effect in the next cycle. A run
allows two changes in all, bank commands included, so the version never
wraps.

Each input tags its class 0 decisions with a segment. With ``SEGMENT_RULE`` 3,
the default, the segment steps as the architecture states. The route stage
also routes each decision with the other bank, with the same usable mask, and
the decision is bank-free when both banks give one output. The check is made
only for headers that bring their epoch and only while the standby bank is
closed, and every other decision is bank-bound. A segment is bound to the
bank of its first bank-bound decision. It steps when a decision has another
route version than the input's previous class 0 decision, follows a bank open
or close since that decision, or is bank-bound with the other bank than the
segment's. A segment that steps starts unbound, and is bound to the
decision's bank if that decision is bank-bound. ``SEGMENT_RULE`` 2, the rule
before the bank check, steps at every decision that reads the other bank
than the previous one. ``SEGMENT_RULE`` 1 leaves out the bank open or close,
and ``SEGMENT_RULE`` 0 steps on another version only. ``SEGMENT_RULE`` 4 is a
wrong form of rule 3, kept for its counterexample: it judges a bank-bound
decision against the bank of the previous decision, bank-free or not, which
is the same as letting a bank-free decision rebind the segment.

A bank command sets a flag of every input, which the input's next decision
reads and clears, so a decision in the cycle of the command does not see it
and the next one does. A version step drops every input's binding in the
cycle of the event, because the next decision is the first to see the new
version. A re-route counts as a decision and takes the segment that a new
header would take. The model holds a tag as
the route version plus the number of steps that no version change caused. Two
tags of an input are equal exactly when the design's segment numbers are. Tags
are only compared for equality, so at the end of every cycle the model moves
an input's live tags and that count down together, and the count stays small
however often the epochs change. Without header epochs the bank changes only
at a commit, which steps the version too, so the bank of the previous decision
is kept only with them.

Order is checked on pairs. The environment may mark any class 0 packet of
input 0 as the first of a pair and a later one as the second. The run fails
when the second leaves the router while the first is still in it, or leaves
the next router while the first is still on the link or in the next router.
Packets that are dropped leave the check.

Progress is checked with a drain watchdog. At any point the environment may
stop arrivals and events for good, and from then on every output takes a
packet whenever it holds one and the next router's output takes its first
non-empty row pool. The routers must then be empty within 48 cycles, or the
run reports that they do not drain.

Remap handshakes
~~~~~~~~~~~~~~~~

The class 0 level at output ``X`` uses VC ``a`` or VC ``b`` on the link. With
the drain handshake (``REMAP_MODE`` 0) a remap request stops ``X`` from sending
class 0, and the map swaps once every credit of the old VC is home and a
VC-empty bit of 1 for it has come back in the same slot or later. The
environment may abort the request at any time, which stands for the quiesce
bound.

With the header fence (``REMAP_MODE`` 1) the map swaps at once, because the
model's packets are one flit and the old VC's last tail has always been sent.
The next class 0 packet sent on the new VC carries the fence flag and the old
VC as its fence VC. ``FENCE_MARK`` 0 marks only that first packet. With
``FENCE_MARK`` 1 the output keeps marking until the old VC is drained in the
sense of the drain handshake. At the next router a marked packet waits at the
head of its list. With ``SNAPSHOT`` 0 it waits until the router holds no packet
of the fence VC. With ``SNAPSHOT`` 1 the router records, when the marked packet
arrives, how many packets of the fence VC it holds, counts that number down
as they leave, and lets the marked packet go at zero. A new remap request may
come while a fence is pending, including one that maps the level back.

Findings
--------

The ordered list with re-tagging keeps class 0 in order through mask changes
and epoch commits, and the router always drains (``model-order``,
``model-order-buf3``). Lists per VC and target column break in both ways that
the architecture describes, and in a third.

* With a re-tagged packet, the newer packet passes. A waits in the column
  ``X`` list with tag 0, a commit and the disable of ``X`` take the version to
  2, and C arrives, is routed to ``Y``
  with tag 2 and goes into the empty ``Y`` list. A reaches its head, is routed
  again, takes tag 2 and is appended behind C, so C leaves first.
* With the tag kept and the order check off, the same case hangs. C waits
  for the older A, and A waits behind C.
* With the tag kept, a re-routed packet can also pass an older one. Z is in
  the switch toward ``X`` with tag 0 when ``X`` is disabled (link still up).
  A, routed to ``X`` before the change, is routed again to ``Y`` and keeps tag
  0, the fence sees the same version as Z and lets A go, and A leaves ``Y``
  before Z leaves ``X``. A re-routed packet must therefore take the current
  version in any list design, which is what the ordered list does.

The drain handshake keeps order and always completes in the model, with and
without link drops. The model does not measure time. By the architecture's
own figures its wait is at least one credit round trip (about 513 cycles on a
100 m link), longer than the 256-cycle quiesce bound, and the credit model
adds that the wait must include every shared credit of the port, because a
shared credit names no VC. Under load the port may never have all its shared
credits home, so this handshake will often abort.

The header fence works only with two additions.

* The next router must wait for a snapshot. Waiting until it holds no packet
  of the fence VC hangs when the level is mapped back before the fence clears
  (``model-remap-first``, ``model-remap-until``). B, the first class 0
  packet on ``b``, waits for every packet on ``a``. The level is mapped back,
  and F, the first packet on ``a`` after that, carries fence VC ``b`` and waits
  for B. With a snapshot taken when B arrives, B waits only for packets that
  arrived on ``a`` before it. Every later packet on ``a`` is itself held behind
  a fence, so the countdown cannot be reached early, and no wait can point at
  a newer packet.
* The output must keep marking until the old VC has drained. If only the
  first packet carries the flag, a link drop can lose it on the cable, and the
  next packet on the new VC passes packets that the next router still holds
  on the old VC (``model-remap-first-snapshot-flap``). In the trace the level
  is mapped from ``a`` to ``b`` and back, the marked packet on ``a`` is sent in
  the cycle the link drops, and after link up an unmarked packet on ``a``
  leaves the next router before an older packet it holds on ``b``.

With both, the header fence keeps order, survives link drops and remaps back,
and always drains (``model-remap-until-snapshot``,
``model-remap-until-snapshot-flap``), also together with mask changes and
commits on the ordered list (``model-order-remap``). The swap itself waits only for the old
VC's last tail, so it fits the quiesce bound. The next router can keep the
snapshot as a target rather than a count per packet. It stores, with the
marked packet, the number of departures of the fence VC so far plus the
number of its packets present, and opens the fence when the departure count
reaches that target.

Headers that bring their own epoch break the segment that steps on the route
version alone (``model-order-epoch-version``), with no event at all in this
router. The trace takes five cycles on input 0, with cycle 1 the first
after reset.

.. list-table:: Trace of ``model-order-epoch-version``
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - events
   * - 1
     - A (first of the pair, epoch 0) arrives
   * - 2
     - A is routed with bank 0 to ``X``, in route version 0 with tag 0. B (second of the pair, epoch 1) arrives
   * - 3
     - A enters the switch toward ``X`` and stays there, because ``X`` takes nothing. B is routed with bank 1 to ``Y``, in route version 0, and gets tag 0 as well
   * - 4
     - the fence is open for B, because the last class 0 packet launched carries its tag, and B enters the switch toward ``Y``
   * - 5
     - ``Y`` takes B, which leaves the router while A is still in it

With the bank step (``SEGMENT_RULE`` 1 and later) B gets a new tag in cycle 3
and waits for A's departure notice. With the rule of the design the model
keeps the order and drains with header epochs in any mix with mask changes,
link changes and commits (``model-order-epoch``).

The bank step is not enough once the standby bank can be rewritten
(``model-order-rewrite-bank``). Both packets name bank 1 and are routed with
it in one route version, but the bank's entry changes between the two
decisions.

.. list-table:: Trace of ``model-order-rewrite-bank``
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - events
   * - 1
     - A (first of the pair, epoch 1) arrives
   * - 2
     - A is routed with the standby bank 1 to ``Y``, in route version 0 with tag 0. Bank 1 is opened
   * - 3
     - A enters the switch toward ``Y`` and stays there, because ``Y`` takes nothing. Bank 1 is closed with the destination's entry rewritten to ``X``. B (second of the pair, epoch 1) arrives
   * - 4
     - B is routed with bank 1, now to ``X``, in route version 0 and with A's bank, so it gets tag 0
   * - 5
     - the fence is open for B, and B enters the switch toward ``X``
   * - 6
     - ``X`` takes B, which leaves the router while A is still in it

With the step on a bank open or close (``SEGMENT_RULE`` 2 and 3) B gets a new
tag in cycle 4. With the rule of the design the model keeps the order and
drains with bank commands, header epochs, mask changes and commits
(``model-order-rewrite``).

Both bank steps of ``SEGMENT_RULE`` 2 cost a stream its rate when a neighbour
alternates epochs for a destination that both banks send to one output,
because every change of epoch steps the segment. With the bank check such a
decision is bank-free and steps nothing. The model keeps the order and drains
when bank-free decisions of a second destination fall between those of the
first, with header epochs, a mask change or a commit
(``model-order-bank-free``), and with bank commands that rewrite either
destination's entry (``model-order-bank-free-rewrite``).

The segment must stay bound to the bank of its first bank-bound decision. If
a bank-bound decision is judged against the bank of the previous decision
instead, a bank-free decision between two bank-bound ones of different banks
hides the change of bank (``model-order-bank-free-last``). Destination 0 names
``X`` in bank 0 and ``Y`` in bank 1, and destination 1 names ``Y`` in both.

.. list-table:: Trace of ``model-order-bank-free-last``
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - events
   * - 1
     - A (first of the pair, destination 0, epoch 0) arrives
   * - 2
     - A is routed with bank 0 to ``X`` with tag 0. Bank 1 would give ``Y``, so the decision is bank-bound. B (unmarked, destination 1, epoch 1) arrives
   * - 3
     - A enters the switch toward ``X`` and stays there, because ``X`` takes nothing. B is routed with bank 1 to ``Y`` with tag 0. Bank 0 gives ``Y`` too, so the decision is bank-free, and the bank of the last decision is now 1
   * - 4
     - the fence is open for B, and B enters the switch toward ``Y``. C (second of the pair, destination 0, epoch 1) arrives
   * - 5
     - ``Y`` takes B. C is routed with bank 1 to ``Y``. The decision is bank-bound with the bank of the last decision, so C gets tag 0 as well
   * - 6
     - the fence is open for C, and C enters the switch toward ``Y``
   * - 7
     - ``Y`` takes C, which leaves the router while A is still in it

With the binding the segment is still bound to bank 0 in cycle 5, so C gets a
new tag and waits for A. The two rules differ only at bank-free decisions, so
the trace also shows that the bank-free configurations reach them.

Decisions
---------

These choices were made while writing the models. Each one is either a rule
the specification must state or a limit of the models.

.. list-table::
   :header-rows: 1
   :widths: 5 95

   * - id
     - decision
   * - M1
     - Both ends of a link see every drop, and the link trains again only after both have seen it down. A credit message of the old link session can still reach the sender until it sees the drop. It is taken while the sender is up and ignored after.
   * - M2
     - No message of a new link session reaches an end before that end's ``rvr_link_up`` has risen. Otherwise the advertisement can be lost and the sender keeps zero credits for good.
   * - M3
     - The conservation sums count a packet by its whole length until its header is allocated, and hold only while the link and both ends are up.
   * - M4
     - The VC-empty bit covers a packet from its header's arrival until its departure notice, in the buffer and in the switch.
   * - M5
     - A sender cannot count shared credits per VC. A first version of the model tried, and after a link drop the credits for space held across the drop came back after the advertisement and were taken as returns of new flits. The drain test therefore needs every shared credit of the port home.
   * - M6
     - The sender does not need to tell the advertisement from credit returns. Both add credits.
   * - O1
     - Packets are one flit long. A departure notice is sent when the packet leaves or is dropped at its output, and reaches the input one cycle later. The fence reads the registered count, which can be one too high for a cycle.
   * - O2
     - The route stage makes one decision per input and cycle, and re-routing the list head goes before a new header. A re-routed packet takes the current epoch and version.
   * - O3
     - A mask change or commit and its version step take effect together, in the cycle after the event.
   * - O4
     - The order check covers input 0 and the pairs of its packets. Input 1 is in the model, but its traffic is off in every run in ``make model``, because with it the ``model-order`` configuration had not finished after five minutes (2.8 million states explored at 296 s, 470,000 still queued). Its only effect on input 0 is a stall at an output or a packet ahead at the next router, and the free output picks and input 0's own unmarked packets already produce both.
   * - O5
     - The next router gives each VC reserved space for one packet and has no shared pool, so the drain handshake's credit test is exact in the ordering model. The credit model covers the shared pool.
   * - O6
     - The quiesce bound is an abort that the environment may choose at any time.
   * - O7
     - The next router may launch the heads of both VC lists in one cycle. This allows more orders than the RTL, never fewer.
   * - O8
     - With header epochs every class 0 header of an input brings an epoch chosen for each packet. A header is routed with the bank of its epoch, also when routed again, unless that bank is open, and then with the active bank. A commit changes no header's bank.
   * - O9
     - A packet discarded as unroutable at the route stage makes no decision and leaves the segment as it is. Every other first decision and every re-route of the ordered list's head is a decision.
   * - O10
     - The writes of an open bank are folded into its close, which may swap the output that one destination's entry names. Open and close each take effect in the next cycle, like the other events, and set a flag of every input that the input's next class 0 decision takes. This stands for the ordering unit's comparison of the bank states, which meets the result of the first header that read the new state.
   * - O11
     - The bank check compares the outputs that the two banks give under the usable mask of the decision. It is made only for headers that bring their epoch, and only while the standby bank is closed. Both destinations can use both outputs in both banks, so the two banks find a port or none together. A version step drops every input's binding in the cycle of the event. A bank open or close drops it at the decision that takes the flag of O10.
   * - O12
     - With ``DESTS`` 2 only unmarked packets go to destination 1, so the order is checked for destination 0. Without bank commands every decision for destination 1 is bank-free, and under ``SEGMENT_RULE`` 3 its epoch changes nothing, so those headers bring epoch 0 only.

What the models leave out
-------------------------

* ``model-order-columns-hang`` runs without link changes, because with them
  it took more than five minutes. The hang of lists per column with the tag
  kept still shows, and link changes in that rejected design are not
  explored.
* The credit model runs one VC. With two VCs (1-flit packets, one reserved
  flit each and two shared) it had not finished after five minutes, at 36
  million states, so interleaving of two VCs on the link is not checked.
* Neither model covers CRC, stomping (the stomp of a cut packet's last
  filler is not modelled), reset, classes 1 to 3, multi-flit packets in the
  ordering model, route changes in the next router or a second class 0 level.
  A receiver that is reset while its link stays up, and waits for the link to
  go down before it advertises again, is therefore not checked by the credit
  model.
* The ordering model allows two version steps, so the 8-bit wrap of the route
  version is not modelled. A class 0 packet that stays in the switch while the
  version moves on by exactly 256 would compare equal to a newer tag, and the
  fence would let a newer packet pass it. The specification has to close
  this, for example by keeping a VC's fence closed until ``inflight0`` is zero
  once the version has moved 128 or more past ``launched_version``.
* Times are not modelled. The quiesce bound and the round-trip figure above
  come from the architecture, not from a run.
* The model has no ``OWN_ID``, so the segment step for an ``OWN_ID`` change
  is not run. The bank state step is modelled as a flag taken by the next
  decision (O10), so the two-cycle delay with which the ordering unit meets a
  route result, and a change that meets no result of a VC, are left to the
  unit's tests. A close rewrites at most one table entry, and there are no other writes,
  and it opens only the standby bank, as the bank commands allow.
* The bank command configurations run without link changes, because with
  them ``model-order-rewrite`` took more than five minutes. Link drops
  together with bank commands are not explored, and a run allows two changes
  in all, so a rewrite followed by a commit of the rewritten bank is not
  explored either.
* The header-epoch and bank command configurations keep the sizes of
  ``model-order``: two packets of input buffer, one packet of space per VC at
  the next router, the second input idle and no remap. They are not run with
  three packets of buffer or with remaps.
* The bank-free configurations run without link changes.
  ``model-order-bank-free`` allows one change, and
  ``model-order-bank-free-rewrite`` only bank commands. A mask change or
  commit together with a rewrite is therefore not explored with two
  destinations, and two changes without bank commands are not in ``make
  model`` (see Results).
* A destination that one bank can route and the other cannot is not
  modelled. Such a decision is bank-free, and that case is left to the route
  lookup's tests and the proof of ``make formal-inport_order-prove``, whose
  abstract entries have a no-candidate value.
* The second destination goes to ``Y`` in both banks. One that both banks
  send to ``X`` is not run. The router treats ``X`` and ``Y`` alike, apart
  from the next router behind ``X``.
* The model checks order, not rate. The wait that a bank-bound decision
  causes after one of the other bank for another destination, which the
  segment rule allows, is not shown by it.

Directed tests
--------------

Each counterexample is to become a directed test of the router.

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - id
     - stimulus
     - expected
   * - D1
     - Class 0 packets A then C on one input VC to one destination with two minimal ports. A waits for port X (held by a stalled packet ahead of it). Clear X's enable (link stays up) and commit an epoch, then send C.
     - A leaves before C, through the other port, and both leave within the watchdog. ``ROUTE_VERSION`` grows by two.
   * - D2
     - Class 0 Z is in the switch toward X and X's link partner returns no credits. A, queued for X behind it, is routed again when X's enable is cleared.
     - A does not leave the other port before Z leaves X. Z leaves once credits return, because the link stays up.
   * - D3
     - The next router holds a class 0 packet on VC a that cannot leave. Remap the level at this port from a to b, send one class 0 packet, remap back to a, send another, then let the next router drain.
     - Every packet arrives and in injection order, and nothing hangs. With the drain handshake the remaps abort at the bound and are reported.
   * - D4
     - As D3, but drop this port's link in the cycle the first class 0 packet after the remap back is sent, then bring it up and send more class 0 packets on the same flow.
     - The packets after the drop still carry the fence flag, and none leaves the next router before the older packet it holds on the other VC.
   * - D5
     - An input receives a class 0 packet with the fence flag on VC b, fence VC a, while it holds two class 0 packets on VC a, and then a third packet on VC a.
     - The marked packet leaves after the two older packets on VC a and is not held by the third.
   * - D6
     - Drop a link while the next router holds a shared-pool packet of VC v, bring it up, and request a remap of v's level.
     - The output's shared credit count never exceeds the shared size, and the drain test for v does not pass before every shared credit is home.
   * - D7
     - Bank 0 is active and bank 1 standby, and the entry of one destination names port X in bank 0 and port Y in bank 1. X's downstream VC returns no credits. An input from another router receives class 0 packet A with epoch 0 and then B with epoch 1, on one VC to that destination, with no bank command and no candidate change in between.
     - B does not leave Y before A leaves X, and A leaves once X's credits return. ``ROUTE_VERSION`` does not change.
   * - D8
     - Bank 0 is active and bank 1 standby, and the entry of one destination names port Y in bank 1. Y's downstream VC returns no credits. An input from another router receives class 0 packet A with epoch 1 for that destination. After A is routed to Y, bank 1 is opened, the entry is rewritten to name port X, and bank 1 is closed. Then B, with epoch 1, follows A on the same VC to the same destination.
     - B is routed to X and does not leave before A leaves Y, and A leaves once Y's credits return. ``ROUTE_VERSION`` does not change.
   * - D9
     - Bank 0 is active and bank 1 standby. Destination d names port X in bank 0 and port Y in bank 1, and destination e names port Y in both banks. X's downstream VC returns no credits. An input from another router receives, on one class 0 VC, packet A for d with epoch 0, then B for e with epoch 1, then C for d with epoch 1.
     - B leaves through Y without waiting for A. C does not leave Y before A leaves X, and A leaves once X's credits return. ``ROUTE_VERSION`` does not change. Run as part (a) and (b) of ``epoch_moved`` in ``make test-top``.
