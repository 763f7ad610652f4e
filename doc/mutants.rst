Mutants
=======

A mutant is a deliberate test bug: one line of RTL changed by one fault
operator. We apply it to a copy of the RTL, never to the RTL itself, and run the
test that should catch it. A mutant that the test does not catch shows a gap in
that test. The table ``dv/mutants/mutants.tsv`` holds every mutant, and it is
committed before any of its rows is run.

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
     - where the fault is
   * - ``old``, ``new``
     - the line without its comment, before and after
   * - ``class``
     - ``control`` or ``data``
   * - ``test``
     - the make target that must catch it
   * - ``status``
     - ``drawn``, ``ci`` once the unit's share runs in CI, ``removed: does not
       build``, ``removed: line gone``, ``equivalent, proved by`` and its proof
       script, or ``waived:`` with its reason

Running rows
------------

``make mutants`` runs every row that is drawn or in CI, and ``make mutants-ci``
runs the rows in CI. For each row, ``dv/mutants/run.sh`` copies ``rtl/`` to
``build/mutants/<id>/rtl``, changes the line there and runs the row's test with
``RTL_DIR`` and ``BUILD`` pointing at the copy. The outcome is one of these.

.. list-table::
   :header-rows: 1

   * - result
     - meaning
   * - killed
     - the test failed, including by its own cycle watchdog
   * - survived
     - the test passed
   * - does not build
     - the test's build target failed, and the row is marked removed
   * - line gone
     - the old text is no longer in the file, and the row is marked removed
   * - timeout
     - the test ran past ``MUTANT_TIMEOUT`` seconds of wall-clock time (900 by
       default), which is not a kill
   * - no build target
     - the test has no ``-build`` target, so a build error could not be told
       from a kill

When the old text has moved to another line, the copy nearest to the recorded
line is changed. The results go to ``build/mutants/results.tsv``. Both targets
fail unless every row they run is killed, so a row that was removed must be
committed as removed before the next run passes.

In ``make mutants-ci`` each row is a make job of its own (``make mutant-M002``
runs row M002 alone, whatever its status), so the rows share the job count of
``make ci`` with every other target. A mutant copy is built without coverage
and with all of its C++ at ``-O0`` (``COVERAGE=0 MUTANT_COPY=1``), because it
runs one short test and its build costs more than its run. Such a build shares
no object with the instrumented builds of ``make test``. The first CI row of
each unit therefore compiles the whole model, and the other rows of that unit
start after it. The C++ compile goes through ccache, so their copies recompile
only the model files that the changed line reaches.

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

``dv/mutants/equiv/prove.sh ID`` applies the row to a copy of ``rtl/``, renames
the modules named on the ``# files:`` line of ``dv/mutants/equiv/ID.ys`` to
``gold_`` and ``mutant_`` in the two copies, and runs that Yosys script on
them. The script pairs every signal of the gold module with the same signal of
the mutant (``equiv_make``), proves the pairs by SAT and by induction over two
cycles, and fails unless every pair is proved. This only works when the two
copies have the same reset values, so a mutant that changes a reset value needs
a miter that starts both copies from reset instead. For example, M022 is
rejected by the same script with four unproved pairs.

For a row that changes a reset value we use
``dv/mutants/equiv/miter.sh ID``. It prepares the two renamed copies in the
same way, and ``miter.py`` writes a miter of the module named on the ``# top:``
line of ``dv/mutants/equiv/ID.sby``, built at the ``# params:`` values. Both
copies share every input. The miter holds ``rst_n`` low in the first cycle and
asserts that every output of the two copies is equal in each later cycle in
which ``rst_n`` is high. sby then runs ``ID.sby`` on it, and the script fails
unless sby ends with a pass. A flop or RAM without a reset would start from
its own unconstrained value in each copy, and the data outputs would differ
for that reason alone. The scripts therefore start such storage at zero in
both copies, so a pass holds only from that start, and the row must say so.

Many reset-value mutants change a field that the module drives while its
valid is low, which its consumer ignores. A line ``# qualify: VALID NAME ...``
in ``ID.sby`` makes the miter compare each named output only in cycles in
which ``VALID`` is set, while ``VALID`` itself is compared in every cycle.
``VALID`` may hold wildcards, and then any matching output that is set will do.
Such a proof holds at the module boundary, so the row also names the consumer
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

.. list-table::
   :header-rows: 1

   * - row
     - outcome
   * - M018
     - killed by the ``column_fill`` case of ``tb_switch``, in which one queue
       must fill its reserved and the whole shared column space of a stalled
       output
   * - M019
     - equivalent, proved by ``dv/mutants/equiv/M019.ys`` at radix 16. The
       default of ``sel_head`` is never used because ``pick_row_s10`` always
       matches one of the ``TILE_DIM`` rows.
   * - M006
     - killed by the ``reset`` case of ``tb_inport``. The input port is reset
       twice more with one bank open, first bank 1 and then bank 0, and no
       route event may follow. The mutant starts a lookup of the stale header
       in the first cycle after reset, which raises a re-stamp event when that
       header's epoch bank is open.
   * - M027
     - equivalent, proved by ``dv/mutants/equiv/M027.ys`` at radix 4. The
       default branch of ``wr_image`` serves ``PORT_VC_MAP1`` and the offsets
       with no register, and only its low ``MAP1_BITS`` are ever stored. The
       script leaves ``wr_image`` and ``wr_merged`` unpaired, because they do
       differ above those bits, and proves every other signal.
   * - M029
     - killed by the back-to-back table read case of ``tb_ctrl``, in which each
       ``TBL_CMD`` read follows its ``TBL_ADDR`` write in the next bus cycle.
       The mutant sends the previous window's fields, which the checker
       ``rvr_ctrl_chk`` rejects as a read of the active bank.
   * - M014
     - waived, the first of the two rows allowed. ``launch_valid_s7`` is
       loaded from ``launch_valid`` at every edge, so the mutant differs only
       in the first cycle after reset. In that cycle every row pool's
       ``out_valid`` register is still at its reset value of zero, and
       ``til_col_valid_s8`` takes ``launch_valid_s7 && pool_out_valid``, so no
       column flit is valid in either copy. ``dv/mutants/equiv/M014.sby``
       states this as a k-induction miter of one tile at radix 4 with the whole
       state compared and ``launch_valid_s7`` compared only while some row pool
       output is valid. The miter needs a medium job slot for its 512-bit pool
       storage, and it did not get one in the time available, so it has not
       run.
   * - M020
     - equivalent, proved by ``dv/mutants/equiv/M020.sby`` with
       ``rvr_outport_vcalloc`` at radix 4, by k-induction at depth 1
       (``smtbmc bitwuzla``) with the whole state of both copies compared,
       in about a minute, last run on the allocator with the registered head
       view. ``out_vc_ql_q`` of each VC is compared only while that VC is
       busy, and the miter assumes that the column arbiter grants only VCs
       that are ready, which ``rvr_outport_xmit`` guarantees because its
       arbiter's requests are ``out_vc_ready``, and xmit reads the field
       only of the VC it grants. Inside the allocator the field of a free VC
       reaches ``qr_owner_self`` only together with the busy bit, and
       ``out_vc_last`` only through the column pick and the busy clear,
       which act on picked, and so busy, VCs.
   * - M021
     - equivalent, proved by ``dv/mutants/equiv/M021.sby`` with
       ``rvr_outport_xmit`` alone at the product size (radix 64), by
       k-induction at depth 2 with the whole state of both copies compared.
       ``pick_row_s10`` is compared only while ``pick_valid_s10`` is set,
       because both are loaded by the same first pick after reset, and the
       departure fields only while ``out_dep_valid_q`` is set (the only
       consumer, ``rvr_depart``, matches them only in ``port_hit``, which
       includes that valid). It ran in about a minute.
   * - M001
     - waived, the second of the two rows allowed. ``rd_started_q`` of a list
       is read only while the list holds a packet (``lst_valid``), except by
       the wake-up logic, which can then change ``rd_ok_q``, ``rd_fill_q``
       and ``rd_slot_q`` of that empty list. An append to an empty list sets
       all four, so both copies agree again before the list is read. The
       lookup address ``lst_lk_slot`` matters only in a cycle with a grant,
       because the buffer answers it from flops. ``dv/mutants/equiv/M001.sby``
       states this for ``rvr_inport_lists`` at radix 4 with the whole state
       compared, but its base case fails on ``pkt_next_q``, which the lists
       write in the reset cycle from their free inputs. In the input port
       those inputs come from units held in reset, and the miter does not
       yet assume that.
   * - M031, M032
     - killed by ``test-reconf`` through its cycle watchdog, and in CI. One
       row takes 4 s of processor time once the unchanged testbench is in
       ccache (``make mutant-M031``).
   * - M033
     - equivalent, proved by ``dv/mutants/equiv/M033.sby`` at radix 4 from
       reset. The default of ``peer_fail`` matters only for a command VC of 12
       to 15, which ``BAD_ARG`` refuses first.
   * - M034
     - equivalent, proved by ``dv/mutants/equiv/M034.sby`` at radix 4 from
       reset. ``rcf_todo_q`` is loaded from ``rcf_ports_q`` before the walk
       reads it, so its reset value is never used.
   * - M035
     - killed by ``test-route`` and in CI. Every bit of ``rte_slot_hint_q``
       is rewritten in each cycle after reset, so the mutant differs only in
       the first cycle after reset. ``tb_adapt`` now checks the broadcast
       registers, occupancy levels and hints in that cycle.
   * - M036, M037, M038
     - killed by ``test-route-r16``, and in CI. One row takes 20 s of
       processor time with the unchanged testbench in ccache (``make
       mutant-M036``).
   * - M039
     - equivalent, proved by ``dv/mutants/equiv/M039.sby`` by k-induction at
       depth 2 with the whole state compared, for one counter bank of two
       ports with three slots (``BANK_PORTS=2``, ``SLOTS=3``,
       ``SLOT_BITS=2``, ``PRE_BITS=4``, ``INC_BITS=2``), in about 30 s.
       ``cnt_addr_s3`` is compared only while ``cnt_valid_s3`` is set, because
       ``fwd_s3`` reads it only together with that valid. The same proof at the
       default size (128 counter words) had not ended its induction step after
       20 minutes and was stopped.
   * - M040, M041, M042
     - killed by ``test-ctrl-r4`` (M040 and M041 by the counter checker's
       ``a_drained``, M042 by the link event readback), and in CI.
   * - M010 to M030
     - The rows in CI now name the configuration that kills them, checked by
       a run of each row against it: ``test-route-r16`` for M010 to M012,
       ``test-switch-quick`` for M017,
       ``test-outport-r4`` for M022 to M024 and ``test-ctrl-r4`` for M025,
       M026 and M028 to M030. The other rows keep the whole test until such
       a run has been made.
   * - M002, M004 to M008, M015, M017, M018, M022 to M024, M035
     - each run alone against single tests of its unit, as a mutant copy at
       ``-O0``. ``smoke`` of ``tb_inport`` kills M002 (in 0.14 s of
       processor time), M004 (0.4 s), M005 and M007, and ``reset`` kills M006.
       Seed 1 of the RADIX 4 tiles kills M015, M017 and M018 (about 4 s),
       while both seeds of ``tb_parts`` pass. ``latency`` of ``tb_outport`` at
       RADIX 4 kills M022 to M024 in under 0.1 s. Their rows now name those
       single runs. M008 survives ``smoke`` and ``crc`` seed 1 and is killed by
       ``random`` seed 1 (``mt-inport-random.1``). With the unchanged files in
       ccache, ``make mutant-M002`` took 24 s and ``make mutant-M004`` 31 s of
       processor time, and a row of M005 to M008 25 to 32 s. M035 is killed by
       ``tb_adapt`` at RADIX 16 alone (``mt-adapt16``, 75 s with a cold
       build), where it used to build all four binaries of ``test-route``.
       The other route, control plane and reconfiguration rows keep their
       tests, because they have not been tried one test at a time.
   * - M031 to M042
     - drawn for the units added later with ``dv/mutants/draw.sh reconf
       rtl/reconf 4 1 test-reconf``, ``route rtl/route 4 2 test-route`` and
       ``ctrl rtl/ctrl 4 2 test-ctrl``, committed before any run, and first
       run against one configuration of those tests.
   * - M009
     - removed (line gone). The route table's RAM enable gained the Valiant
       prefetch read, so the old text is no longer in ``rvr_route_tables.v``.
   * - M003
     - removed (line gone). The input list's link write moved into the
       second-packet logic, so the old text is no longer in
       ``rvr_inport_lists.v``.
   * - M013, M016
     - removed (line gone). The row allocator was split over two cycles, and
       the lines they changed are no longer in ``rvr_tile_alloc.v``.
   * - M033
     - removed (line gone). The controller's peer check was rewritten for the
       map check against ``PORT_DS_POOL``, and the old text is no longer in
       ``rvr_reconf.v``. Its equivalence proof no longer applies.
   * - M043 to M048
     - drawn over the units that the role change, the session fence and the
       lane turns changed, with ``dv/mutants/draw.sh reconf rtl/reconf 2 7
       test-reconf``, ``inport rtl/inport 2 7 test-inport`` and ``switch
       rtl/switch 2 7 test-switch``, committed before any run. M044 is killed by
       ``test-reconf``, M045 and M046 by ``test-inport``, and M047 and M048 by
       ``test-switch`` (about 6 minutes of processor time each), and all five
       are in CI. M008, M045 and M046 now name one input port test and M047
       and M048 seed 1 of the RADIX 4 tiles (``mt-switch-r4.1``), each run
       against it and killed. M043 (reset value of ``peer_miss_q``) survived
       ``test-reconf`` as it was, because no peer miss was present in the cycle
       reset ends. ``test_peer_at_reset`` of ``tb_reconf`` now holds a peer that
       misses the map through reset and expects one interrupt, and
       ``make mutant-M043`` is killed by ``test-reconf`` (27 s with the
       unchanged files in ccache), so the row is in CI.
