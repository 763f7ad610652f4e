// Class 0 order state of one input VC. The segment number steps when a class 0 decision
// of this VC follows another route version, a bank state or OWN_ID change, or is
// bank-bound while the segment is bound to the other bank. The arrival and gone counts
// give the remap fence its target and tell when it opens. A drop at the input joins the
// gone count only once the VC has no class 0 packet in the switch.
module rvr_inport_order_vc #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    lnk_version,
    trk_c0_valid,
    trk_c0_version,
    trk_c0_bank,
    trk_c0_same,
    cfg_changed_s3,
    ord_segment_q,
    ord_version_q,
    ord_bound_q,
    ord_bank_q,
    ord_guard_q,
    ing_c0_valid,
    ord_arrived_q,
    dep_c0,
    lst_c0_drop_valid_q,
    lst_c0_launch_s5,
    ord_gone_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"
  `include "rvr_inport_desc.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam [VERSION_BITS-1:0] VERSION_HALF = 1 << (VERSION_BITS - 1);
  localparam integer FLIGHT_BITS = 12;
  // Drops that wait for their VC to drain are counted as wide as the fence counts,
  // because any number of drops can pass one packet held in the switch.
  localparam integer WAIT_BITS = FENCE_CNT_BITS;

  input wire clk;
  input wire rst_n;
  input wire [VERSION_BITS-1:0] lnk_version;

  // class 0 route result of this VC
  input wire trk_c0_valid;
  input wire [VERSION_BITS-1:0] trk_c0_version;
  input wire trk_c0_bank;
  input wire trk_c0_same;
  input wire cfg_changed_s3;
  output wire [SEG_BITS-1:0] ord_segment_q;
  output wire [VERSION_BITS-1:0] ord_version_q;
  output wire ord_bound_q;
  output wire ord_bank_q;
  output wire ord_guard_q;

  // class 0 header accepted
  input wire ing_c0_valid;
  output wire [FENCE_CNT_BITS-1:0] ord_arrived_q;

  // class 0 packets gone: departures and drops at this input
  input wire [DEP_BITS-1:0] dep_c0;
  input wire lst_c0_drop_valid_q;

  // class 0 header sent into the switch
  input wire lst_c0_launch_s5;
  output wire [FENCE_CNT_BITS-1:0] ord_gone_q;

  reg [SEG_BITS-1:0] seg_q;
  reg [VERSION_BITS-1:0] seg_version_q;
  reg seg_bound_q;
  reg seg_bank_q;
  reg seg_guard_q;
  reg [FENCE_CNT_BITS-1:0] arrived_q;
  reg [FENCE_CNT_BITS-1:0] gone_q;
  reg [FLIGHT_BITS-1:0] flight_q;
  reg [WAIT_BITS-1:0] drop_wait_q;

  assign ord_segment_q = seg_q;
  assign ord_version_q = seg_version_q;
  assign ord_bound_q   = seg_bound_q;
  assign ord_bank_q    = seg_bank_q;
  assign ord_guard_q   = seg_guard_q;
  assign ord_arrived_q = arrived_q;
  assign ord_gone_q    = gone_q;

  // next segment
  wire seg_bank_other = !trk_c0_same && seg_bound_q && (trk_c0_bank != seg_bank_q);
  wire seg_new = (trk_c0_version != seg_version_q) || seg_bank_other ||
      seg_guard_q || cfg_changed_s3;
  wire [SEG_BITS-1:0] seg_next = seg_q + {{(SEG_BITS - 1) {1'b0}}, seg_new};

  // Equal 8-bit versions can hide a whole turn of the version, so the guard bit
  // forces a new segment once the version has moved half a turn past the last
  // decision. It also holds a bank state or OWN_ID change seen since then.
  wire [VERSION_BITS-1:0] distance = lnk_version - seg_version_q;

  // Drops at the input wait for the VC's switch traffic to drain. A later packet
  // dropped here would otherwise make up the count of an older one that is still in
  // the switch. The drop comes from the same stage as the lane, so every packet that
  // entered before it is already in the flight count.
  reg [FLIGHT_BITS-1:0] flight_next;
  reg [WAIT_BITS-1:0] drop_wait_next;
  reg [FENCE_CNT_BITS-1:0] drop_done;

  always @(*) begin
    flight_next = flight_q + {{(FLIGHT_BITS - 1) {1'b0}}, lst_c0_launch_s5} -
        {{(FLIGHT_BITS - DEP_BITS) {1'b0}}, dep_c0};
    drop_wait_next = drop_wait_q + {{(WAIT_BITS - 1) {1'b0}}, lst_c0_drop_valid_q};
    drop_done = {FENCE_CNT_BITS{1'b0}};
    if (flight_next == {FLIGHT_BITS{1'b0}}) begin
      drop_done = drop_wait_next;
      drop_wait_next = {WAIT_BITS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q <= {SEG_BITS{1'b0}};
      seg_version_q <= {VERSION_BITS{1'b0}};
      seg_bound_q <= 1'b0;
      seg_bank_q <= 1'b0;
      seg_guard_q <= 1'b0;
      arrived_q <= {FENCE_CNT_BITS{1'b0}};
      gone_q <= {FENCE_CNT_BITS{1'b0}};
      flight_q <= {FLIGHT_BITS{1'b0}};
      drop_wait_q <= {WAIT_BITS{1'b0}};
    end else begin
      if (trk_c0_valid) begin
        seg_q <= seg_next;
        seg_version_q <= trk_c0_version;
        seg_guard_q <= 1'b0;

        // A new segment starts unbound, and a bank-free decision leaves the binding.
        if (seg_new || !trk_c0_same) begin
          seg_bound_q <= !trk_c0_same;
          seg_bank_q  <= trk_c0_bank;
        end
      end else if (distance >= VERSION_HALF || cfg_changed_s3) begin
        seg_guard_q <= 1'b1;
      end

      arrived_q <= arrived_q + {{(FENCE_CNT_BITS - 1) {1'b0}}, ing_c0_valid};
      gone_q <= gone_q + {{(FENCE_CNT_BITS - DEP_BITS) {1'b0}}, dep_c0} + drop_done;
      flight_q <= flight_next;
      drop_wait_q <= drop_wait_next;
    end
  end

endmodule
