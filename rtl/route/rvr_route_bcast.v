// Broadcast registers of adaptive selection, one instance per router. Every output's
// occupancy levels and every input's received hint vector are registered once and fan
// out to every route lookup. The hint of each of our own global slots is the highest
// level over the classes of the global ports with that slot number, formed as an OR of
// thermometer codes and registered for the outputs.
module rvr_route_bcast #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    out_occ_q,
    inp_hint,
    cfg_port_role,
    cfg_port_slot,
    rte_occ_bc_q,
    rte_hint_bc_q,
    rte_slot_hint_q
);

  `include "rvr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RADIX*OCC_VEC_BITS-1:0] out_occ_q;
  input wire [RADIX*HINT_VEC_BITS-1:0] inp_hint;
  input wire [RADIX*ROLE_BITS-1:0] cfg_port_role;
  input wire [RADIX*SLOT_BITS-1:0] cfg_port_slot;
  output reg [RADIX*OCC_VEC_BITS-1:0] rte_occ_bc_q;
  output reg [RADIX*HINT_VEC_BITS-1:0] rte_hint_bc_q;
  output reg [HINT_VEC_BITS-1:0] rte_slot_hint_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_occ_bc_q  <= {(RADIX * OCC_VEC_BITS) {1'b0}};
      rte_hint_bc_q <= {(RADIX * HINT_VEC_BITS) {1'b0}};
    end else begin
      rte_occ_bc_q  <= out_occ_q;
      rte_hint_bc_q <= inp_hint;
    end
  end

  // port level as a thermometer code: at least 1, 2, 3
  wire [RADIX*3-1:0] rte_port_therm;

  genvar p;
  genvar c;
  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_port
      wire [CLASSES-1:0] rte_ge1;
      wire [CLASSES-1:0] rte_ge2;
      wire [CLASSES-1:0] rte_ge3;

      for (c = 0; c < CLASSES; c = c + 1) begin : g_class
        wire [OCC_BITS-1:0] rte_level = rte_occ_bc_q[p*OCC_VEC_BITS+c*OCC_BITS+:OCC_BITS];
        assign rte_ge1[c] = |rte_level;
        assign rte_ge2[c] = rte_level[1];
        assign rte_ge3[c] = &rte_level;
      end

      assign rte_port_therm[p*3+:3] = {|rte_ge3, |rte_ge2, |rte_ge1};
    end
  endgenerate

  // Slot hints over our global ports. Each slot ORs the thermometer bits of its ports
  // as one reduction, so the 64 ports form a tree rather than a chain.
  reg [GLOBAL_SLOTS*3-1:0] rte_slot_therm;
  reg [RADIX-1:0] rte_slot_ports;
  reg [RADIX-1:0] rte_therm_bit;
  integer s;
  integer q;
  integer t;

  always @(*) begin
    for (s = 0; s < GLOBAL_SLOTS; s = s + 1) begin
      for (q = 0; q < RADIX; q = q + 1) begin
        rte_slot_ports[q] = cfg_port_role[q*ROLE_BITS+:ROLE_BITS] == ROLE_GLOBAL &&
            cfg_port_slot[q*SLOT_BITS+:SLOT_BITS] == s[SLOT_BITS-1:0];
      end
      for (t = 0; t < 3; t = t + 1) begin
        for (q = 0; q < RADIX; q = q + 1) rte_therm_bit[q] = rte_port_therm[q*3+t];
        rte_slot_therm[s*3+t] = |(rte_slot_ports & rte_therm_bit);
      end
    end
  end

  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_slot_hint_q <= {HINT_VEC_BITS{1'b0}};
    end else begin
      for (h = 0; h < GLOBAL_SLOTS; h = h + 1) begin
        rte_slot_hint_q[h*RW_HINT_BITS+1] <= rte_slot_therm[h*3+1];
        rte_slot_hint_q[h*RW_HINT_BITS] <= rte_slot_therm[h*3] ^ rte_slot_therm[h*3+1] ^
            rte_slot_therm[h*3+2];
      end
    end
  end

endmodule
