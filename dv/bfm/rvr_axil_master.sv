// AXI4-Lite master bus-functional model
module rvr_axil_master #(
    parameter int ADDR_BITS = 16,
    parameter int DATA_BITS = 32
) (
    input logic clk,
    input logic rst_n,

    output logic awvalid,
    input logic awready,
    output logic [ADDR_BITS-1:0] awaddr,
    output logic [2:0] awprot,
    output logic wvalid,
    input logic wready,
    output logic [DATA_BITS-1:0] wdata,
    output logic [DATA_BITS/8-1:0] wstrb,
    input logic bvalid,
    output logic bready,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [ADDR_BITS-1:0] araddr,
    output logic [2:0] arprot,
    input logic rvalid,
    output logic rready,
    input logic [DATA_BITS-1:0] rdata,
    input logic [1:0] rresp
);

  localparam int STRB_BITS = DATA_BITS / 8;

  typedef enum int {
    ORDER_TOGETHER,
    ORDER_AW_FIRST,
    ORDER_W_FIRST
  } order_e;

  // options, set by the test between transfers
  order_e order = ORDER_TOGETHER;
  int unsigned channel_gap = 0;
  int unsigned bready_delay = 0;
  int unsigned rready_delay = 0;
  int unsigned timeout_cycles = 2000;

  // outcome of the last transfer
  bit aborted;
  bit timed_out;
  int unsigned error_count = 0;

  // back-to-back batches: fill the request queues, run, read the answers
  logic [ADDR_BITS-1:0] batch_waddr[$];
  logic [DATA_BITS-1:0] batch_wdata[$];
  logic [STRB_BITS-1:0] batch_wstrb[$];
  logic [1:0] batch_bresp[$];
  logic [ADDR_BITS-1:0] batch_raddr[$];
  logic [DATA_BITS-1:0] batch_rdata[$];
  logic [1:0] batch_rresp[$];

  assign awprot = 3'b000;
  assign arprot = 3'b000;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
  end

  // one cycle; false once reset is seen
  task automatic tick(output bit live);
    @(posedge clk);
    live = rst_n;
    if (!rst_n) aborted = 1'b1;
  endtask

  task automatic note_timeout(input string what);
    timed_out = 1'b1;
    error_count++;
    $error("axil master: no %s handshake within %0d cycles", what, timeout_cycles);
  endtask

  // channel drivers
  task automatic send_aw(input logic [ADDR_BITS-1:0] addr, input bit more);
    bit live;
    int unsigned waited = 0;
    if (aborted) return;
    awaddr  <= addr;
    awvalid <= 1'b1;
    do begin
      tick(live);
      waited++;
    end while (live && !awready && waited < timeout_cycles);
    if (!more || !live) awvalid <= 1'b0;
    if (live && !awready) note_timeout("AW");
  endtask

  task automatic send_w(input logic [DATA_BITS-1:0] data, input logic [STRB_BITS-1:0] strb,
                        input bit more);
    bit live;
    int unsigned waited = 0;
    if (aborted) return;
    wdata  <= data;
    wstrb  <= strb;
    wvalid <= 1'b1;
    do begin
      tick(live);
      waited++;
    end while (live && !wready && waited < timeout_cycles);
    if (!more || !live) wvalid <= 1'b0;
    if (live && !wready) note_timeout("W");
  endtask

  task automatic send_ar(input logic [ADDR_BITS-1:0] addr, input bit more);
    bit live;
    int unsigned waited = 0;
    if (aborted) return;
    araddr  <= addr;
    arvalid <= 1'b1;
    do begin
      tick(live);
      waited++;
    end while (live && !arready && waited < timeout_cycles);
    if (!more || !live) arvalid <= 1'b0;
    if (live && !arready) note_timeout("AR");
  endtask

  task automatic take_b(output logic [1:0] resp, input bit more);
    bit live = 1'b1;
    int unsigned waited = 0;
    resp = 2'bxx;
    if (aborted) return;
    if (bready_delay != 0) begin
      while (live && !bvalid && waited < timeout_cycles) begin
        tick(live);
        waited++;
      end
      repeat (bready_delay) if (live) tick(live);
    end
    if (!live) return;
    bready <= 1'b1;
    do begin
      tick(live);
      waited++;
    end while (live && !bvalid && waited < timeout_cycles);
    if (!more || !live || bready_delay != 0) bready <= 1'b0;
    if (live && bvalid) resp = bresp;
    else if (live) note_timeout("B");
  endtask

  task automatic take_r(output logic [DATA_BITS-1:0] data, output logic [1:0] resp, input bit more);
    bit live = 1'b1;
    int unsigned waited = 0;
    data = 'x;
    resp = 2'bxx;
    if (aborted) return;
    if (rready_delay != 0) begin
      while (live && !rvalid && waited < timeout_cycles) begin
        tick(live);
        waited++;
      end
      repeat (rready_delay) if (live) tick(live);
    end
    if (!live) return;
    rready <= 1'b1;
    do begin
      tick(live);
      waited++;
    end while (live && !rvalid && waited < timeout_cycles);
    if (!more || !live || rready_delay != 0) rready <= 1'b0;
    if (live && rvalid) begin
      data = rdata;
      resp = rresp;
    end else if (live) begin
      note_timeout("R");
    end
  endtask

  // single transfers
  task automatic write(input logic [ADDR_BITS-1:0] addr, input logic [DATA_BITS-1:0] data,
                       input logic [STRB_BITS-1:0] strb, output logic [1:0] resp);
    bit live;
    aborted   = 1'b0;
    timed_out = 1'b0;
    case (order)
      ORDER_AW_FIRST: begin
        send_aw(addr, 1'b0);
        repeat (channel_gap) if (!aborted) tick(live);
        send_w(data, strb, 1'b0);
      end
      ORDER_W_FIRST: begin
        send_w(data, strb, 1'b0);
        repeat (channel_gap) if (!aborted) tick(live);
        send_aw(addr, 1'b0);
      end
      default: begin
        fork
          send_aw(addr, 1'b0);
          send_w(data, strb, 1'b0);
        join
      end
    endcase
    take_b(resp, 1'b0);
  endtask

  task automatic read(input logic [ADDR_BITS-1:0] addr, output logic [DATA_BITS-1:0] data,
                      output logic [1:0] resp);
    aborted   = 1'b0;
    timed_out = 1'b0;
    send_ar(addr, 1'b0);
    take_r(data, resp, 1'b0);
  endtask

  // back-to-back transfers, one request per cycle on each channel while ready is high
  task automatic run_write_batch();
    int count = batch_waddr.size();
    aborted   = 1'b0;
    timed_out = 1'b0;
    batch_bresp.delete();
    fork
      for (int i = 0; i < count; i++) send_aw(batch_waddr[i], i < count - 1);
      for (int i = 0; i < count; i++) send_w(batch_wdata[i], batch_wstrb[i], i < count - 1);
      for (int i = 0; i < count; i++) begin
        logic [1:0] resp;
        take_b(resp, i < count - 1);
        batch_bresp.push_back(resp);
      end
    join
    batch_waddr.delete();
    batch_wdata.delete();
    batch_wstrb.delete();
  endtask

  task automatic run_read_batch();
    int count = batch_raddr.size();
    aborted   = 1'b0;
    timed_out = 1'b0;
    batch_rdata.delete();
    batch_rresp.delete();
    fork
      for (int i = 0; i < count; i++) send_ar(batch_raddr[i], i < count - 1);
      for (int i = 0; i < count; i++) begin
        logic [DATA_BITS-1:0] data;
        logic [1:0] resp;
        take_r(data, resp, i < count - 1);
        batch_rdata.push_back(data);
        batch_rresp.push_back(resp);
      end
    join
    batch_raddr.delete();
  endtask

endmodule
