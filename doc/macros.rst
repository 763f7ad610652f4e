RAM macros
==========

Every RAM in the design is an instance of ``rvr_sram_sp`` (one port, read or
write) or ``rvr_rf_1r1w`` (one write port and one read port). Both return read
data one cycle after the read, and only in that cycle. After a write or an idle
cycle the read data is undefined, and a read of ``rvr_rf_1r1w`` at the edge of a
write to the same word is undefined too. A user that needs a word for longer
registers it. Storage is never reset.

In simulation, and for any array of 4,096 bits or fewer, the wrapper is a flop
array. The synthesis flow defines ``RVR_ASAP7``, and then an array over 4,096
bits is built from ASAP7 macros instead. That limit is the flow's own limit for
inferred memories. The wrapper picks the macro from the depth alone, puts as
many columns side by side as the width needs and stacks rows when the depth is
larger than the macro. The high address bits enable one row, and the row of the
last read selects the output. The units never name a macro.

Macro choice
------------

.. list-table::
   :header-rows: 1

   * - wrapper
     - depth
     - macro
     - bits per macro
     - area per macro (um\ :sup:`2`)
   * - ``rvr_sram_sp``
     - up to 32
     - ``fakeram_32x46``
     - 32 x 46
     - 68
   * - ``rvr_sram_sp``
     - 33 to 128
     - ``fakeram7_128x64``
     - 128 x 64
     - 361
   * - ``rvr_sram_sp``
     - over 128
     - ``fakeram_256x64``, in rows of 256 words
     - 256 x 64
     - 702
   * - ``rvr_rf_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
     - 32 x 46
     - 102
   * - ``rvr_rf_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
     - 64 x 64
     - 234
   * - ``rvr_rf_1r1w``
     - over 64
     - ``fakeregfile_128x64``, in rows of 128 words
     - 128 x 64
     - 281

We chose the narrow macros because they store more bits per area than the wide
ones and waste less at our widths. A 128 by 512 buffer bank, for example, takes
8 ``fakeram7_128x64`` (2,890 um\ :sup:`2`) against 4 ``fakeram7_64x256``
(6,224 um\ :sup:`2`). A 32-word bank takes 12 ``fakeram_32x46``
(817 um\ :sup:`2`) where two ``fakeram7_64x256`` would leave half their words
empty (3,112 um\ :sup:`2`). A 1,024 by 44 group table bank fits 4
``fakeram_256x64`` (2,809 um\ :sup:`2`), two for its even groups and two for
its odd ones, while the 39-bit ``fakeram7_2048x39`` would need two columns at
half depth (6,774 um\ :sup:`2`).

Uses in the design
------------------

The table gives the arrays of the current RTL. The macro counts were read back
from Yosys with the ``RVR_ASAP7`` define, reading ``rvr_inport``, ``rvr_tile``
and ``rvr_outport`` one at a time at radix 16 and at radix 64. An input port
then holds 58 macros at radix 16 and 48 at radix 64, and a tile or an output
port holds 8 per pool.

.. list-table::
   :header-rows: 1

   * - array
     - wrapper, depth x width
     - macros per array
     - arrays at radix 64
     - arrays at radix 16
   * - input buffer bank, 512-flit buffer
     - ``rvr_sram_sp``, 128 x 512
     - 8 ``fakeram7_128x64``
     - 256
     -
   * - input buffer bank, 128-flit buffer
     - ``rvr_sram_sp``, 32 x 512
     - 12 ``fakeram_32x46`` (40 bits unused)
     -
     - 64
   * - group table, one half of a bank (even or odd groups)
     - ``rvr_sram_sp``, 512 x 44
     - 2 ``fakeram_256x64`` (20 bits unused)
     - 256
     - 64
   * - row or column pool
     - ``rvr_rf_1r1w``, 64 x 512
     - 8 ``fakeregfile_64x64``
     - 1,024
     - 128
   * - descriptor store, 512-flit buffer
     - ``rvr_rf_1r1w``, 512 x 118
     - 8 ``fakeregfile_128x64``, 4 rows of 2 (10 bits unused)
     - 64
     -
   * - descriptor store, 128-flit buffer
     - ``rvr_rf_1r1w``, 128 x 118
     - 2 ``fakeregfile_128x64`` (10 bits unused)
     -
     - 16

A field added to one of these words adds a column once the word passes a
multiple of the macro width, so a pool word of 513 bits would take 9 macros.
At radix 64 the pools alone are 8,192 register-file macros, beside 3,072 macros
in the input ports.

Simulation models
-----------------

The platform gives the macros as LEF and Liberty views, with Verilog models for
the ``fakeram`` macros and for ``fakeregfile`` macros of a different, single-port
interface. The Liberty views give no function for the read data, so the models
in ``rtl/common/asap7/`` are our own and follow the platform's ``fakeram``
models where those say something.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - case
     - platform model (``fakeram``)
     - our models
   * - read (``ce_in`` high, ``we_in`` low)
     - word on ``rd_out`` after the edge
     - the same
   * - write
     - ``rd_out`` takes the old word of the written address
     - the same for ``fakeram``
   * - idle (``ce_in`` or ``ren_in`` low)
     - ``rd_out`` goes to X
     - X
   * - register-file read and write of one word at one edge
     - not modelled
     - X
   * - write data
     - ORed into the old word
     - replaces the old word (``wmask_in`` bits of 1 on the register files)

The platform's write model ORs the new word into the old one, which no RAM
does, so we do not copy it. The wrappers' flop build (simulation, and arrays
of 4,096 bits or fewer) drives X in the same cases as the macros, so every
test, not only ``make test-wrappers``, shows a use of read data outside the
cycle after its read. Verilator has no X, and with ``--x-assign unique`` each
X is a random value fixed for the run, so such a use reads a wrong word. The
wrappers tie every mask bit to 1. Synthesis reads the models too, but the flow
replaces each one with its Liberty cell.

The units take read data only in the cycle after the read: the input buffer
into the row bus register, the descriptor store into the list registers and
the re-route engine's hold state, the group table into the second route cycle
and the prefetch capture, the pools into the column channel and transmit
registers, and the counter banks into the add stage. The counter banks read
every cycle and take a word written at the same edge from their forwarding
path, so the undefined word is never used.

The Liberty views of the macros have a single corner, so the flow times them
with the same view at the slow and the fast corner.

Checks
------

``dv/checkers/rvr_sram_sp_chk.sv`` and ``dv/checkers/rvr_rf_1r1w_chk.sv`` are
bound to every instance. They require known enables, and known addresses within
the depth whenever a port is enabled, from the third clock edge on. The X checks
only have an effect in a four-state simulator, because Verilator has no X.

``make test-wrappers`` drives random traffic into the shapes listed above, and
into a few odd ones, in the flop build and in the macro build, and compares
every read with an array model in the testbench. It also checks that
``rvr_reset_sync`` asserts its output without a clock and releases it on the
second clock edge.
