// Output VC allocation and VC ownership.
// Every column pool queue whose head is an unserved header asks for the VC that its
// (class, level) maps to. A queue that owns its VC and shows its tail at the head
// asks for the packet behind it, so back-to-back packets of one queue follow each
// other without a gap. One request is granted per cycle, by age class and round
// robin, when the VC is free and the reserved or else the shared downstream credits
// cover the whole packet, and the credits are taken at grant. While the link is down
// grants need no credits and the packet is marked for dropping. A remap holds the
// grants of one queue, and a class 0 packet granted while its level is fenced takes
// the fence mark with its VC.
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
    out_second_len,
    cfg_vc_map,
    rcf_hold,
    out_fence_mark,
    out_fence_mark_vc,
    out_link_up_q,
    out_rsv_crd_q,
    out_shr_crd_q,
    out_pick_gnt,
    out_take_valid,
    out_take_vc,
    out_take_pool,
    out_take_len,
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

  // column pool queue heads, index row*QUEUES + ql
  input wire [REQS-1:0] out_head_valid;
  input wire [REQS-1:0] out_head_first;
  input wire [REQS-1:0] out_head_last;
  input wire [REQS*LEN_BITS-1:0] out_head_len;
  input wire [REQS-1:0] out_second_valid;
  input wire [REQS*LEN_BITS-1:0] out_second_len;

  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;

  // remap hold per queue and class 0 fence per level
  input wire [QUEUES-1:0] rcf_hold;
  input wire [LEVELS-1:0] out_fence_mark;
  input wire [LEVELS*VC_BITS-1:0] out_fence_mark_vc;

  // link state and downstream credits
  input wire out_link_up_q;
  input wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd_q;
  input wire [CRD_COUNT_BITS-1:0] out_shr_crd_q;

  // column arbitration result this cycle
  input wire [VCS-1:0] out_pick_gnt;

  // credits taken
  output wire out_take_valid;
  output reg [VC_BITS-1:0] out_take_vc;
  output wire out_take_pool;
  output reg [LEN_BITS-1:0] out_take_len;

  // VC ownership
  output reg [VCS*TILE_BITS-1:0] out_vc_row_q;
  output reg [VCS*QL_BITS-1:0] out_vc_ql_q;
  output reg [VCS-1:0] out_vc_pool_q;
  output reg [VCS-1:0] out_vc_drop_q;
  output reg [VCS-1:0] out_vc_fence_q;
  output reg [VCS*VC_BITS-1:0] out_vc_fence_vc_q;
  output reg [QUEUES-1:0] out_ql_busy_q;
  output reg [VCS-1:0] out_vc_ready;

  reg [VCS-1:0] out_vc_busy_q;
  reg [VCS-1:0] out_vc_last;

  // Owner queue head of each VC. The selects below are one-hot AND-OR trees, because
  // a loop of ifs over the 96 queues maps to a chain of 96 multiplexers.
  reg [REQS-1:0] vc_owner[0:VCS-1];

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
      out_vc_ready[v] = out_vc_busy_q[v] && |(vc_owner[v] & out_head_valid);
      out_vc_last[v]  = |(vc_owner[v] & out_head_last);
    end
  end

  // state of the VC each queue maps to
  reg [QUEUES-1:0] ql_vc_free;
  reg [QUEUES-1:0] ql_vc_ending;
  reg [QUEUES-1:0] ql_vc_tail_pick;
  reg [CRD_COUNT_BITS-1:0] ql_rsv_crd[0:QUEUES-1];
  reg [TILE_BITS-1:0] ql_owner_row[0:QUEUES-1];
  reg [QUEUES-1:0] ql_owner_self;

  always @(*) begin : b_ql_state
    integer q;
    integer v;
    integer b;
    reg [VCS-1:0] map_hit;
    reg [VCS-1:0] self_hit;
    reg [VCS-1:0] row_bit;
    reg [VCS-1:0] crd_bit;

    for (q = 0; q < QUEUES; q = q + 1) begin
      for (v = 0; v < VCS; v = v + 1) begin
        map_hit[v]  = (cfg_vc_map[q*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
        self_hit[v] = (out_vc_ql_q[v*QL_BITS+:QL_BITS] == q[QL_BITS-1:0]);
      end
      ql_owner_self[q] = |(map_hit & self_hit);
      ql_vc_free[q] = |(map_hit & ~out_vc_busy_q);
      ql_vc_ending[q] = |(map_hit & out_vc_ready & out_vc_last);
      ql_vc_tail_pick[q] = |(map_hit & out_pick_gnt & out_vc_last);
      for (b = 0; b < TILE_BITS; b = b + 1) begin
        for (v = 0; v < VCS; v = v + 1) row_bit[v] = out_vc_row_q[v*TILE_BITS+b];
        ql_owner_row[q][b] = |(map_hit & row_bit);
      end
      for (b = 0; b < CRD_COUNT_BITS; b = b + 1) begin
        for (v = 0; v < VCS; v = v + 1) crd_bit[v] = out_rsv_crd_q[v*CRD_COUNT_BITS+b];
        ql_rsv_crd[q][b] = |(map_hit & crd_bit);
      end
    end
  end

  // requests
  reg [REQS-1:0] queue_active_q;
  reg [REQS-1:0] rsv_cover;
  reg [REQS-1:0] shr_cover;
  reg [REQS-1:0] free_req;
  reg [REQS-1:0] follow_req;
  reg [REQS-1:0] ending_req;
  reg [REQS-1:0] ending_pick;
  reg [REQS-1:0] want;

  // An active queue asks for the packet behind its head, which must then be the
  // tail of the packet that owns the queue's VC.
  reg [LEN_BITS-1:0] req_len[0:REQS-1];

  always @(*) begin : b_requests
    integer r;
    integer q;
    reg [CRD_COUNT_BITS-1:0] need;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        follow_req[r*QUEUES+q] = queue_active_q[r*QUEUES+q] && out_head_last[r*QUEUES+q]
            && out_second_valid[r*QUEUES+q] && ql_owner_self[q]
            && (ql_owner_row[q] == r[TILE_BITS-1:0]);
        req_len[r*QUEUES+q] = queue_active_q[r*QUEUES+q] ?
            out_second_len[(r*QUEUES+q)*LEN_BITS+:LEN_BITS] :
            out_head_len[(r*QUEUES+q)*LEN_BITS+:LEN_BITS];
        need = {{(CRD_COUNT_BITS - LEN_BITS) {1'b0}}, req_len[r*QUEUES+q]};
        rsv_cover[r*QUEUES+q] = (ql_rsv_crd[q] >= need);
        shr_cover[r*QUEUES+q] = (out_shr_crd_q >= need);
        want[r*QUEUES+q] = out_head_valid[r*QUEUES+q]
            && ((out_head_first[r*QUEUES+q] && !queue_active_q[r*QUEUES+q])
                || follow_req[r*QUEUES+q])
            && !rcf_hold[q]
            && (!out_link_up_q || rsv_cover[r*QUEUES+q] || shr_cover[r*QUEUES+q]);
        free_req[r*QUEUES+q] = want[r*QUEUES+q] && !follow_req[r*QUEUES+q] && ql_vc_free[q];
        ending_req[r*QUEUES+q] = want[r*QUEUES+q] && ql_vc_ending[q];
        ending_pick[r*QUEUES+q] = ql_vc_tail_pick[q];
      end
    end
  end

  // Requests whose VC is sending its tail are granted only when no free VC is
  // wanted, and the grant stands only if the tail is picked in the same cycle. This
  // keeps the column arbiter out of the allocation path and still lets the next
  // packet follow the tail without a gap on the VC.
  wire            any_free;
  wire [REQS-1:0] alloc_req;
  wire [REQS-1:0] alloc_gnt;
  wire            alloc_any;
  wire            commit;

  assign any_free  = |free_req;
  assign alloc_req = any_free ? free_req : ending_req;
  assign commit    = alloc_any && (any_free || |(alloc_gnt & ending_pick));

  rvr_arb #(
      .N(REQS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(alloc_req),
      .accept(commit),
      .gnt(alloc_gnt),
      .gnt_any(alloc_any)
  );

  // winner fields
  reg [TILE_BITS-1:0] win_row;
  reg [QL_BITS-1:0] win_ql;
  reg win_rsv;

  always @(*) begin : b_winner
    integer r;
    integer q;
    integer b;
    reg [REQS-1:0] row_bit;
    reg [REQS-1:0] ql_bit;
    reg [REQS-1:0] vc_bit;
    reg [REQS-1:0] len_bit;

    for (b = 0; b < TILE_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) row_bit[r*QUEUES+q] = r[b];
      end
      win_row[b] = |(alloc_gnt & row_bit);
    end
    for (b = 0; b < QL_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) ql_bit[r*QUEUES+q] = q[b];
      end
      win_ql[b] = |(alloc_gnt & ql_bit);
    end
    for (b = 0; b < VC_BITS; b = b + 1) begin
      for (r = 0; r < TILE_DIM; r = r + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) vc_bit[r*QUEUES+q] = cfg_vc_map[q*VC_BITS+b];
      end
      out_take_vc[b] = |(alloc_gnt & vc_bit);
    end
    for (b = 0; b < LEN_BITS; b = b + 1) begin
      for (r = 0; r < REQS; r = r + 1) len_bit[r] = req_len[r][b];
      out_take_len[b] = |(alloc_gnt & len_bit);
    end
    win_rsv = |(alloc_gnt & rsv_cover);
  end

  // fence mark of the winner, class 0 queues only
  wire win_class0 = (win_ql < LEVELS[QL_BITS-1:0]);
  reg win_fence;
  reg [VC_BITS-1:0] win_fence_vc;

  always @(*) begin : b_win_fence
    integer l;

    win_fence = 1'b0;
    win_fence_vc = {VC_BITS{1'b0}};
    for (l = 0; l < LEVELS; l = l + 1) begin
      if (win_class0 && (win_ql == l[QL_BITS-1:0])) begin
        win_fence = out_fence_mark[l];
        win_fence_vc = out_fence_mark_vc[l*VC_BITS+:VC_BITS];
      end
    end
  end

  assign out_take_valid = commit && out_link_up_q;
  assign out_take_pool  = win_rsv ? POOL_RESERVED : POOL_SHARED;

  // tail picked this cycle
  reg  [TILE_BITS-1:0] pick_row;
  reg  [  QL_BITS-1:0] pick_ql;
  wire                 tail_picked;

  assign tail_picked = |(out_pick_gnt & out_vc_last);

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
          end else if (commit && alloc_gnt[gr*QUEUES+gq]) begin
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
      localparam [VC_BITS-1:0] VC_ID = gv;
      wire grant_here;

      assign grant_here = commit && (out_take_vc == VC_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_vc_busy_q[gv] <= 1'b0;
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          out_vc_pool_q[gv] <= POOL_RESERVED;
          out_vc_drop_q[gv] <= 1'b0;
          out_vc_fence_q[gv] <= 1'b0;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else if (grant_here) begin
          out_vc_fence_q[gv] <= win_fence;
          out_vc_fence_vc_q[gv*VC_BITS+:VC_BITS] <= win_fence_vc;
          out_vc_busy_q[gv] <= 1'b1;
          out_vc_row_q[gv*TILE_BITS+:TILE_BITS] <= win_row;
          out_vc_ql_q[gv*QL_BITS+:QL_BITS] <= win_ql;
          out_vc_pool_q[gv] <= out_take_pool;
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
