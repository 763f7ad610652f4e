// AXI4-Lite slave front end of the control plane.
// Each of the five channels passes through a two-entry buffer with a registered
// ready, so address and data can arrive in any order and one write and one read
// can complete per cycle. A write executes once its address and data are both
// buffered and the B buffer has room, and it stays at the head until the register
// file reports it done, which lets a table read hold its response. A read likewise
// stays on the bus until it is done, which lets a statistics counter answer later.
module rvr_ctrl_axil (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input wire rvr_axi_awvalid,
    output wire rvr_axi_awready,
    input wire [15:0] rvr_axi_awaddr,
    input wire rvr_axi_wvalid,
    output wire rvr_axi_wready,
    input wire [31:0] rvr_axi_wdata,
    input wire [3:0] rvr_axi_wstrb,
    output wire rvr_axi_bvalid,
    input wire rvr_axi_bready,
    output wire [1:0] rvr_axi_bresp,
    input wire rvr_axi_arvalid,
    output wire rvr_axi_arready,
    input wire [15:0] rvr_axi_araddr,
    output wire rvr_axi_rvalid,
    input wire rvr_axi_rready,
    output wire [31:0] rvr_axi_rdata,
    output wire [1:0] rvr_axi_rresp,

    // register bus
    output wire cfg_bus_wr_valid,
    output wire [15:2] cfg_bus_wr_addr,
    output wire [31:0] cfg_bus_wr_data,
    output wire [3:0] cfg_bus_wr_strb,
    input wire cfg_bus_wr_done,
    input wire [1:0] cfg_bus_wr_resp,
    output wire cfg_bus_rd_valid,
    output wire [15:2] cfg_bus_rd_addr,
    input wire cfg_bus_rd_done,
    input wire [31:0] cfg_bus_rd_data,
    input wire [1:0] cfg_bus_rd_resp
);

  `include "rvr_regs.vh"

  localparam integer WR_BITS = AXI_DATA_BITS + AXI_DATA_BITS / 8;
  localparam integer RD_BITS = AXI_DATA_BITS + 2;
  localparam integer WORD_BITS = AXI_ADDR_BITS - 2;

  // Registers are whole words, so the byte offset within a word is dropped.
  wire unused_byte_offset = ^{rvr_axi_awaddr[1:0], rvr_axi_araddr[1:0]};

  wire aw_valid;
  wire w_valid;
  wire b_room_q;
  wire ar_valid;
  wire r_room_q;
  wire [WR_BITS-1:0] w_payload;
  wire [RD_BITS-1:0] r_payload;

  wire wr_pop = cfg_bus_wr_valid & cfg_bus_wr_done;
  wire rd_pop = cfg_bus_rd_valid & cfg_bus_rd_done;

  // write address
  rvr_ctrl_skid #(
      .WIDTH(WORD_BITS)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rvr_axi_awvalid),
      .in_ready_q(rvr_axi_awready),
      .in_data(rvr_axi_awaddr[15:2]),
      .out_valid(aw_valid),
      .out_ready(wr_pop),
      .out_data(cfg_bus_wr_addr)
  );

  // write data
  rvr_ctrl_skid #(
      .WIDTH(WR_BITS)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rvr_axi_wvalid),
      .in_ready_q(rvr_axi_wready),
      .in_data({rvr_axi_wstrb, rvr_axi_wdata}),
      .out_valid(w_valid),
      .out_ready(wr_pop),
      .out_data(w_payload)
  );

  assign cfg_bus_wr_data  = w_payload[AXI_DATA_BITS-1:0];
  assign cfg_bus_wr_strb  = w_payload[WR_BITS-1:AXI_DATA_BITS];
  assign cfg_bus_wr_valid = aw_valid & w_valid & b_room_q;

  // write response
  rvr_ctrl_skid #(
      .WIDTH(2)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wr_pop),
      .in_ready_q(b_room_q),
      .in_data(cfg_bus_wr_resp),
      .out_valid(rvr_axi_bvalid),
      .out_ready(rvr_axi_bready),
      .out_data(rvr_axi_bresp)
  );

  // read address
  rvr_ctrl_skid #(
      .WIDTH(WORD_BITS)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rvr_axi_arvalid),
      .in_ready_q(rvr_axi_arready),
      .in_data(rvr_axi_araddr[15:2]),
      .out_valid(ar_valid),
      .out_ready(rd_pop),
      .out_data(cfg_bus_rd_addr)
  );

  assign cfg_bus_rd_valid = ar_valid & r_room_q;

  // read data
  rvr_ctrl_skid #(
      .WIDTH(RD_BITS)
  ) u_r (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_pop),
      .in_ready_q(r_room_q),
      .in_data({cfg_bus_rd_resp, cfg_bus_rd_data}),
      .out_valid(rvr_axi_rvalid),
      .out_ready(rvr_axi_rready),
      .out_data(r_payload)
  );

  assign rvr_axi_rdata = r_payload[AXI_DATA_BITS-1:0];
  assign rvr_axi_rresp = r_payload[RD_BITS-1:AXI_DATA_BITS];

endmodule
