// One rvr_rf_1r1w under random traffic, checked against an array model
module rf_lane #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 512
) (
    input  wire         clk,
    input  wire         rst,
    input  wire         run,
    output int unsigned errors,
    output int unsigned checks,
    output int unsigned collisions
);

  localparam integer ADDR_BITS = $clog2(DEPTH);

  logic                 we;
  logic [ADDR_BITS-1:0] waddr;
  logic [    WIDTH-1:0] wdata;
  logic                 re;
  logic [ADDR_BITS-1:0] raddr;
  wire  [    WIDTH-1:0] rdata;

  rvr_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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

  function automatic logic [ADDR_BITS-1:0] random_addr();
    return ADDR_BITS'($urandom_range(DEPTH - 1) & (($urandom_range(1) != 0) ? 3 : DEPTH - 1));
  endfunction

  // Read data is only promised in the cycle after re.
  always @(negedge clk) begin
    if (rst) begin
      errors <= 0;
      checks <= 0;
    end else if (expect_valid) begin
      checks <= checks + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        $display("rf_lane %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    we <= !rst && run && ($urandom_range(1) != 0);
    re <= !rst && run && ($urandom_range(1) != 0);
    waddr <= random_addr();
    raddr <= random_addr();
    wdata <= random_word();
  end

  // model of the next rising edge
  always @(posedge clk) begin
    if (rst) begin
      expect_valid <= 1'b0;
      collisions   <= 0;
      for (int i = 0; i < DEPTH; i++) written[i] <= 1'b0;
    end else begin
      // a read of the word written at the same edge has no defined result
      expect_valid <= re && written[raddr] && !(we && raddr == waddr);
      if (re) expected <= model[raddr];
      if (re && we && raddr == waddr) collisions <= collisions + 1;
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end
    end
  end

endmodule
