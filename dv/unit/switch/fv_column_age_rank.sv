// Service order and age classes of an rvr_arb whose every grant is taken
module fv_column_age_rank #(
    parameter integer N = 2
) (
    input wire           clk,
    input wire           rst_n,
    input wire [  N-1:0] gnt,
    input wire [N*5-1:0] wait_count,
    input wire [N*2-1:0] age,
    input wire [  N-1:0] rr_mask
);

  // Age steps and classes copied from rvr_arb. A change there makes the proof fail.
  localparam integer AGE_T1 = 4;
  localparam integer AGE_T2 = 8;
  localparam integer AGE_T3 = 16;
  localparam [1:0] AGE_YOUNG = 2'd0;
  localparam [1:0] AGE_WAITING = 2'd1;
  localparam [1:0] AGE_OLD = 2'd2;
  localparam [1:0] AGE_OLDEST = 2'd3;
  localparam integer RANK_BITS = (N > 1) ? $clog2(N) : 1;
  localparam [N-1:0] ALL = {N{1'b1}};

  // longest wait of the request of each rank
  function automatic integer wait_limit(input integer rank);
    if (rank == 0) wait_limit = 0;
    else if (rank == 1) wait_limit = 1;
    else if (rank == 2) wait_limit = AGE_T1;
    else if (rank == 3) wait_limit = AGE_T2;
    else wait_limit = AGE_T3;
  endfunction

  function automatic [1:0] class_of(input integer count);
    if (count >= AGE_T3) class_of = AGE_OLDEST;
    else if (count >= AGE_T2) class_of = AGE_OLD;
    else if (count >= AGE_T1) class_of = AGE_WAITING;
    else class_of = AGE_YOUNG;
  endfunction

  // Highest class the service order allows, and how many requests can be in each
  // class at once: the requests of ranks 0 to 3 stay below classes 1, 1, 2 and 3.
  localparam [1:0] TOP_CLASS = class_of(wait_limit(N - 1));
  localparam integer MOST_WAITING = (N > 2) ? N - 2 : 0;
  localparam integer MOST_OLD = (N > 3) ? N - 3 : 0;
  localparam integer MOST_OLDEST = (N > 4) ? N - 4 : 0;

  // Rank 0 is the request served last. At reset request N-1 counts as served last,
  // which is where the reset round-robin pointer stands.
  reg     [RANK_BITS-1:0] rank_q      [0:N-1];
  reg     [RANK_BITS-1:0] served_rank;
  integer                 p;
  integer                 q;

  always @(*) begin
    served_rank = {RANK_BITS{1'b0}};
    for (p = 0; p < N; p = p + 1) begin
      if (gnt[p]) served_rank = served_rank | rank_q[p];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < N; p = p + 1) rank_q[p] <= N - 1 - p;
    end else if (gnt != {N{1'b0}}) begin
      for (p = 0; p < N; p = p + 1) begin
        if (gnt[p]) rank_q[p] <= {RANK_BITS{1'b0}};
        else if (rank_q[p] < served_rank) rank_q[p] <= rank_q[p] + 1'b1;
      end
    end
  end

  // fields of each request
  wire [4:0] wait_of[0:N-1];
  wire [1:0] age_of [0:N-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_field
      assign wait_of[g] = wait_count[g*5+:5];
      assign age_of[g]  = age[g*2+:2];
    end
  endgenerate

  // requests per class
  integer waiting_count;
  integer old_count;
  integer oldest_count;

  always @(*) begin
    waiting_count = 0;
    old_count = 0;
    oldest_count = 0;
    for (p = 0; p < N; p = p + 1) begin
      if (age_of[p] != AGE_YOUNG) waiting_count = waiting_count + 1;
      if (age_of[p] == AGE_OLD || age_of[p] == AGE_OLDEST) old_count = old_count + 1;
      if (age_of[p] == AGE_OLDEST) oldest_count = oldest_count + 1;
    end
  end

  // ranks, pointer, wait counters and classes
  always @(*) begin
    if (rst_n) begin
      for (p = 0; p < N; p = p + 1) begin
        assert (rank_q[p] < N);
        for (q = p + 1; q < N; q = q + 1) assert (rank_q[p] != rank_q[q]);
        if (rank_q[p] == 0) assert (rr_mask == (ALL << (p + 1)));
        assert (age_of[p] == class_of(wait_of[p]));
        assert (wait_of[p] <= wait_limit(rank_q[p]));
        assert (age_of[p] <= TOP_CLASS);
      end
      assert (waiting_count <= MOST_WAITING);
      assert (old_count <= MOST_OLD);
      assert (oldest_count <= MOST_OLDEST);
    end
  end

endmodule
