Synthesis and timing
====================

The router is synthesized for ASAP7 at 450 MHz (2,222 ps) with the OpenROAD
flow. The whole radix-64 router is too large for one synthesis run, so
``make synth`` takes each unit alone at the product sizes (radix 64, 512-flit
buffers) from ``syn/config.mk`` and ``syn/constraint.sdc``, and then the top
level with every unit as a black box (``make synth-rvr_router``), so that the
paths between units are timed too. ``make synth-<unit>`` runs one of them.
``syn/report.sh`` then prints the cells, the macros, the worst setup and hold slack and the worst setup path of
every run, with the make target that produced it. It fails when a log, a
section of it or a value is missing. The results table below is its output
with ``--rst``.

Constraints
-----------

There is one clock, ``core_clock`` on ``clk``. Every other input and output
has a maximum delay of a quarter of the period (556 ps), which stands for the
neighbouring unit's own logic and wiring. The top-level ``rst_n`` is the only
false path, because it reaches only ``rvr_reset_sync``, which asserts
asynchronously and releases on the clock. There is no multicycle path.

Hold is shared at 2% of the period (44 ps) after the edge. Inputs have a
minimum delay of +44 ps and outputs a minimum delay of -44 ps, so a unit
assumes that its inputs change no earlier than 44 ps after the edge, and its
own outputs must not change before then. A unit output into a unit input
therefore meets hold whenever both units meet their own, and the margin is
not counted twice.

Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every output carries
5 fF, which stand for a small buffer of the neighbour and for a few gate
inputs with the wire to them. The outputs below fan out across the router,
so each carries 5 fF per unit pin that it reaches in ``rvr_router`` at the
radix of the run (``broadcast_receivers`` in ``syn/constraint.sdc``).

.. list-table::
   :header-rows: 1
   :widths: 42 30 14 14

   * - outputs
     - receiving pins
     - radix 16
     - radix 64
   * - ``lnk_role_q``
     - every input port, the output port of that port and ``rvr_route_bcast``
     - 90 fF
     - 330 fF
   * - ``rcf_entry_q``
     - every output port and the control plane
     - 85 fF
     - 325 fF
   * - ``rcf_fence_vc_q``, ``rte_slot_hint_q``, ``cfg_hint_send_q``, ``cfg_occ_thresh_q``
     - every output port
     - 80 fF
     - 320 fF
   * - ``rte_occ_bc_q``, ``rte_hint_bc_q``, ``cfg_own_group_q``, ``cfg_own_router_q``, ``cfg_hop_limit_q``, ``cfg_class_mode_q``, ``cfg_class_bias_q``, ``cfg_hint_age_q``, ``cfg_bank_state_q``, ``lnk_usable_q``, ``lnk_live_q``, ``lnk_off_q``, ``lnk_version_q``, ``cfg_tbl_wr_*``, ``cfg_tbl_rd_*``
     - every input port
     - 80 fF
     - 320 fF
   * - ``inp_row_*_s6``
     - the tiles of the input's row and the reconfiguration controller
     - 25 fF
     - 45 fF

The row bus counts the reconfiguration controller on every bit, although it
reads only the valid, head and epoch bits. A lumped load at one output is
pessimistic for a net that the top-level layout will split with repeaters,
but the unit cannot see that tree, and the load makes the unit size its
output driver for the fanout.

The port delays count from the clock pin of one of the unit's own
registers, the first by name (``-reference_pin`` in ``syn/constraint.sdc``),
and a register-file or SRAM macro counts as a register here. The register on
the far side of a port hangs on the same clock tree as the unit's own, so it
launches and captures with the tree's insertion delay too. Once the tree is
built the reference arrives with that delay at each corner, and a port check
also carries the skew between the reference and the register or macro at the
other end of the path, as a neighbour on the same tree would see it. Before
clock tree synthesis the clock is ideal and the reference adds nothing, so the
figures after synthesis are those of the bare clock.

The earlier rule, a virtual clock with a fixed source latency of 100 ps, could
not match both corners. On the column pool the registers see 279 to 339 ps of
insertion at the slow corner and 185 to 238 ps at the fast one, so the fixed
100 ps made write data into the macros fail hold by 172 ps before repair,
counted input setup 200 ps early and output setup 200 ps late. With the
reference the same clock tree fails hold only at the fast corner, on 358
macro inputs by at most 14 ps (re-timed after clock tree synthesis of
``make pnr-rvr_pool_column``). Every layout in Layout results is made under
this rule.

The timing after synthesis (``syn/timing.tcl``) first does what the layout
does before placement: it puts a buffer on every port and repairs slew and
capacitance (``buffer_ports`` and ``repair_design``). Without the buffer a
broadcast load would land on the register and on the logic inside the unit
that share the output's net. The cell counts are those of synthesis, before
these buffers. The reset tree is still one buffer at this point, so this
timing checks data pins only and leaves recovery and removal inside a unit to
``make pnr``. Setup is read at the slow corner (``WC``) and hold at the fast
corner (``BC``). The macro libraries have one corner, which both corners use.

Reset release
-------------

``rvr_reset_sync`` has one first stage and a release stage of one flop per
unit instance (``COPIES``), every copy fed from the first stage, so all units
leave reset on the same edge and the reset latency at the ports is the same
as with a single release flop. Each copy drives the ``rst_n`` pin of one unit
and can be placed beside it. At radix 64 there are 197 copies (64 input
ports, 64 output ports, 64 tiles and five single units), and the netlist of
the glue holds 198 reset flops. Every copy carries a ``keep`` attribute,
because Yosys merges flops with the same inputs and would otherwise leave a
single one.

A unit's own layout times its ``rst_n`` like any other input, with the
quarter-period maximum and the 44 ps minimum delay, and meets recovery and
removal inside the unit against that budget. The unit's model carries the
same budget as recovery (1,666 ps before the next edge) and removal (44 ps
after the edge) arcs on ``rst_n``, and the top-level run checks every copy
against them. The first stage drives all copies as data. That path is timed
as setup like any other, and its slack is the time the first stage has to
settle after a metastable capture. At 450 MHz even half the cycle is far more
than the settling time of an ASAP7 flop, so the wire of that net across the
die does not matter for the failure rate.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - setting
     - reason
   * - ``SYNTH_ARGS = -noabc -noshare``
     - ``-noabc`` keeps Yosys from mapping adders to ripple chains before ABC. SAT-based resource sharing took ten minutes on one tile and is turned off.
   * - ``ABC_AREA = 1``
     - the speed script maps five times over and had not finished the control plane after 25 minutes. The area script maps once, still against the clock period.
   * - ``SYNTH_HIERARCHICAL = 1`` for ``rvr_inport``, ``rvr_tile``, ``rvr_outport``, ``rvr_depart`` and ``rvr_ctrl``
     - flat runs of the tile, the input port and the departure network had not finished ABC mapping after 90 minutes. With the hierarchy kept, ABC maps each module above 1,000 gate equivalents on its own. The slang front end names every instance as a module of its own (``rvr_depart_port$rvr_depart.g_inport[2].u_port``), so a module that repeats is still mapped once per instance, but each run is small. Paths that cross a kept boundary are still timed whole, but they are not optimized across it, so these figures lean to the pessimistic side.

A unit that does not finish can also be synthesized in parts with ``make
synth-parts``, each part alone with the same constraints. A part's ports then
carry the quarter-period delays, which is stricter than the registered
connections most of them have inside the unit.

Top level with black boxes
--------------------------

``make synth-rvr_router`` synthesizes ``rvr_router`` with ``rvr_inport``,
``rvr_outport``, ``rvr_tile``, ``rvr_depart``, ``rvr_ctrl``, ``rvr_reconf``,
``rvr_reconf_count`` and ``rvr_route_bcast`` as black boxes
(``SYNTH_BLACKBOXES``), so only the top level's own glue and the reset
synchronizer are mapped. The per-output route counts (``rvr_reconf_count``)
sit at the top level, but they are synthesized as a unit of their own,
because flat with the glue they made up nearly all of it (113,528 of about
113,700 cells before mapping) and held the glue run above 7 GB. OpenSTA then reads that netlist with a boundary
model of each unit in place of the unit (``syn/top_timing.tcl``), and every
path from one unit to another is timed from the launching unit's
clock-to-output delay through the glue to the capturing unit's setup time.

The slang front end keeps a black-box instance as a cell named after its unit
(``rvr_inport``, with no parameter suffix), and it puts every parameter of the
instance on that cell, the derived localparams included. Yosys would write
them as parameter overrides (``rvr_inport #(...) g_port[0].u_inport``), which
the Verilog reader of OpenSTA rejects as a syntax error. The flow therefore
runs ``syn/blackbox.tcl`` right after elaboration (``SYNTH_CANONICALIZE_TCL``
in ``syn/config.mk``), which removes them. Because one model stands for every
instance of a unit, the script first checks that all instances of a unit have
the same parameters and stops the run if they differ. The top level passes
only ``RADIX``, and ``BUF_FLITS`` to the input ports and the control plane,
while the port number and the tile row and column arrive as input ports. So at
radix 64 the 64 input ports, the 64 output ports and the 64 tiles each share
one parameter set, and the script prints how many cells and parameters it
handled for each unit.

The flow's synthesis stops at the netlist (``1_2_yosys.v``) for this design.
The flow's next step would load it into OpenROAD, whose link needs a LEF
master for every instance, and the units have none. For the same reason
``syn/top_timing.tcl`` runs in OpenSTA alone (the flow's ``OPENSTA_EXE``).

Each unit run writes its boundary model at the end of ``syn/timing.tcl``, as
two Liberty files per corner: ``<unit>_<corner>.lib`` with the latest
clock-to-output delays and ``<unit>_<corner>_min.lib`` with the earliest.
The top-level run reads the first as the maximum and the second as the
minimum library of its corner (``read_liberty -max`` and ``-min``), so setup
at ``WC`` uses the latest delays and hold at ``BC`` the earliest. The cell is
named after the unit, as the netlist cells are, and its buses have the widths
of the unit's ports at the sizes of the unit run, which are the sizes the top
level gives its units at radix 64. For every port bus the model holds the
following, taken from the unit's own slack against the SDC.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - pin
     - model
   * - input
     - setup and hold time from the worst setup and hold path, counted from the arrival at the pin, and the pin capacitance of the port buffer it drives
   * - output
     - clock-to-output delay and transition as tables of the net load, timed at 1, 5, 40 and 320 fF, the latest in one file and the earliest in the other
   * - ``rst_n``
     - recovery and removal on the rising edge, from the SDC budget (see Reset release)

The top level therefore sees the load of every net, the sum of the pin
capacitances of the units it reaches, and each unit output slows with it. A
path that runs straight through a unit, input to output without a register,
is counted with the quarter-period port delay of the other side, as in the
unit run. The model keeps the worst bit of each bus, which is pessimistic
for wide buses. An output with no constrained path has no arc. OpenSTA alone
estimates no wire parasitics, so wire delay between units is not in these
figures and is left to layout. OpenSTA's own ``write_timing_model`` was tried
and took more than ten minutes on a 15,000-cell part, so it is not used.

``syn/top_timing.tcl`` stops with an error in these cases:

- a unit lacks either model at a corner, or a model holds another cell than the unit
- the netlist has no instance of a unit
- reading or linking the netlist gives any warning
- a unit has no ``rst_n`` pin, or a recovery check is missing at one

The link runs with ``-no_black_boxes``, under which an instance without a
Liberty cell is reported as a module not found, and a bus whose width differs
from the model's is reported as a port size that does not match the net. Both
are only warnings in OpenSTA and would leave pins untimed, which is why any
warning fails the run.

Besides the worst slack of each corner the run prints the worst setup and
hold slack between units and the worst recovery and removal slack at their
reset pins (``unit setup``, ``unit hold``, ``unit recovery`` and ``unit
removal``), and ``syn/report.sh --top`` fails when one of them is missing.
We ran it on a stand-in of three radix-4 ``rvr_route_bcast`` units in a
chain, each with its own release copy, with the flow's synthesis and
``syn/top_timing.tcl`` called by hand (the stand-in is not in the tree and
has no make target). The run gave +2,009 ps setup
and +55 ps hold between units, +451 ps recovery and +1 ps removal. The
removal margin is small because a release flop's clock-to-output at ``BC``
(44.2 ps into the stand-in's pin) is close to the 44 ps budget. The
router's own layout must keep it at least there.

Results at radix 64
-------------------

Slack is in picoseconds after synthesis, with ideal clocks and the wire
parasitics of the platform's RC settings. "kept" marks a run with the
hierarchy kept (see the flow settings). The output port is port 63, the tile
is row 7, column 7, the control plane includes the per-port counters, and the
input port (port 63) includes its route lookup with adaptive selection.

Every unit row and the top level come from one run on this tree's RTL and
scripts (commit 2c3a0b8, ``make -j4 synth``), each block alone in one build
tree, which then held the models of the units for the top level. The route
lookup ran on the same commit and the row allocator on commit 82f1578, whose
RTL of that part is this tree's. Every unit but the input port gave the same
figures on commits 82f1578, 380b58d and 2c3a0b8. The input port, whose route
lookup and ordering unit the bank check changed, has the same worst path and
slack as on commit 380b58d, with 1,329 fewer cells. The unit timing buffers every port and
repairs the design before it reports, the broadcast outputs carry their
loads, and the models have hold and reset arcs (see Constraints and Top level
with black boxes). Figures of earlier trees had none of these, so they are not
comparable with the rows below. The route lookup and the row allocator are
parts, run alone with the quarter-period delay at all their ports.

.. list-table::
   :header-rows: 1
   :widths: 14 9 7 8 8 7 33 14

   * - block
     - cells
     - macros
     - setup slack, WC
     - hold slack, BC
     - hierarchy
     - worst setup path
     - make target

   * - ``rvr_inport``
     - 539,025
     - 52
     - -323
     - +7
     - kept
     - ``u_buf/fl_low_q[1] to u_lists/g_fence[2].u_fence/hd_remap_vc_q[2]``
     - ``make synth-rvr_inport``
   * - ``rvr_outport``
     - 273,384
     - 64
     - -100
     - +13
     - kept
     - ``u_vcalloc/out_map_hot_q[28] to u_vcalloc/u_hand_arb/age_q[33]``
     - ``make synth-rvr_outport``
   * - ``rvr_tile``
     - 428,186
     - 64
     - -163
     - +13
     - kept
     - ``out_ccrd_ql_q[17] to g_pool[5].u_row_pool/stored_second_side[84]``
     - ``make synth-rvr_tile``
   * - ``rvr_depart``
     - 628,568
     - 0
     - +526
     - +14
     - kept
     - ``out_dep_invc_q[52] to g_inport[9].u_port/g_invc[8].part_c0_q[22]``
     - ``make synth-rvr_depart``
   * - ``rvr_ctrl``
     - 239,642
     - 16
     - +610
     - +1
     - kept
     - ``u_axil.u_aw.read_ptr_q to cfg_role_start``
     - ``make synth-rvr_ctrl``
   * - ``rvr_reconf``
     - 62,899
     - 0
     - +292
     - +14
     - flat
     - ``cfg_bus_wr_data[18] to rcf_wr_resp[1]``
     - ``make synth-rvr_reconf``
   * - ``rvr_reconf_count``
     - 294,448
     - 0
     - +554
     - +14
     - flat
     - ``inp_rn_dis_port_q[340] to g_out[36].sub0_q[37]``
     - ``make synth-rvr_reconf_count``
   * - ``rvr_route_bcast``
     - 14,425
     - 0
     - +1235
     - +48
     - flat
     - ``rte_occ_bc_q[161] to rte_occ_bc_q[161]``
     - ``make synth-rvr_route_bcast``
   * - ``rvr_route``
     - 64,773
     - 8
     - +234
     - +14
     - flat
     - ``cfg_port_id[0] to u_valiant.rte_val_port_s2[5]``
     - ``make synth-rvr_route``
   * - ``rvr_tile_alloc``
     - 226,022
     - 0
     - +11
     - +29
     - flat
     - ``out_ccrd_ql_q[20] to til_launch_cpool[5]``
     - ``make synth-rvr_tile_alloc``
   * - ``rvr_router``
     - 786
     - 197
     - +460
     - -3
     - units as black boxes
     - ``u_reset_sync.g_copy[5].sync_q to g_port[0].u_inport``
     - ``make synth-rvr_router``

The top-level run also prints the worst slack of each kind of check between
units: setup +213 ps at ``WC``, hold +24 ps at ``BC``, recovery +460 ps and
removal -3 ps (``syn/report.sh --top``).

Three units miss setup. The input port misses by 323 ps and meets hold with
7 ps (539,025 cells, 20 minutes of synthesis at 2.7 GB). Its worst path starts at the
buffer's free-count register ``u_buf/fl_low_q``, whose bank keep-off flag
drives every list's request through one gate (356 ps), and runs through the
108-list arbiter, the AND-OR of the granted list and the class 0 launch into
the remap fence registers. The row lane gate is off that path. A copy of the
keep-off flag per group of lists would take the first 356 ps off the path,
and it is not built.

The tile misses by 163 ps (428,186 cells, 26 minutes, 2.4 GB). Its worst path
starts at the output's column credit register (``out_ccrd_ql_q``), which the
unit sees with the quarter-period input delay, and runs through the credit
compare, the column arbiter and the pop into a row pool's update. The row
allocator alone, with the same delay at both ends, meets setup by 11 ps. In
the top-level run that register launches from the output port's own model,
and every path between units has at least 213 ps to spare, but the tile's own
figure stays the miss until a layout shows it closed.

The output port misses by 100 ps (273,384 cells, 12 minutes, 1.7 GB). Its
worst path starts at the registered map (``u_vcalloc/out_map_hot_q``), goes
through the VC state's per-queue view and back into request forming and the
handoff arbiter, and ends at the arbiter's age register. Working out the
handoff condition of the granted request inside the arbiter would shorten it,
and it is not built, because it changes ``rvr_arb``, which every unit uses.

The top level meets setup by 460 ps and misses hold by 3 ps (786 cells
besides the 197 unit instances, 64 input ports, 64 output ports, 64 tiles and
five single units). The hold miss is the removal check at a unit's ``rst_n``
pin: a release flop of ``rvr_reset_sync`` (``u_reset_sync.g_copy[5].sync_q``)
reaches the input port's pin 2.6 ps before the 44 ps after the edge that the
unit assumes, because the flop's clock-to-output at the fast corner is that
short and OpenSTA alone adds no wire. The router's own layout adds wire, or a
hold buffer, on each of the 197 nets. Its timing took 40 minutes in
OpenSTA over the 197 models, and its synthesis step held 8.1 GB.

The whole ``make -j4 synth`` took 110 minutes of wall time on the shared
machine. Under ``-j4`` the flow ran the synthesis of the per-output route
counts twice at once, in two Yosys processes of 7.1 GB each that wrote the
same files, and the machine's memory then ran out and stopped a gate-level
build beside it. The route counts gave the figures of the earlier runs, but
``make synth`` is best run without ``-j`` or alone on the machine. The run on
commit 380b58d took 69 minutes and 8.0 GB.

Failing paths
-------------

The attempts below ran on earlier trees, under the port constraints of their
day, without the port buffering, loads and model arcs of this tree, so their
figures are the history of each path. Results at radix 64 gives this tree's.

The first attempt at the output port (``make synth-rvr_outport`` on the tree
before the changes below) missed setup by 4,562 ps. Its worst path ran from a
column channel input (``til_col_ql_s8[0]``) through the column pool's head
view into the VC allocator's requests and its 96-request arbiter to the
arbiter's pointer (``u_vcalloc/u_arb/rr_mask_q[94]``). About 200 of its gates
were two chains. One was the arbiter's prefix ORs, written bit by bit, which
the area script of ABC maps to a ripple of 96 gates, and which the pointer
update then ran a second time on the grant. The other was the allocator's
selects, written as loops of ``if`` over the 96 queues, which map to chains of
96 multiplexers (the owner head of each VC, the winner's fields).

We changed the RTL as follows, with the function unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - change
   * - ``rvr_arb``
     - prefix ORs in log2(N) levels, and the pointer taken from the prefix of the vector the grant was picked from, so the grant is not scanned again
   * - ``rvr_outport_vcalloc``
     - owner head, VC state per queue, winner fields and picked row and queue as one-hot AND-OR trees
   * - ``rvr_route_bcast``
     - slot hints as one OR reduction per slot and level instead of a conditional loop over the ports
   * - ``rvr_inport_lists``
     - grant index and re-route candidate as OR trees and a log-depth prefix; per-list flags for more than one and more than two packets, and the one-hot grant selecting the third packet's slot, so the tail bit of the granted slot picks between the scheduler and the re-route side only at the end of the advance path
   * - ``rvr_pool`` and ``rvr_tile``
     - the row pools of the tile have no write-and-pop bypass (``BYPASS`` 0), because a row pool flit is never picked in the cycle of its write, which takes the pop off the slot write enable and removes a 512-bit register per pool
   * - ``rvr_route_tables`` and ``rvr_route_valiant``
     - the group table split into even and odd halves for the Valiant prefetch (see Prefetch entry in the microarchitecture), which adds a 2-to-1 select after the RAM
   * - ``rvr_reconf``
     - the lowest failing port of a remap command and the next port of the walk found by a log-depth prefix OR and an OR tree per index bit (``lowest_port``), instead of loops over the ports in which the last match wins, which map to chains of 64 selects behind the register bus and the map checks
   * - ``rvr_depart``
     - the counters of each input port in a module of their own (``rvr_depart_port``), so that the hierarchy kept in synthesis maps one input's counters at a time instead of 768 counters flat (see Departure network)

The second attempt at the output port (``make synth-rvr_outport`` on this
tree) misses by 1,147 ps. The chains are gone, and the worst path now runs
from a column channel input (``til_col_ql_s8[16]``) through the pool's head
view, the allocator's requests, the 96-request arbiter, the winner's length
and the credit subtract into a reserved credit counter
(``u_credit/g_rsv[6].rsv_q[0]``), about 3,330 ps against 2,185 ps. That path
is a whole allocation in one cycle behind the column channel, which the
zero-load budget needs: a header that reaches an empty column pool is
allocated its VC in the cycle it arrives. Two attempts are spent, so the miss
stays open (see the known issues). Cutting it needs either the allocation one
cycle later, which takes the zero-load latency over 12 cycles unless a cycle
is found elsewhere, or an allocator that grants from registered requests and
checks the arriving header one cycle later.

The allocator has since been rebuilt on that second line (see VC allocation
in the microarchitecture). Its two 96-request arbiters read only registers: a
registered copy of every queue head, the map and hold of the cycle before and
credit fit flags registered a cycle ahead. Only a small path for headers
that arrive on the column channel starts at the inputs, and the credit
counters are updated in the cycle after the grant. The worst path of the old
allocator no longer exists in this RTL, and two attempts were made on the new
one.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - attempt
     - setup, WC
     - worst path
   * - rebuilt allocator
     - -736 ps
     - ``u_vcalloc/out_take_valid_q`` through the fit flags corrected by the take in flight (630 ps), request forming (670 ps), the handoff arbiter (800 ps) and the winner's VC state into ``u_vcalloc/out_vc_fence_vc_q[0]``, 3,020 ps against 2,284 ps
   * - take as a one-hot shift per pool, VC state written from the one-hot winner
     - -453 ps
     - ``u_credit/g_pool[0].ge_q[8]`` through the fit AND-OR (320 ps), request forming (620 ps), the waiting-header arbiter (760 ps) and the winner's take decode into ``u_vcalloc/out_take_shift_q[31]``, 2,738 ps against 2,285 ps
   * - winner register: the grant ends at the one-hot winner, its length and its shared take, and the VC ownership and the take are written from it in the next cycle, with the pending grant merged into the VC state that the next grant and the column arbiter read
     - -423 ps
     - ``cfg_vc_map[46]`` with the quarter-period input delay (556 ps) through the live-map veto and request forming (630 ps), the handoff arbiter (800 ps) and the winner's shared take into ``u_vcalloc/out_win_shr_shift_q[0]`` (620 ps), 2,732 ps against 2,309 ps
   * - map and hold registered on entry to the allocator, the shared take and length selected from per-request terms, the remap check from the third held cycle (284,610 cells)
     - -218 ps
     - ``u_vcalloc/map_hot_q[101]`` through request forming (930 ps), the handoff arbiter (835 ps), the reduce of the handoff condition over the grant (280 ps) and the arbiter's accept into its pointer ``u_vcalloc/u_hand_arb/rr_mask_q[31]`` (250 ps), 2,405 ps against 2,187 ps. The wait counters and age classes of the same arbiter follow at -200 ps on the same accept
   * - the owner head bits of the merged view reduced from a one-hot owner register and from the winner apart, and selected by the pending VC last (286,504 cells)
     - -219 ps
     - ``u_credit/out_link_up_q`` through its fan-out to every request (250 ps), request forming (680 ps), the handoff arbiter (815 ps), the reduce of the handoff condition (320 ps) and the accept into ``u_vcalloc/u_hand_arb/rr_mask_q[31]`` (260 ps), 2,406 ps against 2,187 ps. Total negative slack fell from -128,080 to -117,869 ps

The second attempt's grant cycle still held request forming, a 96-request
arbiter and the winner-dependent register writes. This tree builds the cut
that registers the winner before the VC state and the take are written (see
VC allocation in the microarchitecture), which keeps the cycle behaviour at
the pins. Its gate-level estimate there, with the step delays measured in the
two attempts above, left about 20 ps on the handoff arbiter's pointer
before wire delay.

The synthesis of the winner-register RTL (``make synth-rvr_outport``) missed setup by 423 ps
with 277,900 cells (6,898 more), and hold at -6 ps as before. The winner's
writes have left the grant cycle as intended, and the ten worst endpoints are
now the winner's shared take (``out_win_shr_shift_q``). The worst path starts
at the live VC map (``cfg_vc_map``), which the veto now reads in the
requests, and its input delay of a quarter period is 556 ps of the 2,732 ps.
In the router that input is a register of the control plane, about 100 ps
from its clock, so the same path would have about 40 ps to spare there,
which is for the top-level run to show. Within the unit, the handoff arbiter
takes 800 ps and the shared take behind it 620 ps, most of it a chain of
two-input gates that selects the winner's length and shifts the pool's fit
flags by it.

Two more attempts followed on a changed microarchitecture (see Map and hold
registers in the microarchitecture). The first registers the VC map and the
remap hold on entry to the allocator, so that the veto compares two
registers, and forms each request's shared take and length before the
arbiters, with the handoff condition folded in, so that only a one-hot select
follows a grant. The remap walk checks the held queue one cycle later to
match. The input path and the shared take are gone from the worst paths, and
the output port misses by 218 ps. The second keeps each VC's owner as a
one-hot register and selects the owner head bits by the pending VC after
their reduce, which took the pending VC's decode off the front of a 96-way
reduce. It left the worst slack at -219 ps, with the total negative slack
11% lower. Its worst path starts at the link state register
(``u_credit/out_link_up_q``), whose buffer tree to every request takes
250 ps, and the path from ``map_hot_q`` is within a picosecond of it.

Every worst endpoint now belongs to the handoff arbiter: its pointer and
its wait counters and age classes, all enabled by its accept. The accept is
the reduce of the handoff condition over the one-hot grant, about 300 ps
after the grant, and its fan-out to the arbiter's 96 entries another 250 ps.
Working out the handoff condition of the granted request inside the arbiter,
by a tree beside the one that finds the grant, would take most of the reduce
off the path, and a copy of ``out_link_up_q`` for the requests would take off
its buffer tree. Neither is built, because it changes ``rvr_arb``, which
every unit uses. Folding the handoff condition into the request instead would
change which requests are granted in some cycles. The two attempts are spent,
so the miss stays in the known issues. Hold is -6 ps as before.

The same RTL run again on commit 76dc019 (``make synth-rvr_outport``, 9 minutes,
1.8 GB) misses by 89 ps with 276,585 cells, which is now its best figure. The
RTL of the output port did not change between the two runs, and the flow
settings of the other units did, so we take the 130 ps between them as the
spread of the mapping rather than a gain of the design. The worst path is the
same: ``u_credit/out_link_up_q`` through its buffer tree (240 ps), request
forming, the handoff arbiter and the reduce of the handoff condition into
``u_vcalloc/u_hand_arb/rr_mask_q[62]``, 2,271 ps against 2,183 ps, with a
total negative slack of -26,086 ps. Hold misses by 6 ps, as before.

With the VC state split out of the allocator (``make synth-rvr_outport``,
20 minutes with its timing run and models, 1.8 GB) the output port misses by
123 ps with 273,353 cells, and the total negative slack is -62,744 ps. Hold
misses by 6 ps at the same pool macro input as before. The worst path is the
one the split moved across a module boundary. It starts at the registered
map (``u_vcalloc/out_map_hot_q[48]``), leaves the allocator for the VC
state's per-queue view (about 520 ps there), comes back into request forming
and the handoff arbiter, and ends at the arbiter's age register
(``u_vcalloc/u_hand_arb/age_q[73]``), 2,306 ps against 2,182 ps. The kept
hierarchy maps the two modules apart, so no logic is shared across that
boundary. The 34 ps against the run before the split are within the 130 ps
spread of the mapping, so -89 ps stays the output port's best figure, and
this run was the figure of commit 76dc019. The top level was not run again, so its
figures below are on the output port's model from before the split.

The top level (``make synth-rvr_router``, 21 minutes, 8.0 GB) now meets
setup with 362 ps to spare and hold with 31 ps. Its earlier miss ended at the
output port's ``cfg_vc_map`` input, which now goes straight into
``map_in_q`` and ``out_vc_map_q``, and its worst path is now between an
output port and a tile (``g_port[0].u_outport`` to ``g_tile[0].u_tile``).

The route lookup with adaptive selection (``make synth-rvr_route``) keeps
+247 ps with the split group table (it had +303 ps). Its worst path starts
at the port number (``cfg_port_id``), a tie-off at the top level, and runs
through the prefetch group to the registered Valiant port. The broadcast unit
has +1,323 ps. Hold after synthesis misses by 6 ps on the output port, from a
column channel input with its 44 ps minimum delay straight into a pool's
register-file macro, as on the tile before. With ideal clocks and no hold
buffering these are left to the hold repair of layout.

The class 0 bank check (``doc/architecture.rst``, Bank check) adds the other
bank's entries, two zero-cost deterministic choices and a compare beside the
adaptive choice of the second route cycle. On commit 2c3a0b8 the route lookup
alone (``make synth-rvr_route``, 3.1 minutes, 0.9 GB) has 64,773 cells, 973
more than before, and +234 ps of setup slack at the slow corner, against
+280 ps on commit 82f1578. Its worst path is the same Valiant path from
``cfg_port_id``, which the check does not touch, and the 46 ps are within the
130 ps spread of the mapping. The run reports the worst path only, so the
slack of the check's own path to ``rte_res_same_s3`` is known only to be no
worse than +234 ps.

The input port (``make synth-rvr_inport``, port 63 with its route lookup)
missed setup by 2,335 ps on its first run. The worst path starts at a link
state input (``lnk_live``, with the quarter-period input delay) and runs
through the eligibility of a list (470 ps), the scheduler's 108-list arbiter
(800 ps), the encode of the granted list and the selects of its read slot
(1,180 ps), the sideband lookup of that slot in the buffer (570 ps) and the
list advance that the slot's tail bit enables (940 ps), into
``u_lists/hd_bad_q[28]``. About 650 ps of the select step is a chain of
buffers on the encoded list number, which fans out to every indexed read and
write of the granted list. From registers alone the same cone misses by
2,070 ps, from the buffer's bank free counts (``u_buf/fl_count_q``), which
decide the forced bank that list requests keep off. Nearly every register of
the list manager and the read address of the descriptor store end in this
cone. Hold is met (+7 ps).

For the second attempt we changed ``rvr_inport_lists`` without changing its
cycle behaviour. The granted list's read slot, filler and start flags and
its filler count are now AND-OR selects of the one-hot grant, so the encoded
list number only feeds the registered outputs. Every list takes the advance
by its own enable, a select between the re-route pop and the grant with the
tail bit of the granted slot as the select, and moves its own second packet
up, so the list state no longer waits for ``adv_list`` and its decode. The
input port test passes on it (``make test-inport``, 23 runs, 6 edges from the
pins to the row bus at zero load as before), and the input port now misses by
1,504 ps (4,063 cells more).

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - attempt
     - setup, WC
     - worst path
   * - first run
     - -2,335 ps
     - ``lnk_live[53]`` through the list eligibility (470 ps), the arbiter (800 ps), the encode and index selects of the granted slot (1,180 ps), the sideband lookup (570 ps) and the advance into ``u_lists/hd_bad_q[28]`` (940 ps)
   * - one-hot selects, per-list advance
     - -1,504 ps
     - ``lnk_live[18]`` through the list eligibility (510 ps), the arbiter (790 ps), the one-hot select of the granted slot (370 ps), the sideband lookup (570 ps) and from the tail bit through the advance into the place of the packet appended in the same cycle and its list's write enable, into ``u_lists/nx_link_q[103][7]`` (900 ps)

After two attempts the pick, the lookup of the picked slot's sideband and
the list update still shared one cycle, and the path from the link state
input (``lnk_live``, a register of the control plane at the top level) was
timed with the quarter-period input delay. The third attempt takes the input
and the lookup off the pick cycle and reworks what is left after the arbiter.
It changes ``rvr_inport_lists``, ``rvr_inport_buf`` and their wiring in
``rvr_inport``.

* Each list keeps the sideband of its read slot in flops (tail, stomp, CRC,
  cut, next slot and its valid bit). The buffer's sideband is read in the
  cycle after a list moves to a slot, on a read port for the list that was
  granted and a head port for a list that took a new head by an append or a
  pop, and in that cycle the list uses the lookup result. The writer's link
  and cut events of the cycle are merged into the copy, so the copy always
  equals what a lookup of the slot would return (``a_sb_tail``, ``a_sb_flags``
  and ``a_sb_next`` of ``rvr_inport_sb_chk`` check this on every read grant).
  The tail flag of the granted list is then an AND-OR of per-list flags that
  are ready before the grant.
* Each list registers the usable bit of next cycle's head from ``lnk_live``,
  so the eligibility starts from a flag and the RADIX-to-1 select moves before
  the register. The lists see the live mask one edge later than before (see
  the microarchitecture, Input port).
* Every field of the granted list is one AND-OR of the one-hot grant. The
  encoded list number is left only for the descriptor read stage and the
  checker, because its buffer tree (about 650 ps in the first run) still sat
  on the registered outputs and the event code.
* The appended packet's place, the descriptor load of the second packet and
  the packet counts and their flags are worked out for both outcomes of the
  advance, and the advance selects last. The row credit takes and the class 0
  fence tags are written per list and per VC from the grant bits.
* The buffer registers a free flag per bank, so the forced bank that list
  requests keep off starts from four flops. It reads each bank's next free
  index before the bank choice and decodes the sideband write enables per
  bank, so that the late bank choice only selects among four.

The cycle behaviour at the pins is unchanged. ``make test-inport`` passes all
23 runs, with 6 edges from the pins to the row bus at zero load and 1.000
flits per cycle for every length in classes 0 and 1 (case ``rate``). The
re-route case (``reroute_rate``) takes 100 cycles for 48 re-routes, one more
than before, because of the live mask's extra edge. The limit is 104.

The paths below are counted from the RTL. The arbiter, the one-hot select and
the lookup use the figures of the second run, and the other steps are counted
at about 50 ps a gate level, which is what the second run's eligibility gives
(510 ps for about ten levels). Every path starts at a flop, with about 50 ps
from the clock.

.. list-table:: Third attempt, paths counted from the RTL
   :header-rows: 1
   :widths: 28 54 18

   * - path
     - steps
     - estimate
   * - tail flag to the appended packet's place (``nx_link_q``, the worst endpoint of the second run)
     - eligibility from flops, about 11 levels (550 ps), arbiter (790 ps), AND-OR of the per-list last flags (370 ps), then the advance select, the place select and the write enable, 4 levels (200 ps)
     - 1,960 ps
   * - grant to the buffer's sideband write enables
     - eligibility (550 ps), arbiter (790 ps), AND-OR of the read slot's bank and read flag (370 ps), write bank select, 4 levels (200 ps), bank decode and enable, 2 levels, and the fanout to the slot's flops, 2 levels (200 ps)
     - 2,160 ps
   * - grant and a pop to the list counts and head registers
     - eligibility, arbiter and last-flag AND-OR as above, then the pop term of each list's advance and the count select, 2 levels, and the fanout of the head register enables, 2 levels (200 ps)
     - 1,960 ps
   * - lookup of the read slot to the pick
     - lookup from a flop (570 ps), the per-list select of lookup or copy with its fanout, 3 levels (150 ps), ready before the grant at about 1,390 ps
     - off the path
   * - ``lnk_live`` to the usable flags
     - input delay (556 ps), RADIX-to-1 select (300 ps), then the advance select into the flag, which waits for the tail AND-OR (about 1,760 ps) and adds 2 levels
     - 1,860 ps

The longest of these is the write side of the buffer at about 2,160 ps,
against the 2,222 ps period less the flop setup. These were estimates made
before the run below.

The synthesis of the third attempt (``make synth-rvr_inport``) missed setup by 542 ps,
against 1,504 ps on the second attempt, with 504,662 cells (8,172 more) and
hold met (+7 ps). The sideband lookup and the link state input are gone from
the worst path, as intended, but the path that remains is the read side, not
the write side that the count put first. It starts at a list's column
register (``u_lists/g_list[101].list_col``) and runs through the eligibility
(590 ps), the 108-list arbiter (830 ps), the one-hot select of the granted
list's read slot (460 ps), the buffer's choice of read bank and address (330
ps) and the fanout of the address to the bank's SRAM macros (500 ps), into
``addr_in`` of a ``fakeram7_128x64`` of bank 3, 2,814 ps against 2,272 ps.
The last two cells drive every macro of the bank without buffers, which is
what placement repairs, so part of that 500 ps is a figure of synthesis
alone. The pick and the SRAM read of the picked flit still share one cycle.
Closing the path needs them apart: the read address registered from the
grant, with the read one cycle later and the empty-list bypass keeping the 6
edges at zero load, or the lists' eligibility and arbiter request registered
a cycle ahead. The first is now built (see Read pipeline below).

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - attempt
     - setup, WC
     - worst path
   * - sideband copies per list, registered usable flags, one-hot fields, advance selected last
     - -542 ps
     - ``u_lists/g_list[101].list_col[0]`` through the eligibility (590 ps), the arbiter (830 ps), the one-hot select of the granted read slot (460 ps), the read bank and address choice (330 ps) and the unbuffered fanout to the macros (500 ps) into ``u_buf/g_bank[3]`` SRAM ``addr_in``, 2,814 ps against 2,272 ps

Read pipeline
~~~~~~~~~~~~~

The input port now picks in one cycle and reads the SRAM in the next, from
the read register, with a header copy that keeps the 6 edges at zero load
(see Read pipeline and Forced bank in the microarchitecture). These are the
two attempts on that pipeline.

The first run of it (``make synth-rvr_inport``, 511,790 cells, 16.6 minutes
and 2.8 GB) misses setup by 2,519 ps, and hold is met (+7 ps). The SRAM
address is off the worst paths, but the list manager's split into one
module per list, which this was the first radix-64 run of, shows two nets
that the kept hierarchy leaves without buffers. The read register's gate
(``rd_forced``) went to a port of each of the 108 lists, 667 ps on one
AND5. After the arbiter, the place of an appended packet (``ap_empty``,
``ap_second``, ``ap_third``), worked out once from the grant, went to every
list, where it selects the head and second packet registers. The inverter
that drives ``ap_empty`` took 1,448 ps and the first gate inside the list
675 ps. The path
starts at a bank's open flag (``u_buf/buf_nonfull[3]``) and ends at
``u_lists/g_list[10].u_list/nx_link_q[8]``, 4,732 ps against 2,212 ps, and
the ten worst endpoints are that register in ten lists.

For the second attempt each list works out the place of an appended packet
and whether its descriptor load still stands from its own advance, a
re-route pop reaches its list already refused when a tail is granted, and
the read register's gate moves to the arbiter's requests inside the list
manager. No grant decision fans out to every list. The cycle behaviour is
unchanged, and ``make test-inport`` prints the same figures and cycle counts
in all 25 runs.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - attempt
     - setup, WC
     - worst path
   * - read register and header copy
     - -2,519 ps
     - ``u_buf/buf_nonfull[3]`` through the read register's gate to every list (667 ps), the eligibility, the arbiter (790 ps), the appended packet's place and the fanout of ``ap_empty`` to every list (1,448 ps and 675 ps) into ``u_lists/g_list[10].u_list/nx_link_q[8]``, 4,732 ps against 2,212 ps
   * - each list works out its own append place and descriptor load, read register's gate at the arbiter
     - -899 ps
     - ``trk_slot_s3[1]``, whose flop drives its whole fanout (815 ps), through the CRC flag lookup of the appended header slot (``ap_bad``, about 700 ps) and the fanout of ``ap_bad`` to every list (1,160 ps and 344 ps) into ``u_lists/g_list[100].u_list/hd_bad_q``, 3,073 ps against 2,175 ps

The second run (``make synth-rvr_inport``, 535,523 cells, 13.9 minutes and
2.9 GB) misses setup by 899 ps, and hold is met (+7 ps). The grant paths are
gone from the worst endpoints. The worst path is now the append of a routed
packet, which the read pipeline did not change. The tracker's slot register
``trk_slot_s3`` goes to every list's slot registers, to the descriptor store
and to the lookup of the header slot's CRC flag, and its flop drives all of
them alone (815 ps). The flag (``ap_bad``) is then sent to all 108 lists,
where it loads the head's and second packet's bad flags, and the one gate
that drives it takes 1,160 ps. The ten worst endpoints are ``hd_bad_q`` of
ten lists. Both nets cross the boundary of the per-list modules, which the
kept hierarchy leaves without buffers. Before the split the same logic sat
in one module and did not show. Two attempts are spent on this pipeline, so
the miss stays in the known issues. A copy of the slot register for the
lists and a bad flag worked out in each list from the CRC events are the
next steps, and neither is built. Layout's buffering would shorten both nets
as well, which this figure leaves out.

The same pipeline run again on commit 76dc019, with the list manager's remap
fences and the ordering unit's VC parts split out as modules
(``make synth-rvr_inport``, 534,139 cells), misses by 978 ps on the same
path, from ``trk_slot_s3[0]`` into ``hd_bad_q`` of list 100. The split
changed no logic on that path, so -899 ps stays the best figure.

The tile (``make synth-rvr_tile``, row 7, column 7) misses setup by 543 ps
on its first run. Its worst path is the first check of a flit that the row
bus writes into an empty queue of a row pool, which is the head of that queue
in the same cycle. It starts at the tile's column number (``cfg_tile_col``, a
tie-off at the top level, but a port here with the quarter-period delay like
the row bus inputs ``inp_row_*_s6``) and runs through the column match of the
row flit, whose gate drives the pool's whole write side (410 ps), the pool's
head view of the written queue (400 ps), the first check of the entry, where
that head joins the heads that wait for the lane of the pool's waiting pick
(580 ps), the pool's queue arbiter (490 ps) and the fields of the picked
entry into ``u_alloc/pick_tail_q[4]`` (320 ps). All ten worst endpoints are
pick registers of the first check. Hold misses by 6 ps on a row bus input
straight into a register-file macro, as on the earlier tile, and is left to
layout like the output port's.

For the second attempt we changed ``rvr_pool``, ``rvr_tile`` and
``rvr_tile_alloc`` without changing the cycle behaviour. The allocator no
longer reads the pools' head view. Each pool gives it the entries it holds in
registers (``stored_head_*`` and ``stored_second_*``), and the allocator reads
the row bus of every pool itself. It has its own column match and its own map
of (class, level) to the lane, so the pool's write enable and the lane adder in
``rvr_tile``, which drive the pool's slot enables and sideband storage, are off
the pick path.
The row bus flit is checked once per pool against the lanes, turns and
credits, beside the checks of the stored entries, and the result goes only to
the queue in which the flit is the offered entry. A flit that lands in an
empty queue also waits for the lane of another pool's pick. That term is now
worked out once per pool, as the column match ANDed with an OR over the empty
queues that the flit's VC can name, and then ANDed with one lane compare per
pick. Every request then takes ``others_wait`` in its last AND-OR, in place of
the lane-free select and the request gate behind it
(``rvr_tile_alloc.v``, ``go`` and ``hold``). The architecture describes the
new allocator inputs (Tile, row allocator inputs).

Counted from the RTL, the failing path now looks as follows. Levels are gates
of up to four inputs, and the fan-out is the number of gates a net drives.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - segment
     - first run
     - second attempt
   * - column match
     - 410 ps, a 3-bit compare whose output is the pool's write enable and drives the slot enables, the free list, the register file and the queue state
     - 2 levels in the allocator, fan-out 13, beside the VC decode
   * - head view
     - 400 ps, the queue decode and the bypass OR into the head valid of every queue, which feeds the 96 head compares of every pool
     - gone, because the stored flags are register outputs of the pool. The landing term takes its place, which is the VC decode, an AND-OR over 12 queues and the AND with the column match (about 6 levels, fan-out 8)
   * - heads waiting for the pick's lane, request
     - 580 ps, the 96-head AND-OR, the lane-free select and the request gate
     - lane compare AND (1 level), OR over the eight pools and the stored part (2), the request AND-OR (2)
   * - queue arbiter, picked fields
     - 490 ps and 320 ps
     - unchanged

From the row bus inputs to the arbiter's request this is about 11 levels,
and no net on it drives more than 20 gates (``others_wait``, into its pool's
12 requests and the column selects of the turn update). Before, it was about
13 levels, with the write enable that drives a pool's whole write side and
head valid bits that feed the 96 head compares of every pool. We expect the
path to gain about 700 ps, most of it from the 810 ps that the column match
and the head view took, which leaves it at roughly +150 ps. This is an
estimate from the RTL, and the figure is left to ``make synth-rvr_tile``.

The new logic makes three other paths from the row bus. The row flit's own
check maps its output row and lane to a one-hot lane (3 levels), ANDs it with
each lane's state and the turn compare of the flit's VC (2), ORs over the 96
lanes (4) and forms the request term (4). It has the shape of the check of
one stored entry, which is the worst path of the allocator alone
(``make synth-rvr_tile_alloc``, +287 ps with the quarter-period delay on every
head input), with the lane map in place of the binary lane select, so we
expect about the same margin. The waiting heads of the lane-turn update now
see the row flit about 600 ps earlier than before, and the stored entries come
from pool registers rather than through the head view. The allocator grows by
one row check per pool and pool-by-lane terms (``make elab-r64-rvr_tile``
counts 66,242 cells against 44,161 on the first attempt's RTL, in Yosys cells
before mapping).

The change keeps the cycle behaviour. ``make test-switch`` gives the same
output on every run as on the first attempt's RTL (zero-load latency of three
edges, one flit per cycle in ``stream``, the same flit counts and head waits),
and a Yosys equivalence proof of the first attempt's allocator behind the
pools' head view against the new one behind the stored entries and the row
bus (``equiv_simple`` and ``equiv_induct``, at TILE_DIM 2 and 4, every
(class, level) in range) proves every register and output equal. That proof reads both
versions of the RTL, so it is not kept in this tree.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - attempt
     - setup, WC
     - worst path
   * - first run
     - -543 ps
     - ``cfg_tile_col[1]`` through the column match (410 ps), the pool's head view (400 ps), the first check with the heads waiting for the pick's lane (580 ps), the queue arbiter (490 ps) and the picked fields into ``u_alloc/pick_tail_q[4]`` (320 ps)
   * - stored entries and the row flit checked in the allocator
     - -301 ps
     - ``u_alloc/g_pool[3].check_orow[2]`` through a chain of twelve buffers on its fan-out (670 ps), the lane and credit select of the second check (190 ps), the column arbiter (540 ps), the grant to the pop (190 ps) and the pop into the row pool's queue count ``g_pool[2].u_row_pool/queue_count_q[82]`` (900 ps), 2,589 ps against 2,288 ps
   * - column copies of the picks, registered pop for the row pools' counts, arriving column credit held in both checks
     - -146 ps
     - ``out_ccrd_ql_q[20]`` (555 ps input delay) through the lane compare and request (330 ps), the column arbiter (425 ps), the grant to the pop (200 ps), the unbuffered pop net (281 ps) and its buffers (350 ps) and the second entry update (190 ps) into ``g_pool[3].u_row_pool/second_side_q``, 2,332 ps against 2,185 ps
   * - pool update selected by the pop last, arriving credit joined to the request last
     - -112 ps
     - ``out_ccrd_ql_q[8]`` (555 ps input delay) through the lane compare and request (340 ps), the column arbiter (430 ps), the grant to the pop (190 ps), the unbuffered pop net and its first buffer (410 ps) and the second entry update (380 ps) into ``g_pool[4].u_row_pool/second_addr_q``, 2,297 ps against 2,185 ps

The synthesis of this RTL (``make synth-rvr_tile``) misses setup by 301 ps,
with 437,289 cells (14,538 more) and hold at -6 ps as before. The first check
of the row bus flit is no longer among the ten worst endpoints, as the count
expected. All ten are queue counts of the row pools on the second check
(see Row allocator in two cycles): a registered pick's output
row (``check_orow``) selects its lane and credit state, the pick asks its
column arbiter, and the grant pops the pool, whose queue count takes the pop.
About 670 ps of it is a chain of twelve buffers that synthesis built on the
fan-out of ``check_orow``, which selects among 96 lanes in every check, and
the two gates that drive the pop into the pool carry 430 ps of unbuffered
load. Both are the kind of delay that placement repairs, but the path would
still be near the period. The next steps we saw were a copy of the pick's
output row per column arbiter, so that no register drives the whole lane
select, and the pool's queue count updated from a registered pop one cycle
later, with the count read as the registered count less the pop in flight.
Both are built in the third attempt below.

For the third attempt the microarchitecture changed (``doc/architecture.rst``,
Tile and Credit loops). Every column arbiter keeps its own copy of each pool's
pick (``pick_at_q``, ``pick_lane_q``), so its second check selects the lane's
credit, busy and turn bits among its own 12 lanes. The row pools take the pop
into their queue counts, free list and used count one cycle late
(``POP_STAGE`` 1 of ``rvr_pool``), with the stored head and second flags kept
in registers. The column credit fix of the same change adds a term to the
second check, because a reserved credit that arrives on ``out_ccrd_*_q`` is
held in the cycle it arrives. Counted from the RTL, the second check now
runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - segment
     - second attempt
     - third attempt
   * - start
     - ``pick_orow_q`` of one pool, which selects in every pool's check and the first check (670 ps of buffers)
     - a copy register with one column arbiter's check as its only load, or ``out_ccrd_*_q`` with the quarter-period input delay
   * - lane select
     - 96-way select by output row and lane (190 ps)
     - 12-way select by the copy's lane (about 4 levels), and for the arriving credit a 4-bit compare with the copy's lane ORed after the select (about 3 levels)
   * - request, column arbiter, grant to the pop
     - turn compare and request (about 5 levels), arbiter (540 ps), grant to the pop (190 ps)
     - unchanged
   * - after the pop
     - the pool's queue count adders, free list enables and used count (900 ps to ``queue_count_q``)
     - the head and second entries' enables and the stored flags (about 3 levels and a fan-out of about 40 flops per queue)

We expected the path from the copies to gain the buffer chain and most of the
count update, and the arriving credit, which starts 555 ps late in a run of
the tile alone, to be the path to watch.

The third attempt (``make synth-rvr_tile``) misses setup by 146 ps, with
447,616 cells (10,327 more than the second) and hold at -6 ps as before. All
ten worst endpoints are now the sideband of a row pool's second entry, and the
path starts at the arriving credit: ``out_ccrd_ql_q[20]`` with the 555 ps
input delay, the lane compare and credit select of the second check (330 ps),
the column arbiter (425 ps), the grant to the pop (200 ps), an unbuffered net
of the pop (281 ps), the buffers that follow (350 ps) and the gates of the
pool's update of the second entry (190 ps), into
``g_pool[3].u_row_pool/second_side_q``, 2,332 ps against 2,185 ps. No path from the copies or to a queue count is among the
ten.

For the fourth attempt we changed ``rvr_pool`` and ``rvr_tile_alloc`` without
changing the cycle behaviour. The pool works out each queue's next head and
second entries with and without a pop from its registers and the write, and
the pop only selects between the two, so it no longer passes through the
enable conditions of the update. The second check compares the arriving credit
with the copy's lane on its own and ORs the result into the request last
(``rvr_tile_alloc.v``, ``arrives``). ``make test-switch`` gives the same
output on every run as on the third attempt's RTL.

The fourth attempt (``make synth-rvr_tile``) misses setup by 112 ps, with
441,102 cells and hold at -6 ps. The worst path is the same in kind: from
``out_ccrd_ql_q[8]`` with the 555 ps input delay, the lane compare and the
request (340 ps), the column arbiter (430 ps), the grant to the pop (190 ps),
the unbuffered pop net and its first buffer (410 ps) and the pool's update
into ``g_pool[4].u_row_pool/second_addr_q`` (380 ps), 2,297 ps against
2,185 ps. The total negative slack fell from -96,052 ps to -42,421 ps. Two
attempts on this microarchitecture are spent, so the miss stays open at
-112 ps. About 400 ps of the path is the pop's net, which drives the update of
every queue of a pool and has no buffer tree after synthesis, and 555 ps is
the input delay that a run of the tile alone puts on the output port's credit
register. The next steps we see are the pop decoded per queue from a one-hot
copy of the pick's queue, so that no net of the grant drives more than one
queue's update, and a top-level run that times ``out_ccrd_*_q`` from its real
register. A column pool of 128 flits with a reserve of six would take the
arriving credit off the path altogether (``doc/architecture.rst``, Credit
loops), at the area given there.

The same RTL run again on commit 76dc019, with the row allocator split into its
pool and column modules (``make synth-rvr_tile``, 428,186 cells), misses by
43 ps, its best figure. The worst path is of the same kind, from
``out_ccrd_ql_q[18]`` with the 555 ps input delay through the column arbiter
and the pop into the stored second entry of row pool 5. In the router the
credit register is a register of the output port. The top-level run below
times every path from an output port into a tile from its real launching
register, through the tile's boundary model, and its worst such path has
362 ps to spare, so the tile's miss is left by the quarter-period input delay
of a run alone. The tile's own register-to-register paths do not show there,
and layout must still close the path with wire.

The top level with every unit as a black box (``make synth-rvr_router``)
maps 197 cells of glue, the reset synchronizer and the tie-offs, around 197
unit instances, and misses setup by 2.5 ps (-3 in the table) with hold at
+31 ps. Its run took 39 minutes, nearly all of it OpenSTA's first timing
update, and 4.3 GB at most. The worst path runs between two units with no
glue gate on it: a VC map register of the control plane
(``u_ctrl/cfg_vc_map_q``, 135 ps from the clock in its boundary model) into
the VC map input of an output port, whose model gives the 2,090 ps setup
time that the output port's own worst path leaves (see the third attempt on
the output port above). The ten worst endpoints are all bits of that input.
So the output port's miss at that input, -423 ps with a quarter-period input
delay, shrinks to -2.5 ps with the real launching register, which a stage of
fan-out buffering in layout will change either way. Paths from the units'
outputs to the router's pins have at least 1,396 ps to spare. The models keep
the worst bit of each bus and no wire parasitics (see Top level with black
boxes), so these are figures before layout. The misses of the input port and
the tile start and end at their own registers and do not show here.

The run on commit 76dc019, with the models of that tree's unit runs, met setup
with 362 ps to spare and hold with 31 ps (21 minutes, 8.0 GB). The VC map
path is gone from its worst paths, and the worst now runs from an output port
into a tile (``g_port[0].u_outport`` to ``g_tile[0].u_tile``).

Area
----

The table gives each unit's cells and macros from its own run on this tree
(Results at radix 64), the number of instances in the router and the product. The total is the router's standard cells and macros after
synthesis at radix 64, before any buffering or hold repair of layout.

.. list-table::
   :header-rows: 1
   :widths: 18 10 8 8 12 10 34

   * - unit
     - cells
     - macros
     - instances
     - cells in router
     - macros in router
     - source
   * - ``rvr_inport``
     - 540,354
     - 52
     - 64
     - 34,582,656
     - 3328
     - ``make synth-rvr_inport``
   * - ``rvr_outport``
     - 273,384
     - 64
     - 64
     - 17,496,576
     - 4096
     - ``make synth-rvr_outport``
   * - ``rvr_tile``
     - 428,186
     - 64
     - 64
     - 27,403,904
     - 4096
     - ``make synth-rvr_tile``
   * - ``rvr_depart``
     - 628,568
     - 0
     - 1
     - 628,568
     - 0
     - ``make synth-rvr_depart``
   * - ``rvr_ctrl``
     - 239,642
     - 16
     - 1
     - 239,642
     - 16
     - ``make synth-rvr_ctrl``
   * - ``rvr_reconf``
     - 62,899
     - 0
     - 1
     - 62,899
     - 0
     - ``make synth-rvr_reconf``
   * - ``rvr_reconf_count``
     - 294,448
     - 0
     - 1
     - 294,448
     - 0
     - ``make synth-rvr_reconf_count``
   * - ``rvr_route_bcast``
     - 14,425
     - 0
     - 1
     - 14,425
     - 0
     - ``make synth-rvr_route_bcast``
   * - top-level glue
     - 786
     - 0
     - 1
     - 786
     - 0
     - ``make synth-rvr_router``
   * - total
     - 
     - 
     - 
     - 80,723,904
     - 11,536
     - 

The module figures below are from the kept hierarchy of this tree's runs
(``make synth-<unit>``). The output port is dominated by its eight pools,
189,133 of its 273,384 cells (69%, 23,300 to 24,600 each). A pool holds about
3,200 flops: the per-slot sideband, next pointers and next sidebands (64 x 28
bits), the free list and the list state of 12 queues. The rest is the 64-way
write decode and read multiplexers of those arrays and the queue update. The
tile is dominated by its row allocator. Of its 428,186 cells the allocator is
198,457 (46%), the eight row pools 149,258 (35%), the tile's own logic 70,081
and the 16 arbiters 10,349. The input port is dominated by its list manager
(``rvr_inport_lists``, 304,181 of 540,354 cells: the 108 lists 203,871, the
12 remap fences 32,400 and the arbiter 8,746), which holds the head and
second packet of 108 lists and the sideband of each list's read slot in
registers. The buffer is 83,945, the ordering unit 44,404 and the route
lookup 64,458. The per-output route counts (``rvr_reconf_count``, 294,448
cells in ``make synth-rvr_reconf_count``) are 12,370 flops of counts per
output and epoch and their adders. The control plane is dominated by its
per-port counters. Of its 239,642 cells the 16 counter banks
(``rvr_ctrl_cnt_bank``, four ports each) are 104,754 (44%), with the 1,216
pre-counters (64 ports by 19 event codes) that take an increment every cycle
and the split 64-bit add. The per-port configuration registers
(``rvr_ctrl_ports``) are 63,361 (26%), the statistics 41,164, the counter
front end (``rvr_ctrl_counters``) 22,868 and the rest under 8,000.

Of this, a tape-out team would not accept the bypass register of the tile's
row pools, which no row pool can use, and it is removed (``BYPASS`` 0, 4,096
flops and as many multiplexers per tile, about half a million cells in the
router). The pools' sideband arrays stay in flops. They are 1,792 bits per
pool, under the flow's 4,096-bit limit for a RAM, and the pool reads the
link of its second entry in the cycle of the pop, which the register-file
macros, with their registered read, cannot do without a third entry held in
registers. The control plane's pre-counters take an increment in every cycle
and stay in flops for the same reason, while the 64-bit words are already in
register-file macros.

Row allocator in two cycles
---------------------------

The row allocator used to pick a queue in every pool and a pool for every
column channel in one cycle. Run alone, its worst path went from a head's
target row (``til_head_orow``) through the lane and credit check, the pool's
queue arbiter, the column arbiter and the OR of the grants to a pool pop
(``til_pop_valid``), about 48 cells and 1,717 ps, and it missed by 607 ps with
a quarter period at each end.

We now split it at the queue pick. In the first cycle each pool checks lane and
credit for the entry each queue offers, picks one queue and registers the pick
(``pick_*_q``). In the second cycle every registered pick is checked again
against that cycle's lanes and credits, and the check chooses the column pool
(reserved first, then shared) again. Only picks that pass ask their column
arbiter, and the winners pop. The second check keeps lanes and credits exact,
because two pools can pick the same lane or the last credit in one cycle. The
pool reads its register file at the pop, as before, so nothing is read for a
pick that does not leave. Each column arbiter now checks the picks from copies
of their column and lane of its own (see Failing paths, third attempt).

A pool keeps one flit per cycle on one queue by looking past its own waiting
pick. While a pick of queue q waits, queue q offers the entry behind its head
(``til_second_*``, or the row bus flit when the queue holds one entry), and the
pool arbiter still sees every other queue. The new pick is loaded only when
the waiting one pops, so an entry behind a head never leaves before it. On
the waiting pick's own lane the first check treats the lane as free when that
pick is a tail, so back-to-back packets of one queue on one lane still follow
each other without a gap. A pick that passes the second check but loses its
column is held and asks again, which the column arbiter bounds. A pick that
fails the second check is dropped, so a pool never waits on a lane or a
credit, and it picks again from its heads in the next cycle. The pool
arbiter takes a grant as served when its pick is loaded.

The cut costs one cycle. A header now crosses the tile in three edges, and
the zero-load latency of the router goes from 11 to 12 cycles, the limit of
the requirement. Keeping 11 would need the register-file read in the pick
cycle, and with it a hold register or a gated read for every pick that loses,
so we did not do it. The column channel keeps its name ``til_col_*_s8``
although it is now registered at edge 9. The row credit loop grows by one
cycle too, from four to five, so the row pools now reserve five flits per VC
(``ROW_POOL_RSV``). The count and the reasons are in ``doc/architecture.rst``
(Credit loops).

.. list-table:: Allocator checks
   :header-rows: 1
   :widths: 40 60

   * - check
     - where
   * - three edges from row bus to column channel at zero load
     - ``make test-switch``, case ``zero_load``
   * - one VC at one flit per cycle on its reserved row credits, with the input's credit timing and the shared row and column space held
     - ``make test-switch``, case ``stream``
   * - a header takes only a free lane, no credit is taken at zero, every pop names a stored head
     - assertions of ``rvr_tile_alloc_chk``, in every switch test
   * - exclusivity, lanes and column credit conservation
     - ``make formal-switch``, k-induction at ``TILE_DIM`` 2


Lane-turn select
----------------

The row allocator and tile figures above are from the RTL with the lane
turns. This section says where the turns sit on the allocator's paths, read
from the RTL before those runs, and the runs are compared with it at the end.

The turns add logic to both allocator cycles and one set of registers.

.. list-table:: Turn logic on the allocator paths
   :header-rows: 1
   :widths: 22 43 35

   * - where
     - added logic
     - path it joins
   * - second check
     - ``turn_own`` of each column arbiter's check: the lane's turn valid bit, pool and queue, selected out of that column's 12 lanes by the arbiter's copy of the pick's lane (``pick_lane_q``), then a 7-bit compare with the pool number and ``pick_queue_q``
     - the column request, then the column arbiter, the pop and the pool's list update, the worst path of the earlier tile (+70 ps) and of the allocator alone (+414 ps)
   * - first check, every queue
     - ``turn_own``: the lane's turn state selected out of 96 by the offered entry's row and lane, and the same compare
     - ``eligible``, then the pool arbiter and ``pick_*_q``
   * - first check, entries on the waiting pick's lane
     - ``others_wait``: 96 compares of a head's row and lane with the waiting pick, and their OR
     - ``lane_free`` of those entries, then as above
   * - turn update
     - per pool, a priority select of the next holder over 96 heads (8 selects of 12 queues, one of 8 pools), then an 8-to-1 AND-OR by the column grant and a lane decode
     - ``turn_valid_q``, ``turn_pool_q`` and ``turn_queue_q``, 96 lanes of 8 bits per tile at radix 64

We expect the second check to be the path to watch. The turn select uses the
same index as the ``lane_busy_q`` select beside it, so its multiplexers run in
parallel, but the 7-bit compare that follows adds three or four gate levels
to ``pick_ready`` in front of the column arbiter. The earlier tile had 70 ps
to spare on this path, which may not be enough. If it is not, the compare can
move a cycle earlier. The first check already works out ``turn_own`` for the
entry it picks, so that bit could be registered with the pick, and the second
check would then only have to catch a turn that changed at the edge in
between. We have not written or checked this.

The first check gains less. ``turn_own`` sits beside the lane and credit
selects that the split left with slack, and ``others_wait`` is an OR of 96
compares that run from the pool heads in parallel with them. A flit written
to an empty queue is checked from the row bus fields in the same cycle (see
Failing paths for the second attempt), so these paths start at
``inp_row_*_s6``, a register in the input port at the far end of the row
wires. A run of the tile alone times that wire only as the quarter-period
input delay of the constraints.

The holder select for the turn update is worked out from the pick registers
and the heads in parallel with the second check, and only the 8-to-1 AND-OR
by the column grant and the write enable of the lane decode sit behind the
grant. The ``lane_busy_q`` update already has the same decode, so we do not
expect this path to be worse than the existing ones. The 768 turn flops and
the 8 x 96 lane compares per tile are new area that the earlier area figures
do not include.

The tile run did not bear out the second check as the tight path. The worst
ten endpoints of ``make synth-rvr_tile`` are all pick registers of the first
check (see Failing paths), on the row bus path of an empty queue described
above, and the second check is not among them.

Departure network
-----------------

The departure network was restructured before its first run. It used to index
its counter array by each notice inside one procedural loop, which chains a
read-modify-write of the whole array per output, and the synthesis front end
did not get past it. It now decodes each notice to one bit per input and VC
and adds the bits of each counter in a block of its own, with the same two
cycles of latency. The radix-16 and radix-64 departure tests pass on it
(``make test-switch``).

At radix 64 the network is still large, 349,120 cells in the Yosys
elaboration (``make elab-r64-rvr_depart``), because every one of the 768
input VC counters has eight column counts of eight notices each. As one
flat module that is beyond what ABC maps in an hour, so the counters of one
input port are now a module of their own, ``rvr_depart_port``, with the 64
instances alike. The notice decode stays in ``rvr_depart`` and is shared by
all of them. The logic of each counter is moved unchanged, and the departure
tests at radix 16 (three seeds) and radix 64 (``make test-depart-r64``) pass
on it.

With the hierarchy kept, ``make synth-rvr_depart`` maps the decode and the 64
input modules in 65 ABC runs (21 minutes, 4.2 GB) to 628,568 cells, of which
59,904 are flops, and meets setup with 134 ps to spare. The worst path starts
at a VC number input (``out_dep_invc_q``) with its quarter-period delay. The
VC decode of one output drives the counters of that VC in all 64 input
modules, and with no buffering before placement that one gate takes 829 ps.
The adder of the column count behind it is short. Placement will buffer the
decode, so we expect this path to improve in layout rather than worsen.

Layout at radix 16
------------------

``make pnr`` lays out every unit of the radix-16 router (128-flit buffers)
with the stock OpenROAD flow, from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as synthesis. A unit of at most 40,000 cells after
synthesis is laid out whole. That holds for the broadcast unit and the
reconfiguration controller (``PNR_WHOLE``). Every larger unit
(``PNR_SPLIT_UNITS``: the departure network, the control plane, the tile,
the output port and the input port) is laid out unit by unit in two steps.
Each of its parts is laid out as a macro, and its glue, the rest of the unit,
is then laid out with those macros placed in it, so the glue's layout is the
whole unit (see Units at radix 16 and Glue with its parts as macros). Each
run starts from the RTL and goes through synthesis, floorplan, placement,
clock tree, routing and the final report.

``make pnr`` attempts every layout, one at a time and smallest first, and
goes on past a run that fails (``make -k``). It then prints one row per
layout with ``syn/report.sh --pnr`` and fails if any run failed or any
layout is missing or not clean. ``make pnr-<block>`` runs one layout, where
a glue first runs its parts, and ``make pnr-synth-<block>`` stops after
synthesis. ``make pnr-parts`` lays out every part, and ``make
pnr-synth-parts`` synthesizes every part and glue and prints their cells
with ``syn/report.sh --cells``, which fails on a run without statistics or
with statistics older than the start of its synthesis. The router's own
level, the reset synchronizer and the wiring between the units, has no
layout (see Layout results).

``syn/report.sh --pnr`` prints one line per run from the final report, the
routing metrics and the lines that ``syn/layout.tcl`` adds to the final log:
the worst setup and hold slack at each corner with the extracted
parasitics, and the count of signal nets with two or more pins and no wire.
It fails when any of them is missing or when the final report is older
than the unit's synthesis log, which marks a report left from an earlier run.
It also fails on a layout that is not clean, with negative slack at either
corner, a DRC violation or an unrouted net, and still prints its row.
With ``--rst`` it prints the rows of the results table below. After layout the resets are buffered,
so recovery and removal are timed along with the data pins, and both checks
are read at both corners.

The settings that matter only for layout are these.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - reason
   * - ``SETUP_SLACK_MARGIN = 20``, ``HOLD_SLACK_MARGIN = 20``
     - repair works from the global-route estimate, and the slack after
       detailed routing and extraction can come out a few picoseconds lower
   * - ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``
     - room for the 512-bit buses and the hold buffers
   * - ``MACRO_PLACE_HALO = 2 2``
     - the halo of the platform's own macro power grid
   * - pools: ``MACRO_PLACE_HALO = 6 6``, ``CORE_UTILIZATION = 35``
     - with 2 um the macros sat next to the die edge, and global routing
       overflowed at the output pins beside them (see Layout results)
   * - ``PNR_THREADS = 4`` (the flow's ``NUM_CORES``)
     - the detailed router holds a worker per thread, and with one thread per
       core it reached 14.1 GB on the route lookup and 21.6 GB on the
       departure network's glue, while the shared machine gave it about three
       cores

Units at radix 16
~~~~~~~~~~~~~~~~~

A unit is laid out whole when it has at most 40,000 cells after synthesis,
and otherwise in parts, with the same config and SDC. A part's ports carry
the quarter-period delays of the SDC, which is stricter than the registered
connections most of them have inside the unit. The unit counts below are from
``make pnr-synth-<unit>``, with the hierarchy kept where ``make synth`` keeps
it.

.. list-table::
   :header-rows: 1
   :widths: 22 12 9 57

   * - unit
     - cells
     - macros
     - layout
   * - ``rvr_route_bcast``
     - 3,640
     - 0
     - whole
   * - ``rvr_reconf``
     - 16,143
     - 0
     - whole
   * - ``rvr_depart``
     - 52,478
     - 0
     - in parts
   * - ``rvr_ctrl`` (kept)
     - 73,125
     - 4
     - in parts
   * - ``rvr_outport`` (kept)
     - 132,791
     - 32
     - in parts
   * - ``rvr_inport`` (kept)
     - 203,406
     - 59
     - in parts
   * - ``rvr_tile`` (kept)
     - 113,696
     - 32
     - in parts

A layout needs about 18 GB at 60,000 cells, and about 30,000 cells route in
an hour, so a part is kept well below the limit, and below 30,000 cells
wherever a module boundary allows it. Every part is a module of its
unit, taken alone at the sizes it has in the radix-16 router
(``PNR_PARTS`` and ``PNR_PARAMS_<part>`` in ``syn/flow.mk``). What is left of
a unit is its glue: the unit synthesized with its parts as black boxes
(``PNR_GLUE``), which holds the unit's own logic and every small module that
is not a part. The parts and the glue together are therefore the whole unit.
The tile's row pools and the output port's column pools are the same module,
``rvr_pool`` with 64 slots, 12 queues, 512-bit flits and no bypass, and
differ only in the sideband (10 bits in the tile, 16 in the output port), so
their runs are named ``rvr_pool_row`` and ``rvr_pool_column``.

The cells and macros are the output of ``syn/report.sh --cells`` after
``make pnr-synth-parts``, grouped by unit, with the unit and the instance
count added. Every part laid out on this tree (Layout results) and the glue
of the departure network, control plane, tile and output port were counted
on this tree, from the synthesis of their layouts, and the input port's glue
by ``make pnr-synth-rvr_inport_glue``. The ingress and the route lookup were
counted on earlier commits whose RTL of them is this tree's (82f1578 and
2c3a0b8), and the input buffer on commit 772ece0 or later, before its RTL of
this tree. Cells are the standard cells of the flat Yosys netlist, without
macros and without the black boxes of a glue run. Every part and glue here is synthesized flat, so
the counts do not add up exactly to the unit counts above, which keep the
hierarchy.

.. list-table::
   :header-rows: 1
   :widths: 22 14 9 9 8 38

   * - part
     - unit
     - instances
     - cells
     - macros
     - make target
   * - ``rvr_depart_port``
     - ``rvr_depart``
     - 16
     - 3,035
     - 0
     - ``make pnr-synth-rvr_depart_port``
   * - ``rvr_depart_glue``
     - ``rvr_depart``
     - 1
     - 817
     - 0
     - ``make pnr-synth-rvr_depart_glue``
   * - ``rvr_ctrl_cnt_bank``
     - ``rvr_ctrl``
     - 4
     - 6,536
     - 1
     - ``make pnr-synth-rvr_ctrl_cnt_bank``
   * - ``rvr_ctrl_ports``
     - ``rvr_ctrl``
     - 1
     - 17,203
     - 0
     - ``make pnr-synth-rvr_ctrl_ports``
   * - ``rvr_ctrl_stats``
     - ``rvr_ctrl``
     - 1
     - 21,409
     - 0
     - ``make pnr-synth-rvr_ctrl_stats``
   * - ``rvr_ctrl_glue``
     - ``rvr_ctrl``
     - 1
     - 8,870
     - 0
     - ``make pnr-synth-rvr_ctrl_glue``
   * - ``rvr_pool_column``
     - ``rvr_outport``
     - 4
     - 21,523
     - 8
     - ``make pnr-synth-rvr_pool_column``
   * - ``rvr_outport_vcstate``
     - ``rvr_outport``
     - 1
     - 10,576
     - 0
     - ``make pnr-synth-rvr_outport_vcstate``
   * - ``rvr_outport_credit``
     - ``rvr_outport``
     - 1
     - 3,661
     - 0
     - ``make pnr-synth-rvr_outport_credit``
   * - ``rvr_outport_vcalloc``
     - ``rvr_outport``
     - 1
     - 29,232
     - 0
     - ``make pnr-synth-rvr_outport_vcalloc``
   * - ``rvr_outport_glue``
     - ``rvr_outport``
     - 1
     - 8,267
     - 0
     - ``make pnr-synth-rvr_outport_glue``
   * - ``rvr_pool_row``
     - ``rvr_tile``
     - 4
     - 17,671
     - 8
     - ``make pnr-synth-rvr_pool_row``
   * - ``rvr_tile_alloc_columns``
     - ``rvr_tile``
     - 1
     - 8,331
     - 0
     - ``make pnr-synth-rvr_tile_alloc_columns``
   * - ``rvr_tile_alloc_pool``
     - ``rvr_tile``
     - 4
     - 12,610
     - 0
     - ``make pnr-synth-rvr_tile_alloc_pool``
   * - ``rvr_tile_alloc`` (in one piece, before the split)
     - ``rvr_tile``
     - 1
     - 57,783
     - 0
     - ``make pnr-synth-rvr_tile_alloc``
   * - ``rvr_tile_glue``
     - ``rvr_tile``
     - 1
     - 14,864
     - 0
     - ``make pnr-synth-rvr_tile_glue``
   * - ``rvr_inport_credit``
     - ``rvr_inport``
     - 1
     - 4,491
     - 0
     - ``make pnr-synth-rvr_inport_credit``
   * - ``rvr_inport_ingress``
     - ``rvr_inport``
     - 1
     - 16,496
     - 0
     - ``make pnr-synth-rvr_inport_ingress``
   * - ``rvr_inport_buf``
     - ``rvr_inport``
     - 1
     - 17,817
     - 48
     - ``make pnr-synth-rvr_inport_buf``
   * - ``rvr_route``
     - ``rvr_inport``
     - 1
     - 31,967
     - 8
     - ``make pnr-synth-rvr_route``
   * - ``rvr_inport_order_vc``
     - ``rvr_inport``
     - 12
     - 3,594
     - 0
     - ``make pnr-synth-rvr_inport_order_vc``
   * - ``rvr_inport_list_c0``
     - ``rvr_inport``
     - 12
     - 1,739
     - 0
     - ``make pnr-synth-rvr_inport_list_c0``
   * - ``rvr_inport_list_c123``
     - ``rvr_inport``
     - 48
     - 1,682
     - 0
     - ``make pnr-synth-rvr_inport_list_c123``
   * - ``rvr_inport_fence``
     - ``rvr_inport``
     - 12
     - 2,700
     - 0
     - ``make pnr-synth-rvr_inport_fence``
   * - ``rvr_inport_glue``
     - ``rvr_inport``
     - 1
     - 37,313
     - 3
     - ``make pnr-synth-rvr_inport_glue``

The glue of each unit holds these modules besides the unit's own logic.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - glue
     - modules inside
   * - ``rvr_depart_glue``
     - none, only the notice decode of ``rvr_depart``
   * - ``rvr_ctrl_glue``
     - ``rvr_ctrl_axil`` with its skid buffers, ``rvr_ctrl_regs``, ``rvr_ctrl_tables``, ``rvr_ctrl_link`` and ``rvr_ctrl_counters`` without its four banks
   * - ``rvr_outport_glue``
     - ``rvr_outport_fence``, ``rvr_outport_occ``, ``rvr_outport_hint`` and ``rvr_outport_xmit`` with its arbiter
   * - ``rvr_tile_glue``
     - ``rvr_tile_alloc``, which only wires its parts, and the row bus match and sideband, the row credit and launch registers and the column channel registers with their flit selects, all in ``rvr_tile``
   * - ``rvr_inport_glue``
     - ``rvr_inport_session``, ``rvr_inport_hint``, ``rvr_inport_reroute``, the two ``rvr_inport_evtq``, ``rvr_inport_order`` without its 12 VC modules, ``rvr_inport_lists`` without its 60 lists and 12 fences, with its arbiter (``rvr_arb``), and the descriptor store (``rvr_rf_1r1w``, 3 macros)

The counters of the control plane (``rvr_ctrl_counters``) have 38,363 cells
and 4 macros as one block (``make pnr-synth-rvr_ctrl_counters``), which is
too close to the limit, so its four banks are the part and its read path
stays in the glue. The route lookup is one part of 31,967 cells, just over
the aim of 30,000 but within the limit. Its tables, Valiant prefetch and
adaptive selection are modules of their own and could be parts, but they
have not been synthesized alone at radix 16.

The list manager of the input port (``rvr_inport_lists``, 149,434 cells in
one piece) is split twice. Each list is an instance of ``rvr_inport_list``,
and the remap fence of each class 0 list (the fence flag, fence VC and 64-bit
target of its head and second packet, and the compare with the gone count) is
an instance of ``rvr_inport_fence``. The manager keeps the arbiter, the
one-hot selects of the granted list, the packet links, the descriptor read,
the class 0 and session fences and the row credits. This logic is
synthesized into the input port's glue, whose boxes are the lists and fences
themselves, so the parts and that one glue are the whole input port. A glue
of the manager's own, placed as a macro inside the input port's glue, would
need more routing layers than the two that a glue has over its macros.

The two kinds of list are one module with two parameter sets, but each is a
macro with its own LEF master and timing models, so each needs a module name
of its own. Their runs (``rvr_inport_list_c0``, ``rvr_inport_list_c123``)
read a stub of that name, ``syn/rvr_inport_list_c0.v`` or
``syn/rvr_inport_list_c123.v``, which holds one list of its kind and no
ports. After elaboration, ``syn/kind.tcl`` gives the list's module the stub's
name and makes it the top, so the netlist, the layout and the abstract carry
the kind's name.

The input port's glue cannot take the lists as slang black boxes. slang gives
a black box the ports of the first instance it meets and cuts the ports of
every other instance to those widths. A class 0 list takes all 16 link
states and the credit flags of all 4 columns (16, 4 and 4 bits), where a list
of classes 1 to 3 takes those of its own column (4, 1 and 1 bits), so the
class 0 lists lost their upper bits. The earlier glue of the manager on its
own was synthesized that way. The glue run therefore elaborates the lists in
full, and ``syn/blackbox.tcl`` reads the design a second time with the list
module boxed, only to learn each instance's ``ORDERED``. Each elaborated list
then becomes a box of its kind, named as in ``RVR_BOX_KINDS``, with the ports
of its own instance and no parameters. The run stops on a list whose
``ORDERED`` names no kind. Every other box still stops the run when its
instances differ.

A fence has no path from an input to an output. Its inputs end at its own
registers and its one output is the registered hold flag, so no path
crosses both of its boundaries. Alone, it sees the gone counts of
the ordering unit with the quarter-period input delay, ahead of the 12-to-1
select and the 64-bit compare. Its load enables come from the manager's
decode of the grant and of the lists' advance flags, late in the cycle, but
they only select what its registers load.

Both splits were proved cycle-equivalent to the module before them at radix 4
with 128-flit buffers, each once and with a harness that is not kept, because
it reads both RTL versions: a Yosys miter of the two, every output compared,
closed by ABC ``dprove`` with both copies starting from zero and reset a free
input. The lists split took one-step induction over 20,444 flops. For the
fence split both sides were mapped to gates before any optimization, and
the undefined values of out-of-range selects were tied to zero, because an
optimizer may resolve them differently in the two copies. ABC's latch
correspondence then matched all 19,616 flops of the miter in seven rounds.
The same harness with the fence's release inverted in the new copy failed in
its third cycle (ABC ``bmc3``), so the miter does see the fence.
A list of class 0 synthesizes to 1,739 cells and a list of classes 1 to 3 to
1,682 (``make pnr-synth-rvr_inport_list_c0`` and ``make
pnr-synth-rvr_inport_list_c123``), so the 60 lists come to 101,604 cells.
The 12 fences come to 32,400 cells. On this tree the input port's glue with
the lists and fences as boxes has 37,313 cells. The earlier pair of glues had
12,084 (the input port's) and 26,497 (the manager's, with the cut ports),
38,581 together (``make pnr-synth-rvr_inport_glue`` and ``make
pnr-synth-rvr_inport_lists_glue`` on commit 12896ed).

The ordering unit of the input port (``rvr_inport_order``, 41,525 cells in
one piece) is split by VC. The segment, the route version and bank of the
last decision and the guard bit of an input VC and its three 64-bit counts (arrived, gone and the drops that wait),
with their adders, are one module, ``rvr_inport_order_vc``, instanced 12
times. Each VC module steps its own segment from its own registers, so every
output of the part comes from a flop and no path runs from one of its inputs
to one of its outputs. ``rvr_inport_order`` keeps only the decode of the VC
of each event, the watch of the bank states and ``OWN_ID`` and the select of
the tag for the decision in hand, and it is
now part of the input port's glue, which grew from 11,633 to 11,954 cells
(``make pnr-synth-rvr_inport_glue`` before and after the split). The single
module used the selected tag for its next segment, where each VC module
compares the version itself, so the 12 modules and the glue's share come to
41,565 cells, 40 more than the unit in one piece. The split was proved
cycle-equivalent to the single module at radix 4 and again at radix 16, with
a harness that is not kept, because it reads both RTL versions: a Yosys miter
of the two, every output compared, with the asynchronous reset modelled as a
free input and both copies starting from zero, closed by ABC ``dprove``,
whose latch correspondence paired each of the 2,646 flops of one copy with
its partner in the other. The same harness with the arrival increment of the
VC module doubled fails in the second cycle. ``make test-inport`` prints the
same figures and cycle counts on both versions.

The tile's row allocator (``rvr_tile_alloc``) had 57,783 cells in one piece
on this tree, and it is split where the pick is registered. Each row pool has
an ``rvr_tile_alloc_pool`` with the first check, the queue arbiter, the
registered pick with its column copies and the heads that wait for the
pick's lane. One ``rvr_tile_alloc_columns`` holds the second check, the
column arbiters, the pops and the lane, turn and credit registers of all four
column channels, and ``rvr_tile_alloc`` only wires them (see the row
allocator in the architecture). A pool module sees the pools in circular
order from its own, so the four instances have one set of parameters, which
the glue's black boxes need, and one layout serves all four. Together the
parts have 58,771 cells, 1.7% more than the allocator in one piece, because
every pool module decodes the row bus of all pools and the arriving reserved
credits itself, and the column module decodes the holder pool of every turn.

Most signals between the parts leave a register. The picks and their copies
go to the column module, and the lane, turn and credit registers go to the
pool modules. Two groups are combinational, and neither passes through a
third part. The grant and request of each pick go back from the column
module to its pool module, where they load or drop the pick. This is the
end of the second check's critical path (``out_ccrd_*_q`` through the lane
compare, the request and the column arbiter to the pop), which stays whole
in the column module up to the grant. The heads that wait for a pick's lane
and the next holder go from the pool module to the column module's turn
update. In the part layouts each side of these paths is timed against the
quarter-period port delay, so their sum is checked only in a layout of the
tile's glue with the parts as macros, or in ``make synth-rvr_tile``.

The split was proved cycle-equivalent to the allocator in one piece, once
and with a harness that is not kept, because it reads both RTL versions: a
Yosys miter of the two, every output compared, closed by ABC ``dprove``
(latch correspondence) with both copies starting from zero and reset a free
input. It ran at TILE_DIM 4 twice, with 2 queues and 4 lanes (680 flops in
the miter) and at the radix-16 sizes (12 queues, QL_BITS 4, POOL_FLITS 64,
POOL_RSV 5, 2,368 flops, 10 minutes). The undefined value of an out-of-range lane
select was set to zero in both copies before the miter, as synthesis does. A
copy with the pool order of the wiring reversed failed in the third cycle,
so the harness can fail. The switch tests (``make test-switch``) and the
radix-16 tiles, where every pool sees the others in a different order
(``make test-switch-r16``), print the same figures and finish times before
and after the split.

The blocks that were over 40,000 cells alone are split: the row allocator,
the ordering unit, the list manager and the output port's allocator with its
credit unit. Every part is now below 40,000 cells.

A repeated part is laid out once, as a macro of its glue (``PNR_MACROS_<glue>``
in ``syn/flow.mk``). ``make pnr`` takes the units smallest first and, within
a unit, its parts before its glue. Layout results gives the state of each.

The output port's VC allocation is laid out in two parts. The allocator
(``rvr_outport_vcalloc``) holds the requests, the arbiters, the winner
register, the head view and the map copies. The VC state
(``rvr_outport_vcstate``) holds the VC ownership registers and works out the
pending grant and the per-queue view that the requests read. The VC state
and the credit unit (``rvr_outport_credit``) are parts of their own, because
the output port's glue keeps each as a black box and a macro stands for one
module. Earlier trees laid the two out as one part
(``rvr_outport_vcstate_credit``), cut out of ``rvr_outport`` with the port's
own wiring between them, which no glue could read as a macro. Before the split the allocator and the credit
unit were one part (``rvr_outport_vcalloc_credit``, 45,355 cells on commit
62f06df by ``make pnr-synth-rvr_outport_vcalloc_credit``), because alone the
allocator saw the fit flags as ports with the quarter-period delay. The
output port's glue keeps the allocator, the VC state and the credit unit as
black boxes.

The allocator sends the VC state only registers (winner, head view, map
copies). The per-queue view comes back a few gate levels after registers of
both parts and the credit unit's fit flags. Before placement, with the
quarter-period delays on every port, both parts met timing at both corners on
commit 62f06df, before the credit unit's link rule and the allocator's
activity output of this tree (the flow's ``run`` target with
``syn/timing.tcl`` on the netlist of ``make pnr-synth-<part>``). Both parts
are laid out clean on this tree (Layout results).

.. list-table::
   :header-rows: 1
   :widths: 24 9 9 9 49

   * - part
     - cells
     - setup, WC
     - hold, BC
     - worst setup path
   * - ``rvr_outport_vcalloc_credit`` (before the split)
     - 45,355
     - +438 ps
     - +34 ps
     - ``u_vcalloc.win_rsv_ql_q[8]`` through the pending decode, request forming and the handoff arbiter into ``u_vcalloc.u_hand_arb.rr_mask_q[19]``
   * - ``rvr_outport_vcalloc``
     - 29,053
     - +309 ps
     - +34 ps
     - ``out_shr_fit[2]`` (556 ps input delay) through request forming and the handoff arbiter into ``u_hand_arb.rr_mask_q[32]``
   * - ``rvr_outport_vcstate_credit``
     - 11,523
     - +489 ps
     - +34 ps
     - ``out_win_rsv_ql_q[9]`` (556 ps input delay) through the pending decode and the fit select to ``out_ql_cover_max[0]`` (556 ps output delay)

A path from a register of one part to a register of the other is timed in
each part with a quarter period for the other side, which covers it. Two
kinds of path cross both boundaries of a part and are covered by neither run
alone. The shared fit starts at the allocator's shift register
(``out_win_shr_shift_q``), is shifted in the credit unit and returns to the
requests. The column grant of ``rvr_outport_xmit``, in the glue, goes through
the pick select and the tail terms of the VC state into the allocator's queue
ownership and handoff condition. Both are the same logic as in the port, and
the column grant already came from the glue into the part before the split.
To time them whole, the three units were cut out together once more and
synthesized as one part at radix 16, with the flow called as
``syn/flow.mk`` calls it and a script of earlier trees that cut the three
instances out of ``rvr_outport``, a run that is not kept. It has 44,754
cells and meets setup with +468 ps. The worst path from the column grant
input, with its quarter-period delay, has +984 ps (+1,016 ps before the
split), and the worst from the shift register +506 ps (+517 ps before).

At radix 64 the kept hierarchy maps the allocator and the VC state apart.
The path from the registered map (``map_hot_q``) through the per-queue view
into the requests and the handoff arbiter, which was within a picosecond of
the output port's worst path, now leaves the allocator and comes back, and
synthesis does not optimize across either boundary. ``make synth-rvr_outport``
on commit 82f1578 has it as its worst path, at -100 ps (see Results at radix 64).

The split is cycle-equivalent to the allocator in one module. A Yosys proof
compared the allocator before the split with the new allocator and VC state
wired as in ``rvr_outport``, at TILE_DIM 2 and 4, with reset a free input:
``equiv_make`` with the registers matched by name, then ``equiv_simple`` and
``equiv_induct`` proved every output and register equal. The harness reads
both versions of the RTL, so it is not kept in this tree.

The proof was run again on commit bf74f53, with the allocator of commit e375294 on
one side and the split modules on the other, wired by the port's own
instances. The instance names of the split side were stripped from its
registers and nets before ``equiv_make``, and reset was a free input after
``async2sync``. ``equiv_simple -seq 5`` proved every equivalence cell
(6,655 at TILE_DIM 2 in 2.7 minutes, 11,096 at TILE_DIM 4 in 4.6 minutes,
0.4 GB at most), which left nothing for ``equiv_induct``. Every output of
the old allocator is among those cells, and the rest of ``rvr_outport`` only
renames the nets between the modules, so the port is cycle-equivalent at its
pins. The same run on a copy of the VC state that writes a zero queue
field on every grant left the 48 bits of ``out_vc_ql_q`` unproven at
TILE_DIM 2, so the harness does fail on a changed register. The allocator has gained its
activity output (``out_ql_active``) since, and the proof was not run again.

A unit's layout requirement is met when every one of its parts and its glue
is clean, and ``make pnr`` fails until that holds for every unit. The whole
radix-16 router is far over 40,000 cells. Its own logic is the reset
synchronizer and the wiring between the units, which ``make synth-rvr_router``
times at radix 64 through the unit models. A layout of it with the units as
macros would need every unit's glue layout as an abstract, and it has not
been attempted.

Glue with its parts as macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-<unit>_glue`` lays out a unit as its glue with its parts as
macros. For the departure network (``make pnr-rvr_depart_glue``) these are its
16 port counters. It first runs ``make
pnr-rvr_depart_port``, which lays out the part with the block settings below,
after which the flow writes its abstract: a LEF and one timing model per
corner. The glue run reads these, places the 16 instances as macros and goes
on to the final report. ``PNR_MACROS_<glue>`` in ``syn/flow.mk`` names the
parts that a glue reads, and a part named there is laid out only with the
block settings.

That one run is both the part's clean layout and its macro. Earlier trees
laid such a part out twice, once with the settings of every other part and
once more as ``<part>_macro`` for its abstract, and the two runs of
``rvr_depart_port`` came out alike (4,111 and 4,108 cells, +1,159 and
+1,097 ps of setup at the slow corner, both clean). The block settings only
take M6 and M7 away from the part and give it the block power grid, so a
part that is clean with them meets the same requirement, and the second
layout only cost machine time. The flow's own hierarchical mode
(``BLOCKS``) is not used, because it wants a config file per block, names one
typical Liberty where ``CORNERS`` gives one per corner, and passes the glue's
command-line settings (``SYNTH_BLACKBOXES`` among them) on to the block's run.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - reason
   * - macro run: ``MAX_ROUTING_LAYER = M5``
     - the glue crosses the macros on M6 and M7
   * - macro run: the platform's ``BLOCK_grid_strategy.tcl``
     - its M5 straps become the abstract's power pins
   * - macro run: a via rule from the M4 power pins of the part's own macros to the M5 straps (``syn/macro_pdn.tcl``)
     - the block grid alone leaves those pins unconnected, and the power check fails (``PSM-0069``)
   * - glue run: the platform's grid for blocks with macros, with the M1 to M2 vias of the followpins spaced at 0.54 um (``syn/glue_pdn.tcl``), ``CORE_MARGIN = 2``
     - the grid joins its M6 straps to the macros' M5 pins, and its ring reaches 1.7 um past the core. At the minimum cut pitch the followpin vias came to 2.5 million cuts on the departure network's glue, whose detailed routing held 13.4 GB at 30% of its first pass and stopped on the 15 GB memory limit of that run (22.0 GB on an earlier tree). With the spaced cuts it held 6.3 GB at the same point and 17.3 GB at its peak
   * - glue run: ``MACRO_PLACE_HALO = 6 6``
     - a part has pins on all four sides and blocks M1 to M5, so the macros need routing channels between them
   * - control plane, tile, output port and input port glue: ``MACRO_PLACE_HALO = 10 10``, ``CORE_UTILIZATION = 30``
     - their parts carry wide buses to the die edge, and the control plane's glue ended global routing with 1,464 overflows over its macros with 12 um channels at 40%
   * - control plane glue: ``PLACE_PINS_ARGS = -min_distance 0.4``
     - with 20 um channels, 58 overflows were left where the per-port registers meet the die edge beside 1,900 of its 2,648 pins

The unit has 2,082 pins (162 in, 1,920 out), which need only 200 um of edge
at two tracks apart, so the die is not pin-limited. The macros set its size:
16 squares of 34.85 um at 40% utilization give a 225 um die. The glue itself
has no flop, and the port delays count from a macro's clock pin. The first
attempt, with the 2 um halo of every other run, left 4 um channels between
the macros, and global routing stopped with 288 overflows, most of them on
M6. With 12 um channels global routing had none. On this tree the layout is
clean at both corners (Layout results). It took 74 minutes with three
threads, beside other layouts. Detailed routing held 17.3 GB at its peak, on
an earlier tree 22.0 GB with the platform's own grid, and its memory does not
follow the thread count. The router held 1.2 GB when it started and built
up the rest while routing. The control plane's glue has a 299 um die and the
tile's a 483 um die, and how that memory grows with the die was not
measured, so a larger glue must run with little else on the machine.

The control plane's glue has its six parts as macros: four counter banks,
the per-port registers and the statistics. Its first attempt, with 12 um
channels at 40%, ended global routing with 1,464 overflows, 961 of them on
M6 and 284 on M7, the layers on which the glue crosses the macros. The
incremental global routing after the repair of the design then ran for 30
minutes with no output, and the run was stopped. That step routes without
the flow's leave to pass overflow on, so it goes on trying to clear it. The
second attempt, with 20 um channels and a 30% core (a 299 um die), left 58
overflows, all where the per-port registers sit in the corner of the die
beside 1,900 of the unit's 2,648 pins, and its incremental routing was
stopped after 41 minutes in the same way. With the pins at least 0.4 um
apart (``PLACE_PINS_ARGS``) they spread further along the edges, and global
routing of the third attempt ended with no overflow (a 299 um die, +27 ps of
setup after its repair on the global routes). Its detailed routing finished
the first pass with 4,878 violations at 11.6 GB, and was stopped in the
second pass by the memory watch of the shared machine, when a CI run beside it
left less than 1.2 GB free. Its detailed routing was started again alone and
was at 90% of its first pass, at 11.2 GB after 33 minutes, when it was
stopped for the end of the work, so the control plane's glue has no finished
layout.

The tile's glue has its four row pools, four pool allocators and the column
allocator as macros. Its one attempt, with 20 um channels and a 30% core,
has a 483 um die (233,631 um\ :sup:`2` of core). Setup missed by 1,727 ps
after global placement and by 1,116 ps after the placement repair, and the
repair during clock tree synthesis was still at -904 ps, on paths that end at
the pop request (``pop_valid``) of a row pool, when the run was stopped after
25 minutes in that repair to leave the machine to the other glues. The column allocator drives those requests from
its column arbiters a few gate levels after its credit inputs, and each side
of such a path was timed in its part's run against a quarter period, so
their sum across the die is checked only here. A floorplan that places the
column allocator among the pools, in a smaller core, is the next step, and
it was not tried.

The output port's glue has its four column pools, the allocator, the VC
state and the credit unit as macros. Its one attempt, with the same channels
and core, has a 490 um die (239,990 um\ :sup:`2` of core). Setup missed by
1,919 ps after global placement and by 1,816 ps after the placement repair,
and the repair during clock tree synthesis was at -1,386 ps, on paths that
end at the allocator's head inputs (``out_head_valid``), when the run was
stopped after 8 minutes in that repair to leave the machine to the control
plane's glue. Those inputs come from other macros
across the die, and each side of such a path was timed in its own run
against a quarter period. The two glues show that a part's quarter-period
budget at its pins does not add up across a glue of this size, and the
budget or the floorplan of these units must change before their glue can
close.

The input port's glue has 88 parts as macros besides its own three
register files: the buffer, the ingress, the credit return, the route lookup,
12 ordering VC parts, 60 lists and 12 fences. It was not attempted. Of its
parts, the lists, the fences, the ordering VC part and the credit return are
laid out as macros on this tree, and the ingress, the buffer and the route
lookup are not (Layout results).

Layout results
~~~~~~~~~~~~~~

The first table is the output of ``syn/report.sh --rst --pnr`` for the
layouts made on this tree, in the order of ``make pnr``. Cells are the
standard cells of the finished layout, with the port and hold buffers and the
tap and tie cells, and without fill. Slack is in picoseconds with the
extracted parasitics, setup and hold at each corner. DRC is the detailed
router's violation count, and unrouted is the count of signal nets with two
or more pins and no wire. A glue's macros are its parts. Every part is laid
out with the block settings of a macro (Glue with its parts as macros). No
ECO or metal change was made on any layout.

.. list-table:: Layouts of this tree
   :header-rows: 1
   :widths: 16 7 6 7 6 7 7 7 7 5 7 18

   * - block
     - cells
     - macros
     - area, um\ :sup:`2`
     - util.
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - make target
   * - ``rvr_route_bcast``
     - 6,113
     - 0
     - 699
     - 55%
     - +1,190
     - +32
     - +1,428
     - +35
     - 0
     - 0
     - ``make pnr-rvr_route_bcast``
   * - ``rvr_depart_port``
     - 4,148
     - 0
     - 494
     - 46%
     - +1,156
     - +46
     - +1,429
     - +18
     - 0
     - 0
     - ``make pnr-rvr_depart_port``
   * - ``rvr_depart_glue``
     - 12,592
     - 16
     - 20,078
     - 41%
     - +605
     - +132
     - +903
     - +31
     - 0
     - 0
     - ``make pnr-rvr_depart_glue``
   * - ``rvr_ctrl_cnt_bank``
     - 8,406
     - 1
     - 1,277
     - 44%
     - +732
     - +47
     - +1,249
     - +11
     - 0
     - 0
     - ``make pnr-rvr_ctrl_cnt_bank``
   * - ``rvr_ctrl_stats``
     - 24,509
     - 0
     - 2,859
     - 43%
     - +283
     - +63
     - +704
     - +30
     - 0
     - 0
     - ``make pnr-rvr_ctrl_stats``
   * - ``rvr_ctrl_ports``
     - 20,719
     - 0
     - 2,219
     - 45%
     - +28
     - +98
     - +567
     - +30
     - 0
     - 0
     - ``make pnr-rvr_ctrl_ports``
   * - ``rvr_pool_row``
     - 23,632
     - 8
     - 4,733
     - 38%
     - +405
     - +51
     - +825
     - +20
     - 0
     - 0
     - ``make pnr-rvr_pool_row``
   * - ``rvr_tile_alloc_pool``
     - 13,897
     - 0
     - 1,322
     - 43%
     - +64
     - +63
     - +639
     - +22
     - 0
     - 0
     - ``make pnr-rvr_tile_alloc_pool``
   * - ``rvr_tile_alloc_columns``
     - 10,164
     - 0
     - 1,077
     - 45%
     - +60
     - +48
     - +621
     - +26
     - 0
     - 0
     - ``make pnr-rvr_tile_alloc_columns``
   * - ``rvr_pool_column``
     - 27,675
     - 8
     - 5,280
     - 38%
     - +310
     - +51
     - +855
     - +21
     - 0
     - 0
     - ``make pnr-rvr_pool_column``
   * - ``rvr_outport_vcalloc``
     - 35,253
     - 0
     - 3,614
     - 45%
     - +32
     - +32
     - +839
     - +17
     - 0
     - 0
     - ``make pnr-rvr_outport_vcalloc``
   * - ``rvr_outport_vcstate``
     - 12,664
     - 0
     - 1,414
     - 44%
     - +145
     - +52
     - +656
     - +34
     - 0
     - 0
     - ``make pnr-rvr_outport_vcstate``
   * - ``rvr_outport_credit``
     - 4,639
     - 0
     - 492
     - 45%
     - +333
     - +36
     - +754
     - +19
     - 0
     - 0
     - ``make pnr-rvr_outport_credit``
   * - ``rvr_inport_credit``
     - 5,292
     - 0
     - 580
     - 43%
     - +291
     - +36
     - +1,078
     - +18
     - 0
     - 0
     - ``make pnr-rvr_inport_credit``
   * - ``rvr_inport_order_vc``
     - 4,298
     - 0
     - 462
     - 44%
     - +519
     - +43
     - +1,131
     - +21
     - 0
     - 0
     - ``make pnr-rvr_inport_order_vc``
   * - ``rvr_inport_list_c0``
     - 2,299
     - 0
     - 251
     - 47%
     - +707
     - +32
     - +927
     - +20
     - 0
     - 0
     - ``make pnr-rvr_inport_list_c0``
   * - ``rvr_inport_list_c123``
     - 2,198
     - 0
     - 246
     - 47%
     - +686
     - +57
     - +918
     - +22
     - 0
     - 0
     - ``make pnr-rvr_inport_list_c123``
   * - ``rvr_inport_fence``
     - 3,649
     - 0
     - 363
     - 47%
     - +937
     - +31
     - +1,431
     - +27
     - 0
     - 0
     - ``make pnr-rvr_inport_fence``

The layouts ran from their make targets in one build tree, three or four at a time with two to four threads each
(``PNR_THREADS``), on the eight cores and 24 GB of the machine, and a run
that the memory could not hold was stopped and went on from its last
finished stage later. Wall times were 7 to 15 minutes for the lists, the
fence, the ordering VC part, the credit parts, the port counters and the
broadcast unit, 21 to 60 minutes for the other parts, and 74 minutes for
the departure network's glue. The largest processes held 1.3 to 9.7 GB for
the parts and 17.3 GB for the departure network's glue, all in detailed
routing. The output port's allocator has the least setup margin at the slow
corner, +32 ps, after its repair margin was raised to 60 ps (+8 ps as an
ordinary part on an earlier run, -7 ps as a macro with the margin of 20 ps),
then the per-port registers (+28 ps) and the row allocator's parts (+60 and
+64 ps). The least hold margin is +11 ps at the fast corner, in the counter
bank.

These earlier runs are of this tree's RTL and were not made again as
macros. The reconfiguration controller and the ingress ran on commit
82f1578 and the route lookup on commit 2c3a0b8, and the input buffer under
the constraints of commit b7300f8, which differ from this tree's only in
broadcast loads that name none of its ports. The three input port parts were
laid out as ordinary parts, routed up to M7 with the platform's grid, so
they are not the macros that the input port's glue reads. The
reconfiguration controller is laid out whole, and its run had this tree's
RTL and constraints.

.. list-table:: Earlier layouts of this tree's RTL
   :header-rows: 1
   :widths: 16 7 6 7 6 7 7 7 7 5 7 18

   * - block
     - cells
     - macros
     - area, um\ :sup:`2`
     - util.
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - make target
   * - ``rvr_reconf``
     - 18,157
     - 0
     - 1,808
     - 43%
     - +77
     - +38
     - +602
     - +20
     - 0
     - 0
     - ``make pnr-rvr_reconf``
   * - ``rvr_inport_ingress``
     - 17,780
     - 0
     - 2,487
     - 42%
     - +238
     - +46
     - +714
     - +21
     - 0
     - 0
     - ``make pnr-rvr_inport_ingress``
   * - ``rvr_inport_buf``
     - 26,954
     - 48
     - 6,437
     - 43%
     - +184
     - +60
     - +633
     - +14
     - 0
     - 0
     - ``make pnr-rvr_inport_buf``
   * - ``rvr_route``
     - 36,920
     - 8
     - 9,546
     - 41%
     - +60
     - +60
     - +921
     - +17
     - 0
     - 0
     - ``make pnr-rvr_route``

The column pool and the row pool keep 6 um channels around their macros at
35% utilization (``PNR_FLOW_rvr_pool_column`` in ``syn/flow.mk``). The first
attempts of both pools, with the macros 2 um from the die edge and partly
under the earlier port rule, stopped in hold repair at the resizer's buffer
limit, in legalization of the hold buffers, in global routing with overflow
at the output pins or in detailed routing, and the input buffer's first
attempt was stopped by the kernel for memory. Those attempts are the history of the
settings, and the layouts above are the first of each part under them.

Gate level
----------

``make gates`` checks the synthesized netlist of the radix-4 router (128-flit
buffers) in two ways. ``make gates-synth`` synthesizes it with the same config
and SDC as the layouts, with the hierarchy kept, because a flat run held
4.4 GB and had not finished mapping after 30 minutes. The standard cells are
simulated from the functions in their Liberty views, which Yosys writes out
as Verilog modules (``read_liberty``), and the register-file and SRAM macros
from the project's own models in ``rtl/common/asap7``.
``dv/gates/rvr_router.v`` wraps the netlist in the ports and parameters of
``rvr_router``, so the top-level testbench, its link models and the bound
``rvr_router_chk`` run on it unchanged.

The SystemVerilog testbench needs Verilator, so the top-level test runs on
the netlist in Verilator, where every flop starts at a random value. The
start from X runs in Icarus on a small testbench of its own
(``dv/gates/rvr_gates_reset_tb.v``). Every flop and macro word starts at X,
``rst_n`` is low from time zero for 8 cycles with all links down and all
inputs idle, and the links come up 8 cycles after the release. The check
fails on any X or Z, in the last cycle of reset and in each of the 64 cycles
after it, on these outputs: ``rvr_link_en``, the flit and credit valids, the
flit head, tail and stomp bits, the AXI4-Lite ``awready``, ``wready``,
``bvalid``, ``arready`` and ``rvalid``, and the three interrupt lines.

``make gates`` first checks that every cell type of the netlist has a model
with a body (``dv/gates/cell_check.awk``), because Yosys drops a Liberty cell
whose function it cannot read, which for ASAP7 are the ten clock gates. The
Liberty flop models treat an X on a reset or set pin as inactive and load D,
so the Icarus build also fails on any flop whose reset or set pin is X at a
clock edge (``dv/gates/reset_pins.awk``). The unit checkers bind to RTL
modules that the netlist does not have, so on the netlist only the router
checker and the scoreboard run. Icarus gives X where an unknown select meets
equal data. An X output is therefore traced to the X flops of its cone, which
are set to 0 and then to 1. If the output does not change, the X came from the
models, and otherwise a flop without reset drives a control output.

The netlist does not fit in either simulator whole. Flat, Verilator held
13.6 GB after 20 minutes with no C++ written, a ``--hierarchical`` build was
killed at 9.3 GB in its first run (which still reads every unit), and Icarus
held 16.7 GB while still compiling. Both checks therefore split the netlist at
its units, the netlist modules that the top module instantiates
(``dv/gates/split_units.awk``), so a change of hierarchy needs no list to be
updated. There are 20 of them: four input ports, four output ports, four
tiles, the control plane, the reconfiguration controller, its counter, the
broadcast unit and the four ports of the departure network. On this tree's
netlist the top module keeps 181 cells of glue, among them the 18 flops of the
reset synchronizer (one first stage and a release flop for each of the 17
unit instances).

For ``make gates-top`` each unit is verilated alone into a library of its own
(``--lib-create``, the libraries that a hierarchical build makes for its
blocks), and the top-level build reads only their wrappers. The testbench, its
link models and ``rvr_router_chk`` are unchanged.

For ``make gates-reset`` we run the top module in Icarus with every unit on a
stub that replays the unit's recorded outputs, and each unit alone on the
inputs that the top level recorded. Every flop and macro word of a unit starts
at X in its own run. A cycle is recorded as two samples, one before the
testbench moves its inputs (0.5 ns after the edge) and one after. Round 0 runs
the top level with every unit output at X. Each later round runs the top level
on the unit outputs of the round before, and the rounds stop when the top level
records the same unit inputs twice (``dv/gates/reset_units.sh``). The traces
are then a consistent simulation of the whole netlist at cycle granularity, so
an input of a unit is known exactly where its driver, through the glue, is
known, and the checks of the whole-netlist testbench apply unchanged at the top
level. Rounds that do not settle within ``GATES_ROUNDS`` (12) fail. Each
distinct unit is built by a rule of its own, so ``make -j`` builds several at
once and a build that is up to date is kept. The unit runs of a round are
independent and go ``GATES_JOBS`` at a time (1 by default). An input port
takes the most memory in both, 3.2 GB to build and 1.3 GB to run, so we set
both from free memory. We ran this
scheme on a small netlist of three units with glue, against the same netlist
simulated whole, and both gave the same verdict with and without an unreset
flop on a checked output. The unit pins that stay X after reset are written to
``x_pins.txt``.

The netlist of this tree (commit 2c3a0b8, whose RTL is this tree's) came
from ``make gates-synth`` in 38 minutes with a largest process of 5.3 GB (GNU
time, beside layouts and other syntheses). It has 1.48 million cell
instances (1,482,065) of 511 types, every one with a model (``models.ok``).

``make gates-reset`` passes on it: the unit traces settled after 6 rounds,
every control output was known in the last cycle of reset and in each of the
64 cycles after it, and no flop had an X reset or set pin at a clock edge in
any run. The cycles with an unknown control output at the top level went from
65 in round 0 to 53 in round 4 and none in round 5. The unit pins that stay X
(182 ports in ``x_pins.txt``, as on earlier netlists) are data, address and
select buses and the fields of flits and table requests, such as the table
write port of the control plane and the row bus flits of the input ports.
They were not each checked against their valids. The run took 46 minutes
with ``GATES_JOBS`` at 1 and a largest process of 3.3 GB, and a round 160 to
179 seconds.

``make gates-top`` passes on the same netlist: the basic test sent 96
packets in and 96 out in 5,015 cycles, with a zero-load latency of 12 cycles
and every counter matching the scoreboard. Its unit libraries took 95
minutes one after another with the largest process at 5.5 GB, the
top-level build 207 seconds at 2.6 GB and the run 32 seconds, beside
syntheses, a layout and the radix-64 testbench build. A first start of it
was stopped by the kernel for memory in an early unit library, while a
``make -j4 synth`` ran the route counts' synthesis twice at once, and it was
started again.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - check
     - result
     - make target
   * - cell models of the radix-4 netlist
     - every one of 511 cell types has a model with a body
     - ``make gates`` (``models.ok``)
   * - basic traffic with the scoreboard, radix-4 netlist, Verilator, unit libraries
     - PASS, 96 of 96 packets in 5,015 cycles
     - ``make gates-top``
   * - reset from X, radix-4 netlist, Icarus, unit by unit
     - PASS, settled after 6 rounds, every control output known
     - ``make gates-reset``
