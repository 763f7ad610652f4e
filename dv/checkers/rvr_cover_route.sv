// Test plan cover point of the route lookup: a source decision whose Valiant entry has
// candidates, every one of them on a port that is not usable
module rvr_cover_route #(
    parameter integer RADIX = 64,
    parameter integer ENTRY_BITS = 44
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [     RADIX-1:0] lnk_usable,
    input wire                  rte_use_entry,
    input wire [ENTRY_BITS-1:0] rte_pf_entry_q
);

  `include "rvr_defs.vh"

  localparam integer INDEX_BITS = (RADIX > 1) ? $clog2(RADIX) : 1;

  reg any_valid;
  reg any_usable;
  reg [31:0] port;
  integer k;

  always @(*) begin
    any_valid  = 1'b0;
    any_usable = 1'b0;
    for (k = 0; k < CANDIDATES; k = k + 1) begin
      port = {26'd0, rte_pf_entry_q[k*GCAND_BITS+GCAND_PORT_LSB+:6]};
      if (rte_pf_entry_q[k*GCAND_BITS+GCAND_VALID_BIT]) begin
        any_valid = 1'b1;
        if ((port < RADIX) && lnk_usable[port[INDEX_BITS-1:0]]) any_usable = 1'b1;
      end
    end
  end

  c_valiant_all_disabled: cover property (@(posedge clk) disable iff (!rst_n)
      rte_use_entry && any_valid && !any_usable);

endmodule
