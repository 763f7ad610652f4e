// Valiant candidates of one input's route lookup. A prefetch register holds one group
// table entry of a pseudo-random intermediate group, read from the active bank every
// cycle from the RAM half that a lookup leaves free, and is cleared when the active
// bank changes. In the first route cycle of a source decision the entry's candidates are
// filtered and costed, and the best one and the UGAL threshold are registered.
module rvr_route_valiant #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    cfg_port_id,
    rte_init_done_q,
    cfg_own_group,
    rte_active_bank,
    cfg_port_role,
    rte_lkp_active_busy,
    rte_lkp_half,
    rte_pf_read,
    rte_pf_bank,
    rte_pf_group,
    rte_pf_entry,
    inp_rte_valid_s1,
    rte_decide,
    rte_bank,
    rte_dest_group,
    rte_hash,
    rte_bias,
    rte_hop_ok,
    rte_occ_class,
    rte_hint_bc_q,
    rte_val_found_s2,
    rte_val_index_s2,
    rte_val_thresh_s2,
    rte_val_port_s2,
    rte_val_role_s2,
    rte_val_group_s2
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);
  localparam [LFSR_BITS-1:0] LFSR_SEED = 1;

  input wire clk;
  input wire rst_n;
  input wire [PORT_BITS-1:0] cfg_port_id;
  input wire rte_init_done_q;
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire rte_active_bank;
  input wire [RADIX*ROLE_BITS-1:0] cfg_port_role;

  // prefetch read of the active bank's group RAM
  input wire rte_lkp_active_busy;
  input wire rte_lkp_half;
  output wire rte_pf_read;
  output wire rte_pf_bank;
  output wire [GROUP_IDX_BITS-1:0] rte_pf_group;
  input wire [GROUP_ENTRY_BITS-1:0] rte_pf_entry;

  // first route cycle
  input wire inp_rte_valid_s1;
  input wire rte_decide;
  input wire rte_bank;
  input wire [HDR_GROUP_BITS-1:0] rte_dest_group;
  input wire [CAND_IDX_BITS-1:0] rte_hash;
  input wire [BIAS_BITS-1:0] rte_bias;
  input wire [RADIX-1:0] rte_hop_ok;
  input wire [RADIX*OCC_BITS-1:0] rte_occ_class;
  input wire [RADIX*HINT_VEC_BITS-1:0] rte_hint_bc_q;

  // Valiant summary for the second cycle
  output reg rte_val_found_s2;
  output reg [CAND_IDX_BITS-1:0] rte_val_index_s2;
  output reg [THRESH_BITS-1:0] rte_val_thresh_s2;
  output reg [PORT_BITS-1:0] rte_val_port_s2;
  output reg [ROLE_BITS-1:0] rte_val_role_s2;
  output reg [GROUP_IDX_BITS-1:0] rte_val_group_s2;

  // intermediate group generator, x^11 + x^9 + 1
  reg [LFSR_BITS-1:0] rte_lfsr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rte_lfsr_q <= LFSR_SEED;
    else rte_lfsr_q <= {rte_lfsr_q[LFSR_BITS-2:0], rte_lfsr_q[10] ^ rte_lfsr_q[8]};
  end

  // prefetch read
  wire rte_active = rte_active_bank;

  // Every input runs the same sequence and folds its port number into the group, so the
  // LFSR reset value stays a constant when the port is synthesized alone. When a lookup
  // reads the same half of the active bank, the read moves to the neighbouring group in
  // the other half. Both own-group compares are made before the choice.
  wire [GROUP_IDX_BITS-1:0] rte_pf_base = rte_lfsr_q[GROUP_IDX_BITS-1:0] ^
      {{(GROUP_IDX_BITS - PORT_BITS) {1'b0}}, cfg_port_id};
  wire [GROUP_IDX_BITS-1:0] rte_pf_other = {rte_pf_base[GROUP_IDX_BITS-1:1], !rte_pf_base[0]};
  wire rte_pf_base_own = (rte_pf_base == cfg_own_group);
  wire rte_pf_other_own = (rte_pf_other == cfg_own_group);
  wire rte_pf_move = rte_lkp_active_busy && (rte_lkp_half == rte_pf_base[0]);

  assign rte_pf_group = rte_pf_move ? rte_pf_other : rte_pf_base;
  assign rte_pf_bank  = rte_active;
  assign rte_pf_read  = rte_init_done_q && !(rte_pf_move ? rte_pf_other_own : rte_pf_base_own);

  // prefetch capture, cleared when the active bank changes
  reg rte_active_q;
  reg rte_pf_valid_q;
  reg rte_pf_bank_q;
  reg [GROUP_IDX_BITS-1:0] rte_pf_group_q;
  reg rte_pend_q;
  reg rte_pend_bank_q;
  reg [GROUP_IDX_BITS-1:0] rte_pend_group_q;
  reg [GROUP_ENTRY_BITS-1:0] rte_pf_entry_q;
  reg [CANDIDATES-1:0] rte_entry_valid;
  integer v;

  always @(*) begin
    for (v = 0; v < CANDIDATES; v = v + 1) begin
      rte_entry_valid[v] = rte_pf_entry[v*GCAND_BITS+GCAND_VALID_BIT];
    end
  end

  wire rte_commit = (rte_active != rte_active_q);
  wire rte_capture = rte_pend_q && (rte_pend_bank_q == rte_active) && (|rte_entry_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_active_q <= 1'b0;
      rte_pend_q <= 1'b0;
      rte_pend_bank_q <= 1'b0;
      rte_pend_group_q <= {GROUP_IDX_BITS{1'b0}};
      rte_pf_valid_q <= 1'b0;
      rte_pf_bank_q <= 1'b0;
      rte_pf_group_q <= {GROUP_IDX_BITS{1'b0}};
      rte_pf_entry_q <= {GROUP_ENTRY_BITS{1'b0}};
    end else begin
      rte_active_q <= rte_active;
      rte_pend_q <= rte_pf_read;
      rte_pend_bank_q <= rte_pf_bank;
      rte_pend_group_q <= rte_pf_group;
      if (rte_commit) begin
        rte_pf_valid_q <= 1'b0;
      end else if (rte_capture) begin
        rte_pf_valid_q <= 1'b1;
        rte_pf_bank_q  <= rte_pend_bank_q;
        rte_pf_group_q <= rte_pend_group_q;
        rte_pf_entry_q <= rte_pf_entry;
      end
    end
  end

  // Valiant candidates of this decision, filtered and costed
  wire rte_use_entry = rte_decide && rte_pf_valid_q && (rte_pf_bank_q == rte_bank) &&
      (rte_pf_group_q != rte_dest_group) && (rte_pf_group_q != cfg_own_group);
  wire [CANDIDATES-1:0] rte_val_legal;
  wire [CANDIDATES*COST_BITS-1:0] rte_val_cost;
  wire [CANDIDATES*PORT_BITS-1:0] rte_val_port;
  wire [CANDIDATES*ROLE_BITS-1:0] rte_val_role;

  genvar k;
  generate
    for (k = 0; k < CANDIDATES; k = k + 1) begin : g_cand
      wire [PORT_ID_BITS-1:0] rte_port = rte_pf_entry_q[k*GCAND_BITS+GCAND_PORT_LSB+:PORT_ID_BITS];
      wire [SLOT_BITS-1:0] rte_slot = rte_pf_entry_q[k*GCAND_BITS+GCAND_SLOT_LSB+:SLOT_BITS];
      wire rte_valid = rte_pf_entry_q[k*GCAND_BITS+GCAND_VALID_BIT];
      wire [31:0] rte_port_wide = {{(32 - PORT_ID_BITS) {1'b0}}, rte_port};
      wire [PORT_BITS-1:0] rte_index = rte_port[PORT_BITS-1:0];
      wire [ROLE_BITS-1:0] rte_role = cfg_port_role[rte_index*ROLE_BITS+:ROLE_BITS];
      wire [OCC_BITS-1:0] rte_occ = rte_occ_class[rte_index*OCC_BITS+:OCC_BITS];
      wire [RW_HINT_BITS-1:0] rte_hint =
          rte_hint_bc_q[{rte_index, rte_slot}*RW_HINT_BITS+:RW_HINT_BITS];
      wire [RW_HINT_BITS-1:0] rte_remote = (rte_role == ROLE_LOCAL) ? rte_hint : 2'd0;

      assign rte_val_legal[k] = rte_use_entry && rte_valid && (rte_port_wide < RADIX) &&
          rte_hop_ok[rte_index];
      assign rte_val_cost[k*COST_BITS+:COST_BITS] = {1'b0, rte_occ} + {1'b0, rte_remote};
      assign rte_val_port[k*PORT_BITS+:PORT_BITS] = rte_index;
      assign rte_val_role[k*ROLE_BITS+:ROLE_BITS] = rte_role;
    end
  endgenerate

  // best Valiant candidate and the UGAL threshold 2*V + bias
  wire rte_val_found;
  wire [CAND_IDX_BITS-1:0] rte_val_index;
  wire [COST_BITS-1:0] rte_val_min;

  rvr_route_least u_least (
      .rte_least_legal(rte_val_legal),
      .rte_least_cost (rte_val_cost),
      .rte_least_hash (rte_hash),
      .rte_least_found(rte_val_found),
      .rte_least_index(rte_val_index),
      .rte_least_min  (rte_val_min)
  );

  wire [THRESH_BITS-1:0] rte_val_double = {
    {(THRESH_BITS - COST_BITS - 1) {1'b0}}, rte_val_min, 1'b0
  };
  wire [THRESH_BITS-1:0] rte_bias_wide = {{(THRESH_BITS - BIAS_BITS) {1'b0}}, rte_bias};

  always @(posedge clk) begin
    if (inp_rte_valid_s1) begin
      rte_val_found_s2  <= rte_val_found;
      rte_val_index_s2  <= rte_val_index;
      rte_val_thresh_s2 <= rte_val_double + rte_bias_wide;
      rte_val_port_s2   <= rte_val_port[rte_val_index*PORT_BITS+:PORT_BITS];
      rte_val_role_s2   <= rte_val_role[rte_val_index*ROLE_BITS+:ROLE_BITS];
      rte_val_group_s2  <= rte_pf_group_q;
    end
  end

endmodule
