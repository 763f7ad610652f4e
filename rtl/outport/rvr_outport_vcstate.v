// Output VC state and the per-queue view that the allocator's requests read.
// We keep the owner, route and pool of every output VC, written from the allocator's
// winner register in the cycle after the grant, and merge that pending grant into the
// view that the requests, the column arbiter and the transmit stage see. Apart from
// the column grant and the fit vectors, it reads registers of the allocator, so it can
// be laid out apart from the allocator's arbiters.
module rvr_outport_vcstate #(
    parameter integer TILE_DIM = 8
) (
    clk,
    rst_n,
    out_win_sel_q,
    out_win_ql_q,
    out_win_rsv_ql_q,
    out_take_len,
    out_win_link_q,
    out_win_mark_q,
    out_win_mark_vc_q,
    out_map_hot_q,
    out_map_in_q,
    out_hq_valid_q,
    out_hq_last_q,
    out_link_up_q,
    out_rsv_fit,
    out_rsv_fit_one,
    out_shr_fit,
    out_pick_gnt,
    out_take_rsv_vc,
    out_vc_row,
    out_vc_ql,
    out_vc_pool,
    out_vc_drop,
    out_vc_fence,
    out_vc_fence_vc,
    out_vc_ready,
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
    out_pick_ql
);

  `include "rvr_defs.vh"

  localparam integer TILE_BITS = (TILE_DIM > 1) ? $clog2(TILE_DIM) : 1;
  localparam integer QL_BITS = 4;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer REQS = TILE_DIM * QUEUES;

  input wire clk;
  input wire rst_n;

  // winner register of the allocator
  input wire [REQS-1:0] out_win_sel_q;
  input wire [QUEUES-1:0] out_win_ql_q;
  input wire [QUEUES-1:0] out_win_rsv_ql_q;
  input wire [LEN_BITS-1:0] out_take_len;
  input wire out_win_link_q;
  input wire [LEVELS-1:0] out_win_mark_q;
  input wire [LEVELS*VC_BITS-1:0] out_win_mark_vc_q;

  // registered map copies and head view of the allocator
  input wire [QUEUES*VCS-1:0] out_map_hot_q;
  input wire [QUEUES*VCS-1:0] out_map_in_q;
  input wire [REQS-1:0] out_hq_valid_q;
  input wire [REQS-1:0] out_hq_last_q;

  // link state and fit vectors of the credit unit
  input wire out_link_up_q;
  input wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  input wire [VCS*MAX_PKT-1:0] out_rsv_fit_one;
  input wire [MAX_PKT-1:0] out_shr_fit;

  // column arbitration result this cycle
  input wire [VCS-1:0] out_pick_gnt;

  // reserved take of the pending grant
  output reg [VCS-1:0] out_take_rsv_vc;

  // VC ownership with the pending grant merged in
  output reg [VCS*TILE_BITS-1:0] out_vc_row;
  output reg [VCS*QL_BITS-1:0] out_vc_ql;
  output reg [VCS-1:0] out_vc_pool;
  output reg [VCS-1:0] out_vc_drop;
  output reg [VCS-1:0] out_vc_fence;
  output reg [VCS*VC_BITS-1:0] out_vc_fence_vc;
  output reg [VCS-1:0] out_vc_ready;

  // state of the VC each queue maps to, by the registered map and by the input copy
  output reg [QUEUES-1:0] out_qr_free;
  output reg [QUEUES-1:0] out_qr_ending;
  output reg [QUEUES-1:0] out_qr_tail_pick;
  output reg [QUEUES*MAX_PKT-1:0] out_qr_rsv_fit;
  output reg [QUEUES-1:0] out_ql_free;
  output reg [QUEUES-1:0] out_ql_cover_max;
  output reg [QUEUES*MAX_PKT-1:0] out_ql_rsv_fit;

  // queues that own an ending VC, and the tail picked this cycle
  output reg [REQS-1:0] out_owns_ending;
  output wire out_tail_picked;
  output reg [TILE_BITS-1:0] out_pick_row;
  output reg [QL_BITS-1:0] out_pick_ql;

  // VC ownership registers
  reg [VCS-1:0] out_vc_busy_q;
  reg [VCS*TILE_BITS-1:0] out_vc_row_q;
  reg [VCS*QL_BITS-1:0] out_vc_ql_q;
  reg [VCS*REQS-1:0] vc_owner_q;
  reg [VCS-1:0] out_vc_pool_q;
  reg [VCS-1:0] out_vc_drop_q;
  reg [VCS-1:0] out_vc_fence_q;
  reg [VCS*VC_BITS-1:0] out_vc_fence_vc_q;

  // pending grant, decoded from the winner register
  reg [VCS-1:0] pending_vc;
  reg [VCS-1:0] pending_rsv_vc;
  reg [TILE_BITS-1:0] win_row;
  reg [QL_BITS-1:0] win_ql;
  reg win_fence;
  reg [VC_BITS-1:0] win_fence_vc;
  wire win_pool = (|out_win_rsv_ql_q) ? POOL_RESERVED : POOL_SHARED;
  wire win_drop = !out_win_link_q || !out_link_up_q;

  always @(*) begin : b_pending
    integer r;
    integer q;
    integer v;
    integer b;
    integer l;
    reg [REQS-1:0] row_bit;
    reg [QUEUES-1:0] ql_bit;
    reg [QUEUES-1:0] map_col;

    for (v = 0; v < VCS; v = v + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) map_col[q] = out_map_hot_q[q*VCS+v];
      pending_vc[v] = |(out_win_ql_q & map_col);
      pending_rsv_vc[v] = |(out_win_rsv_ql_q & map_col);
    end

    for (b = 0; b < TILE_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) row_bit[r*QUEUES+q] = r[b];
      end
      win_row[b] = |(out_win_sel_q & row_bit);
    end
    for (b = 0; b < QL_BITS; b = b + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) ql_bit[q] = q[b];
      win_ql[b] = |(out_win_ql_q & ql_bit);
    end
    // fence mark at the winner's level, class 0 queues only
    win_fence = |(out_win_ql_q[LEVELS-1:0] & out_win_mark_q);
    for (b = 0; b < VC_BITS; b = b + 1) begin
      win_fence_vc[b] = 1'b0;
      for (l = 0; l < LEVELS; l = l + 1) begin
        win_fence_vc[b] = win_fence_vc[b] | (out_win_ql_q[l] & out_win_mark_vc_q[l*VC_BITS+b]);
      end
    end

    out_take_rsv_vc = pending_rsv_vc;
  end

  // The pending packet ends in its write cycle only when it has one flit.
  wire win_one = (out_take_len == {{(LEN_BITS - 1) {1'b0}}, 1'b1});

  // Merged view. A pending VC is never busy in its registers, so the merge is a select.
  // The selects below are one-hot AND-OR trees, because a loop of ifs over the 96 queues
  // maps to a chain of 96 multiplexers.
  wire [VCS-1:0] vc_busy = out_vc_busy_q | pending_vc;
  reg [REQS-1:0] vc_owner[0:VCS-1];
  reg [VCS-1:0] out_vc_last;
  wire [VCS-1:0] vc_ending;
  wire [VCS-1:0] vc_tail_pick;

  // The owner head bits are reduced from the registered one-hot owner and from the
  // winner apart, and the pending VC selects between them last, so the decode of the
  // pending VC is not in front of a 96-way reduce.
  wire win_head_valid = |(out_win_sel_q & out_hq_valid_q);
  reg [VCS-1:0] reg_owner_valid;
  reg [VCS-1:0] reg_owner_last;

  always @(*) begin : b_owner_head
    integer v;

    for (v = 0; v < VCS; v = v + 1) begin
      vc_owner[v] = pending_vc[v] ? out_win_sel_q : vc_owner_q[v*REQS+:REQS];
      reg_owner_valid[v] = |(vc_owner_q[v*REQS+:REQS] & out_hq_valid_q);
      reg_owner_last[v] = |(vc_owner_q[v*REQS+:REQS] & out_hq_last_q);
      out_vc_ready[v] = vc_busy[v] && (pending_vc[v] ? win_head_valid : reg_owner_valid[v]);
      out_vc_last[v] = pending_vc[v] ? win_one : reg_owner_last[v];

      out_vc_row[v*TILE_BITS+:TILE_BITS] = pending_vc[v] ? win_row :
          out_vc_row_q[v*TILE_BITS+:TILE_BITS];
      out_vc_ql[v*QL_BITS+:QL_BITS] = pending_vc[v] ? win_ql : out_vc_ql_q[v*QL_BITS+:QL_BITS];
      out_vc_pool[v] = pending_vc[v] ? win_pool : out_vc_pool_q[v];
      out_vc_drop[v] = pending_vc[v] ? win_drop : out_vc_drop_q[v];
      out_vc_fence[v] = pending_vc[v] ? win_fence : out_vc_fence_q[v];
      out_vc_fence_vc[v*VC_BITS+:VC_BITS] = pending_vc[v] ? win_fence_vc :
          out_vc_fence_vc_q[v*VC_BITS+:VC_BITS];
    end
  end

  assign vc_ending = out_vc_ready & out_vc_last;
  assign vc_tail_pick = out_pick_gnt & out_vc_last;

  // The reserved fit of the pending VC is the one-flit vector when the pending grant
  // took its reserved credits. No request reads it unless that packet has one flit.
  reg [VCS*MAX_PKT-1:0] rsv_fit;

  always @(*) begin : b_rsv_fit
    integer v;

    for (v = 0; v < VCS; v = v + 1) begin
      rsv_fit[v*MAX_PKT+:MAX_PKT] = pending_rsv_vc[v] ? out_rsv_fit_one[v*MAX_PKT+:MAX_PKT] :
          out_rsv_fit[v*MAX_PKT+:MAX_PKT];
    end
  end

  // per-queue state, by the registered map and by the input copy
  always @(*) begin : b_queue_state
    integer q;
    integer v;
    integer b;
    reg [VCS-1:0] hit;
    reg [VCS-1:0] live_hit;
    reg [VCS-1:0] fit_bit;

    for (q = 0; q < QUEUES; q = q + 1) begin
      hit = out_map_hot_q[q*VCS+:VCS];
      live_hit = out_map_in_q[q*VCS+:VCS];
      out_qr_free[q] = |(hit & ~vc_busy);
      out_qr_ending[q] = |(hit & vc_ending);
      out_qr_tail_pick[q] = |(hit & vc_tail_pick);
      for (b = 0; b < MAX_PKT; b = b + 1) begin
        for (v = 0; v < VCS; v = v + 1) fit_bit[v] = rsv_fit[v*MAX_PKT+b];
        out_qr_rsv_fit[q*MAX_PKT+b] = |(hit & fit_bit);
        out_ql_rsv_fit[q*MAX_PKT+b] = |(live_hit & fit_bit);
      end
      out_ql_free[q] = |(live_hit & ~vc_busy);
      out_ql_cover_max[q] = !out_link_up_q || out_ql_rsv_fit[q*MAX_PKT+MAX_PKT-1] ||
          out_shr_fit[MAX_PKT-1];
    end
  end

  // The follow-on needs the VC of the registered map to be the ending VC that this
  // queue owns. After a map write made with the link disabled, a queue can own a VC
  // that its entry no longer names, and it must then wait as a header.
  always @(*) begin : b_owns_ending
    integer r;
    integer q;
    integer v;
    reg [VCS-1:0] own_bit;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        for (v = 0; v < VCS; v = v + 1) own_bit[v] = vc_owner[v][r*QUEUES+q];
        out_owns_ending[r*QUEUES+q] = |(out_map_hot_q[q*VCS+:VCS] & vc_ending & own_bit);
      end
    end
  end

  // tail picked this cycle, from the merged view
  assign out_tail_picked = |vc_tail_pick;

  always @(*) begin : b_pick
    integer v;
    integer b;
    reg [VCS-1:0] row_bit;
    reg [VCS-1:0] ql_bit;

    for (b = 0; b < TILE_BITS; b = b + 1) begin
      for (v = 0; v < VCS; v = v + 1) row_bit[v] = out_vc_row[v*TILE_BITS+b];
      out_pick_row[b] = |(out_pick_gnt & row_bit);
    end
    for (b = 0; b < QL_BITS; b = b + 1) begin
      for (v = 0; v < VCS; v = v + 1) ql_bit[v] = out_vc_ql[v*QL_BITS+b];
      out_pick_ql[b] = |(out_pick_gnt & ql_bit);
    end
  end

  // VC ownership, written from the winner register in the write cycle
  genvar gv;
  generate
    for (gv = 0; gv < VCS; gv = gv + 1) begin : g_vc
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_vc_busy_q[gv] <= 1'b0;
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          vc_owner_q[gv*REQS+:REQS] <= {{(REQS - 1) {1'b0}}, 1'b1};
          out_vc_pool_q[gv] <= POOL_RESERVED;
          out_vc_drop_q[gv] <= 1'b0;
          out_vc_fence_q[gv] <= 1'b0;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else if (pending_vc[gv]) begin
          out_vc_fence_q[gv] <= win_fence;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= win_fence_vc;
          out_vc_busy_q[gv] <= !vc_tail_pick[gv];
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= win_row;
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= win_ql;
          vc_owner_q[gv*REQS+:REQS] <= out_win_sel_q;
          out_vc_pool_q[gv] <= win_pool;
          out_vc_drop_q[gv] <= win_drop;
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
