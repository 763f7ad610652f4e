// Test plan cover point of the output VC allocator: a remap holds a queue while a
// packet of that class and level waits at a column pool head
module rvr_cover_vcalloc #(
    parameter integer QUEUES = 12,
    parameter integer REQS = 96
) (
    input wire              clk,
    input wire              rst_n,
    input wire [QUEUES-1:0] rcf_hold,
    input wire [  REQS-1:0] out_head_valid
);

  reg [QUEUES-1:0] waiting;
  integer r;

  always @(*) begin
    waiting = '0;
    for (r = 0; r < REQS / QUEUES; r = r + 1) waiting = waiting | out_head_valid[r*QUEUES+:QUEUES];
  end

  c_remap_buffered: cover property (@(posedge clk) disable iff (!rst_n) |(rcf_hold & waiting));

endmodule
