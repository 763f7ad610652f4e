// Property wrapper for rvr_arb: grant exclusivity and the starvation bound
module rvr_fv_arb #(
    parameter integer N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         accept
);

  // Age thresholds and classes copied from rvr_arb, and the bound its header states.
  // A change there makes the proof fail rather than pass.
  localparam integer AGE_T1 = 4;
  localparam integer AGE_T2 = 8;
  localparam integer AGE_T3 = 16;
  localparam [1:0] AGE_WAITING = 2'd1;
  localparam [1:0] AGE_OLD = 2'd2;
  localparam [1:0] AGE_OLDEST = 2'd3;
  localparam integer BOUND = AGE_T3 + N - 1;
  localparam integer PASS_BITS = $clog2(BOUND + 2);
  localparam [PASS_BITS-1:0] PASS_LIMIT = BOUND + 1;

  wire [N-1:0] gnt;
  wire         gnt_any;

  rvr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .accept(accept),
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

  // grants accepted for others while a request stays asserted
  reg [PASS_BITS-1:0] passed_q[0:N-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) passed_q[i] <= {PASS_BITS{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (!req[i] || (accept && gnt[i])) passed_q[i] <= {PASS_BITS{1'b0}};
        else if (accept && gnt_any && passed_q[i] != PASS_LIMIT) passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

  // grant properties
  always @(*) begin
    if (rst_n) begin
      assert (!(gnt & (gnt - 1'b1)));
      assert (!(gnt & ~req));
      assert ((req == {N{1'b0}}) || (gnt != {N{1'b0}}));
      assert (gnt_any == (req != {N{1'b0}}));
      assert ((req & (req - 1'b1)) || (gnt == req));
    end
  end

  // reachability: a request reaches the oldest class and waits there
  always @(*) begin
    if (rst_n) cover (req[0] && dut.age_q[0] == AGE_OLDEST && passed_q[0] != 0 && !gnt[0]);
  end

  // Helper invariants that make the bound inductive. A served request restarts its
  // own count, and in the oldest class every grant to another request moves the
  // round-robin position strictly closer to it.
  wire [N-1:0] mask_eff = (dut.rr_mask_q == {N{1'b0}}) ? {N{1'b1}} : dut.rr_mask_q;
  wire [N-1:0] mask_up = {dut.rr_mask_q[N-2:0], 1'b0};

  always @(*) begin
    if (rst_n) assert ((mask_up & ~dut.rr_mask_q) == {N{1'b0}});
  end

  // starvation bound
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_bound
      localparam [N-1:0] BELOW = (1 << g) - 1;
      integer d;
      reg [PASS_BITS-1:0] reach;

      // grants the round-robin position can still give before reaching g
      always @(*) begin
        reach = {PASS_BITS{1'b0}};
        for (d = 0; d < N; d = d + 1) begin
          if (mask_eff[g]) begin
            if (mask_eff[d] && BELOW[d]) reach = reach + 1'b1;
          end else begin
            if (mask_eff[d] || BELOW[d]) reach = reach + 1'b1;
          end
        end
      end

      always @(*) begin
        if (rst_n) begin
          assert (passed_q[g] <= BOUND);
          assert (dut.wait_q[g] <= AGE_T3);
          assert ((dut.age_q[g] == AGE_OLDEST) == (dut.wait_q[g] >= AGE_T3));
          assert ((dut.age_q[g] == AGE_OLD) == (dut.wait_q[g] >= AGE_T2 && dut.wait_q[g] < AGE_T3));
          assert ((dut.age_q[g] == AGE_WAITING) == (dut.wait_q[g] >= AGE_T1 && dut.wait_q[g] < AGE_T2));
          assert (!req[g] || dut.age_q[g] == AGE_OLDEST || passed_q[g] <= dut.wait_q[g]);
          assert (!req[g] || dut.age_q[g] != AGE_OLDEST || passed_q[g] + reach <= BOUND);
        end
      end
    end
  endgenerate

endmodule
