// Hint insertion on a local output. One slot's hint goes into each header sent, and
// the slot moves on by one after every header, whatever the port's role.
module rvr_outport_hint (
    clk,
    rst_n,
    cfg_own_role,
    cfg_hint_send,
    rte_slot_hint_q,
    out_hdr_send,
    out_hint_insert,
    out_hint_field
);

  `include "rvr_defs.vh"

  localparam integer FIELD_BITS = RW_HINT_BITS + RW_HINT_SLOT_BITS;

  input wire clk;
  input wire rst_n;
  input wire [ROLE_BITS-1:0] cfg_own_role;
  input wire cfg_hint_send;
  input wire [HINT_VEC_BITS-1:0] rte_slot_hint_q;
  input wire out_hdr_send;
  output wire out_hint_insert;
  output wire [FIELD_BITS-1:0] out_hint_field;

  reg [RW_HINT_SLOT_BITS-1:0] out_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_slot_q <= {RW_HINT_SLOT_BITS{1'b0}};
    else if (out_hdr_send) out_slot_q <= out_slot_q + 1'b1;
  end

  assign out_hint_insert = cfg_hint_send && (cfg_own_role == ROLE_LOCAL);
  assign out_hint_field  = {out_slot_q, rte_slot_hint_q[out_slot_q*RW_HINT_BITS+:RW_HINT_BITS]};

endmodule
