// Output port downstream credits.
// We keep one reserved counter per VC and one shared counter for the next router's
// input, fed by its credit messages and drained by VC allocation at grant time. The
// credit channel and link_up are registered together, so a message that arrives in
// the cycle link_up falls is seen with the link down and is dropped with the counts.
// A message that would lift a counter above what the next input can have given
// (9 on a VC of its reserved set, 0 on any other VC, its shared pool size) leaves
// the counter at that limit and reports one credit excess.
module rvr_outport_credit (
    clk,
    rst_n,
    rvr_link_up,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    out_take_valid,
    out_take_vc,
    out_take_pool,
    out_take_len,
    cfg_ds_shared,
    cfg_ds_rsv,
    out_crd_excess_q,
    out_link_up_q,
    out_rsv_crd_q,
    out_shr_crd_q,
    out_vc_empty_q
);

  `include "rvr_defs.vh"

  input wire clk;
  input wire rst_n;

  // credit channel and link state (pins)
  input wire rvr_link_up;
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;
  input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [VCS-1:0] rvr_out_vc_empty;

  // credits taken by a grant
  input wire out_take_valid;
  input wire [VC_BITS-1:0] out_take_vc;
  input wire out_take_pool;
  input wire [LEN_BITS-1:0] out_take_len;

  // limits of the next router's input
  input wire [CRD_COUNT_BITS-1:0] cfg_ds_shared;
  input wire [VCS-1:0] cfg_ds_rsv;

  output reg out_crd_excess_q;

  output reg out_link_up_q;
  output wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd_q;
  output reg [CRD_COUNT_BITS-1:0] out_shr_crd_q;
  output reg [VCS-1:0] out_vc_empty_q;

  localparam [CRD_COUNT_BITS-1:0] CRD_ZERO = {CRD_COUNT_BITS{1'b0}};
  localparam integer SUM_BITS = CRD_COUNT_BITS + 1;
  localparam [CRD_COUNT_BITS-1:0] RSV_LIMIT = MAX_PKT[CRD_COUNT_BITS-1:0];

  // input register
  reg                      out_crd_valid_q;
  reg [       VC_BITS-1:0] out_crd_vc_q;
  reg                      out_crd_pool_q;
  reg [CRD_COUNT_BITS-1:0] out_crd_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_link_up_q   <= 1'b0;
      out_crd_valid_q <= 1'b0;
      out_crd_vc_q    <= {VC_BITS{1'b0}};
      out_crd_pool_q  <= POOL_RESERVED;
      out_crd_count_q <= CRD_ZERO;
      out_vc_empty_q  <= {VCS{1'b0}};
    end else begin
      out_link_up_q   <= rvr_link_up;
      out_crd_valid_q <= rvr_out_crd_valid;
      out_crd_vc_q    <= rvr_out_crd_vc;
      out_crd_pool_q  <= rvr_out_crd_pool;
      out_crd_count_q <= rvr_out_crd_count;
      out_vc_empty_q  <= rvr_out_vc_empty;
    end
  end

  // per-pool add and take
  wire [CRD_COUNT_BITS-1:0] take_count;
  wire                      add_shared;
  wire                      take_shared;

  assign take_count  = {{(CRD_COUNT_BITS - LEN_BITS) {1'b0}}, out_take_len};
  assign add_shared  = out_crd_valid_q && (out_crd_pool_q == POOL_SHARED);
  assign take_shared = out_take_valid && (out_take_pool == POOL_SHARED);

  // The sum is one bit wider than a counter, so a count plus a message never wraps
  // before the limit check. A grant takes only credits it holds, so it never underflows.
  wire [SUM_BITS-1:0] shr_sum = {1'b0, out_shr_crd_q} +
      {1'b0, add_shared ? out_crd_count_q : CRD_ZERO} -
      {1'b0, take_shared ? take_count : CRD_ZERO};
  wire shr_excess = add_shared && (shr_sum > {1'b0, cfg_ds_shared});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_shr_crd_q <= CRD_ZERO;
    end else if (!out_link_up_q) begin
      out_shr_crd_q <= CRD_ZERO;
    end else if (shr_excess) begin
      out_shr_crd_q <= cfg_ds_shared;
    end else begin
      out_shr_crd_q <= shr_sum[CRD_COUNT_BITS-1:0];
    end
  end

  wire [VCS-1:0] rsv_excess;

  // one message per cycle, so at most one counter can report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_crd_excess_q <= 1'b0;
    else out_crd_excess_q <= out_link_up_q && (shr_excess || (|rsv_excess));
  end

  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_rsv
      localparam [VC_BITS-1:0] VC_ID = v;
      reg  [CRD_COUNT_BITS-1:0] rsv_q;
      wire                      add_rsv;
      wire                      take_rsv;
      wire [CRD_COUNT_BITS-1:0] limit;
      wire [      SUM_BITS-1:0] rsv_sum;

      assign add_rsv = out_crd_valid_q && (out_crd_pool_q == POOL_RESERVED) && (out_crd_vc_q == VC_ID);
      assign take_rsv = out_take_valid && (out_take_pool == POOL_RESERVED) && (out_take_vc == VC_ID);

      assign limit = cfg_ds_rsv[v] ? RSV_LIMIT : CRD_ZERO;
      assign rsv_sum = {1'b0, rsv_q} + {1'b0, add_rsv ? out_crd_count_q : CRD_ZERO} -
          {1'b0, take_rsv ? take_count : CRD_ZERO};
      assign rsv_excess[v] = add_rsv && (rsv_sum > {1'b0, limit});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsv_q <= CRD_ZERO;
        end else if (!out_link_up_q) begin
          rsv_q <= CRD_ZERO;
        end else if (rsv_excess[v]) begin
          rsv_q <= limit;
        end else begin
          rsv_q <= rsv_sum[CRD_COUNT_BITS-1:0];
        end
      end

      assign out_rsv_crd_q[v*CRD_COUNT_BITS+:CRD_COUNT_BITS] = rsv_q;
    end
  endgenerate

endmodule
