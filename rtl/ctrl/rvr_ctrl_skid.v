// Two-entry channel buffer with a registered ready, for the AXI4-Lite channels
module rvr_ctrl_skid #(
    parameter integer WIDTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output reg in_ready_q,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data
);

  localparam [1:0] DEPTH = 2'd2;

  reg [WIDTH-1:0] slot0_q;
  reg [WIDTH-1:0] slot1_q;
  reg write_ptr_q;
  reg read_ptr_q;
  reg [1:0] count_q;

  wire push = in_valid & in_ready_q;
  wire pop = out_valid & out_ready;
  wire [1:0] count_next = count_q + {1'b0, push} - {1'b0, pop};

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 2'd0;
      write_ptr_q <= 1'b0;
      read_ptr_q <= 1'b0;
      in_ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      if (push) write_ptr_q <= ~write_ptr_q;
      if (pop) read_ptr_q <= ~read_ptr_q;
      in_ready_q <= (count_next != DEPTH);
    end
  end

  // storage
  always @(posedge clk) begin
    if (push && !write_ptr_q) slot0_q <= in_data;
    if (push && write_ptr_q) slot1_q <= in_data;
  end

  assign out_valid = (count_q != 2'd0);
  assign out_data  = read_ptr_q ? slot1_q : slot0_q;

endmodule
