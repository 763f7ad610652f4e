Rovuma-RTR microarchitecture
============================

Rovuma-RTR is an input-queued, virtual cut-through router with a hierarchical
switch. Each input holds its packets in a four-bank SRAM buffer and works out
the route while the header is being written. Packets then cross a row bus into
a tile, wait in a row pool, cross a column channel to the output, wait in a
column pool and leave once the output has granted them a VC with room
downstream for the whole packet. All logic runs on one clock at 450 MHz.

The radix must be the square of a power of two. Port ``p`` sits in tile row
``p[PORT_BITS-1:TILE_BITS]`` and tile column ``p[TILE_BITS-1:0]``.

.. list-table:: Build sizes
   :header-rows: 1

   * - parameter
     - product
     - layout
     - fast tests
     - formal
   * - ``RADIX``
     - 64
     - 16
     - 4
     - 4
   * - ``TILE_DIM``
     - 8
     - 4
     - 2
     - 2
   * - ``BUF_FLITS``
     - 512
     - 128
     - 128
     - 128
   * - pool flits (``POOL_FLITS``)
     - 64
     - 64
     - 64
     - 64
   * - reserved flits per VC in a row pool (``ROW_POOL_RSV``)
     - 5
     - 5
     - 5
     - 5
   * - reserved flits per queue in a column pool (``POOL_RSV``)
     - 5
     - 5
     - 5
     - 5

Conventions
-----------

Modules are named ``rvr_<unit>`` or ``rvr_<unit>_<part>``. A signal produced
by a unit starts with the unit's prefix. Its suffix is the pipeline stage that
registered it (``_s1`` to ``_s11``, the cycle numbers of the latency budget
below), ``_q`` for other registers, and nothing for combinational nets. Ports
take the name of the signal they carry, so a unit's outputs carry its own
prefix and its inputs the prefix of the unit that drives them.

.. list-table:: Unit prefixes
   :header-rows: 1

   * - prefix
     - unit
     - directory
   * - ``rvr_``
     - top-level ports
     - ``rtl/top``
   * - ``inp_``
     - input port
     - ``rtl/inport``
   * - ``rte_``
     - route lookup, escalation and selection
     - ``rtl/route``
   * - ``til_``
     - tile (row pools, row arbitration, column channels)
     - ``rtl/switch``
   * - ``dep_``
     - departure notice network
     - ``rtl/switch``
   * - ``out_``
     - output port (column pools, VC allocation, column arbitration, link transmit)
     - ``rtl/outport``
   * - ``cfg_``
     - control plane registers and table commands
     - ``rtl/ctrl``
   * - ``lnk_``
     - link state, usable mask and route version
     - ``rtl/ctrl``
   * - ``sta_``
     - event totals
     - ``rtl/ctrl``
   * - ``cnt_``
     - per-port statistics counters
     - ``rtl/ctrl``
   * - ``rcf_``
     - reconfiguration controller
     - ``rtl/reconf``

Shared constants are in ``rtl/include/rvr_defs.vh`` (formats and encodings),
``rtl/include/rvr_sizes.vh`` (sizes derived from ``RADIX`` and
``BUF_FLITS``) and ``rtl/include/rvr_regs.vh`` (register map). They are
included inside module bodies. RAMs are used only through
``rvr_sram_sp`` (single port) and ``rvr_rf_1r1w`` (one read and one write
port), and the reset synchronizer is ``rvr_reset_sync``.

Latency budget
--------------

The budget counts clock edges between the input pins and the output pins. A
header on ``rvr_in_flit_*`` in cycle 0 is in the ingress register in cycle 1
and on ``rvr_out_flit_*`` in cycle 12. The column channel and the output's
registers kept the stage numbers they had before the row allocator took a
second cycle, so from ``til_col_*_s8`` on a suffix is one less than its edge.

.. list-table:: Zero-load pipeline
   :header-rows: 1

   * - edge
     - unit
     - register
   * - 1
     - input port
     - ingress register
   * - 2
     - input port, route
     - CRC, buffer write, table read
   * - 3
     - route
     - candidates, legality filter, selection and escalation
   * - 4
     - input port
     - list append
   * - 5
     - input port
     - read scheduling, read register (``lst_out_*_s5``)
   * - 6
     - input port
     - header copy, header rewrite, row bus register (``inp_row_*_s6``)
   * - 7
     - tile
     - row pool write, queue pick (``pick_*_q``)
   * - 8
     - tile
     - second check, column arbitration, pool pop and read
   * - 9
     - tile
     - column channel register (``til_col_*_s8``)
   * - 10
     - output port
     - column pool write or bypass, VC allocation
   * - 11
     - output port
     - column arbitration, pool read
   * - 12
     - output port
     - output register (``rvr_out_flit_*``)

The output registers its credit channel and ``rvr_link_up`` once before use,
which adds one cycle to the link credit loop, and returns a column pool credit
two cycles after the pop. The row and column credit loops through the tile are
counted under Credit loops in the tile section below.

Each unit keeps its share: the input port 6 edges from its pins to
``inp_row_*_s6``, the tile 3 edges from ``inp_row_*_s6`` to
``til_col_*_s8``, and the output 3 edges from ``til_col_*_s8`` to the pins.
Empty lists and column pools are bypassed so the budget holds at zero load.
At the input a header at an idle input is sent from a copy of the header
instead of the SRAM (see Read pipeline), and a flit read from the SRAM
reaches the row bus register one edge later.

Unit interfaces
---------------

The units and their connections are fixed by the port lists below. Widths use
the names of ``rvr_defs.vh`` and ``rvr_sizes.vh``. ``[N]`` means a vector with
one bit (or field) per member, packed as ``[i*W +: W]``.

Input port ``rvr_inport #(RADIX, BUF_FLITS)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per port. It contains the ingress stage, CRC and framing checks, the
buffer, the packet lists, the read scheduler, the discard path, fillers,
the header rewrite, credit return and the per-VC packet counts. It
instantiates its own ``rvr_route``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronized reset
   * - ``cfg_port_id``
     - in
     - PORT_BITS
     - this port's number, tied to a constant by ``rvr_router``
   * - ``rvr_link_up``
     - in
     - 1
     - this port's link state
   * - ``rvr_in_flit_valid``, ``_data``, ``_vc``, ``_head``, ``_tail``, ``_pool``, ``_stomp``
     - in
     - 1, FLIT_BITS, VC_BITS, 1, 1, 1, 1
     - receive flit channel (pins)
   * - ``inp_crd_valid_q``, ``inp_crd_vc_q``, ``inp_crd_pool_q``, ``inp_crd_count_q``
     - out
     - 1, VC_BITS, 1, CRD_COUNT_BITS
     - credit channel (registered, to pins)
   * - ``inp_vc_empty_q``
     - out
     - VCS
     - VC-empty vector (registered, to pins)
   * - ``inp_row_valid_s6``
     - out
     - 1
     - a flit on this input's row bus lane
   * - ``inp_row_data_s6``
     - out
     - FLIT_BITS
     - flit, header already rewritten
   * - ``inp_row_col_s6``
     - out
     - TILE_BITS
     - tile column of the output (the tile that takes the flit)
   * - ``inp_row_orow_s6``
     - out
     - TILE_BITS
     - tile row of the output (its column channel inside the tile)
   * - ``inp_row_vc_s6``
     - out
     - VC_BITS
     - input VC (row pool queue)
   * - ``inp_row_level_s6``, ``inp_row_class_s6``
     - out
     - 2, 2
     - level of the next hop and traffic class (``inp_row_col_s6``, ``inp_row_orow_s6``, ``inp_row_level_s6`` and ``inp_row_class_s6`` are driven on every flit of a packet)
   * - ``inp_row_head_s6``, ``inp_row_tail_s6``, ``inp_row_stomp_s6``
     - out
     - 1 each
     - framing; stomp only on a tail
   * - ``inp_row_pool_s6``
     - out
     - 1
     - row pool credit used by this flit (0 reserved for the VC, 1 shared)
   * - ``til_rcrd_valid``, ``til_rcrd_vc``, ``til_rcrd_pool``
     - in
     - [TILE_DIM] of 1, VC_BITS, 1
     - one row pool credit per cycle from each tile of this row, index = tile column
   * - ``dep_all``, ``dep_c0``
     - in
     - [VCS] of PORT_BITS+1
     - per input VC, the number of this input's packets (all classes; class 0 only) whose departure was reported this cycle
   * - ``cfg_own_group``, ``cfg_own_router``
     - in
     - 10, 5
     - own numbers
   * - ``cfg_port_role``
     - in
     - [RADIX] of 2
     - role of every port (candidate hop types; this port's own role)
   * - ``lnk_usable``
     - in
     - RADIX
     - candidate mask (usable ports without a pending role change)
   * - ``lnk_version``
     - in
     - VERSION_BITS
     - route version
   * - ``cfg_hop_limit``
     - in
     - 4
     - largest hop count accepted
   * - ``cfg_rsv_vc``
     - in
     - VCS
     - this port's reserved VC set (sampled at the advertisement)
   * - ``cfg_bank_state``
     - in
     - [BANKS] of 2
     - bank states
   * - ``cfg_tbl_wr_valid``, ``_sel``, ``_bank``, ``_index``, ``_data``
     - in
     - 1, 2, 1, 10, TBL_DATA_BITS
     - table write broadcast (registered in ``rvr_ctrl``)
   * - ``cfg_tbl_rd_valid``, ``_sel``, ``_bank``, ``_index``
     - in
     - 1, 2, 1, 10
     - table read request (only port 0's answer is used)
   * - ``rte_tbl_rd_valid_q``, ``rte_tbl_rd_data_q``
     - out
     - 1, TBL_DATA_BITS
     - read-back answer, a fixed number of cycles after the request
   * - ``rte_init_done_q``
     - out
     - 1
     - group tables cleared after reset
   * - ``inp_ing_evt_valid_q``, ``inp_ing_evt_code_q``
     - out
     - 1, EVT_BITS
     - ingress event (overflow, framing, stomp arrived, fill)
   * - ``inp_rd_evt_valid_q``, ``inp_rd_evt_code_q``
     - out
     - 1, EVT_BITS
     - read-side event (drop reasons, CRC stomp, reroute)
   * - ``rte_evt_valid_q``, ``rte_evt_code_q``
     - out
     - 1, EVT_BITS
     - route event (restamp, non-minimal decision)
   * - ``cfg_class_mode``, ``cfg_class_bias``
     - in
     - [4] of 2, [4] of 8
     - class modes (class 0 field zero) and UGAL biases
   * - ``cfg_hint_age``
     - in
     - 12
     - lifetime of a stored hint
   * - ``rte_occ_bc_q``
     - in
     - [RADIX] of [4] of 2
     - occupancy level of every output and class
   * - ``rte_hint_bc_q``
     - in
     - [RADIX] of [16] of 2
     - hint vector stored at every input
   * - ``inp_hint``
     - out
     - [16] of 2
     - this input's stored hints, 0 where expired

Each list keeps its head packet and its second packet in registers (the
port, level, routing word, tag, drop reason, pool, class and length). When the
scheduler picks a head's tail, the second packet becomes the head at that
clock edge and the descriptor of the third is read from the descriptor store
in the same cycle, so it is in the second-packet registers one cycle later.
One list can therefore send a one-flit packet every cycle. A packet that
arrives for an empty list, or for a list that holds only its head, goes
straight into the registers. Behind that, every packet links to the next one
of its list (``pkt_next_q``, indexed by header slot). We write a link only
when the list's tail is its second packet or a later one, because the head's
header slot may already have been freed and handed to a packet of another
list. The links out of the second and later packets are therefore safe to
read. The cost is a second set of head registers per list, 84 flops each with
the slot and the link of the third packet. A radix-64 input has 108 lists,
which gives 9,072 flops, and with the remap fence fields of the head and
second packet of the 12 ordered lists (1,656 flops, with 64-bit targets) and
the descriptor read stage (17 flops) about 10,700 flops per input.

Each list also keeps the sideband of its read slot in flops: the tail,
stomp, CRC and cut bits, the next slot and its valid bit. The buffer's
sideband is read only in the cycle after a list moves to a slot. The buffer
has two lookup ports for this, a read port for the list granted in the cycle
before (its next flit, or the header of its second packet) and a head port
for a list that took a new head by an append to an empty list or by a
re-route pop. In that cycle the list uses the lookup result, and from the
next cycle on its copy. The writer can still link a next flit to the slot or
mark it cut, so the copy takes the link and cut events of every cycle, and a
waiting head that the writer wakes takes the new flit's sideband from the
link event itself. The copy therefore always equals what a lookup of the
slot would return in that cycle. For example, a one-flit packet appended to
an empty list at edge 4 is looked up on the head port in cycle 4, picked in
the same cycle with the lookup's tail bit, and the list's next packet, if
any, is looked up on the read port in cycle 5. The copy, the two lookup
flags and the usable flag are 17 flops per list, 1,836 per input at radix 64.

The pick of a list is the long path of the input port. The eligibility of
every list is worked out from flops (its usable flag, credits, fences, the
read state and the kept-off banks), the 108-list arbiter picks, and every field of the granted list,
its tail flag among them, is an AND-OR of the one-hot grant. Each list takes
the advance from its own grant bit and tail flag, and the decisions that
depend on the advance (the appended packet's place, the second packet's
descriptor load, the packet count) are worked out in the list for both
outcomes and selected last, so no decision of the grant fans out to every
list. A re-route pop reaches its list already refused when a tail is
granted in the same cycle. The grant ends in the read register, and the
SRAM read follows in the next cycle (see Read pipeline below).

Each list is a module of its own, ``rvr_inport_list``, which the list
manager ``rvr_inport_lists`` instances once per list (60 lists at radix 16,
108 at radix 64). A list module holds the head and second packet's
registers, the read position, the packet count, the sideband copy and the
ready, re-route, started, discard and bad flags, and it works out its own
eligibility, tail flag and advance from them. The list manager keeps what
the lists share: the arbiter, the AND-OR selects of the granted list, the
packet links and CRC flags per slot, the descriptor read of the third
packet, the class 0 fence and session state per VC, and the row credits.
It decodes the list number of every append, update, mark, pop and
descriptor load into one enable per list. The remap fence of each class 0
list is a module of its own too, ``rvr_inport_fence``, instanced once per
VC. It holds the fence flag, fence VC and target of the head and second
packet and compares the head's target with the gone count. A class 1-3 list sends to one tile
column, so it gets only that column's credit flags and link states. A class 0
list gets those of every column, because its column is that of its head.

The scheduler interleaves lists flit by flit, with one exception. A tile's
row pool queues an input's flits by VC alone, and a column lane carries one
packet from header to tail, so two packets of one input VC that are open
toward one column at the same time would share one queue, and each could
wait behind the other's flits for a lane the other holds. Only the class 0
list of a VC and the class 1-3 list of that VC and column can meet this way,
because two class 1-3 lists of one VC go to different columns. A list is
therefore granted for a header only while the other kind of list of its VC
has no packet open toward its column. Open means started (``rd_started_q``,
set at the edge after the header's grant and cleared at the edge after the
tail's) and not a discard, because a discarded packet never reaches the row
bus. A discard start is never held back. The header copy and the fillers
send granted flits in grant order, and the re-route engine moves only heads
that have not started, so every writer of the row bus keeps the rule. A row
pool queue then holds whole packets with at most one open packet behind
them, and a packet that holds a lane has the rest of its flits either at the
head of its queue or still in its own open list, which the queue's reserved
row credits let it send. For a class 1-3 list the gate is a column compare
with the class 0 head's column, and for a class 0 list a select of its VC's
open flags by its head's column. Both come from flops and sit beside the
head-column credit select ahead of the arbiter.

The gate has a cost. The class 0 list is ordered across columns, so while a
class 1 packet of VC v is open toward column c, every class 0 packet of v
waits behind a class 0 head for column c, including those for idle columns.
A held list requests in the cycle after each tail of the list that holds it,
when that list's wait count starts again at zero, so after AGE_T3 +
NLISTS - 1 such packets at most (51, 75 and 123 at radix 4, 16 and 64) it is
the oldest request and wins. The case of two inputs of one switch row
sending classes 0 and 1 on one VC to one global port is ``vc_class_mix`` in
``make test-top``, and one input sending both kinds on one VC toward one
column, with the wait on the gate measured, is ``vc_mix`` in ``make
test-inport``.

The usable flag of each list is registered from the live mask. It is worked
out from next cycle's head (the head, the second packet, a descriptor read or
an append) and ``lnk_live``, so the lists see the live mask one edge later
than the route lookups. The interface does not fix this cycle at the pins.
Whether a waiting packet is routed again depends on the cycle in which its
header enters the switch, which no pin shows (Requests that meet), and a
header that enters the switch in the extra cycle leaves on the old output or
is dropped there as ``DROP_LINKDOWN``, as the interface allows for a packet
already in the switch. The latency is not touched, because the flag of an
appended head is worked out in the append cycle from its descriptor, so a
header appended at edge 4 is still picked in cycle 4. A re-route starts one
cycle later, and
``make test-inport`` case ``reroute_rate`` takes 100 cycles for 48 re-routes
where it took 99.

A re-route pop waits while a packet is appended to an empty list, because
both need the head port. The engine already holds a pop until it is
accepted, and re-route results are appended to non-empty lists in the common
case, so this costs a cycle only when the two meet.

The re-route engine marks a head whose output has left the live mask
(``lnk_live_q``, see Port roles and disables) and reads
its descriptor in the same cycle, holds it one cycle and issues it into the
route pipeline in a cycle in which no new header arrives. It marks the next
head in the cycle in which it issues, so it sends a re-route every second
cycle while no header arrives. The request carries the packet's list, slot,
pool and fence target through the pipeline, so several re-routes can be in
flight. A class 1-3 head leaves its list in the cycle after its header is
fetched and joins its new list with the result. A class 0 head stays in
place and is marked until its result arrives.

.. list-table:: Single-flow and re-route figures of the input port (RADIX 4, 128 flits)
   :header-rows: 1

   * - figure
     - measured
     - make target
   * - one VC to one output, 40 back-to-back packets of each length from 1 to 9 flits, classes 1 and 0
     - 1.000 flits per cycle at every length and in both classes
     - ``make test-inport`` (``rate``)
   * - 48 one-flit packets of every VC and class held toward one port, which becomes unusable
     - all 48 routed again, the last result 100 cycles after the mask change (the test allows 104)
     - ``make test-inport`` (``reroute_rate``)

Read pipeline
^^^^^^^^^^^^^

A flit takes three cycles from its pick to the row bus. In the pick cycle
the arbiter grants a list, the list advances, the row credit is spent, and
the granted list's fields and slot are loaded into the read register
(``lst_out_*_s5``, with the slot in ``lst_free_slot``). In the next cycle
the read register drives the SRAM address of its bank, frees the slot to
the bank's free list and returns the input credit (``lst_free_valid``,
``lst_ret_*_q``). In the third cycle the flit comes out of the SRAM into
the output stage of ``rvr_inport`` (``rdo_*_q``), the header's routing word
is rewritten and the row bus register (``inp_row_*_s6``) is loaded. No
macro address, bank choice or free list waits for the grant. The list side
is what it was with the read in the pick cycle, so one list can still be
picked in every cycle and a single flow streams at one flit per cycle.

On this path a header that arrives at an idle input would leave one cycle
late. The buffer therefore keeps a copy of one header flit with its slot
(``hdr_copy_*_q`` in ``rvr_inport_buf``). The copy is loaded on the buffer
write of a header (after the ingress checks) while the copy is empty, and
it is emptied when its slot is freed, so while it is full its slot holds
exactly that header. When the read register holds the copied slot and the
output stage holds no flit, the flit goes from the copy straight into the
row bus register, one cycle ahead of the SRAM, and the SRAM is not read. A
filler takes the same early path, because its data is zero. At an idle
input nothing else is buffered, so the copy holds the arriving header and
the output stage is empty. The early path is taken only when the output
stage is empty, so two flits never meet at the row bus register and the row
bus carries the flits in the order of their picks. The valid flags of the
read register, the output stage and the copy are reset.

.. list-table:: Read pipeline of the input port, with cycle g the pick
   :header-rows: 1
   :widths: 10 45 45

   * - cycle
     - flit from the SRAM
     - flit from the header copy, or a filler
   * - g
     - arbiter, list advance and row credit, read register loaded
     - as for the SRAM
   * - g + 1
     - SRAM read from the read register, slot freed, input credit returned
     - row bus register loaded from the copy (or with zeros), slot freed, input credit returned
   * - g + 2
     - SRAM data, header rewrite, row bus register loaded
     - on ``inp_row_*_s6``
   * - g + 3
     - on ``inp_row_*_s6``
     -

For example, a 3-flit packet (H, B, T) that reaches an idle input has H on
the pins in cycle 0. H is in the ingress register at edge 1, written and
copied at edge 2, routed at edge 3 and appended at edge 4, picked in cycle 4
and in the read register at edge 5, and it is sent from the copy onto
``inp_row_*_s6`` at edge 6. B is on the pins in cycle 1, written at edge 3
and picked in cycle 5, and it is read from the SRAM and on the row bus at
edge 8, T at edge 9. The header keeps the 6 edges of the budget, and the
flits behind it leave one cycle later than a header would.

A discarded flit also passes through the read register, which frees its slot
and returns its credit in the cycle after the pick, with no SRAM read. A
filler returns its credit there too, and frees no slot. The ordering unit
counts a class 0 launch (``lst_c0_launch_s5``) in the cycle in which the
read register sends the header, which is the cycle after the pick unless
the register holds. Drop and CRC stomp events are registered from the pick
as before. A launch therefore always reaches the ordering unit before the
drop of a discard picked after it, because no list is picked while the
read register holds. Fences, the re-route pop, the descriptor load and the
packet counts stay in the pick cycle.

Forced bank
^^^^^^^^^^^

A write goes to the emptiest bank that the read register does not read in
that cycle, and into the bank it reads only when the other three are full.
The bank of the read is a flop, so the write's choice no longer waits for
the arbiter. When the other three banks are full and a flit is in the
ingress register (``buf_force_valid``), the write must take the last open
bank (``buf_force_bank``).

The lists keep off that bank a cycle ahead. The buffer registers a flag per
bank for one free slot or none, and a bank is kept off (``buf_keep_off``)
while a write was done in the cycle before and the other three banks all
have that flag. A list whose read slot is in a kept-off bank does not
request. If any other bank has two free slots or more, it is still open in
the next cycle, because one write takes one slot a cycle, so the list's
bank cannot be the only open one when its read is issued. Lists of the
other banks go on, so the forced condition ends as soon as one of them is
read. The write of the cycle before stands for the write of the next one,
which only the pins know. The keep-off does not wait for a write that may
never come, so it cannot keep every list off for good.

A burst of writes that starts right after a list of the last open bank was
picked still meets its read. The read register then holds its flit for
that cycle (``lst_rd_hold``): it issues no read, frees no slot, returns no
credit and sends nothing. The hold is taken from the buffer's write enable,
so a stray flit or a flit of a packet dropped for overflow, which is never
written, does not hold the read. While the read register may hold, no list
is granted (``rd_forced`` in ``rvr_inport_lists`` gates the arbiter's
requests). That gate is worked out from the ingress
valid flag, because the write enable comes too late for the requests, so
it can cost a pick in a cycle in which the read then goes ahead. The held
slot stays allocated, so the write never takes it, and its credit waits
with it, which keeps credits, buffered flits and flits in flight equal to
the buffer depth. The hold lasts while the writes go on, at most until the
last open bank fills or the sender runs out of credits, and reads of the
other banks wait for it.

The address of each bank's macros is a two-way select between the read
register's index and the bank's next free index, which is read from the
free list's flops. The select is the bank's read flag, worked out from the
read register, the output stage flag, the copy compare and the hold. The
arbiter and the grant's selects no longer reach a macro address, and the
ingress checks reach it only through the hold, in one gate.

Why this cut
^^^^^^^^^^^^

We chose this cut over two others. Granting a header that reaches an empty
list on a short path of its own, in its append cycle, would also keep the
6 edges and move the whole packet a cycle earlier, but it needs a second grant
into every list's append logic, with the head's sideband, credits, class 0
fences and session state worked out a cycle early for the appended
descriptor. A pre-selection per group registered a cycle ahead leaves the
final pick and its select in front of the macros. The copy costs 522 flops
and one 512-bit select in front of the row bus register.

With the step figures of the third synthesis run (eligibility 590 ps,
arbiter 830 ps, one-hot select 460 ps, about 50 ps a gate level elsewhere),
the pick cycle ends at the read register at about 1,930 ps from a list's
column flop, against the 2,814 ps that ran on into the macros. Its longest
path is now the list advance. From the tail flag's one-hot select the
advance, the place of the packet appended in that cycle and the list's
write enable take about 200 ps, and the keep-off adds about one gate to the
eligibility, which gives about 2,180 ps against 2,272 ps. The re-route pop
into the list counts is about as long. The write's bank choice, which the
third attempt's count put at 2,160 ps behind the grant, now starts from the
read register. These are counts from the RTL, and the figures measured
since are in the timing notes (Failing paths).

Route lookup ``rvr_route #(RADIX)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per input port, instantiated by it. It takes one header per cycle with no
stall and answers exactly two cycles later. Its ``cfg_port_id`` input comes
from the input port's.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``inp_rte_valid_s1``
     - in
     - 1
     - a header to route (new, or a re-route of a waiting packet)
   * - ``inp_rte_hdr_s1``
     - in
     - 64
     - header bits 63:0 as received (invariant part and routing word)
   * - ``inp_rte_reroute_s1``
     - in
     - 1
     - the header is a re-route (no restamp event is counted twice; the misroute and hop-limit checks are not repeated)
   * - ``rte_res_valid_s3``
     - out
     - 1
     - result of the request made two cycles earlier
   * - ``rte_res_port_s3``
     - out
     - PORT_BITS
     - chosen output
   * - ``rte_res_level_s3``
     - out
     - 2
     - level of the hop
   * - ``rte_res_drop_s3``, ``rte_res_reason_s3``
     - out
     - 1, EVT_BITS
     - contained, with its event code
   * - ``rte_res_rw_s3``
     - out
     - 32
     - routing word to write on the read path
   * - ``rte_res_version_s3``
     - out
     - VERSION_BITS
     - route version used by the decision
   * - ``rte_res_same_s3``
     - out
     - 1
     - the decision is bank-free: a drop, or a checked class 0 decision for which the two banks do not find candidates on different ports; 0 for a forwarded decision that is not checked (see Bank check under Class 0 ordering inside the router)
   * - ``cfg_class_mode``, ``cfg_class_bias``, ``rte_occ_bc_q``, ``rte_hint_bc_q``
     - in
     - 
     - as listed for the input port
   * - config, table and event ports
     - 
     - 
     - as listed for the input port

A request registered in cycle 1 (``_s1``) is answered by registers loaded at
the end of cycle 3 (``_s3``), so the input port appends the packet in cycle 4.
The first cycle reads the group table and works out the bank, the table, the
hop-limit and misroute checks and a legal-hop bit per port, and costs the
Valiant candidates of a source decision. The second filters and costs the
candidates, chooses one, rewrites the routing word and registers the result.
Beside the choice, the second cycle also sorts the candidates that escalation
allows into switched-off ports and others, from the role of each candidate's
port and three escalation bits registered in the first cycle. A drop takes
``DROP_DISABLED`` from that sort, and the found bit of the choice joins it
only at the last gate. The Valiant candidates take no part in it.
A ``RESTAMP`` or ``NONMIN`` event comes out in the same cycle as its result. On a
drop the port, level and routing word carry no meaning, and on a forward the
reason is ``EVT_NONE``. A table read-back is answered two cycles after
``cfg_tbl_rd_valid``.

The choice among the legal candidates is made by ``rvr_route_adapt`` (see
Adaptive selection below). In deterministic mode it starts at the candidate
named by the XOR of the ten 2-bit slices of the destination and takes the
first legal candidate going round in order.

Tile ``rvr_tile #(RADIX)``
~~~~~~~~~~~~~~~~~~~~~~~~~~

TILE_DIM by TILE_DIM tiles. The tile at row ROW and column COL takes the row
bus lanes of the inputs ``ROW*TILE_DIM + i`` and drives one column channel to
each output ``j*TILE_DIM + COL``. ROW and COL arrive on the tie-off inputs
``cfg_tile_row`` and ``cfg_tile_col`` (TILE_BITS each), which ``rvr_router``
ties to constants. It holds one row pool per input lane, queued by input VC,
and one column channel per output, which carries at most one packet per
(class, level) at a time, header to tail, with flits of different (class,
level) interleaved.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``inp_row_*_s6``
     - in
     - [TILE_DIM] of each row lane field
     - the row bus lanes of this row; the tile takes flits with ``inp_row_col_s6 == cfg_tile_col``
   * - ``til_rcrd_valid_q``, ``til_rcrd_vc_q``, ``til_rcrd_pool_q``
     - out
     - [TILE_DIM] of 1, VC_BITS, 1
     - row pool credit to input lane i
   * - ``til_col_valid_s8``
     - out
     - [TILE_DIM]
     - a flit on the column channel to output j
   * - ``til_col_data_s8``
     - out
     - [TILE_DIM] of FLIT_BITS
     - flit
   * - ``til_col_head_s8``, ``til_col_tail_s8``, ``til_col_stomp_s8``
     - out
     - [TILE_DIM] of 1
     - framing
   * - ``til_col_ql_s8``
     - out
     - [TILE_DIM] of 4
     - column pool queue, class*3 + level
   * - ``til_col_pool_s8``
     - out
     - [TILE_DIM] of 1
     - column pool credit used (0 reserved for the queue, 1 shared)
   * - ``til_col_inport_s8``, ``til_col_invc_s8``
     - out
     - [TILE_DIM] of PORT_BITS, VC_BITS
     - input port and input VC of the packet (for the departure notice)
   * - ``out_ccrd_valid_q``, ``out_ccrd_ql_q``, ``out_ccrd_pool_q``
     - in
     - [TILE_DIM] of 1, 4, 1
     - column pool credit from output j for this tile row's pool

The row allocator is separable and takes two cycles. In the first, each row
pool picks one of its eligible queues and registers the pick. In the second,
each column channel picks one of the registered picks that target it, after
every pick has been checked again against that cycle's lanes, turns and
credits, and the winners pop. A queue head is eligible when it holds a column
pool credit for its (output, class, level), reserved or shared, and either its
packet already owns the column channel's lane for that (class, level) or the
flit is a header and the lane is free for it. While a pool's pick waits, its
queue offers the entry behind the head, so one queue can pop every cycle. A
pick that loses to another pool is held, and a pick that fails the second
check is dropped and the pool picks again.

The allocator reads the row pools' stored entries and the row bus, not the
head view that a pool builds with the write of the cycle. Each pool gives it
the head of every queue and the entry behind it as they stand in the pool's
registers (``stored_head_*`` and ``stored_second_*`` of ``rvr_pool``), and the
allocator takes the row bus lane of each pool itself. It matches the tile
column and maps the flit's (class, level) to its lane on its own gates, and it
checks the flit once per pool against the lanes, turns and credits, beside the
checks of the stored entries. The entry a queue offers is its stored entry,
or the row bus flit when the flit is written to the place of that entry,
which is an empty queue, or the queue of the waiting pick while that holds
its head alone. For example, a header that arrives for the empty queue of VC 5
is offered by that queue in the cycle of its write, with the lane and credit
check of the row bus flit, and from the next cycle on as the queue's stored
head. A row bus flit written to an empty queue also counts among the heads
that wait for the lane of another pool's pick. This keeps the pool's write
enable, which drives its whole write side, and its head view off the pick
path, and the cycle behaviour is the same as with the head view. The pool's
head view outputs are left open in the tile, and the output port's column
pools use them.

.. list-table:: Row allocator inputs from the pools and the row bus
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``til_head_valid``, ``til_head_head``, ``til_head_tail``, ``til_head_orow``, ``til_head_ql``
     - [TILE_DIM x 12] of 1, 1, 1, TILE_BITS, 4
     - stored head of each row pool queue, index pool*12 + VC, valid while the queue holds a flit
   * - ``til_second_valid``, ``til_second_head``, ``til_second_tail``, ``til_second_orow``, ``til_second_ql``
     - [TILE_DIM x 12] of 1, 1, 1, TILE_BITS, 4
     - stored entry behind that head, valid while the queue holds two flits or more
   * - ``inp_row_valid_s6``, ``inp_row_col_s6``, ``inp_row_vc_s6``, ``inp_row_orow_s6``, ``inp_row_class_s6``, ``inp_row_level_s6``, ``inp_row_head_s6``, ``inp_row_tail_s6``
     - [TILE_DIM] of the row lane fields
     - the tile's row bus inputs, one lane per pool
   * - ``cfg_tile_col``
     - TILE_BITS
     - the tile's column, for the column match of the row bus flit

Each pick is registered more than once. The pool's own copy (``pick_*_q``)
feeds its first check and the lane-turn update. Every column arbiter also
keeps a copy of each pool's pick, a bit that says the pick is for that column
channel (``pick_at_q``) and the pick's lane (``pick_lane_q``). A column
arbiter checks each pool's pick against its own 12 lanes and its own credit
counters, selected by its copy of the lane, so no register drives the lane
select of every column channel. The copies are loaded with the pick and
cleared when it is dropped. When a pick pops and the next one is loaded in the
same cycle, the load wins, as it does for the pick itself. A copy that says a
pick is for column j therefore exists exactly when the pool holds a pick for
output row j (``a_pick_copies`` in ``rvr_tile_alloc_chk``).

The allocator is built from two kinds of module, split where the pick is
registered. Each row pool has an ``rvr_tile_alloc_pool`` with the first check,
the queue arbiter, the registered pick and its column copies, and the heads
that wait for the pick's lane. One ``rvr_tile_alloc_columns`` holds the second
check, the column arbiters, the pops and the lane, turn and credit registers
of every column channel, and ``rvr_tile_alloc`` only wires them. A pool module
sees the heads and row bus lanes of all pools in circular order from its own,
so its own pool is pool 0 inside it and the four instances are the same
module. For example, pool 2 of a radix-16 tile sees pools 2, 3, 0 and 1. It
gives the next holder of its pick's lane as a one-hot vector in that order,
which the wiring maps back to pool numbers. The column module decodes the
holder pool of every lane turn for the first checks (``turn_mine``), and each
pool module decodes the arriving reserved credits itself.

The column grant pops the pool in the same cycle. The queue's head and second
entries move up, the register file is read at the popped slot, and the row
credit and launch registers are loaded. The pool's queue counts and its free
slot list take the pop one cycle later, from a registered pop (``rvr_pool``
with ``POP_STAGE`` 1). A count takes the write of its cycle and the pop held
from the cycle before, and in that cycle the pool reads the count of the
popped queue as the registered count less one for its empty, one-entry and
two-entry tests. The stored head and second flags that the allocator reads are
registers of their own, set from the pop and write of their cycle, so the
stored entries that the allocator sees are the same as before in every cycle.
A popped slot returns to the free list one cycle later than the pop, which no
write can notice, because the flit that the slot's row credit allows reaches
the pool four cycles after the pop at the earliest. The output port's column pools keep
``POP_STAGE`` 0.

.. list-table:: Tile cycles of one flit at zero load
   :header-rows: 1
   :widths: 8 52 40

   * - edge
     - step
     - registered at the end of the cycle
   * - 7
     - row pool write, first check of the entry each queue offers, queue pick
     - ``pick_*_q``, the column copies ``pick_at_q`` and ``pick_lane_q``
   * - 8
     - second check of each pick by each column arbiter from its own copy and the arriving column credits, column grant, pop (head and second entries move up, register file read)
     - lane, turn and credit state, ``til_rcrd_*_q``, ``launch_*_s7``, the pool's registered pop
   * - 9
     - the pool's queue count and free list take the registered pop, the flit and its sideband are selected by ``launch_pool_s7``
     - ``til_col_*_s8``, the pool's queue counts and free list

Credit loops
^^^^^^^^^^^^

A reserved credit lets a VC send one flit per cycle alone only if the reserve
covers the whole loop, from the cycle a credit is spent to the first cycle it
can be spent again. Otherwise a VC whose pool has no shared space left, because
blocked VCs hold it, sends ``reserve / loop`` flits per cycle at best. The
column loop loses one cycle more, as shown below.

The row loop runs from the input's list grant that spends a credit to the
first grant that can spend it again. Counted from the RTL, with cycle 0 the
grant of a flit that is read from the SRAM:

.. list-table:: Row credit loop
   :header-rows: 1
   :widths: 10 20 70

   * - cycle
     - unit
     - step, registered at the end of the cycle
   * - 0
     - input port
     - list grant checks ``row_rsv_q`` and spends the credit, read register ``lst_out_*_s5``
   * - 1
     - input port
     - SRAM read from the read register
   * - 2
     - input port
     - buffer data and header rewrite, row bus register ``inp_row_*_s6``
   * - 3
     - tile
     - row pool write, and the queue pick checks the flit from the row bus fields (``pick_*_q``)
   * - 4
     - tile
     - second check, column grant and pop, row credit register ``til_rcrd_*_q``
   * - 5
     - input port
     - credit on the row wires, ``row_rsv_q`` counts it
   * - 6
     - input port
     - the credit can be granted again

The row credit is registered from the column grant, not from the pool's
registered pop (see Tile), so the pop stage does not move it. The row loop is therefore six cycles, and five for a flit sent from the
header copy, which skips cycle 2. The row pools reserve ``ROW_POOL_RSV`` = 5
flits per VC, one less than the loop. A reserve of six would need 72 flits
for the 12 VCs of a 64-flit pool. So a VC whose pool has no shared space
left, because blocked VCs hold it, sends five flits in six cycles. For
example, VC 3 of input 5 streams to one tile column while the other VCs of
that input have filled the pool's shared space with packets whose outputs
are stalled. VC 3 spends its five reserved credits in cycles 0 to 4 and gets
the first one back for cycle 6, so it waits in cycle 5. A single flow is not
limited this way, because the 4 shared flits of its pool cover the sixth
cycle. The loop grew by the SRAM read cycle of the input's read pipeline (see
Read pipeline in the input port), and it is listed in the known issues.

We kept the reserve rather than shorten the loop, because each cycle of the
loop is a register that a long path needs. Cycle 4 cannot go without sending
the credit straight from the column grant, the end of the tile's longest
path, across the row to the input. Cycle 5 could go if an arriving credit
counted in the same cycle at the input, but that puts the row wires into the
list requests in front of the input's 108-way arbiter, which is the input's
long path. Cycle 1 is the cut that the input port needs to meet 450 MHz.
The input's 3-bit reserved counters hold 5, and the tile keeps no row credit
state. One VC can keep at most 9 flits of a pool, which matters only while
its column is slow, and then the input's scheduler sends other lists instead.
Because the row credits are counted per flit, a packet does not need to fit
in the pool. The tile checker (``a_row_credits_kept`` in ``rvr_tile_chk``)
counts the flits of every row pool by the credit they used and fails when a
VC holds more than ``ROW_POOL_RSV`` reserved flits or the pool more than its
shared space.

The column loop runs from the tile's second check that spends a reserved
column credit to the first second check that can spend it again. Its length
depends on the flit. The output port grants an arriving header its output VC
in its write cycle only when the VC is free and holds credits for a packet of
the maximum length (see Three sources of grants in the output port). Any other
header is granted a cycle later from the registered head view, and its column
arbiter can pick it only after that grant. Counted from the RTL, with cycle 0
the second check:

.. list-table:: Column credit loop
   :header-rows: 1
   :widths: 10 20 70

   * - cycle
     - unit
     - step, registered at the end of the cycle
   * - 0
     - tile
     - second check takes the credit, column grant and pop, launch register ``launch_*_s7``
   * - 1
     - tile
     - column channel register ``til_col_*_s8``
   * - 2
     - output port
     - column pool write, registered head view ``hq_*_q``
   * - 3
     - output port
     - a header that was not granted on its arrival is granted its output VC from the head view, winner register. A body flit, or a header granted on its arrival, is picked and popped here instead, and every later step comes one cycle earlier.
   * - 4
     - output port
     - column arbiter picks the header through the pending grant and pops it, pool output register
   * - 5
     - output port
     - credit register ``out_ccrd_*_q``, loaded from the pool output register
   * - 6
     - tile
     - both checks count the credit on ``out_ccrd_*_q`` as held, the second check can spend it, and ``rsv_credit_q`` counts it unless it is spent

The loop is therefore five cycles for a body flit and six for a header that
waits for its grant. A lane's reserved credit is held in a cycle when its
counter is above zero or a reserved credit for that lane arrives on
``out_ccrd_*_q`` in that cycle. The counter takes the arrival and the take of
the cycle together, so it never wraps. Counting the arrival takes one cycle
off the loop. The column pools reserve ``POOL_RSV`` = 5 flits per (class,
level) queue, which leaves 4 shared flits of a 64-flit pool.

The first check does not wait for its own credit either. It reads the held
credits as they stand before the second check of the same cycle takes its
credit, because it assumes the waiting pick wins. In a stream of body flits
the counter of the lane stays at zero from cycle 5 on, and in every cycle the
credit of the flit spent five cycles earlier arrives. The first check picks
the next flit on that arrival, and the second check of the next cycle spends
the next arrival. For example, queue 0 of tile row 0 streams body flits to
output 0 while stalled queues of the same row hold the 4 shared flits. It
spends its five reserved credits in cycles 0 to 4 and the returning credits
from cycle 5 on, so it never waits.

The reserve does not cover the six-cycle loop, and such a header costs two
cycles, not one. Take a queue that sends one-flit packets, every flit a
header, on its reserved column credits alone, to a VC that never holds credits
for a 9-flit packet when its header arrives. It spends its five credits in
cycles 0 to 4. The first check of cycle 4 picks on the last of them, the
second check of cycle 5 finds no credit and drops the pick, and the first
check picks again on the arrival of cycle 6, so the credit of cycle 0 is spent
in cycle 7. Such a queue sends 5 flits in 7 cycles (0.714 flits per cycle), at
every radix. For example, input 1 keeps 9-flit packets of classes 2 and 3 in
the column pool of tile row 0 at output 1, because the next router keeps their
flits, and input 0, in the same tile row, streams one-flit class 1 packets to
output 1. The kept flits also fill the next router's shared space, so VC 3 of
output 1 has only its 9 reserved credits, some of them always in flight, and
no header is granted on its arrival. Output 1 sends runs of 5 flits with 2
idle cycles between them. A queue that still has shared column space, or whose
stalled neighbours sit in another tile row, is not limited this way.

A packet of several flits loses a cycle in the same way when its queue
restarts after a wait. In the example above with 9-flit packets on VC 3, the
next router leaves VC 3 only its 9 reserved credits, because the kept VCs hold
its shared space, so each header waits at the output for the credit of the
previous tail. Meanwhile the column pool fills with the header and 4 body
flits. The output pops those 5 flits in 5 cycles, and the first flit let in by
their credits arrives a cycle later, because the tile's pick was dropped
during the wait. The packets leave at 9 flits in 15 cycles (0.600), one cycle
more than the 14 that the next router's credits allow.

The switch test (``make test-switch``, case ``column_stream``) returns every
column credit at the timing of a body flit and has no downstream credits, so
its 1.000 flits per cycle is the tile's figure, not the router's.

The header loop is listed in the known issues. Both ways to cover it are
costly, and neither is built. A reserve of 6 would need a 128-flit column pool
(``rvr_pool`` takes power-of-two depths) for the 72 reserved flits of 12
queues. ``rvr_rf_1r1w`` maps 128 words to 8 ``fakeregfile_128x64`` (8.36 by
33.6 um, 2,247 um\ :sup:`2` per pool) instead of 8 ``fakeregfile_64x64`` (8.36
by 28.0 um, 1,873 um\ :sup:`2`), which is 374 um\ :sup:`2` more per pool and
about 0.19 mm\ :sup:`2` over the 512 column pools at radix 64. The pool's slot
sideband, links and free list double as well, about 2,900 flops per pool, or
about 1.5 million flops (0.43 mm\ :sup:`2` of ``DFFHQNx1`` alone) at radix 64.
A loop one cycle shorter could load ``out_ccrd_*_q`` from the output's pop
instead of from the pool output register. The register stays where the tile
reads it, so the tile's worst path, which starts at ``out_ccrd_ql_q``, does
not change. But the popped flit's column pool bit must then be selected from
the heads of all TILE_DIM x 12 queues (96 at radix 64) behind the output's
column arbiter, in a unit that misses 450 MHz by 89 to 123 ps, and that path
has not been timed. Dropping ``out_ccrd_*_q`` itself would put the output's
column arbiter in front of the tile's worst path, which already runs from that
register through the credit compare, the column arbiter and the pop.

The allocator checker keeps each counter between zero and its full value and
lets a reserved take at zero only with a reserved arrival for its lane
(``a_rsv_in_range``, ``a_rsv_not_negative`` and ``a_shared_in_range`` in
``rvr_tile_alloc_chk``), and the switch test counts the flits of every column
pool by the credit they used. One (class, level) queue of a tile row can keep
at most 9 flits of a column pool, which matters only while its output is slow.

Lane turns
^^^^^^^^^^

A lane is the (class, level) queue e = class*3 + level of one column channel
j. It is free for a header when no packet holds it and no other queue holds
its turn. Turns stop one input from keeping a lane for ever. Without them a
pool that streams packets of one input VC to one output hands the lane to its
own next header in the cycle after the tail, one cycle before any other pool
can see the lane free, so the header of another input that waits for the same
lane loses every race for as long as the stream lasts.

Each lane has a turn register (``lane_turn_q``) with a valid bit and the pool
and queue that hold the turn. It is written in the cycle in which the tail of
the packet that holds the lane is launched. The turn goes to the first queue
after the tail's own queue, in the circular order pool*QUEUES + queue, whose
head is a header for the same lane. When no other queue waits, no turn is set
and the lane is free for everyone, so the sending queue can follow its tail
with its next header in the next cycle as before. The turn is cleared when its
holder's header is launched. A single-flit packet does both in one cycle, and
the new turn is kept. Headers of other queues are neither eligible nor ready
on a lane whose turn they do not hold. The holder's header stays at the head
of its queue until it is launched, and it can only be launched on that lane,
so every turn is used.

The first stage must know whether a pick that is a tail leaves the lane to its
own queue. It takes the lane as free for the entry behind the tail only when
no other head of the tile is a header for that lane, which is the same set
that the turn is taken from in the cycle of the launch. Both are worked out
for each pool's registered pick from the pools' head registers, so the
compares run beside the arbiters, and only a TILE_DIM-to-1 select by the
column grant sits behind them. At radix 64 this costs 96 turn registers of 8
bits per tile and, per pool, 96 lane compares and a circular priority select
over the 96 heads, done as 8 selects of 12 queues and one of 8 pools. A lane handed over by turn is idle for one cycle more than one that
its own queue keeps, because the holder picks in the cycle after the tail.

Starvation bound
^^^^^^^^^^^^^^^^

Every arbiter (``rvr_arb``) ages a request with a wait counter that counts
while the request is asserted and not served, holds while it is low, and
clears when it is served. The age class steps at 4, 8 and 16 waiting cycles
(``AGE_T3`` = 16 is the last), and requests of the oldest class win, round
robin among equals. A request that stays asserted therefore sees at most
AGE_T3 + N - 1 grants to others before its own: 27 for the 12 VCs of an
output, 23 for 8 requesters and 111 for the 96 queues of a radix-64 column
arbiter.

A row-pool head gets its bound from the turns and the two arbiters together.
We count the cycles in which a head is *ready to go*: it is at the head of its
queue, its column pool holds a reserved credit for its lane, and it is a body
flit, or a header whose lane is free for it. In the other cycles the head
waits for the output to return credits or for the packet on its lane, and
neither is the tile's to bound. A head is launched before it has been ready
to go for

  HEAD_BOUND = 2 * (2*AGE_T3 + QUEUES*L + TILE_DIM) cycles,
  with L = AGE_T3 + TILE_DIM + 1,

which is 524, 576 and 680 cycles at radix 4, 16 and 64 (TILE_DIM 2, 4 and 8,
QUEUES 12). The derivation runs as follows.

1. A head that is ready to go stays eligible until it is launched, except in
   the case of step 4. A reserved credit of a lane is taken only by flits
   launched on that lane. While the head's own packet holds the lane, or the
   head holds the turn of a free lane, no other flit can be launched on it,
   so the credit stays, and the turn cannot move before its holder's header
   has been launched.
2. The pool arbiter's wait counter counts every cycle of a request, so a head
   that stays eligible is in the oldest age class after AGE_T3 cycles. From
   then on at most QUEUES - 1 other picks of its pool are accepted before its
   own (the round-robin part of the arbiter bound).
3. A pool accepts a new pick at least every L cycles while any of its queues
   is eligible. A registered pick that stays ready is granted by its column
   arbiter within AGE_T3 + TILE_DIM - 1 cycles, and the pool accepts its next
   pick in the same cycle. A pick that is not ready is dropped, and the empty
   slot is loaded in the next cycle. So the head's pick is accepted within
   AGE_T3 + QUEUES*L cycles, and because it stays ready it is launched within
   AGE_T3 + TILE_DIM more. Their sum is the bracket of HEAD_BOUND.
4. A header can be ready to go on a free lane that has no turn, and then
   another header may take the lane first. That ends the stretch, and from
   then on our header waits at every tail of the lane, so the lane always
   has a turn until our header has been launched. A header therefore has at
   most one such stretch, shorter than the bracket, and one stretch with its
   own turn, hence the factor of 2.

The turns also bound the wait for a lane in packets. A header gets the turn
after at most one packet from each other queue of the tile that waits for the
same lane, so after at most TILE_DIM*QUEUES - 1 packets (47 at radix 16).

For example, at radix 16 input 5 (pool 1 of tile row 1) streams packets of
VC 3 to output 6 on class 1, level 0, which is lane 3 of column channel 1 in
tile (1, 2). While packet P of that stream holds the lane, a header of input
4 (pool 0) for the same lane comes to the head of its queue 5. P's tail is
launched in cycle t. The first waiting queue after pool 1 queue 3 in circular
order is pool 0 queue 5, so it gets the turn. Input 5's next header is not
eligible in cycle t, input 4 picks its header in cycle t + 1, and it is
checked and launched in cycle t + 2. Input 5 gets the lane back at the tail of
input 4's packet, after every other queue that waits by then.

The bound is asserted in ``rvr_tile_chk`` (``a_head_bound``), and the switch
test and the top-level runs print the longest count of cycles ready to go that
they see. ``make formal-switch`` proves it, unbounded, at TILE_DIM 2 with two
queues (HEAD_BOUND 144 at that size), together with the turn facts that the
derivation rests on: only the holder's header takes a lane that has a turn, the
holder is a header for that lane at the head of its queue, and a head that is
ready in its own stretch stays ready until it pops (step 1). The column
copies of the picks and the arriving column credit leave the bound as it was,
and ``make formal-long`` proves it on that RTL.

Departure network ``rvr_depart #(RADIX)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

It carries every output's departure notices back to the inputs. An output
reports at most one notice per cycle. The network adds them up per input and
VC with a fixed latency of two cycles, so no notice is lost however many
meet.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``out_dep_valid_q``, ``out_dep_inport_q``, ``out_dep_invc_q``, ``out_dep_class0_q``
     - in
     - [RADIX] of 1, PORT_BITS, VC_BITS, 1
     - a packet's tail left output o, or output o dropped the packet
   * - ``dep_all_q``, ``dep_c0_q``
     - out
     - [RADIX] of [VCS] of PORT_BITS+1
     - per input and VC, notices this cycle, all classes and class 0

Adaptive broadcast ``rvr_route_bcast #(RADIX)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One instance. It registers the occupancy levels and stored hints of every port
once and fans them out, and works out the hint of each of our global slots
(see Adaptive selection).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``out_occ_q``, ``inp_hint``
     - in
     - [RADIX] of 8, [RADIX] of 32
     - occupancy levels of every output, stored hints of every input
   * - ``cfg_port_role``, ``cfg_port_slot``
     - in
     - [RADIX] of 2, [RADIX] of 4
     - port roles and global slot numbers
   * - ``rte_occ_bc_q``, ``rte_hint_bc_q``
     - out
     - as the inputs
     - the same, one cycle later, to every input port
   * - ``rte_slot_hint_q``
     - out
     - [16] of 2
     - hint of each global slot, to every output port

Output port ``rvr_outport #(RADIX)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per port. It holds TILE_DIM column pools (one per tile row) queued by
(class, level), the VC allocator, the column arbiter, the downstream credit
counters and the link transmit register.

The port is built from the modules below. Every one of them is instanced
once, except the column pool.

.. list-table:: Output port modules
   :header-rows: 1
   :widths: 22 10 68

   * - module
     - instance
     - holds
   * - ``rvr_pool``
     - ``u_pool``
     - one column pool per tile row (TILE_DIM instances), queued by (class, level)
   * - ``rvr_outport_vcalloc``
     - ``u_vcalloc``
     - head view, map and hold registers, requests, arbiters, winner register and queue ownership
   * - ``rvr_outport_vcstate``
     - ``u_vcstate``
     - VC ownership registers, pending grant decode and the per-queue view that the requests read
   * - ``rvr_outport_credit``
     - ``u_credit``
     - downstream credit counters and fit vectors
   * - ``rvr_outport_fence``
     - ``u_fence``
     - class 0 remap fence and the reserved VCs the next router advertises
   * - ``rvr_outport_occ``
     - ``u_occ``
     - occupancy levels per class
   * - ``rvr_outport_hint``
     - ``u_hint``
     - hint insertion on a local output
   * - ``rvr_outport_xmit``
     - ``u_xmit``
     - column arbiter, pops, column credit return and the link transmit register

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``til_col_*_s8``
     - in
     - [TILE_DIM] of each column channel field
     - column channel from tile (r, this port's column), index = tile row r
   * - ``out_ccrd_valid_q``, ``out_ccrd_ql_q``, ``out_ccrd_pool_q``
     - out
     - [TILE_DIM] of 1, 4, 1
     - column pool credit back to tile row r
   * - ``rvr_out_flit_*``
     - out
     - as the pins
     - transmit flit channel, registered
   * - ``rvr_out_crd_*``, ``rvr_out_vc_empty``, ``rvr_link_up``
     - in
     - as the pins
     - credit channel and link state of this port
   * - ``cfg_vc_map``
     - in
     - 12 of 4
     - (class, level) to VC map of this port, registered on entry
   * - ``rcf_hold``, ``rcf_entry``
     - in
     - 1, 4
     - remap hold of one queue, registered on entry
   * - ``out_dep_valid_q``, ``out_dep_inport_q``, ``out_dep_invc_q``, ``out_dep_class0_q``
     - out
     - 1, PORT_BITS, VC_BITS, 1
     - departure notice
   * - ``out_evt_valid_q``, ``out_evt_code_q``
     - out
     - 1, EVT_BITS
     - event (link-down drop)
   * - ``out_vc_empty_q``
     - out
     - VCS
     - last VC-empty vector received (status)
   * - ``cfg_own_role``, ``cfg_hint_send``, ``cfg_occ_thresh``
     - in
     - 2, 1, 30
     - this port's role, hint insertion enable, occupancy thresholds
   * - ``rte_slot_hint_q``
     - in
     - [16] of 2
     - hint of each of our global slots
   * - ``out_occ_q``
     - out
     - [4] of 2
     - occupancy level per class

VC allocation
^^^^^^^^^^^^^

A header is granted its output VC, with downstream credits for its whole
length, in the cycle it first shows at the head of its column pool queue. At
zero load that is the cycle it arrives on the column channel. The grant goes
into a winner register, and everything that depends on which request won (the
VC ownership, the decoded take and the credit counters) is written in the next
cycle, the write cycle. In the write cycle the granted VC is pending. The next
grant and the column arbiter see it through the winner register, so the cut
costs no cycle at zero load or in a stream, and the timing that the interface
states for the output holds as it is.

The VC map and the remap hold enter the allocator through a register before
any use (see Map and hold registers), so no path starts at the map or hold
inputs. The timing after synthesis is in ``doc/timing.rst`` (Failing paths).

The work is shared by two modules. ``rvr_outport_vcalloc`` holds the
registered head view, the map and hold registers, the requests, the three
arbiters, the winner register and the queue ownership. ``rvr_outport_vcstate``
holds the VC ownership registers. It decodes the pending grant from the winner
register, passes its reserved take to ``rvr_outport_credit``, merges it into
the view of every VC and returns to the allocator, per (class, level), whether
the mapped VC is free, ending or picked at its tail and which lengths its
reserved credits fit, by the registered map and by the input copy. It also
returns, per queue, whether the queue owns the ending VC of its map entry,
and the row and queue of the tail that the column arbiter picked. The
allocator's requests read only these and their own registers.

.. list-table:: Allocation pipeline
   :header-rows: 1
   :widths: 16 48 36

   * - cycle
     - work
     - registered at its end
   * - grant (t)
     - The requests are formed from the registered head view, the two
       registered copies of the map and hold, the VC ownership with the
       pending grant merged in and the fit vectors picked for that grant. The
       three sources are arbitrated, and the column arbiter picks a flit.
     - queue ownership (``queue_active_q``), the winner register, the
       arbiters' state and the registered head view
   * - write (t + 1)
     - The winner register is decoded into the granted VC, row, queue,
       length, pool and fence mark. The credit unit subtracts the decoded
       take from the held credits, and the granted VC's ownership is written.
       This is also the grant cycle of the next grant, which sees this one as
       pending.
     - VC ownership, credit counters and their flags

Winner register
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - register
     - width
     - loaded at the end of the grant cycle with
   * - ``win_sel_q``
     - TILE_DIM x 12 (96 at radix 64)
     - the one-hot winner, zero when nothing is granted
   * - ``win_ql_q``
     - 12
     - the winner's (class, level) as a one-hot, that is ``win_sel_q`` ORed
       over the tile rows
   * - ``win_rsv_ql_q``
     - 12
     - the same bit when the grant took reserved credits, zero for a shared
       grant
   * - ``win_len_q``
     - 4
     - the granted length: that of the entry behind the tail for a follow-on,
       of the live head for an arrival and of the registered head otherwise
   * - ``win_shr_shift_q`` (port ``out_win_shr_shift_q``)
     - 10
     - the grant's take on the shared pool as a one-hot shift, bit 0 when it
       takes nothing from the shared pool and bit j for a take of j flits
   * - ``win_link_q``
     - 1
     - ``out_link_up_q`` of the grant cycle
   * - ``win_mark_q``, ``win_mark_vc_q``
     - 3, 3 x 4
     - the class 0 fence marks of the grant cycle (``out_fence_mark``,
       ``out_fence_mark_vc``)

Most fields are the one-hot winner through at most an OR over the tile rows.
``win_ql_q`` and ``win_rsv_ql_q`` duplicate what ``win_sel_q`` holds. We keep
them because the pending VC and its pool are then 12-way selects, and the
next grant needs them early in its cycle. The registered map is kept one-hot
per entry (``map_hot_q``) for the same reason. ``win_shr_shift_q`` and
``win_len_q`` are the deepest fields. Each request's shift and length are
formed before the arbiters, and for a handoff they already include the
handoff's own condition (the tail pick, and for a follow-on the header behind
it), with the shift of no take (bit 0) where that condition fails. Behind the
arbiters each field is a 96-way AND-OR of one arbiter's one-hot grant with
these terms, and a three-way select by the arbiters' any bits, which are
ready before the grants. So only a one-hot select follows a grant, and no
96-way reduce of the handoff condition sits between the grant and these
registers. ``win_sel_q`` and queue ownership are loaded the same way.
``win_shr_shift_q`` is the take-shift register that the earlier design kept
for all 13 pools, reduced to the shared pool, which needs no VC decode.

We register the length rather than decode it from the winner queue's
registered head in the write cycle. The AND-OR runs beside that of
``win_shr_shift_q`` and adds no depth, the take then reaches the credit unit
straight from a register, and a pending VC ends by its own length
(``win_len_q`` of 1) rather than by the tail bit of the queue head. The
one-flit vector below is therefore read only for a 1-flit take whatever the
pool holds, and the credit proof needs no assumption about the packet format.

In the write cycle the winner register is decoded from registers only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - value
     - decoded from
   * - granted VC (``pending_vc``, one-hot)
     - ``win_ql_q`` and ``map_hot_q``
   * - row and queue
     - ``win_sel_q``
   * - length (``out_take_len``)
     - ``win_len_q``
   * - pool
     - reserved when ``win_rsv_ql_q`` is not zero, else shared
   * - take for the credit unit
     - the reserved pool of the VC that ``win_rsv_ql_q`` maps to
       (``out_take_rsv_vc``), or the shared pool when bit 0 of
       ``win_shr_shift_q`` is clear (``out_take_shr``), with the length above.
       Both are clear for a grant made while the link was down
   * - drop
     - set when ``win_link_q`` is clear or ``out_link_up_q`` is low in the
       write cycle
   * - fence mark and fence VC
     - ``win_mark_q`` and ``win_mark_vc_q`` at the winner's level, class 0
       queues only

Two facts make these decodes correct. First, the registered map in the write
cycle names the VC that the grant tested. A waiting header, a handoff or a
follow-on read ``map_hot_q`` in the grant cycle and is vetoed unless the input
copy ``map_in_q`` equals it, and an arrival read ``map_in_q``, which
``map_hot_q`` holds one cycle later. This is why the follow-on is found through the map and not
through ownership alone: a queue asks for a follow-on only when its entry of
``map_hot_q`` names the ending VC that the queue owns. A queue can own VC a
while its entry names VC b, because ``PORT_VC_MAP`` may be written while
``link_en`` is clear, and two entries of one level may name one VC. For
example, with the link down, queue 3 of tile row 0 (entry 3) owns VC 3 with
packet X and has header Y behind it, and queue 6 of tile row 1 (entry 6) owns
VC 6 with packet Z still arriving. Entry 3 is then written to VC 6. When X's
tail is picked, Y does not follow on VC 3. It waits as a header for VC 6 and
is granted there once Z has ended. A follow-on granted on VC 3 would have
been written on VC 6 (the map's VC) over Z, whose queue would then never be
picked again. The assertion ``a_pending_vc`` checks that ``pending_vc`` is the
VC the grant tested (the VC whose tail was picked for a handoff), and
``a_follow_vc`` that it is the VC the queue owned for a follow-on.

Second, the winner queue's registered head in the write cycle is the granted
header, which the column arbiter pops. Waiting headers, handoffs to another
queue and arrivals belong to queues with no packet in progress, and such a
queue is not popped. A follow-on pops the owner's tail in the grant cycle, and
the registered head is loaded at that edge from the entry behind it, which is
the granted header. ``a_pending_head`` checks this head against
``win_len_q``.

Pending grant
^^^^^^^^^^^^^

In the write cycle the VC ownership registers do not yet hold the grant in
the winner register. The allocator therefore offers the ownership with that
grant merged in: the pending VC reads busy, and its owner row and queue,
pool, drop and fence fields come from the winner register. The column
arbiter and its pick fields, the owner head of each VC (ready and last), the
handoff and follow-on terms, the VC-free test of the requests and the
tail-pick clear of queue ownership all read this merged view. The column
arbiter needs no lookup for a pending VC, because its packet's header is the
winner queue's registered head, so a pending VC is always ready. Its last bit
is set when ``win_len_q`` is 1.

Each VC keeps its owner as a one-hot register over the queues
(``vc_owner_q``) beside the encoded row and queue, written from ``win_sel_q``
in the write cycle. The owner head bits (ready and last) are reduced from
that register and, once, from the winner register, and the pending VC selects
between the two results last. The decode of the pending VC, which reads
``map_hot_q``, therefore does not sit in front of a 96-way reduce on the way
to the handoff requests.

At the end of the write cycle the pending grant is written into the
registers. Its VC is written busy unless the column arbiter picked its tail
in that cycle. That happens only for a 1-flit packet, and the VC is then
written free. A VC that is not pending keeps its rules: its tail pick clears
busy, and a link that is down while it is busy sets its drop bit.

A pending VC is never busy in its registers. A VC is granted only when it is
free in the merged view or when its tail is picked in the grant cycle, and in
neither case is it written busy at the end of the grant cycle. So the merge
is a select rather than a priority, and the packets in progress are counted
by ``out_vc_busy_q | pending_vc``. Reset clears the winner register (with
bit 0 of ``win_shr_shift_q`` set), so nothing is pending in the first cycle
after reset.

Queue ownership (``queue_active_q``) is set at the end of the grant cycle,
straight from the one-hot winner. The queue's requests therefore stop in the
write cycle. The OR of a queue's ownership over the tile rows goes to the
reconfiguration controller unregistered (``out_ql_active``), so a grant shows
there in the cycle after it is made. The registered copy ``out_ql_busy_q``,
one cycle later, serves only the fence's idle status. A queue's ownership can be set
and cleared at one edge. That happens in a stream of 1-flit packets: the tail
pick of P1 in its write cycle clears the queue, and the follow-on for P2
granted in the same cycle sets it. The set wins, so the queue owns P2. The
assertion ``a_owners`` checks that as many queues are owned as VCs are busy or
pending.

Registered head view
^^^^^^^^^^^^^^^^^^^^

The pools show each queue head through a write bypass, so that a flit
written to an empty queue is its head in the same cycle. That view starts at
the column channel. The allocator therefore keeps a registered copy of every
queue head (valid, header and tail bits, length), loaded at each edge from
the pool's view of the head it will have after that edge's pop: the entry
behind the head when the queue pops, else the head. It equals the pool's
head register whenever the queue holds a flit. The arbiters of waiting
headers and handoffs and the column arbiter read only this copy. The column
arbiter therefore never pops a flit in the cycle it is written. This costs
nothing at zero load, because a header is written to its pool in its grant
cycle and the next flit of its packet arrives one cycle behind it, so every
flit is picked one cycle after it arrives. After a gap in a packet's arrival the
next flit leaves one cycle later than a bypass would allow, and the gap on
the link is the same. The column pools are built without their bypass
register (``BYPASS`` 0).

Credit counters and fit vectors
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each pool (one reserved pool per VC and the shared pool) keeps a count
``count_q``: the credits it held at the last update plus the message added
then. The credits held in a cycle are the count less the take of the grant in
the winner register, clamped at the pool's limit (9 or 0 for a reserved pool,
the shared size of ``PORT_DS_POOL`` for the shared one). These held credits
(``out_rsv_crd``, ``out_shr_crd``) include all grants up to the cycle before,
which is the meaning that the occupancy levels, the remap fence and the
formal credit ghost give them. The interface's statement that the counter
shows a take two cycles before the header appears on the pins holds as it
is.

Beside each count the credit unit keeps one flag per threshold,
``ge_q[k - 1]`` set when the count is at least k, for k = 1 to 18, registered
from the count's next value. The flags describe the credits before the
pending take. The unit offers them as fit vectors, each masked by the pool's
limit, in which bit k - 1 is set when the held credits cover k flits.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - fit vector
     - bit k - 1
     - read when
   * - ``out_rsv_fit[v]``
     - ``ge_q[k - 1]`` of VC v
     - the pending grant took no reserved credits of VC v
   * - ``out_rsv_fit_one[v]``
     - ``ge_q[k]`` of VC v
     - the pending grant took reserved credits of VC v
   * - ``out_shr_fit``
     - ``ge_q[k - 1 + j]`` of the shared pool, for the bit j set in
       ``win_shr_shift_q``
     - always

The allocator picks one of the two reserved vectors per VC from the pending
VC and pool, which it decodes from ``win_ql_q``, ``win_rsv_ql_q`` and
``map_hot_q`` in three gate levels. The reserved vectors are wires from the flag
registers, so the AND-OR with a one-hot take and the decode of that take
from the winner's VC are gone from the reserved pools. The shared pool keeps
its AND-OR with ``win_shr_shift_q``, and it is exact.

The one-flit vector of the pending VC is exact when the pending packet has 1
flit, and short by the pending length less one flit for a longer one. No
request can use it then. Waiting headers and arrivals for the pending VC are
masked, and a handoff or follow-on needs the VC to be ending, which a pending
VC is only when ``win_len_q`` is 1. A stream of 1-flit packets and a handoff
after a 1-flit packet are the cases that read it, and for them it is exact.
So the fit that a request reads equals the credits held in its cycle for
every pool it can use.

For example, with a shared count of 20 and a 9-flit shared take in the
winner register, ``out_shr_fit`` bit 8 is ``ge_q[17]``, which is set, and a
9-flit packet fits in the 11 credits left. Eighteen flags are enough,
because the take and the packet asking are at most 9 flits each. A reserved
count of 2 on VC 4 with a pending 1-flit reserved take on VC 4 leaves 1 held,
and bit 0 of ``out_rsv_fit_one[4]`` is ``ge_q[1]``, which is set, so a 1-flit
handoff takes the last credit.

A packet is covered when the picked reserved vector of its VC or
``out_shr_fit`` has the bit of its own length, or when the link is down. The
reserved bit gives the packet's pool, so a packet uses its VC's reserved
credits whenever they cover its length, as the specification requires.

The clamp is where an excess is seen, and its timing does not change. A
message added in cycle t is compared in cycle t + 1, after the take of the
grant made in cycle t, which is the take in the winner register in t + 1.
That is the order the specification gives for a message and a grant in one
cycle: both apply and the comparison sees the count after both. The held
credits then read the limit, and ``CRD_EXCESS`` is reported in the cycle
after the comparison. For example, with 9 reserved credits on VC 3, a 5-flit
reserved grant on VC 3 and a reserved message of 3 for VC 3 in the same cycle
leave 7 credits and no excess.

Three sources of grants
^^^^^^^^^^^^^^^^^^^^^^^

At most one packet is granted a VC per cycle. The sources are tried in this
order, and a source is granted only when the ones before it have no
request.

1. Waiting headers. A queue asks the arbiter of waiting headers when its
   registered head is a header of no granted packet, the VC that its
   (class, level) maps to is free and not pending, the fit it reads covers
   the header's length and its hold is low. The map and the hold are the second
   registered copies (``map_hot_q``, ``hold_q``, see Map and hold
   registers). The arbiter is
   ``rvr_arb`` over TILE_DIM x 12 requests (96 at radix 64). Its grant
   stands in every cycle that has a request.
2. Handoffs. VC v is ending when it is busy or pending and its owner's
   registered head is v's tail, both read from the merged view. A pending VC
   is ending only when its packet has 1 flit. A queue that waits for an
   ending VC asks the handoff arbiter (a second ``rvr_arb`` of the same
   size) under the same conditions as above, and so does v's owner queue
   for the packet behind its tail (follow-on). A handoff stands only when
   the column arbiter picks v's tail in the same cycle. For the owner it
   also needs the header behind the tail, whose presence, length and
   credits are read from the pool's view of the entry behind the head in
   that cycle, against the same fit. One queue streams back-to-back
   packets at one flit per cycle this way, and packets of two tile rows on
   one VC take turns without a gap.
3. Arrivals. A header on the column channel of tile row r that reaches an
   empty queue asks when its VC is free and not pending, the input copy of
   its hold (``hold_in_q``) is low and the fit covers a packet of the
   maximum length, all by the input copy of the map (``map_in_q``). Its pool
   is the reserved bit at its own length, read from the live header. For example, with 5 reserved and 100
   shared credits on its VC, a 3-flit arrival is covered at the maximum
   length by the shared pool and takes 3 reserved credits. In the cycle ``hold_in_q`` of a queue falls,
   the stored headers of the released queue ask here too, so the level can
   go again on its new VC in the first cycle that the new map entry is in
   ``map_in_q``. A round
   robin picks one, which is the rule for new requests that meet, since
   their age classes are equal. A header that is not granted here, for
   example one whose VC holds fewer than 9 credits, is a waiting header from
   the next cycle on and is then checked against its own length.

A request of source 1 or 2 is also removed before its arbiter when
``hold_in_q`` of its queue is up or its entry of ``map_in_q`` differs from
``map_hot_q`` (the veto). That happens only in the first cycle in which the
allocator sees a hold and in the cycle after a map change reaches
``map_in_q``. So a hold stops every grant of its queue from the first cycle
it is in ``hold_in_q``, and the VC-free status, credits and VC of a grant
always come from one map. A vetoed request is absent for that cycle. Its wait
count holds, and another request or source can be granted in its place. The
class 0 fence mark of the grant cycle is kept in the winner register for all
three sources.

Map and hold registers
^^^^^^^^^^^^^^^^^^^^^^

The allocator registers ``cfg_vc_map`` and the decoded remap hold before any
use. ``map_in_q`` holds the map one-hot per entry and ``hold_in_q`` one bit
per queue, both loaded from the inputs at every edge. ``map_hot_q`` and
``hold_q`` are loaded from them, one edge later. The occupancy unit reads the
map from ``out_vc_map_q``, the same input register in its encoded form. In
the router both inputs are registers of other units (``rvr_ctrl`` and
``rvr_reconf``), so their paths end at these registers after the glue, and the
veto compares two registers.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - register
     - loaded from
     - read by
   * - ``map_in_q``, ``out_vc_map_q``
     - ``cfg_vc_map``
     - arrivals and released headers, the veto, ``map_hot_q``, the
       occupancy levels
   * - ``hold_in_q``
     - ``rcf_hold`` decoded by ``rcf_entry`` in ``rvr_outport``
     - arrivals and released headers, the veto, ``hold_q``
   * - ``map_hot_q``, ``hold_q``
     - ``map_in_q``, ``hold_in_q``
     - waiting headers, handoffs and follow-ons, the pending grant decode

Every map and hold change reaches the allocator one cycle later than it did
when the inputs were read live, and the map and the hold go through the same
register, so the allocator sees them in the same relation to each other as
the controller drives them. A change that the controller makes on one edge is
seen in ``map_in_q`` and ``hold_in_q`` from the next edge on, and in
``map_hot_q`` and ``hold_q`` one edge after that. The remap walk waits for
that cycle (see Quiesce bound and abort). A ``PORT_VC_MAP`` write, allowed
only while ``link_en`` is clear, reaches the allocator two edges after the
register write and the occupancy levels one edge later than before.

Reset loads ``hold_in_q`` and ``hold_q`` with ones, because ``map_in_q``
holds no map of the port in the first cycle after reset. The queues are
therefore held in that cycle. A header that reaches an empty pool in it is
granted one cycle later, in the cycle ``hold_in_q`` falls, as a released
header. In the router no header can reach an output that early.

Fairness follows from the order. The arbiter of waiting headers accepts a
grant in every cycle with a request, and a request that stays asserted sees
at most AGE_T3 + N - 1 grants to others (see Starvation bound), so a waiting
header whose request stays asserted waits at most 111 cycles at radix 64. The owner's
follow-on and the headers of other queues that wait for the same VC meet in
the handoff arbiter, so a stream of one queue cannot keep a VC from another
queue for longer than that arbiter's bound in handoffs. A header that waits
for a busy VC asks for a handoff and, once the VC is free, as a waiting
header. An arrival that loses waits one cycle more than a stored header.

These bounds are on the arbiters. A header also waits for its VC to be free
and for credits, and no bound holds on the credit wait for a VC with no
reserved space downstream. A packet that needs shared credits waits as long
as grants to other VCs keep the shared pool below its length.

Stale state in the grant cycle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The grant of cycle t + 1 reads some state that does not yet hold the grant
of cycle t. The table gives each piece of state and how the allocator deals
with it.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - state
     - what it lacks in t + 1
     - handled by
   * - VC ownership registers
     - the grant of t
     - the merged view (Pending grant). The pending VC reads busy for
       waiting headers and arrivals, and its owner is the winner queue for
       the column arbiter, handoffs and the follow-on.
   * - queue ownership
     - nothing, it is written at the end of the grant cycle
     - 
   * - fit flags (``ge_q``)
     - the take of the grant of t
     - the one-flit vector on the pending reserved pool, and the shift by
       ``win_shr_shift_q`` on the shared pool
   * - held credits
     - nothing, they subtract the take in the winner register
     - 
   * - returned credits
     - a message in the input register in t + 1, which is added at the end
       of t + 1 and read by grants from t + 2
     - nothing, because a credit seen late only delays a grant
   * - map and hold (``map_hot_q``, ``hold_q``)
     - a change that reached ``map_in_q`` or ``hold_in_q`` in t + 1
     - the veto between the two copies, and arrivals read the input copies
   * - link state
     - nothing, ``out_link_up_q`` is read in the cycle
     - see Link state
   * - class 0 fence mark
     - a fence start in t + 1
     - the mark of the grant cycle, kept in the winner register
   * - registered head view
     - a flit written in t + 1
     - arrivals read the live head, as before the cut

Exclusivity and credit safety
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

No VC is granted twice. A grant names one VC and one queue, and at most one
grant is made per cycle. A waiting header or an arrival is granted only a VC
that is neither busy in its registers nor pending. A handoff is granted only
a VC whose tail is picked in the same cycle, and that pick ends the packet
that held it. In the next cycle the merged view shows the new packet as the
only one on the VC, because a pending VC is not busy in its registers.

No credit is over-spent. A grant of k flits on a pool is made only when the
fit it reads for that pool has bit k - 1 set. Only one take is outside the
count in any cycle, the take in the winner register, because the count holds
all grants up to the one before it. For a reserved pool that the pending
grant did not touch, the fit is the flags of the count, which are the held
credits. For the reserved pool it touched, the held credits are the count
less the pending length, the one-flit vector needs a count of k + 1, and
only a 1-flit pending packet lets a request read it. The shared fit is the
flags shifted by the shared take in the winner register, which are the held
credits. So the held credits after each grant are at least zero, which is
what the credit ghost of ``make formal`` checks.

Zero-load latency and streaming
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cut adds no edge to the zero-load header path. A header registered on
``til_col_*_s8`` at edge 9 reaches an empty queue, is granted there as an
arrival and loads the winner register at edge 10. In cycle 10 the column
arbiter picks the pending VC from the merged view and pops the header, the
pick register is loaded at edge 11 and the header is on the output pins at
edge 12, as the Latency budget gives it. The VC ownership is written at edge
11, beside the pick register. In cycle 10 the merged view stands in for it.

One queue streams back-to-back packets at one flit per cycle through the
follow-on. For packets of 2 flits or more the follow-on is granted in the
cycle the owner's tail is picked, at least two cycles after the grant before
it, so the VC is in its registers and nothing of the queue is pending. A
1-flit packet is picked in its write cycle, and its follow-on is granted in
that cycle against the merged view. The owner, its tail and the credits it
took come from the winner register, and the one-flit vector and the shared
shift give the credits left after it. The 1-flit packet is then written and freed at one edge, and
the follow-on is the next pending grant. A handoff to another tile row after
a 1-flit packet works the same way.

Worked cases
^^^^^^^^^^^^

The cases use the identity map (entry i to VC i), a link that is up unless
stated, and cycle numbers at which the named register holds its value.
Credits are given as count and held credits of the pool concerned.

A 3-flit packet (H, B1, T) of tile row 1, queue 3 (VC 3), reaches an empty
column pool at zero load. VC 3 holds 9 reserved credits.

.. list-table:: Header into an empty column pool
   :header-rows: 1
   :widths: 8 20 36 14 22

   * - cycle
     - column channel
     - allocator
     - VC 3 credits
     - column arbiter and link
   * - 9
     - H, written to queue 3 and shown through the write bypass
     - Arrival request: VC 3 free, hold low, bit 8 of ``out_rsv_fit[3]``
       set. The round robin grants it, and edge 10 loads
       ``queue_active_q``, ``win_sel_q``, ``win_ql_q`` bit 3,
       ``win_rsv_ql_q`` bit 3 and ``win_link_q``.
     - 9, 9
     - idle
   * - 10
     - B1
     - VC 3 is pending, so the other requests for it are masked. Its owner
       in the merged view is row 1, queue 3, whose registered head is H.
       Edge 11 writes VC 3 busy with that owner and the reserved pool.
     - 9, 6 (take of 3 from the winner register)
     - picks VC 3 from the merged view and pops H
   * - 11
     - T
     - VC 3 busy in its registers, nothing pending
     - 6, 6
     - picks B1, and edge 12 loads H into the output register
   * - 12
     - 
     - 
     - 6, 6
     - H on ``rvr_out_flit_*``, picks T

Two 1-flit headers, A of tile row 0 and B of tile row 2, both in queue 4
(VC 4), wait at their registered heads while VC 4 is free with 1 reserved
credit. The shared pool is empty.

.. list-table:: Two queues racing for the last reserved credit
   :header-rows: 1
   :widths: 8 28 32 16 16

   * - cycle
     - A (row 0)
     - B (row 2)
     - VC 4
     - VC 4 credits
   * - t
     - waiting request, granted
     - waiting request, loses in the same arbiter
     - free
     - 1, 1
   * - t + 1
     - header picked from the merged view as VC 4's tail
     - The waiting request is masked, because VC 4 is pending. B could ask
       for a handoff of VC 4, but the reserved fit it reads is
       ``out_rsv_fit_one[4]``, whose bit 0 (count at least 2) is clear, and
       ``out_shr_fit`` is clear, so B is not covered and does not ask.
     - pending, ending, written free at edge t + 2
     - 1, 0
   * - t + 2
     - header in the pick register
     - waiting request not covered, count 0
     - free
     - 0, 0
   * - m
     - 
     - 
     - free
     - 0, 0, with a reserved message of 1 for VC 4 in the input register
   * - m + 1
     - 
     - waiting request covered, granted
     - free
     - 1, 1

With 2 credits on VC 4 instead, bit 0 of ``out_rsv_fit_one[4]`` is set in
t + 1 (count 2), B's handoff request is covered by the reserved pool and
stands because A's tail is picked in the same cycle. If B wins the handoff
arbiter, B takes the last credit, the held credits fall from 2 to 1 in t + 1
and to 0 in t + 2, and B's header follows A's on the link without a gap. A's
queue also asks for a follow-on in t + 1, with nothing behind A's header,
and if that request wins, nothing is granted in t + 1 and B is granted in
t + 2 as a waiting header, one cycle later (the gap of V3 in the design
review). The ``lastrace`` case of ``make test-outport`` sees the second
header two cycles after the first. Without the one-flit vector, B would see a
count of 1 in the first case and take the credit that A holds.

Queue 6 of tile row 0 (VC 6) holds three 1-flit packets P1, P2 and P3, with
P1 at its registered head. VC 6 is free with 9 reserved credits, and no
credit comes back during the case.

.. list-table:: Back-to-back packets of one queue on one VC
   :header-rows: 1
   :widths: 8 22 42 12 16

   * - cycle
     - queue 6 (head, behind)
     - allocator
     - VC 6 credits
     - column arbiter
   * - t
     - P1, P2
     - waiting request of P1, granted. Edge t + 1 loads the winner register
       and sets ``queue_active_q``.
     - 9, 9
     - idle
   * - t + 1
     - P1, P2
     - VC 6 is pending and owned by queue 6, whose head P1 is its tail.
       Follow-on request: queue active, head is VC 6's tail, owner is the
       queue itself. It stands, because the column arbiter picks P1 and the
       entry behind is a 1-flit header covered by ``out_rsv_fit_one[6]``
       (count at least 2). Edge t + 2 writes P1 and frees VC 6, and loads
       the winner register with P2.
     - 9, 8
     - picks P1
   * - t + 2
     - P2, P3
     - as in t + 1 with P2 pending and P3 behind it
     - 8, 7
     - picks P2
   * - t + 3
     - P3
     - P3 pending. Its follow-on request cannot stand, because nothing is
       behind P3.
     - 7, 6
     - picks P3

The link carries P1, P2 and P3 in three consecutive cycles. The ``crdstep``
case of ``make test-outport`` runs the same stream down to the last of 9
reserved credits.

The link of the port falls on the pins in cycle d (``rvr_link_up`` low from
d on, ``out_link_up_q`` low from d + 1). A 4-flit packet Q of tile row 0,
queue 9 (VC 9), reaches an empty queue in cycle d, a 2-flit packet R of tile
row 1, queue 10 (VC 10), reaches an empty queue in d + 1, and a shared credit
message of 5 is on the pins in d. Q takes reserved credits of VC 9, which
holds 9.

.. list-table:: A grant in the cycle the link goes down
   :header-rows: 1
   :widths: 8 44 24 24

   * - cycle
     - allocator
     - column arbiter and link
     - VC 9 credits
   * - d
     - ``out_link_up_q`` is still high. Q is granted as an arrival with its
       credits, and ``win_link_q`` is loaded set.
     - Nothing leaves from d on, because a flit needs ``rvr_link_up`` high.
     - 9, 9
   * - d + 1
     - Q is pending, and its drop bit in the merged view is set because the
       link is low. R needs no credits while the link is down and is
       granted with ``win_link_q`` clear. Edge d + 2 writes Q with drop set.
       The credit message is in the input register and is ignored.
     - picks Q's header, dropped
     - 9, 5, cleared at edge d + 2
   * - d + 2
     - R is pending with no take and drop set.
     - picks and drops the rest of Q, then R
     - 0, 0
   * - later
     - Q and R are counted once each as ``DROP_LINKDOWN`` when their tails
       drain.
     - 
     - 0 until the advertisement

The interface keeps ``rvr_link_up`` low for at least four cycles. If it rises
again at the earliest, in d + 4, ``out_link_up_q`` is low from d + 1 to d + 4
and the result for Q and R is the same. Q's take goes with the cleared
counters, so the advertisement after the rise is usable whole, and Q is
dropped because the link was low in its write cycle. A header that reaches an
empty queue in d + 4 is granted in the last cycle with ``out_link_up_q`` low,
with the rise in its write cycle. It is granted with ``win_link_q`` clear, so
it takes nothing and is written with drop set, and it is dropped whole like R.

Link state
^^^^^^^^^^

While ``out_link_up_q`` is low a request needs no credits, the grant marks
the packet for dropping and ``win_link_q`` is loaded clear, so the grant
takes nothing. The counters and their flags read zero from the cycle after
the link falls. A grant made in the last cycle with ``out_link_up_q`` high
has its take in the winner register when the counters clear, and the take
goes with them. Its packet is written with drop set, because the link is
low in the write cycle, and the column arbiter drops its flits from the
first pick on. When the link comes back the flags are zero until the first
credit message has been added. A credit message in the input register in the
cycle of a grant is compared with that grant's take one cycle later, and one
that arrives as the link falls is ignored.

Grant cycle depth
^^^^^^^^^^^^^^^^^

We counted the new paths in gate levels from the RTL at about 45 ps a level,
which is what the measured worst path of the structure before the cut gives
(2,738 ps over about 60 levels, ``make synth-rvr_outport``). Steps that the
cut leaves as they are keep the largest delay measured for them in the two
runs on the earlier allocator: request forming 670 ps, the handoff arbiter
800 ps and the waiting-header arbiter 760 ps. These are estimates from the
RTL, not a timing run, and they leave out wire delay. The required time is
the 2,285 ps of the last run. The slack of this RTL will be known once
``make synth-rvr_outport`` has run on it.

.. list-table:: Estimated paths at radix 64
   :header-rows: 1
   :widths: 20 56 12 12

   * - path
     - steps (levels, ps)
     - total
     - slack
   * - handoff grant into the handoff arbiter's pointer
     - clock to ``win_rsv_ql_q`` (50), pending reserved VC from the one-hot
       map (3, 135), vector select and fan-out (2, 90), request forming
       (670), veto (1, 45), handoff arbiter (800), AND-OR of the grant with
       the handoff conditions (5, 225), commit (1, 45), fan-out and pointer
       select (4, 180), setup (25)
     - 2,265 ps
     - +20 ps
   * - handoff grant into ``win_shr_shift_q`` and ``win_len_q``
     - the same to the arbiter's grant (1,790), AND with the handoff
       conditions per request (1, 45), fan-out (2, 90), 96-way AND-OR with
       the shared takes or lengths (5, 225), setup (25)
     - 2,175 ps
     - +110 ps
   * - waiting-header grant into ``win_shr_shift_q`` and ``win_len_q``
     - the same with the waiting-header arbiter (760) and without the
       handoff conditions
     - 2,090 ps
     - +195 ps
   * - arrival grant into ``win_shr_shift_q``
     - column channel input delay (555), write bypass of the head view
       (3, 135), live request with the reserved bit at its own length and
       the shared take (5, 225), live round robin (12, 540), commit (1, 45),
       fan-out (2, 90), 96-way AND-OR with the shared takes (5, 225), setup
       (25)
     - 1,840 ps
     - +445 ps
   * - arrival grant into the live round robin's pointer
     - column channel input delay (555), write bypass of the head view
       (3, 135), live request (3, 135), live round robin (12, 540), pointer
       prefix and select (8, 360), setup (25)
     - 1,750 ps
     - +535 ps
   * - write cycle into the credit flags
     - clock (50), pending reserved VC and take select (3, 135), subtract
       (8, 360), limit compare and clamp (8, 360), message add (8, 360),
       threshold compares (4, 180), setup (25)
     - 1,470 ps
     - +815 ps

The handoff arbiter's pointer is the closest endpoint by this count, with
about 20 ps before wire delay, which is no margin. Since the map and hold
registers went in, the veto in the rows above starts at two registers, and
the path measured worst on the RTL before them (from ``cfg_vc_map`` through
the veto and the handoff arbiter into ``win_shr_shift_q``, 2,732 ps with the
556 ps input delay) starts about 500 ps later, about 2,230 ps by the same
count. The per-request shift takes the 96-way reduce of the handoff
condition off that path as well. The handoff arbiter's pointer keeps that
reduce on its accept and is not changed. ``make synth-rvr_outport`` measured that
pointer path as the worst, at 2,405 ps against 2,187 ps (-218 ps), with the
reduce and the accept's fan-out taking about 550 ps behind the arbiter (see
``doc/timing.rst``, Failing paths). The shared fit starts
later than the reserved vectors, behind the AND-OR with ``win_shr_shift_q``
(320 ps as measured), but it skips the map select of the request forming, so
both reach the arbiters at about the same time. The column arbiter gets one
more OR level in front of its requests and one more term in its pick-field
selects from the merged view, on a path that was not among the worst of the
earlier runs. The held credits gain the take select in front of the
occupancy unit's pair sums, which are registered.

At radix 16 the allocator, the VC state and the credit unit are laid out
as parts of their own (``rvr_outport_vcalloc``, ``rvr_outport_vcstate``,
``rvr_outport_credit``). Every port between the allocator and the other two is a register
output or the per-queue view, which the VC state works out from registers in
a few gate levels, so no part port sits in the middle of the grant cycle's
arbitration. The timing of both parts is in ``doc/timing.rst`` (Units at
radix 16).

Allocation checks
^^^^^^^^^^^^^^^^^

Every check below runs in every ``make test-outport`` run at radix 4 and 16
(the assertions are bound into the unit testbench) or in ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - check
     - where
   * - a header into an empty pool leaves 3 edges after the column channel
       register, through the merged view
     - ``make test-outport``, case ``latency``, and the top-level ``basic``
       test and ``make latency`` (12 cycles)
   * - one queue streams packets of 1 to 9 flits at one flit per cycle, and
       1-flit follow-ons take the reserved credits of a VC down to the last
     - ``make test-outport``, cases ``stream`` and ``crdstep``, and the
       top-level ``single_flow`` test
   * - two tile rows take turns on one VC with 1-flit and 2-flit packets at
       one flit per cycle (handoff of a pending VC)
     - ``make test-outport``, case ``turns``
   * - two queues race for the last 1 and 2 reserved credits of one VC, with
       the pool bits and send cycles checked at the pins
     - ``make test-outport``, case ``lastrace``
   * - grants of two VCs on the shared pool in consecutive cycles with
       just the shared credits for both, and with one credit short
     - ``make test-outport``, case ``sharedrace``
   * - a header reaching an empty pool from 3 edges before to 8 edges after
       the link fall, with ``rvr_link_up`` low for 4 cycles, so that one is
       granted in the last low cycle with the rise in its write cycle. No
       flit after the fall, every header granted with the link low in its
       grant or write cycle dropped whole, one drop per packet, the
       advertisement usable whole after the rise
     - ``make test-outport``, case ``grantfall``, beside the cases
       ``linkdown``, ``flaps`` and ``crdfall`` and the top-level
       ``linkdown_pick`` and ``crd_linkdown`` tests
   * - a map entry moved to another VC while the link is down and its queue
       owns the old VC with a header behind the packet (the case under
       Winner register): no follow-on on the old VC, every queue idle at the
       end
     - ``make test-outport``, case ``mapmove``, and the assertions
       ``a_pending_vc`` and ``a_follow_vc`` of ``rvr_outport_chk``
   * - a credit message in the cycle of a grant, and in the cycle of a link
       fall, compared after the take
     - ``make test-outport``, case ``crdmeet``, assertions
       ``a_excess_reported`` and ``a_excess_only_then`` of
       ``rvr_outport_chk``
   * - a VC never carries two packets
     - assertions ``a_grant_free`` (the pending VC was free or had its tail
       picked in the grant cycle), ``a_owners`` and ``a_pick_busy`` of
       ``rvr_outport_chk`` on the merged view, ``a_fv_vc_exclusive``, and
       ``make formal`` (``outport.sby``, ``outport_link.sby``)
   * - a pending VC is not busy in its registers, the winner register is
       one-hot or zero with ``win_ql_q`` its fold over the rows, the
       winner queue's registered head is a header of the granted length, and
       a pending VC ends in its write cycle only with a 1-flit packet
     - assertions ``a_pending_free``, ``a_winner_onehot``,
       ``a_pending_head`` and ``a_pending_ending`` of ``rvr_outport_chk``
   * - each take is covered by the credits held in its grant cycle. The fit
       that a request reads equals the threshold compare of the held credits
       for the shared pool, for each reserved pool that the pending grant did
       not touch, and for the pending reserved pool of a 1-flit packet
     - assertions ``a_take_rsv``, ``a_take_shr``, ``a_rsv_fit``,
       ``a_rsv_fit_plain``, ``a_rsv_fit_one`` and ``a_shr_fit`` of
       ``rvr_outport_chk``, the credit ghost of ``make formal``
       (``outport.sby``) with the take in the write cycle, and the top-level
       ``a_out_credit``
   * - the registered head view equals the pool's head whenever the queue
       holds a flit
     - assertion ``a_view_head`` of ``rvr_outport_chk``
   * - no grant of a queue whose hold is in ``hold_in_q``, a hold raised at
       every offset against arriving and waiting headers (the queue can be
       granted in the cycle the hold is raised), and the first grant after
       it falls, one edge after the port's hold and map change
     - assertion ``a_hold`` of ``rvr_outport_chk``, ``make test-outport``,
       case ``holdrise``, and ``make formal`` (``quiesce.sby``)
   * - a stream of one queue and a header of another row for the same VC
     - ``make test-outport``, case ``followfair``
   * - a follow-on grant on the last credits of a VC, reserved and then
       shared
     - ``make test-outport``, case ``followlast``
   * - reserved credits used whenever they cover the packet
     - ``make test-outport``, case ``shared``
   * - whole packets per VC of the length taken at grant
     - the per-VC counts of ``rvr_outport_chk`` (``a_len_fresh`` in the
       write cycle)

The case ``followlast`` grants its follow-on 4 cycles after the packet
before it, when nothing is pending, so it does not reach the one-flit
vector. ``crdstep`` and ``lastrace`` do. ``sharedrace`` fails on any shared
over-spend, which the link model reports at the pins and the unit checker as
``a_take_shr``. ``sharedrace`` also sends the 3-flit arrival of the example
under Three sources of grants to a VC with 5 reserved and 100 shared credits
and checks that it leaves on reserved credits.

Why this structure
^^^^^^^^^^^^^^^^^^

The earlier allocator formed its requests from the pools' bypassed head view
and took the credits in the grant cycle, and its worst path ran from the
column channel through the head view, a length compare per request, the
96-request arbiter, the winner's length and the three-operand counter update
(see ``doc/timing.rst``). Moving only the counter update out leaves the
96-request arbiter behind the column channel's input delay, which we judged
too close to the period to rely on. Hence the registered head view and the
small arbiter for arrivals. Two other cuts were weighed. Flags that only say
whether a VC can take a packet of the maximum length, with an exact check one
cycle later, would save the length select, but a VC with fewer than 9
credits would lose one or two cycles per packet. A request sent by the tile
one cycle ahead of the header would take the request forming out of the
grant cycle as well, but it changes the column channel and adds an output to
the tile's pop cycle, which is the tile's own critical path.

The allocator that followed, the RTL before the winner register, wrote the VC
ownership and a take register at the end of the grant cycle and corrected
the fit flags with a registered one-hot of that take. Its worst path
(2,738 ps against 2,285 ps) still held the fit AND-OR, request forming, a
96-request arbiter and about 21 gate levels behind it: the veto and commit,
the winner's VC, pool and length, and the decode of the take. Two cuts were
left. One registers the per-queue fit and request terms a cycle ahead, so
that the arbiters start from registers. The other, which we chose, registers
the winner and writes the VC state and the take a cycle later. Registered
requests keep the whole tail behind the arbiters, and that tail is shared by
all three sources, including the arrival path, which starts at the column
channel's input delay. They are also a grant, a pop and a tail pick behind.
Correcting them for the grant of the cycle before needs the same credit
correction as the winner register, and a follow-on would need the header
behind the owner's tail one cycle earlier, when it is the third entry of the
queue, which the pool does not show. The winner register removes the tail
and the take decode of the reserved pools for all sources, keeps the timing
that the interface states, and costs the merged view and the one-flit
vectors, which are selects from registers at the front of the cycle.

We also weighed a shared fit that assumes a pending take of 9 flits, which
would drop ``win_shr_shift_q`` and its AND-OR. It is safe, but it refuses a
long shared packet in every cycle that follows a shared grant while the
shared credits are within 9 of its length, where the exact shift would grant
it. With shared grants to other VCs in back-to-back cycles that packet loses
every such cycle, which costs throughput on the shared pool. Neither design
bounds that wait (see Three sources of grants), so the reason is the lost
grants and not a bound.

Against the earlier RTL the grants differ in one way. A vetoed request
no longer keeps the other requests of its cycle from being granted, and its
wait count no longer grows in that cycle. The interface leaves this free,
since it gives the order of requests that meet on one VC as free and states
no grant cycle beyond the zero-load latency and the counters' view of a
take. Apart from vetoes and what follows from them, the allocator makes the
grants of the earlier RTL, cycle for cycle.

Control plane ``rvr_ctrl #(RADIX, BUF_FLITS)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One instance. It holds the AXI4-Lite slave, the register file, the bank state
and table command sequencing, the link state unit (usable mask and route
version), the event totals, the per-port counters and the interrupts. Its
outputs are registered and fan out to every port.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``rvr_axi_*``
     - 
     - 
     - AXI4-Lite slave (pins)
   * - ``rvr_irq_error``, ``rvr_irq_link``, ``rvr_irq_reconfig``
     - out
     - 1 each
     - interrupt lines (pins)
   * - ``rvr_link_up``
     - in
     - RADIX
     - link states (pins)
   * - ``cfg_link_en_q``
     - out
     - RADIX
     - link enables (to pins, already gated with reset and table init)
   * - ``cfg_own_group_q``, ``cfg_own_router_q``, ``cfg_port_role_q``, ``cfg_hop_limit_q``, ``cfg_rsv_vc_q``, ``cfg_vc_map_q``, ``cfg_bank_state_q``
     - out
     - 10, 5, [RADIX] of 2, 4, [RADIX] of 12, [RADIX] of 48, [BANKS] of 2
     - configuration
   * - ``lnk_usable_q``, ``lnk_version_q``
     - out
     - RADIX, VERSION_BITS
     - candidate mask and route version
   * - ``cfg_class_mode_q``, ``cfg_class_bias_q``, ``cfg_hint_age_q``, ``cfg_hint_send_q``, ``cfg_occ_thresh_q``, ``cfg_port_slot_q``
     - out
     - [4] of 2 (class 0 field zero), [4] of 8, 12, 1, 30, [RADIX] of 4
     - adaptive selection configuration
   * - ``cfg_tbl_wr_*``, ``cfg_tbl_rd_*``
     - out
     - as listed for the input port
     - table broadcast and read request
   * - ``rte_tbl_rd_valid_q``, ``rte_tbl_rd_data_q``, ``rte_init_done_q``
     - in
     - 1, TBL_DATA_BITS, 1
     - from port 0's route lookup (init done from every port, ANDed at the top)
   * - ``inp_ing_evt_*``, ``inp_rd_evt_*``, ``rte_evt_*``, ``out_evt_*``
     - in
     - [RADIX] of 1, EVT_BITS
     - events of every port
   * - ``out_vc_empty_q``
     - in
     - [RADIX] of VCS
     - received VC-empty vectors (status)
   * - ``rvr_in_flit_valid``, ``rvr_in_flit_head``, ``rvr_out_flit_valid``, ``rvr_out_flit_head``
     - in
     - RADIX each
     - flits and headers at the pins, for the per-port counters
   * - ``out_crd_excess_q``
     - in
     - RADIX
     - credit excess reported by each output
   * - ``cfg_ds_shared_q``, ``cfg_ds_rsv_q``
     - out
     - [RADIX] of 10, [RADIX] of VCS
     - credit limits of each next router's input (``PORT_DS_POOL``)

The register bus inside ``rvr_ctrl`` carries one write and one read per cycle
from the AXI front end (``rvr_ctrl_axil``) to every register part. Each part
decodes its own addresses and drives zero data when it is not addressed, and
``rvr_ctrl`` ORs the parts together. An address that no part claims answers
DECERR, so a new part only adds its own hit and data terms. A write stays on
the bus until its part reports it done (table commands), and so does a read
(per-port counters). Every other part answers in the cycle it is addressed.

Per-port counters
~~~~~~~~~~~~~~~~~

``rvr_ctrl_counters`` keeps 19 counters for each port: one per event code 1
to 15 and the four flit and header counts. Storing 64 x 19 x 64 bits
(77,824 bits) in flops is out of the question, and a RAM gives one
read-modify-write per cycle, while one port alone can raise several counters
by up to four in one cycle. We therefore split each counter in two:

* a 9-bit pre-counter in flops, which takes every increment of its counter in
  the cycle it happens;
* the 64-bit count in a ``rvr_rf_1r1w`` of 128 x 64 bits, one for each group
  of four ports (``rvr_ctrl_cnt_bank``), addressed as {port in bank, counter}.

Each bank does one read-modify-write per cycle. A sweep pointer walks the 76
counters of its four ports, and each step moves the whole pre-counter into
RAM and restarts it with the increments of that cycle, so nothing is lost in
the handover. The add is split into two stages (low 32 bits plus the
pre-counter with the carry registered, then the high 32 bits plus the carry)
to meet 2.222 ns. A result is forwarded to a later access of the same word
from stage 2 (low half) and stage 3 (whole word, which covers the RAM's
old-data answer when a read meets the write of the same word).

A software read takes the bank's slot in place of the sweep, drains the
counter it names and returns the sum, so the value includes every event up
to the cycle before it was issued. The sweep pointer holds for that slot.
Reads are issued one at a time and take four cycles, so at most one slot in
four goes to software and every counter is drained at least every
76 x 4 / 3 = 102 cycles. A counter takes at most four increments per cycle
(one from each event source of its port), so a pre-counter never holds more
than 408, below the 511 that 9 bits can hold. The bound checker
``rvr_ctrl_cnt_chk`` asserts the drain interval (152 cycles) and the
headroom on every counter in every cycle.

A clear must act at once on up to 1,216 words. Each word has a stale flag in
flops. A clear sets the flags of the ports it names and zeroes their
pre-counters, and the next access of a stale word starts from zero instead
of the RAM word and clears the flag. Accesses already in the pipeline write
their old result, which the flag then hides. The clear is registered together
with the events, so the events of the clear cycle are dropped with the
pre-counters. Note that the RAM holds no valid data after reset, which the
stale flags (set by reset) also cover.

The high-word latch is one register for all ports: a low-word read stores
the high half of the same 64-bit result, tagged with the port and counter,
and a high-word read returns it when the tag matches.

The event totals (``rvr_ctrl_stats``) are kept as before, with the credit
excess added as a fifth event source of each port. At RADIX 64 they cost 15
registered adder trees of 320 one-bit inputs, and they spare software 64
reads for the total of one code.

Credit excess
~~~~~~~~~~~~~

``rvr_outport_credit`` compares every credit message against the limit of
its pool, from ``PORT_DS_POOL``. The sum of counter, message and the credits
taken by a grant in the same cycle is formed one bit wider than the counter,
so it cannot wrap before the comparison. Above the limit the counter loads
the limit, and ``out_crd_excess_q`` pulses one cycle later. A message in the
cycle of a link fall is ignored as before and never counts as an excess.

Links left up through a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link that is still up when reset ends carries a session whose state the
reset has cleared. The neighbour still holds credits for our buffer, and the
flits and credits that arrive belong to packets we no longer know. The link
layer ends such a link once it sees ``rvr_link_en`` low, and we count the link
as down until then. Every unit that reads ``rvr_link_up`` keeps one flag per
port, cleared by reset and set once the pin has been sampled low, and uses the
pin ANDed with its flag wherever it used the pin.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - unit
     - flag
     - what takes the gated pin
   * - ``rvr_inport_ingress``
     - ``ing_down_seen_q``
     - ``ing_link_s1``, ``ing_valid_s1`` and the ingress data enable, and through ``ing_link_up`` the route lookahead (``ing_pin_hdr``)
   * - ``rvr_outport_credit``
     - ``out_down_seen_q``
     - ``out_link_up_q``, and with it the counters, the reserved-seen bits, the allocator and the transmit
   * - ``rvr_ctrl_link``
     - ``lnk_down_seen_q``
     - ``lnk_link_up`` (flits and headers in), ``lnk_link_up_q``, the live and usable masks, ``LINK_EVENT`` and ``cfg_link_en_q``
   * - ``rvr_reconf``
     - ``peer_down_seen_q``
     - ``peer_link_q``, and with it the peer grace

``rvr_outport_xmit`` ANDs the raw pin with ``out_link_up_q``, which is high
only when the output's flag is set, so it needs no flag of its own.

The copies agree whenever it matters. Each is set by the first low sample
after its unit leaves reset. Once the pin is low it stays low until a rise,
and a rise needs ``rvr_link_en`` high, which comes at least 1,024 cycles after
the control plane leaves reset and only once the control plane's own flag is
set. So even units that left reset a few cycles apart have all seen the same
low before the next rise. A link that is down when reset ends is sampled low
in the first cycle out of reset, and every later rise finds the flags set, so
the gate adds no cycle to a rise or a fall.

The link enable waits for the flag too. Without it, software could set
``link_en`` again after ``init_done`` while a slow link layer still held the
old session, and such a link layer may then never take the link down, which
would leave the port out of service for good. With it, the enable stays low
for as long as the link layer needs to end the session.

For example, with a one-cycle reset and a link layer that takes the link down
12 cycles after the enable falls, the flags stay clear for about nine cycles
after the units leave reset. The input sends no credit and drops the flits
that arrive, the output adds none of the credit messages, no grace starts and
no link event is raised. The fall sets the flags, and the next rise is an
ordinary one with a full advertisement.

The cost is 4 x RADIX flops and one gate per use. We keep a copy in each unit
rather than one flag at the top level, so that no new net crosses the top
level and each unit's own testbench sees the rule.

Adaptive selection
------------------

Adaptive selection sits inside each input's route lookup, between the
candidate filter and the result register, so it adds no cycle: the route still
answers two cycles after the header, and the zero-load latency does not
change. We get there by doing everything that does not depend on the table
read in the first route cycle.

.. list-table:: Route cycles with adaptive selection
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - 1 (``_s1``)
     - group RAM read, bank and table, containment checks, legal-hop bit per port (as before); class mode and bias sampled; occupancy levels of the packet's class picked for every port; the four Valiant candidates of the prefetch entry filtered and costed, the best one found and the UGAL threshold ``2*V + bias`` formed
   * - 2 (``_s2``)
     - minimal candidates filtered (as before) and costed from the registered occupancy and the hint vectors; least-cost minimal candidate found from the hash slot; UGAL compare against the registered threshold; routing word rewritten

The unit itself is ``rvr_route_adapt``. It takes the legal bits and 3-bit
costs of the minimal candidates and the registered Valiant summary, and
returns the chosen candidate, whether it is Valiant and whether anything was
found. The least-cost search first rotates the candidates so the hash slot
comes first and gives an illegal candidate cost 7, then compares them in a
two-level tree in which the left side wins ties, so it is four 3-bit compares
deep. The UGAL compare is a 3-bit against a 9-bit value, and the factor of two
is a shift. In the second cycle the longest path runs from the group RAM
output through the hint select (a ``32*RADIX``-to-1 mux of 2 bits, ten levels
at radix 64) into the cost adder, the tree and the final select. It has not
been timed yet.

Prefetch entry
~~~~~~~~~~~~~~

The Valiant candidates come from one prefetched group table entry per input,
so the header's own table read is not shared. Each bank of the group table is
built as two RAMs, one holding the even groups and one the odd groups, and
the prefetch reads the active bank every cycle once the tables are
initialised. Every input runs the same 11-bit LFSR, reset to 1 and stepped
every cycle, and takes its low ten bits XOR the port number, so no two inputs
read the same group in one cycle. The port number is folded in after the LFSR
rather than into its seed so that the reset value stays a constant when an
input port is synthesized alone.

When a lookup or a bank check (see Class 0 ordering inside the router)
reads the active bank in the same cycle and its group falls in the same half
as the LFSR's group, the prefetch flips the lowest bit and reads the
neighbouring group in the other half instead. A lookup and its check read
the same half, one RAM in each bank, so the prefetch always has the active
bank's other half. Checks are made only at inputs that are not terminal,
which make no source decision, so they do not skew the choice at terminal
inputs. The read is skipped when
the group it would read is our own. The next cycle the entry is captured
together with its group and its bank, provided it has at least one valid
candidate, so a group the fabric does not use never replaces a good entry.
A source decision therefore uses the group read two cycles before its first
route cycle, and back-to-back headers, one-flit packets included, get a new
intermediate group in every cycle.

The flip skews the choice only while lookups keep to one half. If every
header of a run goes to an even group, for example, the run's intermediate
groups are all odd, which still spreads them over 512 groups. With
destinations in both halves the choice stays uniform. ``make test-route``
(``tb_adapt``, prefetch case) sends 256 back-to-back one-flit headers in
Valiant mode, half of them to each half of the table, and requires at least
192 distinct intermediate groups and no group more than four times.

The split needs no more macros than one RAM per bank, because a 1,024-word
bank is built from four 256-word macros either way (see RAM macros).
A second read port would need a dual-port macro, which the platform does not
have, and a copy of the table for the prefetch would double the group
table's 512 macros at radix 64.

The entry is cleared in the cycle after the active bank changes, and a packet
uses it only when the packet is routed with the entry's bank (design review
case S5). A header that meets the clearing cycle sees no Valiant candidate
and goes minimal.

Occupancy and hint broadcast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each output works out its occupancy levels in ``rvr_outport_occ``. The first
stage picks the reserved counters of the class's three mapped VCs, by the
allocator's registered copy of the map (``out_vc_map_q``), and adds
them in pairs with the shared counter, and the second adds the pairs and
compares with the three thresholds, so ``out_occ_q`` (2 bits per class) is
two cycles behind the credit counters. ``rvr_route_bcast``, one instance at
the top, registers every output's levels once more and fans them out to every
input (``rte_occ_bc_q``, ``8*RADIX`` bits), which gives the three cycles of
the specification.

The same module works out the hint of each of the 16 global slots from the
registered levels, port roles and slot numbers, as an OR of thermometer codes
over the global ports of each slot, and hands the vector to every output
(``rte_slot_hint_q``). An output on a local port keeps a 4-bit slot counter
and writes that slot's hint into the routing word of each header in its
output register.

A local input keeps the neighbour's hints in ``rvr_inport_hint``, sixteen
2-bit values with one age counter each. It writes a slot from the header in
the first route cycle of every new header (re-routes excluded), counts the
age up to ``HINT_CFG.age`` and then reads the slot as 0. Every input's vector
is registered again in ``rvr_route_bcast`` and reaches every route unit
(``rte_hint_bc_q``, ``32*RADIX`` bits). This broadcast is the widest new
wiring of the feature: at radix 64 each route unit takes 2,048 hint bits and
512 occupancy bits.

Broadcast width
~~~~~~~~~~~~~~~

At radix 64 the broadcast is 2,560 nets, each from one register in
``rvr_route_bcast`` to the route units of all 64 inputs, so 163,840 sink pins.
The inputs sit in eight tile rows across the die, and a net that reaches all
of them is about one trunk per row plus a spine, roughly nine die edges. The
output port is 50,209 um\ :sup:`2` after synthesis (``make synth-rvr_outport``,
see Synthesis and timing). Taking the tile and the input port as the same,
which their cell and macro counts suggest, the router's cells and macros are
about 10 mm\ :sup:`2`, so the die edge is about 4.5 mm at 50% utilisation,
each net is about 40 mm and the broadcast about 100 m of wire. These counts
come from the RTL and the unit runs. The netlist of the top level with the
units as black boxes (``make synth-rvr_router``) agrees with them: the 2,048
hint and 512 occupancy nets of ``u_bcast`` each reach exactly the 64 input
ports, with no gate of the glue on them. With a repeater every 150 um that is some 700,000
buffers, the cell count of two or three tiles. The farthest input is about
9 mm of Manhattan distance from a central register, which at roughly 60 ps per
mm of repeated upper metal is about 550 ps.

We keep the full width. The route unit reads the hint of whichever port and
slot its table entry names, and the tables are written at run time, so any
entry can name any port and any of the 16 slots. No fixed subset of the bits
can be left out, and a mask kept per input would save logic but no wires.
The same holds for the port roles, which decide which hints count. The
occupancy bits are all used too, because the class of the next packet picks
its two bits per output only in the route unit.

The timing budget is the one that the route unit is synthesized with: its
broadcast inputs carry the quarter-period input delay (556 ps), and the route
unit meets its clock with that (``make synth-rvr_route``). If layout shows a
longer wire, the register in ``rvr_route_bcast`` is replicated once per tile
row and placed with the row, each copy feeding the eight inputs of its row.
That keeps the number of cycles, so the three cycles of occupancy delay that
the specification gives stay as they are, and it shortens the longest leg to
about one row's width. The replication is a placement choice and is not in
this release.

Link state
~~~~~~~~~~

A port leaves every candidate set through the legal-hop bit, which already
includes ``lnk_usable``, so a port that goes down or is disabled is filtered
from the first decision that sees its usable bit low, minimal and Valiant
alike. The output's credit counters are zeroed with the link, so its
occupancy reads 3 three cycles later and stays there until the peer
advertises credits after retraining. The hint vector of a local input is
cleared when its link goes down.

Class 0 ordering inside the router
----------------------------------

An input keeps the class 0 packets of each VC in one ordered list, whatever
their target column, and the packets of classes 1 to 3 in lists per VC and
column. The per-column lists remove head-of-line blocking for the unordered
classes. The ordered list costs class 0 some of that, and we accept it
because a class 0 packet that has to be routed again must stay ahead of
newer packets of its VC. With per-column lists it would be appended behind a
newer packet in another list, and the version fence would then either hang
both or let the newer one pass.

Every class 0 route decision is tagged with a segment number of its input VC
(12 bits). Equal tags must mean that two decisions for one destination give
one output, because then the output keeps their order. A class 0 decision
reads the candidate sets, ``OWN_ID`` and one bank of the tables. Within one
segment the route version, the bank states and ``OWN_ID`` stay as they are,
and so do the entries of every bank that is not open, because an entry
changes only while its bank is open. The route lookup also works out whether
the other bank would send the packet elsewhere (see Bank check below). A
decision is bank-bound when both banks find a candidate and name different
ports, or when the check is not made and the packet is forwarded. It is
bank-free when the other bank names the same port or finds no candidate, and
whenever the packet is dropped. A segment is bound to a bank from its first bank-bound decision
on. The segment moves on by one at a decision when any of the following holds
since the VC's previous class 0 decision:

* its route version differs from that of the previous decision, or the
  version has moved 128 or more since then, so equal tags mean an equal
  version even after the 8-bit version has gone round;
* it is bank-bound, and the segment is bound to the other bank;
* a bank has changed state, or ``OWN_ID`` has changed value, between the
  first route cycles of the two decisions.

A segment that moves on starts unbound, and is bound to the decision's bank
if that decision is bank-bound. Within one segment, therefore, every packet
for a destination d that enters the switch goes to one output. If both banks
find a candidate for d, a bank-bound decision for d read the segment's bank,
and a bank-free one names the port that both banks name. If one bank finds
no candidate for d, every decision for d with that bank is a drop, because
neither the entries nor the candidate sets change within the segment, and
the other bank's decisions all name its one port. A drop never enters the
switch and is not held by the fence. The escalation filter reads the hop
state of the header (phase and local flag) beside the entry, and all class 0
packets of one input VC carry one hop state: the previous router's map gives
each VC one level (interface, Routing), that level is the phase there, and
the role of the link fixes the phase and local flag here. A class 0 packet
never takes the non-minimal flag.

The second rule is needed because a header from another router keeps its
epoch. While the fabric commits, the routers on either side of ours stamp
different banks, both banks are active or standby here under the bank reuse
rule, and one neighbour can forward packets of both epochs for one
destination on one VC. Both are routed in one route version, with two banks
whose entries can name different ports. For example, packet A of epoch 0 is
routed with bank 0 to port 0 and waits there for credits, and packet B of
the same VC and destination comes with epoch 1 and is routed with bank 1 to
port 1. Both decisions are bank-bound, and without the step B would have A's
tag and leave first. A header of an open bank is re-stamped and routed with
the active bank, and its decision is bank-bound because the open bank is not
read. A commit changes the bank states and so steps the segment by the third
rule. The level of a hop is the phase that the header brings, so two
decisions that give one output also give one output queue.

The third rule covers a bank that is opened, rewritten and closed between
two decisions that both read it. Open and close do not step the route
version, and a bank's entries change only while it is open, when no header
reads it. ``OWN_ID`` chooses the table and allows the terminal hop, and a
write to it steps no version either. The ordering unit compares the bank
states and ``OWN_ID`` with their values one cycle earlier and delays the
difference by the two cycles from a header's first route cycle to its
result, so the change meets the result of the first header that read the new
value. A change that meets no class 0 result of a VC sets the VC's guard
bit, which the next decision of that VC reads as a new segment. A head that
is routed again takes the segment that a new decision would take in the same
cycle.

In steady traffic none of the three rules fires. Each step makes the
decision's packet wait until the older class 0 packets of its VC have left
the switch, which costs 11 cycles to idle outputs. While a neighbour forwards
headers of both epochs on one VC, which lasts from the first to the last
router's commit of a fabric-wide change plus the stragglers of the old
epoch, a step is taken only between a bank-bound decision and an earlier one
of the other bank in the same segment. For a destination that both banks
send to one output every decision is bank-free, so headers of either epoch
stream as they do in one epoch (``epoch_rate`` in ``make test-top``). For a
destination whose output the change moved, each change of epoch between its
headers steps, and that step is what keeps them in order. Every packet of the
VC behind a stepped decision waits with it, since class 0 has one ordered
list per VC, so while such headers arrive the others of the VC lose rate as
well. The rule is kept per segment and not per destination, so a bank-bound
decision for one destination also steps after a bank-bound decision of the
other bank for another destination, where the order could not break. That
costs the same 11 cycles. Both costs are listed in the known issues. Keeping
the binding per hash slot of the destination instead of per segment would
remove most of the second, for 8 flops per VC, and is not built. A bank command or an ``OWN_ID``
write costs one such wait per VC. The remap fence counts, the session rule
and the drop accounting do not read the segment, so the steps leave them as
they are. The list manager's sticky bit, which closes a VC's fence once its
segment has moved 2,048 past the tag in flight, can close sooner, and that
only makes a head wait for the in-flight count to reach zero.

Bank check
~~~~~~~~~~

The route lookup of a class 0 header from an input that is not terminal
reads the entry of both banks when the other bank is not open: the group RAM
of the other bank at the same address, which holds the same half of the
groups, and the other bank's router or terminal entry from the flops. In the second route
cycle the candidates of both banks go through the same legal-hop filter and
each through its own copy of the deterministic choice from the hash slot,
with the candidate sets and escalation bits of the decision. The copies take
no cost, as class 0 has none, so the compare sits beside the adaptive choice
and not behind it. The decision is bank-bound when both copies find a
candidate and name different ports. The result register ``rte_res_same_s3``
carries the inverse beside the route result, and is also set for every
drop. The check is not made for a header from a terminal input, which is
always routed with the active bank, for a class 1 to 3 header, for a
re-stamped header or when the other bank is open, and a forwarded decision
is then bank-bound. It adds no cycle.

The second group RAM read needs no port: a table command reads or writes only
an open bank, and the check never reads an open bank. The check's RAM read
is gated like the lookup's, by the end of the table clear and by the group
table being the one in use. The Valiant prefetch reads the active bank's
other half whenever a lookup or a check reads the active bank, as it does
for a lookup alone, and an assertion per RAM holds that at most one of the
clear, a write, a read-back, a lookup, a check and the prefetch reaches it in
a cycle. Per input the check costs one group RAM read per class 0 header
from another router, a 44-bit select of the other bank's RAM output, the
other bank's router and terminal entries registered for the second cycle
(35 flops), four candidate extractions and legal-hop filters, two
deterministic choices, a 6-bit compare and one result flop.

The ordering unit ``rvr_inport_order`` holds this state in one
``rvr_inport_order_vc`` per input VC: the segment, the version of the last
decision, the bound bit and bank of the segment, the guard bit, and the three counts of the remap fence
described under Next router. Each VC module steps its own segment from its
own registers. The unit itself decodes the VC of every event, watches the
bank states and ``OWN_ID``, and selects the tag of the decision in hand from
the registers of that VC, so the VC modules can be laid out as one repeated
part.

Each input VC keeps the tag of the last class 0 packet it sent into the
switch and the number of those packets whose departure has not yet been
reported. The head of the ordered list is sent only when that number is zero
or its tag matches. When the head's output has left the live mask, the header
is read again and routed in place, and it takes the current segment. The
older packets are either delivered or dropped by their output, and both send
a departure notice, so the fence always opens. A sticky bit per VC closes
the fence until the number is zero once the VC's segment has moved 2,048
past the tag in flight, so a tag can never match a live packet of another
route state. For example, a packet P that waits in the list while the
version moves through 256 steps gets tag s, and a packet H that arrives
after the steps gets s + 1, so H waits until P has left the switch. ``make
test-inport`` (``version_wrap``) runs that case and the one where P is
already in the switch when the version goes round.

Reconfiguration controller
--------------------------

The reconfiguration controller (``rtl/reconf``, prefix ``rcf_``) changes a
port's VC map and a usable port's role under traffic. It also owns the
epoch-seen and epoch-present flags, and it gives the class-mode register,
the quiesce bound and the reconfiguration interrupts their meaning. Table
commits and enables are not routed through it. They already take effect at
packet boundaries in the route lookup (see below), and the controller only
adds the drop reason and the route-version rule that they need.

The controller sits at the top level next to ``rvr_ctrl``. It decodes its own
addresses on the control plane's internal register bus and answers reads in
the same cycle, like the other register parts. It runs one operation at a
time. One operation acts on a list of ports and visits them in ascending
order, one port at a time, so only one output is ever held. A role change
(see Port roles and disables) runs beside it.

VC remap, one port
~~~~~~~~~~~~~~~~~~

A remap moves map entry ``e`` (class c, level l, ``e = 3c + l``) of output
``p`` from its old VC a to a new VC b. The output side works as follows.

1. Hold. The controller raises ``rcf_hold_q`` for (p, e) at edge g. The
   output registers it, so the VC allocator of output p can still grant a
   header of queue e in cycle g and grants none from cycle g + 1 on, in any
   column pool. Other queues and VCs are granted as before.
2. Quiesce. The controller waits until the output reports that no packet of
   queue e is in progress (``out_ql_active`` low for e), which means the last
   tail on VC a for this level has been picked. It counts the cycles of the
   wait in ``rcf_wait_q``. It reads ``out_ql_active`` from cycle g + 1 on,
   the first cycle in which a grant made in cycle g shows there.
3. Swap. In one edge the controller writes entry e of the port's map to b.
   For class 0 it also sets the output's fence for level l with fence VC a.
   The hold stays up for one more cycle and drops on the next edge, because
   ``PORT_VC_MAP`` is registered once more in ``rvr_ctrl``. The output
   registers the map and the hold alike, so the allocator sees the hold fall
   in the same cycle as the new entry. The next header of queue e is granted
   on VC b.
4. Fence (class 0 only). Every class 0 header of level l that the output
   grants on VC b while the fence is set leaves with routing-word bit 25 set
   and bits 29:26 equal to a. The fence clears once VC a has drained: the
   reserved credits of a are all home (9), the shared counter equals the
   shared pool size of the next router (``PORT_DS_POOL``), and in that cycle the
   registered VC-empty vector has bit a set. The empty vector is registered
   with the credit message of the same cycle, so it was sent after every
   credit that the counters already hold.

The decision to mark a packet is made at grant and stored with the VC, so a
packet granted before the fence clears is marked even if it is sent after.
A fence that stays set longer than needed only makes the next router compare
one more count, whereas a fence that clears early would let a class 0 packet
pass an older one. Hence the drain condition errs on the late side: a VC of
the same level used by another class also keeps the reserved credits away
and delays the end of the fence.

The fence state survives a link drop. The counters go to zero when the link
falls, so the fence cannot clear until the new advertisement has brought the
credits back, and packets sent after link up are still marked. While a fence
of level l is set, two remaps are refused at that port, because the header
can name only one fence VC:

* moving level l to a third VC c (a to b, then b to c), since packets on c
  would be fenced against b only and could pass an old packet on a;
* moving an entry of another level onto the fence VC a, since its class 0
  departures would count toward level l's snapshots, and the next router's
  VC a would hold two levels at once.

A remap of level l back onto its fence VC (b back to a) is allowed. The
new packets on a queue behind the old ones in the next router's ordered
list, and the fence VC becomes b, the VC just left. The next router's
snapshot rule keeps that safe (see the ordering model findings). The fence
is only marking. It stalls nothing here and is not bounded, so the remap
counts as done at the swap, and the drain (at least one credit round trip,
513 cycles on a 100 m cable) runs on after it.

Classes 1 to 3 have no order, so their remap is steps 1 to 3 without a
fence. A remap that leaves the entry on its VC swaps without a fence too.

The hold costs the inputs almost nothing. Every queue e packet at output p
maps to VC a, and VC a carries one packet at a time, so while the packet in
progress has not sent its tail no other queue e header could be granted
anyway. The hold only delays the next grant by the few cycles the
controller needs to see the queue idle and to put the new entry in force. An input that waits behind a slow
packet on VC a waits just as long without a remap.

Next router
~~~~~~~~~~~

An input that receives a class 0 header with the fence flag on VC b and fence
VC a stores with that packet a target. Each input VC counts the class 0
headers it has accepted and the class 0 packets that have gone, by a
departure notice or a discard at the input, both in 64 bits. The target is
the accepted count of VC a when the fenced header is accepted, which equals
the gone count so far plus the class 0 packets of VC a present. The fenced
packet stays at the head of VC b's ordered list until the gone count of VC a
has reached the target, compared as a signed difference of 64 bits. Later packets on VC
a are themselves held behind a fence when needed, so the count cannot reach
the target early. The exception was a later packet of VC a that is
discarded at the input, which does not wait for its own fence. Counted as
gone at once, it could make up the count while an older packet of VC a was
still in the switch, and an older fenced packet on VC b could then leave
before it. ``rvr_inport_order`` therefore counts a class 0 discard into the
gone count of its VC only when no class 0 packet of that VC is in the switch.
It keeps the number in the switch per VC (launches seen on the row bus lane
at stage 5, minus departure notices) and a count of discards not yet
counted, and adds the waiting discards in the first cycle in which the
number in the switch is zero. A discard is reported from the same register
stage as the lane, so every packet that entered before the discarded one is
already in the number. Later packets of VC a in the switch delay the count
too, which only makes the fence wait longer. Under the remap rules those
later packets are fenced against VC b behind the very packet that waits, so
they cannot keep the number above zero while it waits. The session counts
take discards at once, because a marked packet is held, discard included. The target travels in the packet's descriptor and survives
a re-route, a discarded fenced packet does not wait, and once a head's fence
has opened it stays open, so a long wait afterwards cannot wrap the compare.
``make test-inport`` (``remap_fence``) runs design review case D5 and the
case where one of the older packets is discarded at the input.

The target is compared only while the packet is at the head of its list,
and a fenced packet can wait behind a blocked head of its own list for any
time while packets of VC a keep going. With the 11-bit counts of earlier
trees the signed difference wrapped after 1,024 of them, and the packet was
then held until about 1,024 more had gone, for ever if VC a went quiet. We
now keep the accepted and gone counts and the target at 64 bits
(``FENCE_CNT_BITS``). The gone count of one VC grows by at most one per cycle
on average, because the input sends at most one flit into the switch and
discards at most one packet per cycle, so 2^63 takes over 600 years at
450 MHz and the difference cannot wrap in the life of the part. No queue,
number or release event is needed, so there is nothing to fill up, and the
compare at the head stays as it was.

We looked at a release per fence as the session fence does it, with a small
number in the descriptor and a queue of pending targets checked every cycle.
Fences start under traffic, with up to a buffer of credits already at the
sender, so a full queue cannot be kept closed by holding credits, and every
way we found of folding a new target into a full queue makes an older packet
wait for a newer one, which can deadlock when a level moves between two VCs
and back while its old packets are held. Checking every pending target each
cycle needs storage for as many targets as the buffer holds packets.

The cost is the width. Per input the two counts take 1,536 flops (1,272 more
than before), the head and second-packet targets of the ordered lists
another 1,536 (1,272 more), and the route pipeline copies 159 more, about
2,700 flops in all, or about 173,000 at radix 64. The descriptor grows from
138 to 191 bits, which still fits the three 64-bit columns of register-file
macros that 138 bits already take. The compare is a 64-bit signed difference
behind the 12-to-1 select of the fence VC, into the register that holds the
fence closed (in the list's ``rvr_inport_fence``), and it is not in the
request path.

Quiesce bound and abort
~~~~~~~~~~~~~~~~~~~~~~~

``rcf_wait_q`` holds the number of held cycles so far, the current one
included, and counts every cycle of step 2 from 2 in cycle g + 1. The
output keeps the level held for two cycles after the swap cycle (the hold's
last cycle, then the first cycle in which ``PORT_VC_MAP`` reads b) and for one
cycle after an abort (its registered hold). A swap is therefore started only
while the wait plus 2 is within the bound, and the controller aborts when the
wait plus 1 reaches it. The bound is the ``QUIESCE_BOUND`` register, taken as
256 when it holds more and as 4 when it holds less, because an idle level
needs the first held cycle, the check in g + 1 and the two cycles after the
swap. On an abort the controller drops the hold and leaves the map and the
fence of that port as they were. A bound written lower than the wait plus 1
aborts in the first cycle in which the controller sees it. The output
therefore holds a port for at most the bound, on a swap and on an abort, or
for at most the old bound when the bound is lowered during the wait. An abort
can only happen before the swap. Nothing else was changed
before the swap, so this restores the port exactly. It then sets status code
``ABORT`` with the port number, sets ``IRQ_STATUS`` bit 3 and ends the
operation. Ports earlier in the list keep their new map, and ports later in
the list are not visited. There is no rollback, because a remap back is a
remap of its own that could also reach the bound. ``RCF_DONE`` lists the
ports that swapped and the status names the port that stopped the walk, so
software can remap the earlier ports back with a second command.

The table follows one port through a remap of entry e from VC a to VC b.
Queue e of tile row 0 has a 1-flit packet P at its registered head, VC a is
free with credits, and a second header Q waits behind P. The bound is 5 or
more. The controller raises the hold at edge g. Cycles are those in which the named register holds
its value.

.. list-table:: Remap of one port with a grant in the first held cycle
   :header-rows: 1
   :widths: 7 27 22 44

   * - cycle
     - controller
     - ``rcf_hold_q``, map register
     - output
   * - g
     - ``HOLD``
     - 1, a
     - ``hold_in_q`` is still 0, so P is granted on VC a as a waiting
       header. Edge g + 1 sets ``queue_active_q``.
   * - g + 1
     - ``QUIESCE``, wait 2, busy, count
     - 1, a
     - ``hold_in_q`` is 1, and from now on no header of queue e is granted.
       P is pending and its tail is picked. ``out_ql_active`` shows P.
   * - g + 2
     - wait 3, idle, swap
     - 1, a
     - ``out_ql_active`` reads 0
   * - g + 3
     - swapped, ``rcf_map_wr_valid_q`` and ``rcf_fence_set_q``
     - 1, a
     - ``hold_in_q`` is 1, ``map_in_q`` names a
   * - g + 4
     - ``GAP``
     - 0, b
     - ``hold_in_q`` is 1, ``map_in_q`` names a. The fence of a class 0
       level is set.
   * - g + 5
     - ``GAP``
     - 0, b
     - ``hold_in_q`` is 0 and ``hold_q`` 1, so Q asks as a released header,
       by ``map_in_q``, which names b. Q is granted on VC b. Its stored
       request is vetoed, because ``map_hot_q`` still names a.
   * - g + 6
     - ``GAP``
     - 0, b
     - ``map_hot_q`` names b, no veto

The controller holds the port for 4 cycles (g to g + 3), the wait of 3 at
the swap plus one, and the allocator holds queue e for the same 4 cycles one
cycle later (g + 1 to g + 4). The held time of the interface runs from g to
g + 4, the first cycle in which ``PORT_VC_MAP`` reads b, so it is 5 cycles,
the wait at the swap plus 2. A bound of 5 is the lowest at which this swap
is made. With a bound of 4 the controller aborts in g + 2 (wait 3), the
allocator releases queue e in g + 4, and the port is held for 4 cycles. With
queue e idle at g the swap comes in g + 1 and the port is held for 4 cycles,
the floor of the bound. The check in g + 1 is safe because the hold reaches
the allocator in that cycle, so ``queue_active_q`` then shows every grant of
queue e there will be. A registered flag, as on the earlier RTL, showed a
grant of g only in g + 2, so the check had to wait a cycle and an idle level
was held for 5 cycles. The hold release and the map change meet at the
allocator in g + 5 as they met in the controller's cycle after the hold fell
before, so the veto, the released request and the fence mark keep their
outcome. An abort leaves the map at a. In the cycle ``hold_in_q`` falls, a
header at the head of an idle queue e asks on VC a as a released header. At
an abort the packet that kept the level busy usually still owns a, and its
queue then asks for nothing in that cycle, because its follow-on waits for
``hold_q`` to fall too. From the next cycle on it goes on as without a hold.

Between two ports the controller leaves ``RCF_GAP`` (16) cycles with no
hold, so that an input whose head waited for one held output can move before
the next output is held. A held output blocks only one (class, level) queue,
and only for at most the bound, so no input waits more than 256 cycles for
the controller. The bound is proved at radix 4 (``make formal``, see
``doc/formal.rst``).

Legality
~~~~~~~~

A remap command is checked when it is written, for every port of its list,
and refused as a whole with SLVERR when any port fails. Because the old map
already gives each VC one level, it is enough to compare b with the entries
of the other two levels. The fence rules above are checked next. The peer's reserved set is learned at the output:
bit v of ``out_rsv_seen_q`` is set by any reserved credit message for VC v
and cleared while the link is down. A VC whose bit is clear has no reserved
space advertised at the peer, so a map that uses it is refused. A peer that
held a full VC at link up advertised nothing for it, and a remap to that VC
is refused until a credit for it comes back. That is conservative, and
software can retry. A remap on a port whose link is down is refused for the
same reason. The peer check covers every VC of the map the port would have
after the remap, not only b, because the next router can drop a VC from its
reserved set at a later link up and so make an accepted map illegal. The
same comparison of the current map against ``out_rsv_seen_q`` is shown live
in ``PORT_RCF`` bit 28, qualified by any bit of ``out_rsv_seen_q`` being set
and by the end of the advertisement grace described below.

``PORT_VC_MAP`` writes, allowed only with link enable clear, have no fence
of their own. A write that moves a class 0 entry is therefore refused while
the port's link is up, while the VC-empty vector last received from the next
router shows a packet on the old VC, or while any fence of the port is set.
The link term is needed because the link layer may keep the link up for any
time after link enable falls, and while it is up the VC-empty vector lags the
packets sent by a cable round trip. A class 0 packet sent on the old VC just
before the write would then be ahead of the next one on the new VC with
nothing to order them at the next router. Once the link is down, every
packet still on the old VC is dropped at this output, and the next session
is ordered by the session rule (see Class 0 across link sessions). A write is also refused
when the resulting map uses a VC outside the reserved set of
``PORT_DS_POOL``, because traffic on such a VC would run on shared credits
alone. After a reset of this router the map and the fences are back at their
reset values, and the next router's session fence (see Class 0 across link
sessions) keeps the class 0 packets that it still holds ahead of ours.

The live peer check of ``PORT_RCF`` bit 28 raises ``IRQ_STATUS`` bit 8 when
it sets at any port. A peer that advertises no reserved VC at all leaves bit
28 clear, so bit 29 reads 1 when no reserved message has been seen. Neither
bit may look at a session before its advertisement is in, or every link-up
would see a map that uses VCs whose messages are still on their way and raise
bit 8. The controller therefore keeps, per port, a flag that a credit message
of either pool has arrived since the link came up (``peer_crd_seen_q``, from
the credit pins and cleared while the link is down) and a 5-bit count of the
cycles since then (``peer_age_q``), which stops at 16. The flag takes the
credit valid registered from the pins ANDed with the link registered in the
same cycle, so a message in the cycle of a link fall starts nothing. Both
bits are ANDed with that registered link and with the count at 16, so they
read 0 up to the 17th cycle after the first message (t + 17), still show in
the first cycle in which the link pin is low, and read 0 from the cycle after
it. The count reaches 16 only while the flag is set, so the flag needs no
term of its own in the AND. ``rcf_irq_peer_q`` takes the rise of each bit of
each port on its own, so a fall of bit 29 and a rise of bit 28 in one cycle
still raise ``IRQ_STATUS`` bit 8. The grace starts at the first message and not at
the rise of ``rvr_link_up``, because on a long cable the advertisement
arrives a cable delay after the rise. An input of this design sends its
advertisement in one round of at most 13 consecutive cycles, served round
robin from the pending counts that the rise loads (``rvr_inport_credit``), so
the last message is in ``out_rsv_seen_q`` four cycles before the grace ends.

Bit 29 needs no flag of its own for the shared pool. Once the grace has
ended with no bit of ``out_rsv_seen_q`` set, every message of the session
was a shared one. The grace also lets a peer send its advertisement in any
order, because the Credit protocol does not fix the order of the messages. A
peer whose reserved space was all full at link up shows bit 29, and one
whose reserved space of some mapped VC was full shows bit 28, until a
reserved credit of that VC comes back. Both are on the conservative side,
and software confirms with ``PORT_RCF`` after a credit round trip. The remap
checks do not wait for the grace. They read ``out_rsv_seen_q`` directly, so
a remap onto a VC not yet advertised is refused during the grace as well.
They are made once, at the command, and not again when the walk reaches a
port, so a port whose link flaps during the walk can be swapped onto a VC
that its new session does not advertise. Bit 28 and bit 8 then report it. A
``PORT_VC_MAP`` write with link enable clear but the link still up can do
the same, because it is checked against ``PORT_DS_POOL``. The interface
lists both as expected causes of bit 8.

``PORT_DS_POOL`` writes are not checked against the map. The register
describes the next router as it is, and a next router that has dropped a VC
from its reserved set must be recorded before the map can be moved off that
VC. Bit 28 and ``IRQ_STATUS`` bit 8 report such a port until its map has
moved.

Class modes
~~~~~~~~~~~

``CLASS_MODE`` holds the mode of classes 1 to 3. A write that would give
class 0 any mode other than deterministic is refused. The register reaches
the route lookups through one register stage, so every input sees a change
in the same cycle. The route lookup samples the mode of a header's class with
the header in its first cycle and uses only that sample, so one decision
never mixes modes. A packet that is routed again at its input is a new
decision under the mode of that moment, and the source group's non-minimal
choice is already sticky in the header.

Port roles and disables
~~~~~~~~~~~~~~~~~~~~~~~

Enable changes, and role writes that make a port disabled or enabled, reach
the route lookups two edges after the write is taken: ``PORT_CFG`` is written
on the first, and ``rvr_ctrl_link`` registers the usable, switched-off and live
masks (``lnk_usable_q``, ``lnk_off_q``, ``lnk_live_q``) on the second. A
header whose first route cycle is the cycle after the write therefore still
sees the old state, and the interface gives the write's response as the
boundary. A link edge takes one edge, because ``rvr_ctrl_link`` reads
``rvr_link_up`` straight from the pins, so a header sees the link as it was
in the cycle before its first route cycle. Packets in the switch finish, and
waiting packets whose output has left the live mask are routed again (class
0 in place). The live mask is link up, enabled and not disabled, which is
what the interface calls usable, and a pending role change does not touch
it. The mask the route lookups filter with, ``lnk_usable_q``, is the
interface's candidate sets: the live mask less any port with a role change
pending. Despite its name it is not the usable set, and ``PORT_STATUS`` bit 1
reads it. The role vector that the route lookups
see is registered together with the masks and the version, so a header never
pairs a new role with an old version.

A role write that changes the role of a usable port from one of terminal,
local and global to another is a hardware operation of the controller, the
role change. Its job is to keep a packet that was routed for the old hop type
from leaving under the new role. It runs as follows.

1. Leave. The write is taken by ``rvr_ctrl_ports``, which keeps the old role
   in ``PORT_CFG`` and hands the port and new role to the controller. The
   controller sets the port's bit of ``rcf_role_pend_q`` on the next edge, and
   ``rvr_ctrl_link`` drops the port from the candidate mask one edge later,
   the same two edges that an enable clear takes. The port is also counted as
   switched off under its old role, so a packet whose counted candidates
   (interface, Containment) are all switched off is dropped with
   ``DROP_DISABLED``. The version steps, as for any change of the mask.
2. Keep. The input lists do not see the candidate mask. They see the live
   mask (``lnk_live_q``: link up, enabled and not disabled), in which the
   port stays, so packets already routed to it are not routed again and leave
   on it with the routing word they were given.
3. Settle. The controller waits ``ROLE_SETTLE`` (12) cycles. The last route
   decision that could take the port has its first route cycle one cycle
   after the write, its result two cycles later, and its route notice
   reaches the port's count (see Route counts) four cycles after that, so by
   then every packet routed to the port is counted.
4. Drain. The controller waits until the route count of the port is zero:
   no packet routed to it waits at an input or in the re-route pipeline, and
   none is in a tile or in the port's output ahead of its header pick.
5. Commit. The controller raises ``rcf_role_wr_valid_q``, and on the next
   edge it clears the pending bit while ``rvr_ctrl_ports`` writes the new
   role into ``PORT_CFG``. One edge later
   ``rvr_ctrl_link`` registers the new role and the port's return to the
   candidate mask together, and the version steps once. A ``PORT_CFG`` write
   to the port in the commit cycle that keeps the old role in its role field
   is no role write and is accepted. ``rvr_ctrl_ports`` writes its other
   fields and the commit's role on the same edge, and the commit is written
   after the register write in the same block so that it wins the role
   field.

A time-out that expires before step 5 aborts the change. ``role_timer_q`` is
1 in the cycle after the write and counts every cycle, and the change
expires in the first cycle in which it reaches the limit (``ROLE_TIMEOUT``,
at least 32), so a change written in cycle w ends in cycle w + T. The limit
is read from ``role_timeout_q`` in every cycle, so a ``ROLE_TIMEOUT`` write
applies from the next cycle, and one at or below the count ends the change in that
cycle. The settle time puts the earliest drained end at w + 13. The pending bit is cleared, ``PORT_CFG`` keeps the old
role, and the port is back in the candidate mask with its old role. Nothing
else was changed, so nothing is left over for the next change. When the
drain ends in the cycle in which the time-out expires, the commit wins.
Nothing in the operation holds a grant or a list, so it stalls no input. Its
cost is that the port takes no new packets until its own packets have gone,
and packets whose counted candidates are all switched off are dropped for
that time.

The controller runs one role change at a time. A second role write that
would start a role change while one is pending, at the same port or
another, is refused with SLVERR and status ``BUSY``, and the pending change
goes on. A write in the end cycle of the change (drain done or time-out)
is refused, and so is one in the commit cycle that follows a drain, because
``rvr_ctrl_ports`` counts ``rcf_role_wr_valid_q`` as pending so that a new
role never merges with the one being written. Such a late refusal must not
hide the outcome, so ``role_code_q`` takes ``BUSY`` only when the change is
still pending after the cycle (state not ``R_IDLE``, neither drained nor
expired), and the outcome written in the end cycle stays. A write that does not change the role of a
usable port (an enable, link enable or slot write, a role write to a port that
is not usable, a write that makes the port disabled) acts at once as before,
except that a write to the pending port that changes its role field is
refused as a second role write. Clearing ``enable`` of the pending port takes
it out of the live mask, so its waiting packets are routed again, which
moves them out of its count, and the change goes on.

The operations that can meet on this state work out as follows.

* A remap of the pending port, or a role change of a port under remap. The
  remap holds one (class, level) queue of the output and the role change
  holds nothing, so they run side by side. The remap's hold is still bounded
  by ``QUIESCE_BOUND``.
* A link drop during the drain. Packets in the switch toward the port are
  dropped at the output, and each drop picks the header like a send, so the
  count falls. The port's waiting packets are routed again because it leaves
  the live mask. The change can commit while the link is down, and the port
  joins the candidate mask when the link is up again.
* A reset. Every count, the pending bit and the roles return to their reset
  values, and every packet is lost as the reset rule states.
* A commit while counting. A commit changes the active bank and steps the
  version. A route count keeps its packets under the epoch of their own
  decision, so it meets a role change only in the version, which steps once
  per cycle whatever happens in it.
* Wrap of the counts. A count cannot wrap. Every packet routed to output p
  is in the buffer of its input, in a row pool of its input's lane or in a
  column pool of p, and the packets counted at p are fewer than
  ``RADIX * BUF_FLITS`` plus the pool space, below 2^16 at radix 64. The
  counts are 16 bits, and the bound checker asserts that none goes below zero
  or above that limit.

For example, port 6 is local and carries traffic, and software writes
``PORT_CFG`` of port 6 with the role global in cycle 0. From cycle 2 no
header is routed to port 6, and 40 packets already routed to it wait in
three inputs and the switch, so the route count of port 6 reads 40 in cycle
7. The 40 packets leave on port 6 with the local routing words they were
given, the last header picked at the output in cycle 300. The count is zero
in cycle 301, its busy bit one cycle later, and the controller commits in
cycle 303. ``PORT_CFG`` of port 6 reads global, and headers routed from then
on can take port 6 as a global port. A terminal output elsewhere that holds
packets for 100,000 cycles does not delay it.

Route counts
~~~~~~~~~~~~

The role change and the epoch-present flags both need to know which packets
are still in the router. The controller's ``rvr_reconf_count`` keeps, for
every output p and epoch e, the number of packets that were routed to p with
bank e and have not yet had their header picked at p. A packet with a drop
decision is not counted, because it will never use a bank or an output
again.

Each input sends up to three route notices per cycle, registered one cycle
after the event: an add (a route result that forwards the packet, with its
port and epoch), a subtract for a re-route result (the old port and epoch,
taken from the descriptor), and a subtract for a discard at the input of a
packet whose decision was a forward. A re-route result whose new decision
is a drop sends only the subtract. The count network adds the notices per
output and epoch in two registered stages, like the departure network: the
first stage counts the notices of each tile row of inputs, and the second
adds the rows. Each output reports every header that it picks, sent or
dropped for a link that is down, with the header's epoch bit
(``out_hdr_pick_q``, ``out_hdr_epoch_q``). The header is in the pick
register at that moment, so the epoch is the picked packet's own and no copy
is kept.

A count is updated three edges after its add notice and one edge after the
output's pick report. The earliest header pick of a packet comes seven cycles
after its route result, so no count ever goes below zero. Each output has a
registered busy bit (its two counts are not both zero) for the role drain,
and the controller ORs the epoch counts over the outputs in two registered
stages of up to eight outputs for ``EPOCH_PRESENT``.

Epoch-seen and epoch-present flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each router keeps one sticky flag per epoch in ``EPOCH_SEEN``. A flag is set
by every header of that epoch that an input sends into the switch, after any
re-stamp. Software clears flags by writing 1. A header and a clearing write
in the same cycle leave the flag set.

Beside them, ``EPOCH_PRESENT`` bit e reads 1 while any route count of epoch
e is not zero. It is not sticky. A packet routed with bank e keeps the bit
set from its route result until its header has left the router or been
dropped, or it has been discarded or routed again with the other bank. A
packet of the old epoch that waits in a neighbour for a long time keeps that
neighbour's present flag set, so it is no longer missed.

Software reads the flags one router at a time, so a packet can move from a
router not yet read to one already read between the reads. The bank reuse
rule therefore takes two passes. After a fabric-wide commit, software clears
the seen flags of the old epoch on every router and waits longer than the
longest link delay. It then reads both flags on every router, waits longer
than the longest link delay plus 16 cycles after its last read, and reads
both flags on every router again. It opens the old bank only when every read
of both passes shows the seen flag clear and the present flag at 0. A packet
that slips past the first pass is on a cable during it, and by the second
pass it has reached a router where it either is still present or has set
the sticky seen flag. The hardware does not refuse the open, because only
the fabric-wide view decides.

Class 0 across link sessions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link that goes down and comes up again starts a new session. The router at
the other end may have been reset, or its map may have been rewritten with
link enable clear, so its class 0 levels can come back on any VC, and a new
packet on VC b can belong to the same flow as an old packet that we still
hold on VC a. The remap fence does not help here, because the other end has
no fence state after a reset. We therefore fence at the input, against every
VC at once.

``rvr_inport_session`` keeps two counts per input over all VCs, modulo 2^14:
the class 0 headers accepted, and the class 0 packets gone (departure notices
and discards at the input). At every rising ``rvr_link_up`` at which the
gone count is behind the accepted count, the input opens a session: it
pushes the accepted count as the session's target onto a queue of
``SESSIONS`` (4) entries and gives the session the next number of a 3-bit
count. Every cycle the oldest entry is compared with the gone count, as a
signed difference, and when the gone count has reached it the entry is
popped and a second 3-bit count of opened sessions steps. Targets only grow,
so sessions open in order, and because the compare runs every cycle on the
live counts, the gone count can never run far past a target unseen.

A class 0 header accepted while any session is pending is marked with the
number of the newest one (``DESC_SESSION_BIT`` and ``DESC_SESSION_LSB``). A
marked head is held while its number is among the pending ones, which are
the numbers after the opened count up to the newest. A held head does not
enter the switch and is not discarded either. Once free, the head clears its
mark, as the remap fence does. A marked packet behind the head keeps only its
number, so nothing of it can wrap while it waits. A number that has gone
round the 3-bit count can only alias a session that is pending now, which
delays the packet until that session opens and never holds it for good.
Packets of classes 1 to 3 are not held.

The rule is exact because nothing newer can count as gone early. A packet
accepted after the link came up is either marked, and then neither leaves
nor is discarded before its session opens, or it was accepted with no
session pending. A session in which nothing was held marks nothing and costs
nothing.

For example, input 4 holds five class 0 packets on VC 0 when its link drops,
with 120 class 0 headers accepted and 115 gone. The next router was reset,
so when the link comes up input 4 pushes target 120 as session 1, and its
level 0 now comes on VC 0 again or on any other VC. Every class 0 header of
the new session is marked with session 1 and waits at the head of its list
until the gone count is 120, which is when the last of the five has left.
The all-VC hold adds no channel-dependency cycle, because the wait chain of an
older class 0 packet runs upward in the channel order on its minimal path
and never returns to the holding input.

The rule also covers a reset of this router and a map written with link
enable clear. In both cases our link goes down, so the next router's input
fences the class 0 packets that it still holds from us.

Five link rises within one drain of held packets would need a fifth
session. We do not let the fifth rise happen. ``rvr_inport_session`` sets
``ses_block_q`` when the queue will hold four entries in the next cycle and
the link is down, and ``rvr_router`` takes ``rvr_link_en`` of the port low
with it (``rvr_link_en = cfg_link_en_q & ~inp_ses_block_q``). The link layer
keeps ``rvr_link_up`` low for at least four cycles after a fall, and the
block is on the pin from the second cycle, so the link cannot come back
while the queue is full. Once the oldest session opens, the block drops in
the next cycle, the link layer may train again, and the rise finds a free
entry. The bound checker asserts that a rise never finds the queue full.

We first held the credit advertisement of a fifth rise instead, which keeps
the link up with no credit on any VC. The design review showed that this can
deadlock. The held link then blocks every VC level of the next router's
output, and a wait chain that leaves this router at a low level can come back
to the held link at a higher level, for example a Valiant packet on its way
to one of our terminals behind class 1 traffic that waits behind the held
class 0 packet. With the link down, the next router drops or re-routes
everything it holds for us and counts it, as at any link drop, so nothing
waits on the link. The cost is the time the link stays down, which only a
link that falls with four sessions pending will see, and the packets that
the next router drops meanwhile.

For example, input 4 has sessions 1 to 4 pending, the oldest with target
120 and 117 gone, when its link falls again. Two cycles later
``rvr_link_en`` of port 4 is low. When the 120th class 0 packet is gone,
session 1 opens and ``rvr_link_en`` rises again. The link comes up, input 4
pushes session 5 with the accepted count as its target, and advertises.

Controller interfaces
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``rvr_reconf #(RADIX)``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_bus_wr_*``, ``cfg_bus_rd_addr``
     - in
     - as in ``rvr_ctrl``
     - register bus
   * - ``rcf_wr_hit``, ``rcf_wr_resp``, ``rcf_rd_hit``, ``rcf_rd_data``
     - out
     - 1, 2, 1, 32
     - answers for 0x0080 to 0x00FF and per-port offset 0x14
   * - ``cfg_quiesce_q``
     - in
     - 9
     - quiesce bound register
   * - ``cfg_vc_map_q``
     - in
     - [RADIX] of 48
     - current maps (legality)
   * - ``out_ql_active``
     - in
     - [RADIX] of 12
     - a packet of queue e is in progress at the output, unregistered (the OR of ``queue_active_q`` over the tile rows)
   * - ``out_rsv_seen_q``
     - in
     - [RADIX] of 12
     - reserved credits seen for VC v since link up
   * - ``out_fence_q``, ``out_fence_vc_q``
     - in
     - [RADIX] of 3, 12
     - fence set per class 0 level and its fence VC (checks, status)
   * - ``out_idle_q``
     - in
     - RADIX
     - output idle (status)
   * - ``rcf_hold_q``
     - out
     - [RADIX] of 12
     - hold grants of queue e at output p
   * - ``rcf_fence_set_q``, ``rcf_fence_level_q``, ``rcf_fence_vc_q``
     - out
     - [RADIX] of 1, 2, 4
     - start a fence at output p (one cycle, with the swap)
   * - ``rcf_map_wr_valid_q``, ``rcf_map_wr_port_q``, ``rcf_map_wr_entry_q``, ``rcf_map_wr_vc_q``
     - out
     - 1, PORT_BITS, 4, 4
     - map entry update into ``PORT_VC_MAP`` (the swap)
   * - ``inp_row_valid_s6``, ``inp_row_head_s6``, ``inp_row_data_s6`` bit 46
     - in
     - RADIX each
     - headers entering the switch and their epoch
   * - ``rcf_irq_abort``, ``rcf_irq_done``
     - out
     - 1 each
     - interrupt events (one cycle)
   * - ``cfg_role_start``, ``cfg_role_port``, ``cfg_role_role``, ``cfg_role_refused``
     - in
     - 1, PORT_BITS, 2, 1
     - role change accepted or refused by ``rvr_ctrl_ports`` (one cycle, with the write)
   * - ``rcf_role_pend_q``
     - out
     - RADIX
     - port out of the candidate mask for a role change
   * - ``rcf_role_wr_valid_q``, ``rcf_role_wr_port_q``, ``rcf_role_wr_role_q``
     - out
     - 1, PORT_BITS, 2
     - role commit into ``PORT_CFG``
   * - ``cnt_port_busy_q``, ``cnt_epoch_busy_q``
     - in
     - RADIX, 2
     - route count of output p not zero, and any route count of epoch e not zero (from ``rvr_reconf_count``)
   * - ``rvr_out_crd_valid``, ``rvr_link_up``
     - in
     - RADIX each
     - credit messages since link up (advertisement grace of ``PORT_RCF`` bits 28 and 29)
   * - ``rcf_irq_role_done_q``, ``rcf_irq_role_abort_q``, ``rcf_irq_peer_q``
     - out
     - 1 each
     - interrupt events (one cycle)

The hold, the fence start and the map write are registered. The swap
drives the fence start and the map write from one state transition and
drops the hold on the next edge. The output registers the hold once more
(``hold_in_q``), so the hold acts in the second cycle after the controller
raises it. A grant made in the first held cycle sets its queue's ownership at
the next edge, and ``out_ql_active`` shows it in the same cycle, so the
controller checks ``out_ql_active`` from its second held cycle, the first of
``QUIESCE`` (``rcf_wait_q`` of 2).

.. list-table:: Controller states
   :header-rows: 1

   * - state
     - action
     - next
   * - ``IDLE``
     - wait for a command
     - ``HOLD`` on an accepted remap
   * - ``HOLD``
     - raise the hold for the current port, clear ``rcf_wait_q``
     - ``QUIESCE``
   * - ``QUIESCE``
     - count; swap when the queue is idle and the wait plus 2 is within the
       bound, then hold one more cycle; abort when the wait plus 1 reaches the
       bound
     - ``GAP`` after the swap, ``IDLE`` on abort or when the list is done
   * - ``GAP``
     - no hold for ``RCF_GAP`` cycles
     - ``HOLD`` for the next port in the list

.. list-table:: ``rvr_reconf_count #(RADIX)``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``inp_rn_add_*``, ``inp_rn_sub_*``, ``inp_rn_dis_*``
     - in
     - [RADIX] of valid, PORT_BITS, epoch
     - route notices of every input (add, re-route subtract, discard subtract)
   * - ``out_hdr_pick_q``, ``out_hdr_epoch_q``
     - in
     - RADIX each
     - header picked at an output, sent or dropped, and its epoch bit
   * - ``cnt_port_busy_q``, ``cnt_epoch_busy_q``
     - out
     - RADIX, 2
     - busy bits of the outputs and of the epochs

The role change has a state machine of its own beside the walk, so a remap
and a role change run side by side.

.. list-table:: Role change states
   :header-rows: 1

   * - state
     - action
     - next
   * - ``R_IDLE``
     - wait for an accepted role write
     - ``R_SETTLE``
   * - ``R_SETTLE``
     - count ``ROLE_SETTLE`` cycles
     - ``R_DRAIN``
   * - ``R_DRAIN``
     - wait for the port's busy bit to be clear
     - ``R_IDLE`` with the commit
   * - any but ``R_IDLE``
     - count the time-out from the write
     - ``R_IDLE`` with the abort when it expires
