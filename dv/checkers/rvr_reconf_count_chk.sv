// Bound checker of the route counts: no count goes below zero or past its limit, and
// a busy bit is clear only while its counts are zero
module rvr_reconf_count_chk #(
    parameter int RADIX = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [RADIX*16-1:0] cnt_e0_q,
    input logic [RADIX*16-1:0] cnt_e1_q,
    input logic [RADIX*($clog2(RADIX)+2)-1:0] add_e0,
    input logic [RADIX*($clog2(RADIX)+2)-1:0] add_e1,
    input logic [RADIX*($clog2(RADIX)+2)-1:0] sub_e0,
    input logic [RADIX*($clog2(RADIX)+2)-1:0] sub_e1,
    input logic [RADIX-1:0] pick_e0,
    input logic [RADIX-1:0] pick_e1,
    input logic [RADIX-1:0] nonzero_e0,
    input logic [RADIX-1:0] nonzero_e1,
    input logic [RADIX-1:0] cnt_port_busy_q,
    input logic [1:0] cnt_epoch_busy_q
);

  localparam int CNT_BITS = 16;
  localparam int SUM_BITS = $clog2(RADIX) + 2;
  localparam int TILE_DIM = 1 << ($clog2(RADIX) / 2);
  // packets of one output: every input buffer, a row pool per input, the column pools
  localparam int LIMIT = RADIX * (512 + 64) + TILE_DIM * 64;

  genvar p;
  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_out
      wire [CNT_BITS-1:0] count0 = cnt_e0_q[p*CNT_BITS+:CNT_BITS];
      wire [CNT_BITS-1:0] count1 = cnt_e1_q[p*CNT_BITS+:CNT_BITS];
      wire [CNT_BITS:0] gain0 = {1'b0, count0} + (CNT_BITS + 1)'(add_e0[p*SUM_BITS+:SUM_BITS]);
      wire [CNT_BITS:0] gain1 = {1'b0, count1} + (CNT_BITS + 1)'(add_e1[p*SUM_BITS+:SUM_BITS]);
      wire [CNT_BITS:0] loss0 = (CNT_BITS + 1)'(sub_e0[p*SUM_BITS+:SUM_BITS]) + (CNT_BITS + 1)'(pick_e0[p]);
      wire [CNT_BITS:0] loss1 = (CNT_BITS + 1)'(sub_e1[p*SUM_BITS+:SUM_BITS]) + (CNT_BITS + 1)'(pick_e1[p]);

      // a subtract never takes a count below zero
      a_count_floor :
      assert property (@(posedge clk) disable iff (!rst_n) gain0 >= loss0 && gain1 >= loss1);

      a_count_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(count0) <= LIMIT && int'(count1) <= LIMIT);

      // drained only when both counts are zero
      a_port_busy :
      assert property (@(posedge clk) disable iff (!rst_n) !cnt_port_busy_q[p] |-> !$past(
          nonzero_e0[p]
      ) && !$past(
          nonzero_e1[p]
      ));
    end
  endgenerate

  // the OR tree is two edges behind the counts
  logic [RADIX-1:0] nonzero0_d1, nonzero0_d2, nonzero1_d1, nonzero1_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonzero0_d1 <= '0;
      nonzero0_d2 <= '0;
      nonzero1_d1 <= '0;
      nonzero1_d2 <= '0;
    end else begin
      nonzero0_d1 <= nonzero_e0;
      nonzero0_d2 <= nonzero0_d1;
      nonzero1_d1 <= nonzero_e1;
      nonzero1_d2 <= nonzero1_d1;
    end
  end

  a_epoch_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnt_epoch_busy_q[0] == (|nonzero0_d2)) && (cnt_epoch_busy_q[1] == (|nonzero1_d2)));

endmodule

bind rvr_reconf_count rvr_reconf_count_chk #(
    .RADIX(RADIX)
) u_rvr_reconf_count_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_e0_q(cnt_e0_q),
    .cnt_e1_q(cnt_e1_q),
    .add_e0(add_e0),
    .add_e1(add_e1),
    .sub_e0(sub_e0),
    .sub_e1(sub_e1),
    .pick_e0(pick_e0),
    .pick_e1(pick_e1),
    .nonzero_e0(nonzero_e0),
    .nonzero_e1(nonzero_e1),
    .cnt_port_busy_q(cnt_port_busy_q),
    .cnt_epoch_busy_q(cnt_epoch_busy_q)
);
