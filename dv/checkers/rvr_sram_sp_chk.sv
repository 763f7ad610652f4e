// Bound checks on every rvr_sram_sp instance
module rvr_sram_sp_chk #(
    parameter integer DEPTH = 128
) (
    input wire                     clk,
    input wire                     ce,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] addr
);

  localparam integer ADDR_BITS = $clog2(DEPTH);

  // Checks start at the third edge, because the first edges can come before a reset
  // has reached the unit that drives the RAM. Ones shift in, so X start values clear.
  localparam integer SETTLE_EDGES = 2;
  reg [SETTLE_EDGES-1:0] settle_q;
  wire armed = settle_q[SETTLE_EDGES-1] === 1'b1;

  always @(posedge clk) settle_q <= {settle_q[SETTLE_EDGES-2:0], 1'b1};

  // An access is a read or a write and never both, so we must be known whenever ce is.
  a_ce_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(ce));
  a_we_known :
  assert property (@(posedge clk) disable iff (!armed) ce |-> !$isunknown(we));
  a_addr_known :
  assert property (@(posedge clk) disable iff (!armed) ce |-> !$isunknown(addr));

  if (DEPTH < (1 << ADDR_BITS)) begin : g_range
    a_addr_range :
    assert property (@(posedge clk) disable iff (!armed) ce |-> 32'(addr) < DEPTH);
  end

  // accesses seen
  c_write :
  cover property (@(posedge clk) ce && we);
  c_read_after_write :
  cover property (@(posedge clk) ce && we ##1 ce && !we);
  c_read_burst :
  cover property (@(posedge clk) ce && !we ##1 ce && !we);

endmodule

bind rvr_sram_sp rvr_sram_sp_chk #(
    .DEPTH(DEPTH)
) u_sram_sp_chk (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
