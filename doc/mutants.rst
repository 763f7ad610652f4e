Mutants
=======

A mutant is a deliberate test bug: one line of RTL changed by one fault
operator. We apply it to a copy of the RTL, never to the RTL itself, and run the
test that should catch it. A mutant that the test does not catch shows a gap in
that test, unless a proof shows that the change cannot be seen. The table
``dv/mutants/mutants.tsv`` holds every mutant. It was committed before any of
its rows was run, and it is changed only by hand.

Drawing rows
------------

``dv/mutants/draw.sh UNIT RTL_SUBDIR COUNT SEED [TEST]`` adds ``COUNT`` rows
for one unit. It lists the unit's RTL lines, leaving out comments, blank lines,
declarations, loop headers, structure (``begin``, ``end``, ``else``), conditions
on parameters only and the bare reset condition. ``shuf`` puts the list in an
order fixed by the seed, and the script walks it, taking a line only when a
fault operator changes it. Half of the rows are control lines and half are
data lines. A control line is an ``if`` or ``case`` condition, or an
assignment to a signal whose name contains state, valid, ready, credit, crd,
grant, gnt, req, full, empty, busy, stall or fence. Every other line is data.
Lines already in the table are skipped, so a later draw only adds rows. For
example, the command below adds six rows for the input port, three of them in
control logic, to be caught by ``make test-inport``.

::

   dv/mutants/draw.sh inport rtl/inport 6 1 test-inport

The first operator in this list that changes the line is applied, once, at its
first place on the line. Part-selects and replication counts are never
changed, and on an assignment only the right-hand side is.

.. list-table::
   :header-rows: 1

   * - operator
     - change
   * - eq-to-ne, ne-to-eq
     - ``==`` and ``!=`` swapped
   * - and-to-or, or-to-and
     - ``&&`` and ``||`` swapped
   * - lt-to-le, gt-to-ge, le-to-lt, ge-to-gt
     - comparison bound moved by one
   * - plus-one-to-minus, minus-one-to-plus
     - ``+ 1`` and ``- 1`` swapped
   * - zero-to-one, one-to-zero
     - ``1'b0`` and ``1'b1`` swapped
   * - bitand-to-bitor, bitor-to-bitand
     - ``&`` and ``|`` swapped
   * - drop-not, drop-lognot
     - a ``~`` or a ``!`` removed
   * - invert-condition
     - ``if (c)`` becomes ``if (!(c))``

The table has one row per mutant.

.. list-table::
   :header-rows: 1

   * - column
     - content
   * - ``id``
     - ``M`` and a number, never reused
   * - ``unit``, ``file``, ``line``
     - where the fault is, with the line number of the draw
   * - ``old``, ``new``
     - the line without its comment, before and after
   * - ``class``
     - ``control`` or ``data``
   * - ``test``
     - the make target that must catch it
   * - ``status``
     - ``drawn`` until the row has run, ``ci`` once it runs in CI and is
       killed, ``equivalent, proved by`` and its proof script, ``waived:`` with
       its reason, or ``removed:`` with the reason and the row that carries
       its fault now

A row leaves the table only when its line is gone or it no longer builds, and
then it stays in the file, marked ``removed``. When the logic of a removed row
is still in the design, its fault comes back as a new row on the line that now
does the same job (see Rows brought back).

Running rows
------------

For each row, ``dv/mutants/run.sh`` copies ``rtl/`` to
``build/mutants/<id>/rtl``, changes the line there and runs the row's test with
``RTL_DIR`` and ``BUILD`` pointing at the copy. When the old text has moved, the
copy nearest to the recorded line is changed. A row marked equivalent runs its
proof instead (see Proving a survivor equivalent). The build, the test and the
proof each run under ``/usr/bin/time``, and the result line gives their
processor time (user plus system). The outcome of a row is one of these.

.. list-table::
   :header-rows: 1

   * - result
     - meaning
   * - killed
     - the test failed, including by its own cycle watchdog
   * - proved equivalent
     - the row's proof ended with every pair or assertion proved
   * - survived
     - the test passed
   * - proof failed
     - the proof found a trace from reset in which the two copies differ,
       counted as a survivor
   * - proof undecided, timeout
     - the proof ended without a verdict, or the test or proof ran past its
       wall-clock limit (``MUTANT_TIMEOUT``, 900 s, and
       ``MUTANT_PROOF_TIMEOUT``, 1,800 s), which is not a kill
   * - line gone, does not build
     - the old text is no longer in the file, or the test's build target
       failed
   * - no build target, tool missing, proof error
     - the test has no ``-build`` target (so a build error could not be told
       from a kill), a tool of the proof is not installed, or the proof
       stopped without a verdict

The runner never edits the table. A row whose line is gone or that does not
build fails like any other row that is neither killed nor proved, and the
table is then changed by hand.

``make mutant-M002`` runs one row, whatever its status, and fails unless the
row is killed or proved. ``make mutants`` runs every row that is drawn, in CI
or proved equivalent, ``MUTANT_JOBS`` at a time, and prints the summary.

In CI, ``make mutants-ci`` runs the whole table. The test of every row marked
``ci`` and the proof of every row marked equivalent run as make jobs of their
own, in a make that takes its job slots from ``make ci``, and then
``run.sh --summary`` reads the table and the results. It prints one line per
row, waived rows with their reason and removed rows with their note, and a
count line, and writes the same lines to ``build/mutants/results.tsv``. The
target fails on any survivor, failed or undecided proof, row without a
result, row still drawn, or more than two waived rows. A row that fails does
not stop the other rows, so that the summary always covers every row. These
are lines of a run on an earlier tree (commit 03871b2), in which M043 was
still killed by a test and the table had 40 killed and 7 proved rows.

::

   M001  waived             the start flag matters only for an empty list, and an append ...
   M002  killed             mt-inport-smoke.1 failed, line 576, build 132.1 s, run 0.2 s (156 s)
   M003  removed            line gone, its fault is carried by M050
   ...
   M039  proved equivalent  M039.ys, 7.3 s processor time, peak 107 MB (10 s)
   ...
   M053  killed             mt-switch-r4.1 failed, line 180, build 18.4 s, run 0.1 s (25 s)
   mutants: 40 killed, 7 proved equivalent, 1 waived, 5 removed, 0 survived, 0 undecided, 0 not run, 53 rows

The line is where the old text was found, the build, run and proof times are
processor time, and the wall-clock seconds of the row follow in parentheses.
That run (``make -j2 mutants-ci`` on a shared machine at a load of about 21 on
eight cores) took 27.7 minutes and 2,650 s of processor time. Its ccache store
already held the input port, switch, route lookup and reconfiguration
controller builds of earlier single rows, so a run from an empty store costs more.

A mutant copy is built without coverage and with all of its C++ at ``-O0``
(``COVERAGE=0 MUTANT_COPY=1``), because it runs one short test and its build
costs more than its run. Such a build shares no object with the instrumented
builds of ``make test``. The first CI row of each unit therefore compiles the
whole model, and the other rows of that unit start after it. The C++ compile
goes through ccache, so their copies recompile only the model files that the
changed line reaches.

A row names the shortest run that kills it. The unit tests that build several
configurations have one target per configuration (``test-outport-r4``,
``test-ctrl-r4`` and so on), and ``dv/mutants/mutants.mk`` adds targets for a
single run of a unit testbench, each with its ``-build`` target that builds
only the binary it runs.

.. list-table::
   :header-rows: 1

   * - target
     - run
   * - ``mt-inport-NAME.SEED``
     - ``tb_inport`` with ``+TEST=NAME`` on seed ``SEED``
   * - ``mt-outport4-NAME.SEED``
     - ``tb_outport`` at RADIX 4 with ``+test=NAME`` on seed ``SEED``
   * - ``mt-switch-parts.SEED``, ``mt-switch-r4.SEED``
     - ``tb_parts``, or the RADIX 4 ``tb_switch``, on seed ``SEED``
   * - ``mt-route16``, ``mt-adapt16``
     - ``tb_route`` or ``tb_adapt`` at RADIX 16 on the seed of ``test-route-r16``
   * - ``mt-top4-NAME``
     - the top-level test ``NAME`` on the RADIX 4 testbench, seed 1

A survivor gets a new test, or is proved equivalent to the original RTL, or is
marked ``waived:`` with the reason. At most two rows are waived.

Proving a survivor equivalent
-----------------------------

We prove equivalence in one of two ways, both with Yosys, and the row's status
names the script.

A structural proof (``dv/mutants/equiv/ID.ys``) is run by
``dv/mutants/equiv/prove.sh ID``. It applies the row to a copy of ``rtl/``,
renames the modules named on the ``# files:`` line to ``gold_`` and
``mutant_`` in the two copies, and runs the script on them. The script pairs
every signal of the gold module with the same signal of the mutant
(``equiv_make``), proves the pairs by SAT over two cycles (``equiv_simple``,
and ``equiv_induct`` where it applies), and fails unless every pair is proved.
A mutant that changes a reset value leaves the changed register unpaired
(``rename -hide``), so the proof shows that nothing else can differ. Two
scripts read a submodule that the fault does not touch as a black box
(``--blackboxed-module``): M039 the counter RAM, and M014 the pool storage and
the row allocator. Yosys then merges the two copies' instances into one once
their inputs are paired, so the proof holds for any contents and any
allocator decision, and it no longer grows with the storage. ``equiv_induct``
has no model of a black box, so these two scripts prove every pair with
``equiv_simple`` alone. We checked both scripts against a changed copy that
does differ (the read data's reset value of the counter bank, and a launch
register loaded with ``| rst_n`` in the tile), and each failed as it should.

A reset miter (``dv/mutants/equiv/ID.sby``) is run by
``dv/mutants/equiv/miter.sh ID``. It prepares the two renamed copies in the
same way, and ``miter.py`` writes a miter of the module named on the ``# top:``
line, built at the ``# params:`` values. Both copies share every input. The
miter holds ``rst_n`` low in the first cycle and asserts that every output of
the two copies is equal in each later cycle in which ``rst_n`` is high. sby
then runs ``ID.sby`` on it, and the script fails unless sby ends with a pass.
A flop or RAM without a reset would start from its own unconstrained value in
each copy, and the data outputs would differ for that reason alone. The
scripts therefore start such storage at zero in both copies, so a pass holds
only from that start, and the row's note says so.

Many reset-value mutants change a field that the module drives while its
valid is low, which its consumer ignores. A line ``# qualify: VALID NAME ...``
in ``ID.sby`` makes the miter compare each named output only in cycles in
which ``VALID`` is set, while ``VALID`` itself is compared in every cycle.
``VALID`` may hold wildcards, and then any matching output that is set will do.
Such a proof holds at the module boundary, so the note also names the consumer
lines that read those fields only under ``VALID``.

Comparing outputs alone is rarely inductive, because two copies whose hidden
state differs can keep their outputs equal for any number of cycles. A line
``# expose: state`` therefore flattens each copy at the chosen parameters,
maps its RAMs to flops and makes every flop an output (Yosys ``expose
-dff``), so the miter compares the whole state, in reset as well. The state
that the mutant may legally change is then qualified like an output. ``#
qualify-each: N VALID PART`` does this slice by slice, with ``{i}`` standing
for 0 to N-1 in both, for example ``# qualify-each: 12
u_vcalloc.out_vc_busy_q[{i}] u_vcalloc.out_vc_ql_q[{i}*4+:4]`` compares the
queue field of each VC only while that VC is busy. ``# expose-wire: NAME``
also makes an internal wire an output, so that it can qualify another. With
the whole state compared, the qualified property is inductive when the
exemption is right, and ``smtbmc`` proves it by k-induction at a small depth,
which the ``depth`` line of the configuration states. A counterexample to the
induction step is a state in which the exemption does not hold, and the
exemption must then be narrowed, never the RTL changed.

Each proof is a make job of ``make mutants-ci``. In a ``make -j2 mutants-ci``
run of commit 03871b2, on a shared machine at a load of about 23 on eight
cores, the first seven took the processor time below, none more than two
minutes. M043 was proved later by ``dv/mutants/equiv/miter.sh M043`` alone,
at a load of about 17, in 2.0 minutes of wall-clock time. M020's figures are
from ``make mutant-M020`` alone, after its line moved to the VC state.

.. list-table:: Equivalence proofs
   :header-rows: 1
   :widths: 8 22 40 15 15

   * - row
     - script
     - size and method
     - processor time (s)
     - peak (MB)
   * - M014
     - ``M014.ys``
     - switch tile at radix 4, structural, row allocator and pool storage as black boxes
     - 43.6
     - 201
   * - M019
     - ``M019.ys``
     - output transmitter at radix 16, structural with induction
     - 11.0
     - 79
   * - M020
     - ``M020.sby``
     - output VC state at radix 4, k-induction at depth 1 (bitwuzla)
     - 9.2
     - 64
   * - M021
     - ``M021.sby``
     - output transmitter at radix 64, k-induction at depth 2 (yices)
     - 31.8
     - 61
   * - M027
     - ``M027.ys``
     - port registers at radix 4, structural with induction
     - 13.7
     - 90
   * - M034
     - ``M034.sby``
     - reconfiguration controller at radix 4, abc pdr
     - 96.0
     - 382
   * - M043
     - ``M043.sby``
     - reconfiguration controller at radix 4, abc pdr
     - 74.6
     - 368
   * - M039
     - ``M039.ys``
     - counter bank at its shipped size, structural, RAM as a black box
     - 7.3
     - 107
   * - the first seven
     -
     -
     - 254
     -

The argument of each proof is below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - row
     - why the change cannot be seen
   * - M014
     - ``launch_valid_s7`` is loaded from ``launch_valid`` at every edge, so
       the mutant differs only in the first cycle after reset. In that cycle
       every row pool's ``out_valid`` register is still at its reset value of
       zero, and ``til_col_valid_s8`` takes ``launch_valid_s7 &&
       pool_out_valid``, so no column flit is valid in either copy. This
       mutant was waived until the structural proof of ``M014.ys`` replaced
       the tile miter, which never ran.
   * - M019
     - The default of ``sel_head`` is never used because ``pick_row_s10``
       always matches one of the ``TILE_DIM`` rows.
   * - M020
     - ``out_vc_ql_q`` of each VC is compared only while that VC is busy in
       its registers, and the merged field ``out_vc_ql`` that the VC state
       offers only while the VC is ready. The miter assumes that the column
       arbiter grants only VCs that are ready, which ``rvr_outport_xmit``
       guarantees because its arbiter's requests are ``out_vc_ready``, and
       xmit reads the field only of the VC it grants. Inside the VC state
       the field of a free VC that is not pending reaches the owner of that
       VC, whose ready and ending terms carry the busy bit, and
       ``out_vc_last``, which acts only through the column pick. A pending VC
       takes its fields from the winner register. The merged field and its
       qualification were added with the winner register. The line moved
       with the VC ownership registers into ``rvr_outport_vcstate.v``, whose
       proof takes the allocator's winner register and map copies as free
       inputs, and it was run again there (``make mutant-M020``, proved at
       depth 1).
   * - M021
     - ``pick_row_s10`` is compared only while ``pick_valid_s10`` is set,
       because both are loaded by the same first pick after reset. The
       departure fields are compared only while ``out_dep_valid_q`` is set
       (their one consumer, ``rvr_depart``, matches them only in ``port_hit``,
       which includes that valid), and ``out_hdr_epoch_q`` only while
       ``out_hdr_pick_q`` is set (``rvr_reconf_count`` reads it only ANDed
       with that pick). The epoch line was added to the miter on this tree,
       because the output was added after the proof was written and the
       induction step failed on it. Flit data without a reset starts at zero.
   * - M027
     - The default branch of ``wr_image`` serves ``PORT_VC_MAP1`` and the
       offsets with no register, and only its low ``MAP1_BITS`` are ever
       stored. The script leaves ``wr_image`` and ``wr_merged`` unpaired,
       because they do differ above those bits, and proves every other signal.
   * - M034
     - ``rcf_todo_q`` is loaded from ``rcf_ports_q`` before the walk reads it,
       so its reset value is never used.
   * - M043
     - ``peer_miss_q`` is read only as ``peer_miss_shown & ~peer_miss_q``, and
       ``peer_miss_shown`` needs ``peer_link_q``, which is 0 in the first
       cycle after reset, so the interrupt does not see the reset value, and
       ``peer_miss_q`` is loaded from ``peer_miss_shown`` at the first edge.
       Before the advertisement grace a miss could be shown in that cycle,
       and ``test_peer_at_reset`` killed the row. The test now expects no
       interrupt until the grace after the first credit message.
   * - M039
     - ``cnt_addr_s3`` is loaded from ``cnt_addr_s2`` at every edge and read
       only by ``fwd_s3`` together with ``cnt_valid_s3``, which is zero in the
       first cycle after reset. The earlier miter of this row ran only at a
       reduced bank (two ports of three slots), because the shipped bank of
       128 counter words had not ended its induction step after 20 minutes.
       The structural proof with the RAM as a black box runs at the shipped
       bank (``BANK_PORTS`` 4, ``SLOTS`` 19, ``PRE_BITS`` 9, the same at every
       radix) and replaces it.

Waived row
----------

One row is waived, of the two allowed.

M001 changes the reset value of ``rd_started_q`` in the input lists. The flag
of a list is read only while the list holds a packet (``lst_valid``), except by
the wake-up logic, which can then change ``rd_ok_q``, ``rd_fill_q``,
``rd_slot_q`` and the sideband copy of that empty list. An append to an empty
list sets the first four and reloads the copy from the head lookup, so both
copies agree again before the list is read. The difference can last for any
number of cycles, so a structural proof over two cycles cannot show it.
``dv/mutants/equiv/M001.sby`` states the argument as a k-induction miter of
``rvr_inport_lists`` at radix 4 with the whole state compared, but it is no
proof. Run on this tree (``dv/mutants/equiv/miter.sh M001``, 369 s of
processor time), its base case fails in the cycle after reset on the sideband
copy ``rd_nextv_q`` of the three lists of VC 11. The miter leaves the inputs
free while reset is held, and the trace has a link event of VC 11 for slot 0
in the reset cycle, which wakes those lists in the mutant, where they are
empty with the start flag set. The miter compares the sideband copies in
every cycle, so the same wake-up after reset would fail it too. Before the
lists became modules of their own, the run failed first on ``pkt_next_q``,
after an append to list 36 of 36 lists (``trk_ap_list`` out of range) in the
reset cycle. The input port sends no ingress event and no append in reset
and never names a list out of range, and the miter assumes none of these.
Even a passing miter of this size would take far more processor time than CI
can give one row. ``make mutant-M001`` against the whole ``test-inport``
survives on this tree.

Rows brought back
-----------------

Five rows were removed because their line was gone: M003, M009, M013 and M016,
which were killed and in CI when their RTL was rewritten, and M033, which had
been proved equivalent. The logic of each is still in the design, so each fault
came back as a new row with the same operator on the line that now does the
same job. The old rows stay in the table as removed, each naming its new row.
Every new row was run with ``make mutant-ID`` and is in CI.

.. list-table::
   :header-rows: 1
   :widths: 8 8 28 34 22

   * - new row
     - old row
     - line now
     - job of the line and fault
     - test and result
   * - M049
     - M033
     - ``rvr_reconf.v:222``
     - default of ``peer_fail`` for a port, zero-to-one. The peer check now
       covers every VC of the new map and sets the flag only on a miss, so
       the default is the answer for a map that passes, and the mutant
       refuses with ``RCF_CODE_PEER`` every remap that passes the level and
       fence checks. The old proof no longer applies
     - ``test-reconf``, killed (remaps refused, then the cycle watchdog)
   * - M050
     - M003
     - ``rvr_inport_list.v:418``
     - clear of the discard flag of a list when its next packet becomes the
       head, zero-to-one. The clear moved from the descriptor load into the
       head advance with the second-packet registers, and then into each
       list's own advance enable (line 552 until the advance was split per
       list, where the row was first run and killed)
     - ``mt-inport-fill.1``, killed (a packet lost and one drop counted
       for none). It survives ``mt-inport-smoke.1``
   * - M051
     - M009
     - ``rvr_route_tables.v:137``
     - enable of a group table RAM, first ``||`` to ``&&``, so the tables are
       not cleared after reset. The enable is now per RAM half and includes
       the Valiant prefetch read
     - ``mt-route16``, killed (read-backs of entries that were never cleared
       differ from the model)
   * - M052
     - M013
     - ``rvr_tile_alloc_columns.v:156``
     - credit pool of the granted pick at a column, ``&`` to ``|``. The pool
       now comes from the registered pick's second check (``pick_cpool``)
     - ``mt-switch-r4.1``, killed (``a_shared_not_negative``)
   * - M053
     - M016
     - ``rvr_tile_alloc_pool.v:285``
     - default of the popped queue index, zero-to-one. The index is now
       worked out with the pick and registered (``pick_queue_q``), which
       ``til_pop_queue`` sends
     - ``mt-switch-r4.1``, killed (``a_pop_has_head``)

No row has been redrawn and no fault rewritten. Each new row's ``new`` text is
what ``mutate.py`` draws on that line. Its ``old`` text is the line as it is
now, which differs from the old row in the signal names and, for M049, only in
its spacing. The proof scripts changed where the RTL or the method did: M014
and M039 have the structural proofs above instead of their miters (the M014
miter never ran, and the M039 miter ran only at a reduced size), M021 gained
the qualification of ``out_hdr_epoch_q``, and the scripts of M033 and of the
two replaced miters were removed.

Rows moved to the list module
-----------------------------

The state of each input list moved from ``rvr_inport_lists`` into
``rvr_inport_list``, which is instanced once per list, and five rows moved
with it: M001, M002, M004, M008 and M050. Each keeps its id, operator,
class, test and status. Its file and line are those of the same statement in
``rvr_inport_list.v``, and its old and new text lose the list index, so that
``rd_started_q[trk_ap_list] <= 1'b0;`` becomes ``rd_started_q <= 1'b0;``
under the list's own append enable. The fault is therefore the one the
indexed write put on the appended list. M001 and M002 now have the same old
and new text on different lines, and the runner's nearest-line rule keeps
them apart. M007 stays in ``rvr_inport_lists.v``. Each of the six rows was
run again with ``make mutant-ID`` and had its earlier outcome.

.. list-table::
   :header-rows: 1

   * - row
     - place
     - run
     - result
   * - M001
     - ``rvr_inport_list.v:381``
     - ``test-inport``
     - survived (waived)
   * - M002
     - ``rvr_inport_list.v:442``
     - ``mt-inport-smoke.1``
     - killed
   * - M004
     - ``rvr_inport_list.v:436``
     - ``mt-inport-smoke.1``
     - killed
   * - M007
     - ``rvr_inport_lists.v:917``
     - ``mt-inport-smoke.1``
     - killed
   * - M008
     - ``rvr_inport_list.v:391``
     - ``mt-inport-random.1``
     - killed
   * - M050
     - ``rvr_inport_list.v:418``
     - ``mt-inport-fill.1``
     - killed

Rows moved to the allocator's modules
-------------------------------------

The row allocator was split into a pool module per row pool
(``rvr_tile_alloc_pool``) and one column module (``rvr_tile_alloc_columns``),
and its seven rows in CI moved with the statements they change. Each keeps
its id, old and new text, operator, class, test and status, and only its file
and line changed. M013 and M016 stay removed. Each row was run again with
``make mutant-ID``.

.. list-table::
   :header-rows: 1

   * - row
     - place
     - run
     - result
   * - M015
     - ``rvr_tile_alloc_pool.v:288``
     - ``mt-switch-r4.1``
     - killed (``a_head_bound``)
   * - M017
     - ``rvr_tile_alloc_columns.v:257``
     - ``mt-switch-r4.1``
     - killed (cycle watchdog, no flit delivered)
   * - M018
     - ``rvr_tile_alloc_columns.v:217``
     - ``mt-switch-r4.1``
     - killed (``column_stream`` and ``column_fill`` errors)
   * - M047
     - ``rvr_tile_alloc_columns.v:238``
     - ``mt-switch-r4.1``
     - killed (``a_turn_holder_waits``)
   * - M048
     - ``rvr_tile_alloc_columns.v:223``
     - ``mt-switch-r4.1``
     - killed (``a_own_stretch_ready``)
   * - M052
     - ``rvr_tile_alloc_columns.v:156``
     - ``mt-switch-r4.1``
     - killed (``a_shared_not_negative``)
   * - M053
     - ``rvr_tile_alloc_pool.v:285``
     - ``mt-switch-r4.1``
     - killed (``a_pop_has_head``)

Remap fence split
-----------------

The remap fence later moved from ``rvr_inport_lists`` into
``rvr_inport_fence``, one instance per class 0 list. No row sits on its
lines, so no row moved with it, and M007 keeps its drawn line. The files
line of ``dv/mutants/equiv/M001.sby`` names the new file, because that miter
reads the list manager. Run on the split RTL (``dv/mutants/equiv/miter.sh
M001``, 462 s of processor time), it failed its base case as before, on
``rd_nextv_q`` of the three lists of VC 11. ``make mutant-M007``, which runs M002 first, killed
both again on the split RTL.

Class 0 step lines
------------------

The ordering unit steps a class 0 segment on a bank change, a bank state
change and an ``OWN_ID`` change as well (``doc/architecture.rst``, Class 0
ordering inside the router). No row sat on ``rvr_inport_order.v`` or
``rvr_inport_order_vc.v`` before that change, and it moved no line of a row.
M006, the one row on ``rvr_inport.v``, now names line 423, where its text
already was on the tree before the change.

``draw.sh`` walks a whole directory and shuffles every candidate line in it,
so a draw cannot be held to the new lines. M054 to M057 were therefore placed
on them by hand, like M049 to M053, and each new text is the first operator of
the list at its first place on the line. M054 and M055 are on lines that a
draw can take, and their new text is what ``mutate.py`` gives. M056 and M057
are the last lines of the ``seg_new`` and ``trk_new`` declarations, which a
draw never takes because it leaves declarations out. The four rows were
committed before they ran, and each runs the input port case
``c0_bank_step`` alone (``mt-inport-c0_bank_step.1``). Each was run with
``make mutant-ID``, one at a time, in 70 to 92 s of wall-clock time with a
peak of 2.9 GB.

.. list-table::
   :header-rows: 1
   :widths: 8 24 38 30

   * - row
     - place
     - fault
     - result
   * - M054
     - ``rvr_inport_order.v:89``
     - change test of the bank states and ``OWN_ID``, ``!=`` to ``==``, so
       the change flag is set in every cycle without a change and every
       decision steps
     - killed, build 85.1 s, run 0.2 s (``a_c0_same`` of
       ``rvr_inport_segment_chk``)
   * - M055
     - ``rvr_inport_order_vc.v:139``
     - guard condition, ``||`` to ``&&``, so a change that meets no result
       of the VC sets no guard
     - killed, build 86.3 s, run 0.3 s (``a_c0_step``)
   * - M056
     - ``rvr_inport_order_vc.v:90``
     - ``seg_new``, ``||`` to ``&&``, so the guard or a change alone no
       longer steps the VC's segment, while the tag still steps
     - killed, build 102.1 s, run 0.3 s (``a_c0_same``)
   * - M057
     - ``rvr_inport_order.v:151``
     - ``trk_new``, ``||`` to ``&&``, so the guard or a change alone no
       longer steps the tag, while the segment still steps
     - killed, build 103.7 s, run 0.3 s (``a_c0_same``)

The checker stops the run at its first assertion. With the assertions let
through (``+verilator+error+limit+1000``), the testbench's own checks fail on
each of the four as well. M054 and M056 hold headers beside packets of their
own route state, M055 lets a header in beside another state when bank 1 opens
a cycle before the header's first route cycle, and M057 does both.

The lines above are those of this tree, where the bank check moved them
(their old text is unchanged, and the build, run and result are those of the
runs on the step rules). Two faults that the step rules invited could not be
written as a row then: the bank compare was the second compare on the first
line of ``seg_new`` and of ``trk_new``, behind the version compare. With the
bank check it has a line of its own, which M066 and M069 below change. The two-cycle delay of the change flag
(``cfg_changed_s3 <= cfg_changed_s2;``) has no operator at all. We ran them
as probes on copies of ``rtl/`` instead, outside the table: each bank
compare replaced by ``1'b0`` on its own, and the delay cut to one cycle (the
flag taken straight from the compare) or made three (one more register).
``c0_bank_step`` failed on all four, on the checker and on the testbench's
own checks. A delay of one cycle shows only in the phase whose change comes a
cycle after the header's first route cycle.

Bank check lines
----------------

The bank check (``doc/architecture.rst``, Class 0 ordering inside the router,
Bank check) added lines to the route lookup and changed the ordering unit's
step rule. M058 to M072 were placed on those lines by hand, for the reason
given under Class 0 step lines, each with the first operator of the list
that changes its line, except where the note says otherwise. Each row was
committed before it ran. The route rows run the RADIX 16 route testbench
(``mt-route16``), whose checker models both banks from the table writes, and
the ordering rows the input port case ``c0_bank_free``.

.. list-table::
   :header-rows: 1
   :widths: 8 24 38 30

   * - row
     - place
     - fault
     - result
   * - M058
     - ``rvr_route_tables.v:182``
     - the check's group entry taken from the lookup's own bank
     - killed (``a_same_bit``)
   * - M059
     - ``rvr_route_tables.v:244``
     - the check's router entry taken from the lookup's own bank
     - killed (``a_same_bit``)
   * - M060
     - ``rvr_route.v:520`` on the first form of the check
     - the neither-found compare of the first form, ``&&`` to ``||``
     - removed: the line went with the revision that makes drops bank-free, and M070 carries the fault
   * - M061
     - ``rvr_route.v:141``
     - the check made at terminal inputs only (the terminal test inverted, by hand)
     - killed (``a_ram_one_access``; ``a_same_bit`` as well with the errors let through)
   * - M062
     - ``rvr_route.v:262``
     - the Valiant prefetch's busy term, ``||`` to ``&&`` (by hand, on the second operator), so a check of the active bank does not move the prefetch
     - killed (``a_ram_one_access``)
   * - M063
     - ``rvr_route.v:140``
     - the open test of the other bank inverted, so the check reads an open bank and skips a closed one
     - killed (``a_ram_one_access``)
   * - M064
     - ``rvr_inport_order_vc.v:135``
     - the binding's update, ``||`` to ``&&``, so a bank-bound decision binds only at a step
     - killed (``c0_bank_free``)
   * - M065
     - ``rvr_inport_order_vc.v:136``
     - the bound bit set from a bank-free decision instead of a bank-bound one
     - killed (``c0_bank_free``)
   * - M066
     - ``rvr_inport_order_vc.v:88``
     - the bank compare of the step, ``!=`` to ``==``
     - killed (``c0_bank_free``)
   * - M067
     - ``rvr_inport_order_vc.v:88``
     - the bank-free test of the step inverted
     - killed (``c0_bank_free``)
   * - M068
     - ``rvr_inport_order.v:149``
     - the bank-free test of the tag in hand inverted
     - killed (``c0_bank_free``)
   * - M069
     - ``rvr_inport_order.v:149``
     - the bank compare of the tag in hand, ``!=`` to ``==``
     - killed (``c0_bank_free``)
   * - M070
     - ``rvr_route.v:582``
     - the drop term of the same bit, ``||`` to ``&&``, so a drop is bank-free only when checked and not bank-bound
     - killed (``a_same_bit``, a drop before the tables are cleared)
   * - M071
     - ``rvr_inport_order_vc.v:135``
     - the binding taken from every decision (condition made ``1'b1``), so a bank-free decision unbinds the segment
     - killed, build 110.5 s, run 0.5 s (``a_fv_order_same`` of ``rvr_fv_inport_order_chk`` at 5,095 ns)
   * - M072
     - ``rvr_inport_order_vc.v:136``
     - a segment stepped by a bank-bound decision left unbound (``&& !seg_new`` added)
     - killed, build 112.8 s, run 0.7 s (``a_fv_order_same`` at 5,095 ns)

M071 and M072 are the two faults with which ``make formal-inport_order-prove``
fails (``doc/formal.rst``). They passed ``c0_bank_free`` as it was first
written, which sent no bank-bound decision of one bank after a bank-free one
of the other, nor after a step taken by a bank-bound decision. The case then
gained a phase for each.

Rows
----

The line numbers are those of the draw, except for the moved rows. The runner takes the copy of the old
text nearest to that line, which ``make mutant-ID`` prints.

.. list-table:: Rows of the mutant table
   :header-rows: 1
   :widths: 8 10 30 10 22 20

   * - row
     - unit
     - place
     - class
     - run
     - status
   * - M001
     - inport
     - ``rvr_inport_list.v:381``
     - data
     - none
     - waived
   * - M002
     - inport
     - ``rvr_inport_list.v:442``
     - data
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M003
     - inport
     - ``rvr_inport_lists.v:455``
     - data
     - none
     - removed, line gone, fault carried by M050
   * - M004
     - inport
     - ``rvr_inport_list.v:436``
     - control
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M005
     - inport
     - ``rvr_inport_ingress.v:255``
     - data
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M006
     - inport
     - ``rvr_inport.v:423``
     - control
     - ``mt-inport-reset.1``
     - in CI, killed
   * - M007
     - inport
     - ``rvr_inport_lists.v:590``
     - control
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M008
     - inport
     - ``rvr_inport_list.v:391``
     - control
     - ``mt-inport-random.1``
     - in CI, killed
   * - M009
     - route
     - ``rvr_route_tables.v:105``
     - data
     - none
     - removed, line gone, fault carried by M051
   * - M010
     - route
     - ``rvr_route_tables.v:78``
     - data
     - ``test-route-r16``
     - in CI, killed
   * - M011
     - route
     - ``rvr_route_tables.v:152``
     - control
     - ``test-route-r16``
     - in CI, killed
   * - M012
     - route
     - ``rvr_route.v:343``
     - control
     - ``test-route-r16``
     - in CI, killed
   * - M013
     - switch
     - ``rvr_tile_alloc.v:177``
     - data
     - none
     - removed, line gone, fault carried by M052
   * - M014
     - switch
     - ``rvr_tile.v:274``
     - control
     - ``M014.ys``
     - in CI, proved equivalent
   * - M015
     - switch
     - ``rvr_tile_alloc_pool.v:288``
     - data
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M016
     - switch
     - ``rvr_tile_alloc.v:197``
     - data
     - none
     - removed, line gone, fault carried by M053
   * - M017
     - switch
     - ``rvr_tile_alloc_columns.v:257``
     - control
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M018
     - switch
     - ``rvr_tile_alloc_columns.v:217``
     - control
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M019
     - outport
     - ``rvr_outport_xmit.v:224``
     - data
     - ``M019.ys``
     - in CI, proved equivalent
   * - M020
     - outport
     - ``rvr_outport_vcstate.v:294``
     - data
     - ``M020.sby``
     - in CI, proved equivalent
   * - M021
     - outport
     - ``rvr_outport_xmit.v:193``
     - data
     - ``M021.sby``
     - in CI, proved equivalent
   * - M022
     - outport
     - ``rvr_outport_xmit.v:173``
     - control
     - ``mt-outport4-latency.1``
     - in CI, killed
   * - M023
     - outport
     - ``rvr_outport_xmit.v:295``
     - control
     - ``mt-outport4-latency.1``
     - in CI, killed
   * - M024
     - outport
     - ``rvr_outport_xmit.v:323``
     - control
     - ``mt-outport4-latency.1``
     - in CI, killed
   * - M025
     - ctrl
     - ``rvr_ctrl_ports.v:144``
     - data
     - ``test-ctrl-r4``
     - in CI, killed
   * - M026
     - ctrl
     - ``rvr_ctrl_ports.v:189``
     - data
     - ``test-ctrl-r4``
     - in CI, killed
   * - M027
     - ctrl
     - ``rvr_ctrl_ports.v:115``
     - data
     - ``M027.ys``
     - in CI, proved equivalent
   * - M028
     - ctrl
     - ``rvr_ctrl_regs.v:138``
     - control
     - ``test-ctrl-r4``
     - in CI, killed
   * - M029
     - ctrl
     - ``rvr_ctrl_tables.v:202``
     - control
     - ``test-ctrl-r4``
     - in CI, killed
   * - M030
     - ctrl
     - ``rvr_ctrl_regs.v:224``
     - control
     - ``test-ctrl-r4``
     - in CI, killed
   * - M031
     - reconf
     - ``rvr_reconf.v:229``
     - control
     - ``test-reconf``
     - in CI, killed
   * - M032
     - reconf
     - ``rvr_reconf.v:244``
     - control
     - ``test-reconf``
     - in CI, killed
   * - M033
     - reconf
     - ``rvr_reconf.v:165``
     - data
     - none
     - removed, line gone, fault carried by M049
   * - M034
     - reconf
     - ``rvr_reconf.v:336``
     - data
     - ``M034.sby``
     - in CI, proved equivalent
   * - M035
     - route
     - ``rvr_route_bcast.v:85``
     - data
     - ``mt-adapt16``
     - in CI, killed
   * - M036
     - route
     - ``rvr_route_tables.v:116``
     - data
     - ``test-route-r16``
     - in CI, killed
   * - M037
     - route
     - ``rvr_route.v:498``
     - control
     - ``test-route-r16``
     - in CI, killed
   * - M038
     - route
     - ``rvr_route.v:479``
     - control
     - ``test-route-r16``
     - in CI, killed
   * - M039
     - ctrl
     - ``rvr_ctrl_cnt_bank.v:206``
     - data
     - ``M039.ys``
     - in CI, proved equivalent
   * - M040
     - ctrl
     - ``rvr_ctrl_cnt_bank.v:49``
     - control
     - ``test-ctrl-r4``
     - in CI, killed
   * - M041
     - ctrl
     - ``rvr_ctrl_cnt_bank.v:48``
     - control
     - ``test-ctrl-r4``
     - in CI, killed
   * - M042
     - ctrl
     - ``rvr_ctrl_link.v:48``
     - data
     - ``test-ctrl-r4``
     - in CI, killed
   * - M043
     - reconf
     - ``rvr_reconf.v:610``
     - data
     - ``M043.sby``
     - in CI, proved equivalent
   * - M044
     - reconf
     - ``rvr_reconf.v:404``
     - control
     - ``test-reconf``
     - in CI, killed
   * - M045
     - inport
     - ``rvr_inport_buf.v:119``
     - data
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M046
     - inport
     - ``rvr_inport_credit.v:188``
     - control
     - ``mt-inport-smoke.1``
     - in CI, killed
   * - M047
     - switch
     - ``rvr_tile_alloc_columns.v:238``
     - control
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M048
     - switch
     - ``rvr_tile_alloc_columns.v:223``
     - data
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M049
     - reconf
     - ``rvr_reconf.v:224``
     - data
     - ``test-reconf``
     - in CI, killed
   * - M050
     - inport
     - ``rvr_inport_list.v:418``
     - data
     - ``mt-inport-fill.1``
     - in CI, killed
   * - M051
     - route
     - ``rvr_route_tables.v:137``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M052
     - switch
     - ``rvr_tile_alloc_columns.v:156``
     - data
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M053
     - switch
     - ``rvr_tile_alloc_pool.v:285``
     - data
     - ``mt-switch-r4.1``
     - in CI, killed
   * - M054
     - inport
     - ``rvr_inport_order.v:89``
     - data
     - ``mt-inport-c0_bank_step.1``
     - in CI, killed
   * - M055
     - inport
     - ``rvr_inport_order_vc.v:139``
     - control
     - ``mt-inport-c0_bank_step.1``
     - in CI, killed
   * - M056
     - inport
     - ``rvr_inport_order_vc.v:90``
     - data
     - ``mt-inport-c0_bank_step.1``
     - in CI, killed
   * - M057
     - inport
     - ``rvr_inport_order.v:151``
     - data
     - ``mt-inport-c0_bank_step.1``
     - in CI, killed

   * - M058
     - route
     - ``rvr_route_tables.v:182``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M059
     - route
     - ``rvr_route_tables.v:244``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M060
     - route
     - ``rvr_route.v:520``
     - data
     - ``mt-route16``
     - removed, line gone
   * - M061
     - route
     - ``rvr_route.v:141``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M062
     - route
     - ``rvr_route.v:262``
     - control
     - ``mt-route16``
     - in CI, killed
   * - M063
     - route
     - ``rvr_route.v:140``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M064
     - inport
     - ``rvr_inport_order_vc.v:135``
     - control
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M065
     - inport
     - ``rvr_inport_order_vc.v:136``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M066
     - inport
     - ``rvr_inport_order_vc.v:88``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M067
     - inport
     - ``rvr_inport_order_vc.v:88``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M068
     - inport
     - ``rvr_inport_order.v:149``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M069
     - inport
     - ``rvr_inport_order.v:149``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M070
     - route
     - ``rvr_route.v:582``
     - data
     - ``mt-route16``
     - in CI, killed
   * - M071
     - inport
     - ``rvr_inport_order_vc.v:135``
     - control
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
   * - M072
     - inport
     - ``rvr_inport_order_vc.v:136``
     - data
     - ``mt-inport-c0_bank_free.1``
     - in CI, killed
The rows were drawn in four groups, each committed before any of its rows ran:
M001 to M030 over the first units, M031 to M042 over the reconfiguration
controller, route lookup and counters (``draw.sh reconf rtl/reconf 4 1
test-reconf``, ``route rtl/route 4 2 test-route`` and ``ctrl rtl/ctrl 4 2
test-ctrl``), and M043 to M048 over the units that the role change, the
session fence and the lane turns changed (``draw.sh reconf rtl/reconf 2 7
test-reconf``, ``inport rtl/inport 2 7 test-inport`` and ``switch rtl/switch
2 7 test-switch``). M049 to M053 were not drawn: they are the five removed
faults brought back. M054 to M072 were not drawn either (see Class 0 step
lines and Bank check lines). M043 survived ``test-reconf`` at first, because no peer
miss was present in the cycle reset ends. ``test_peer_at_reset`` of
``tb_reconf`` then held a peer that misses the map through reset and expected
one interrupt, which killed it. Once bits 28 and 29 waited for the
advertisement grace, that interrupt was wrong, the test was changed to
expect none before the grace, and the row became equivalent. It is proved
by ``M043.sby`` (see Proving a survivor equivalent).
