// Re-route engine of the input port. It takes list heads whose output is no longer
// usable, fetches each header from the descriptor store and sends it through the
// route pipeline in a cycle that carries no new header. A class 1-3 head leaves its
// list while its header is fetched and is appended to its new list with the result.
// A class 0 head stays in place and takes the new result there. The result travels
// with the request, so the next head is taken in the cycle the last one is issued.
module rvr_inport_reroute #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    lst_rr_cand_valid,
    lst_rr_cand_list,
    lst_rr_cand_slot,
    rr_mark_valid,
    rr_mark_list,
    rr_rf_req,
    rr_rf_slot,
    lst_rr_rf_ack,
    rf_rdata,
    rr_pop_valid,
    rr_pop_list,
    lst_rr_pop_ack,
    ing_pin_hdr,
    rr_issue,
    rr_desc,
    rr_list,
    rr_slot
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  localparam integer NLISTS = VCS * (TILE_DIM + 1);
  localparam integer C0_BASE = VCS * TILE_DIM;
  localparam integer LIST_BITS = $clog2(NLISTS);

  localparam integer STATE_BITS = 3;
  localparam [STATE_BITS-1:0] ST_IDLE = 3'd0;
  localparam [STATE_BITS-1:0] ST_FETCH = 3'd1;
  localparam [STATE_BITS-1:0] ST_HOLD = 3'd2;
  localparam [STATE_BITS-1:0] ST_POP = 3'd3;
  localparam [STATE_BITS-1:0] ST_ISSUE = 3'd4;

  input wire clk;
  input wire rst_n;

  // candidate head
  input wire lst_rr_cand_valid;
  input wire [LIST_BITS-1:0] lst_rr_cand_list;
  input wire [BUF_ADDR_BITS-1:0] lst_rr_cand_slot;
  output wire rr_mark_valid;
  output wire [LIST_BITS-1:0] rr_mark_list;

  // descriptor fetch
  output wire rr_rf_req;
  output wire [BUF_ADDR_BITS-1:0] rr_rf_slot;
  input wire lst_rr_rf_ack;
  input wire [DESC_BITS-1:0] rf_rdata;

  // removal of a class 1-3 head from its list
  output wire rr_pop_valid;
  output wire [LIST_BITS-1:0] rr_pop_list;
  input wire lst_rr_pop_ack;

  // route request
  input wire ing_pin_hdr;
  output wire rr_issue;
  output reg [DESC_BITS-1:0] rr_desc;
  output reg [LIST_BITS-1:0] rr_list;
  output reg [BUF_ADDR_BITS-1:0] rr_slot;

  reg [STATE_BITS-1:0] rr_state_q;
  wire rr_class0;

  // A new head is marked and fetched when the engine is idle or issues this cycle.
  wire rr_take = (rr_state_q == ST_IDLE) || ((rr_state_q == ST_ISSUE) && !ing_pin_hdr);

  assign rr_class0 = (rr_list >= C0_BASE[LIST_BITS-1:0]);
  assign rr_mark_valid = rr_take && lst_rr_cand_valid;
  assign rr_mark_list = lst_rr_cand_list;
  assign rr_rf_req = (rr_state_q == ST_FETCH) || rr_mark_valid;
  assign rr_rf_slot = (rr_state_q == ST_FETCH) ? rr_slot : lst_rr_cand_slot;
  assign rr_pop_valid = ((rr_state_q == ST_HOLD) && !rr_class0) || (rr_state_q == ST_POP);
  assign rr_pop_list = rr_list;
  assign rr_issue = (rr_state_q == ST_ISSUE) && !ing_pin_hdr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_state_q <= ST_IDLE;
    end else begin
      case (rr_state_q)
        ST_IDLE: begin
          if (rr_mark_valid) rr_state_q <= lst_rr_rf_ack ? ST_HOLD : ST_FETCH;
        end
        ST_FETCH: if (lst_rr_rf_ack) rr_state_q <= ST_HOLD;
        ST_HOLD: begin
          if (rr_class0 || lst_rr_pop_ack) rr_state_q <= ST_ISSUE;
          else rr_state_q <= ST_POP;
        end
        ST_POP:   if (lst_rr_pop_ack) rr_state_q <= ST_ISSUE;
        ST_ISSUE: begin
          if (rr_mark_valid) rr_state_q <= lst_rr_rf_ack ? ST_HOLD : ST_FETCH;
          else if (!ing_pin_hdr) rr_state_q <= ST_IDLE;
        end
        default:  rr_state_q <= ST_IDLE;
      endcase
    end
  end

  // The held packet fields are loaded before the state that reads them.
  always @(posedge clk) begin
    if (rr_mark_valid) begin
      rr_list <= lst_rr_cand_list;
      rr_slot <= lst_rr_cand_slot;
    end
    if (rr_state_q == ST_HOLD) rr_desc <= rf_rdata;
  end

endmodule
