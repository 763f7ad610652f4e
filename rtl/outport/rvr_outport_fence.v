// Class 0 remap fence of one output and the reserved VCs the next router has
// advertised. A fence starts with the remap swap of its level and ends once the old
// VC has drained: all reserved credits of that VC (if the next router reserves it) and
// every shared credit home, and a VC-empty bit of 1 for it received with them.
module rvr_outport_fence (
    clk,
    rst_n,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    out_link_up_q,
    out_rsv_crd_q,
    out_shr_crd_q,
    out_vc_empty_q,
    cfg_ds_shared,
    cfg_ds_rsv,
    rcf_fence_set,
    rcf_fence_level,
    rcf_fence_vc,
    out_pool_empty,
    out_ql_busy_q,
    out_fence_q,
    out_fence_vc_q,
    out_idle_q,
    out_fence_mark,
    out_fence_mark_vc,
    out_rsv_seen_q
);

  `include "rvr_defs.vh"

  localparam integer FENCES = LEVELS;
  localparam [CRD_COUNT_BITS-1:0] RSV_FULL = MAX_PKT[CRD_COUNT_BITS-1:0];

  input wire clk;
  input wire rst_n;

  // credit channel (pins), registered here as in the credit counters
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;

  // credit counters and VC-empty vector
  input wire out_link_up_q;
  input wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd_q;
  input wire [CRD_COUNT_BITS-1:0] out_shr_crd_q;
  input wire [VCS-1:0] out_vc_empty_q;
  input wire [CRD_COUNT_BITS-1:0] cfg_ds_shared;
  input wire [VCS-1:0] cfg_ds_rsv;

  // fence start from the reconfiguration controller
  input wire rcf_fence_set;
  input wire [1:0] rcf_fence_level;
  input wire [VC_BITS-1:0] rcf_fence_vc;

  // output activity
  input wire out_pool_empty;
  input wire [CLASSES*LEVELS-1:0] out_ql_busy_q;

  // fence state, and the marking that applies to a grant this cycle
  output reg [FENCES-1:0] out_fence_q;
  output reg [FENCES*VC_BITS-1:0] out_fence_vc_q;
  output reg out_idle_q;
  output reg [FENCES-1:0] out_fence_mark;
  output reg [FENCES*VC_BITS-1:0] out_fence_mark_vc;
  output reg [VCS-1:0] out_rsv_seen_q;

  // no packet in the column pools and none in progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_idle_q <= 1'b0;
    end else begin
      out_idle_q <= out_pool_empty && !(|out_ql_busy_q);
    end
  end

  // reserved VCs advertised since link up
  reg crd_rsv_valid_q;
  reg [VC_BITS-1:0] crd_vc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_rsv_valid_q <= 1'b0;
      crd_vc_q <= {VC_BITS{1'b0}};
    end else begin
      crd_rsv_valid_q <= rvr_out_crd_valid && (rvr_out_crd_pool == POOL_RESERVED);
      crd_vc_q <= rvr_out_crd_vc;
    end
  end

  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_seen
      localparam [VC_BITS-1:0] VC_ID = v;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_rsv_seen_q[v] <= 1'b0;
        end else if (!out_link_up_q) begin
          out_rsv_seen_q[v] <= 1'b0;
        end else if (crd_rsv_valid_q && (crd_vc_q == VC_ID)) begin
          out_rsv_seen_q[v] <= 1'b1;
        end
      end
    end
  endgenerate

  // drain of each fence VC
  wire shared_home = out_link_up_q && (out_shr_crd_q == cfg_ds_shared);

  genvar l;
  generate
    for (l = 0; l < FENCES; l = l + 1) begin : g_fence
      localparam [1:0] LEVEL_ID = l;
      wire [VC_BITS-1:0] fence_vc = out_fence_vc_q[l*VC_BITS+:VC_BITS];
      wire start = rcf_fence_set && (rcf_fence_level == LEVEL_ID);
      reg drained;
      integer u;

      always @(*) begin
        drained = 1'b0;
        for (u = 0; u < VCS; u = u + 1) begin
          if (fence_vc == u[VC_BITS-1:0]) begin
            drained = shared_home && out_vc_empty_q[u] && (!cfg_ds_rsv[u] ||
                (out_rsv_crd_q[u*CRD_COUNT_BITS+:CRD_COUNT_BITS] == RSV_FULL));
          end
        end
      end

      // A start and a drain in one cycle leave the fence set with the new VC.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_fence_q[l] <= 1'b0;
          out_fence_vc_q[l*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else if (start) begin
          out_fence_q[l] <= 1'b1;
          out_fence_vc_q[l*VC_BITS+:VC_BITS] <= rcf_fence_vc;
        end else if (drained) begin
          out_fence_q[l] <= 1'b0;
        end
      end

      // the swap and the first grant on the new VC can fall in the same cycle
      always @(*) begin
        out_fence_mark[l] = start || out_fence_q[l];
        out_fence_mark_vc[l*VC_BITS+:VC_BITS] = start ? rcf_fence_vc : fence_vc;
      end
    end
  endgenerate

endmodule
