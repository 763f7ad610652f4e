// Reset of the gate-level router from an all-X start
`timescale 1ns / 1ps
module rvr_gates_reset_tb;
  localparam integer RADIX = 4;
  localparam integer BUF_FLITS = 128;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  reg clk = 1'b0;
  reg rst_n;
  always #1.111 clk = ~clk;

  // idle link and control port
  reg [RADIX-1:0] link_up;
  wire [RADIX-1:0] zero = {RADIX{1'b0}};

  wire [RADIX-1:0] in_crd_valid;
  wire [RADIX*VC_BITS-1:0] in_crd_vc;
  wire [RADIX-1:0] in_crd_pool;
  wire [RADIX*CRD_COUNT_BITS-1:0] in_crd_count;
  wire [RADIX*VCS-1:0] in_vc_empty;
  wire [RADIX-1:0] out_flit_valid;
  wire [RADIX*FLIT_BITS-1:0] out_flit_data;
  wire [RADIX*VC_BITS-1:0] out_flit_vc;
  wire [RADIX-1:0] out_flit_head;
  wire [RADIX-1:0] out_flit_tail;
  wire [RADIX-1:0] out_flit_pool;
  wire [RADIX-1:0] out_flit_stomp;
  wire [RADIX-1:0] link_en;
  wire axi_awready;
  wire axi_wready;
  wire axi_bvalid;
  wire [1:0] axi_bresp;
  wire axi_arready;
  wire axi_rvalid;
  wire [31:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire irq_error;
  wire irq_link;
  wire irq_reconfig;

  rvr_router #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_in_flit_valid(zero),
      .rvr_in_flit_data({RADIX * FLIT_BITS{1'b0}}),
      .rvr_in_flit_vc({RADIX * VC_BITS{1'b0}}),
      .rvr_in_flit_head(zero),
      .rvr_in_flit_tail(zero),
      .rvr_in_flit_pool(zero),
      .rvr_in_flit_stomp(zero),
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
      .rvr_out_crd_valid(zero),
      .rvr_out_crd_vc({RADIX * VC_BITS{1'b0}}),
      .rvr_out_crd_pool(zero),
      .rvr_out_crd_count({RADIX * CRD_COUNT_BITS{1'b0}}),
      .rvr_out_vc_empty({RADIX * VCS{1'b1}}),
      .rvr_link_up(link_up),
      .rvr_link_en(link_en),
      .rvr_axi_awvalid(1'b0),
      .rvr_axi_awready(axi_awready),
      .rvr_axi_awaddr(16'h0000),
      .rvr_axi_awprot(3'b000),
      .rvr_axi_wvalid(1'b0),
      .rvr_axi_wready(axi_wready),
      .rvr_axi_wdata(32'h0000_0000),
      .rvr_axi_wstrb(4'h0),
      .rvr_axi_bvalid(axi_bvalid),
      .rvr_axi_bready(1'b1),
      .rvr_axi_bresp(axi_bresp),
      .rvr_axi_arvalid(1'b0),
      .rvr_axi_arready(axi_arready),
      .rvr_axi_araddr(16'h0000),
      .rvr_axi_arprot(3'b000),
      .rvr_axi_rvalid(axi_rvalid),
      .rvr_axi_rready(1'b1),
      .rvr_axi_rdata(axi_rdata),
      .rvr_axi_rresp(axi_rresp),
      .rvr_irq_error(irq_error),
      .rvr_irq_link(irq_link),
      .rvr_irq_reconfig(irq_reconfig)
  );

  // control outputs, one bit each
  wire [6*RADIX+RADIX*VCS+8:0] control = {
    link_en,
    in_crd_valid,
    in_vc_empty,
    out_flit_valid,
    out_flit_head,
    out_flit_tail,
    out_flit_stomp,
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_arready,
    axi_rvalid,
    irq_error,
    irq_link,
    irq_reconfig,
    1'b0
  };

  integer cycle;
  integer errors = 0;

  // counted by the flop models (RVR_GATES_RESET_PINS)
  integer reset_pin_errors = 0;

  task check(input [8*24-1:0] phase);
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        $display("ERROR: %0s cycle %0d: control outputs %b", phase, cycle, control);
        $display("  link_en %b crd_valid %b flit_valid %b head %b tail %b stomp %b", link_en,
                 in_crd_valid, out_flit_valid, out_flit_head, out_flit_tail, out_flit_stomp);
        $display("  vc_empty %b", in_vc_empty);
        $display("  awready %b wready %b bvalid %b arready %b rvalid %b irq %b%b%b", axi_awready,
                 axi_wready, axi_bvalid, axi_arready, axi_rvalid, irq_error, irq_link,
                 irq_reconfig);
      end
    end
  endtask

  // Every flop starts at X. Reset is asserted at time zero, with the links down, and
  // then released with the links coming up a few cycles later.
  initial begin
    rst_n = 1'b0;
    link_up = {RADIX{1'b0}};
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #0.5 check("in reset");
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      if (cycle == 8) link_up = {RADIX{1'b1}};
      @(posedge clk);
      #0.5 check("after reset");
    end

    // Two more cycles, so that a run on unit stubs records the inputs of the last
    // checked cycle.
    repeat (2) @(posedge clk);
    if (errors == 0 && reset_pin_errors == 0)
      $display("PASS: every control output known in reset and %0d cycles after", CHECK_CYCLES);
    else
      $display("FAIL: %0d cycles with an unknown control output, %0d flop clock edges with an X reset pin",
               errors, reset_pin_errors);
    $finish;
  end

endmodule
