// Gate-level stand-in for rvr_router: the same ports and parameters around the
// synthesized radix-4 netlist, so that the top-level testbench and its checker bind
// to it unchanged
module rvr_router #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    rvr_in_flit_valid,
    rvr_in_flit_data,
    rvr_in_flit_vc,
    rvr_in_flit_head,
    rvr_in_flit_tail,
    rvr_in_flit_pool,
    rvr_in_flit_stomp,
    rvr_in_crd_valid,
    rvr_in_crd_vc,
    rvr_in_crd_pool,
    rvr_in_crd_count,
    rvr_in_vc_empty,
    rvr_out_flit_valid,
    rvr_out_flit_data,
    rvr_out_flit_vc,
    rvr_out_flit_head,
    rvr_out_flit_tail,
    rvr_out_flit_pool,
    rvr_out_flit_stomp,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    rvr_link_up,
    rvr_link_en,
    rvr_axi_awvalid,
    rvr_axi_awready,
    rvr_axi_awaddr,
    rvr_axi_awprot,
    rvr_axi_wvalid,
    rvr_axi_wready,
    rvr_axi_wdata,
    rvr_axi_wstrb,
    rvr_axi_bvalid,
    rvr_axi_bready,
    rvr_axi_bresp,
    rvr_axi_arvalid,
    rvr_axi_arready,
    rvr_axi_araddr,
    rvr_axi_arprot,
    rvr_axi_rvalid,
    rvr_axi_rready,
    rvr_axi_rdata,
    rvr_axi_rresp,
    rvr_irq_error,
    rvr_irq_link,
    rvr_irq_reconfig
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_regs.vh"

  localparam integer AXI_PROT_BITS = 3;
  localparam integer AXI_RESP_BITS = 2;

  input wire clk;
  input wire rst_n;

  // receive channels
  input wire [RADIX-1:0] rvr_in_flit_valid;
  input wire [RADIX*FLIT_BITS-1:0] rvr_in_flit_data;
  input wire [RADIX*VC_BITS-1:0] rvr_in_flit_vc;
  input wire [RADIX-1:0] rvr_in_flit_head;
  input wire [RADIX-1:0] rvr_in_flit_tail;
  input wire [RADIX-1:0] rvr_in_flit_pool;
  input wire [RADIX-1:0] rvr_in_flit_stomp;
  output wire [RADIX-1:0] rvr_in_crd_valid;
  output wire [RADIX*VC_BITS-1:0] rvr_in_crd_vc;
  output wire [RADIX-1:0] rvr_in_crd_pool;
  output wire [RADIX*CRD_COUNT_BITS-1:0] rvr_in_crd_count;
  output wire [RADIX*VCS-1:0] rvr_in_vc_empty;

  // transmit channels
  output wire [RADIX-1:0] rvr_out_flit_valid;
  output wire [RADIX*FLIT_BITS-1:0] rvr_out_flit_data;
  output wire [RADIX*VC_BITS-1:0] rvr_out_flit_vc;
  output wire [RADIX-1:0] rvr_out_flit_head;
  output wire [RADIX-1:0] rvr_out_flit_tail;
  output wire [RADIX-1:0] rvr_out_flit_pool;
  output wire [RADIX-1:0] rvr_out_flit_stomp;
  input wire [RADIX-1:0] rvr_out_crd_valid;
  input wire [RADIX*VC_BITS-1:0] rvr_out_crd_vc;
  input wire [RADIX-1:0] rvr_out_crd_pool;
  input wire [RADIX*CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [RADIX*VCS-1:0] rvr_out_vc_empty;

  // link state
  input wire [RADIX-1:0] rvr_link_up;
  output wire [RADIX-1:0] rvr_link_en;

  // control port
  input wire rvr_axi_awvalid;
  output wire rvr_axi_awready;
  input wire [AXI_ADDR_BITS-1:0] rvr_axi_awaddr;
  input wire [AXI_PROT_BITS-1:0] rvr_axi_awprot;
  input wire rvr_axi_wvalid;
  output wire rvr_axi_wready;
  input wire [AXI_DATA_BITS-1:0] rvr_axi_wdata;
  input wire [AXI_DATA_BITS/8-1:0] rvr_axi_wstrb;
  output wire rvr_axi_bvalid;
  input wire rvr_axi_bready;
  output wire [AXI_RESP_BITS-1:0] rvr_axi_bresp;
  input wire rvr_axi_arvalid;
  output wire rvr_axi_arready;
  input wire [AXI_ADDR_BITS-1:0] rvr_axi_araddr;
  input wire [AXI_PROT_BITS-1:0] rvr_axi_arprot;
  output wire rvr_axi_rvalid;
  input wire rvr_axi_rready;
  output wire [AXI_DATA_BITS-1:0] rvr_axi_rdata;
  output wire [AXI_RESP_BITS-1:0] rvr_axi_rresp;

  // interrupts
  output wire rvr_irq_error;
  output wire rvr_irq_link;
  output wire rvr_irq_reconfig;

  rvr_router_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_in_flit_valid(rvr_in_flit_valid),
      .rvr_in_flit_data(rvr_in_flit_data),
      .rvr_in_flit_vc(rvr_in_flit_vc),
      .rvr_in_flit_head(rvr_in_flit_head),
      .rvr_in_flit_tail(rvr_in_flit_tail),
      .rvr_in_flit_pool(rvr_in_flit_pool),
      .rvr_in_flit_stomp(rvr_in_flit_stomp),
      .rvr_in_crd_valid(rvr_in_crd_valid),
      .rvr_in_crd_vc(rvr_in_crd_vc),
      .rvr_in_crd_pool(rvr_in_crd_pool),
      .rvr_in_crd_count(rvr_in_crd_count),
      .rvr_in_vc_empty(rvr_in_vc_empty),
      .rvr_out_flit_valid(rvr_out_flit_valid),
      .rvr_out_flit_data(rvr_out_flit_data),
      .rvr_out_flit_vc(rvr_out_flit_vc),
      .rvr_out_flit_head(rvr_out_flit_head),
      .rvr_out_flit_tail(rvr_out_flit_tail),
      .rvr_out_flit_pool(rvr_out_flit_pool),
      .rvr_out_flit_stomp(rvr_out_flit_stomp),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .rvr_out_crd_count(rvr_out_crd_count),
      .rvr_out_vc_empty(rvr_out_vc_empty),
      .rvr_link_up(rvr_link_up),
      .rvr_link_en(rvr_link_en),
      .rvr_axi_awvalid(rvr_axi_awvalid),
      .rvr_axi_awready(rvr_axi_awready),
      .rvr_axi_awaddr(rvr_axi_awaddr),
      .rvr_axi_awprot(rvr_axi_awprot),
      .rvr_axi_wvalid(rvr_axi_wvalid),
      .rvr_axi_wready(rvr_axi_wready),
      .rvr_axi_wdata(rvr_axi_wdata),
      .rvr_axi_wstrb(rvr_axi_wstrb),
      .rvr_axi_bvalid(rvr_axi_bvalid),
      .rvr_axi_bready(rvr_axi_bready),
      .rvr_axi_bresp(rvr_axi_bresp),
      .rvr_axi_arvalid(rvr_axi_arvalid),
      .rvr_axi_arready(rvr_axi_arready),
      .rvr_axi_araddr(rvr_axi_araddr),
      .rvr_axi_arprot(rvr_axi_arprot),
      .rvr_axi_rvalid(rvr_axi_rvalid),
      .rvr_axi_rready(rvr_axi_rready),
      .rvr_axi_rdata(rvr_axi_rdata),
      .rvr_axi_rresp(rvr_axi_rresp),
      .rvr_irq_error(rvr_irq_error),
      .rvr_irq_link(rvr_irq_link),
      .rvr_irq_reconfig(rvr_irq_reconfig)
  );

endmodule
