// Class 0 order bookkeeping of the input port. A segment number tags every class 0
// route decision, so that two decisions of one VC with equal tags give one destination
// one output however far the 8-bit version has wrapped. A segment is bound to the bank
// of its first bank-bound decision, and decisions that both banks route alike keep it.
// Each VC keeps its segment and its fence counts in an rvr_inport_order_vc, and this
// level decodes the VC of every event, watches the bank states and OWN_ID, and picks
// the tag in hand.
module rvr_inport_order #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    lnk_version,
    cfg_bank_state,
    cfg_own_group,
    cfg_own_router,
    trk_c0_valid,
    trk_c0_vc,
    trk_c0_version,
    trk_c0_bank,
    trk_c0_same,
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
  input wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state;
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire [LOCAL_IDX_BITS-1:0] cfg_own_router;

  // class 0 route result, appended or updated in place
  input wire trk_c0_valid;
  input wire [VC_BITS-1:0] trk_c0_vc;
  input wire [VERSION_BITS-1:0] trk_c0_version;
  input wire trk_c0_bank;
  input wire trk_c0_same;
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

  // Bank states and OWN_ID, as the route unit reads them in a header's first cycle.
  // Open and close step no route version, yet a bank is rewritten only while open, so
  // a change is carried two cycles to meet the result of the first header that saw it.
  localparam integer CFG_BITS = BANKS * BANK_STATE_BITS + GROUP_IDX_BITS + LOCAL_IDX_BITS;

  wire [CFG_BITS-1:0] cfg_now = {cfg_bank_state, cfg_own_group, cfg_own_router};
  reg [CFG_BITS-1:0] cfg_last_q;
  reg cfg_changed_s2;
  reg cfg_changed_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_last_q <= {CFG_BITS{1'b0}};
      cfg_changed_s2 <= 1'b0;
      cfg_changed_s3 <= 1'b0;
    end else begin
      cfg_last_q <= cfg_now;
      cfg_changed_s2 <= (cfg_now != cfg_last_q);
      cfg_changed_s3 <= cfg_changed_s2;
    end
  end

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
  wire [VCS-1:0] bound;
  wire [VCS-1:0] bank;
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
          .trk_c0_bank(trk_c0_bank),
          .trk_c0_same(trk_c0_same),
          .cfg_changed_s3(cfg_changed_s3),
          .ord_segment_q(segment[g]),
          .ord_version_q(version[g]),
          .ord_bound_q(bound[g]),
          .ord_bank_q(bank[g]),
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
  wire trk_bank_other = !trk_c0_same && bound[trk_c0_vc] && (trk_c0_bank != bank[trk_c0_vc]);
  wire trk_new = (trk_c0_version != version[trk_c0_vc]) || trk_bank_other ||
      guard[trk_c0_vc] || cfg_changed_s3;

  assign ord_tag = segment[trk_c0_vc] + {{(SEG_BITS - 1) {1'b0}}, trk_new};

endmodule
