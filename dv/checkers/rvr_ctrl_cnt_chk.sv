// Bound checker of one per-port counter bank: drain interval, pre-counter headroom, reads
module rvr_ctrl_cnt_chk #(
    parameter int BANK_PORTS = 4,
    parameter int SLOTS = 19,
    parameter int SLOT_BITS = 5,
    parameter int PRE_BITS = 9,
    parameter int INC_BITS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_PORTS*SLOTS*INC_BITS-1:0] cnt_inc,
    input logic [BANK_PORTS-1:0] cnt_clear,
    input logic cnt_rd_req,
    input logic cnt_rd_valid_q,
    input logic [(BANK_PORTS<<SLOT_BITS)*PRE_BITS-1:0] pre_words,
    input logic [$clog2(BANK_PORTS)+SLOT_BITS-1:0] sel_addr
);

  // Every word is drained within two sweeps, because a software read takes at most
  // one slot in four and holds the sweep for that slot only.
  localparam int DRAIN_BOUND = 2 * BANK_PORTS * SLOTS;
  // four event sources per port, and the credit-excess line on its own slot
  localparam int MAX_INC = 5;
  localparam int PRE_LIMIT = (1 << PRE_BITS) - 1 - MAX_INC;

  for (genvar p = 0; p < BANK_PORTS; p++) begin : g_port
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      localparam int WORD = p * (1 << SLOT_BITS) + s;
      localparam logic [$clog2(BANK_PORTS)+SLOT_BITS-1:0] ADDR = WORD[$clog2(BANK_PORTS)+SLOT_BITS-1:0];
      int unsigned age;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) age <= 0;
        else if (sel_addr == ADDR) age <= 0;
        else age <= age + 1;
      end

      a_drained :
      assert property (@(posedge clk) disable iff (!rst_n) age < DRAIN_BOUND);
      a_headroom :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(pre_words[WORD*PRE_BITS+:PRE_BITS]) <= PRE_LIMIT);
      a_inc_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(cnt_inc[(p*SLOTS+s)*INC_BITS+:INC_BITS]) <= MAX_INC);
    end
  end

  // reads at most one in four cycles, each answered three cycles later
  a_read_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_req |=> !cnt_rd_req ##1 !cnt_rd_req ##1 !cnt_rd_req);
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_req |-> ##3 cnt_rd_valid_q);
  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_valid_q |-> $past(
      cnt_rd_req, 3
  ));

  // Words of unused slots are constant zero and not checked.
  wire unused_pre = ^pre_words;

  c_full_pre :
  cover property (@(posedge clk) disable iff (!rst_n) pre_words[SLOTS*PRE_BITS-1-:PRE_BITS] > 64);
  c_clear_and_read :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_rd_req && (|cnt_clear));

endmodule

bind rvr_ctrl_cnt_bank rvr_ctrl_cnt_chk #(
    .BANK_PORTS(BANK_PORTS),
    .SLOTS(SLOTS),
    .SLOT_BITS(SLOT_BITS),
    .PRE_BITS(PRE_BITS),
    .INC_BITS(INC_BITS)
) u_cnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_inc(cnt_inc),
    .cnt_clear(cnt_clear),
    .cnt_rd_req(cnt_rd_req),
    .cnt_rd_valid_q(cnt_rd_valid_q),
    .pre_words(pre_words),
    .sel_addr(sel_addr)
);
