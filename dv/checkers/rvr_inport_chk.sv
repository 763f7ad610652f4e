// Bound checkers of the input port and its parts

// handshakes between the parts, at the input port's own level
module rvr_inport_chk #(
    parameter int RADIX = 64,
    parameter int BUF_FLITS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic rvr_link_up,
    input logic ing_link_s1,
    input logic ing_valid_s1,
    input logic ing_wr_valid,
    input logic [$clog2(BUF_FLITS)-1:0] buf_wr_slot,
    input logic lst_rd_valid,
    input logic [$clog2(BUF_FLITS)-1:0] lst_rd_slot,
    input logic inp_rte_valid_s1,
    input logic rte_res_valid_s3,
    input logic trk_valid_s3,
    input logic inp_crd_valid_q,
    input logic [9:0] inp_crd_count_q,
    input logic inp_row_valid_s6,
    input logic inp_row_head_s6,
    input logic inp_row_tail_s6,
    input logic inp_row_stomp_s6,
    input logic lst_out_valid_s5,
    input logic lst_out_fill_s5,
    input logic lst_rd_early,
    input logic lst_rd_hold,
    input logic buf_force_valid,
    input logic rdo_valid_q,
    input logic rdo_fill_q,
    input logic rr_issue,
    input logic ing_pin_hdr
);

  localparam int ADDR_BITS = $clog2(BUF_FLITS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one SRAM access per bank per cycle
  a_bank_one_access :
  assert property (ing_wr_valid && lst_rd_valid |-> buf_wr_slot[ADDR_BITS-1-:2] != lst_rd_slot[ADDR_BITS-1-:2]);

  // the route answers every request exactly two cycles later
  a_route_latency :
  assert property (inp_rte_valid_s1 |-> ##2 rte_res_valid_s3);
  a_route_no_stray :
  assert property (rte_res_valid_s3 |-> $past(inp_rte_valid_s1, 2));
  a_track_answered :
  assert property (trk_valid_s3 |-> rte_res_valid_s3);

  // a re-route never takes the cycle of a new header
  a_reroute_free_cycle :
  assert property (rr_issue |-> !ing_pin_hdr);

  // credit messages carry credits, and only while the link is up
  a_credit_count :
  assert property (inp_crd_valid_q |-> inp_crd_count_q != 0);
  a_credit_link_up :
  assert property (inp_crd_valid_q |-> $past(ing_link_s1));

  // A link that is up as reset ends gets no credit and gives no flit until the pin
  // has been low once.
  logic down_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) down_seen <= 1'b0;
    else if (!rvr_link_up) down_seen <= 1'b1;
  end

  a_credit_after_down :
  assert property (!down_seen |-> !inp_crd_valid_q);
  a_flit_after_down :
  assert property (!down_seen |-> !ing_valid_s1);

  // row lane framing
  a_stomp_on_tail :
  assert property (inp_row_valid_s6 && inp_row_stomp_s6 |-> inp_row_tail_s6);
  a_fill_not_head :
  assert property ((rdo_valid_q && rdo_fill_q) || (lst_rd_early && lst_out_fill_s5) |=> !inp_row_head_s6);

  // read pipeline: one flit into the row bus register per cycle, holds only on a write
  // forced into the read's bank
  a_row_one_source :
  assert property (!(rdo_valid_q && lst_rd_early));
  a_hold_forced :
  assert property (lst_rd_hold |-> buf_force_valid && ing_wr_valid && !lst_rd_early);
  c_rd_hold :
  cover property (lst_rd_hold);
  c_rd_early_copy :
  cover property (lst_rd_early && !lst_out_fill_s5);
  c_rd_early_fill :
  cover property (lst_rd_early && lst_out_fill_s5);
  c_rd_late_fill :
  cover property (rdo_valid_q && rdo_fill_q);

endmodule

// buffer: a free slot for every write, bank counts in range
module rvr_inport_buf_chk #(
    parameter int BUF_FLITS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic ing_wr_valid,
    input logic buf_force_valid,
    input logic [1:0] buf_force_bank,
    input logic lst_rd_valid,
    input logic [$clog2(BUF_FLITS)-1:0] lst_rd_slot,
    input logic lst_free_valid,
    input logic [$clog2(BUF_FLITS)-1:0] lst_free_slot,
    input logic [$clog2(BUF_FLITS)-1:0] buf_wr_slot,
    input logic [$clog2(BUF_FLITS/4):0] fl_count_q[4],
    input logic [3:0] fl_open_q,
    input logic hdr_copy_valid_q,
    input logic [$clog2(BUF_FLITS)-1:0] hdr_copy_slot_q,
    input logic [3:0] buf_keep_off
);

  localparam int ADDR_BITS = $clog2(BUF_FLITS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_write_has_slot :
  assert property (ing_wr_valid |-> fl_count_q[buf_wr_slot[ADDR_BITS-1-:2]] != 0);
  // a flit that is not written (a stray) leaves the forced bank free for the read
  a_forced_bank_not_read :
  assert property (buf_force_valid && ing_wr_valid && lst_rd_valid |-> lst_rd_slot[ADDR_BITS-1-:2] != buf_force_bank);
  a_free_not_full :
  assert property (lst_free_valid |-> fl_count_q[lst_free_slot[ADDR_BITS-1-:2]] < BUF_FLITS / 4);

  // the registered open flags follow the free counts
  generate
    for (genvar b = 0; b < 4; b++) begin : g_bank
      a_open_flag :
      assert property (fl_open_q[b] == (fl_count_q[b] != 0));
    end
  endgenerate

  // a slot is never handed out twice: track written and freed slots
  bit [BUF_FLITS-1:0] used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      if (lst_free_valid) begin
        a_free_used : assert (used[lst_free_slot]);
        used[lst_free_slot] <= 1'b0;
      end
      if (ing_wr_valid) begin
        a_write_unused :
        assert (!used[buf_wr_slot] || (lst_free_valid && lst_free_slot == buf_wr_slot));
        used[buf_wr_slot] <= 1'b1;
      end
    end
  end

  c_keep_off :
  cover property (buf_keep_off != '0 && lst_rd_valid);

  // the header copy names a slot in use
  a_copy_in_use :
  assert property (hdr_copy_valid_q |-> used[hdr_copy_slot_q]);

  // free-space accounting: slots in use plus free slots fill the buffer
  int in_use;
  always_comb begin
    in_use = 0;
    for (int i = 0; i < BUF_FLITS; i++) in_use += used[i];
  end
  a_slot_accounting :
  assert property (in_use + fl_count_q[0] + fl_count_q[1] + fl_count_q[2] + fl_count_q[3] == BUF_FLITS);

endmodule

// lists and scheduler
module rvr_inport_lists_chk #(
    parameter int NLISTS = 36,
    parameter int VCS = 12,
    parameter int C0_BASE = 24,
    parameter int BUF_FLITS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [NLISTS-1:0] gnt_onehot,
    input logic [NLISTS-1:0] lst_req,
    input logic [NLISTS-1:0] lst_valid_q,
    input logic [NLISTS-1:0] hd_ready_q,
    input logic [NLISTS-1:0] hd_rr_q,
    input logic gnt_launch_c0,
    input logic rd_fill,
    input logic lst_rd_hold,
    input logic gnt_any,
    input logic lst_rd_valid,
    input logic trk_ap_valid,
    input logic trk_up_valid,
    input logic ld_valid_q,
    input logic [$clog2(NLISTS)-1:0] ld_list_q,
    input logic [NLISTS-1:0] nx_valid_q,
    input logic adv_second,
    input logic [$clog2(NLISTS)-1:0] adv_list,
    input logic gnt_last,
    input logic rr_pop_valid,
    input logic lst_rr_pop_ack,
    input logic [3:0] gnt_vc,
    input logic [11:0] gnt_tag,
    input logic [11:0] fence_tag_q[VCS],
    input logic [11:0] fence_inflight_q[VCS],
    input logic [VCS-1:0] fence_stale_q,
    input logic [VCS-1:0] hd_remap_q,
    input logic gnt_hdr,
    input logic [$clog2(BUF_FLITS)-1:0] gnt_slot,
    input logic [$clog2(NLISTS)-1:0] trk_ap_list,
    input logic [$clog2(BUF_FLITS)-1:0] trk_ap_slot,
    input logic ap_link,
    input logic [$clog2(BUF_FLITS)-1:0] ap_tail_slot,
    input logic [$clog2(BUF_FLITS)-1:0] ld_slot_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_grant_onehot :
  assert property ($onehot0(gnt_onehot));
  a_grant_requested :
  assert property ((gnt_onehot & ~lst_req) == '0);
  a_grant_ready :
  assert property ((gnt_onehot & ~(lst_valid_q & hd_ready_q & ~hd_rr_q)) == '0);
  a_ready_valid :
  assert property ((hd_ready_q & ~lst_valid_q) == '0);
  a_fill_no_read :
  assert property (rd_fill |-> !lst_rd_valid);
  a_no_grant_in_hold :
  assert property (lst_rd_hold |-> !gnt_any);
  a_append_or_update :
  assert property (!(trk_ap_valid && trk_up_valid));
  a_pop_not_with_tail :
  assert property (rr_pop_valid && lst_rr_pop_ack |-> !(gnt_any && gnt_last));

  // a second packet moving up is in its registers or arrives from the store now
  a_second_held :
  assert property (adv_second |-> nx_valid_q[adv_list] || (ld_valid_q && ld_list_q == adv_list));
  a_second_once :
  assert property (!(ld_valid_q && nx_valid_q[ld_list_q]));

  // class 0 fence: launch only with nothing older in flight, or with the tag in
  // flight while the VC's segment has not moved half the tag space past it
  a_fence :
  assert property (gnt_launch_c0 |->
                   fence_inflight_q[gnt_vc] == 0 ||
                   (!fence_stale_q[gnt_vc] && fence_tag_q[gnt_vc] == gnt_tag));

  // a head held by the remap fence never enters the switch
  a_remap_fence :
  assert property (gnt_launch_c0 |-> !hd_remap_q[gnt_vc]);

  // Links between packets. A header slot is freed when its header is read and can
  // then start a packet of any list, so a link may only be written out of, and read
  // out of, a packet of the same list whose header has not been read.
  logic [$clog2(NLISTS)-1:0] slot_list[BUF_FLITS];
  logic [BUF_FLITS-1:0] slot_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read <= '0;
    end else begin
      if (gnt_any && gnt_hdr) slot_read[gnt_slot] <= 1'b1;
      if (trk_ap_valid) begin
        slot_list[trk_ap_slot] <= trk_ap_list;
        slot_read[trk_ap_slot] <= 1'b0;
      end
    end
  end

  a_link_in_list :
  assert property (ap_link |-> slot_list[ap_tail_slot] == trk_ap_list && !slot_read[ap_tail_slot]);
  a_third_unread :
  assert property (ld_valid_q |-> slot_list[ld_slot_q] == ld_list_q && !slot_read[ld_slot_q]);

  // the in-flight count never wraps
  generate
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      a_inflight_range :
      assert property (fence_inflight_q[v] < 12'd2048);
    end
  endgenerate

endmodule

// The sideband a granted list reads from its own copy or from a lookup of the cycle
// before is the buffer's sideband of the slot now.
module rvr_inport_sb_chk #(
    parameter int NLISTS = 36,
    parameter int BUF_FLITS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [NLISTS-1:0] gnt_onehot,
    input logic [NLISTS-1:0] rd_fill_q,
    input logic [NLISTS-1:0] lst_sb_tail,
    input logic [NLISTS-1:0] lst_sb_stomp,
    input logic [NLISTS-1:0] lst_sb_crcbad,
    input logic [NLISTS-1:0] lst_sb_cut,
    input logic [NLISTS-1:0] lst_sb_nextv,
    input logic [$clog2(BUF_FLITS)-1:0] lst_sb_next[NLISTS],
    input logic [$clog2(BUF_FLITS)-1:0] gnt_slot,
    input logic [BUF_FLITS*$clog2(BUF_FLITS)-1:0] sb_next_q,
    input logic [BUF_FLITS-1:0] sb_nextv_q,
    input logic [BUF_FLITS-1:0] sb_tail_q,
    input logic [BUF_FLITS-1:0] sb_stomp_q,
    input logic [BUF_FLITS-1:0] sb_crcbad_q,
    input logic [BUF_FLITS-1:0] sb_cut_q
);

  localparam int ADDR_BITS = $clog2(BUF_FLITS);

  logic read_grant;
  logic tail_ok;
  logic flags_ok;
  logic next_ok;

  always_comb begin
    read_grant = 1'b0;
    tail_ok = 1'b1;
    flags_ok = 1'b1;
    next_ok = 1'b1;
    for (int l = 0; l < NLISTS; l++) begin
      if (gnt_onehot[l] && !rd_fill_q[l]) begin
        read_grant = 1'b1;
        tail_ok = lst_sb_tail[l] == sb_tail_q[gnt_slot];
        flags_ok = lst_sb_stomp[l] == sb_stomp_q[gnt_slot] && lst_sb_crcbad[l] == sb_crcbad_q[gnt_slot] &&
            lst_sb_cut[l] == sb_cut_q[gnt_slot] && lst_sb_nextv[l] == sb_nextv_q[gnt_slot];
        next_ok = !sb_nextv_q[gnt_slot] ||
            lst_sb_next[l] == sb_next_q[gnt_slot*ADDR_BITS+:ADDR_BITS];
      end
    end
  end

  a_sb_tail :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> tail_ok);
  a_sb_flags :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> flags_ok);
  a_sb_next :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> next_ok);

endmodule

// credit accounting
module rvr_inport_credit_chk #(
    parameter int BUF_FLITS = 512,
    parameter int VCS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] crd_alloc_rsv_q[VCS],
    input logic [$clog2(BUF_FLITS):0] crd_alloc_sh_q,
    input logic [$clog2(BUF_FLITS):0] crd_sh_size_q,
    input logic [VCS-1:0] crd_rsv_set_q,
    input logic [9:0] crd_pend_q[VCS+1],
    input logic [$clog2(BUF_FLITS)+2:0] crd_pkt_q[VCS]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_shared_alloc :
  assert property (crd_alloc_sh_q <= crd_sh_size_q);
  a_shared_size :
  assert property (crd_sh_size_q <= BUF_FLITS);

  generate
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      a_rsv_alloc :
      assert property (crd_alloc_rsv_q[v] <= (crd_rsv_set_q[v] ? 9 : 0));
      a_rsv_pending :
      assert property (crd_pend_q[v] <= 9);
      a_pkt_count :
      assert property (crd_pkt_q[v] < 2 * BUF_FLITS);
    end
  endgenerate
  a_shared_pending :
  assert property (crd_pend_q[VCS] <= crd_sh_size_q);

endmodule

// event queue never overflows
module rvr_inport_evtq_chk (
    input logic clk,
    input logic rst_n,
    input logic evq_overflow
);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !evq_overflow);
endmodule

bind rvr_inport rvr_inport_chk #(
    .RADIX    (RADIX),
    .BUF_FLITS(BUF_FLITS)
) u_inport_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rvr_link_up     (rvr_link_up),
    .ing_link_s1     (ing_link_s1),
    .ing_valid_s1    (ing_valid_s1),
    .ing_wr_valid    (ing_wr_valid),
    .buf_wr_slot     (buf_wr_slot),
    .lst_rd_valid    (lst_rd_valid),
    .lst_rd_slot     (lst_rd_slot),
    .inp_rte_valid_s1(inp_rte_valid_s1),
    .rte_res_valid_s3(rte_res_valid_s3),
    .trk_valid_s3    (trk_valid_s3),
    .inp_crd_valid_q (inp_crd_valid_q),
    .inp_crd_count_q (inp_crd_count_q),
    .inp_row_valid_s6(inp_row_valid_s6),
    .inp_row_head_s6 (inp_row_head_s6),
    .inp_row_tail_s6 (inp_row_tail_s6),
    .inp_row_stomp_s6(inp_row_stomp_s6),
    .lst_out_valid_s5(lst_out_valid_s5),
    .lst_out_fill_s5 (lst_out_fill_s5),
    .lst_rd_early    (lst_rd_early),
    .lst_rd_hold     (lst_rd_hold),
    .buf_force_valid (buf_force_valid),
    .rdo_valid_q     (rdo_valid_q),
    .rdo_fill_q      (rdo_fill_q),
    .rr_issue        (rr_issue),
    .ing_pin_hdr     (ing_pin_hdr)
);

bind rvr_inport rvr_inport_sb_chk #(
    .NLISTS   (NLISTS),
    .BUF_FLITS(BUF_FLITS)
) u_sb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gnt_onehot   (u_lists.gnt_onehot),
    .rd_fill_q    (u_lists.rd_fill_q),
    .lst_sb_tail  (u_lists.lst_sb_tail),
    .lst_sb_stomp (u_lists.lst_sb_stomp),
    .lst_sb_crcbad(u_lists.lst_sb_crcbad),
    .lst_sb_cut   (u_lists.lst_sb_cut),
    .lst_sb_nextv (u_lists.lst_sb_nextv),
    .lst_sb_next  (u_lists.lst_sb_next),
    .gnt_slot     (u_lists.gnt_slot),
    .sb_next_q    (u_buf.sb_next_q),
    .sb_nextv_q   (u_buf.sb_nextv_q),
    .sb_tail_q    (u_buf.sb_tail_q),
    .sb_stomp_q   (u_buf.sb_stomp_q),
    .sb_crcbad_q  (u_buf.sb_crcbad_q),
    .sb_cut_q     (u_buf.sb_cut_q)
);

bind rvr_inport_buf rvr_inport_buf_chk #(
    .BUF_FLITS(BUF_FLITS)
) u_buf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_wr_valid   (ing_wr_valid),
    .buf_force_valid(buf_force_valid),
    .buf_force_bank (buf_force_bank),
    .lst_rd_valid   (lst_rd_valid),
    .lst_rd_slot    (lst_rd_slot),
    .lst_free_valid (buf_free),
    .lst_free_slot  (lst_free_slot),
    .buf_wr_slot    (buf_wr_slot),
    .fl_count_q     (fl_count_q),
    .fl_open_q      (fl_open_q),
    .hdr_copy_valid_q(hdr_copy_valid_q),
    .hdr_copy_slot_q(hdr_copy_slot_q),
    .buf_keep_off   (buf_keep_off)
);

bind rvr_inport_lists rvr_inport_lists_chk #(
    .NLISTS   (NLISTS),
    .VCS      (VCS),
    .C0_BASE  (C0_BASE),
    .BUF_FLITS(BUF_FLITS)
) u_lists_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .gnt_onehot      (gnt_onehot),
    .lst_req         (lst_req),
    .lst_valid_q     (lst_valid),
    .hd_ready_q      (hd_ready_q),
    .hd_rr_q         (hd_rr_q),
    .gnt_launch_c0   (|c0_launch),
    .rd_fill         (lst_out_valid_s5 && lst_out_fill_s5),
    .lst_rd_hold     (lst_rd_hold),
    .gnt_any         (gnt_any),
    .lst_rd_valid    (lst_rd_valid),
    .trk_ap_valid    (trk_ap_valid),
    .trk_up_valid    (trk_up_valid),
    .ld_valid_q      (ld_valid_q),
    .ld_list_q       (ld_list_q),
    .nx_valid_q      (nx_valid_q),
    .adv_second      (adv_second),
    .adv_list        (adv_list),
    .gnt_last        (gnt_last),
    .rr_pop_valid    (rr_pop_valid),
    .lst_rr_pop_ack  (lst_rr_pop_ack),
    .gnt_vc          (gnt_vc),
    .gnt_tag         (hd_tag_q[gnt_list]),
    .fence_tag_q     (fence_tag_q),
    .fence_inflight_q(fence_inflight_q),
    .fence_stale_q   (fence_stale_q),
    .hd_remap_q      (hd_remap_q),
    .gnt_hdr         (gnt_hdr),
    .gnt_slot        (gnt_slot),
    .trk_ap_list     (trk_ap_list),
    .trk_ap_slot     (trk_ap_slot),
    .ap_link         (trk_ap_valid && !ap_empty && !ap_second),
    .ap_tail_slot    (lst_tail_q[trk_ap_list]),
    .ld_slot_q       (ld_slot_q)
);

bind rvr_inport_credit rvr_inport_credit_chk #(
    .BUF_FLITS(BUF_FLITS),
    .VCS      (VCS)
) u_credit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .crd_alloc_rsv_q(crd_alloc_rsv_q),
    .crd_alloc_sh_q (crd_alloc_sh_q),
    .crd_sh_size_q  (crd_sh_size_q),
    .crd_rsv_set_q  (crd_rsv_set_q),
    .crd_pend_q     (crd_pend_q),
    .crd_pkt_q      (crd_pkt_q)
);

bind rvr_inport_evtq rvr_inport_evtq_chk u_evtq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .evq_overflow(evq_overflow)
);

// class 0 order counts of one VC: nothing goes before it arrived, and the number in
// the switch never runs below zero, so a drop at the input is never counted early
module rvr_inport_order_chk #(
    parameter int CNT_BITS = 64,
    parameter int FLIGHT_BITS = 12,
    parameter int WAIT_BITS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [CNT_BITS-1:0] arrived_q,
    input logic [CNT_BITS-1:0] gone_q,
    input logic [FLIGHT_BITS-1:0] flight_q,
    input logic [WAIT_BITS-1:0] drop_wait_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_gone_le_arrived :
  assert property (gone_q <= arrived_q);

  a_flight_bound :
  assert property (flight_q < FLIGHT_BITS'(2048));

  a_wait_needs_flight :
  assert property (drop_wait_q != '0 |-> flight_q != '0);

  c_drop_waits :
  cover property (drop_wait_q != '0);

endmodule

bind rvr_inport_order_vc rvr_inport_order_chk #(
    .CNT_BITS   (FENCE_CNT_BITS),
    .FLIGHT_BITS(FLIGHT_BITS),
    .WAIT_BITS  (WAIT_BITS)
) u_order_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .arrived_q  (arrived_q),
    .gone_q     (gone_q),
    .flight_q   (flight_q),
    .drop_wait_q(drop_wait_q)
);
