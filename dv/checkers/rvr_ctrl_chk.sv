// Bound checker of the control plane: AXI4-Lite handshakes and table broadcast
module rvr_ctrl_chk #(
    parameter int RADIX = 64
) (
    input logic clk,
    input logic rst_n,

    input logic rvr_axi_awvalid,
    input logic rvr_axi_awready,
    input logic [15:0] rvr_axi_awaddr,
    input logic rvr_axi_wvalid,
    input logic rvr_axi_wready,
    input logic [31:0] rvr_axi_wdata,
    input logic [3:0] rvr_axi_wstrb,
    input logic rvr_axi_bvalid,
    input logic rvr_axi_bready,
    input logic [1:0] rvr_axi_bresp,
    input logic rvr_axi_arvalid,
    input logic rvr_axi_arready,
    input logic [15:0] rvr_axi_araddr,
    input logic rvr_axi_rvalid,
    input logic rvr_axi_rready,
    input logic [31:0] rvr_axi_rdata,
    input logic [1:0] rvr_axi_rresp,

    input logic [3:0] cfg_bank_state_q,
    input logic cfg_tbl_wr_valid,
    input logic cfg_tbl_wr_bank,
    input logic cfg_tbl_rd_valid,
    input logic cfg_tbl_rd_bank,
    input logic rte_init_done_q,
    input logic [RADIX-1:0] cfg_link_en_q
);

  localparam logic [1:0] BANK_ACTIVE = 2'd0;
  localparam logic [1:0] BANK_OPEN = 2'd2;
  localparam logic [1:0] BANK_UNUSED = 2'd3;

  wire aw_fire = rvr_axi_awvalid && rvr_axi_awready;
  wire w_fire = rvr_axi_wvalid && rvr_axi_wready;
  wire b_fire = rvr_axi_bvalid && rvr_axi_bready;
  wire ar_fire = rvr_axi_arvalid && rvr_axi_arready;
  wire r_fire = rvr_axi_rvalid && rvr_axi_rready;

  wire [1:0] bank0_state = cfg_bank_state_q[1:0];
  wire [1:0] bank1_state = cfg_bank_state_q[3:2];
  wire [1:0] wr_bank_state = cfg_tbl_wr_bank ? bank1_state : bank0_state;
  wire [1:0] rd_bank_state = cfg_tbl_rd_bank ? bank1_state : bank0_state;

  // handshakes completed before this cycle
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + aw_fire;
      w_count  <= w_count + w_fire;
      b_count  <= b_count + b_fire;
      ar_count <= ar_count + ar_fire;
      r_count  <= r_count + r_fire;
    end
  end

  // Ready and response valid are low in reset from its first clock edge on.
  // Flops that start from random state with the reset already low see no
  // reset edge of their own and take the reset only at that first edge.
  // The flag has no reset of its own, because it exists to find the first edge of
  // one, so it starts from its declaration value.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !rvr_axi_awready && !rvr_axi_wready && !rvr_axi_arready && !rvr_axi_bvalid &&
      !rvr_axi_rvalid);

  // valid held until ready, payload stable meanwhile
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_awvalid && !rvr_axi_awready |=> rvr_axi_awvalid && $stable(
      rvr_axi_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_wvalid && !rvr_axi_wready |=>
      rvr_axi_wvalid && $stable(
      rvr_axi_wdata
  ) && $stable(
      rvr_axi_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_arvalid && !rvr_axi_arready |=> rvr_axi_arvalid && $stable(
      rvr_axi_araddr
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_bvalid && !rvr_axi_bready |=> rvr_axi_bvalid && $stable(
      rvr_axi_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_rvalid && !rvr_axi_rready |=>
      rvr_axi_rvalid && $stable(
      rvr_axi_rdata
  ) && $stable(
      rvr_axi_rresp
  ));

  // one response per request, never ahead of it
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_axi_bvalid |-> (aw_count > b_count) && (w_count > b_count));
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvr_axi_rvalid |-> ar_count > r_count);

  // banks
  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank0_state == BANK_ACTIVE) != (bank1_state == BANK_ACTIVE)) &&
      (bank0_state != BANK_UNUSED) && (bank1_state != BANK_UNUSED));
  a_write_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_wr_valid |-> wr_bank_state == BANK_OPEN);
  a_read_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_rd_valid |-> rd_bank_state == BANK_OPEN);

  // link enable only after the tables are clear
  a_link_en_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (|cfg_link_en_q) |-> $past(rte_init_done_q));

endmodule

bind rvr_ctrl rvr_ctrl_chk #(.RADIX(RADIX)) u_ctrl_chk (.*);
