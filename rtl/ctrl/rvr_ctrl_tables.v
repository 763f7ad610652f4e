// Bank states and table commands of the control plane.
// BANK_CMD opens, closes and commits banks. TBL_CMD writes TBL_DATA into the entry
// named by TBL_ADDR with a one-cycle broadcast to every route lookup, or reads the
// entry back from port 0 and holds the write response until the answer has been
// loaded into TBL_DATA.
module rvr_ctrl_tables (
    input wire clk,
    input wire rst_n,

    // register bus
    input wire cfg_bus_wr_valid,
    input wire [15:2] cfg_bus_wr_addr,
    input wire [31:0] cfg_bus_wr_data,
    input wire [3:0] cfg_bus_wr_strb,
    input wire [15:2] cfg_bus_rd_addr,
    output wire cfg_tab_wr_hit,
    output wire cfg_tab_wr_done,
    output wire [1:0] cfg_tab_wr_resp,
    output wire cfg_tab_rd_hit,
    output reg [31:0] cfg_tab_rd_data,

    // bank state
    output reg [3:0] cfg_bank_state_q,
    output wire cfg_bank_commit,

    // table broadcast and read-back
    output reg cfg_tbl_wr_valid,
    output reg [1:0] cfg_tbl_wr_sel,
    output reg cfg_tbl_wr_bank,
    output reg [9:0] cfg_tbl_wr_index,
    output reg [43:0] cfg_tbl_wr_data,
    output reg cfg_tbl_rd_valid,
    output reg [1:0] cfg_tbl_rd_sel,
    output reg cfg_tbl_rd_bank,
    output reg [9:0] cfg_tbl_rd_index,
    input wire rte_tbl_rd_valid_q,
    input wire [43:0] rte_tbl_rd_data_q,
    input wire rte_init_done_q
);

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  localparam integer DATA1_BITS = TBL_DATA_BITS - 32;
  localparam [3:0] ALL_STROBES = 4'hF;

  // byte-wise write merge
  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer b;
    begin
      merge = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        if (strb[b]) merge[8*b+:8] = new_value[8*b+:8];
      end
    end
  endfunction

  reg [GROUP_IDX_BITS-1:0] cfg_tbl_index_q;
  reg [TBL_SEL_BITS-1:0] cfg_tbl_sel_q;
  reg cfg_tbl_bank_q;
  reg [31:0] cfg_tbl_data0_q;
  reg [DATA1_BITS-1:0] cfg_tbl_data1_q;
  reg cfg_tbl_busy_q;

  wire [BANK_STATE_BITS-1:0] bank0_state = cfg_bank_state_q[0+:BANK_STATE_BITS];
  wire [BANK_STATE_BITS-1:0] bank1_state = cfg_bank_state_q[BANK_STATE_BITS+:BANK_STATE_BITS];
  wire active_bank = (bank1_state == BANK_ACTIVE);

  // register images as read
  wire [31:0] addr_image = {11'd0, cfg_tbl_bank_q, 2'd0, cfg_tbl_sel_q, 6'd0, cfg_tbl_index_q};
  wire [31:0] data1_image = {{(32 - DATA1_BITS) {1'b0}}, cfg_tbl_data1_q};
  reg [31:0] status_image;

  always @(*) begin
    status_image = 32'd0;
    status_image[0+:BANK_STATE_BITS] = bank0_state;
    status_image[BANK_STATE_BITS+:BANK_STATE_BITS] = bank1_state;
    status_image[BANK_STATUS_ACTIVE_BIT] = active_bank;
    status_image[BANK_STATUS_INIT_BIT] = rte_init_done_q;
  end

  // write decode
  wire wr_addr = (cfg_bus_wr_addr == REG_TBL_ADDR[15:2]);
  wire wr_data0 = (cfg_bus_wr_addr == REG_TBL_DATA0[15:2]);
  wire wr_data1 = (cfg_bus_wr_addr == REG_TBL_DATA1[15:2]);
  wire wr_tbl_cmd = (cfg_bus_wr_addr == REG_TBL_CMD[15:2]);
  wire wr_bank_cmd = (cfg_bus_wr_addr == REG_BANK_CMD[15:2]);
  wire wr_status = (cfg_bus_wr_addr == REG_BANK_STATUS[15:2]);
  wire full_word = (cfg_bus_wr_strb == ALL_STROBES);

  reg [31:0] wr_image;

  always @(*) begin
    case (cfg_bus_wr_addr)
      REG_TBL_ADDR[15:2]: wr_image = addr_image;
      REG_TBL_DATA1[15:2]: wr_image = data1_image;
      default: wr_image = cfg_tbl_data0_q;
    endcase
  end

  wire [31:0] wr_merged = merge(wr_image, cfg_bus_wr_data, cfg_bus_wr_strb);

  // bank command check
  wire [1:0] bank_cmd = cfg_bus_wr_data[1:0];
  wire bank_sel = cfg_bus_wr_data[BANK_CMD_BANK_BIT];
  wire [BANK_STATE_BITS-1:0] sel_state = bank_sel ? bank1_state : bank0_state;
  wire [BANK_STATE_BITS-1:0] other_state = active_bank ? bank0_state : bank1_state;
  wire bank_open_ok = (bank_cmd == BANK_CMD_OPEN) && (sel_state == BANK_STANDBY);
  wire bank_close_ok = (bank_cmd == BANK_CMD_CLOSE) && (sel_state == BANK_OPEN);
  wire bank_commit_ok = (bank_cmd == BANK_CMD_COMMIT) && (other_state == BANK_STANDBY);
  wire bank_ok = full_word && (bank_open_ok || bank_close_ok || bank_commit_ok);
  wire bank_go = cfg_bus_wr_valid && wr_bank_cmd && bank_ok;

  assign cfg_bank_commit = bank_go && bank_commit_ok;

  // table command check
  wire [1:0] tbl_cmd = cfg_bus_wr_data[1:0];
  wire tbl_cmd_known = (cfg_bus_wr_data[31:2] == 30'd0) &&
      ((tbl_cmd == TBL_CMD_WRITE) || (tbl_cmd == TBL_CMD_READ));
  wire [BANK_STATE_BITS-1:0] tbl_bank_state = cfg_tbl_bank_q ? bank1_state : bank0_state;
  // router and terminal tables hold 32 entries each
  wire tbl_index_ok = (cfg_tbl_sel_q == TBL_GROUP) ||
      (cfg_tbl_index_q[GROUP_IDX_BITS-1:LOCAL_IDX_BITS] == {(GROUP_IDX_BITS - LOCAL_IDX_BITS) {1'b0}});
  wire tbl_ok = full_word && tbl_cmd_known && rte_init_done_q && (tbl_bank_state == BANK_OPEN) &&
      (cfg_tbl_sel_q != 2'd3) && tbl_index_ok;
  wire tbl_start = cfg_bus_wr_valid && wr_tbl_cmd && !cfg_tbl_busy_q && tbl_ok;
  wire tbl_write_go = tbl_start && (tbl_cmd == TBL_CMD_WRITE);
  wire tbl_read_go = tbl_start && (tbl_cmd == TBL_CMD_READ);
  wire tbl_answer = cfg_tbl_busy_q && rte_tbl_rd_valid_q;

  assign cfg_tab_wr_hit = wr_addr | wr_data0 | wr_data1 | wr_tbl_cmd | wr_bank_cmd | wr_status;
  assign cfg_tab_wr_done = !wr_tbl_cmd || (cfg_tbl_busy_q ? tbl_answer : !tbl_read_go);
  assign cfg_tab_wr_resp = wr_status ? AXI_RESP_DECERR :
      (wr_bank_cmd && !bank_ok) ? AXI_RESP_SLVERR :
      (wr_tbl_cmd && !cfg_tbl_busy_q && !tbl_ok) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // bank state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bank_state_q <= {BANK_STANDBY, BANK_ACTIVE};
    end else if (bank_go) begin
      if (bank_commit_ok) begin
        cfg_bank_state_q[0+:BANK_STATE_BITS] <= active_bank ? BANK_ACTIVE : BANK_STANDBY;
        cfg_bank_state_q[BANK_STATE_BITS+:BANK_STATE_BITS] <= active_bank ? BANK_STANDBY :
            BANK_ACTIVE;
      end else if (!bank_sel) begin
        cfg_bank_state_q[0+:BANK_STATE_BITS] <= bank_open_ok ? BANK_OPEN : BANK_STANDBY;
      end else begin
        cfg_bank_state_q[BANK_STATE_BITS+:BANK_STATE_BITS] <= bank_open_ok ? BANK_OPEN :
            BANK_STANDBY;
      end
    end
  end

  // window registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_tbl_index_q <= {GROUP_IDX_BITS{1'b0}};
      cfg_tbl_sel_q   <= TBL_GROUP;
      cfg_tbl_bank_q  <= 1'b0;
      cfg_tbl_data0_q <= 32'd0;
      cfg_tbl_data1_q <= {DATA1_BITS{1'b0}};
    end else if (tbl_answer) begin
      cfg_tbl_data0_q <= rte_tbl_rd_data_q[31:0];
      cfg_tbl_data1_q <= rte_tbl_rd_data_q[TBL_DATA_BITS-1:32];
    end else if (cfg_bus_wr_valid) begin
      if (wr_addr) begin
        cfg_tbl_index_q <= wr_merged[GROUP_IDX_BITS-1:0];
        cfg_tbl_sel_q   <= wr_merged[TBL_ADDR_SEL_LSB+:TBL_SEL_BITS];
        cfg_tbl_bank_q  <= wr_merged[TBL_ADDR_BANK_BIT];
      end
      if (wr_data0) cfg_tbl_data0_q <= wr_merged;
      if (wr_data1) cfg_tbl_data1_q <= wr_merged[DATA1_BITS-1:0];
    end
  end

  // command sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_tbl_busy_q   <= 1'b0;
      cfg_tbl_wr_valid <= 1'b0;
      cfg_tbl_rd_valid <= 1'b0;
    end else begin
      cfg_tbl_wr_valid <= tbl_write_go;
      cfg_tbl_rd_valid <= tbl_read_go;
      if (tbl_read_go) cfg_tbl_busy_q <= 1'b1;
      else if (tbl_answer) cfg_tbl_busy_q <= 1'b0;
    end
  end

  // broadcast fields, meaningful only with their valid
  always @(posedge clk) begin
    if (tbl_write_go) begin
      cfg_tbl_wr_sel   <= cfg_tbl_sel_q;
      cfg_tbl_wr_bank  <= cfg_tbl_bank_q;
      cfg_tbl_wr_index <= cfg_tbl_index_q;
      cfg_tbl_wr_data  <= {cfg_tbl_data1_q, cfg_tbl_data0_q};
    end
    if (tbl_read_go) begin
      cfg_tbl_rd_sel   <= cfg_tbl_sel_q;
      cfg_tbl_rd_bank  <= cfg_tbl_bank_q;
      cfg_tbl_rd_index <= cfg_tbl_index_q;
    end
  end

  // read mux; the command registers read as zero
  reg rd_hit;

  always @(*) begin
    rd_hit = 1'b1;
    case (cfg_bus_rd_addr)
      REG_TBL_ADDR[15:2]: cfg_tab_rd_data = addr_image;
      REG_TBL_DATA0[15:2]: cfg_tab_rd_data = cfg_tbl_data0_q;
      REG_TBL_DATA1[15:2]: cfg_tab_rd_data = data1_image;
      REG_BANK_STATUS[15:2]: cfg_tab_rd_data = status_image;
      REG_TBL_CMD[15:2], REG_BANK_CMD[15:2]: cfg_tab_rd_data = 32'd0;
      default: begin
        rd_hit = 1'b0;
        cfg_tab_rd_data = 32'd0;
      end
    endcase
  end

  assign cfg_tab_rd_hit = rd_hit;

endmodule
