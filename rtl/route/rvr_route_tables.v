// Route tables of one input port. Each bank of the group table has its own single-port
// RAMs, and the router and terminal tables are flops, so a table write into an open bank
// never meets a lookup, which only reads active or standby banks. A lookup with the
// bank check also reads the same entry of the other bank. After reset the group RAMs
// are cleared in parallel before init_done is set, and a read-back is answered two
// cycles after its request.
module rvr_route_tables (
    clk,
    rst_n,
    rte_lkp_valid,
    rte_lkp_group_valid,
    rte_lkp_bank,
    rte_lkp_group,
    rte_lkp_router,
    rte_lkp_terminal,
    rte_lkp_both,
    rte_group_entry_s2,
    rte_router_entry_s2,
    rte_term_entry_s2,
    rte_other_group_entry_s2,
    rte_other_router_entry_s2,
    rte_other_term_entry_s2,
    rte_pf_read,
    rte_pf_bank,
    rte_pf_group,
    rte_pf_entry,
    cfg_tbl_wr_valid,
    cfg_tbl_wr_sel,
    cfg_tbl_wr_bank,
    cfg_tbl_wr_index,
    cfg_tbl_wr_data,
    cfg_tbl_rd_valid,
    cfg_tbl_rd_sel,
    cfg_tbl_rd_bank,
    cfg_tbl_rd_index,
    rte_tbl_rd_valid_q,
    rte_tbl_rd_data_q,
    rte_init_done_q
);

  `include "rvr_defs.vh"

  localparam integer LOCAL_ENTRIES = BANKS * ROUTERS;
  localparam [GROUP_IDX_BITS-1:0] LAST_GROUP = {GROUP_IDX_BITS{1'b1}};

  input wire clk;
  input wire rst_n;

  // lookup, first cycle
  input wire rte_lkp_valid;
  input wire rte_lkp_group_valid;
  input wire rte_lkp_bank;
  input wire [GROUP_IDX_BITS-1:0] rte_lkp_group;
  input wire [LOCAL_IDX_BITS-1:0] rte_lkp_router;
  input wire [LOCAL_IDX_BITS-1:0] rte_lkp_terminal;
  input wire rte_lkp_both;

  // lookup entries, second cycle
  output wire [GROUP_ENTRY_BITS-1:0] rte_group_entry_s2;
  output reg [ROUTER_ENTRY_BITS-1:0] rte_router_entry_s2;
  output reg [TERM_ENTRY_BITS-1:0] rte_term_entry_s2;

  // entries of the other bank for the bank check, second cycle
  output wire [GROUP_ENTRY_BITS-1:0] rte_other_group_entry_s2;
  output reg [ROUTER_ENTRY_BITS-1:0] rte_other_router_entry_s2;
  output reg [TERM_ENTRY_BITS-1:0] rte_other_term_entry_s2;

  // Valiant prefetch read, answered the next cycle
  input wire rte_pf_read;
  input wire rte_pf_bank;
  input wire [GROUP_IDX_BITS-1:0] rte_pf_group;
  output wire [GROUP_ENTRY_BITS-1:0] rte_pf_entry;

  // table write broadcast
  input wire cfg_tbl_wr_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_wr_sel;
  input wire cfg_tbl_wr_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_wr_index;
  input wire [TBL_DATA_BITS-1:0] cfg_tbl_wr_data;

  // table read-back
  input wire cfg_tbl_rd_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_rd_sel;
  input wire cfg_tbl_rd_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_rd_index;
  output reg rte_tbl_rd_valid_q;
  output reg [TBL_DATA_BITS-1:0] rte_tbl_rd_data_q;

  output reg rte_init_done_q;

  // clear sequence after reset
  reg [GROUP_IDX_BITS-1:0] rte_clear_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_clear_index_q <= {GROUP_IDX_BITS{1'b0}};
      rte_init_done_q   <= 1'b0;
    end else if (!rte_init_done_q) begin
      rte_clear_index_q <= rte_clear_index_q + 1'b1;
      if (rte_clear_index_q == LAST_GROUP) rte_init_done_q <= 1'b1;
    end
  end

  // Group table, two RAMs per bank with the even groups in one and the odd groups in
  // the other. The prefetch reads the half that a lookup leaves free, so it gets a read
  // in every cycle without a second port.
  localparam integer HALF_GROUPS = GROUPS / 2;
  localparam integer HALF_IDX_BITS = GROUP_IDX_BITS - 1;

  wire [GROUP_ENTRY_BITS-1:0] rte_group_rdata[0:BANKS*2-1];
  reg rte_lkp_bank_s2;
  reg rte_lkp_half_s2;

  genvar b;
  genvar h;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_group_bank
      localparam [0:0] BANK_INDEX = b;
      wire rte_wr_hit;
      wire rte_lkp_hit;
      wire rte_rd_hit;
      wire rte_pf_hit;

      assign rte_wr_hit = cfg_tbl_wr_valid && (cfg_tbl_wr_sel == TBL_GROUP) &&
          (cfg_tbl_wr_bank == BANK_INDEX);
      assign rte_lkp_hit = rte_lkp_group_valid && (rte_lkp_bank == BANK_INDEX || rte_lkp_both);
      assign rte_rd_hit = cfg_tbl_rd_valid && (cfg_tbl_rd_sel == TBL_GROUP) &&
          (cfg_tbl_rd_bank == BANK_INDEX);

      assign rte_pf_hit = rte_pf_read && (rte_pf_bank == BANK_INDEX);

      for (h = 0; h < 2; h = h + 1) begin : g_half
        localparam [0:0] HALF_INDEX = h;
        wire rte_wr_half;
        wire rte_lkp_half;
        wire rte_rd_half;
        wire rte_pf_half;
        wire rte_ram_ce;
        wire rte_ram_we;
        reg [HALF_IDX_BITS-1:0] rte_ram_addr;
        wire [GROUP_ENTRY_BITS-1:0] rte_ram_wdata;

        assign rte_wr_half = rte_wr_hit && (cfg_tbl_wr_index[0] == HALF_INDEX);
        assign rte_lkp_half = rte_lkp_hit && (rte_lkp_group[0] == HALF_INDEX);
        assign rte_rd_half = rte_rd_hit && (cfg_tbl_rd_index[0] == HALF_INDEX);
        assign rte_pf_half = rte_pf_hit && (rte_pf_group[0] == HALF_INDEX);

        assign rte_ram_ce = !rte_init_done_q || rte_wr_half || rte_lkp_half || rte_pf_half ||
            rte_rd_half;
        assign rte_ram_we = !rte_init_done_q || rte_wr_half;
        assign rte_ram_wdata = rte_init_done_q ? cfg_tbl_wr_data[GROUP_ENTRY_BITS-1:0] :
            {GROUP_ENTRY_BITS{1'b0}};

        // Table commands run one at a time on an open bank, lookups and bank checks never
        // read an open bank, and the prefetch reads the active bank's other half when a
        // lookup or a check reads it. At most one of these hits a RAM in a cycle, which
        // the route checker asserts.
        always @(*) begin
          if (!rte_init_done_q) rte_ram_addr = rte_clear_index_q[GROUP_IDX_BITS-1:1];
          else if (rte_wr_half) rte_ram_addr = cfg_tbl_wr_index[GROUP_IDX_BITS-1:1];
          else if (rte_lkp_half) rte_ram_addr = rte_lkp_group[GROUP_IDX_BITS-1:1];
          else if (rte_pf_half) rte_ram_addr = rte_pf_group[GROUP_IDX_BITS-1:1];
          else rte_ram_addr = cfg_tbl_rd_index[GROUP_IDX_BITS-1:1];
        end

        rvr_sram_sp #(
            .DEPTH(HALF_GROUPS),
            .WIDTH(GROUP_ENTRY_BITS)
        ) u_group_ram (
            .clk  (clk),
            .ce   (rte_ram_ce),
            .we   (rte_ram_we),
            .addr (rte_ram_addr),
            .wdata(rte_ram_wdata),
            .rdata(rte_group_rdata[b*2+h])
        );
      end
    end
  endgenerate

  assign rte_group_entry_s2 = rte_group_rdata[{rte_lkp_bank_s2, rte_lkp_half_s2}];
  assign rte_other_group_entry_s2 = rte_group_rdata[{!rte_lkp_bank_s2, rte_lkp_half_s2}];

  reg rte_pf_bank_q;
  reg rte_pf_half_q;

  always @(posedge clk) begin
    if (rte_pf_read) begin
      rte_pf_bank_q <= rte_pf_bank;
      rte_pf_half_q <= rte_pf_group[0];
    end
  end

  assign rte_pf_entry = rte_group_rdata[{rte_pf_bank_q, rte_pf_half_q}];

  // router and terminal tables, both banks in flops
  wire rte_router_wr = cfg_tbl_wr_valid && cfg_tbl_wr_sel == TBL_ROUTER;
  wire rte_term_wr = cfg_tbl_wr_valid && cfg_tbl_wr_sel == TBL_TERMINAL;
  wire [LOCAL_IDX_BITS:0] rte_wr_entry = {cfg_tbl_wr_bank, cfg_tbl_wr_index[LOCAL_IDX_BITS-1:0]};
  wire [ROUTER_ENTRY_BITS-1:0] rte_router_table[0:LOCAL_ENTRIES-1];
  wire [TERM_ENTRY_BITS-1:0] rte_term_table[0:LOCAL_ENTRIES-1];

  genvar e;
  generate
    for (e = 0; e < LOCAL_ENTRIES; e = e + 1) begin : g_local_entry
      localparam [LOCAL_IDX_BITS:0] ENTRY_INDEX = e;
      reg [ROUTER_ENTRY_BITS-1:0] rte_router_q;
      reg [  TERM_ENTRY_BITS-1:0] rte_term_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rte_router_q <= {ROUTER_ENTRY_BITS{1'b0}};
        end else if (rte_router_wr && rte_wr_entry == ENTRY_INDEX) begin
          rte_router_q <= cfg_tbl_wr_data[ROUTER_ENTRY_BITS-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rte_term_q <= {TERM_ENTRY_BITS{1'b0}};
        end else if (rte_term_wr && rte_wr_entry == ENTRY_INDEX) begin
          rte_term_q <= cfg_tbl_wr_data[TERM_ENTRY_BITS-1:0];
        end
      end

      assign rte_router_table[e] = rte_router_q;
      assign rte_term_table[e]   = rte_term_q;
    end
  endgenerate

  // lookup registers
  always @(posedge clk) begin
    if (rte_lkp_valid) begin
      rte_lkp_bank_s2 <= rte_lkp_bank;
      rte_lkp_half_s2 <= rte_lkp_group[0];
      rte_router_entry_s2 <= rte_router_table[{rte_lkp_bank, rte_lkp_router}];
      rte_term_entry_s2 <= rte_term_table[{rte_lkp_bank, rte_lkp_terminal}];
    end
  end

  // other bank, loaded only for a check
  always @(posedge clk) begin
    if (rte_lkp_valid && rte_lkp_both) begin
      rte_other_router_entry_s2 <= rte_router_table[{!rte_lkp_bank, rte_lkp_router}];
      rte_other_term_entry_s2   <= rte_term_table[{!rte_lkp_bank, rte_lkp_terminal}];
    end
  end

  // read-back, RAM or flops in the first cycle, answer register in the second
  reg rte_rd_pending_q;
  reg [TBL_SEL_BITS-1:0] rte_rd_sel_q;
  reg rte_rd_bank_q;
  reg rte_rd_half_q;
  reg [LOCAL_IDX_BITS-1:0] rte_rd_index_q;
  reg [TBL_DATA_BITS-1:0] rte_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_rd_pending_q   <= 1'b0;
      rte_tbl_rd_valid_q <= 1'b0;
    end else begin
      rte_rd_pending_q   <= cfg_tbl_rd_valid;
      rte_tbl_rd_valid_q <= rte_rd_pending_q;
    end
  end

  always @(posedge clk) begin
    if (cfg_tbl_rd_valid) begin
      rte_rd_sel_q   <= cfg_tbl_rd_sel;
      rte_rd_bank_q  <= cfg_tbl_rd_bank;
      rte_rd_half_q  <= cfg_tbl_rd_index[0];
      rte_rd_index_q <= cfg_tbl_rd_index[LOCAL_IDX_BITS-1:0];
    end
  end

  always @(*) begin
    rte_rd_data = {TBL_DATA_BITS{1'b0}};
    case (rte_rd_sel_q)
      TBL_GROUP:
      rte_rd_data[GROUP_ENTRY_BITS-1:0] = rte_group_rdata[{rte_rd_bank_q, rte_rd_half_q}];
      TBL_ROUTER:
      rte_rd_data[ROUTER_ENTRY_BITS-1:0] = rte_router_table[{rte_rd_bank_q, rte_rd_index_q}];
      TBL_TERMINAL:
      rte_rd_data[TERM_ENTRY_BITS-1:0] = rte_term_table[{rte_rd_bank_q, rte_rd_index_q}];
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (rte_rd_pending_q) rte_tbl_rd_data_q <= rte_rd_data;
  end

endmodule
