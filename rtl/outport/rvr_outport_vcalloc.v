// Output VC allocation.
// One packet per cycle is granted a VC with downstream credits for its whole length, from
// headers waiting at a queue head, handoffs of a VC whose tail is picked in the same cycle
// and headers that arrive on the column channel. The grant ends at a winner register. In
// the next cycle the VC state (rvr_outport_vcstate) decodes the winner, passes its take
// to the credit unit and writes its VC ownership, and the requests read that pending
// grant through the per-queue view it returns. The VC map and the remap hold are
// registered on entry, so no path starts at those inputs.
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
    out_shr_fit,
    out_qr_free,
    out_qr_ending,
    out_qr_tail_pick,
    out_qr_rsv_fit,
    out_ql_free,
    out_ql_cover_max,
    out_ql_rsv_fit,
    out_owns_ending,
    out_tail_picked,
    out_pick_row,
    out_pick_ql,
    out_take_shr,
    out_take_len,
    out_win_shr_shift_q,
    out_win_sel_q,
    out_win_ql_q,
    out_win_rsv_ql_q,
    out_win_link_q,
    out_win_mark_q,
    out_win_mark_vc_q,
    out_map_hot_q,
    out_map_in_q,
    out_hq_valid_q,
    out_hq_last_q,
    out_ql_active,
    out_ql_busy_q,
    out_vc_map_q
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

  // link state and shared fit vector of the credit unit
  input wire out_link_up_q;
  input wire [MAX_PKT-1:0] out_shr_fit;

  // state of the VC each queue maps to, by the registered map and by the input copy
  input wire [QUEUES-1:0] out_qr_free;
  input wire [QUEUES-1:0] out_qr_ending;
  input wire [QUEUES-1:0] out_qr_tail_pick;
  input wire [QUEUES*MAX_PKT-1:0] out_qr_rsv_fit;
  input wire [QUEUES-1:0] out_ql_free;
  input wire [QUEUES-1:0] out_ql_cover_max;
  input wire [QUEUES*MAX_PKT-1:0] out_ql_rsv_fit;

  // queues that own an ending VC, and the tail picked this cycle
  input wire [REQS-1:0] out_owns_ending;
  input wire out_tail_picked;
  input wire [TILE_BITS-1:0] out_pick_row;
  input wire [QL_BITS-1:0] out_pick_ql;

  // take of the pending grant, and its shared take as a one-hot shift
  output wire out_take_shr;
  output wire [LEN_BITS-1:0] out_take_len;
  output reg [MAX_PKT:0] out_win_shr_shift_q;

  // winner register, map copies and head view for the VC state
  output wire [REQS-1:0] out_win_sel_q;
  output wire [QUEUES-1:0] out_win_ql_q;
  output wire [QUEUES-1:0] out_win_rsv_ql_q;
  output wire out_win_link_q;
  output wire [LEVELS-1:0] out_win_mark_q;
  output wire [LEVELS*VC_BITS-1:0] out_win_mark_vc_q;
  output wire [QUEUES*VCS-1:0] out_map_hot_q;
  output wire [QUEUES*VCS-1:0] out_map_in_q;
  output wire [REQS-1:0] out_hq_valid_q;
  output wire [REQS-1:0] out_hq_last_q;

  // queues with a packet in progress, live for the remap walk and registered for the
  // fence and idle status
  output reg [QUEUES-1:0] out_ql_active;
  output reg [QUEUES-1:0] out_ql_busy_q;

  // the map as registered on entry, for the occupancy levels
  output reg [QUEUES*VC_BITS-1:0] out_vc_map_q;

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

  reg [REQS-1:0] queue_active_q;

  // winner register
  reg [REQS-1:0] win_sel_q;
  reg [QUEUES-1:0] win_ql_q;
  reg [QUEUES-1:0] win_rsv_ql_q;
  reg [LEN_BITS-1:0] win_len_q;
  reg win_link_q;
  reg [LEVELS-1:0] win_mark_q;
  reg [LEVELS*VC_BITS-1:0] win_mark_vc_q;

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

  // Map and hold registers. The input copies are loaded from the ports at every edge,
  // and the second copies one edge later.
  reg [QUEUES*VCS-1:0] map_hot;
  reg [QUEUES*VCS-1:0] map_in_q;
  reg [QUEUES*VCS-1:0] map_hot_q;
  reg [QUEUES-1:0] hold_in_q;
  reg [QUEUES-1:0] hold_q;

  always @(*) begin : b_map_hot
    integer q;
    integer v;

    for (q = 0; q < QUEUES; q = q + 1) begin
      for (v = 0; v < VCS; v = v + 1) begin
        map_hot[q*VCS+v] = (cfg_vc_map[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
      end
    end
  end

  // The input copy of the map holds no map of the port in the first cycle after reset,
  // so reset holds every queue for that cycle.
  always @(posedge clk or negedge rst_n) begin : b_map_q
    integer q;

    if (!rst_n) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        map_in_q[q*VCS+:VCS]  <= {{(VCS - 1) {1'b0}}, 1'b1};
        map_hot_q[q*VCS+:VCS] <= {{(VCS - 1) {1'b0}}, 1'b1};
      end
      out_vc_map_q <= {(QUEUES * VC_BITS) {1'b0}};
      hold_in_q <= {QUEUES{1'b1}};
      hold_q <= {QUEUES{1'b1}};
    end else begin
      map_in_q <= map_hot;
      map_hot_q <= map_in_q;
      out_vc_map_q <= cfg_vc_map;
      hold_in_q <= rcf_hold;
      hold_q <= hold_in_q;
    end
  end

  assign out_take_shr = !out_win_shr_shift_q[0];
  assign out_take_len = win_len_q;
  assign out_win_sel_q = win_sel_q;
  assign out_win_ql_q = win_ql_q;
  assign out_win_rsv_ql_q = win_rsv_ql_q;
  assign out_win_link_q = win_link_q;
  assign out_win_mark_q = win_mark_q;
  assign out_win_mark_vc_q = win_mark_vc_q;
  assign out_map_hot_q = map_hot_q;
  assign out_map_in_q = map_in_q;
  assign out_hq_valid_q = hq_valid_q;
  assign out_hq_last_q = hq_last_q;

  // map copies equal, per queue
  reg [QUEUES-1:0] ql_map_same;

  always @(*) begin : b_map_same
    integer q;

    for (q = 0; q < QUEUES; q = q + 1) begin
      ql_map_same[q] = (map_in_q[q*VCS+:VCS] == map_hot_q[q*VCS+:VCS]);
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
  reg [REQS-1:0] rsv_live;
  reg [MAX_PKT-1:0] shr_stored[0:REQS-1];
  reg [MAX_PKT-1:0] shr_live[0:REQS-1];
  reg [REQS*LEN_BITS-1:0] len_stored;
  reg [MAX_PKT:0] shift_stored[0:REQS-1];
  reg [MAX_PKT:0] shift_hand[0:REQS-1];
  reg [MAX_PKT:0] shift_live[0:REQS-1];
  reg [REQS*LEN_BITS-1:0] len_hand;
  localparam [MAX_PKT:0] SHIFT_NONE = {{MAX_PKT{1'b0}}, 1'b1};

  always @(*) begin : b_requests
    integer r;
    integer q;
    integer i;
    reg [MAX_PKT-1:0] head_hot;
    reg [MAX_PKT-1:0] second_hot;
    reg [MAX_PKT-1:0] live_hot;
    reg covered;
    reg base;
    reg rsv_head;
    reg rsv_second;
    reg follow_cover;
    reg arrival;
    reg released;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        i = r * QUEUES + q;
        head_hot = len_hot(hq_len_q[i*LEN_BITS+:LEN_BITS]);
        second_hot = len_hot(out_second_len[i*LEN_BITS+:LEN_BITS]);
        live_hot = len_hot(out_head_len[i*LEN_BITS+:LEN_BITS]);

        // A hold in the input copy or a map entry that reached it in this cycle removes
        // the request from its arbiter, so the VC a grant tested is the VC its write
        // cycle decodes.
        veto[i] = hold_in_q[q] || !ql_map_same[q];

        // waiting headers and handoffs, from registers
        rsv_head = |(head_hot & out_qr_rsv_fit[q*MAX_PKT+:MAX_PKT]);
        covered = !out_link_up_q || rsv_head || |(head_hot & out_shr_fit);
        base = hq_valid_q[i] && hq_first_q[i] && !queue_active_q[i] && !hold_q[q] && !veto[i]
            && covered;
        wait_req[i] = base && out_qr_free[q];

        // The follow-on needs the queue to own the ending VC of its registered map entry.
        follow[i] = queue_active_q[i] && hq_valid_q[i] && hq_last_q[i] && !hold_q[q] && !veto[i]
            && out_owns_ending[i];
        hand_req[i] = (base && out_qr_ending[q]) || follow[i];

        // The follow-on packet is the entry behind the owner's tail, so its presence
        // and length are read from the pool when the handoff is decided.
        rsv_second = |(second_hot & out_qr_rsv_fit[q*MAX_PKT+:MAX_PKT]);
        follow_cover = !out_link_up_q || rsv_second || |(second_hot & out_shr_fit);
        hand_ok[i] = out_qr_tail_pick[q] && (!follow[i] ||
            (out_second_valid[i] && out_second_first[i] && follow_cover));
        rsv_stored[i] = follow[i] ? rsv_second : rsv_head;
        len_stored[i*LEN_BITS+:LEN_BITS] = follow[i] ? out_second_len[i*LEN_BITS+:LEN_BITS] :
            hq_len_q[i*LEN_BITS+:LEN_BITS];
        shr_stored[i] = (out_link_up_q && !rsv_stored[i]) ? (follow[i] ? second_hot : head_hot) :
            {MAX_PKT{1'b0}};

        // arrivals and headers released by the hold, from the live head view
        arrival = out_head_valid[i] && !hq_valid_q[i] && out_head_first[i];
        released = hold_q[q] && !hold_in_q[q] && hq_valid_q[i] && hq_first_q[i];
        rsv_live[i] = |(live_hot & out_ql_rsv_fit[q*MAX_PKT+:MAX_PKT]);
        live_req[i] = (arrival || released) && !queue_active_q[i] && !hold_in_q[q] && out_ql_free[q]
            && out_ql_cover_max[q] && |live_hot;
        shr_live[i] = (out_link_up_q && !rsv_live[i]) ? live_hot : {MAX_PKT{1'b0}};

        // Shift and length of each source's take, with the handoff condition folded in,
        // so that only a one-hot select follows the grant.
        shift_stored[i] = {shr_stored[i], !(|shr_stored[i])};
        shift_hand[i] = hand_ok[i] ? shift_stored[i] : SHIFT_NONE;
        shift_live[i] = {shr_live[i], !(|shr_live[i])};
        len_hand[i*LEN_BITS+:LEN_BITS] = len_stored[i*LEN_BITS+:LEN_BITS] & {LEN_BITS{hand_ok[i]}};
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

  assign wait_commit = wait_any;
  assign hand_commit = !wait_any && hand_any && |(hand_gnt & hand_ok);
  assign live_commit = !wait_any && !hand_any && live_any;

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

  // Winner of this cycle. Each arbiter's grant is one-hot, and the any bits that choose
  // between the sources come from the requests, ahead of the grants. A handoff grant
  // counts only with its handoff condition, which is hand_commit for the one granted.
  wire [REQS-1:0] hand_sel = hand_gnt & hand_ok;
  wire [REQS-1:0] stored_sel = wait_any ? wait_gnt : (hand_any ? hand_sel : {REQS{1'b0}});
  wire [REQS-1:0] live_sel = live_gnt & {REQS{live_commit}};
  wire [REQS-1:0] win_sel = stored_sel | live_sel;
  reg [QUEUES-1:0] win_ql_next;
  reg [QUEUES-1:0] win_rsv_next;
  reg [MAX_PKT:0] win_shift_next;
  reg [LEN_BITS-1:0] win_len_next;

  always @(*) begin : b_winner
    integer r;
    integer q;
    integer i;
    integer j;
    reg [REQS-1:0] wait_bit;
    reg [REQS-1:0] hand_bit;
    reg [REQS-1:0] live_bit;
    reg [REQS-1:0] rsv_sel;
    reg [MAX_PKT:0] wait_shift;
    reg [MAX_PKT:0] hand_shift;
    reg [MAX_PKT:0] live_shift;
    reg [LEN_BITS-1:0] wait_len;
    reg [LEN_BITS-1:0] hand_len;
    reg [LEN_BITS-1:0] live_len;

    rsv_sel = (stored_sel & rsv_stored) | (live_sel & rsv_live);
    for (q = 0; q < QUEUES; q = q + 1) begin
      win_ql_next[q]  = 1'b0;
      win_rsv_next[q] = 1'b0;
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        win_ql_next[q]  = win_ql_next[q] | win_sel[r*QUEUES+q];
        win_rsv_next[q] = win_rsv_next[q] | rsv_sel[r*QUEUES+q];
      end
    end

    // shared take as a one-hot shift, bit 0 when nothing is taken from the shared pool
    for (j = 0; j <= MAX_PKT; j = j + 1) begin
      for (i = 0; i < REQS; i = i + 1) begin
        wait_bit[i] = shift_stored[i][j];
        hand_bit[i] = shift_hand[i][j];
        live_bit[i] = shift_live[i][j];
      end
      wait_shift[j] = |(wait_gnt & wait_bit);
      hand_shift[j] = |(hand_gnt & hand_bit);
      live_shift[j] = |(live_gnt & live_bit);
    end
    win_shift_next = wait_any ? wait_shift : hand_any ? hand_shift :
        live_any ? live_shift : SHIFT_NONE;

    // granted length, zero when nothing is granted
    for (j = 0; j < LEN_BITS; j = j + 1) begin
      for (i = 0; i < REQS; i = i + 1) begin
        wait_bit[i] = len_stored[i*LEN_BITS+j];
        hand_bit[i] = len_hand[i*LEN_BITS+j];
        live_bit[i] = out_head_len[i*LEN_BITS+j];
      end
      wait_len[j] = |(wait_gnt & wait_bit);
      hand_len[j] = |(hand_gnt & hand_bit);
      live_len[j] = |(live_gnt & live_bit);
    end
    win_len_next = wait_any ? wait_len : hand_any ? hand_len :
        live_any ? live_len : {LEN_BITS{1'b0}};
  end

  // winner register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sel_q <= {REQS{1'b0}};
      win_ql_q <= {QUEUES{1'b0}};
      win_rsv_ql_q <= {QUEUES{1'b0}};
      win_len_q <= {LEN_BITS{1'b0}};
      out_win_shr_shift_q <= {{MAX_PKT{1'b0}}, 1'b1};
      win_link_q <= 1'b0;
      win_mark_q <= {LEVELS{1'b0}};
      win_mark_vc_q <= {(LEVELS * VC_BITS) {1'b0}};
    end else begin
      win_sel_q <= win_sel;
      win_ql_q <= win_ql_next;
      win_rsv_ql_q <= win_rsv_next & {QUEUES{out_link_up_q}};
      win_len_q <= win_len_next;
      out_win_shr_shift_q <= win_shift_next;
      win_link_q <= out_link_up_q;
      win_mark_q <= out_fence_mark;
      win_mark_vc_q <= out_fence_mark_vc;
    end
  end

  // Queue ownership. A 1-flit packet picked in its write cycle and the follow-on
  // granted in that cycle set and clear the same queue at one edge, and the set wins.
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
          end else if (out_tail_picked && (out_pick_row == ROW_ID) && (out_pick_ql == QL_ID)) begin
            queue_active_q[gr*QUEUES+gq] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // queues with a packet in progress
  always @(*) begin : b_ql_active
    integer r;
    integer q;

    for (q = 0; q < QUEUES; q = q + 1) begin
      out_ql_active[q] = 1'b0;
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        out_ql_active[q] = out_ql_active[q] | queue_active_q[r*QUEUES+q];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_ql_busy_q <= {QUEUES{1'b0}};
    else out_ql_busy_q <= out_ql_active;
  end

endmodule
