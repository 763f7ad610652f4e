// Column arbiter on its own: rvr_arb with every grant taken and any requests
module fv_column_age_arb #(
    parameter integer N = 2
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req
);

  wire [N-1:0] gnt;
  wire         gnt_any;

  rvr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .accept(1'b1),
      .gnt(gnt),
      .gnt_any(gnt_any)
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  wire [N*5-1:0] wait_count;
  wire [N*2-1:0] age;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_field
      assign wait_count[g*5+:5] = dut.wait_q[g];
      assign age[g*2+:2] = dut.age_q[g];
    end
  endgenerate

  fv_column_age_rank #(
      .N(N)
  ) u_rank (
      .clk(clk),
      .rst_n(rst_n),
      .gnt(gnt),
      .wait_count(wait_count),
      .age(age),
      .rr_mask(dut.rr_mask_q)
  );

  // The longest wait that the service order allows is reached, and where a younger
  // class exists, a request of the highest class wins while a younger one waits.
  localparam integer TOP_WAIT = (N >= 5) ? 16 : (N == 4) ? 8 : (N == 3) ? 4 : 1;
  localparam [1:0] TOP_CLASS = (N >= 5) ? 2'd3 : N - 2;

  reg     [N-1:0] longest;
  reg     [N-1:0] top;
  integer         p;

  always @(*) begin
    for (p = 0; p < N; p = p + 1) begin
      longest[p] = req[p] && (dut.wait_q[p] == TOP_WAIT);
      top[p] = req[p] && (dut.age_q[p] == TOP_CLASS);
    end
  end

  always @(*) begin
    if (rst_n) cover (|longest);
  end

  generate
    if (TOP_CLASS != 0) begin : g_top_wins
      always @(*) begin
        if (rst_n) cover (|(gnt & top) && |(req & ~top));
      end
    end
  endgenerate

endmodule
