// Event totals of the control plane.
// Every port has four event ports and a credit-excess flag, so up to 5*RADIX events
// arrive per cycle. For each code we count them in a three-stage registered tree
// (groups of eight, then of four groups, then the rest) and add the count into a 64-bit total kept as two
// 32-bit halves, with the carry between them registered. A read of the low word
// latches the high word, carry included, for the following read of the high word.
module rvr_ctrl_stats #(
    parameter integer RADIX = 64
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input wire cfg_bus_wr_valid,
    input wire [15:2] cfg_bus_wr_addr,
    input wire [31:0] cfg_bus_wr_data,
    input wire [3:0] cfg_bus_wr_strb,
    input wire cfg_bus_rd_valid,
    input wire [15:2] cfg_bus_rd_addr,
    output wire sta_wr_hit,
    output wire [1:0] sta_wr_resp,
    output wire sta_rd_hit,
    output wire [31:0] sta_rd_data,

    // clears of the per-port counters
    output wire sta_clear_ports,
    output wire sta_clear_one,
    output wire [5:0] sta_clear_port,

    // events of every port
    input wire [  RADIX-1:0] inp_ing_evt_valid_q,
    input wire [RADIX*4-1:0] inp_ing_evt_code_q,
    input wire [  RADIX-1:0] inp_rd_evt_valid_q,
    input wire [RADIX*4-1:0] inp_rd_evt_code_q,
    input wire [  RADIX-1:0] rte_evt_valid_q,
    input wire [RADIX*4-1:0] rte_evt_code_q,
    input wire [  RADIX-1:0] out_evt_valid_q,
    input wire [RADIX*4-1:0] out_evt_code_q,
    input wire [  RADIX-1:0] out_crd_excess_q
);

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  localparam integer SOURCES = 5;
  localparam integer GROUP1 = 8;
  localparam integer EVENTS = (SOURCES * RADIX + GROUP1 - 1) / GROUP1 * GROUP1;
  localparam integer PAD = EVENTS - SOURCES * RADIX;
  localparam [3:0] EXCESS_CODE = EVT_CRD_EXCESS;
  localparam integer GROUP2 = 4;
  localparam integer COUNT1 = EVENTS / GROUP1;
  localparam integer COUNT2 = (COUNT1 + GROUP2 - 1) / GROUP2;
  localparam integer WIDTH1 = 4;
  localparam integer WIDTH2 = 6;
  localparam integer SUM_BITS = $clog2(EVENTS + 1);
  localparam integer WIDTH3 = (SUM_BITS > WIDTH2) ? SUM_BITS : WIDTH2;
  localparam integer TOTALS = EVT_CODES - 1;
  localparam integer CODE_LSB = 3;
  localparam [4:0] FIRST_CODE = 5'd1;
  localparam [4:0] LAST_CODE = TOTALS[4:0];
  localparam [3:0] ALL_STROBES = 4'hF;
  localparam [7:0] EVT_REGION = REG_EVT_BASE[15:8];
  localparam [6:0] RADIX_LIMIT = RADIX[6:0];

  // all event ports side by side, padded to whole groups
  wire [EVENTS-1:0] evt_valid;
  wire [EVENTS*EVT_BITS-1:0] evt_code;

  generate
    if (PAD > 0) begin : g_pad
      assign evt_valid = {
        {PAD{1'b0}},
        out_crd_excess_q,
        out_evt_valid_q,
        rte_evt_valid_q,
        inp_rd_evt_valid_q,
        inp_ing_evt_valid_q
      };
      assign evt_code = {
        {(PAD * EVT_BITS) {1'b0}},
        {RADIX{EXCESS_CODE}},
        out_evt_code_q,
        rte_evt_code_q,
        inp_rd_evt_code_q,
        inp_ing_evt_code_q
      };
    end else begin : g_whole
      assign evt_valid = {
        out_crd_excess_q, out_evt_valid_q, rte_evt_valid_q, inp_rd_evt_valid_q, inp_ing_evt_valid_q
      };
      assign evt_code = {
        {RADIX{EXCESS_CODE}}, out_evt_code_q, rte_evt_code_q, inp_rd_evt_code_q, inp_ing_evt_code_q
      };
    end
  endgenerate

  // clear
  wire wr_ctrl = (cfg_bus_wr_addr == REG_STATS_CTRL[15:2]);
  wire wr_total = (cfg_bus_wr_addr[15:8] == EVT_REGION) &&
      (cfg_bus_wr_addr[7:CODE_LSB] >= FIRST_CODE) &&
      (cfg_bus_wr_addr[7:CODE_LSB] <= LAST_CODE);
  wire [5:0] ctrl_port = cfg_bus_wr_data[STATS_PORT_LSB+:6];
  wire ctrl_port_bad = cfg_bus_wr_data[STATS_CLEAR_PORT_BIT] && ({1'b0, ctrl_port} >= RADIX_LIMIT);
  wire ctrl_ok = (cfg_bus_wr_strb == ALL_STROBES) && !ctrl_port_bad;
  wire ctrl_go = cfg_bus_wr_valid && wr_ctrl && ctrl_ok;
  wire sta_clear = ctrl_go && cfg_bus_wr_data[STATS_CLEAR_BIT];
  wire unused_ctrl_bits = ^{cfg_bus_wr_data[31:STATS_PORT_LSB+6], cfg_bus_wr_data[15:3]};

  assign sta_clear_ports = ctrl_go && cfg_bus_wr_data[STATS_CLEAR_ALL_BIT];
  assign sta_clear_one = ctrl_go && cfg_bus_wr_data[STATS_CLEAR_PORT_BIT];
  assign sta_clear_port = ctrl_port;
  assign sta_wr_hit = wr_ctrl | wr_total;
  assign sta_wr_resp = wr_total ? AXI_RESP_DECERR : ctrl_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;

  // read decode
  wire [4:0] rd_code = cfg_bus_rd_addr[7:CODE_LSB];
  wire rd_high = cfg_bus_rd_addr[2];
  wire rd_total = (cfg_bus_rd_addr[15:8] == EVT_REGION) && (rd_code >= FIRST_CODE) &&
      (rd_code <= LAST_CODE);
  wire rd_ctrl = (cfg_bus_rd_addr == REG_STATS_CTRL[15:2]);
  wire [TOTALS*32-1:0] low_words;
  wire [TOTALS*32-1:0] latched_words;

  // ones in a group of eight events
  function automatic [WIDTH1-1:0] count_group;
    input [GROUP1-1:0] bits;
    integer b;
    begin
      count_group = {WIDTH1{1'b0}};
      for (b = 0; b < GROUP1; b = b + 1)
      count_group = count_group + {{(WIDTH1 - 1) {1'b0}}, bits[b]};
    end
  endfunction

  genvar c;
  genvar e;

  generate
    for (c = 1; c <= TOTALS; c = c + 1) begin : g_code
      reg [COUNT1*WIDTH1-1:0] sta_sum_s1;
      reg [COUNT2*WIDTH2-1:0] sta_sum_s2;
      reg [WIDTH3-1:0] sta_sum_s3;
      reg [31:0] sta_low_q;
      reg [31:0] sta_high_q;
      reg sta_carry_q;
      reg [31:0] sta_latch_q;

      wire [EVENTS-1:0] hit;
      reg [COUNT1*WIDTH1-1:0] sum1;
      reg [COUNT2*WIDTH2-1:0] sum2;
      reg [WIDTH3-1:0] sum3;
      integer i;
      integer k;

      // events of this code
      for (e = 0; e < EVENTS; e = e + 1) begin : g_hit
        assign hit[e] = evt_valid[e] && (evt_code[e*EVT_BITS+:EVT_BITS] == c);
      end

      // counts of this code
      always @(*) begin
        for (i = 0; i < COUNT1; i = i + 1) begin
          sum1[i*WIDTH1+:WIDTH1] = count_group(hit[i*GROUP1+:GROUP1]);
        end

        sum2 = {(COUNT2 * WIDTH2) {1'b0}};
        for (i = 0; i < COUNT2; i = i + 1) begin
          for (k = 0; k < GROUP2; k = k + 1) begin
            if (i * GROUP2 + k < COUNT1)
              sum2[i*WIDTH2+:WIDTH2] = sum2[i*WIDTH2+:WIDTH2] +
                  {{(WIDTH2 - WIDTH1) {1'b0}}, sta_sum_s1[(i*GROUP2+k)*WIDTH1+:WIDTH1]};
          end
        end

        sum3 = {WIDTH3{1'b0}};
        for (i = 0; i < COUNT2; i = i + 1) begin
          sum3 = sum3 + {{(WIDTH3 - WIDTH2) {1'b0}}, sta_sum_s2[i*WIDTH2+:WIDTH2]};
        end
      end

      wire [32:0] low_next = {1'b0, sta_low_q} + {{(33 - WIDTH3) {1'b0}}, sta_sum_s3};
      wire read_low = cfg_bus_rd_valid && rd_total && !rd_high && (rd_code == c);

      // count pipeline and total
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sta_sum_s1  <= {(COUNT1 * WIDTH1) {1'b0}};
          sta_sum_s2  <= {(COUNT2 * WIDTH2) {1'b0}};
          sta_sum_s3  <= {WIDTH3{1'b0}};
          sta_low_q   <= 32'd0;
          sta_high_q  <= 32'd0;
          sta_carry_q <= 1'b0;
        end else if (sta_clear) begin
          sta_sum_s1  <= {(COUNT1 * WIDTH1) {1'b0}};
          sta_sum_s2  <= {(COUNT2 * WIDTH2) {1'b0}};
          sta_sum_s3  <= {WIDTH3{1'b0}};
          sta_low_q   <= 32'd0;
          sta_high_q  <= 32'd0;
          sta_carry_q <= 1'b0;
        end else begin
          sta_sum_s1  <= sum1;
          sta_sum_s2  <= sum2;
          sta_sum_s3  <= sum3;
          sta_low_q   <= low_next[31:0];
          sta_carry_q <= low_next[32];
          sta_high_q  <= sta_high_q + {31'd0, sta_carry_q};
        end
      end

      // A low-word read in the same cycle as a clear latches the old high word, so
      // the pair still reads as the value before the clear.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) sta_latch_q <= 32'd0;
        else if (read_low) sta_latch_q <= sta_high_q + {31'd0, sta_carry_q};
        else if (sta_clear) sta_latch_q <= 32'd0;
      end

      assign low_words[(c-1)*32+:32] = sta_low_q;
      assign latched_words[(c-1)*32+:32] = sta_latch_q;
    end
  endgenerate

  // read mux
  wire [ 4:0] rd_slot = rd_code - FIRST_CODE;
  wire [31:0] total_word = rd_high ? latched_words[rd_slot*32+:32] : low_words[rd_slot*32+:32];

  assign sta_rd_hit  = rd_total | rd_ctrl;
  assign sta_rd_data = rd_total ? total_word : 32'd0;

endmodule
