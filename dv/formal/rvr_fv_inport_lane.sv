// Property wrapper for the row lane gate of the input port's list scheduler
module rvr_fv_inport_lane #(
    parameter integer RADIX = 4,
    parameter integer BUF_FLITS = 16
) (
    clk,
    rst_n,
    trk_ap_valid,
    trk_ap_list,
    trk_ap_slot,
    trk_ap_desc,
    trk_up_valid,
    trk_up_list,
    trk_up_desc,
    rf_rdata,
    rr_mark_valid,
    rr_mark_list,
    rr_rf_req,
    rr_rf_slot,
    rr_pop_valid,
    rr_pop_list,
    ev_link_valid,
    ev_link_vc,
    ev_link_prev,
    ev_link_new,
    ev_link_tail,
    ev_link_stomp,
    ev_link_crcbad,
    ev_link_cut,
    ev_cut_valid,
    ev_cut_slot,
    ev_bad_valid,
    ev_bad_slot,
    ev_bad_value,
    buf_force_valid,
    buf_force_bank,
    buf_keep_off,
    ing_wr_valid,
    rdo_valid_q,
    buf_copy_hit,
    buf_lk_next,
    buf_lk_nextv,
    buf_lk_tail,
    buf_lk_stomp,
    buf_lk_crcbad,
    buf_lk_cut,
    buf_lk_head_next,
    buf_lk_head_nextv,
    buf_lk_head_tail,
    buf_lk_head_stomp,
    buf_lk_head_crcbad,
    buf_lk_head_cut,
    lnk_usable,
    ord_segment_q,
    ord_gone_q,
    ses_opened_q,
    ses_pending_q,
    dep_c0,
    til_rcrd_valid,
    til_rcrd_vc,
    til_rcrd_pool
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  localparam integer NLISTS = VCS * (TILE_DIM + 1);
  localparam integer C0_BASE = VCS * TILE_DIM;
  localparam integer LIST_BITS = $clog2(NLISTS);
  localparam integer LANES = VCS * TILE_DIM;
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer KEY_BITS = TILE_BITS + RW_PHASE_BITS + HDR_CLASS_BITS;

  input wire clk;
  input wire rst_n;
  input wire trk_ap_valid;
  input wire [LIST_BITS-1:0] trk_ap_list;
  input wire [BUF_ADDR_BITS-1:0] trk_ap_slot;
  input wire [DESC_BITS-1:0] trk_ap_desc;
  input wire trk_up_valid;
  input wire [LIST_BITS-1:0] trk_up_list;
  input wire [DESC_BITS-1:0] trk_up_desc;
  input wire [DESC_BITS-1:0] rf_rdata;
  input wire rr_mark_valid;
  input wire [LIST_BITS-1:0] rr_mark_list;
  input wire rr_rf_req;
  input wire [BUF_ADDR_BITS-1:0] rr_rf_slot;
  input wire rr_pop_valid;
  input wire [LIST_BITS-1:0] rr_pop_list;
  input wire ev_link_valid;
  input wire [VC_BITS-1:0] ev_link_vc;
  input wire [BUF_ADDR_BITS-1:0] ev_link_prev;
  input wire [BUF_ADDR_BITS-1:0] ev_link_new;
  input wire ev_link_tail;
  input wire ev_link_stomp;
  input wire ev_link_crcbad;
  input wire ev_link_cut;
  input wire [VCS-1:0] ev_cut_valid;
  input wire [VCS*BUF_ADDR_BITS-1:0] ev_cut_slot;
  input wire ev_bad_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_bad_slot;
  input wire ev_bad_value;
  input wire buf_force_valid;
  input wire [1:0] buf_force_bank;
  input wire [BUF_BANKS-1:0] buf_keep_off;
  input wire ing_wr_valid;
  input wire rdo_valid_q;
  input wire buf_copy_hit;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  input wire buf_lk_nextv;
  input wire buf_lk_tail;
  input wire buf_lk_stomp;
  input wire buf_lk_crcbad;
  input wire buf_lk_cut;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_head_next;
  input wire buf_lk_head_nextv;
  input wire buf_lk_head_tail;
  input wire buf_lk_head_stomp;
  input wire buf_lk_head_crcbad;
  input wire buf_lk_head_cut;
  input wire [RADIX-1:0] lnk_usable;
  input wire [VCS*SEG_BITS-1:0] ord_segment_q;
  input wire [VCS*FENCE_CNT_BITS-1:0] ord_gone_q;
  input wire [SESSION_BITS-1:0] ses_opened_q;
  input wire [2:0] ses_pending_q;
  input wire [VCS*DEP_BITS-1:0] dep_c0;
  input wire [TILE_DIM-1:0] til_rcrd_valid;
  input wire [TILE_DIM*VC_BITS-1:0] til_rcrd_vc;
  input wire [TILE_DIM-1:0] til_rcrd_pool;

  wire lst_rr_cand_valid;
  wire [LIST_BITS-1:0] lst_rr_cand_list;
  wire lst_rd_hold;
  wire lst_out_valid_s5;
  wire lst_out_head_s5;
  wire lst_out_tail_s5;
  wire [TILE_BITS-1:0] lst_out_col_s5;
  wire [TILE_BITS-1:0] lst_out_orow_s5;
  wire [VC_BITS-1:0] lst_out_vc_s5;
  wire [RW_PHASE_BITS-1:0] lst_out_level_s5;
  wire [HDR_CLASS_BITS-1:0] lst_out_class_s5;

  rvr_inport_lists #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_ap_valid      (trk_ap_valid),
      .trk_ap_list       (trk_ap_list),
      .trk_ap_slot       (trk_ap_slot),
      .trk_ap_desc       (trk_ap_desc),
      .trk_up_valid      (trk_up_valid),
      .trk_up_list       (trk_up_list),
      .trk_up_desc       (trk_up_desc),
      .lst_rf_re         (),
      .lst_rf_raddr      (),
      .rf_rdata          (rf_rdata),
      .lst_rr_cand_valid (lst_rr_cand_valid),
      .lst_rr_cand_list  (lst_rr_cand_list),
      .lst_rr_cand_slot  (),
      .rr_mark_valid     (rr_mark_valid),
      .rr_mark_list      (rr_mark_list),
      .rr_rf_req         (rr_rf_req),
      .rr_rf_slot        (rr_rf_slot),
      .lst_rr_rf_ack     (),
      .rr_pop_valid      (rr_pop_valid),
      .rr_pop_list       (rr_pop_list),
      .lst_rr_pop_ack    (),
      .ev_link_valid     (ev_link_valid),
      .ev_link_vc        (ev_link_vc),
      .ev_link_prev      (ev_link_prev),
      .ev_link_new       (ev_link_new),
      .ev_link_tail      (ev_link_tail),
      .ev_link_stomp     (ev_link_stomp),
      .ev_link_crcbad    (ev_link_crcbad),
      .ev_link_cut       (ev_link_cut),
      .ev_cut_valid      (ev_cut_valid),
      .ev_cut_slot       (ev_cut_slot),
      .ev_bad_valid      (ev_bad_valid),
      .ev_bad_slot       (ev_bad_slot),
      .ev_bad_value      (ev_bad_value),
      .buf_force_valid   (buf_force_valid),
      .buf_force_bank    (buf_force_bank),
      .buf_keep_off      (buf_keep_off),
      .ing_wr_valid      (ing_wr_valid),
      .rdo_valid_q       (rdo_valid_q),
      .buf_copy_hit      (buf_copy_hit),
      .lst_rd_valid      (),
      .lst_rd_slot       (),
      .lst_rd_hold       (lst_rd_hold),
      .lst_rd_early      (),
      .lst_lk_slot       (),
      .buf_lk_next       (buf_lk_next),
      .buf_lk_nextv      (buf_lk_nextv),
      .buf_lk_tail       (buf_lk_tail),
      .buf_lk_stomp      (buf_lk_stomp),
      .buf_lk_crcbad     (buf_lk_crcbad),
      .buf_lk_cut        (buf_lk_cut),
      .lst_lk_head_slot  (),
      .buf_lk_head_next  (buf_lk_head_next),
      .buf_lk_head_nextv (buf_lk_head_nextv),
      .buf_lk_head_tail  (buf_lk_head_tail),
      .buf_lk_head_stomp (buf_lk_head_stomp),
      .buf_lk_head_crcbad(buf_lk_head_crcbad),
      .buf_lk_head_cut   (buf_lk_head_cut),
      .lst_free_valid    (),
      .lst_free_slot     (),
      .lnk_usable        (lnk_usable),
      .ord_segment_q     (ord_segment_q),
      .ord_gone_q        (ord_gone_q),
      .ses_opened_q      (ses_opened_q),
      .ses_pending_q     (ses_pending_q),
      .dep_c0            (dep_c0),
      .til_rcrd_valid    (til_rcrd_valid),
      .til_rcrd_vc       (til_rcrd_vc),
      .til_rcrd_pool     (til_rcrd_pool),
      .lst_out_valid_s5  (lst_out_valid_s5),
      .lst_out_fill_s5   (),
      .lst_out_head_s5   (lst_out_head_s5),
      .lst_out_tail_s5   (lst_out_tail_s5),
      .lst_out_stomp_s5  (),
      .lst_out_col_s5    (lst_out_col_s5),
      .lst_out_orow_s5   (lst_out_orow_s5),
      .lst_out_vc_s5     (lst_out_vc_s5),
      .lst_out_level_s5  (lst_out_level_s5),
      .lst_out_class_s5  (lst_out_class_s5),
      .lst_out_pool_s5   (),
      .lst_out_rw_s5     (),
      .lst_ret_valid_q   (),
      .lst_ret_pool_q    (),
      .lst_ret_vc_q      (),
      .lst_drop_valid_q  (),
      .lst_drop_vc_q     (),
      .lst_drop_c0_q     (),
      .lst_drop_fwd_q    (),
      .lst_drop_port_q   (),
      .lst_drop_epoch_q  (),
      .lst_evt_inc_q     ()
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // Input contract. The re-route engine marks only the candidate it is offered, pops
  // only a marked class 1-3 head and routes a marked class 0 head again in place. The
  // tracker appends to a list that exists, and no list holds more packets than the
  // buffer has slots.
  always @(*) begin
    if (rst_n) begin
      if (rr_mark_valid) assume (lst_rr_cand_valid && rr_mark_list == lst_rr_cand_list);
      if (rr_pop_valid) assume (rr_pop_list < C0_BASE && dut.hd_rr_q[rr_pop_list]);
      if (trk_up_valid) begin
        assume (trk_up_list >= C0_BASE && trk_up_list < NLISTS && dut.hd_rr_q[trk_up_list]);
      end
      if (trk_ap_valid) begin
        assume (trk_ap_list < NLISTS && dut.lst_count_q[trk_ap_list] < BUF_FLITS);
      end
    end
  end

  // Row bus ghost. A flit leaves the read register in a cycle without a hold, and in
  // that order it reaches the row bus. The ghost keeps per (VC, column) lane whether a
  // packet is open and its output row, level and class.
  wire out_sent = lst_out_valid_s5 && !lst_rd_hold;
  wire [VC_BITS+TILE_BITS-1:0] out_lane = {lst_out_vc_s5, lst_out_col_s5};
  wire [KEY_BITS-1:0] out_key = {lst_out_orow_s5, lst_out_level_s5, lst_out_class_s5};
  reg [LANES-1:0] open_q;
  reg [KEY_BITS-1:0] key_q[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {LANES{1'b0}};
    end else if (out_sent) begin
      open_q[out_lane] <= !lst_out_tail_s5;
    end
  end

  always @(posedge clk) begin
    if (out_sent && lst_out_head_s5) key_q[out_lane] <= out_key;
  end

  // properties on the row bus
  always @(*) begin
    if (rst_n && out_sent) begin
      if (lst_out_head_s5) begin
        assert (!open_q[out_lane]);
      end else begin
        assert (open_q[out_lane]);
        assert (key_q[out_lane] == out_key);
      end
    end
  end

  // Open packets of the lists. Lane v * TILE_DIM + c is also the number of the class
  // 1-3 list of VC v toward column c, and the class 0 list of v joins it while its
  // head is for column c.
  wire [NLISTS-1:0] list_open = dut.rd_started_q & ~dut.lst_disc;
  reg [LANES-1:0] open_c123;
  reg [LANES-1:0] open_c0;
  reg [KEY_BITS-1:0] list_key[0:NLISTS-1];
  reg [KEY_BITS-1:0] open_key[0:LANES-1];
  reg [LANES-1:0] pend;
  integer l;
  integer n;

  always @(*) begin
    for (l = 0; l < NLISTS; l = l + 1) begin
      list_key[l] = {dut.hd_port_q[l][PORT_BITS-1:TILE_BITS], dut.hd_level_q[l], dut.hd_class_q[l]};
    end
    for (n = 0; n < LANES; n = n + 1) begin
      open_c123[n] = list_open[n];
      open_c0[n] = list_open[C0_BASE+n/TILE_DIM] &&
          dut.hd_port_q[C0_BASE+n/TILE_DIM][TILE_BITS-1:0] == n % TILE_DIM;
      open_key[n] = open_c123[n] ? list_key[n] : list_key[C0_BASE+n/TILE_DIM];
      pend[n] = lst_out_valid_s5 && out_lane == n;
    end
  end

  // The gate: at most one open packet per lane among the lists.
  always @(*) begin
    if (rst_n) begin
      for (n = 0; n < LANES; n = n + 1) assert (!(open_c123[n] && open_c0[n]));
    end
  end

  // Helper invariants. A started list holds a packet, and a marked head has not
  // started. The flit in the read register belongs to the lane's open list unless it
  // is a tail, and the ghost after that flit matches the lists.
  always @(*) begin
    if (rst_n) begin
      if (lst_out_valid_s5) assert (lst_out_vc_s5 < VCS);
      for (l = 0; l < NLISTS; l = l + 1) begin
        if (dut.rd_started_q[l]) assert (dut.lst_count_q[l] != 0);
        if (dut.hd_rr_q[l]) assert (!dut.rd_started_q[l]);
      end
      for (n = 0; n < LANES; n = n + 1) begin
        if (pend[n]) begin
          if (lst_out_head_s5) begin
            assert (!open_q[n]);
          end else begin
            assert (open_q[n]);
            assert (key_q[n] == out_key);
          end
          if (lst_out_tail_s5) begin
            assert (!open_c123[n] && !open_c0[n]);
          end else begin
            assert (open_c123[n] || open_c0[n]);
            assert (open_key[n] == out_key);
          end
        end else begin
          assert (open_q[n] == (open_c123[n] || open_c0[n]));
          if (open_q[n]) assert (key_q[n] == open_key[n]);
        end
      end
    end
  end

  // Reachability. A header otherwise ready waits on the gate, in either kind of list,
  // while the other list's body flits leave, and a header that waited is granted for
  // the row lane, not as a discard, once the other list's packet has ended.
  wire [NLISTS-1:0] gate_held;
  reg [NLISTS-1:0] gate_held_q;
  genvar g;

  generate
    for (g = 0; g < NLISTS; g = g + 1) begin : g_held
      wire ready = dut.g_list[g].u_list.list_active && dut.g_list[g].u_list.session_open &&
          !dut.rd_started_q[g] && !dut.lst_disc[g] && dut.g_list[g].u_list.hd_usable_q &&
          dut.g_list[g].u_list.fence_open && (dut.lst_rsv_ok[g] || dut.g_list[g].u_list.sh_ok) &&
          !buf_keep_off[dut.rd_slot_q[g][BUF_ADDR_BITS-1-:2]];
      assign gate_held[g] = ready && !dut.g_list[g].list_lane;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_held_q <= {NLISTS{1'b0}};
    else gate_held_q <= gate_held;
  end

  // lanes with a header held, and a body flit sent on one of them
  reg [LANES-1:0] held_lane;

  always @(*) begin
    for (n = 0; n < LANES; n = n + 1) begin
      held_lane[n] = gate_held[n] || (gate_held[C0_BASE+n/TILE_DIM] &&
          dut.hd_port_q[C0_BASE+n/TILE_DIM][TILE_BITS-1:0] == n % TILE_DIM);
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (|gate_held[C0_BASE+:VCS]);
      cover (|gate_held[C0_BASE-1:0]);
      cover (out_sent && !lst_out_head_s5 && held_lane[out_lane]);
      cover (|(gate_held_q[C0_BASE+:VCS] & dut.gnt_onehot[C0_BASE+:VCS] & ~dut.lst_disc[C0_BASE+:VCS]));
      cover (|(gate_held_q[C0_BASE-1:0] & dut.gnt_onehot[C0_BASE-1:0] & ~dut.lst_disc[C0_BASE-1:0]));
    end
  end

endmodule
