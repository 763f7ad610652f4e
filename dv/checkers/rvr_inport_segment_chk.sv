// Bound checker of the class 0 segment rule, kept apart from the ordering unit's logic
module rvr_inport_segment_chk #(
    parameter int VCS = 12,
    parameter int VC_BITS = 4,
    parameter int SEG_BITS = 12,
    parameter int VERSION_BITS = 8,
    parameter int BANK_STATE_BITS = 4,
    parameter int OWN_ID_BITS = 15
) (
    input logic clk,
    input logic rst_n,
    input logic inp_rte_valid_s1,
    input logic [VERSION_BITS-1:0] lnk_version,
    input logic [BANK_STATE_BITS-1:0] cfg_bank_state,
    input logic [OWN_ID_BITS-1:0] cfg_own_id,
    input logic c0_done_s3,
    input logic [VC_BITS-1:0] trk_vc_s3,
    input logic res_bank_s3,
    input logic res_same_s3,
    input logic [SEG_BITS-1:0] ord_tag
);

  localparam logic [VERSION_BITS-1:0] VERSION_HALF = 1 << (VERSION_BITS - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Changes of the bank states and of OWN_ID, counted up to and including this cycle.
  // A count rather than a snapshot, so that a bank opened and closed again between two
  // decisions still reads as a change.
  logic started;
  logic [BANK_STATE_BITS-1:0] bank_state_q;
  logic [OWN_ID_BITS-1:0] own_id_q;
  int unsigned bank_moves_q;
  int unsigned own_moves_q;

  wire bank_move = started && cfg_bank_state != bank_state_q;
  wire own_move = started && cfg_own_id != own_id_q;
  wire [31:0] bank_moves = bank_moves_q + 32'(bank_move);
  wire [31:0] own_moves = own_moves_q + 32'(own_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      bank_moves_q <= 0;
      own_moves_q <= 0;
    end else begin
      started <= 1'b1;
      bank_moves_q <= bank_moves;
      own_moves_q <= own_moves;
    end
  end

  always_ff @(posedge clk) begin
    bank_state_q <= cfg_bank_state;
    own_id_q <= cfg_own_id;
  end

  // route state of the first route cycle, carried to the result
  typedef struct packed {
    logic valid;
    logic [VERSION_BITS-1:0] version;
    logic [31:0] bank_moves;
    logic [31:0] own_moves;
    logic [BANK_STATE_BITS-1:0] bank_state;
    logic [OWN_ID_BITS-1:0] own_id;
  } route_state_t;

  route_state_t state_s2;
  route_state_t state_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_s2 <= '0;
      state_s3 <= '0;
    end else begin
      state_s2 <= '{inp_rte_valid_s1, lnk_version, bank_moves, own_moves, cfg_bank_state, cfg_own_id};
      state_s3 <= state_s2;
    end
  end

  // Last class 0 decision of each VC, and the bank that its segment is bound to. A
  // segment is bound by its first bank-bound decision, and one that steps starts
  // unbound. The first decision after reset starts a segment too.
  logic [VCS-1:0] seen_q;
  logic [VCS-1:0] half_q;
  logic [VCS-1:0] bound_q;
  logic [VCS-1:0] bound_bank_q;
  logic [SEG_BITS-1:0] last_tag_q[VCS];
  route_state_t last_q[VCS];

  wire fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      half_q  <= '0;
      bound_q <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (c0_done_s3 && trk_vc_s3 == VC_BITS'(v)) begin
          seen_q[v] <= 1'b1;
          half_q[v] <= 1'b0;
          last_tag_q[v] <= ord_tag;
          last_q[v] <= state_s3;
          if (fresh || !res_same_s3) begin
            bound_q[v] <= !res_same_s3;
            bound_bank_q[v] <= res_bank_s3;
          end
        end else if (seen_q[v] && VERSION_BITS'(lnk_version - last_q[v].version) >= VERSION_HALF) begin
          half_q[v] <= 1'b1;
        end
      end
    end
  end

  // causes of a step for the decision in hand
  wire check = c0_done_s3 && seen_q[trk_vc_s3];
  route_state_t last;
  assign last = last_q[trk_vc_s3];
  wire [SEG_BITS-1:0] last_tag = last_tag_q[trk_vc_s3];
  wire bound = bound_q[trk_vc_s3];
  wire bound_bank = bound_bank_q[trk_vc_s3];
  wire version_moved = state_s3.version != last.version;
  wire bank_other = !res_same_s3 && bound && res_bank_s3 != bound_bank;
  wire banks_moved = state_s3.bank_moves != last.bank_moves;
  wire own_moved = state_s3.own_moves != last.own_moves;
  wire half_turn = half_q[trk_vc_s3];
  wire other_rule = version_moved || banks_moved || own_moved || half_turn;
  wire state_moved = other_rule || bank_other;
  assign fresh = !seen_q[trk_vc_s3] || state_moved;

  a_c0_snapshot :
  assert property (c0_done_s3 |-> state_s3.valid);

  a_c0_step :
  assert property (check && state_moved |-> ord_tag == last_tag + SEG_BITS'(1));

  a_c0_same :
  assert property (check && !state_moved |-> ord_tag == last_tag);

  // each cause alone
  c_step_version :
  cover property (check && version_moved && !bank_other && !banks_moved && !own_moved);
  c_step_half :
  cover property (check && half_turn && !version_moved && !bank_other && !banks_moved && !own_moved);
  c_step_bank :
  cover property (check && bank_other && !version_moved && !banks_moved && !own_moved && !half_turn);
  c_step_bank_state :
  cover property (check && banks_moved && !version_moved && !bank_other && !own_moved && !half_turn);
  c_step_own_id :
  cover property (check && own_moved && !version_moved && !bank_other && !banks_moved && !half_turn);

  // a bank opened and closed between two decisions, which a snapshot alone would miss
  c_bank_state_back :
  cover property (check && banks_moved && state_s3.bank_state == last.bank_state);

  // bank-free decisions that keep the segment
  c_free_kept :
  cover property (check && !other_rule && res_same_s3 && bound && res_bank_s3 != bound_bank);
  c_free_unbound :
  cover property (check && !other_rule && res_same_s3 && !bound);

  // a bank-bound decision that binds a running segment
  c_bind :
  cover property (check && !other_rule && !res_same_s3 && !bound);

  // the binding of a segment stepped by another rule
  c_step_unbound :
  cover property (check && other_rule && res_same_s3);
  c_step_bound :
  cover property (check && other_rule && !res_same_s3);

endmodule

bind rvr_inport rvr_inport_segment_chk #(
    .VCS            (VCS),
    .VC_BITS        (VC_BITS),
    .SEG_BITS       (SEG_BITS),
    .VERSION_BITS   (VERSION_BITS),
    .BANK_STATE_BITS(BANKS * BANK_STATE_BITS),
    .OWN_ID_BITS    (GROUP_IDX_BITS + LOCAL_IDX_BITS)
) u_segment_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .inp_rte_valid_s1(inp_rte_valid_s1),
    .lnk_version     (lnk_version),
    .cfg_bank_state  (cfg_bank_state),
    .cfg_own_id      ({cfg_own_group, cfg_own_router}),
    .c0_done_s3      (trk_done && trk_class0),
    .trk_vc_s3       (trk_vc_s3),
    .res_bank_s3     (rte_res_rw_s3[RW_EPOCH_BIT]),
    .res_same_s3     (rte_res_same_s3),
    .ord_tag         (ord_tag)
);
