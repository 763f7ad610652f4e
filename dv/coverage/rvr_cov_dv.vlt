`verilator_config

// Line coverage counts the RTL only. The cover properties of the checkers still count.
// The control-plane testbench keeps its included files instrumented, because a rule
// naming them here would hide the waivers that tb_ctrl.vlt gives them through tb_ctrl.sv.
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/bfm/*"
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/unit/inport/*"
coverage_off -file "*dv/unit/outport/*"
coverage_off -file "*dv/unit/reconf/*"
coverage_off -file "*dv/unit/route/*"
coverage_off -file "*dv/unit/switch/*"
coverage_off -file "*dv/unit/wrappers/*"
coverage_off -file "*dv/unit/ctrl/tb_ctrl.sv"
