// Bound checks on every rvr_rf_1r1w instance
module rvr_rf_1r1w_chk #(
    parameter integer DEPTH = 64
) (
    input wire                     clk,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] waddr,
    input wire                     re,
    input wire [$clog2(DEPTH)-1:0] raddr
);

  localparam integer ADDR_BITS = $clog2(DEPTH);

  // Checks start at the third edge, because the first edges can come before a reset
  // has reached the unit that drives the RAM. Ones shift in, so X start values clear.
  localparam integer SETTLE_EDGES = 2;
  reg [SETTLE_EDGES-1:0] settle_q;
  wire armed = settle_q[SETTLE_EDGES-1] === 1'b1;

  always @(posedge clk) settle_q <= {settle_q[SETTLE_EDGES-2:0], 1'b1};

  // enables and addresses known
  a_we_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(we));
  a_re_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(re));
  a_waddr_known :
  assert property (@(posedge clk) disable iff (!armed) we |-> !$isunknown(waddr));
  a_raddr_known :
  assert property (@(posedge clk) disable iff (!armed) re |-> !$isunknown(raddr));

  if (DEPTH < (1 << ADDR_BITS)) begin : g_range
    a_waddr_range :
    assert property (@(posedge clk) disable iff (!armed) we |-> 32'(waddr) < DEPTH);
    a_raddr_range :
    assert property (@(posedge clk) disable iff (!armed) re |-> 32'(raddr) < DEPTH);
  end

  // A read of the word being written returns the old word.
  c_same_word :
  cover property (@(posedge clk) we && re && waddr == raddr);
  c_write_then_read :
  cover property (@(posedge clk) we ##1 re && raddr == $past(waddr));

endmodule

bind rvr_rf_1r1w rvr_rf_1r1w_chk #(
    .DEPTH(DEPTH)
) u_rf_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
