// Reachability of the oldest age class at the tile column arbiter, radix 4
module fv_column_age (
    input wire        clk,
    input wire        rst_n,
    input wire [23:0] head_valid,
    input wire [23:0] head_head,
    input wire [23:0] head_tail,
    input wire [23:0] head_orow,
    input wire [95:0] head_ql,
    input wire [23:0] second_valid,
    input wire [23:0] second_head,
    input wire [23:0] second_tail,
    input wire [23:0] second_orow,
    input wire [95:0] second_ql,
    input wire        tile_col,
    input wire [ 1:0] row_valid,
    input wire [ 1:0] row_col,
    input wire [ 7:0] row_vc,
    input wire [ 1:0] row_orow,
    input wire [ 3:0] row_class,
    input wire [ 3:0] row_level,
    input wire [ 1:0] row_head,
    input wire [ 1:0] row_tail,
    input wire [ 1:0] ccrd_valid,
    input wire [ 7:0] ccrd_ql,
    input wire [ 1:0] ccrd_pool
);

  fv_tile_alloc u_fv (.*);

  wire [1:0] col_req = u_fv.dut.g_column[0].u_column_arb.req;
  wire [1:0] col_age3 = u_fv.dut.g_column[0].u_column_arb.age3;
  wire [1:0] col_gnt = u_fv.dut.g_column[0].u_column_arb.gnt;
  wire col_accept = u_fv.dut.g_column[0].u_column_arb.accept;
  wire [11:0] pool_req = u_fv.dut.g_pool[0].u_pool_arb.req;
  wire [11:0] pool_age3 = u_fv.dut.g_pool[0].u_pool_arb.age3;

  always @(*) begin
    if (rst_n) begin
      // the pool arbiter's oldest class, as a check that the wrapper can age a request
      cover (|(pool_req & pool_age3));
      cover (|(col_req & col_age3));
      cover (col_accept && |(col_gnt & col_age3) && |(col_req & ~col_age3));
    end
  end

endmodule
