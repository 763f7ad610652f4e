// Occupancy levels of one output, per class, from its downstream credit counters.
// The first stage adds the reserved credits of the class's three mapped VCs and the
// shared credits in pairs, the second adds the pairs and counts the thresholds that
// the total is below, so a level is two cycles behind the counters.
module rvr_outport_occ (
    clk,
    rst_n,
    out_rsv_crd_q,
    out_shr_crd_q,
    cfg_vc_map,
    cfg_occ_thresh,
    out_occ_q
);

  `include "rvr_defs.vh"

  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer PAIR_BITS = CRD_COUNT_BITS + 1;
  localparam integer HELD_BITS = CRD_COUNT_BITS + 2;

  input wire clk;
  input wire rst_n;
  input wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd_q;
  input wire [CRD_COUNT_BITS-1:0] out_shr_crd_q;
  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;
  input wire [3*OCC_LIMIT_BITS-1:0] cfg_occ_thresh;
  output reg [OCC_VEC_BITS-1:0] out_occ_q;

  wire [HELD_BITS-1:0] out_limit1 = {2'b00, cfg_occ_thresh[0*OCC_LIMIT_BITS+:OCC_LIMIT_BITS]};
  wire [HELD_BITS-1:0] out_limit2 = {2'b00, cfg_occ_thresh[1*OCC_LIMIT_BITS+:OCC_LIMIT_BITS]};
  wire [HELD_BITS-1:0] out_limit3 = {2'b00, cfg_occ_thresh[2*OCC_LIMIT_BITS+:OCC_LIMIT_BITS]};

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire [VC_BITS-1:0] out_vc0 = cfg_vc_map[(c*LEVELS+0)*VC_BITS+:VC_BITS];
      wire [VC_BITS-1:0] out_vc1 = cfg_vc_map[(c*LEVELS+1)*VC_BITS+:VC_BITS];
      wire [VC_BITS-1:0] out_vc2 = cfg_vc_map[(c*LEVELS+2)*VC_BITS+:VC_BITS];
      wire [CRD_COUNT_BITS-1:0] out_rsv0 = out_rsv_crd_q[out_vc0*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      wire [CRD_COUNT_BITS-1:0] out_rsv1 = out_rsv_crd_q[out_vc1*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      wire [CRD_COUNT_BITS-1:0] out_rsv2 = out_rsv_crd_q[out_vc2*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      reg [PAIR_BITS-1:0] out_pair_a_q;
      reg [PAIR_BITS-1:0] out_pair_b_q;
      wire [HELD_BITS-1:0] out_held = {1'b0, out_pair_a_q} + {1'b0, out_pair_b_q};
      wire [1:0] out_below12 = {1'b0, out_held < out_limit1} + {1'b0, out_held < out_limit2};

      // pair sums
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_pair_a_q <= {PAIR_BITS{1'b0}};
          out_pair_b_q <= {PAIR_BITS{1'b0}};
        end else begin
          out_pair_a_q <= {1'b0, out_rsv0} + {1'b0, out_rsv1};
          out_pair_b_q <= {1'b0, out_rsv2} + {1'b0, out_shr_crd_q};
        end
      end

      // level, the number of thresholds above the held credits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_occ_q[c*OCC_BITS+:OCC_BITS] <= {OCC_BITS{1'b0}};
        end else begin
          out_occ_q[c*OCC_BITS+:OCC_BITS] <= out_below12 + {1'b0, out_held < out_limit3};
        end
      end
    end
  endgenerate

endmodule
