// Route counts: for every output and epoch, the packets that were routed to that
// output with that bank and whose header has not yet been picked there. Inputs send
// an add for every forward route result and a subtract for a re-route's old route and
// for a discard of a routed packet. The notices are added per output in two
// registered stages like the departure network, and each output subtracts its own
// header picks. The busy bits feed the role drain and the epoch-present flags.
module rvr_reconf_count #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    inp_rn_add_valid_q,
    inp_rn_add_port_q,
    inp_rn_add_epoch_q,
    inp_rn_sub_valid_q,
    inp_rn_sub_port_q,
    inp_rn_sub_epoch_q,
    inp_rn_dis_valid_q,
    inp_rn_dis_port_q,
    inp_rn_dis_epoch_q,
    out_hdr_pick_q,
    out_hdr_epoch_q,
    cnt_port_busy_q,
    cnt_epoch_busy_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer CNT_BITS = 16;
  localparam integer PART_BITS = TILE_BITS + 2;
  localparam integer SUM_BITS = PORT_BITS + 2;

  input wire clk;
  input wire rst_n;

  // route notices of every input
  input wire [RADIX-1:0] inp_rn_add_valid_q;
  input wire [RADIX*PORT_BITS-1:0] inp_rn_add_port_q;
  input wire [RADIX-1:0] inp_rn_add_epoch_q;
  input wire [RADIX-1:0] inp_rn_sub_valid_q;
  input wire [RADIX*PORT_BITS-1:0] inp_rn_sub_port_q;
  input wire [RADIX-1:0] inp_rn_sub_epoch_q;
  input wire [RADIX-1:0] inp_rn_dis_valid_q;
  input wire [RADIX*PORT_BITS-1:0] inp_rn_dis_port_q;
  input wire [RADIX-1:0] inp_rn_dis_epoch_q;

  // header picks of every output
  input wire [RADIX-1:0] out_hdr_pick_q;
  input wire [RADIX-1:0] out_hdr_epoch_q;

  output reg [RADIX-1:0] cnt_port_busy_q;
  output reg [1:0] cnt_epoch_busy_q;

  localparam [PART_BITS-1:0] PART_ONE = 1;

  reg [RADIX*CNT_BITS-1:0] cnt_e0_q;
  reg [RADIX*CNT_BITS-1:0] cnt_e1_q;
  wire [RADIX*SUM_BITS-1:0] add_e0;
  wire [RADIX*SUM_BITS-1:0] add_e1;
  wire [RADIX*SUM_BITS-1:0] sub_e0;
  wire [RADIX*SUM_BITS-1:0] sub_e1;
  wire [RADIX-1:0] pick_e0 = out_hdr_pick_q & ~out_hdr_epoch_q;
  wire [RADIX-1:0] pick_e1 = out_hdr_pick_q & out_hdr_epoch_q;
  wire [RADIX-1:0] nonzero_e0;
  wire [RADIX-1:0] nonzero_e1;

  genvar p, r, i;
  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_out
      localparam [PORT_BITS-1:0] OUT = p;

      reg [TILE_DIM*PART_BITS-1:0] add0_q;
      reg [TILE_DIM*PART_BITS-1:0] add1_q;
      reg [TILE_DIM*PART_BITS-1:0] sub0_q;
      reg [TILE_DIM*PART_BITS-1:0] sub1_q;
      reg [SUM_BITS-1:0] add0;
      reg [SUM_BITS-1:0] add1;
      reg [SUM_BITS-1:0] sub0;
      reg [SUM_BITS-1:0] sub1;
      integer k;

      assign nonzero_e0[p] = (cnt_e0_q[p*CNT_BITS+:CNT_BITS] != {CNT_BITS{1'b0}});
      assign nonzero_e1[p] = (cnt_e1_q[p*CNT_BITS+:CNT_BITS] != {CNT_BITS{1'b0}});
      assign add_e0[p*SUM_BITS+:SUM_BITS] = add0;
      assign add_e1[p*SUM_BITS+:SUM_BITS] = add1;
      assign sub_e0[p*SUM_BITS+:SUM_BITS] = sub0;
      assign sub_e1[p*SUM_BITS+:SUM_BITS] = sub1;

      // notices of each tile row of inputs
      for (r = 0; r < TILE_DIM; r = r + 1) begin : g_row
        wire [TILE_DIM-1:0] hit_add;
        wire [TILE_DIM-1:0] hit_sub;
        wire [TILE_DIM-1:0] hit_dis;
        reg [PART_BITS-1:0] part_add0;
        reg [PART_BITS-1:0] part_add1;
        reg [PART_BITS-1:0] part_sub0;
        reg [PART_BITS-1:0] part_sub1;
        integer b;

        for (i = 0; i < TILE_DIM; i = i + 1) begin : g_in
          localparam integer IN = r * TILE_DIM + i;
          assign hit_add[i] = inp_rn_add_valid_q[IN] && (inp_rn_add_port_q[IN*PORT_BITS+:PORT_BITS] == OUT);
          assign hit_sub[i] = inp_rn_sub_valid_q[IN] && (inp_rn_sub_port_q[IN*PORT_BITS+:PORT_BITS] == OUT);
          assign hit_dis[i] = inp_rn_dis_valid_q[IN] && (inp_rn_dis_port_q[IN*PORT_BITS+:PORT_BITS] == OUT);
        end

        always @(*) begin
          part_add0 = {PART_BITS{1'b0}};
          part_add1 = {PART_BITS{1'b0}};
          part_sub0 = {PART_BITS{1'b0}};
          part_sub1 = {PART_BITS{1'b0}};
          for (b = 0; b < TILE_DIM; b = b + 1) begin
            if (hit_add[b] && !inp_rn_add_epoch_q[r*TILE_DIM+b]) part_add0 = part_add0 + PART_ONE;
            if (hit_add[b] && inp_rn_add_epoch_q[r*TILE_DIM+b]) part_add1 = part_add1 + PART_ONE;
            if (hit_sub[b] && !inp_rn_sub_epoch_q[r*TILE_DIM+b]) part_sub0 = part_sub0 + PART_ONE;
            if (hit_sub[b] && inp_rn_sub_epoch_q[r*TILE_DIM+b]) part_sub1 = part_sub1 + PART_ONE;
            if (hit_dis[b] && !inp_rn_dis_epoch_q[r*TILE_DIM+b]) part_sub0 = part_sub0 + PART_ONE;
            if (hit_dis[b] && inp_rn_dis_epoch_q[r*TILE_DIM+b]) part_sub1 = part_sub1 + PART_ONE;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            add0_q[r*PART_BITS+:PART_BITS] <= {PART_BITS{1'b0}};
            add1_q[r*PART_BITS+:PART_BITS] <= {PART_BITS{1'b0}};
            sub0_q[r*PART_BITS+:PART_BITS] <= {PART_BITS{1'b0}};
            sub1_q[r*PART_BITS+:PART_BITS] <= {PART_BITS{1'b0}};
          end else begin
            add0_q[r*PART_BITS+:PART_BITS] <= part_add0;
            add1_q[r*PART_BITS+:PART_BITS] <= part_add1;
            sub0_q[r*PART_BITS+:PART_BITS] <= part_sub0;
            sub1_q[r*PART_BITS+:PART_BITS] <= part_sub1;
          end
        end
      end

      // sum over the rows
      always @(*) begin
        add0 = {SUM_BITS{1'b0}};
        add1 = {SUM_BITS{1'b0}};
        sub0 = {SUM_BITS{1'b0}};
        sub1 = {SUM_BITS{1'b0}};
        for (k = 0; k < TILE_DIM; k = k + 1) begin
          add0 = add0 + {{(SUM_BITS - PART_BITS) {1'b0}}, add0_q[k*PART_BITS+:PART_BITS]};
          add1 = add1 + {{(SUM_BITS - PART_BITS) {1'b0}}, add1_q[k*PART_BITS+:PART_BITS]};
          sub0 = sub0 + {{(SUM_BITS - PART_BITS) {1'b0}}, sub0_q[k*PART_BITS+:PART_BITS]};
          sub1 = sub1 + {{(SUM_BITS - PART_BITS) {1'b0}}, sub1_q[k*PART_BITS+:PART_BITS]};
        end
      end

      // the count and this output's header picks
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_e0_q[p*CNT_BITS+:CNT_BITS] <= {CNT_BITS{1'b0}};
          cnt_e1_q[p*CNT_BITS+:CNT_BITS] <= {CNT_BITS{1'b0}};
          cnt_port_busy_q[p] <= 1'b0;
        end else begin
          cnt_e0_q[p*CNT_BITS+:CNT_BITS] <= cnt_e0_q[p*CNT_BITS+:CNT_BITS] +
              {{(CNT_BITS - SUM_BITS) {1'b0}}, add_e0[p*SUM_BITS+:SUM_BITS]} - {{(CNT_BITS - SUM_BITS) {1'b0}}, sub_e0[p*SUM_BITS+:SUM_BITS]} -
              {{(CNT_BITS - 1) {1'b0}}, pick_e0[p]};
          cnt_e1_q[p*CNT_BITS+:CNT_BITS] <= cnt_e1_q[p*CNT_BITS+:CNT_BITS] +
              {{(CNT_BITS - SUM_BITS) {1'b0}}, add_e1[p*SUM_BITS+:SUM_BITS]} - {{(CNT_BITS - SUM_BITS) {1'b0}}, sub_e1[p*SUM_BITS+:SUM_BITS]} -
              {{(CNT_BITS - 1) {1'b0}}, pick_e1[p]};
          cnt_port_busy_q[p] <= nonzero_e0[p] || nonzero_e1[p];
        end
      end
    end
  endgenerate

  // epoch busy, ORed over the outputs in two registered stages
  reg [TILE_DIM-1:0] group_e0_q;
  reg [TILE_DIM-1:0] group_e1_q;

  always @(posedge clk or negedge rst_n) begin : b_epoch_or
    integer g;
    integer m;
    reg any0;
    reg any1;

    if (!rst_n) begin
      group_e0_q <= {TILE_DIM{1'b0}};
      group_e1_q <= {TILE_DIM{1'b0}};
      cnt_epoch_busy_q <= 2'b00;
    end else begin
      for (g = 0; g < TILE_DIM; g = g + 1) begin
        any0 = 1'b0;
        any1 = 1'b0;
        for (m = 0; m < TILE_DIM; m = m + 1) begin
          any0 = any0 || nonzero_e0[g*TILE_DIM+m];
          any1 = any1 || nonzero_e1[g*TILE_DIM+m];
        end
        group_e0_q[g] <= any0;
        group_e1_q[g] <= any1;
      end
      cnt_epoch_busy_q <= {|group_e1_q, |group_e0_q};
    end
  end

endmodule
