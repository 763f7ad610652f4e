// Per-port statistics counters and their register window at 0x4000 + 0x100*p.
// The event ports of every port are registered once and decoded into increments of
// SLOTS counters per port, which banks of four ports count in pre-counters and RAM.
// A read is sent to the bank of its port and answered three cycles later, and the
// register bus holds the read until then. A low-word read latches the high word of
// the same value for the following high-word read.
module rvr_ctrl_counters #(
    parameter integer RADIX = 64
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input wire cfg_bus_rd_valid,
    input wire [15:2] cfg_bus_rd_addr,
    output wire cnt_rd_hit,
    output wire cnt_rd_done,
    output wire [31:0] cnt_rd_data,

    // clears from STATS_CTRL
    input wire sta_clear_ports,
    input wire sta_clear_one,
    input wire [5:0] sta_clear_port,

    // events and traffic of every port
    input wire [  RADIX-1:0] inp_ing_evt_valid_q,
    input wire [RADIX*4-1:0] inp_ing_evt_code_q,
    input wire [  RADIX-1:0] inp_rd_evt_valid_q,
    input wire [RADIX*4-1:0] inp_rd_evt_code_q,
    input wire [  RADIX-1:0] rte_evt_valid_q,
    input wire [RADIX*4-1:0] rte_evt_code_q,
    input wire [  RADIX-1:0] out_evt_valid_q,
    input wire [RADIX*4-1:0] out_evt_code_q,
    input wire [  RADIX-1:0] out_crd_excess_q,
    input wire [  RADIX-1:0] lnk_link_up,
    input wire [  RADIX-1:0] rvr_in_flit_valid,
    input wire [  RADIX-1:0] rvr_in_flit_head,
    input wire [  RADIX-1:0] rvr_out_flit_valid,
    input wire [  RADIX-1:0] rvr_out_flit_head
);

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  localparam integer SOURCES = 4;
  localparam integer SLOTS = 19;
  localparam integer CNT_SLOT_BITS = 5;
  localparam integer PRE_BITS = 9;
  localparam integer INC_BITS = 3;
  localparam integer BANK_PORTS = 4;
  localparam integer BANK_SEL_BITS = 2;
  localparam integer CNT_BANKS = (RADIX + BANK_PORTS - 1) / BANK_PORTS;
  localparam integer BANK_BITS = (CNT_BANKS > 1) ? $clog2(CNT_BANKS) : 1;
  localparam integer INDEX_BITS = 6;
  localparam integer EVT_SLOTS = EVT_CODES - 1;
  localparam integer SLOT_PKT_IN = CNT_PKT_IN / 8 - 1;
  localparam integer SLOT_FLIT_IN = CNT_FLIT_IN / 8 - 1;
  localparam integer SLOT_PKT_OUT = CNT_PKT_OUT / 8 - 1;
  localparam integer SLOT_FLIT_OUT = CNT_FLIT_OUT / 8 - 1;
  localparam integer SLOT_EXCESS = {28'd0, EVT_CRD_EXCESS};
  localparam integer SLOT_EXCESS_INDEX = SLOT_EXCESS - 1;
  localparam [1:0] CNT_REGION = REG_CNT_BASE[15:14];
  localparam [6:0] RADIX_LIMIT = RADIX[6:0];
  localparam [4:0] OFFSET_LAST = SLOTS[4:0];

  // event stage
  reg [RADIX*SOURCES-1:0] cnt_evt_valid_q;
  reg [RADIX*SOURCES*EVT_BITS-1:0] cnt_evt_code_q;
  reg [RADIX-1:0] cnt_excess_q;
  reg [RADIX-1:0] cnt_flit_in_q;
  reg [RADIX-1:0] cnt_head_in_q;
  reg [RADIX-1:0] cnt_flit_out_q;
  reg [RADIX-1:0] cnt_head_out_q;
  reg [RADIX-1:0] cnt_clear_q;

  wire [RADIX-1:0] clear_now;

  genvar p;
  genvar s;
  genvar b;

  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_clear
      assign clear_now[p] = sta_clear_ports || (sta_clear_one && (sta_clear_port == p));
    end
  endgenerate

  // Clears are registered with the events so that a clear and the events beside it
  // reach the pre-counters in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt_valid_q <= {(RADIX * SOURCES) {1'b0}};
      cnt_evt_code_q <= {(RADIX * SOURCES * EVT_BITS) {1'b0}};
      cnt_excess_q <= {RADIX{1'b0}};
      cnt_flit_in_q <= {RADIX{1'b0}};
      cnt_head_in_q <= {RADIX{1'b0}};
      cnt_flit_out_q <= {RADIX{1'b0}};
      cnt_head_out_q <= {RADIX{1'b0}};
      cnt_clear_q <= {RADIX{1'b0}};
    end else begin
      cnt_evt_valid_q <= {
        out_evt_valid_q, rte_evt_valid_q, inp_rd_evt_valid_q, inp_ing_evt_valid_q
      };
      cnt_evt_code_q <= {out_evt_code_q, rte_evt_code_q, inp_rd_evt_code_q, inp_ing_evt_code_q};
      cnt_excess_q <= out_crd_excess_q;
      cnt_flit_in_q <= rvr_in_flit_valid & lnk_link_up;
      cnt_head_in_q <= rvr_in_flit_valid & rvr_in_flit_head & lnk_link_up;
      cnt_flit_out_q <= rvr_out_flit_valid;
      cnt_head_out_q <= rvr_out_flit_valid & rvr_out_flit_head;
      cnt_clear_q <= clear_now;
    end
  end

  // increments of every port and slot
  wire [RADIX*SLOTS*INC_BITS-1:0] inc;

  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_inc
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        if (s < EVT_SLOTS) begin : g_code
          localparam [EVT_BITS-1:0] CODE = s + 1;
          wire [SOURCES-1:0] hit;
          genvar k;

          for (k = 0; k < SOURCES; k = k + 1) begin : g_src
            assign hit[k] = cnt_evt_valid_q[k*RADIX+p] &&
                (cnt_evt_code_q[(k*RADIX+p)*EVT_BITS+:EVT_BITS] == CODE);
          end

          wire extra = (s == SLOT_EXCESS_INDEX) ? cnt_excess_q[p] : 1'b0;

          assign inc[(p*SLOTS+s)*INC_BITS+:INC_BITS] = {2'b00, hit[0]} + {2'b00, hit[1]} +
              {2'b00, hit[2]} + {2'b00, hit[3]} + {2'b00, extra};
        end else if (s == SLOT_PKT_IN) begin : g_pkt_in
          assign inc[(p*SLOTS+s)*INC_BITS+:INC_BITS] = {2'b00, cnt_head_in_q[p]};
        end else if (s == SLOT_FLIT_IN) begin : g_flit_in
          assign inc[(p*SLOTS+s)*INC_BITS+:INC_BITS] = {2'b00, cnt_flit_in_q[p]};
        end else if (s == SLOT_PKT_OUT) begin : g_pkt_out
          assign inc[(p*SLOTS+s)*INC_BITS+:INC_BITS] = {2'b00, cnt_head_out_q[p]};
        end else begin : g_flit_out
          assign inc[(p*SLOTS+s)*INC_BITS+:INC_BITS] = {2'b00, cnt_flit_out_q[p]};
        end
      end
    end
  endgenerate

  // read decode
  wire [INDEX_BITS-1:0] rd_port = cfg_bus_rd_addr[13:8];
  wire [4:0] rd_offset = cfg_bus_rd_addr[7:3];
  wire rd_high = cfg_bus_rd_addr[2];

  assign cnt_rd_hit = (cfg_bus_rd_addr[15:14] == CNT_REGION) && ({1'b0, rd_port} < RADIX_LIMIT) &&
      (rd_offset != 5'd0) && (rd_offset <= OFFSET_LAST);

  // one read at a time; the bus holds it until done
  reg cnt_rd_busy_q;
  reg [BANK_BITS-1:0] cnt_rd_bank_q;
  wire rd_issue = cfg_bus_rd_valid && cnt_rd_hit && !cnt_rd_busy_q;
  wire [CNT_SLOT_BITS-1:0] rd_slot = rd_offset - 5'd1;
  wire [BANK_BITS-1:0] rd_bank;
  wire [CNT_BANKS-1:0] bank_valid;
  wire [CNT_BANKS*64-1:0] bank_data;

  if (CNT_BANKS > 1) begin : g_bank_sel
    assign rd_bank = rd_port[BANK_SEL_BITS+:BANK_BITS];
  end else begin : g_one_bank
    assign rd_bank = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_busy_q <= 1'b0;
      cnt_rd_bank_q <= {BANK_BITS{1'b0}};
    end else if (rd_issue) begin
      cnt_rd_busy_q <= 1'b1;
      cnt_rd_bank_q <= rd_bank;
    end else if (cnt_rd_done) begin
      cnt_rd_busy_q <= 1'b0;
    end
  end

  // banks of four ports
  generate
    for (b = 0; b < CNT_BANKS; b = b + 1) begin : g_bank
      wire [BANK_PORTS*SLOTS*INC_BITS-1:0] bank_inc;
      wire [BANK_PORTS-1:0] bank_clear;

      for (p = 0; p < BANK_PORTS; p = p + 1) begin : g_port
        if (b * BANK_PORTS + p < RADIX) begin : g_used
          assign bank_inc[p*SLOTS*INC_BITS+:SLOTS*INC_BITS] =
              inc[(b*BANK_PORTS+p)*SLOTS*INC_BITS+:SLOTS*INC_BITS];
          assign bank_clear[p] = cnt_clear_q[b*BANK_PORTS+p];
        end else begin : g_absent
          assign bank_inc[p*SLOTS*INC_BITS+:SLOTS*INC_BITS] = {(SLOTS * INC_BITS) {1'b0}};
          assign bank_clear[p] = 1'b0;
        end
      end

      rvr_ctrl_cnt_bank #(
          .BANK_PORTS(BANK_PORTS),
          .SLOTS(SLOTS),
          .SLOT_BITS(CNT_SLOT_BITS),
          .PRE_BITS(PRE_BITS),
          .INC_BITS(INC_BITS)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .cnt_inc(bank_inc),
          .cnt_clear(bank_clear),
          .cnt_rd_req(rd_issue && (rd_bank == b)),
          .cnt_rd_port(rd_port[BANK_SEL_BITS-1:0]),
          .cnt_rd_slot(rd_slot),
          .cnt_rd_valid_q(bank_valid[b]),
          .cnt_rd_data_q(bank_data[b*64+:64])
      );
    end
  endgenerate

  // result and high-word latch
  wire [63:0] rd_value = bank_data[cnt_rd_bank_q*64+:64];
  reg cnt_latch_valid_q;
  reg [INDEX_BITS-1:0] cnt_latch_port_q;
  reg [4:0] cnt_latch_offset_q;
  reg [31:0] cnt_latch_high_q;

  wire latch_match = cnt_latch_valid_q && (cnt_latch_port_q == rd_port) &&
      (cnt_latch_offset_q == rd_offset);
  wire latch_cleared = sta_clear_ports || (sta_clear_one && (sta_clear_port == cnt_latch_port_q));

  assign cnt_rd_done = |bank_valid;
  assign cnt_rd_data = !cnt_rd_done ? 32'd0 : !rd_high ? rd_value[31:0] :
      latch_match ? cnt_latch_high_q : rd_value[63:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_latch_valid_q  <= 1'b0;
      cnt_latch_port_q   <= {INDEX_BITS{1'b0}};
      cnt_latch_offset_q <= 5'd0;
      cnt_latch_high_q   <= 32'd0;
    end else if (cnt_rd_done && !rd_high) begin
      cnt_latch_valid_q  <= 1'b1;
      cnt_latch_port_q   <= rd_port;
      cnt_latch_offset_q <= rd_offset;
      cnt_latch_high_q   <= rd_value[63:32];
    end else if (latch_cleared) begin
      cnt_latch_valid_q <= 1'b0;
    end
  end

endmodule
