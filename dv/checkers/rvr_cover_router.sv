// Test plan cover points seen from rvr_router, at its pins and its event buses
module rvr_cover_router #(
    parameter integer RADIX = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [    RADIX-1:0] rvr_in_flit_valid,
    input wire [RADIX*512-1:0] rvr_in_flit_data,
    input wire [    RADIX-1:0] rvr_in_flit_head,
    input wire [    RADIX-1:0] rvr_in_flit_tail,
    input wire [    RADIX-1:0] rvr_out_flit_valid,
    input wire [RADIX*512-1:0] rvr_out_flit_data,
    input wire [  RADIX*4-1:0] rvr_out_flit_vc,
    input wire [    RADIX-1:0] rvr_out_flit_head,
    input wire [    RADIX-1:0] rvr_out_flit_tail,
    input wire [    RADIX-1:0] rvr_out_crd_valid,
    input wire [    RADIX-1:0] rvr_link_up,

    input wire [  RADIX*2-1:0] lnk_role_q,
    input wire [          7:0] cfg_class_mode_q,
    input wire [          3:0] cfg_bank_state_q,

    input wire [    RADIX-1:0] inp_ing_evt_valid_q,
    input wire [  RADIX*4-1:0] inp_ing_evt_code_q,
    input wire [    RADIX-1:0] inp_rd_evt_valid_q,
    input wire [  RADIX*4-1:0] inp_rd_evt_code_q,
    input wire [    RADIX-1:0] rte_evt_valid_q,
    input wire [  RADIX*4-1:0] rte_evt_code_q,
    input wire [    RADIX-1:0] out_evt_valid_q,
    input wire [  RADIX*4-1:0] out_evt_code_q
);

  `include "rvr_defs.vh"

  // event codes raised anywhere in this cycle
  reg [EVT_CODES-1:0] evt_seen;
  integer p;

  always @(*) begin
    evt_seen = '0;
    for (p = 0; p < RADIX; p = p + 1) begin
      if (inp_ing_evt_valid_q[p]) evt_seen[inp_ing_evt_code_q[p*4+:4]] = 1'b1;
      if (inp_rd_evt_valid_q[p]) evt_seen[inp_rd_evt_code_q[p*4+:4]] = 1'b1;
      if (rte_evt_valid_q[p]) evt_seen[rte_evt_code_q[p*4+:4]] = 1'b1;
      if (out_evt_valid_q[p]) evt_seen[out_evt_code_q[p*4+:4]] = 1'b1;
    end
  end

  c_drop_crc: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_CRC]);
  c_drop_overflow: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_OVERFLOW]);
  c_drop_noroute: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_NOROUTE]);
  c_drop_misroute: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_MISROUTE]);
  c_drop_hoplimit: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_HOPLIMIT]);
  c_drop_linkdown: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_LINKDOWN]);
  c_drop_disabled: cover property (@(posedge clk) disable iff (!rst_n) evt_seen[EVT_DROP_DISABLED]);

  // a header enters while its class is in each routing mode
  reg [3:0] mode_used;
  reg [1:0] head_class;

  always @(*) begin
    mode_used = 4'd0;
    for (p = 0; p < RADIX; p = p + 1) begin
      head_class = rvr_in_flit_data[p*512+HDR_CLASS_LSB+:HDR_CLASS_BITS];
      if (rvr_in_flit_valid[p] && rvr_in_flit_head[p])
        mode_used[cfg_class_mode_q[head_class*MODE_BITS+:MODE_BITS]] = 1'b1;
    end
  end

  c_mode_deterministic: cover property (@(posedge clk) disable iff (!rst_n) mode_used[MODE_DETERMINISTIC]);
  c_mode_min_adaptive: cover property (@(posedge clk) disable iff (!rst_n) mode_used[MODE_MIN_ADAPTIVE]);
  c_mode_ugal: cover property (@(posedge clk) disable iff (!rst_n) mode_used[MODE_UGAL]);
  c_mode_valiant: cover property (@(posedge clk) disable iff (!rst_n) mode_used[MODE_VALIANT]);

  // role changes
  reg [RADIX*2-1:0] role_q;
  reg [RADIX-1:0] link_q;
  reg role_up;
  reg role_to_disabled;
  reg role_from_disabled;

  always @(posedge clk) begin
    role_q <= lnk_role_q;
    link_q <= rvr_link_up;
  end

  always @(*) begin
    role_up = 1'b0;
    role_to_disabled = 1'b0;
    role_from_disabled = 1'b0;
    for (p = 0; p < RADIX; p = p + 1) begin
      if (role_q[p*2+:2] != lnk_role_q[p*2+:2]) begin
        if (rvr_link_up[p]) role_up = 1'b1;
        if (lnk_role_q[p*2+:2] == ROLE_DISABLED) role_to_disabled = 1'b1;
        if (role_q[p*2+:2] == ROLE_DISABLED) role_from_disabled = 1'b1;
      end
    end
  end

  c_role_change_link_up: cover property (@(posedge clk) disable iff (!rst_n) role_up);
  c_role_to_disabled: cover property (@(posedge clk) disable iff (!rst_n) role_to_disabled);
  c_role_from_disabled: cover property (@(posedge clk) disable iff (!rst_n) role_from_disabled);

  // packets in progress at the pins
  reg [RADIX-1:0] in_open_q;
  reg [RADIX-1:0] out_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q  <= '0;
      out_open_q <= '0;
    end else begin
      for (p = 0; p < RADIX; p = p + 1) begin
        if (!rvr_link_up[p]) in_open_q[p] <= 1'b0;
        else if (rvr_in_flit_valid[p] && rvr_in_flit_head[p] && !rvr_in_flit_tail[p])
          in_open_q[p] <= 1'b1;
        else if (rvr_in_flit_valid[p] && rvr_in_flit_tail[p]) in_open_q[p] <= 1'b0;
        if (!rvr_link_up[p]) out_open_q[p] <= 1'b0;
        else if (rvr_out_flit_valid[p] && rvr_out_flit_head[p] && !rvr_out_flit_tail[p])
          out_open_q[p] <= 1'b1;
        else if (rvr_out_flit_valid[p] && rvr_out_flit_tail[p]) out_open_q[p] <= 1'b0;
      end
    end
  end

  // epoch commit while a packet is between its header and its tail at an input
  reg bank0_active_q;
  wire bank0_active = (cfg_bank_state_q[1:0] == BANK_ACTIVE);

  always @(posedge clk) bank0_active_q <= bank0_active;

  c_commit_mid_packet: cover property (@(posedge clk) disable iff (!rst_n)
      (bank0_active != bank0_active_q) && (|in_open_q));

  // link falls while an output has sent part of a packet, or in a credit cycle
  wire [RADIX-1:0] link_fall = link_q & ~rvr_link_up;

  c_linkdrop_out_half: cover property (@(posedge clk) disable iff (!rst_n) |(link_fall & out_open_q));
  c_credit_at_link_fall: cover property (@(posedge clk) disable iff (!rst_n)
      |(link_fall & rvr_out_crd_valid));

  // back-to-back packets of each length on one output VC: the header follows the
  // previous packet's tail in the next cycle, on the same VC
  reg [RADIX-1:0] tail_q;
  reg [RADIX*4-1:0] tail_vc_q;
  reg [RADIX*4-1:0] len_q;
  reg [9:0] b2b_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      tail_vc_q <= '0;
      len_q <= '0;
    end else begin
      for (p = 0; p < RADIX; p = p + 1) begin
        tail_q[p] <= rvr_out_flit_valid[p] && rvr_out_flit_tail[p];
        tail_vc_q[p*4+:4] <= rvr_out_flit_vc[p*4+:4];
        if (rvr_out_flit_valid[p]) len_q[p*4+:4] <= rvr_out_flit_head[p] ? 4'd1 : len_q[p*4+:4] + 4'd1;
      end
    end
  end

  always @(*) begin
    b2b_len = 10'd0;
    for (p = 0; p < RADIX; p = p + 1) begin
      if (tail_q[p] && rvr_out_flit_valid[p] && rvr_out_flit_head[p] &&
          (rvr_out_flit_vc[p*4+:4] == tail_vc_q[p*4+:4]) && (len_q[p*4+:4] <= 4'd9))
        b2b_len[len_q[p*4+:4]] = 1'b1;
    end
  end

  c_back_to_back_len1: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[1]);
  c_back_to_back_len2: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[2]);
  c_back_to_back_len3: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[3]);
  c_back_to_back_len4: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[4]);
  c_back_to_back_len5: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[5]);
  c_back_to_back_len6: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[6]);
  c_back_to_back_len7: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[7]);
  c_back_to_back_len8: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[8]);
  c_back_to_back_len9: cover property (@(posedge clk) disable iff (!rst_n) b2b_len[9]);

endmodule
