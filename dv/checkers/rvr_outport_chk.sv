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
    input wire [9:0] ds_shared,
    input wire [11:0] ds_rsv,
    input wire crd_excess_q,
    input wire [12*9-1:0] rsv_fit,
    input wire [12*9-1:0] rsv_fit_one,
    input wire [12*9-1:0] rsv_fit_read,
    input wire [8:0] shr_fit,

    // registered head view and holds
    input wire [TILE_DIM*12-1:0] hq_valid_q,
    input wire [TILE_DIM*12-1:0] hq_first_q,
    input wire [TILE_DIM*12-1:0] hq_last_q,
    input wire [TILE_DIM*48-1:0] hq_len_q,
    input wire [TILE_DIM*12-1:0] head_last,
    input wire [TILE_DIM*48-1:0] head_len,
    input wire [11:0] hold_in_q,
    input wire [TILE_DIM*48-1:0] second_len_flat,
    input wire [12*12-1:0] map_hot_q,
    input wire [12*12-1:0] map_in_q,

    // grant cycle
    input wire [TILE_DIM*12-1:0] win_sel,
    input wire [11:0] win_ql_next,
    input wire wait_commit,
    input wire hand_commit,
    input wire live_commit,
    input wire [TILE_DIM*12-1:0] follow,

    // winner register and its decode in the write cycle
    input wire [TILE_DIM*12-1:0] win_sel_q,
    input wire [11:0] win_ql_q,
    input wire [11:0] win_rsv_ql_q,
    input wire [9:0] win_shr_shift_q,
    input wire [11:0] pending_vc,
    input wire [11:0] take_rsv_vc,
    input wire take_shr,
    input wire [3:0] take_len,

    // VC ownership, registered and merged with the pending grant, and picks
    input wire [11:0] vc_busy_q,
    input wire [11:0] vc_busy,
    input wire [11:0] vc_last,
    input wire [11:0] vc_ending,
    input wire [12*ROW_BITS-1:0] vc_row,
    input wire [12*4-1:0] vc_ql,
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

  wire commit = |win_sel;
  wire win_any = |win_sel_q;
  logic [3:0] take_vc;

  always_comb begin
    take_vc = '0;
    for (int k = 0; k < VCS; k++) if (take_rsv_vc[k]) take_vc = 4'(k);
  end

  wire take_valid = (|take_rsv_vc) || take_shr;

  // no grant to a queue whose hold is up in the allocator's input copy
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (win_ql_next & hold_in_q) == '0);

  // Winner register: one-hot or zero, its (class, level) and pool folded from it, and
  // one VC decoded from it
  logic [11:0] win_fold;

  always_comb begin
    win_fold = '0;
    for (int i = 0; i < TILE_DIM * 12; i++) if (win_sel_q[i]) win_fold[i%12] = 1'b1;
  end

  a_winner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(win_sel_q) && win_ql_q == win_fold && (win_rsv_ql_q & ~win_ql_q) == '0 &&
      $onehot(win_shr_shift_q) && $onehot0(pending_vc) && (|pending_vc) == win_any &&
      !((|win_rsv_ql_q) && take_shr));

  // A pending VC is not busy in its registers, so the merged view is a select.
  a_pending_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_vc & vc_busy_q) == '0);

  // The winner queue's registered head in the write cycle is the granted header. The
  // length granted is that of the entry behind the tail for a follow-on, the live head
  // for an arrival and the registered head otherwise.
  int grant_len;
  int win_index;
  int win_index_q;

  always_comb begin
    win_index = 0;
    for (int i = 0; i < TILE_DIM * 12; i++) if (win_sel[i]) win_index = i;
    win_index_q = 0;
    for (int i = 0; i < TILE_DIM * 12; i++) if (win_sel_q[i]) win_index_q = i;
    grant_len = follow[win_index] ? int'(second_len_flat[win_index*4+:4]) :
        live_commit ? int'(head_len[win_index*4+:4]) : int'(hq_len_q[win_index*4+:4]);
  end

  a_pending_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_any |-> hq_valid_q[win_index_q] && hq_first_q[win_index_q] &&
      hq_len_q[win_index_q*4+:4] == take_len && int'(take_len) == grant_len_d);
  // A pending VC ends in its write cycle only when its packet has one flit, so no
  // request reads the one-flit vector of a longer pending packet. Its header is then
  // also a tail.
  a_pending_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pending_vc & vc_ending) != '0 |-> take_len == 4'd1 && hq_last_q[win_index_q]);

  // The VC written in the write cycle is the VC the grant tested: the VC whose tail was
  // picked for a handoff, the VC the queue owned for a follow-on, and the VC of the
  // second or the input copy of the map for a waiting header or an arrival.
  logic [11:0] owned_vc;
  logic [11:0] tested_vc;

  always_comb begin
    for (int v2 = 0; v2 < VCS; v2++) begin
      owned_vc[v2] = vc_busy[v2] &&
          int'(vc_row[v2*ROW_BITS+:ROW_BITS]) == win_index / 12 &&
          int'(vc_ql[v2*4+:4]) == win_index % 12;
    end
    tested_vc = hand_commit ? (pick_gnt & vc_last) :
        wait_commit ? map_hot_q[(win_index%12)*12+:12] : map_in_q[(win_index%12)*12+:12];
  end

  // values of the grant cycle for the write-cycle checks
  logic commit_d;
  logic follow_commit_d;
  int grant_len_d;
  logic [11:0] tested_vc_d;
  logic [11:0] owned_vc_d;
  logic [11:0] vc_open_d;
  logic [9:0] shr_crd_d;
  logic link_d;

  always @(posedge clk) begin
    commit_d <= commit;
    follow_commit_d <= commit && hand_commit && follow[win_index];
    grant_len_d <= grant_len;
    tested_vc_d <= tested_vc;
    owned_vc_d <= owned_vc;
    vc_open_d <= vc_busy & ~(pick_gnt & vc_last);
    shr_crd_d <= shr_crd_q;
    link_d <= link_up_q;
  end

  a_pending_vc :
  assert property (@(posedge clk) disable iff (!rst_n) commit_d |-> pending_vc == tested_vc_d);
  a_follow_vc :
  assert property (@(posedge clk) disable iff (!rst_n) follow_commit_d |-> pending_vc == owned_vc_d);

  // Every fit that a request reads is a compare of the held credits: the shared pool,
  // each reserved pool that the pending grant did not take from, and the pending
  // reserved pool of a 1-flit packet through the one-flit vector.
  for (genvar f = 0; f < 9; f++) begin : g_fit
    a_shr_fit :
    assert property (@(posedge clk) disable iff (!rst_n) shr_fit[f] == (shr_crd_q >= f + 1));
    for (genvar v2 = 0; v2 < VCS; v2++) begin : g_vc
      a_rsv_fit :
      assert property (@(posedge clk) disable iff (!rst_n)
          !take_rsv_vc[v2] || take_len == 4'd1 |->
          rsv_fit_read[v2*9+f] == (rsv_crd_q[v2*10+:10] >= f + 1));
      a_rsv_fit_plain :
      assert property (@(posedge clk) disable iff (!rst_n)
          !take_rsv_vc[v2] |-> rsv_fit[v2*9+f] == (rsv_crd_q[v2*10+:10] >= f + 1));
      a_rsv_fit_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          take_rsv_vc[v2] && take_len == 4'd1 |->
          rsv_fit_one[v2*9+f] == (rsv_crd_q[v2*10+:10] >= f + 1));
    end
  end

  // Each take in the write cycle was covered by the credits held in its grant cycle.
  logic [12*10-1:0] rsv_crd_d;

  always @(posedge clk) rsv_crd_d <= rsv_crd_q;

  a_take_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
      |take_rsv_vc |-> rsv_crd_d[take_vc*10+:10] >= take_len);
  a_take_shr :
  assert property (@(posedge clk) disable iff (!rst_n) take_shr |-> shr_crd_d >= take_len);
  a_take_link :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> link_d);
  // Counters stay within what the next input can give, and a message that would go
  // beyond it after the take of the grant in its cycle is reported as an excess. That
  // take is in the winner register one cycle later, so the message and the credits of
  // its cycle are kept here and compared then. The limits only change while the link
  // is disabled, so they are taken as constant here.
  logic msg_valid_d;
  logic [3:0] msg_vc_d;
  logic msg_pool_d;
  logic [9:0] msg_count_d;
  logic [9:0] msg_rsv_held_d;
  logic [9:0] msg_shr_held_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_d <= 1'b0;
      msg_vc_d <= '0;
      msg_pool_d <= 1'b0;
      msg_count_d <= '0;
      msg_rsv_held_d <= '0;
      msg_shr_held_d <= '0;
    end else begin
      msg_valid_d <= link_up_q && crd_valid_q;
      msg_vc_d <= crd_vc_q;
      msg_pool_d <= crd_pool_q;
      msg_count_d <= crd_count_q;
      msg_rsv_held_d <= (crd_vc_q < VCS) ? rsv_crd_q[crd_vc_q*10+:10] : '0;
      msg_shr_held_d <= shr_crd_q;
    end
  end

  wire [10:0] rsv_sum = {1'b0, msg_rsv_held_d} + {1'b0, msg_count_d} -
      ((msg_vc_d < VCS && take_rsv_vc[msg_vc_d]) ? {7'd0, take_len} : 11'd0);
  wire [10:0] shr_sum = {1'b0, msg_shr_held_d} + {1'b0, msg_count_d} -
      (take_shr ? {7'd0, take_len} : 11'd0);
  wire [10:0] rsv_limit = (msg_vc_d < VCS && ds_rsv[msg_vc_d]) ? 11'd9 : 11'd0;
  wire excess_now = msg_valid_d &&
      ((msg_pool_d == 1'b0) ? (rsv_sum > rsv_limit) : (shr_sum > {1'b0, ds_shared}));

  for (genvar v = 0; v < VCS; v++) begin : g_rsv_limit
    a_rsv_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_crd_q[v*10+:10] <= (ds_rsv[v] ? 10'd9 : 10'd0));
  end
  a_shr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) shr_crd_q <= ds_shared);
  // An excess is reported two cycles after its message is added, one after the take of
  // the grant in the message's cycle is in the winner register.
  a_excess_reported :
  assert property (@(posedge clk) disable iff (!rst_n) excess_now |-> ##1 crd_excess_q);
  logic excess_d;

  always @(posedge clk) excess_d <= excess_now;

  a_excess_only_then :
  assert property (@(posedge clk) disable iff (!rst_n) crd_excess_q |-> excess_d);
  a_zero_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_up_q
  ) |-> rsv_crd_q == '0 && shr_crd_q == '0);

  // One packet per VC, granted only a VC that was free in the merged view or whose tail
  // was picked in the grant cycle, and one packet per queue.
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_any |-> (vc_open_d & pending_vc) == '0);
  a_owners :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      queue_active_q
  ) == $countones(
      vc_busy_q | pending_vc
  ));
  a_pick_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_gnt & ~vc_busy) == '0);

  // Per VC: the picked flits form whole packets from the owner queue and the packet
  // has exactly the length taken at grant. A packet that loses a flit to a link-down
  // loses every later flit and is counted once, at its tail.
  integer v;
  reg [3:0] granted_len[VCS];
  reg [3:0] picked[VCS];
  reg dropped[VCS];
  reg evt_due;
  reg [3:0] len_now;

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
        len_now = pending_vc[v] ? take_len : granted_len[v];
        if (pending_vc[v]) begin
          a_len_fresh : assert (picked[v] == 0);
          granted_len[v] <= take_len;
        end
        if (pick_gnt[v]) begin
          a_head_first :
          assert ((picked[v] == 0) == head_first[vc_row[v*ROW_BITS+:ROW_BITS]*12+vc_ql[v*4+:4]]);
          a_not_past_len : assert (picked[v] < len_now);
          a_tail_at_len : assert (vc_last[v] == (picked[v] + 1 == len_now));
          picked[v] <= vc_last[v] ? '0 : picked[v] + 1'b1;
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
    .ds_shared(cfg_ds_shared),
    .ds_rsv(cfg_ds_rsv),
    .crd_excess_q(out_crd_excess_q),
    .rsv_fit(out_rsv_fit),
    .rsv_fit_one(out_rsv_fit_one),
    .rsv_fit_read(u_vcstate.rsv_fit),
    .shr_fit(out_shr_fit),
    .hq_valid_q(u_vcalloc.hq_valid_q),
    .hq_first_q(u_vcalloc.hq_first_q),
    .hq_last_q(u_vcalloc.hq_last_q),
    .hq_len_q(u_vcalloc.hq_len_q),
    .head_last(out_head_last),
    .head_len(out_head_len),
    .hold_in_q(u_vcalloc.hold_in_q),
    .second_len_flat(out_second_len),
    .map_hot_q(u_vcalloc.map_hot_q),
    .map_in_q(u_vcalloc.map_in_q),
    .win_sel(u_vcalloc.win_sel),
    .win_ql_next(u_vcalloc.win_ql_next),
    .wait_commit(u_vcalloc.wait_commit),
    .hand_commit(u_vcalloc.hand_commit),
    .live_commit(u_vcalloc.live_commit),
    .follow(u_vcalloc.follow),
    .win_sel_q(u_vcalloc.win_sel_q),
    .win_ql_q(u_vcalloc.win_ql_q),
    .win_rsv_ql_q(u_vcalloc.win_rsv_ql_q),
    .win_shr_shift_q(out_win_shr_shift_q),
    .pending_vc(u_vcstate.pending_vc),
    .take_rsv_vc(out_take_rsv_vc),
    .take_shr(out_take_shr),
    .take_len(out_take_len),
    .vc_busy_q(u_vcstate.out_vc_busy_q),
    .vc_busy(u_vcstate.vc_busy),
    .vc_last(u_vcstate.out_vc_last),
    .vc_ending(u_vcstate.vc_ending),
    .vc_row(out_vc_row),
    .vc_ql(out_vc_ql),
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
