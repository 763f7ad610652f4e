// Class 0 order bookkeeping of the input port. A segment number tags every class 0
// route decision and moves on whenever the route version has stepped since the VC's
// last decision, so equal tags mean an equal route state however far the 8-bit version
// has wrapped. Each VC keeps its segment and its fence counts in an rvr_inport_order_vc,
// and this level decodes the VC of every event and picks the tag of the decision in hand.
module rvr_inport_order #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    lnk_version,
    trk_c0_valid,
    trk_c0_vc,
    trk_c0_version,
    ord_tag,
    ord_segment_q,
    ing_c0_valid,
    ing_c0_vc,
    ord_arrived_q,
    dep_c0,
    lst_c0_drop_valid_q,
    lst_c0_drop_vc_q,
    lst_c0_launch_s5,
    lst_launch_vc_s5,
    ord_gone_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"
  `include "rvr_inport_desc.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire [VERSION_BITS-1:0] lnk_version;

  // class 0 route result, appended or updated in place
  input wire trk_c0_valid;
  input wire [VC_BITS-1:0] trk_c0_vc;
  input wire [VERSION_BITS-1:0] trk_c0_version;
  output wire [SEG_BITS-1:0] ord_tag;
  output wire [VCS*SEG_BITS-1:0] ord_segment_q;

  // class 0 headers accepted
  input wire ing_c0_valid;
  input wire [VC_BITS-1:0] ing_c0_vc;
  output wire [VCS*FENCE_CNT_BITS-1:0] ord_arrived_q;

  // class 0 packets gone: departures and drops at this input
  input wire [VCS*DEP_BITS-1:0] dep_c0;
  input wire lst_c0_drop_valid_q;
  input wire [VC_BITS-1:0] lst_c0_drop_vc_q;

  // class 0 headers sent into the switch
  input wire lst_c0_launch_s5;
  input wire [VC_BITS-1:0] lst_launch_vc_s5;
  output wire [VCS*FENCE_CNT_BITS-1:0] ord_gone_q;

  // event decode
  integer v;
  reg [VCS-1:0] trk_hit;
  reg [VCS-1:0] ing_hit;
  reg [VCS-1:0] drop_hit;
  reg [VCS-1:0] launch_hit;

  always @(*) begin
    for (v = 0; v < VCS; v = v + 1) begin
      trk_hit[v] = trk_c0_valid && trk_c0_vc == v[VC_BITS-1:0];
      ing_hit[v] = ing_c0_valid && ing_c0_vc == v[VC_BITS-1:0];
      drop_hit[v] = lst_c0_drop_valid_q && lst_c0_drop_vc_q == v[VC_BITS-1:0];
      launch_hit[v] = lst_c0_launch_s5 && lst_launch_vc_s5 == v[VC_BITS-1:0];
    end
  end

  // per-VC state
  wire [SEG_BITS-1:0] segment[0:VCS-1];
  wire [VERSION_BITS-1:0] version[0:VCS-1];
  wire [VCS-1:0] guard;

  genvar g;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_vc
      rvr_inport_order_vc #(
          .RADIX(RADIX)
      ) u_vc (
          .clk(clk),
          .rst_n(rst_n),
          .lnk_version(lnk_version),
          .trk_c0_valid(trk_hit[g]),
          .trk_c0_version(trk_c0_version),
          .ord_segment_q(segment[g]),
          .ord_version_q(version[g]),
          .ord_guard_q(guard[g]),
          .ing_c0_valid(ing_hit[g]),
          .ord_arrived_q(ord_arrived_q[g*FENCE_CNT_BITS+:FENCE_CNT_BITS]),
          .dep_c0(dep_c0[g*DEP_BITS+:DEP_BITS]),
          .lst_c0_drop_valid_q(drop_hit[g]),
          .lst_c0_launch_s5(launch_hit[g]),
          .ord_gone_q(ord_gone_q[g*FENCE_CNT_BITS+:FENCE_CNT_BITS])
      );

      assign ord_segment_q[g*SEG_BITS+:SEG_BITS] = segment[g];
    end
  endgenerate

  // tag of the decision in hand
  wire trk_new = (trk_c0_version != version[trk_c0_vc]) || guard[trk_c0_vc];

  assign ord_tag = segment[trk_c0_vc] + {{(SEG_BITS - 1) {1'b0}}, trk_new};

endmodule
