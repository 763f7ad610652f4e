`verilator_config

// The testbench model works in int and sizes fields by their bit positions, so widths
// are mixed on purpose and every value is in range by construction.
lint_off -rule WIDTHEXPAND -file "*dv/unit/route/tb_route.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/route/tb_route.sv"

// The model reads the destination and routing word of a header, and only the bits of
// an int argument that a table field holds.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/route/tb_route.sv"

// The monitor and the model's clear counter sample the reset on the clock, while the
// design takes it asynchronously.
lint_off -rule SYNCASYNCNET -file "*dv/unit/route/tb_route.sv"

// The adaptive selection testbench follows the same conventions.
lint_off -rule WIDTHEXPAND -file "*dv/unit/route/tb_adapt.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/route/tb_adapt.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/route/tb_adapt.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/route/tb_adapt.sv"
