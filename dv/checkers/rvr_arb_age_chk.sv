// Bound checker for the age classes of an rvr_arb whose every grant is taken
module rvr_arb_age_chk #(
    parameter integer N = 8,
    parameter integer AGE_T1 = 4,
    parameter integer AGE_T2 = 8,
    parameter integer AGE_T3 = 16
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         accept,
    input wire [N-1:0] gnt,
    input wire [  4:0] wait_q   [N],
    input wire [  1:0] age_q    [N],
    input wire [N-1:0] rr_mask_q
);

  // The column arbiters of the tiles take every grant. Any other arbiter is checked
  // only until it first leaves a grant untaken, because the order below then no
  // longer holds.
  bit all_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) all_taken_q <= 1'b1;
    else if (req != '0 && !accept) all_taken_q <= 1'b0;
  end

  function automatic int wait_limit(int rank);
    if (rank == 0) return 0;
    if (rank == 1) return 1;
    if (rank == 2) return AGE_T1;
    if (rank == 3) return AGE_T2;
    return AGE_T3;
  endfunction

  function automatic logic [1:0] class_of(int count);
    if (count >= AGE_T3) return 2'd3;
    if (count >= AGE_T2) return 2'd2;
    if (count >= AGE_T1) return 2'd1;
    return 2'd0;
  endfunction

  localparam logic [1:0] TOP_CLASS = class_of(wait_limit(N - 1));

  // ranks in service order, 0 for the request served last
  int rank[N];
  int served_rank;

  always_comb begin
    served_rank = 0;
    for (int p = 0; p < N; p++) if (gnt[p]) served_rank = rank[p];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < N; p++) rank[p] <= N - 1 - p;
    end else if (gnt != '0) begin
      for (int p = 0; p < N; p++) begin
        if (gnt[p]) rank[p] <= 0;
        else if (rank[p] < served_rank) rank[p] <= rank[p] + 1;
      end
    end
  end

  // requests per class, and each request against its limit
  int           waiting_count;
  int           old_count;
  int           oldest_count;
  logic [N-1:0] pointer_ok;
  logic [N-1:0] class_ok;
  logic [N-1:0] wait_ok;

  always_comb begin
    waiting_count = 0;
    old_count = 0;
    oldest_count = 0;
    for (int p = 0; p < N; p++) begin
      if (age_q[p] >= 2'd1) waiting_count++;
      if (age_q[p] >= 2'd2) old_count++;
      if (age_q[p] == 2'd3) oldest_count++;
      pointer_ok[p] = (rank[p] != 0) || (rr_mask_q == ({N{1'b1}} << (p + 1)));
      class_ok[p] = age_q[p] == class_of(int'(wait_q[p]));
      wait_ok[p] = int'(wait_q[p]) <= wait_limit(rank[p]);
    end
  end

  a_waiting_count :
  assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q)
      waiting_count <= ((N > 2) ? N - 2 : 0));
  a_old_count :
  assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q)
      old_count <= ((N > 3) ? N - 3 : 0));
  a_oldest_count :
  assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q)
      oldest_count <= ((N > 4) ? N - 4 : 0));

  generate
    genvar g;
    for (g = 0; g < N; g++) begin : g_request
      a_rank_range :
      assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) rank[g] < N);
      a_pointer :
      assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) pointer_ok[g]);
      a_age_class :
      assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) class_ok[g]);
      a_wait_limit :
      assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) wait_ok[g]);
      a_top_class :
      assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) age_q[g] <= TOP_CLASS);
      for (genvar o = g + 1; o < N; o++) begin : g_other
        a_rank_distinct :
        assert property (@(posedge clk) disable iff (!rst_n || !all_taken_q) rank[g] != rank[o]);
      end
    end
  endgenerate

endmodule

bind rvr_arb rvr_arb_age_chk #(
    .N(N),
    .AGE_T1(AGE_T1),
    .AGE_T2(AGE_T2),
    .AGE_T3(AGE_T3)
) u_rvr_arb_age_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .accept(accept),
    .gnt(gnt),
    .wait_q(wait_q),
    .age_q(age_q),
    .rr_mask_q(rr_mask_q)
);
