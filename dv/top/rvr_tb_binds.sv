// Checkers of the testbench's own models

bind rvr_link_bfm rvr_link_order_chk #(
    .PORT(PORT)
) u_link_order_chk (
    .clk(clk),
    .flit_valid(in_flit_valid),
    .flit_vc(in_flit_vc),
    .flit_head(in_flit_head),
    .flit_tail(in_flit_tail),
    .flit_data(in_flit_data)
);
