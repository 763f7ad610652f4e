`verilator_config

// The testbench works in int and sizes fields by their bit positions, so widths are
// mixed on purpose and every value is in range by construction.
lint_off -rule WIDTHEXPAND -file "*dv/unit/ctrl/tb_ctrl.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/ctrl/tb_ctrl.sv"
lint_off -rule WIDTHEXPAND -file "*dv/bfm/rvr_axil_master.sv"

// The stand-in route and the monitors sample the reset on the clock, while the design
// takes it asynchronously.
lint_off -rule SYNCASYNCNET -file "*dv/unit/ctrl/tb_ctrl.sv"

// Declaration values are the testbench's starting state, and the event driver counts
// each event in the reference totals in the same step that drives it.
lint_off -rule PROCASSINIT -file "*dv/unit/ctrl/tb_ctrl.sv"
lint_off -rule BLKSEQ -file "*dv/unit/ctrl/tb_ctrl.sv"

// The testbench checks only some fields of the wide configuration outputs, and the
// master model offers outcome flags and task outputs that a test may leave unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ctrl/tb_ctrl.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/bfm/rvr_axil_master.sv"
