Synthesis and timing
====================

The router is synthesized for ASAP7 at 450 MHz (2,222 ps) with the OpenROAD
flow. The whole radix-64 router is too large for one synthesis run, so
``make synth`` takes each unit alone at the product sizes (radix 64, 512-flit
buffers) from ``syn/config.mk`` and ``syn/constraint.sdc``, and
``make synth-<unit>`` runs one of them. ``syn/report.sh`` then prints the
cells, the macros and the worst slack of every run. It fails when a report, a
section of it or a slack value is missing.

Constraints
-----------

There is one clock, ``core_clock`` on ``clk``. Every other input and output
has a maximum delay of a quarter of the period (556 ps) and a minimum delay of
2% (44 ps), which stand for the neighbouring unit's own logic and wiring. The
top-level ``rst_n`` is the only false path, because it reaches only
``rvr_reset_sync``, which asserts asynchronously and releases on the clock.
There is no multicycle path.

Resets are not buffered before placement, so the timing after synthesis
(``syn/timing.tcl``) checks data pins only and leaves recovery and removal to
``make pnr``. Setup is read at the slow corner (``WC``) and hold at the fast
corner (``BC``). The macro libraries have one corner, which both corners use.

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

Results at radix 64
-------------------

Slack is in picoseconds after synthesis, with ideal clocks and the wire
parasitics of the platform's RC settings. A unit without figures did not
finish here.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 16 16 28

   * - unit
     - cells
     - macros
     - setup slack, WC
     - hold slack, BC
     - make target
   * - ``rvr_ctrl``
     - 72,054
     - 0
     - +772
     - +34
     - ``make synth-rvr_ctrl``
   * - ``rvr_tile`` (row 7, column 7)
     - not finished
     -
     -
     -
     - ``make synth-rvr_tile``
   * - ``rvr_outport`` (port 63)
     - 173,451, timing not finished
     -
     -
     -
     - ``make synth-rvr_outport``
   * - ``rvr_inport`` (port 63, with ``rvr_route``)
     - not finished
     -
     -
     -
     - ``make synth-rvr_inport``
   * - ``rvr_route`` alone (port 63)
     - 20,994
     - 8
     - +905
     - +34
     - flow run with ``DESIGN_NAME=rvr_route``, parameters ``RADIX 64 PORT_ID 63``
   * - ``rvr_tile_alloc`` alone (``TILE_DIM 8``)
     - 56,097
     - 0
     - −607
     - +37
     - flow run with ``DESIGN_NAME=rvr_tile_alloc``, parameters ``TILE_DIM 8 TILE_BITS 3``
   * - ``rvr_depart``
     - not finished
     -
     -
     -
     - ``make synth-rvr_depart``

The worst setup path of the control plane runs from the AXI write-address
skid buffer to a per-port reserved-VC register. The route lookup was also run
alone, because it was a suspect for the input port. With the quarter-period
input delay on its ports its worst path runs from the header input to the
address of a group-table macro, and the second-cycle selection stage is not
among the failing paths.

Failing paths
-------------

The tile allocator fails. Run alone, its worst path starts at a queue head's
target row (``til_head_orow``) and ends at a pool pop (``til_pop_valid``),
through about 48 cells and 1,717 ps of logic: the lane and credit check of the
head, the pool's queue arbiter, the pick's row, the column arbiter and the OR
of the grants that gives the pop. Its slack is −607 ps with a quarter period
at each end. Inside the tile the head can come straight from the row bus
through the empty-pool bypass, and the pop goes on into the pool's list update
and register-file read address, so the tile's own path is longer still. The
tile run had not finished, so that figure is not known.

The allocator was not changed in this release. The cut we intend keeps the
zero-load latency. The pool's queue pick is registered, and the register-file
read of the picked head is issued in the same cycle, while the column
arbitration, the recheck of lane and credit against the updated state and the
pop move to the next cycle. A pool whose pick is still waiting for its column
picks the following flit of the same queue, and that pick is dropped if the
waiting one loses.
The departure network was restructured before its first run. It used to index
its counter array by each notice inside one procedural loop, which chains a
read-modify-write of the whole array per output, and the synthesis front end
did not get past it. It now decodes each notice to one bit per input and VC
and adds the bits of each counter in a block of its own, with the same two
cycles of latency. The radix-16 departure test passed on seeds 1 and 2 and
``make elab-r64-rvr_depart`` passed on this version. The radix-64 departure
test had not finished compiling, so it has not run on it.
