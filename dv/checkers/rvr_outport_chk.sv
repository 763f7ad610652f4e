// Bound checker for rvr_outport
module rvr_outport_chk #(
    parameter integer TILE_DIM = 8,
    parameter integer ROW_BITS = 3
) (
    input wire clk,
    input wire rst_n,

    // column channels and pops
    input wire [TILE_DIM-1:0] til_col_valid_s8,
    input wire [TILE_DIM*4-1:0] til_col_ql_s8,
    input wire [TILE_DIM-1:0] til_col_head_s8,
    input wire [TILE_DIM*512-1:0] til_col_data_s8,
    input wire [TILE_DIM*12-1:0] head_valid,
    input wire [TILE_DIM-1:0] pop_valid,
    input wire [TILE_DIM*4-1:0] pop_ql,
    input wire [TILE_DIM-1:0] pool_valid,
    input wire [TILE_DIM-1:0] ccrd_valid,
    input wire [47:0] cfg_vc_map,

    // credits
    input wire link_up_q,
    input wire crd_valid_q,
    input wire [3:0] crd_vc_q,
    input wire crd_pool_q,
    input wire [9:0] crd_count_q,
    input wire [12*10-1:0] rsv_crd_q,
    input wire [9:0] shr_crd_q,
    input wire take_valid,
    input wire [3:0] take_vc,
    input wire take_pool,
    input wire [3:0] take_len,
    input wire [9:0] ds_shared,
    input wire [11:0] ds_rsv,
    input wire crd_excess_q,
    input wire [12*9-1:0] rsv_fit,
    input wire [8:0] shr_fit,

    // registered head view and holds
    input wire [TILE_DIM*12-1:0] hq_valid_q,
    input wire [TILE_DIM*12-1:0] hq_first_q,
    input wire [TILE_DIM*12-1:0] hq_last_q,
    input wire [TILE_DIM*48-1:0] hq_len_q,
    input wire [TILE_DIM*12-1:0] head_last,
    input wire [TILE_DIM*48-1:0] head_len,
    input wire [11:0] hold_ql,
    input wire [3:0] win_ql,

    // allocation and picks
    input wire commit,
    input wire [11:0] vc_busy_q,
    input wire [11:0] vc_last,
    input wire [11:0] vc_drop_q,
    input wire [12*ROW_BITS-1:0] vc_row_q,
    input wire [12*4-1:0] vc_ql_q,
    input wire [TILE_DIM*12-1:0] queue_active_q,
    input wire [11:0] pick_gnt,
    input wire [TILE_DIM*12-1:0] head_first,
    input wire pick_valid_s10,
    input wire [3:0] pick_vc_s10,
    input wire sel_tail,
    input wire flit_send,

    // results
    input wire evt_valid_q,
    input wire dep_valid_q
);

  localparam integer VCS = 12;
  localparam integer MAX_PKT = 9;

  // inputs in range
  genvar r;
  generate
    for (r = 0; r < TILE_DIM; r++) begin : g_row
      a_ql_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          til_col_valid_s8[r] |-> til_col_ql_s8[r*4+:4] < VCS);
      a_len_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          til_col_valid_s8[r] && til_col_head_s8[r] |->
          til_col_data_s8[r*512+22+:4] >= 1 && til_col_data_s8[r*512+22+:4] <= MAX_PKT);
      a_pop_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          pop_valid[r] |-> head_valid[r*12+pop_ql[r*4+:4]]);
      a_credit_per_pop :
      assert property (@(posedge clk) disable iff (!rst_n) ccrd_valid[r] == $past(pop_valid[r], 2));
      a_pool_out :
      assert property (@(posedge clk) disable iff (!rst_n) pool_valid[r] == $past(pop_valid[r]));
    end
  endgenerate

  genvar q;
  generate
    for (q = 0; q < VCS; q++) begin : g_map
      a_map_range :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_vc_map[q*4+:4] < VCS);
    end
  endgenerate

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_valid));

  // The registered head view is the pool's head whenever it is valid, and a head
  // the view does not hold yet is a flit written in this cycle.
  for (genvar i = 0; i < TILE_DIM * 12; i++) begin : g_head_view
    a_view_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        hq_valid_q[i] |-> head_valid[i] && hq_first_q[i] == head_first[i] &&
        hq_last_q[i] == head_last[i] && hq_len_q[i*4+:4] == head_len[i*4+:4]);
    a_view_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[i] && !hq_valid_q[i] |->
        til_col_valid_s8[i/12] && til_col_ql_s8[(i/12)*4+:4] == i % 12);
  end
  for (genvar p2 = 0; p2 < TILE_DIM; p2++) begin : g_pop_stored
    a_pop_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid[p2] |-> hq_valid_q[p2*12+pop_ql[p2*4+:4]]);
  end

  // no grant to a queue whose hold is up
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !hold_ql[win_ql]);

  // every fit bit is exactly a compare of the held credits
  for (genvar f = 0; f < 9; f++) begin : g_fit
    a_shr_fit :
    assert property (@(posedge clk) disable iff (!rst_n) shr_fit[f] == (shr_crd_q >= f + 1));
    for (genvar v2 = 0; v2 < VCS; v2++) begin : g_vc
      a_rsv_fit :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsv_fit[v2*9+f] == (rsv_crd_q[v2*10+:10] >= f + 1));
    end
  end

  // credits never negative and never wrap
  a_take_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && take_pool == 1'b0 |-> rsv_crd_q[take_vc*10+:10] >= take_len);
  a_take_shr :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && take_pool == 1'b1 |-> shr_crd_q >= take_len);
  a_take_link :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> link_up_q);
  // Counters stay within what the next input can give, and a message that would go
  // beyond it is reported as an excess in the next cycle. The limits only change
  // while the link is disabled, so they are taken as constant here.
  wire [10:0] rsv_sum = {1'b0, rsv_crd_q[crd_vc_q*10+:10]} + {1'b0, crd_count_q} -
      ((take_valid && take_pool == 1'b0 && take_vc == crd_vc_q) ? {7'd0, take_len} : 11'd0);
  wire [10:0] shr_sum = {1'b0, shr_crd_q} + {1'b0, crd_count_q} -
      ((take_valid && take_pool == 1'b1) ? {7'd0, take_len} : 11'd0);
  wire [10:0] rsv_limit = (crd_vc_q < VCS && ds_rsv[crd_vc_q]) ? 11'd9 : 11'd0;
  wire excess_now = link_up_q && crd_valid_q &&
      ((crd_pool_q == 1'b0) ? (rsv_sum > rsv_limit) : (shr_sum > {1'b0, ds_shared}));

  for (genvar v = 0; v < VCS; v++) begin : g_rsv_limit
    a_rsv_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_crd_q[v*10+:10] <= (ds_rsv[v] ? 10'd9 : 10'd0));
  end
  a_shr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) shr_crd_q <= ds_shared);
  // An excess is reported two cycles after its message is added, because the take
  // of the grant in that cycle is known only one cycle later.
  a_excess_reported :
  assert property (@(posedge clk) disable iff (!rst_n) excess_now |-> ##2 crd_excess_q);
  a_excess_only_then :
  assert property (@(posedge clk) disable iff (!rst_n) crd_excess_q |-> $past(excess_now, 2));
  a_zero_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_up_q
  ) |-> rsv_crd_q == '0 && shr_crd_q == '0);

  // one grant per VC at a time, one packet per queue
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> !vc_busy_q[take_vc] || (pick_gnt[take_vc] && vc_last[take_vc]));
  a_owners :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      queue_active_q
  ) == $countones(
      vc_busy_q
  ));
  a_pick_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_gnt & ~vc_busy_q) == '0);

  // Per VC: the picked flits form whole packets from the owner queue and the packet
  // has exactly the length taken at grant. A packet that loses a flit to a link-down
  // loses every later flit and is counted once, at its tail.
  integer v;
  reg [3:0] granted_len[VCS];
  reg [3:0] picked[VCS];
  reg dropped[VCS];
  reg evt_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VCS; v++) begin
        granted_len[v] <= '0;
        picked[v] <= '0;
        dropped[v] <= 1'b0;
      end
      evt_due <= 1'b0;
    end else begin
      for (v = 0; v < VCS; v++) begin
        if (pick_gnt[v]) begin
          a_head_first :
          assert ((picked[v] == 0) == head_first[vc_row_q[v*ROW_BITS+:ROW_BITS]*12+vc_ql_q[v*4+:4]]);
          a_not_past_len : assert (picked[v] < granted_len[v]);
          a_tail_at_len : assert (vc_last[v] == (picked[v] + 1 == granted_len[v]));
          picked[v] <= vc_last[v] ? '0 : picked[v] + 1'b1;
        end
        if (commit && take_vc == v) begin
          a_len_fresh : assert (picked[v] == 0 || (pick_gnt[v] && vc_last[v]));
          granted_len[v] <= take_len;
        end
      end

      a_evt_once : assert (evt_valid_q == evt_due);
      evt_due <= pick_valid_s10 && sel_tail && !flit_send;
      if (pick_valid_s10) begin
        a_no_resume : assert (!(dropped[pick_vc_s10] && flit_send));
        dropped[pick_vc_s10] <= !sel_tail && (dropped[pick_vc_s10] || !flit_send);
      end
    end
  end

  a_dep_with_evt :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid_q |-> dep_valid_q);

endmodule

bind rvr_outport rvr_outport_chk #(
    .TILE_DIM(TILE_DIM),
    .ROW_BITS(ROW_BITS)
) u_rvr_outport_chk (
    .clk(clk),
    .rst_n(rst_n),
    .til_col_valid_s8(til_col_valid_s8),
    .til_col_ql_s8(til_col_ql_s8),
    .til_col_head_s8(til_col_head_s8),
    .til_col_data_s8(til_col_data_s8),
    .head_valid(out_head_valid),
    .pop_valid(out_pop_valid),
    .pop_ql(out_pop_ql),
    .pool_valid(out_pool_valid),
    .ccrd_valid(out_ccrd_valid_q),
    .cfg_vc_map(cfg_vc_map),
    .link_up_q(out_link_up_q),
    .crd_valid_q(u_credit.out_crd_valid_q),
    .crd_vc_q(u_credit.out_crd_vc_q),
    .crd_pool_q(u_credit.out_crd_pool_q),
    .crd_count_q(u_credit.out_crd_count_q),
    .rsv_crd_q(out_rsv_crd),
    .shr_crd_q(out_shr_crd),
    .take_valid(u_vcalloc.commit && out_link_up_q),
    .take_vc(u_vcalloc.win_vc),
    .take_pool(u_vcalloc.win_pool),
    .take_len(u_vcalloc.win_len),
    .ds_shared(cfg_ds_shared),
    .ds_rsv(cfg_ds_rsv),
    .crd_excess_q(out_crd_excess_q),
    .rsv_fit(out_rsv_fit),
    .shr_fit(out_shr_fit),
    .hq_valid_q(u_vcalloc.hq_valid_q),
    .hq_first_q(u_vcalloc.hq_first_q),
    .hq_last_q(u_vcalloc.hq_last_q),
    .hq_len_q(u_vcalloc.hq_len_q),
    .head_last(out_head_last),
    .head_len(out_head_len),
    .hold_ql(rcf_hold_ql),
    .win_ql(u_vcalloc.win_ql),
    .commit(u_vcalloc.commit),
    .vc_busy_q(u_vcalloc.out_vc_busy_q),
    .vc_last(u_vcalloc.out_vc_last),
    .vc_drop_q(out_vc_drop_q),
    .vc_row_q(out_vc_row_q),
    .vc_ql_q(out_vc_ql_q),
    .queue_active_q(u_vcalloc.queue_active_q),
    .pick_gnt(out_pick_gnt),
    .head_first(out_head_first),
    .pick_valid_s10(u_xmit.pick_valid_s10),
    .pick_vc_s10(u_xmit.pick_vc_s10),
    .sel_tail(u_xmit.sel_tail),
    .flit_send(u_xmit.flit_send),
    .evt_valid_q(out_evt_valid_q),
    .dep_valid_q(out_dep_valid_q)
);
