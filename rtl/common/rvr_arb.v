// Age-class round-robin arbiter.
// Every request has a wait counter that counts the cycles it has been asserted and
// not served, holds while the request is low and clears when the request is served.
// The counter gives a 2-bit age class. The grant goes to the oldest
// class present, round robin among the requests of that class, and a lone request is
// granted on a fast path with the same result.
//
// Starvation bound: a request that stays asserted reaches class 3 after AGE_T3
// waiting cycles at the latest, and the round-robin pointer then lets at most N-1
// other class-3 requests go first, because each of them drops to class 0 once served.
// A request held continuously therefore sees at most AGE_T3 + N - 1 grants accepted
// for others before its own. With every grant accepted that is a wait of at most
// AGE_T3 + N - 1 cycles (27 cycles for N = 12, 23 for N = 8).
module rvr_arb #(
    parameter integer N = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         accept,
    output wire [N-1:0] gnt,
    output wire         gnt_any
);

  localparam integer WAIT_BITS = 5;
  localparam [WAIT_BITS-1:0] AGE_T1 = 5'd4;
  localparam [WAIT_BITS-1:0] AGE_T2 = 5'd8;
  localparam [WAIT_BITS-1:0] AGE_T3 = 5'd16;
  localparam integer AGE_BITS = 2;
  localparam [AGE_BITS-1:0] AGE_YOUNG = 2'd0;
  localparam [AGE_BITS-1:0] AGE_WAITING = 2'd1;
  localparam [AGE_BITS-1:0] AGE_OLD = 2'd2;
  localparam [AGE_BITS-1:0] AGE_OLDEST = 2'd3;

  reg     [WAIT_BITS-1:0] wait_q    [0:N-1];
  reg     [ AGE_BITS-1:0] age_q     [0:N-1];
  reg     [        N-1:0] rr_mask_q;

  // age class masks
  reg     [        N-1:0] age3;
  reg     [        N-1:0] age2;
  reg     [        N-1:0] age1;
  wire    [        N-1:0] top_req;
  integer                 i;
  integer                 w;
  integer                 r;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      age3[i] = req[i] && (age_q[i] == AGE_OLDEST);
      age2[i] = req[i] && (age_q[i] == AGE_OLD);
      age1[i] = req[i] && (age_q[i] == AGE_WAITING);
    end
  end

  assign top_req = (|age3) ? age3 : (|age2) ? age2 : (|age1) ? age1 : req;

  // round robin among the oldest class
  wire [N-1:0] upper_req;
  wire [N-1:0] rr_pick;
  wire [N-1:0] upper_first;
  wire [N-1:0] any_first;
  wire         lone;

  // Prefix ORs of the bits below each position replace the usual x & -x and
  // gnt - 1, which would put carry chains on the arbitration path. They are built
  // in log2(N) levels, because a loop that ORs bit by bit maps to a chain of N
  // gates.
  function automatic [N-1:0] below_or;
    input [N-1:0] bits;
    reg [N-1:0] prefix;
    integer step;
    begin
      prefix = bits << 1;
      for (step = 1; step < N; step = step * 2) begin
        prefix = prefix | (prefix << step);
      end
      below_or = prefix;
    end
  endfunction

  wire [N-1:0] upper_below;
  wire [N-1:0] top_below;
  wire [N-1:0] req_below;
  wire         upper_any;

  assign upper_req = top_req & rr_mask_q;
  assign upper_below = below_or(upper_req);
  assign top_below = below_or(top_req);
  assign req_below = below_or(req);
  assign upper_any = |upper_req;

  assign upper_first = upper_req & ~upper_below;
  assign any_first = top_req & ~top_below;
  assign rr_pick = upper_any ? upper_first : any_first;

  // fast path for a single request
  assign lone = ~|(req & req_below);
  assign gnt = lone ? req : rr_pick;
  assign gnt_any = |req;

  // The pointer moves past the accepted grant. The grant is the lowest bit of the
  // vector it was picked from, so the bits below it are that vector's prefix.
  wire [N-1:0] gnt_below = lone ? req_below : upper_any ? upper_below : top_below;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {N{1'b0}};
    end else if (accept && gnt_any) begin
      rr_mask_q <= gnt_below;
    end
  end

  // wait counters and age classes, the served case muxed in last
  reg [WAIT_BITS-1:0] wait_inc [0:N-1];
  reg [ AGE_BITS-1:0] age_inc  [0:N-1];
  reg [WAIT_BITS-1:0] wait_next[0:N-1];
  reg [ AGE_BITS-1:0] age_next [0:N-1];

  always @(*) begin
    for (w = 0; w < N; w = w + 1) begin
      if (req[w] && (wait_q[w] != AGE_T3)) begin
        wait_inc[w] = wait_q[w] + 1'b1;
      end else begin
        wait_inc[w] = wait_q[w];
      end

      if (wait_inc[w] >= AGE_T3) begin
        age_inc[w] = AGE_OLDEST;
      end else if (wait_inc[w] >= AGE_T2) begin
        age_inc[w] = AGE_OLD;
      end else if (wait_inc[w] >= AGE_T1) begin
        age_inc[w] = AGE_WAITING;
      end else begin
        age_inc[w] = AGE_YOUNG;
      end

      if (accept && gnt[w]) begin
        wait_next[w] = {WAIT_BITS{1'b0}};
        age_next[w]  = AGE_YOUNG;
      end else begin
        wait_next[w] = wait_inc[w];
        age_next[w]  = age_inc[w];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < N; r = r + 1) begin
        wait_q[r] <= {WAIT_BITS{1'b0}};
        age_q[r]  <= AGE_YOUNG;
      end
    end else begin
      for (r = 0; r < N; r = r + 1) begin
        wait_q[r] <= wait_next[r];
        age_q[r]  <= age_next[r];
      end
    end
  end

endmodule
