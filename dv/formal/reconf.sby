# Reconfiguration controller at radix 4 with every input free: the quiesce bound, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_reconf -G RADIX=4 rvr_reconf.v rvr_fv_reconf.sv
prep -top rvr_fv_reconf

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_regs.vh
rtl/reconf/rvr_reconf.v
dv/formal/rvr_fv_reconf.sv
