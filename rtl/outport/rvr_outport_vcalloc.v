// Output VC allocation and VC ownership.
// One packet per cycle is granted a VC with downstream credits for its whole length,
// from three sources in order: headers waiting at a queue head for a free VC, handoffs
// of a VC whose tail is picked in this cycle (the owner's follow-on among them), and
// headers that arrive on the column channel or are released by a remap hold. The two
// age-class arbiters read only registers: a copy of every queue head, the map and hold
// as seen one cycle before, and the credit fit vectors. Live hold and map changes veto
// their grants, and the small third source reads the live view.
module rvr_outport_vcalloc #(
    parameter integer TILE_DIM = 8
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
    out_pop_valid,
    out_pop_ql,
    cfg_vc_map,
    rcf_hold,
    out_fence_mark,
    out_fence_mark_vc,
    out_link_up_q,
    out_rsv_fit,
    out_shr_fit,
    out_pick_gnt,
    out_take_valid_q,
    out_take_vc_q,
    out_take_pool_q,
    out_take_len_q,
    out_take_shift_q,
    out_vc_row_q,
    out_vc_ql_q,
    out_vc_pool_q,
    out_vc_drop_q,
    out_vc_fence_q,
    out_vc_fence_vc_q,
    out_ql_busy_q,
    out_vc_ready
);

  `include "rvr_defs.vh"

  localparam integer TILE_BITS = (TILE_DIM > 1) ? $clog2(TILE_DIM) : 1;
  localparam integer QL_BITS = 4;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer REQS = TILE_DIM * QUEUES;

  input wire clk;
  input wire rst_n;

  // column pool queue heads and the entries behind them, index row*QUEUES + ql
  input wire [REQS-1:0] out_head_valid;
  input wire [REQS-1:0] out_head_first;
  input wire [REQS-1:0] out_head_last;
  input wire [REQS*LEN_BITS-1:0] out_head_len;
  input wire [REQS-1:0] out_second_valid;
  input wire [REQS-1:0] out_second_first;
  input wire [REQS-1:0] out_second_last;
  input wire [REQS*LEN_BITS-1:0] out_second_len;

  // pops of this cycle, one per pool
  input wire [TILE_DIM-1:0] out_pop_valid;
  input wire [TILE_DIM*QL_BITS-1:0] out_pop_ql;

  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;

  // remap hold per queue and class 0 fence per level
  input wire [QUEUES-1:0] rcf_hold;
  input wire [LEVELS-1:0] out_fence_mark;
  input wire [LEVELS*VC_BITS-1:0] out_fence_mark_vc;

  // link state and the credits left after every earlier grant
  input wire out_link_up_q;
  input wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  input wire [MAX_PKT-1:0] out_shr_fit;

  // column arbitration result this cycle
  input wire [VCS-1:0] out_pick_gnt;

  // grant of the cycle before, for the credit counters
  output reg out_take_valid_q;
  output reg [VC_BITS-1:0] out_take_vc_q;
  output reg out_take_pool_q;
  output reg [LEN_BITS-1:0] out_take_len_q;

  // the same take as a one-hot shift per credit pool, bit 0 for no take
  output reg [(VCS+1)*(MAX_PKT+1)-1:0] out_take_shift_q;

  // VC ownership
  output reg [VCS*TILE_BITS-1:0] out_vc_row_q;
  output reg [VCS*QL_BITS-1:0] out_vc_ql_q;
  output reg [VCS-1:0] out_vc_pool_q;
  output reg [VCS-1:0] out_vc_drop_q;
  output reg [VCS-1:0] out_vc_fence_q;
  output reg [VCS*VC_BITS-1:0] out_vc_fence_vc_q;
  output reg [QUEUES-1:0] out_ql_busy_q;
  output reg [VCS-1:0] out_vc_ready;

  // one-hot of a packet length, bit k-1 for k flits
  function automatic [MAX_PKT-1:0] len_hot;
    input [LEN_BITS-1:0] len;
    integer k;
    begin
      for (k = 1; k <= MAX_PKT; k = k + 1) len_hot[k-1] = (len == k[LEN_BITS-1:0]);
    end
  endfunction

  // bits below each position, in log2(N) levels
  function automatic [REQS-1:0] below_or;
    input [REQS-1:0] bits;
    reg [REQS-1:0] prefix;
    integer step;
    begin
      prefix = bits << 1;
      for (step = 1; step < REQS; step = step * 2) prefix = prefix | (prefix << step);
      below_or = prefix;
    end
  endfunction

  reg [ VCS-1:0] out_vc_busy_q;
  reg [ VCS-1:0] out_vc_last;
  reg [REQS-1:0] queue_active_q;

  // pops per queue
  reg [REQS-1:0] pop_hit;

  always @(*) begin : b_pop_hit
    integer r;
    integer q;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        pop_hit[r*QUEUES+q] = out_pop_valid[r] && (out_pop_ql[r*QL_BITS+:QL_BITS] == q[QL_BITS-1:0]);
      end
    end
  end

  // Registered head view: the head each queue has after this edge's pop. It equals the
  // pool's head register whenever the queue holds a flit.
  reg [REQS-1:0] hq_valid_q;
  reg [REQS-1:0] hq_first_q;
  reg [REQS-1:0] hq_last_q;
  reg [REQS*LEN_BITS-1:0] hq_len_q;

  always @(posedge clk or negedge rst_n) begin : b_head_view
    integer i;

    if (!rst_n) begin
      hq_valid_q <= {REQS{1'b0}};
      hq_first_q <= {REQS{1'b0}};
      hq_last_q  <= {REQS{1'b0}};
      hq_len_q   <= {(REQS * LEN_BITS) {1'b0}};
    end else begin
      for (i = 0; i < REQS; i = i + 1) begin
        hq_valid_q[i] <= out_head_valid[i] && !(pop_hit[i] && !out_second_valid[i]);
        if (pop_hit[i]) begin
          hq_first_q[i] <= out_second_first[i];
          hq_last_q[i] <= out_second_last[i];
          hq_len_q[i*LEN_BITS+:LEN_BITS] <= out_second_len[i*LEN_BITS+:LEN_BITS];
        end else begin
          hq_first_q[i] <= out_head_first[i];
          hq_last_q[i] <= out_head_last[i];
          hq_len_q[i*LEN_BITS+:LEN_BITS] <= out_head_len[i*LEN_BITS+:LEN_BITS];
        end
      end
    end
  end

  // map and hold as seen one cycle before
  reg [QUEUES*VC_BITS-1:0] map_q;
  reg [QUEUES-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q  <= {(QUEUES * VC_BITS) {1'b0}};
      hold_q <= {QUEUES{1'b0}};
    end else begin
      map_q  <= cfg_vc_map;
      hold_q <= rcf_hold;
    end
  end

  // Owner queue of each VC. The selects below are one-hot AND-OR trees, because a
  // loop of ifs over the 96 queues maps to a chain of 96 multiplexers.
  reg [REQS-1:0] vc_owner[0:VCS-1];
  wire [VCS-1:0] vc_ending;
  wire [VCS-1:0] vc_tail_pick;

  always @(*) begin : b_owner_head
    integer r;
    integer q;
    integer v;

    for (v = 0; v < VCS; v = v + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) begin
          vc_owner[v][r*QUEUES+q] = (out_vc_row_q[v*TILE_BITS+:TILE_BITS] == r[TILE_BITS-1:0])
              && (out_vc_ql_q[v*QL_BITS+:QL_BITS] == q[QL_BITS-1:0]);
        end
      end
      out_vc_ready[v] = out_vc_busy_q[v] && |(vc_owner[v] & hq_valid_q);
      out_vc_last[v]  = |(vc_owner[v] & hq_last_q);
    end
  end

  assign vc_ending = out_vc_ready & out_vc_last;
  assign vc_tail_pick = out_pick_gnt & out_vc_last;

  // state of the VC each queue maps to, by the registered map
  reg [QUEUES-1:0] qr_free;
  reg [QUEUES-1:0] qr_ending;
  reg [QUEUES-1:0] qr_tail_pick;
  reg [QUEUES-1:0] qr_owner_self;
  reg [TILE_BITS-1:0] qr_owner_row[0:QUEUES-1];
  reg [MAX_PKT-1:0] qr_rsv_fit[0:QUEUES-1];

  // and by the live map, for the third source and the vetoes
  reg [QUEUES-1:0] ql_free;
  reg [QUEUES-1:0] ql_cover_max;
  reg [QUEUES-1:0] ql_map_same;
  reg [MAX_PKT-1:0] ql_rsv_fit[0:QUEUES-1];

  always @(*) begin : b_queue_state
    integer q;
    integer v;
    integer b;
    reg [VCS-1:0] hit;
    reg [VCS-1:0] live_hit;
    reg [VCS-1:0] self_hit;
    reg [VCS-1:0] row_bit;
    reg [VCS-1:0] fit_bit;

    for (q = 0; q < QUEUES; q = q + 1) begin
      for (v = 0; v < VCS; v = v + 1) begin
        hit[v] = (map_q[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
        live_hit[v] = (cfg_vc_map[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
        self_hit[v] = (out_vc_ql_q[v*QL_BITS+:QL_BITS] == q[QL_BITS-1:0]);
      end
      qr_free[q] = |(hit & ~out_vc_busy_q);
      qr_ending[q] = |(hit & vc_ending);
      qr_tail_pick[q] = |(hit & vc_tail_pick);
      qr_owner_self[q] = |(hit & self_hit & out_vc_busy_q);
      for (b = 0; b < TILE_BITS; b = b + 1) begin
        for (v = 0; v < VCS; v = v + 1) row_bit[v] = out_vc_row_q[v*TILE_BITS+b];
        qr_owner_row[q][b] = |(hit & row_bit);
      end
      for (b = 0; b < MAX_PKT; b = b + 1) begin
        for (v = 0; v < VCS; v = v + 1) fit_bit[v] = out_rsv_fit[v*MAX_PKT+b];
        qr_rsv_fit[q][b] = |(hit & fit_bit);
        ql_rsv_fit[q][b] = |(live_hit & fit_bit);
      end
      ql_free[q] = |(live_hit & ~out_vc_busy_q);
      ql_cover_max[q] = !out_link_up_q || ql_rsv_fit[q][MAX_PKT-1] || out_shr_fit[MAX_PKT-1];
      ql_map_same[q] = (cfg_vc_map[q*VC_BITS+:VC_BITS] == map_q[q*VC_BITS+:VC_BITS]);
    end
  end

  // requests
  reg [REQS-1:0] wait_req;
  reg [REQS-1:0] hand_req;
  reg [REQS-1:0] follow;
  reg [REQS-1:0] hand_ok;
  reg [REQS-1:0] live_req;
  reg [REQS-1:0] veto;
  reg [REQS-1:0] rsv_stored;
  reg [REQS-1:0] rsv_follow;
  reg [REQS-1:0] rsv_live;

  always @(*) begin : b_requests
    integer r;
    integer q;
    integer i;
    reg [MAX_PKT-1:0] head_hot;
    reg [MAX_PKT-1:0] second_hot;
    reg [MAX_PKT-1:0] live_hot;
    reg covered;
    reg base;
    reg follow_cover;
    reg arrival;
    reg released;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        i = r * QUEUES + q;
        head_hot = len_hot(hq_len_q[i*LEN_BITS+:LEN_BITS]);
        second_hot = len_hot(out_second_len[i*LEN_BITS+:LEN_BITS]);
        live_hot = len_hot(out_head_len[i*LEN_BITS+:LEN_BITS]);

        // waiting headers and handoffs, from registers
        rsv_stored[i] = |(head_hot & qr_rsv_fit[q]);
        covered = !out_link_up_q || rsv_stored[i] || |(head_hot & out_shr_fit);
        base = hq_valid_q[i] && hq_first_q[i] && !queue_active_q[i] && !hold_q[q] && covered;
        wait_req[i] = base && qr_free[q];
        follow[i] = queue_active_q[i] && hq_valid_q[i] && hq_last_q[i] && !hold_q[q]
            && qr_ending[q] && qr_owner_self[q] && (qr_owner_row[q] == r[TILE_BITS-1:0]);
        hand_req[i] = (base && qr_ending[q]) || follow[i];

        // The follow-on packet is the entry behind the owner's tail, so its presence
        // and length are read from the pool when the handoff is decided.
        rsv_follow[i] = |(second_hot & qr_rsv_fit[q]);
        follow_cover = !out_link_up_q || rsv_follow[i] || |(second_hot & out_shr_fit);
        hand_ok[i] = qr_tail_pick[q] && (!follow[i] ||
            (out_second_valid[i] && out_second_first[i] && follow_cover));

        // arrivals and headers released by the hold, from the live view
        arrival = out_head_valid[i] && !hq_valid_q[i] && out_head_first[i];
        released = hold_q[q] && !rcf_hold[q] && hq_valid_q[i] && hq_first_q[i];
        rsv_live[i] = |(live_hot & ql_rsv_fit[q]);
        live_req[i] = (arrival || released) && !queue_active_q[i] && !rcf_hold[q] && ql_free[q]
            && ql_cover_max[q] && |live_hot;

        veto[i] = rcf_hold[q] || !ql_map_same[q];
      end
    end
  end

  // arbitration
  wire [REQS-1:0] wait_gnt;
  wire [REQS-1:0] hand_gnt;
  wire [REQS-1:0] live_gnt;
  wire wait_any;
  wire hand_any;
  wire live_any;
  wire wait_commit;
  wire hand_commit;
  wire live_commit;
  wire commit;

  assign wait_commit = wait_any && !(|(wait_gnt & veto));
  assign hand_commit = !wait_any && hand_any && |(hand_gnt & hand_ok) && !(|(hand_gnt & veto));
  assign live_commit = !wait_any && !hand_any && live_any;
  assign commit = wait_commit || hand_commit || live_commit;

  rvr_arb #(
      .N(REQS)
  ) u_wait_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wait_req),
      .accept(wait_commit),
      .gnt(wait_gnt),
      .gnt_any(wait_any)
  );

  rvr_arb #(
      .N(REQS)
  ) u_hand_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(hand_req),
      .accept(hand_commit),
      .gnt(hand_gnt),
      .gnt_any(hand_any)
  );

  // Round robin over the live requests, as for two headers that meet on one VC.
  // They are all new, so their age classes are equal.
  reg  [REQS-1:0] live_rr_q;
  wire [REQS-1:0] live_upper = live_req & live_rr_q;

  assign live_gnt = (|live_upper) ? (live_upper & ~below_or(
      live_upper
  )) : (live_req & ~below_or(
      live_req
  ));
  assign live_any = |live_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_rr_q <= {REQS{1'b0}};
    else if (live_commit) live_rr_q <= below_or(live_gnt);
  end

  // winner fields
  wire [REQS-1:0] stored_sel = (wait_gnt & {REQS{wait_commit}}) | (hand_gnt & {REQS{hand_commit}});
  wire [REQS-1:0] live_sel = live_gnt & {REQS{live_commit}};
  wire [REQS-1:0] win_sel = stored_sel | live_sel;
  reg [TILE_BITS-1:0] win_row;
  reg [QL_BITS-1:0] win_ql;
  reg [VC_BITS-1:0] win_vc;
  reg [LEN_BITS-1:0] win_len;
  reg win_rsv;

  always @(*) begin : b_winner
    integer r;
    integer q;
    integer i;
    integer b;
    reg [REQS-1:0] row_bit;
    reg [REQS-1:0] ql_bit;
    reg [REQS-1:0] stored_vc_bit;
    reg [REQS-1:0] live_vc_bit;
    reg [REQS-1:0] len_bit;
    reg [REQS-1:0] follow_sel;

    follow_sel = hand_gnt & follow & {REQS{hand_commit}};
    for (b = 0; b < TILE_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) row_bit[r*QUEUES+q] = r[b];
      end
      win_row[b] = |(win_sel & row_bit);
    end
    for (b = 0; b < QL_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) ql_bit[r*QUEUES+q] = q[b];
      end
      win_ql[b] = |(win_sel & ql_bit);
    end
    for (b = 0; b < VC_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) begin
          stored_vc_bit[r*QUEUES+q] = map_q[q*VC_BITS+b];
          live_vc_bit[r*QUEUES+q]   = cfg_vc_map[q*VC_BITS+b];
        end
      end
      win_vc[b] = |(stored_sel & stored_vc_bit) || |(live_sel & live_vc_bit);
    end
    for (b = 0; b < LEN_BITS; b = b + 1) begin
      for (i = 0; i < REQS; i = i + 1) begin
        len_bit[i] = follow_sel[i] ? out_second_len[i*LEN_BITS+b] :
            live_sel[i] ? out_head_len[i*LEN_BITS+b] : hq_len_q[i*LEN_BITS+b];
      end
      win_len[b] = |(win_sel & len_bit);
    end
    win_rsv = |(stored_sel & ~follow_sel & rsv_stored) || |(follow_sel & rsv_follow)
        || |(live_sel & rsv_live);
  end

  // Fence mark of the winner, class 0 queues only. The mark and the granted VC are
  // selected straight from the one-hot winner rather than from win_ql and win_vc, to
  // keep an encode and a compare off the end of the grant path.
  reg win_fence;
  reg [VC_BITS-1:0] win_fence_vc;
  reg [VCS-1:0] grant_vc;

  always @(*) begin : b_win_fence
    integer r;
    integer l;
    integer q;
    integer v;
    reg [LEVELS-1:0] level_sel;
    reg [REQS-1:0] stored_hit;
    reg [REQS-1:0] live_hit;

    for (l = 0; l < LEVELS; l = l + 1) begin
      level_sel[l] = 1'b0;
      for (r = 0; r < TILE_DIM; r = r + 1) level_sel[l] = level_sel[l] | win_sel[r*QUEUES+l];
    end
    win_fence = |(level_sel & out_fence_mark);
    for (v = 0; v < VC_BITS; v = v + 1) begin
      win_fence_vc[v] = 1'b0;
      for (l = 0; l < LEVELS; l = l + 1) begin
        win_fence_vc[v] = win_fence_vc[v] | (level_sel[l] & out_fence_mark_vc[l*VC_BITS+v]);
      end
    end

    for (v = 0; v < VCS; v = v + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) begin
          stored_hit[r*QUEUES+q] = (map_q[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
          live_hit[r*QUEUES+q]   = (cfg_vc_map[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
        end
      end
      grant_vc[v] = |(stored_sel & stored_hit) || |(live_sel & live_hit);
    end
  end

  wire win_pool = win_rsv ? POOL_RESERVED : POOL_SHARED;

  // take register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_take_valid_q <= 1'b0;
      out_take_vc_q <= {VC_BITS{1'b0}};
      out_take_pool_q <= POOL_RESERVED;
      out_take_len_q <= {LEN_BITS{1'b0}};
    end else begin
      out_take_valid_q <= commit && out_link_up_q;
      out_take_vc_q <= win_vc;
      out_take_pool_q <= win_pool;
      out_take_len_q <= win_len;
    end
  end

  // Per-pool take shift. The credit unit corrects its fit flags with this one-hot, so
  // no decode of the take register sits in front of the requests.
  always @(posedge clk or negedge rst_n) begin : b_take_shift
    integer p;
    integer j;
    reg here;

    if (!rst_n) begin
      for (p = 0; p <= VCS; p = p + 1) begin
        out_take_shift_q[p*(MAX_PKT+1)+:MAX_PKT+1] <= {{MAX_PKT{1'b0}}, 1'b1};
      end
    end else begin
      for (p = 0; p <= VCS; p = p + 1) begin
        if (p == VCS) here = commit && out_link_up_q && (win_pool == POOL_SHARED);
        else here = commit && out_link_up_q && (win_pool == POOL_RESERVED) && grant_vc[p];
        out_take_shift_q[p*(MAX_PKT+1)] <= !here || (win_len == {LEN_BITS{1'b0}});
        for (j = 1; j <= MAX_PKT; j = j + 1) begin
          out_take_shift_q[p*(MAX_PKT+1)+j] <= here && (win_len == j[LEN_BITS-1:0]);
        end
      end
    end
  end

  // tail picked this cycle
  reg  [TILE_BITS-1:0] pick_row;
  reg  [  QL_BITS-1:0] pick_ql;
  wire                 tail_picked;

  assign tail_picked = |vc_tail_pick;

  always @(*) begin : b_pick
    integer v;
    integer b;
    reg [VCS-1:0] row_bit;
    reg [VCS-1:0] ql_bit;

    for (b = 0; b < TILE_BITS; b = b + 1) begin
      for (v = 0; v < VCS; v = v + 1) row_bit[v] = out_vc_row_q[v*TILE_BITS+b];
      pick_row[b] = |(out_pick_gnt & row_bit);
    end
    for (b = 0; b < QL_BITS; b = b + 1) begin
      for (v = 0; v < VCS; v = v + 1) ql_bit[v] = out_vc_ql_q[v*QL_BITS+b];
      pick_ql[b] = |(out_pick_gnt & ql_bit);
    end
  end

  // queue ownership
  genvar gr;
  genvar gq;
  generate
    for (gr = 0; gr < TILE_DIM; gr = gr + 1) begin : g_row
      for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_queue
        localparam [TILE_BITS-1:0] ROW_ID = gr;
        localparam [QL_BITS-1:0] QL_ID = gq;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            queue_active_q[gr*QUEUES+gq] <= 1'b0;
          end else if (win_sel[gr*QUEUES+gq]) begin
            queue_active_q[gr*QUEUES+gq] <= 1'b1;
          end else if (tail_picked && (pick_row == ROW_ID) && (pick_ql == QL_ID)) begin
            queue_active_q[gr*QUEUES+gq] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // queues with a packet in progress, for the remap quiesce
  always @(posedge clk or negedge rst_n) begin : b_ql_busy
    integer r;
    integer q;

    if (!rst_n) begin
      out_ql_busy_q <= {QUEUES{1'b0}};
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        out_ql_busy_q[q] <= 1'b0;
        for (r = 0; r < TILE_DIM; r = r + 1) begin
          if (queue_active_q[r*QUEUES+q]) out_ql_busy_q[q] <= 1'b1;
        end
      end
    end
  end

  // VC ownership
  genvar gv;
  generate
    for (gv = 0; gv < VCS; gv = gv + 1) begin : g_vc
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_vc_busy_q[gv] <= 1'b0;
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          out_vc_pool_q[gv] <= POOL_RESERVED;
          out_vc_drop_q[gv] <= 1'b0;
          out_vc_fence_q[gv] <= 1'b0;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else if (grant_vc[gv]) begin
          out_vc_fence_q[gv] <= win_fence;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= win_fence_vc;
          out_vc_busy_q[gv] <= 1'b1;
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= win_row;
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= win_ql;
          out_vc_pool_q[gv] <= win_pool;
          out_vc_drop_q[gv] <= !out_link_up_q;
        end else begin
          if (out_pick_gnt[gv] && out_vc_last[gv]) begin
            out_vc_busy_q[gv] <= 1'b0;
          end
          if (!out_link_up_q && out_vc_busy_q[gv]) begin
            out_vc_drop_q[gv] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
