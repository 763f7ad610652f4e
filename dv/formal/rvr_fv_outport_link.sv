// Property wrapper for the output port without its column pools: whole packets on
// every link VC and pops only from queues that hold a flit
module rvr_fv_outport_link #(
    parameter integer TILE_DIM = 2
) (
    clk,
    rst_n,
    out_head_valid,
    out_head_first,
    out_head_last,
    out_head_len,
    out_second_valid,
    out_second_first,
    out_second_last,
    out_second_len,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_link_up,
    cfg_vc_map,
    rcf_hold,
    out_fence_mark,
    out_fence_mark_vc
);

  `include "rvr_defs.vh"

  localparam integer TILE_BITS = (TILE_DIM > 1) ? $clog2(TILE_DIM) : 1;
  localparam integer PORT_BITS = 2 * TILE_BITS;
  localparam integer QL_BITS = 4;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer REQS = TILE_DIM * QUEUES;

  input wire clk;
  input wire rst_n;

  // column pool queue heads, index row*QUEUES + ql
  input wire [REQS-1:0] out_head_valid;
  input wire [REQS-1:0] out_head_first;
  input wire [REQS-1:0] out_head_last;
  input wire [REQS*LEN_BITS-1:0] out_head_len;
  input wire [REQS-1:0] out_second_valid;
  input wire [REQS-1:0] out_second_first;
  input wire [REQS-1:0] out_second_last;
  input wire [REQS*LEN_BITS-1:0] out_second_len;

  // credit channel, link state and map
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;
  input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire rvr_link_up;
  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;

  // remap hold and fence marks, free
  input wire [QUEUES-1:0] rcf_hold;
  input wire [LEVELS-1:0] out_fence_mark;
  input wire [LEVELS*VC_BITS-1:0] out_fence_mark_vc;

  // units of rvr_outport, connected as there
  wire out_link_up_q;
  wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  wire [VCS*MAX_PKT-1:0] out_rsv_fit_one;
  wire [MAX_PKT-1:0] out_shr_fit;
  wire [VCS-1:0] out_take_rsv_vc;
  wire out_take_shr;
  wire [LEN_BITS-1:0] out_take_len;
  wire [MAX_PKT:0] out_win_shr_shift_q;
  wire [VCS-1:0] out_pick_gnt;
  wire [VCS*TILE_BITS-1:0] out_vc_row;
  wire [VCS*QL_BITS-1:0] out_vc_ql;
  wire [VCS-1:0] out_vc_pool;
  wire [VCS-1:0] out_vc_drop;
  wire [VCS-1:0] out_vc_fence;
  wire [VCS*VC_BITS-1:0] out_vc_fence_vc;
  wire [VCS-1:0] out_vc_ready;
  wire [TILE_DIM-1:0] out_pop_valid;
  wire [TILE_DIM*QL_BITS-1:0] out_pop_ql;
  wire flit_valid;
  wire [VC_BITS-1:0] flit_vc;
  wire flit_head;
  wire flit_tail;

  rvr_outport_credit u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_link_up(rvr_link_up),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .rvr_out_crd_count(rvr_out_crd_count),
      .rvr_out_vc_empty({VCS{1'b0}}),
      .out_take_rsv_vc(out_take_rsv_vc),
      .out_take_shr(out_take_shr),
      .out_take_len(out_take_len),
      .out_win_shr_shift_q(out_win_shr_shift_q),
      .cfg_ds_shared(10'd20),
      .cfg_ds_rsv({VCS{1'b1}}),
      .out_crd_excess_q(),
      .out_link_up_q(out_link_up_q),
      .out_rsv_crd(),
      .out_shr_crd(),
      .out_rsv_fit(out_rsv_fit),
      .out_rsv_fit_one(out_rsv_fit_one),
      .out_shr_fit(out_shr_fit),
      .out_vc_empty_q()
  );

  // allocator and VC state, connected as in rvr_outport
  wire [QUEUES-1:0] out_qr_free;
  wire [QUEUES-1:0] out_qr_ending;
  wire [QUEUES-1:0] out_qr_tail_pick;
  wire [QUEUES*MAX_PKT-1:0] out_qr_rsv_fit;
  wire [QUEUES-1:0] out_ql_free;
  wire [QUEUES-1:0] out_ql_cover_max;
  wire [QUEUES*MAX_PKT-1:0] out_ql_rsv_fit;
  wire [REQS-1:0] out_owns_ending;
  wire out_tail_picked;
  wire [TILE_BITS-1:0] out_pick_row;
  wire [QL_BITS-1:0] out_pick_ql;
  wire [REQS-1:0] out_win_sel_q;
  wire [QUEUES-1:0] out_win_ql_q;
  wire [QUEUES-1:0] out_win_rsv_ql_q;
  wire out_win_link_q;
  wire [LEVELS-1:0] out_win_mark_q;
  wire [LEVELS*VC_BITS-1:0] out_win_mark_vc_q;
  wire [QUEUES*VCS-1:0] out_map_hot_q;
  wire [QUEUES*VCS-1:0] out_map_in_q;
  wire [REQS-1:0] out_hq_valid_q;
  wire [REQS-1:0] out_hq_last_q;

  rvr_outport_vcalloc #(
      .TILE_DIM(TILE_DIM)
  ) u_vcalloc (
      .clk(clk),
      .rst_n(rst_n),
      .out_head_valid(out_head_valid),
      .out_head_first(out_head_first),
      .out_head_last(out_head_last),
      .out_head_len(out_head_len),
      .out_second_valid(out_second_valid),
      .out_second_first(out_second_first),
      .out_second_last(out_second_last),
      .out_second_len(out_second_len),
      .out_pop_valid(out_pop_valid),
      .out_pop_ql(out_pop_ql),
      .cfg_vc_map(cfg_vc_map),
      .rcf_hold(rcf_hold),
      .out_fence_mark(out_fence_mark),
      .out_fence_mark_vc(out_fence_mark_vc),
      .out_link_up_q(out_link_up_q),
      .out_shr_fit(out_shr_fit),
      .out_qr_free(out_qr_free),
      .out_qr_ending(out_qr_ending),
      .out_qr_tail_pick(out_qr_tail_pick),
      .out_qr_rsv_fit(out_qr_rsv_fit),
      .out_ql_free(out_ql_free),
      .out_ql_cover_max(out_ql_cover_max),
      .out_ql_rsv_fit(out_ql_rsv_fit),
      .out_owns_ending(out_owns_ending),
      .out_tail_picked(out_tail_picked),
      .out_pick_row(out_pick_row),
      .out_pick_ql(out_pick_ql),
      .out_take_shr(out_take_shr),
      .out_take_len(out_take_len),
      .out_win_shr_shift_q(out_win_shr_shift_q),
      .out_win_sel_q(out_win_sel_q),
      .out_win_ql_q(out_win_ql_q),
      .out_win_rsv_ql_q(out_win_rsv_ql_q),
      .out_win_link_q(out_win_link_q),
      .out_win_mark_q(out_win_mark_q),
      .out_win_mark_vc_q(out_win_mark_vc_q),
      .out_map_hot_q(out_map_hot_q),
      .out_map_in_q(out_map_in_q),
      .out_hq_valid_q(out_hq_valid_q),
      .out_hq_last_q(out_hq_last_q),
      .out_ql_active(),
      .out_ql_busy_q(),
      .out_vc_map_q()
  );

  rvr_outport_vcstate #(
      .TILE_DIM(TILE_DIM)
  ) u_vcstate (
      .clk(clk),
      .rst_n(rst_n),
      .out_win_sel_q(out_win_sel_q),
      .out_win_ql_q(out_win_ql_q),
      .out_win_rsv_ql_q(out_win_rsv_ql_q),
      .out_take_len(out_take_len),
      .out_win_link_q(out_win_link_q),
      .out_win_mark_q(out_win_mark_q),
      .out_win_mark_vc_q(out_win_mark_vc_q),
      .out_map_hot_q(out_map_hot_q),
      .out_map_in_q(out_map_in_q),
      .out_hq_valid_q(out_hq_valid_q),
      .out_hq_last_q(out_hq_last_q),
      .out_link_up_q(out_link_up_q),
      .out_rsv_fit(out_rsv_fit),
      .out_rsv_fit_one(out_rsv_fit_one),
      .out_shr_fit(out_shr_fit),
      .out_pick_gnt(out_pick_gnt),
      .out_take_rsv_vc(out_take_rsv_vc),
      .out_vc_row(out_vc_row),
      .out_vc_ql(out_vc_ql),
      .out_vc_pool(out_vc_pool),
      .out_vc_drop(out_vc_drop),
      .out_vc_fence(out_vc_fence),
      .out_vc_fence_vc(out_vc_fence_vc),
      .out_vc_ready(out_vc_ready),
      .out_qr_free(out_qr_free),
      .out_qr_ending(out_qr_ending),
      .out_qr_tail_pick(out_qr_tail_pick),
      .out_qr_rsv_fit(out_qr_rsv_fit),
      .out_ql_free(out_ql_free),
      .out_ql_cover_max(out_ql_cover_max),
      .out_ql_rsv_fit(out_ql_rsv_fit),
      .out_owns_ending(out_owns_ending),
      .out_tail_picked(out_tail_picked),
      .out_pick_row(out_pick_row),
      .out_pick_ql(out_pick_ql)
  );

  // Pool output register: the popped head flit, the cycle after the pop.
  reg [TILE_DIM-1:0] pool_valid_q;
  reg [TILE_DIM-1:0] pool_head_q;
  reg [TILE_DIM-1:0] pool_tail_q;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_valid_q <= {TILE_DIM{1'b0}};
      pool_head_q  <= {TILE_DIM{1'b0}};
      pool_tail_q  <= {TILE_DIM{1'b0}};
    end else begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        pool_valid_q[r] <= out_pop_valid[r];
        if (out_pop_valid[r]) begin
          pool_head_q[r] <= out_head_first[r*QUEUES+out_pop_ql[r*QL_BITS+:QL_BITS]];
          pool_tail_q[r] <= out_head_last[r*QUEUES+out_pop_ql[r*QL_BITS+:QL_BITS]];
        end
      end
    end
  end

  rvr_outport_xmit #(
      .TILE_DIM (TILE_DIM),
      .PORT_BITS(PORT_BITS)
  ) u_xmit (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_link_up(rvr_link_up),
      .out_link_up_q(out_link_up_q),
      .out_vc_ready(out_vc_ready),
      .out_vc_row(out_vc_row),
      .out_vc_ql(out_vc_ql),
      .out_vc_pool(out_vc_pool),
      .out_vc_drop(out_vc_drop),
      .out_vc_fence(out_vc_fence),
      .out_vc_fence_vc(out_vc_fence_vc),
      .out_pick_gnt(out_pick_gnt),
      .out_pop_valid(out_pop_valid),
      .out_pop_ql(out_pop_ql),
      .out_pool_valid(pool_valid_q),
      .out_pool_data({(TILE_DIM * FLIT_BITS) {1'b0}}),
      .out_pool_head(pool_head_q),
      .out_pool_tail(pool_tail_q),
      .out_pool_stomp({TILE_DIM{1'b0}}),
      .out_pool_cpool({TILE_DIM{1'b0}}),
      .out_pool_inport({(TILE_DIM * PORT_BITS) {1'b0}}),
      .out_pool_invc({(TILE_DIM * VC_BITS) {1'b0}}),
      .out_ccrd_valid_q(),
      .out_ccrd_ql_q(),
      .out_ccrd_pool_q(),
      .rvr_out_flit_valid(flit_valid),
      .rvr_out_flit_data(),
      .rvr_out_flit_vc(flit_vc),
      .rvr_out_flit_head(flit_head),
      .rvr_out_flit_tail(flit_tail),
      .rvr_out_flit_pool(),
      .rvr_out_flit_stomp(),
      .out_dep_valid_q(),
      .out_dep_inport_q(),
      .out_dep_invc_q(),
      .out_dep_class0_q(),
      .out_evt_valid_q(),
      .out_evt_code_q(),
      .out_hint_insert(1'b0),
      .out_hint_field(6'd0),
      .out_hdr_send()
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // queue popped this cycle
  reg [REQS-1:0] popped;
  integer i;

  always @(*) begin
    for (i = 0; i < REQS; i = i + 1) begin
      popped[i] = out_pop_valid[i/QUEUES] && (out_pop_ql[(i/QUEUES)*QL_BITS+:QL_BITS] == i % QUEUES);
    end
  end

  // Pool contract: a queue head stays until it is popped, and the flits popped from a
  // queue are whole packets, a header first, whose header is also its tail exactly when
  // its length is 1.
  reg [REQS-1:0] queue_open_q;
  reg [REQS-1:0] keep_q;
  reg [REQS-1:0] first_q;
  reg [REQS-1:0] last_q;
  reg [REQS*LEN_BITS-1:0] len_q;
  reg [REQS-1:0] next_q;
  reg [REQS-1:0] second_first_q;
  reg [REQS-1:0] second_last_q;
  reg [REQS*LEN_BITS-1:0] second_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_open_q <= {REQS{1'b0}};
      keep_q <= {REQS{1'b0}};
      first_q <= {REQS{1'b0}};
      last_q <= {REQS{1'b0}};
      len_q <= {(REQS * LEN_BITS) {1'b0}};
      next_q <= {REQS{1'b0}};
      second_first_q <= {REQS{1'b0}};
      second_last_q <= {REQS{1'b0}};
      second_len_q <= {(REQS * LEN_BITS) {1'b0}};
    end else begin
      next_q <= popped & out_second_valid;
      second_first_q <= out_second_first;
      second_last_q <= out_second_last;
      second_len_q <= out_second_len;
      keep_q  <= out_head_valid & ~popped;
      first_q <= out_head_first;
      last_q  <= out_head_last;
      len_q   <= out_head_len;
      for (i = 0; i < REQS; i = i + 1) begin
        if (popped[i]) queue_open_q[i] <= !out_head_last[i];
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < REQS; i = i + 1) begin
        if (keep_q[i]) begin
          assume (out_head_valid[i]);
          assume (out_head_first[i] == first_q[i]);
          assume (out_head_last[i] == last_q[i]);
          assume (out_head_len[i*LEN_BITS+:LEN_BITS] == len_q[i*LEN_BITS+:LEN_BITS]);
        end
        if (next_q[i]) begin
          assume (out_head_valid[i]);
          assume (out_head_first[i] == second_first_q[i]);
          assume (out_head_last[i] == second_last_q[i]);
          assume (out_head_len[i*LEN_BITS+:LEN_BITS] == second_len_q[i*LEN_BITS+:LEN_BITS]);
        end
        if (out_head_valid[i]) begin
          assume (out_head_first[i] == !queue_open_q[i]);
        end
        if (out_second_valid[i]) begin
          assume (out_head_valid[i]);
          assume (out_second_first[i] == out_head_last[i]);
        end
        if (out_second_valid[i] && out_second_first[i]) begin
          assume (out_second_len[i*LEN_BITS+:LEN_BITS] >= 1);
          assume (out_second_len[i*LEN_BITS+:LEN_BITS] <= MAX_PKT);
        end
        if (out_head_valid[i] && out_head_first[i]) begin
          assume (out_head_len[i*LEN_BITS+:LEN_BITS] >= 1);
          assume (out_head_len[i*LEN_BITS+:LEN_BITS] <= MAX_PKT);
          assume (out_head_last[i] == (out_head_len[i*LEN_BITS+:LEN_BITS] == 1));
        end
        if (out_second_valid[i] && out_second_first[i]) begin
          assume (out_second_last[i] == (out_second_len[i*LEN_BITS+:LEN_BITS] == 1));
        end
      end
      for (i = 0; i < QUEUES; i = i + 1) begin
        assume (cfg_vc_map[i*VC_BITS+:VC_BITS] < VCS);
      end
    end
  end

  // packet open on each VC at the link, as the next router sees it
  reg [VCS-1:0] link_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_open_q <= {VCS{1'b0}};
    end else if (!rvr_link_up) begin
      link_open_q <= {VCS{1'b0}};
    end else if (flit_valid) begin
      link_open_q[flit_vc] <= !flit_tail;
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        if (out_pop_valid[r]) assert (out_head_valid[r*QUEUES+out_pop_ql[r*QL_BITS+:QL_BITS]]);
      end
      if (rvr_link_up && flit_valid) begin
        assert (flit_vc < VCS);
        assert (flit_head == !link_open_q[flit_vc]);
      end
    end
  end

  // reachability: a second packet follows a tail on one VC, and a grant is made to a
  // VC in the cycle its tail is picked
  reg [1:0] tails_sent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tails_sent_q <= 2'd0;
    end else if (rvr_link_up && flit_valid && flit_vc == 0 && flit_tail && tails_sent_q != 2'd3) begin
      tails_sent_q <= tails_sent_q + 2'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (tails_sent_q == 2'd2);
      cover (u_vcalloc.hand_commit);
      cover (u_vcalloc.hand_commit && |(u_vcalloc.hand_gnt & u_vcalloc.follow));
      cover (u_vcalloc.live_commit);
    end
  end

  // Helper invariants for induction. The state the link has seen on a VC is followed
  // from the output register back to the pick, and wherever it differs from the
  // state of the picks the packet in progress is already being dropped.
  wire [VCS-1:0] busy = u_vcstate.vc_busy;
  wire [REQS-1:0] win_sel_q = u_vcalloc.win_sel_q;
  reg [QUEUES-1:0] win_fold;
  integer win_index_q;

  always @(*) begin
    win_fold = {QUEUES{1'b0}};
    win_index_q = 0;
    for (i = 0; i < REQS; i = i + 1) begin
      if (win_sel_q[i]) begin
        win_fold[i%QUEUES] = 1'b1;
        win_index_q = i;
      end
    end
  end
  wire [REQS-1:0] active = u_vcalloc.queue_active_q;
  wire pick_valid_s10 = u_xmit.pick_valid_s10;
  wire pick_send_s10 = u_xmit.pick_send_s10;
  wire [VC_BITS-1:0] pick_vc_s10 = u_xmit.pick_vc_s10;
  wire [TILE_BITS-1:0] pick_row_s10 = u_xmit.pick_row_s10;
  wire head_s10 = pool_head_q[pick_row_s10];
  wire tail_s10 = pool_tail_q[pick_row_s10];
  wire flit_send = u_xmit.flit_send;

  // link state after the flits loaded into the output register
  reg [VCS-1:0] loaded_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_open_q <= {VCS{1'b0}};
    end else if (!rvr_link_up) begin
      loaded_open_q <= {VCS{1'b0}};
    end else if (flit_send) begin
      loaded_open_q[pick_vc_s10] <= !tail_s10;
    end
  end

  reg [REQS-1:0] owned;
  reg [VCS-1:0] picks_open;
  reg [VCS-1:0] open_before_s10;
  reg [VCS-1:0] dropping;
  integer v;
  integer k;

  always @(*) begin
    owned = {REQS{1'b0}};
    for (v = 0; v < VCS; v = v + 1) begin
      picks_open[v] = busy[v] && queue_open_q[out_vc_row[v*TILE_BITS+:TILE_BITS]*QUEUES
          +out_vc_ql[v*QL_BITS+:QL_BITS]];
      if (busy[v]) begin
        owned[out_vc_row[v*TILE_BITS+:TILE_BITS]*QUEUES+out_vc_ql[v*QL_BITS+:QL_BITS]] = 1'b1;
      end
      if (pick_valid_s10 && pick_vc_s10 == v) begin
        open_before_s10[v] = !head_s10;
        dropping[v] = !pick_send_s10 || !out_link_up_q;
      end else begin
        open_before_s10[v] = picks_open[v];
        dropping[v] = !out_link_up_q || (busy[v] && out_vc_drop[v]);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < REQS; i = i + 1) begin
        if (u_vcalloc.hq_valid_q[i]) begin
          assert (out_head_valid[i]);
          assert (u_vcalloc.hq_first_q[i] == out_head_first[i]);
          assert (u_vcalloc.hq_last_q[i] == out_head_last[i]);
          assert (u_vcalloc.hq_len_q[i*LEN_BITS+:LEN_BITS] == out_head_len[i*LEN_BITS+:LEN_BITS]);
        end
        assert (u_vcalloc.hq_valid_q[i] == (keep_q[i] || next_q[i]));
      end
      assert (pool_valid_q == (pick_valid_s10 ? (1 << pick_row_s10) : 0));
      assert (!pick_valid_s10 || pick_vc_s10 < VCS);
      assert (!flit_valid || flit_vc < VCS);
      assert (active == owned);

      // winner register and the pending grant
      assert ((win_sel_q & (win_sel_q - 1'b1)) == {REQS{1'b0}});
      assert (u_vcalloc.win_ql_q == win_fold);
      assert ((u_vcstate.pending_vc & u_vcstate.out_vc_busy_q) == {VCS{1'b0}});
      assert ((|u_vcstate.pending_vc) == (|win_sel_q));
      if (|win_sel_q) begin
        assert (u_vcalloc.hq_valid_q[win_index_q] && u_vcalloc.hq_first_q[win_index_q]);
        assert (u_vcalloc.hq_len_q[win_index_q*LEN_BITS+:LEN_BITS] == u_vcalloc.win_len_q);
        assert (!queue_open_q[win_index_q]);
      end
      for (k = 0; k < QUEUES; k = k + 1) begin
        assert (u_vcalloc.map_hot_q[k*VCS+:VCS] != 0 && (u_vcalloc.map_hot_q[k*VCS+:VCS] &
            (u_vcalloc.map_hot_q[k*VCS+:VCS] - 1'b1)) == 0);
        assert (u_vcalloc.map_in_q[k*VCS+:VCS] != 0 && (u_vcalloc.map_in_q[k*VCS+:VCS] &
            (u_vcalloc.map_in_q[k*VCS+:VCS] - 1'b1)) == 0);
      end
      assert ((queue_open_q & ~active) == 0);
      for (v = 0; v < VCS; v = v + 1) begin
        if (busy[v]) assert (out_vc_ql[v*QL_BITS+:QL_BITS] < QUEUES);
        for (k = 0; k < VCS; k = k + 1) begin
          if (k != v && busy[v] && busy[k]) begin
            assert (out_vc_row[v*TILE_BITS+:TILE_BITS] != out_vc_row[k*TILE_BITS+:TILE_BITS]
                || out_vc_ql[v*QL_BITS+:QL_BITS] != out_vc_ql[k*QL_BITS+:QL_BITS]);
          end
        end
        if (pick_valid_s10 && pick_vc_s10 == v) assert (picks_open[v] == !tail_s10);
        if (flit_valid && flit_vc == v) begin
          assert (loaded_open_q[v] == !flit_tail);
        end else begin
          assert (loaded_open_q[v] == link_open_q[v]);
        end
        if (loaded_open_q[v]) assert (open_before_s10[v]);
        if (open_before_s10[v] && !loaded_open_q[v]) assert (dropping[v]);
        if (dropping[v] || (busy[v] && out_vc_drop[v])) assert (!loaded_open_q[v]);
      end
    end
  end

  // helper: each VC's one-hot owner register names its registered row and queue
  always @(*) begin : b_owner_hot
    integer v;
    integer i;

    if (rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        for (i = 0; i < REQS; i = i + 1) begin
          assert (u_vcstate.vc_owner_q[v*REQS+i] ==
              ((u_vcstate.out_vc_row_q[v*TILE_BITS+:TILE_BITS] == i / QUEUES) &&
              (u_vcstate.out_vc_ql_q[v*4+:4] == i % QUEUES)));
        end
      end
    end
  end

endmodule
