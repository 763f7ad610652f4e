// Event queue: a pending count per event code, one event reported per cycle.
module rvr_inport_evtq #(
    parameter integer CNT_BITS = 8
) (
    clk,
    rst_n,
    evq_inc,
    evq_valid_q,
    evq_code_q
);

  `include "rvr_defs.vh"
  `include "rvr_inport_desc.vh"

  input wire clk;
  input wire rst_n;
  input wire [EVT_CODES*EVT_INC_BITS-1:0] evq_inc;
  output reg evq_valid_q;
  output reg [EVT_BITS-1:0] evq_code_q;

  localparam [CNT_BITS:0] CNT_LIMIT = {1'b0, {CNT_BITS{1'b1}}};

  reg [CNT_BITS-1:0] evq_count_q[0:EVT_CODES-1];
  reg evq_pick_valid;
  reg [EVT_BITS-1:0] evq_pick;
  reg [CNT_BITS:0] evq_next[0:EVT_CODES-1];
  reg evq_overflow;
  integer e;
  integer e_1;
  integer e_2;

  // lowest pending code first
  always @(*) begin
    evq_pick_valid = 1'b0;
    evq_pick = EVT_NONE;
    for (e = EVT_CODES - 1; e > 0; e = e - 1) begin
      if (evq_count_q[e] != {CNT_BITS{1'b0}}) begin
        evq_pick_valid = 1'b1;
        evq_pick = e[EVT_BITS-1:0];
      end
    end
  end

  always @(*) begin
    evq_overflow = 1'b0;
    for (e_1 = 0; e_1 < EVT_CODES; e_1 = e_1 + 1) begin
      evq_next[e_1] = {1'b0, evq_count_q[e_1]} +
          {{(CNT_BITS + 1 - EVT_INC_BITS) {1'b0}}, evq_inc[e_1*EVT_INC_BITS+:EVT_INC_BITS]} -
          {{CNT_BITS{1'b0}}, evq_pick_valid && evq_pick == e_1[EVT_BITS-1:0]};
      if (evq_next[e_1] > CNT_LIMIT) evq_overflow = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_valid_q <= 1'b0;
      evq_code_q  <= EVT_NONE;
      for (e_2 = 0; e_2 < EVT_CODES; e_2 = e_2 + 1) begin
        evq_count_q[e_2] <= {CNT_BITS{1'b0}};
      end
    end else begin
      evq_valid_q <= evq_pick_valid;
      evq_code_q  <= evq_pick;
      for (e_2 = 1; e_2 < EVT_CODES; e_2 = e_2 + 1) begin
        // The bound checker proves the limit is never reached; saturating keeps the
        // count meaningful if it were.
        evq_count_q[e_2] <= evq_overflow && evq_next[e_2] > CNT_LIMIT ? {CNT_BITS{1'b1}} :
            evq_next[e_2][CNT_BITS-1:0];
      end
    end
  end

endmodule
