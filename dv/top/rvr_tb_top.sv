// Router testbench: link models on every port, upper tester on AXI4-Lite
`timescale 1ns / 1ps
module rvr_tb_top;
  import rvr_tb_pkg::*;

  parameter integer RADIX = 16;
  parameter integer BUF_FLITS = 128;

  localparam integer WATCHDOG_CYCLES = 6000;

  logic clk = 0;
  logic rst_n = 1;
  always #1.111 clk = ~clk;
  always @(negedge clk) cycle++;

  // router pins
  wire [               RADIX-1:0] in_flit_valid;
  wire [     RADIX*FLIT_BITS-1:0] in_flit_data;
  wire [       RADIX*VC_BITS-1:0] in_flit_vc;
  wire [               RADIX-1:0] in_flit_head;
  wire [               RADIX-1:0] in_flit_tail;
  wire [               RADIX-1:0] in_flit_pool;
  wire [               RADIX-1:0] in_flit_stomp;
  wire [               RADIX-1:0] in_crd_valid;
  wire [       RADIX*VC_BITS-1:0] in_crd_vc;
  wire [               RADIX-1:0] in_crd_pool;
  wire [RADIX*CRD_COUNT_BITS-1:0] in_crd_count;
  wire [           RADIX*VCS-1:0] in_vc_empty;
  wire [               RADIX-1:0] out_flit_valid;
  wire [     RADIX*FLIT_BITS-1:0] out_flit_data;
  wire [       RADIX*VC_BITS-1:0] out_flit_vc;
  wire [               RADIX-1:0] out_flit_head;
  wire [               RADIX-1:0] out_flit_tail;
  wire [               RADIX-1:0] out_flit_pool;
  wire [               RADIX-1:0] out_flit_stomp;
  wire [               RADIX-1:0] out_crd_valid;
  wire [       RADIX*VC_BITS-1:0] out_crd_vc;
  wire [               RADIX-1:0] out_crd_pool;
  wire [RADIX*CRD_COUNT_BITS-1:0] out_crd_count;
  wire [           RADIX*VCS-1:0] out_vc_empty;
  wire [               RADIX-1:0] link_up;
  wire [               RADIX-1:0] link_en;

  wire axi_awvalid, axi_awready, axi_wvalid, axi_wready, axi_bvalid, axi_bready;
  wire axi_arvalid, axi_arready, axi_rvalid, axi_rready;
  wire [15:0] axi_awaddr, axi_araddr;
  wire [2:0] axi_awprot, axi_arprot;
  wire [31:0] axi_wdata, axi_rdata;
  wire [3:0] axi_wstrb;
  wire [1:0] axi_bresp, axi_rresp;
  wire irq_error, irq_link, irq_reconfig;

  // A test can keep an up link up for a while after link enable falls, as a
  // link layer may. The hold never raises a link.
  logic [RADIX-1:0] link_en_hold = '0;
  wire [RADIX-1:0] link_en_seen = link_en | (link_en_hold & link_up);

  rvr_router #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_in_flit_valid(in_flit_valid),
      .rvr_in_flit_data(in_flit_data),
      .rvr_in_flit_vc(in_flit_vc),
      .rvr_in_flit_head(in_flit_head),
      .rvr_in_flit_tail(in_flit_tail),
      .rvr_in_flit_pool(in_flit_pool),
      .rvr_in_flit_stomp(in_flit_stomp),
      .rvr_in_crd_valid(in_crd_valid),
      .rvr_in_crd_vc(in_crd_vc),
      .rvr_in_crd_pool(in_crd_pool),
      .rvr_in_crd_count(in_crd_count),
      .rvr_in_vc_empty(in_vc_empty),
      .rvr_out_flit_valid(out_flit_valid),
      .rvr_out_flit_data(out_flit_data),
      .rvr_out_flit_vc(out_flit_vc),
      .rvr_out_flit_head(out_flit_head),
      .rvr_out_flit_tail(out_flit_tail),
      .rvr_out_flit_pool(out_flit_pool),
      .rvr_out_flit_stomp(out_flit_stomp),
      .rvr_out_crd_valid(out_crd_valid),
      .rvr_out_crd_vc(out_crd_vc),
      .rvr_out_crd_pool(out_crd_pool),
      .rvr_out_crd_count(out_crd_count),
      .rvr_out_vc_empty(out_vc_empty),
      .rvr_link_up(link_up),
      .rvr_link_en(link_en),
      .rvr_axi_awvalid(axi_awvalid),
      .rvr_axi_awready(axi_awready),
      .rvr_axi_awaddr(axi_awaddr),
      .rvr_axi_awprot(axi_awprot),
      .rvr_axi_wvalid(axi_wvalid),
      .rvr_axi_wready(axi_wready),
      .rvr_axi_wdata(axi_wdata),
      .rvr_axi_wstrb(axi_wstrb),
      .rvr_axi_bvalid(axi_bvalid),
      .rvr_axi_bready(axi_bready),
      .rvr_axi_bresp(axi_bresp),
      .rvr_axi_arvalid(axi_arvalid),
      .rvr_axi_arready(axi_arready),
      .rvr_axi_araddr(axi_araddr),
      .rvr_axi_arprot(axi_arprot),
      .rvr_axi_rvalid(axi_rvalid),
      .rvr_axi_rready(axi_rready),
      .rvr_axi_rdata(axi_rdata),
      .rvr_axi_rresp(axi_rresp),
      .rvr_irq_error(irq_error),
      .rvr_irq_link(irq_link),
      .rvr_irq_reconfig(irq_reconfig)
  );

  // lower testers
  genvar gp;
  generate
    for (gp = 0; gp < RADIX; gp++) begin : g_link
      rvr_link_bfm #(
          .PORT(gp),
          .BUF_FLITS(BUF_FLITS)
      ) u_link (
          .clk(clk),
          .in_flit_valid(in_flit_valid[gp]),
          .in_flit_data(in_flit_data[FLIT_BITS*gp+:FLIT_BITS]),
          .in_flit_vc(in_flit_vc[VC_BITS*gp+:VC_BITS]),
          .in_flit_head(in_flit_head[gp]),
          .in_flit_tail(in_flit_tail[gp]),
          .in_flit_pool(in_flit_pool[gp]),
          .in_flit_stomp(in_flit_stomp[gp]),
          .in_crd_valid(in_crd_valid[gp]),
          .in_crd_vc(in_crd_vc[VC_BITS*gp+:VC_BITS]),
          .in_crd_pool(in_crd_pool[gp]),
          .in_crd_count(in_crd_count[CRD_COUNT_BITS*gp+:CRD_COUNT_BITS]),
          .in_vc_empty(in_vc_empty[VCS*gp+:VCS]),
          .out_flit_valid(out_flit_valid[gp]),
          .out_flit_data(out_flit_data[FLIT_BITS*gp+:FLIT_BITS]),
          .out_flit_vc(out_flit_vc[VC_BITS*gp+:VC_BITS]),
          .out_flit_head(out_flit_head[gp]),
          .out_flit_tail(out_flit_tail[gp]),
          .out_flit_pool(out_flit_pool[gp]),
          .out_flit_stomp(out_flit_stomp[gp]),
          .out_crd_valid(out_crd_valid[gp]),
          .out_crd_vc(out_crd_vc[VC_BITS*gp+:VC_BITS]),
          .out_crd_pool(out_crd_pool[gp]),
          .out_crd_count(out_crd_count[CRD_COUNT_BITS*gp+:CRD_COUNT_BITS]),
          .out_vc_empty(out_vc_empty[VCS*gp+:VCS]),
          .link_en(link_en_seen[gp]),
          .link_up(link_up[gp])
      );
    end
  endgenerate

  // upper tester
  rvr_upper_tester #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) ut (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awaddr(axi_awaddr),
      .awprot(axi_awprot),
      .wvalid(axi_wvalid),
      .wready(axi_wready),
      .wdata(axi_wdata),
      .wstrb(axi_wstrb),
      .bvalid(axi_bvalid),
      .bready(axi_bready),
      .bresp(axi_bresp),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .araddr(axi_araddr),
      .arprot(axi_arprot),
      .rvalid(axi_rvalid),
      .rready(axi_rready),
      .rdata(axi_rdata),
      .rresp(axi_rresp)
  );

  // link state into the model
  always @(posedge clk) begin
    if (model != null) for (int p = 0; p < RADIX; p++) model.set_link_up(p, link_up[p]);
  end

  // Watchdog: fails the test when nothing moves while packets still have to.
  int stall_cycles;
  bit watchdog_on;
  always @(posedge clk) begin
    if (in_flit_valid != '0 || out_flit_valid != '0 || (axi_bvalid && axi_bready) ||
        (axi_rvalid && axi_rready))
      stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (watchdog_on && stall_cycles == WATCHDOG_CYCLES) begin
      int queued;
      queued = 0;
      for (int p = 0; p < RADIX; p++) queued += port_ctl(p).queued() + port_ctl(p).tx_active;
      if (queued > 0 || (sb != null && sb.outstanding() > 0)) begin
        $display(
            "ERROR @%0d: watchdog, no progress for %0d cycles with %0d queued and %0d packets in the router",
            cycle, WATCHDOG_CYCLES, queued, sb.outstanding());
        $fatal(1, "watchdog");
      end
    end
  end

  `include "rvr_tb_tests.svh"
  `include "rvr_tb_tests_route.svh"
  `include "rvr_tb_tests_ctrl.svh"
  `include "rvr_tb_tests_edge.svh"
  `include "rvr_tb_tests_role.svh"
  `include "rvr_tb_tests_reset.svh"
  `include "rvr_tb_tests_switch.svh"
  `include "rvr_tb_tests_iface.svh"
  `include "rvr_tb_tests_events.svh"
  `include "rvr_tb_tests_order.svh"

endmodule

bind rvr_router rvr_router_chk #(
    .RADIX(RADIX),
    .BUF_FLITS(BUF_FLITS)
) u_router_chk (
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
    .rvr_axi_awready(rvr_axi_awready),
    .rvr_axi_wready(rvr_axi_wready),
    .rvr_axi_arready(rvr_axi_arready),
    .rvr_axi_bvalid(rvr_axi_bvalid),
    .rvr_axi_rvalid(rvr_axi_rvalid),
    .tb_credit_hold(rvr_tb_pkg::credit_hold_declared[RADIX-1:0])
);
