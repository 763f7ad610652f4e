// Simulation model of the ASAP7 fakeram7_128x64 single-port macro
module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] mem[0:127];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // As in the platform's own models, a write returns the old word of its address and
  // an idle cycle drives X, so read data is good only in the cycle after a read.
  always @(posedge clk) begin
    if (ce_in) rd_out <= mem[addr_in];
    else rd_out <= {64{1'bx}};
  end

endmodule
