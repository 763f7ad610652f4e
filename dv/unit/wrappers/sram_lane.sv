// One rvr_sram_sp under random traffic, checked against an array model
module sram_lane #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 512
) (
    input  wire         clk,
    input  wire         rst,
    input  wire         run,
    output int unsigned errors,
    output int unsigned checks
);

  localparam integer ADDR_BITS = $clog2(DEPTH);

  logic                 ce;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  wire  [    WIDTH-1:0] rdata;

  rvr_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Inputs change and rdata is checked on the falling edge, away from the RAM's edge.
  always @(negedge clk) begin
    if (rst) begin
      errors <= 0;
      checks <= 0;
    end else if (expect_valid) begin
      checks <= checks + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        $display("sram_lane %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    // Addresses are drawn from a few words now and then, so reads often find data.
    ce <= !rst && run && ($urandom_range(3) != 0);
    we <= $urandom_range(1) != 0;
    addr <= ADDR_BITS'($urandom_range(DEPTH - 1) & (($urandom_range(1) != 0) ? 3 : DEPTH - 1));
    wdata <= random_word();
  end

  // model of the access that the next rising edge makes
  always @(posedge clk) begin
    if (rst) begin
      expect_valid <= 1'b0;
      for (int i = 0; i < DEPTH; i++) written[i] <= 1'b0;
    end else begin
      // read data is promised only in the cycle after a read
      expect_valid <= ce && !we && written[addr];
      if (ce && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end else if (ce) begin
        expected <= model[addr];
      end
    end
  end

endmodule
