// Congestion hints received from the neighbour on a local input. Each new header
// overwrites the slot it names and restarts that slot's age; a slot reads as zero once
// its age reaches the programmed lifetime, and every slot is cleared while the link
// is down. The vector is only written while this port's role is local.
module rvr_inport_hint (
    clk,
    rst_n,
    ing_link_s1,
    inp_rte_valid_s1,
    inp_rte_reroute_s1,
    inp_rte_hint_s1,
    cfg_own_role,
    cfg_hint_age,
    inp_hint
);

  `include "rvr_defs.vh"

  localparam [HINT_AGE_BITS-1:0] AGE_ONE = 1;
  localparam integer FIELD_BITS = RW_HINT_BITS + RW_HINT_SLOT_BITS;

  input wire clk;
  input wire rst_n;
  input wire ing_link_s1;
  input wire inp_rte_valid_s1;
  input wire inp_rte_reroute_s1;
  input wire [FIELD_BITS-1:0] inp_rte_hint_s1;
  input wire [ROLE_BITS-1:0] cfg_own_role;
  input wire [HINT_AGE_BITS-1:0] cfg_hint_age;
  output wire [HINT_VEC_BITS-1:0] inp_hint;

  wire inp_hint_write = inp_rte_valid_s1 && !inp_rte_reroute_s1 && (cfg_own_role == ROLE_LOCAL);
  wire [SLOT_BITS-1:0] inp_hint_slot = inp_rte_hint_s1[RW_HINT_BITS+:SLOT_BITS];
  wire [RW_HINT_BITS-1:0] inp_hint_value = inp_rte_hint_s1[RW_HINT_BITS-1:0];
  wire inp_hint_enabled = (cfg_hint_age != {HINT_AGE_BITS{1'b0}});

  genvar s;
  generate
    for (s = 0; s < GLOBAL_SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_BITS-1:0] SLOT_ID = s;
      reg inp_live_q;
      reg [RW_HINT_BITS-1:0] inp_value_q;
      reg [HINT_AGE_BITS-1:0] inp_age_q;
      wire inp_hit = inp_hint_write && (inp_hint_slot == SLOT_ID);
      wire inp_expire = (inp_age_q + AGE_ONE >= cfg_hint_age);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inp_live_q  <= 1'b0;
          inp_value_q <= {RW_HINT_BITS{1'b0}};
          inp_age_q   <= {HINT_AGE_BITS{1'b0}};
        end else if (!ing_link_s1) begin
          inp_live_q <= 1'b0;
        end else if (inp_hit) begin
          inp_live_q  <= inp_hint_enabled;
          inp_value_q <= inp_hint_value;
          inp_age_q   <= {HINT_AGE_BITS{1'b0}};
        end else if (inp_live_q) begin
          if (inp_expire) inp_live_q <= 1'b0;
          else inp_age_q <= inp_age_q + AGE_ONE;
        end
      end

      assign inp_hint[s*RW_HINT_BITS+:RW_HINT_BITS] = inp_live_q ? inp_value_q : {RW_HINT_BITS{1'b0}};
    end
  endgenerate

endmodule
