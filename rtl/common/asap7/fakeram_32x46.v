// Simulation model of the ASAP7 fakeram_32x46 single-port macro
module fakeram_32x46 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 4:0] addr_in,
    input  wire [45:0] wd_in,
    output reg  [45:0] rd_out
);

  reg [45:0] mem[0:31];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // As in the platform's own models, a write returns the old word of its address and
  // an idle cycle drives X, so read data is good only in the cycle after a read.
  always @(posedge clk) begin
    if (ce_in) rd_out <= mem[addr_in];
    else rd_out <= {46{1'bx}};
  end

endmodule
