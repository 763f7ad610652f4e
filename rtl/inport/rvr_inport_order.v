// Class 0 order bookkeeping of the input port, per input VC. A segment number tags
// every class 0 route decision and moves on whenever the route version has stepped
// since the VC's last decision, so equal tags mean an equal route state however far
// the 8-bit version has wrapped. The 64-bit arrival and gone counts give the target
// of a packet that carries the remap fence and tell when that fence opens. A drop at
// the input joins the gone count only once its VC has no class 0 packet in the switch.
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
  localparam [SEG_BITS-1:0] SEG_ONE = 1;
  localparam [VERSION_BITS-1:0] VERSION_HALF = 1 << (VERSION_BITS - 1);
  localparam integer FLIGHT_BITS = 12;
  // Drops that wait for their VC to drain are counted as wide as the fence counts,
  // because any number of drops can pass one packet held in the switch.
  localparam integer WAIT_BITS = FENCE_CNT_BITS;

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

  reg [SEG_BITS-1:0] seg_q[0:VCS-1];
  reg [VERSION_BITS-1:0] seg_version_q[0:VCS-1];
  reg [VCS-1:0] seg_guard_q;
  reg [FENCE_CNT_BITS-1:0] arrived_q[0:VCS-1];
  reg [FENCE_CNT_BITS-1:0] gone_q[0:VCS-1];
  reg [FLIGHT_BITS-1:0] flight_q[0:VCS-1];
  reg [WAIT_BITS-1:0] drop_wait_q[0:VCS-1];

  // tag of the decision in hand
  wire trk_new = (trk_c0_version != seg_version_q[trk_c0_vc]) || seg_guard_q[trk_c0_vc];

  assign ord_tag = seg_q[trk_c0_vc] + {{(SEG_BITS - 1) {1'b0}}, trk_new};

  genvar g;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_out
      assign ord_segment_q[g*SEG_BITS+:SEG_BITS] = seg_q[g];
      assign ord_arrived_q[g*FENCE_CNT_BITS+:FENCE_CNT_BITS] = arrived_q[g];
      assign ord_gone_q[g*FENCE_CNT_BITS+:FENCE_CNT_BITS] = gone_q[g];
    end
  endgenerate

  // Equal 8-bit versions can hide a whole turn of the version, so the guard bit
  // forces a new segment once the version has moved half a turn past the last
  // decision.
  integer v;
  integer v_1;
  reg [VERSION_BITS-1:0] distance[0:VCS-1];

  always @(*) begin
    for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
      distance[v_1] = lnk_version - seg_version_q[v_1];
    end
  end

  // Drops at the input wait for the VC's switch traffic to drain. A later packet
  // dropped here would otherwise make up the count of an older one that is still in
  // the switch. The drop comes from the same stage as the lane, so every packet that
  // entered before it is already in the flight count.
  integer v_2;
  reg [FLIGHT_BITS-1:0] flight_next[0:VCS-1];
  reg [WAIT_BITS-1:0] drop_wait_next[0:VCS-1];
  reg [FENCE_CNT_BITS-1:0] drop_done[0:VCS-1];

  always @(*) begin
    for (v_2 = 0; v_2 < VCS; v_2 = v_2 + 1) begin
      flight_next[v_2] = flight_q[v_2] +
          {{(FLIGHT_BITS - 1) {1'b0}}, lst_c0_launch_s5 && lst_launch_vc_s5 == v_2[VC_BITS-1:0]} -
          {{(FLIGHT_BITS - DEP_BITS) {1'b0}}, dep_c0[v_2*DEP_BITS+:DEP_BITS]};
      drop_wait_next[v_2] = drop_wait_q[v_2] +
          {{(WAIT_BITS - 1) {1'b0}}, lst_c0_drop_valid_q && lst_c0_drop_vc_q == v_2[VC_BITS-1:0]};
      drop_done[v_2] = {FENCE_CNT_BITS{1'b0}};
      if (flight_next[v_2] == {FLIGHT_BITS{1'b0}}) begin
        drop_done[v_2] = drop_wait_next[v_2];
        drop_wait_next[v_2] = {WAIT_BITS{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        seg_q[v] <= {SEG_BITS{1'b0}};
        seg_version_q[v] <= {VERSION_BITS{1'b0}};
        arrived_q[v] <= {FENCE_CNT_BITS{1'b0}};
        gone_q[v] <= {FENCE_CNT_BITS{1'b0}};
        flight_q[v] <= {FLIGHT_BITS{1'b0}};
        drop_wait_q[v] <= {WAIT_BITS{1'b0}};
      end
      seg_guard_q <= {VCS{1'b0}};
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        if (trk_c0_valid && trk_c0_vc == v[VC_BITS-1:0]) begin
          seg_q[v] <= ord_tag;
          seg_version_q[v] <= trk_c0_version;
          seg_guard_q[v] <= 1'b0;
        end else if (distance[v] >= VERSION_HALF) begin
          seg_guard_q[v] <= 1'b1;
        end

        arrived_q[v] <= arrived_q[v] +
            {{(FENCE_CNT_BITS - 1) {1'b0}}, ing_c0_valid && ing_c0_vc == v[VC_BITS-1:0]};
        gone_q[v] <= gone_q[v] +
            {{(FENCE_CNT_BITS - DEP_BITS) {1'b0}}, dep_c0[v*DEP_BITS+:DEP_BITS]} + drop_done[v];
        flight_q[v] <= flight_next[v];
        drop_wait_q[v] <= drop_wait_next[v];
      end
    end
  end

endmodule
