// Cover checkers of the test plan, bound in every instrumented build that holds the unit

bind rvr_router rvr_cover_router #(
    .RADIX(RADIX)
) u_cover_router (
    .clk(clk),
    .rst_n(rst_n),
    .rvr_in_flit_valid(rvr_in_flit_valid),
    .rvr_in_flit_data(rvr_in_flit_data),
    .rvr_in_flit_head(rvr_in_flit_head),
    .rvr_in_flit_tail(rvr_in_flit_tail),
    .rvr_out_flit_valid(rvr_out_flit_valid),
    .rvr_out_flit_data(rvr_out_flit_data),
    .rvr_out_flit_vc(rvr_out_flit_vc),
    .rvr_out_flit_head(rvr_out_flit_head),
    .rvr_out_flit_tail(rvr_out_flit_tail),
    .rvr_out_crd_valid(rvr_out_crd_valid),
    .rvr_link_up(rvr_link_up),
    .lnk_role_q(lnk_role_q),
    .cfg_class_mode_q(cfg_class_mode_q),
    .cfg_bank_state_q(cfg_bank_state_q),
    .inp_ing_evt_valid_q(inp_ing_evt_valid_q),
    .inp_ing_evt_code_q(inp_ing_evt_code_q),
    .inp_rd_evt_valid_q(inp_rd_evt_valid_q),
    .inp_rd_evt_code_q(inp_rd_evt_code_q),
    .rte_evt_valid_q(rte_evt_valid_q),
    .rte_evt_code_q(rte_evt_code_q),
    .out_evt_valid_q(out_evt_valid_q),
    .out_evt_code_q(out_evt_code_q)
);

bind rvr_reconf rvr_cover_reconf u_cover_reconf (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_write(cmd_write),
    .cmd_code(cmd_code),
    .abort(abort),
    .walk_done(walk_done)
);

bind rvr_outport_vcalloc rvr_cover_vcalloc #(
    .QUEUES(QUEUES),
    .REQS(REQS)
) u_cover_vcalloc (
    .clk(clk),
    .rst_n(rst_n),
    .rcf_hold(rcf_hold),
    .out_head_valid(out_head_valid)
);

bind rvr_route rvr_cover_route #(
    .RADIX(RADIX)
) u_cover_route (
    .clk(clk),
    .rst_n(rst_n),
    .lnk_usable(lnk_usable),
    .rte_use_entry(u_valiant.rte_use_entry),
    .rte_pf_entry_q(u_valiant.rte_pf_entry_q)
);

bind rvr_arb rvr_cover_arb #(
    .N(N)
) u_cover_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .age3(age3),
    .gnt(gnt),
    .accept(accept)
);

// The role change reports its end on rvr_router's rcf_irq_role_done_q, which is read by
// name from the route count block beside the controller. A tree without that block
// binds nothing here.
bind rvr_reconf_count rvr_cover_role u_cover_role (
    .clk(clk),
    .rst_n(rst_n),
    .role_done(rvr_router.rcf_irq_role_done_q)
);
