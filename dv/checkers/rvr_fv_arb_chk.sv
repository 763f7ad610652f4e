// Proved arbiter properties, restated for simulation
module rvr_fv_arb_chk #(
    parameter integer N = 8,
    parameter integer AGE_T3 = 16
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         accept,
    input wire [N-1:0] gnt,
    input wire         gnt_any
);

  localparam integer BOUND = AGE_T3 + N - 1;

  // grants
  a_fv_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));
  a_fv_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);
  a_fv_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (gnt != '0));
  a_fv_any :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any == (req != '0));
  a_fv_lone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(req) |-> gnt == req);

  // grants accepted for others while a request stays asserted
  int passed[N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (accept && gnt[i])) passed[i] <= 0;
        else if (accept && gnt_any) passed[i] <= passed[i] + 1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < N; g++) begin : g_bound
      a_fv_starvation :
      assert property (@(posedge clk) disable iff (!rst_n) passed[g] <= BOUND);
    end
  endgenerate

endmodule

bind rvr_arb rvr_fv_arb_chk #(
    .N(N),
    .AGE_T3(AGE_T3)
) u_rvr_fv_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .accept(accept),
    .gnt(gnt),
    .gnt_any(gnt_any)
);
