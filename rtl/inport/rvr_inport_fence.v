// Remap fence of one input VC's class 0 list, instanced per VC by rvr_inport_lists.
// The head and the second packet each keep their fence flag, fence VC and target. A
// fenced head is held until the gone count of its fence VC has reached the target,
// compared as a signed difference, and once open it stays open, so a long wait
// afterwards cannot wrap the modular compare.
module rvr_inport_fence #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    fnc_ap_head,
    fnc_ap_next,
    fnc_ld_next,
    fnc_move,
    fnc_move_rf,
    ap_fence,
    ap_fence_vc,
    ap_target,
    rf_fence,
    rf_fence_vc,
    rf_target,
    ord_gone_q,
    hd_remap_q
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  input wire clk;
  input wire rst_n;

  // list events of the VC
  input wire fnc_ap_head;
  input wire fnc_ap_next;
  input wire fnc_ld_next;
  input wire fnc_move;
  input wire fnc_move_rf;

  // fence fields of the appended packet and of the descriptor read
  input wire ap_fence;
  input wire [VC_BITS-1:0] ap_fence_vc;
  input wire [FENCE_CNT_BITS-1:0] ap_target;
  input wire rf_fence;
  input wire [VC_BITS-1:0] rf_fence_vc;
  input wire [FENCE_CNT_BITS-1:0] rf_target;

  input wire [VCS*FENCE_CNT_BITS-1:0] ord_gone_q;
  output reg hd_remap_q;

  reg [VC_BITS-1:0] hd_remap_vc_q;
  reg [FENCE_CNT_BITS-1:0] hd_remap_target_q;
  reg nx_remap_q;
  reg [VC_BITS-1:0] nx_remap_vc_q;
  reg [FENCE_CNT_BITS-1:0] nx_remap_target_q;

  // compare at the head
  wire [FENCE_CNT_BITS-1:0] remap_margin = ord_gone_q[hd_remap_vc_q*FENCE_CNT_BITS+:FENCE_CNT_BITS] -
      hd_remap_target_q;
  wire remap_open = !remap_margin[FENCE_CNT_BITS-1];

  // head and second packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_remap_q <= 1'b0;
      nx_remap_q <= 1'b0;
    end else begin
      hd_remap_q <= hd_remap_q & ~remap_open;
      if (fnc_ld_next) nx_remap_q <= rf_fence;
      if (fnc_move) hd_remap_q <= fnc_move_rf ? rf_fence : nx_remap_q;
      if (fnc_ap_head) hd_remap_q <= ap_fence;
      if (fnc_ap_next) nx_remap_q <= ap_fence;
    end
  end

  always @(posedge clk) begin
    if (fnc_ld_next) begin
      nx_remap_vc_q <= rf_fence_vc;
      nx_remap_target_q <= rf_target;
    end
    if (fnc_move) begin
      hd_remap_vc_q <= fnc_move_rf ? rf_fence_vc : nx_remap_vc_q;
      hd_remap_target_q <= fnc_move_rf ? rf_target : nx_remap_target_q;
    end
    if (fnc_ap_head) begin
      hd_remap_vc_q <= ap_fence_vc;
      hd_remap_target_q <= ap_target;
    end
    if (fnc_ap_next) begin
      nx_remap_vc_q <= ap_fence_vc;
      nx_remap_target_q <= ap_target;
    end
  end

endmodule
