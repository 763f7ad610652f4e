// Test plan cover point of every age-class arbiter: a request of the oldest class is
// granted while a younger request waits
module rvr_cover_arb #(
    parameter integer N = 8
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire [N-1:0] age3,
    input wire [N-1:0] gnt,
    input wire         accept
);

  c_arb_oldest_wins: cover property (@(posedge clk) disable iff (!rst_n)
      accept && |(gnt & age3) && |(req & ~age3));

endmodule
