// Packet lists and read scheduler of the input port. Packets with a known route wait
// in lists per (input VC, target column) for classes 1 to 3 and in one ordered list
// per input VC for class 0. Each list head keeps its own read position, so the
// scheduler interleaves packets of different lists flit by flit, and picks one list
// per cycle by age class and round robin among heads that hold a row pool credit,
// have their next flit written (or owe a filler) and, for a class 0 header, pass the
// ordering fence. Every list also holds its second packet's descriptor in registers,
// so a finished head is replaced at once and one list can send back-to-back packets.
module rvr_inport_lists #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    trk_ap_valid,
    trk_ap_list,
    trk_ap_slot,
    trk_ap_desc,
    trk_up_valid,
    trk_up_list,
    trk_up_desc,
    lst_rf_re,
    lst_rf_raddr,
    rf_rdata,
    lst_rr_cand_valid,
    lst_rr_cand_list,
    lst_rr_cand_slot,
    rr_mark_valid,
    rr_mark_list,
    rr_rf_req,
    rr_rf_slot,
    lst_rr_rf_ack,
    rr_pop_valid,
    rr_pop_list,
    lst_rr_pop_ack,
    ev_link_valid,
    ev_link_vc,
    ev_link_prev,
    ev_link_new,
    ev_cut_valid,
    ev_cut_slot,
    ev_bad_valid,
    ev_bad_slot,
    ev_bad_value,
    buf_force_valid,
    buf_force_bank,
    lst_rd_valid,
    lst_rd_slot,
    lst_lk_slot,
    buf_lk_next,
    buf_lk_nextv,
    buf_lk_tail,
    buf_lk_stomp,
    buf_lk_crcbad,
    buf_lk_cut,
    lst_free_valid,
    lst_free_slot,
    lnk_usable,
    ord_segment_q,
    ord_gone_q,
    ses_opened_q,
    ses_pending_q,
    dep_c0,
    til_rcrd_valid,
    til_rcrd_vc,
    til_rcrd_pool,
    lst_out_valid_s5,
    lst_out_fill_s5,
    lst_out_head_s5,
    lst_out_tail_s5,
    lst_out_stomp_s5,
    lst_out_col_s5,
    lst_out_orow_s5,
    lst_out_vc_s5,
    lst_out_level_s5,
    lst_out_class_s5,
    lst_out_pool_s5,
    lst_out_rw_s5,
    lst_ret_valid_q,
    lst_ret_pool_q,
    lst_ret_vc_q,
    lst_drop_valid_q,
    lst_drop_vc_q,
    lst_drop_c0_q,
    lst_drop_fwd_q,
    lst_drop_port_q,
    lst_drop_epoch_q,
    lst_evt_inc_q
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  localparam integer NLISTS = VCS * (TILE_DIM + 1);
  localparam integer C0_BASE = VCS * TILE_DIM;
  localparam integer LIST_BITS = $clog2(NLISTS);
  localparam integer BANK_BITS = 2;
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer INFLIGHT_BITS = 12;
  localparam integer RSV_CRD_BITS = 3;
  localparam integer SH_CRD_BITS = POOL_CNT_BITS;
  localparam [RSV_CRD_BITS-1:0] ROW_RSV_INIT = ROW_POOL_RSV[RSV_CRD_BITS-1:0];
  localparam integer ROW_SH_FLITS = POOL_FLITS - VCS * ROW_POOL_RSV;
  localparam [SH_CRD_BITS-1:0] ROW_SH_INIT = ROW_SH_FLITS[SH_CRD_BITS-1:0];
  localparam [EVT_INC_BITS-1:0] EVT_ONE = 1;
  localparam [BUF_CNT_BITS-1:0] ONE_PACKET = 1;
  localparam [BUF_CNT_BITS-1:0] TWO_PACKETS = 2;
  localparam [SEG_BITS-1:0] SEG_HALF = 1 << (SEG_BITS - 1);
  localparam integer DESC_FENCE_VC_LSB = DESC_HDR_LSB + HDR_RW_LSB + RW_FENCE_VC_LSB;

  input wire clk;
  input wire rst_n;

  // append of a routed packet, and in-place update of a class 0 head
  input wire trk_ap_valid;
  input wire [LIST_BITS-1:0] trk_ap_list;
  input wire [BUF_ADDR_BITS-1:0] trk_ap_slot;
  input wire [DESC_BITS-1:0] trk_ap_desc;
  input wire trk_up_valid;
  input wire [LIST_BITS-1:0] trk_up_list;
  input wire [DESC_BITS-1:0] trk_up_desc;

  // descriptor store read
  output wire lst_rf_re;
  output wire [BUF_ADDR_BITS-1:0] lst_rf_raddr;
  input wire [DESC_BITS-1:0] rf_rdata;

  // re-route engine
  output wire lst_rr_cand_valid;
  output reg [LIST_BITS-1:0] lst_rr_cand_list;
  output wire [BUF_ADDR_BITS-1:0] lst_rr_cand_slot;
  input wire rr_mark_valid;
  input wire [LIST_BITS-1:0] rr_mark_list;
  input wire rr_rf_req;
  input wire [BUF_ADDR_BITS-1:0] rr_rf_slot;
  output wire lst_rr_rf_ack;
  input wire rr_pop_valid;
  input wire [LIST_BITS-1:0] rr_pop_list;
  output wire lst_rr_pop_ack;

  // ingress events, one cycle after the write
  input wire ev_link_valid;
  input wire [VC_BITS-1:0] ev_link_vc;
  input wire [BUF_ADDR_BITS-1:0] ev_link_prev;
  input wire [BUF_ADDR_BITS-1:0] ev_link_new;
  input wire [VCS-1:0] ev_cut_valid;
  input wire [VCS*BUF_ADDR_BITS-1:0] ev_cut_slot;
  input wire ev_bad_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_bad_slot;
  input wire ev_bad_value;

  // buffer
  input wire buf_force_valid;
  input wire [BANK_BITS-1:0] buf_force_bank;
  output wire lst_rd_valid;
  output wire [BUF_ADDR_BITS-1:0] lst_rd_slot;
  output wire [BUF_ADDR_BITS-1:0] lst_lk_slot;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  input wire buf_lk_nextv;
  input wire buf_lk_tail;
  input wire buf_lk_stomp;
  input wire buf_lk_crcbad;
  input wire buf_lk_cut;
  output reg lst_free_valid;
  output reg [BUF_ADDR_BITS-1:0] lst_free_slot;

  // switch side
  input wire [RADIX-1:0] lnk_usable;
  input wire [VCS*SEG_BITS-1:0] ord_segment_q;
  input wire [VCS*FENCE_CNT_BITS-1:0] ord_gone_q;
  input wire [SESSION_BITS-1:0] ses_opened_q;
  input wire [2:0] ses_pending_q;
  input wire [VCS*DEP_BITS-1:0] dep_c0;
  input wire [TILE_DIM-1:0] til_rcrd_valid;
  input wire [TILE_DIM*VC_BITS-1:0] til_rcrd_vc;
  input wire [TILE_DIM-1:0] til_rcrd_pool;

  // flit toward the row bus, one cycle after the pick
  output reg lst_out_valid_s5;
  output reg lst_out_fill_s5;
  output reg lst_out_head_s5;
  output reg lst_out_tail_s5;
  output reg lst_out_stomp_s5;
  output reg [TILE_BITS-1:0] lst_out_col_s5;
  output reg [TILE_BITS-1:0] lst_out_orow_s5;
  output reg [VC_BITS-1:0] lst_out_vc_s5;
  output reg [RW_PHASE_BITS-1:0] lst_out_level_s5;
  output reg [HDR_CLASS_BITS-1:0] lst_out_class_s5;
  output reg lst_out_pool_s5;
  output reg [HDR_RW_BITS-1:0] lst_out_rw_s5;

  // freed space and read-side events
  output reg lst_ret_valid_q;
  output reg lst_ret_pool_q;
  output reg [VC_BITS-1:0] lst_ret_vc_q;
  output reg lst_drop_valid_q;
  output reg [VC_BITS-1:0] lst_drop_vc_q;
  output reg lst_drop_c0_q;
  output reg lst_drop_fwd_q;
  output reg [PORT_BITS-1:0] lst_drop_port_q;
  output reg lst_drop_epoch_q;
  output reg [EVT_CODES*EVT_INC_BITS-1:0] lst_evt_inc_q;

  // list state

  // Packets from the second on link to the next one of their list in pkt_next_q.
  // A header slot is freed when the header is read, so only the links out of
  // packets that have not started are written and read.
  reg [BUF_CNT_BITS-1:0] lst_count_q[0:NLISTS-1];
  wire [NLISTS-1:0] lst_valid;
  reg [BUF_ADDR_BITS-1:0] lst_tail_q[0:NLISTS-1];
  // one flat vector, so that synthesis keeps the links in flops
  reg [BUF_FLITS*BUF_ADDR_BITS-1:0] pkt_next_q;
  reg [BUF_FLITS-1:0] slot_bad_q;

  // head packet
  reg [NLISTS-1:0] hd_ready_q;
  reg [NLISTS-1:0] hd_rr_q;
  reg [NLISTS-1:0] hd_bad_q;
  reg [NLISTS-1:0] hd_drop_q;
  reg [NLISTS-1:0] hd_pool_q;
  reg [BUF_ADDR_BITS-1:0] hd_slot_q[0:NLISTS-1];
  reg [PORT_BITS-1:0] hd_port_q[0:NLISTS-1];
  reg [RW_PHASE_BITS-1:0] hd_level_q[0:NLISTS-1];
  reg [HDR_RW_BITS-1:0] hd_rw_q[0:NLISTS-1];
  reg [SEG_BITS-1:0] hd_tag_q[0:NLISTS-1];
  reg [EVT_BITS-1:0] hd_reason_q[0:NLISTS-1];
  reg [HDR_CLASS_BITS-1:0] hd_class_q[0:NLISTS-1];
  reg [LEN_BITS-1:0] hd_len_q[0:NLISTS-1];

  // second packet, and the slot of the third
  reg [NLISTS-1:0] nx_valid_q;
  reg [NLISTS-1:0] nx_bad_q;
  reg [NLISTS-1:0] nx_drop_q;
  reg [NLISTS-1:0] nx_pool_q;
  reg [BUF_ADDR_BITS-1:0] nx_slot_q[0:NLISTS-1];
  reg [BUF_ADDR_BITS-1:0] nx_link_q[0:NLISTS-1];
  reg [PORT_BITS-1:0] nx_port_q[0:NLISTS-1];
  reg [RW_PHASE_BITS-1:0] nx_level_q[0:NLISTS-1];
  reg [HDR_RW_BITS-1:0] nx_rw_q[0:NLISTS-1];
  reg [SEG_BITS-1:0] nx_tag_q[0:NLISTS-1];
  reg [EVT_BITS-1:0] nx_reason_q[0:NLISTS-1];
  reg [HDR_CLASS_BITS-1:0] nx_class_q[0:NLISTS-1];
  reg [LEN_BITS-1:0] nx_len_q[0:NLISTS-1];

  // read position of the head packet
  reg [NLISTS-1:0] rd_ok_q;
  reg [NLISTS-1:0] rd_fill_q;
  reg [NLISTS-1:0] rd_started_q;
  reg [NLISTS-1:0] rd_discard_q;
  reg [BUF_ADDR_BITS-1:0] rd_slot_q[0:NLISTS-1];
  reg [LEN_BITS-1:0] rd_sent_q[0:NLISTS-1];

  // class 0 fence per input VC
  reg [SEG_BITS-1:0] fence_tag_q[0:VCS-1];
  reg [INFLIGHT_BITS-1:0] fence_inflight_q[0:VCS-1];
  reg [VCS-1:0] fence_stale_q;

  // remap fence of the head and second packet of each class 0 list
  reg [VCS-1:0] hd_remap_q;
  reg [VC_BITS-1:0] hd_remap_vc_q[0:VCS-1];
  reg [FENCE_CNT_BITS-1:0] hd_remap_target_q[0:VCS-1];
  reg [VCS-1:0] nx_remap_q;
  reg [VC_BITS-1:0] nx_remap_vc_q[0:VCS-1];
  reg [FENCE_CNT_BITS-1:0] nx_remap_target_q[0:VCS-1];

  // session fence of the head and second packet of each class 0 list
  reg [VCS-1:0] hd_ses_q;
  reg [SESSION_BITS-1:0] hd_ses_id_q[0:VCS-1];
  reg [VCS-1:0] nx_ses_q;
  reg [SESSION_BITS-1:0] nx_ses_id_q[0:VCS-1];
  reg [VCS-1:0] session_held;

  // row pool credits per tile column
  reg [RSV_CRD_BITS-1:0] row_rsv_q[0:TILE_DIM*VCS-1];
  reg [SH_CRD_BITS-1:0] row_sh_q[0:TILE_DIM-1];

  // eligibility per list

  wire [NLISTS-1:0] lst_disc;
  wire [NLISTS-1:0] lst_usable;
  wire [NLISTS-1:0] lst_cand;
  wire [NLISTS-1:0] lst_req;
  wire [NLISTS-1:0] lst_need_rr;
  wire [NLISTS*VC_BITS-1:0] lst_vc_table;

  genvar l;
  generate
    for (l = 0; l < NLISTS; l = l + 1) begin : g_list
      localparam integer LIST_VC = (l < C0_BASE) ? (l / TILE_DIM) : (l - C0_BASE);
      localparam integer LIST_COL = (l < C0_BASE) ? (l % TILE_DIM) : 0;
      localparam [TILE_BITS-1:0] COL_CONST = LIST_COL[TILE_BITS-1:0];
      localparam [VC_BITS-1:0] VC_CONST = LIST_VC[VC_BITS-1:0];
      wire [TILE_BITS-1:0] list_orow = hd_port_q[l][PORT_BITS-1:TILE_BITS];
      wire [TILE_BITS-1:0] list_col;
      wire list_crd;
      wire list_fence;
      wire list_active;
      wire list_hdr;
      wire list_sram;
      wire list_session;

      if (l < C0_BASE) begin : g_c123
        assign list_col   = COL_CONST;
        assign list_fence = 1'b1;
        assign list_session = 1'b1;
      end else begin : g_c0
        assign list_col = hd_port_q[l][TILE_BITS-1:0];
        assign list_session = !session_held[LIST_VC];
        assign list_fence = !hd_remap_q[LIST_VC] &&
            ((fence_inflight_q[LIST_VC] == {INFLIGHT_BITS{1'b0}}) ||
             (!fence_stale_q[LIST_VC] && fence_tag_q[LIST_VC] == hd_tag_q[l]));
      end

      assign lst_vc_table[l*VC_BITS+:VC_BITS] = VC_CONST;
      assign lst_valid[l] = (lst_count_q[l] != {BUF_CNT_BITS{1'b0}});
      assign lst_usable[l] = lnk_usable[{list_orow, list_col}];
      assign list_crd = (row_rsv_q[list_col*VCS+LIST_VC] != {RSV_CRD_BITS{1'b0}}) ||
          (row_sh_q[list_col] != {SH_CRD_BITS{1'b0}});
      assign lst_disc[l] = rd_discard_q[l] || (!rd_started_q[l] && (hd_drop_q[l] || hd_bad_q[l]));
      assign list_active = lst_valid[l] && hd_ready_q[l] && !hd_rr_q[l] && (rd_ok_q[l] || rd_fill_q[l]);
      assign list_hdr = !rd_started_q[l];
      assign list_sram = !rd_fill_q[l] && !lst_disc[l];
      assign lst_cand[l] = list_active && list_session &&
          (lst_disc[l] || (list_crd && (!list_hdr || (lst_usable[l] && list_fence))));
      assign lst_req[l] = lst_cand[l] &&
          !(buf_force_valid && list_sram && rd_slot_q[l][BUF_ADDR_BITS-1-:BANK_BITS] == buf_force_bank);
      assign lst_need_rr[l] = lst_valid[l] && hd_ready_q[l] && !hd_rr_q[l] && list_hdr &&
          !lst_disc[l] && !lst_usable[l];
    end
  endgenerate

  // pick

  wire [NLISTS-1:0] gnt_onehot;
  wire gnt_any;

  rvr_arb #(
      .N(NLISTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (lst_req),
      .accept (1'b1),
      .gnt    (gnt_onehot),
      .gnt_any(gnt_any)
  );

  reg [LIST_BITS-1:0] gnt_list;
  integer i;
  integer i_1;
  integer i_2;
  integer i_3;

  // One OR tree per index bit. A loop that ORs the grant in list by list maps to a
  // chain of NLISTS multiplexers on the pick path.
  reg [NLISTS-1:0] gnt_bit;
  integer gb;

  always @(*) begin
    for (gb = 0; gb < LIST_BITS; gb = gb + 1) begin
      for (i = 0; i < NLISTS; i = i + 1) gnt_bit[i] = i[gb];
      gnt_list[gb] = |(gnt_onehot & gnt_bit);
    end
  end

  // granted list fields
  wire gnt_c0 = (gnt_list >= C0_BASE[LIST_BITS-1:0]);
  wire [VC_BITS-1:0] gnt_vc = list_vc_of(gnt_list);
  wire [PORT_BITS-1:0] gnt_port = hd_port_q[gnt_list];
  wire [TILE_BITS-1:0] gnt_col = gnt_c0 ? gnt_port[TILE_BITS-1:0] : gnt_list[TILE_BITS-1:0];

  // The read slot, the read state and the filler count of the granted list are
  // AND-OR selects of the one-hot grant. Indexed by gnt_list they waited for its
  // encode and for the buffer tree of its fanout, ahead of the sideband lookup.
  reg [BUF_ADDR_BITS-1:0] gnt_slot;
  reg [NLISTS-1:0] slot_bit;
  reg [NLISTS-1:0] lst_fill_last;
  integer sb;
  integer fl;

  always @(*) begin
    for (sb = 0; sb < BUF_ADDR_BITS; sb = sb + 1) begin
      for (fl = 0; fl < NLISTS; fl = fl + 1) slot_bit[fl] = rd_slot_q[fl][sb];
      gnt_slot[sb] = |(gnt_onehot & slot_bit);
    end
    for (fl = 0; fl < NLISTS; fl = fl + 1) begin
      lst_fill_last[fl] = (rd_sent_q[fl] + 1'b1 == hd_len_q[fl]);
    end
  end

  wire gnt_fill = |(gnt_onehot & rd_fill_q);
  wire gnt_disc = |(gnt_onehot & lst_disc);
  wire gnt_hdr = !(|(gnt_onehot & rd_started_q));
  wire gnt_last = gnt_fill ? (|(gnt_onehot & lst_fill_last)) : buf_lk_tail;
  wire gnt_lane = gnt_any && !gnt_disc;
  wire gnt_launch_c0 = gnt_lane && gnt_hdr && gnt_c0;
  wire gnt_rsv_ok = (row_rsv_q[row_index(gnt_col, gnt_vc)] != {RSV_CRD_BITS{1'b0}});

  function automatic integer row_index;
    input [TILE_BITS-1:0] col;
    input [VC_BITS-1:0] vc;
    begin
      row_index = {28'd0, col} * VCS + {28'd0, vc};
    end
  endfunction

  function automatic [VC_BITS-1:0] list_vc_of;
    input [LIST_BITS-1:0] index;
    begin
      list_vc_of = lst_vc_table[index*VC_BITS+:VC_BITS];
    end
  endfunction

  assign lst_lk_slot  = gnt_slot;
  assign lst_rd_valid = gnt_lane && !gnt_fill;
  assign lst_rd_slot  = gnt_slot;

  // Head advance: the granted list sends its tail, or the re-route engine takes out a
  // class 1-3 head. The second packet moves up in the same edge, from its registers or
  // from the descriptor read of the last cycle, and the third is read now.
  reg ld_valid_q;
  reg [LIST_BITS-1:0] ld_list_q;
  reg [BUF_ADDR_BITS-1:0] ld_slot_q;

  wire fin_valid = gnt_any && gnt_last;
  wire adv_valid = fin_valid || rr_pop_valid;
  wire [LIST_BITS-1:0] adv_list = fin_valid ? gnt_list : rr_pop_list;

  // The third slot's read takes per-list flags for more than two packets through the
  // one-hot grant, and the re-route side through its registered list, so that the
  // tail bit of the granted slot only picks between the two at the end.
  reg [NLISTS-1:0] lst_many_q;
  reg [NLISTS-1:0] lst_more_q;
  reg [BUF_ADDR_BITS-1:0] gnt_nx_link;
  reg [NLISTS-1:0] link_bit;
  integer lb;
  integer li;

  always @(*) begin
    for (lb = 0; lb < BUF_ADDR_BITS; lb = lb + 1) begin
      for (li = 0; li < NLISTS; li = li + 1) link_bit[li] = nx_link_q[li][lb];
      gnt_nx_link[lb] = |(gnt_onehot & link_bit);
    end
  end

  wire fin_second = |(gnt_onehot & lst_many_q);
  wire fin_more = |(gnt_onehot & lst_more_q);
  wire fin_pending = !(|(gnt_onehot & nx_valid_q));
  wire adv_second = fin_valid ? fin_second : (rr_pop_valid && lst_many_q[rr_pop_list]);
  wire adv_read = fin_valid ? fin_more : (rr_pop_valid && lst_more_q[rr_pop_list]);
  wire adv_pending = fin_valid ? fin_pending : !nx_valid_q[rr_pop_list];
  wire [BUF_ADDR_BITS-1:0] ld_link = pkt_next_q[ld_slot_q*BUF_ADDR_BITS+:BUF_ADDR_BITS];
  wire [BUF_ADDR_BITS-1:0] adv_nx_link = fin_valid ? gnt_nx_link : nx_link_q[rr_pop_list];
  wire [BUF_ADDR_BITS-1:0] adv_third = adv_pending ? ld_link : adv_nx_link;

  // Per-list advance, with the tail bit of the granted slot as the last select, so
  // that the list state updates do not wait for adv_list and its decode.
  wire [NLISTS-1:0] rr_pop_hit;
  wire [NLISTS-1:0] adv_hit;
  wire [NLISTS-1:0] ap_hit;
  wire [NLISTS-1:0] ld_hit;
  wire [NLISTS-1:0] nx_bad_now;

  generate
    for (l = 0; l < NLISTS; l = l + 1) begin : g_adv
      assign rr_pop_hit[l] = rr_pop_valid && (rr_pop_list == l);
      assign adv_hit[l] = gnt_last ? (gnt_onehot[l] || (!gnt_any && rr_pop_hit[l])) : rr_pop_hit[l];
      assign ap_hit[l] = (trk_ap_list == l);
      assign ld_hit[l] = (ld_list_q == l);
      assign nx_bad_now[l] = nx_bad_q[l] || (ev_bad_valid && ev_bad_value && ev_bad_slot == nx_slot_q[l]);
    end
  endgenerate

  wire ld_to_next = ld_valid_q && !(|(adv_hit & ld_hit));

  assign lst_rr_pop_ack = rr_pop_valid && !fin_valid;
  assign lst_rr_rf_ack = rr_rf_req && !adv_read;
  assign lst_rf_re = adv_read || rr_rf_req;
  assign lst_rf_raddr = adv_read ? adv_third : rr_rf_slot;

  // place of an appended packet in its list: 0 head, 1 second, 2 third
  wire ap_adv = |(adv_hit & ap_hit);
  wire [BUF_CNT_BITS-1:0] ap_place = lst_count_q[trk_ap_list] - {{(BUF_CNT_BITS - 1) {1'b0}}, ap_adv};
  wire ap_empty = (ap_place == {BUF_CNT_BITS{1'b0}});
  wire ap_second = (ap_place == ONE_PACKET);
  wire ap_third = (ap_place == TWO_PACKETS);

  // CRC flag of a header slot, forwarding the write in flight
  wire ap_bad = (ev_bad_valid && ev_bad_slot == trk_ap_slot) ? ev_bad_value : slot_bad_q[trk_ap_slot];
  wire ld_bad = (ev_bad_valid && ev_bad_slot == ld_slot_q) ? ev_bad_value : slot_bad_q[ld_slot_q];

  // Re-route candidate, lowest index first. The lists below each one are found by a
  // prefix OR in log2(NLISTS) levels, as in rvr_arb.
  reg [NLISTS-1:0] rr_below;
  reg [NLISTS-1:0] rr_first;
  reg [NLISTS-1:0] rr_bit;
  integer rs;
  integer rb;

  always @(*) begin
    rr_below = lst_need_rr << 1;
    for (rs = 1; rs < NLISTS; rs = rs * 2) rr_below = rr_below | (rr_below << rs);
    rr_first = lst_need_rr & ~rr_below;
    for (rb = 0; rb < LIST_BITS; rb = rb + 1) begin
      for (i_1 = 0; i_1 < NLISTS; i_1 = i_1 + 1) rr_bit[i_1] = i_1[rb];
      lst_rr_cand_list[rb] = |(rr_first & rr_bit);
    end
  end

  assign lst_rr_cand_valid = |lst_need_rr;
  assign lst_rr_cand_slot  = hd_slot_q[lst_rr_cand_list];

  // packets per list
  reg [BUF_CNT_BITS-1:0] lst_count_next[0:NLISTS-1];
  integer cn;

  always @(*) begin
    for (cn = 0; cn < NLISTS; cn = cn + 1) begin
      lst_count_next[cn] = lst_count_q[cn] +
          {{(BUF_CNT_BITS - 1) {1'b0}}, trk_ap_valid && trk_ap_list == cn[LIST_BITS-1:0]} -
          {{(BUF_CNT_BITS - 1) {1'b0}}, adv_hit[cn]};
    end
  end

  // list state update

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i_2 = 0; i_2 < NLISTS; i_2 = i_2 + 1) begin
        lst_count_q[i_2] <= {BUF_CNT_BITS{1'b0}};
      end
      lst_many_q <= {NLISTS{1'b0}};
      lst_more_q <= {NLISTS{1'b0}};
      hd_ready_q <= {NLISTS{1'b0}};
      hd_rr_q <= {NLISTS{1'b0}};
      hd_bad_q <= {NLISTS{1'b0}};
      nx_valid_q <= {NLISTS{1'b0}};
      nx_bad_q <= {NLISTS{1'b0}};
      rd_ok_q <= {NLISTS{1'b0}};
      rd_fill_q <= {NLISTS{1'b0}};
      rd_started_q <= {NLISTS{1'b0}};
      rd_discard_q <= {NLISTS{1'b0}};
      ld_valid_q <= 1'b0;
      ld_list_q <= {LIST_BITS{1'b0}};
      ld_slot_q <= {BUF_ADDR_BITS{1'b0}};
    end else begin
      // wake-ups of heads waiting for the writer
      for (i_2 = 0; i_2 < NLISTS; i_2 = i_2 + 1) begin
        if (rd_started_q[i_2] && !rd_ok_q[i_2] && !rd_fill_q[i_2]) begin
          if (ev_link_valid && ev_link_vc == lst_vc_table[i_2*VC_BITS+:VC_BITS] && ev_link_prev == rd_slot_q[i_2]) begin
            rd_ok_q[i_2] <= 1'b1;
          end
          if (ev_cut_valid[lst_vc_table[i_2*VC_BITS+:VC_BITS]] &&
              ev_cut_slot[lst_vc_table[i_2*VC_BITS+:VC_BITS]*BUF_ADDR_BITS+:BUF_ADDR_BITS] == rd_slot_q[i_2]) begin
            rd_fill_q[i_2] <= 1'b1;
          end
        end
        if (ev_bad_valid && ev_bad_value && ev_bad_slot == hd_slot_q[i_2]) hd_bad_q[i_2] <= 1'b1;
        if (ev_bad_valid && ev_bad_value && ev_bad_slot == nx_slot_q[i_2]) nx_bad_q[i_2] <= 1'b1;
      end

      // granted list
      for (i_2 = 0; i_2 < NLISTS; i_2 = i_2 + 1) begin
        if (gnt_onehot[i_2]) begin
          rd_started_q[i_2] <= 1'b1;
          if (!rd_started_q[i_2] && lst_disc[i_2]) rd_discard_q[i_2] <= 1'b1;
          if (!gnt_last && !rd_fill_q[i_2] && buf_lk_cut) begin
            rd_fill_q[i_2] <= 1'b1;
          end else if (!gnt_last && !rd_fill_q[i_2] && !buf_lk_nextv) begin
            rd_ok_q[i_2] <= 1'b0;
          end
        end
      end

      // advance
      ld_valid_q <= adv_read;
      ld_list_q  <= adv_list;
      ld_slot_q  <= adv_third;
      for (i_2 = 0; i_2 < NLISTS; i_2 = i_2 + 1) begin
        if (adv_hit[i_2]) begin
          hd_ready_q[i_2] <= lst_many_q[i_2];
          nx_valid_q[i_2] <= 1'b0;
          hd_rr_q[i_2] <= 1'b0;
          hd_bad_q[i_2] <= nx_valid_q[i_2] ? nx_bad_now[i_2] : ld_bad;
          rd_ok_q[i_2] <= 1'b1;
          rd_fill_q[i_2] <= 1'b0;
          rd_started_q[i_2] <= 1'b0;
          rd_discard_q[i_2] <= 1'b0;
        end
      end

      // packets per list
      for (i_2 = 0; i_2 < NLISTS; i_2 = i_2 + 1) begin
        lst_count_q[i_2] <= lst_count_next[i_2];
        lst_many_q[i_2]  <= (lst_count_next[i_2] > ONE_PACKET);
        lst_more_q[i_2]  <= (lst_count_next[i_2] > TWO_PACKETS);
      end

      // second packet from the descriptor store
      if (ld_to_next) begin
        nx_valid_q[ld_list_q] <= 1'b1;
        nx_bad_q[ld_list_q] <= ld_bad;
      end

      // append
      if (trk_ap_valid) begin
        if (ap_empty) begin
          hd_ready_q[trk_ap_list] <= 1'b1;
          hd_rr_q[trk_ap_list] <= 1'b0;
          hd_bad_q[trk_ap_list] <= ap_bad;
          rd_ok_q[trk_ap_list] <= 1'b1;
          rd_fill_q[trk_ap_list] <= 1'b0;
          rd_started_q[trk_ap_list] <= 1'b0;
          rd_discard_q[trk_ap_list] <= 1'b0;
        end else if (ap_second) begin
          nx_valid_q[trk_ap_list] <= 1'b1;
          nx_bad_q[trk_ap_list] <= ap_bad;
        end
      end

      // re-route marks and in-place results
      if (rr_mark_valid) hd_rr_q[rr_mark_list] <= 1'b1;
      if (trk_up_valid) hd_rr_q[trk_up_list] <= 1'b0;
    end
  end


  // Head fields and pointers hold no reset, because the valid and ready bits above
  // guard every read of them.
  always @(posedge clk) begin
    for (i_3 = 0; i_3 < NLISTS; i_3 = i_3 + 1) begin
      if (gnt_onehot[i_3] && !gnt_last) begin
        rd_sent_q[i_3] <= rd_sent_q[i_3] + 1'b1;
        if (!rd_fill_q[i_3] && !buf_lk_cut && buf_lk_nextv) rd_slot_q[i_3] <= buf_lk_next;
      end
    end

    for (i_3 = 0; i_3 < NLISTS; i_3 = i_3 + 1) begin
      if (rd_started_q[i_3] && !rd_ok_q[i_3] && !rd_fill_q[i_3] && ev_link_valid &&
          ev_link_vc == lst_vc_table[i_3*VC_BITS+:VC_BITS] && ev_link_prev == rd_slot_q[i_3]) begin
        rd_slot_q[i_3] <= ev_link_new;
      end
    end

    if (ld_to_next) begin
      load_next(ld_list_q, rf_rdata);
      nx_link_q[ld_list_q] <= ld_link;
    end

    for (i_3 = 0; i_3 < NLISTS; i_3 = i_3 + 1) begin
      if (adv_hit[i_3] && lst_many_q[i_3]) begin
        if (nx_valid_q[i_3]) move_next(i_3[LIST_BITS-1:0]);
        else load_desc(i_3[LIST_BITS-1:0], rf_rdata);
        hd_slot_q[i_3] <= nx_slot_q[i_3];
        rd_slot_q[i_3] <= nx_slot_q[i_3];
        rd_sent_q[i_3] <= {LEN_BITS{1'b0}};
        if (lst_more_q[i_3]) nx_slot_q[i_3] <= nx_valid_q[i_3] ? nx_link_q[i_3] : ld_link;
      end
    end

    // A tail that is the head may have had its header slot freed and handed to
    // another packet already, so we link only behind the second packet and later.
    if (trk_ap_valid) begin
      lst_tail_q[trk_ap_list] <= trk_ap_slot;
      if (!ap_empty && !ap_second) begin
        pkt_next_q[lst_tail_q[trk_ap_list]*BUF_ADDR_BITS+:BUF_ADDR_BITS] <= trk_ap_slot;
      end
      if (ap_empty) begin
        hd_slot_q[trk_ap_list] <= trk_ap_slot;
        load_desc(trk_ap_list, trk_ap_desc);
        rd_slot_q[trk_ap_list] <= trk_ap_slot;
        rd_sent_q[trk_ap_list] <= {LEN_BITS{1'b0}};
      end else if (ap_second) begin
        nx_slot_q[trk_ap_list] <= trk_ap_slot;
        load_next(trk_ap_list, trk_ap_desc);
      end else if (ap_third) begin
        nx_link_q[trk_ap_list] <= trk_ap_slot;
      end
    end

    if (trk_up_valid) begin
      load_desc(trk_up_list, trk_up_desc);
    end

    if (ev_bad_valid) slot_bad_q[ev_bad_slot] <= ev_bad_value;
  end

  task automatic load_desc;
    input [LIST_BITS-1:0] index;
    input [DESC_BITS-1:0] desc;
    begin
      hd_port_q[index] <= desc[DESC_PORT_LSB+:PORT_BITS];
      hd_level_q[index] <= desc[DESC_LEVEL_LSB+:DESC_LEVEL_BITS];
      hd_rw_q[index] <= desc[DESC_RW_LSB+:HDR_RW_BITS];
      hd_tag_q[index] <= desc[DESC_TAG_LSB+:SEG_BITS];
      hd_drop_q[index] <= desc[DESC_DROP_BIT];
      hd_reason_q[index] <= desc[DESC_REASON_LSB+:EVT_BITS];
      hd_pool_q[index] <= desc[DESC_POOL_BIT];
      hd_class_q[index] <= desc[DESC_HDR_LSB+HDR_CLASS_LSB+:HDR_CLASS_BITS];
      hd_len_q[index] <= desc[DESC_HDR_LSB+HDR_LEN_LSB+:LEN_BITS];
    end
  endtask

  task automatic load_next;
    input [LIST_BITS-1:0] index;
    input [DESC_BITS-1:0] desc;
    begin
      nx_port_q[index] <= desc[DESC_PORT_LSB+:PORT_BITS];
      nx_level_q[index] <= desc[DESC_LEVEL_LSB+:DESC_LEVEL_BITS];
      nx_rw_q[index] <= desc[DESC_RW_LSB+:HDR_RW_BITS];
      nx_tag_q[index] <= desc[DESC_TAG_LSB+:SEG_BITS];
      nx_drop_q[index] <= desc[DESC_DROP_BIT];
      nx_reason_q[index] <= desc[DESC_REASON_LSB+:EVT_BITS];
      nx_pool_q[index] <= desc[DESC_POOL_BIT];
      nx_class_q[index] <= desc[DESC_HDR_LSB+HDR_CLASS_LSB+:HDR_CLASS_BITS];
      nx_len_q[index] <= desc[DESC_HDR_LSB+HDR_LEN_LSB+:LEN_BITS];
    end
  endtask

  task automatic move_next;
    input [LIST_BITS-1:0] index;
    begin
      hd_port_q[index] <= nx_port_q[index];
      hd_level_q[index] <= nx_level_q[index];
      hd_rw_q[index] <= nx_rw_q[index];
      hd_tag_q[index] <= nx_tag_q[index];
      hd_drop_q[index] <= nx_drop_q[index];
      hd_reason_q[index] <= nx_reason_q[index];
      hd_pool_q[index] <= nx_pool_q[index];
      hd_class_q[index] <= nx_class_q[index];
      hd_len_q[index] <= nx_len_q[index];
    end
  endtask

  // class 0 fence
  // A head may join the packets in flight only with their segment tag. Once the VC's
  // segment has moved half the tag space past the tag in flight, we close the fence
  // until the switch holds none of the VC's class 0 packets. The segment steps by at
  // most one per cycle, so the bit is set long before an old tag can compare equal.
  integer v;
  integer v_1;
  integer v_2;
  reg [INFLIGHT_BITS-1:0] fence_inflight_next[0:VCS-1];
  reg [SEG_BITS-1:0] fence_distance[0:VCS-1];

  always @(*) begin
    for (v_2 = 0; v_2 < VCS; v_2 = v_2 + 1) begin
      fence_inflight_next[v_2] = fence_inflight_q[v_2] +
          {{(INFLIGHT_BITS - 1) {1'b0}}, gnt_launch_c0 && gnt_vc == v_2[VC_BITS-1:0]} -
          {{(INFLIGHT_BITS - DEP_BITS) {1'b0}}, dep_c0[v_2*DEP_BITS+:DEP_BITS]};
      fence_distance[v_2] = ord_segment_q[v_2*SEG_BITS+:SEG_BITS] - fence_tag_q[v_2];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        fence_tag_q[v] <= {SEG_BITS{1'b0}};
        fence_inflight_q[v] <= {INFLIGHT_BITS{1'b0}};
      end
      fence_stale_q <= {VCS{1'b0}};
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        fence_inflight_q[v] <= fence_inflight_next[v];
        fence_stale_q[v] <= (fence_inflight_q[v] != {INFLIGHT_BITS{1'b0}}) &&
            (fence_inflight_next[v] != {INFLIGHT_BITS{1'b0}}) &&
            (fence_stale_q[v] || fence_distance[v] >= SEG_HALF);
      end
      if (gnt_launch_c0) fence_tag_q[gnt_vc] <= hd_tag_q[gnt_list];
    end
  end

  // remap fence
  // A class 0 head that carries the remap fence waits until every class 0 packet of
  // the fence VC that had arrived before it has gone. Once open it stays open, so a
  // long wait afterwards cannot wrap the modular compare.
  integer f;
  reg [VCS-1:0] remap_open;
  reg [FENCE_CNT_BITS-1:0] remap_margin[0:VCS-1];

  always @(*) begin
    for (f = 0; f < VCS; f = f + 1) begin
      remap_margin[f] = ord_gone_q[hd_remap_vc_q[f]*FENCE_CNT_BITS+:FENCE_CNT_BITS] -
          hd_remap_target_q[f];
      remap_open[f] = !remap_margin[f][FENCE_CNT_BITS-1];
    end
  end

  wire [VC_BITS-1:0] ap_c0 = list_vc_of(trk_ap_list);
  wire [VC_BITS-1:0] ld_c0 = list_vc_of(ld_list_q);
  wire ap_is_c0 = (trk_ap_list >= C0_BASE[LIST_BITS-1:0]);
  wire ld_is_c0 = (ld_list_q >= C0_BASE[LIST_BITS-1:0]);

  // class 0 heads that move up, per input VC
  wire [VCS-1:0] c0_move = adv_hit[C0_BASE+:VCS] & lst_many_q[C0_BASE+:VCS];
  wire [VCS-1:0] c0_pending = ~nx_valid_q[C0_BASE+:VCS];
  integer m_1;
  integer m_2;
  integer m_3;
  integer m_4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_remap_q <= {VCS{1'b0}};
      nx_remap_q <= {VCS{1'b0}};
    end else begin
      hd_remap_q <= hd_remap_q & ~remap_open;
      if (ld_to_next && ld_is_c0) nx_remap_q[ld_c0] <= rf_rdata[DESC_FENCE_BIT];
      for (m_1 = 0; m_1 < VCS; m_1 = m_1 + 1) begin
        if (c0_move[m_1]) hd_remap_q[m_1] <= c0_pending[m_1] ? rf_rdata[DESC_FENCE_BIT] : nx_remap_q[m_1];
      end
      if (trk_ap_valid && ap_is_c0 && ap_empty) hd_remap_q[ap_c0] <= trk_ap_desc[DESC_FENCE_BIT];
      if (trk_ap_valid && ap_is_c0 && ap_second) nx_remap_q[ap_c0] <= trk_ap_desc[DESC_FENCE_BIT];
    end
  end

  always @(posedge clk) begin
    if (ld_to_next && ld_is_c0) begin
      nx_remap_vc_q[ld_c0] <= rf_rdata[DESC_FENCE_VC_LSB+:VC_BITS];
      nx_remap_target_q[ld_c0] <= rf_rdata[DESC_TARGET_LSB+:FENCE_CNT_BITS];
    end
    for (m_2 = 0; m_2 < VCS; m_2 = m_2 + 1) begin
      if (c0_move[m_2]) begin
        hd_remap_vc_q[m_2] <= c0_pending[m_2] ? rf_rdata[DESC_FENCE_VC_LSB+:VC_BITS] : nx_remap_vc_q[m_2];
        hd_remap_target_q[m_2] <= c0_pending[m_2] ? rf_rdata[DESC_TARGET_LSB+:FENCE_CNT_BITS] :
            nx_remap_target_q[m_2];
      end
    end
    if (trk_ap_valid && ap_is_c0 && ap_empty) begin
      hd_remap_vc_q[ap_c0] <= trk_ap_desc[DESC_FENCE_VC_LSB+:VC_BITS];
      hd_remap_target_q[ap_c0] <= trk_ap_desc[DESC_TARGET_LSB+:FENCE_CNT_BITS];
    end
    if (trk_ap_valid && ap_is_c0 && ap_second) begin
      nx_remap_vc_q[ap_c0] <= trk_ap_desc[DESC_FENCE_VC_LSB+:VC_BITS];
      nx_remap_target_q[ap_c0] <= trk_ap_desc[DESC_TARGET_LSB+:FENCE_CNT_BITS];
    end
  end

  // Session fence. A marked head is held, discard included, while its session number
  // is among the pending ones, and clears its mark once free.
  integer s;
  reg [SESSION_BITS-1:0] session_age;

  always @(*) begin
    for (s = 0; s < VCS; s = s + 1) begin
      session_age = hd_ses_id_q[s] - ses_opened_q - {{(SESSION_BITS - 1) {1'b0}}, 1'b1};
      session_held[s] = hd_ses_q[s] && ({1'b0, session_age} < {{(SESSION_BITS - 2) {1'b0}}, ses_pending_q});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_ses_q <= {VCS{1'b0}};
      nx_ses_q <= {VCS{1'b0}};
    end else begin
      hd_ses_q <= hd_ses_q & session_held;
      if (ld_to_next && ld_is_c0) nx_ses_q[ld_c0] <= rf_rdata[DESC_SESSION_BIT];
      for (m_3 = 0; m_3 < VCS; m_3 = m_3 + 1) begin
        if (c0_move[m_3]) hd_ses_q[m_3] <= c0_pending[m_3] ? rf_rdata[DESC_SESSION_BIT] : nx_ses_q[m_3];
      end
      if (trk_ap_valid && ap_is_c0 && ap_empty) hd_ses_q[ap_c0] <= trk_ap_desc[DESC_SESSION_BIT];
      if (trk_ap_valid && ap_is_c0 && ap_second) nx_ses_q[ap_c0] <= trk_ap_desc[DESC_SESSION_BIT];
    end
  end

  always @(posedge clk) begin
    if (ld_to_next && ld_is_c0) nx_ses_id_q[ld_c0] <= rf_rdata[DESC_SESSION_LSB+:SESSION_BITS];
    for (m_4 = 0; m_4 < VCS; m_4 = m_4 + 1) begin
      if (c0_move[m_4]) begin
        hd_ses_id_q[m_4] <= c0_pending[m_4] ? rf_rdata[DESC_SESSION_LSB+:SESSION_BITS] : nx_ses_id_q[m_4];
      end
    end
    if (trk_ap_valid && ap_is_c0 && ap_empty)
      hd_ses_id_q[ap_c0] <= trk_ap_desc[DESC_SESSION_LSB+:SESSION_BITS];
    if (trk_ap_valid && ap_is_c0 && ap_second)
      nx_ses_id_q[ap_c0] <= trk_ap_desc[DESC_SESSION_LSB+:SESSION_BITS];
  end

  // row pool credits
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < TILE_DIM; c = c + 1) begin
        row_sh_q[c] <= ROW_SH_INIT;
        for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
          row_rsv_q[c*VCS+v_1] <= ROW_RSV_INIT;
        end
      end
    end else begin
      for (c = 0; c < TILE_DIM; c = c + 1) begin
        row_sh_q[c] <= row_sh_q[c] +
            {{(SH_CRD_BITS - 1) {1'b0}}, til_rcrd_valid[c] && til_rcrd_pool[c] == POOL_SHARED} -
            {{(SH_CRD_BITS - 1) {1'b0}}, gnt_lane && !gnt_rsv_ok && gnt_col == c[TILE_BITS-1:0]};
        for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
          row_rsv_q[c*VCS+v_1] <= row_rsv_q[c*VCS+v_1] +
              {{(RSV_CRD_BITS - 1) {1'b0}}, til_rcrd_valid[c] && til_rcrd_pool[c] == POOL_RESERVED &&
               til_rcrd_vc[c*VC_BITS+:VC_BITS] == v_1[VC_BITS-1:0]} -
              {{(RSV_CRD_BITS - 1) {1'b0}}, gnt_lane && gnt_rsv_ok &&
               gnt_col == c[TILE_BITS-1:0] && gnt_vc == v_1[VC_BITS-1:0]};
        end
      end
    end
  end

  // flit toward the row bus

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_out_valid_s5 <= 1'b0;
      lst_free_valid <= 1'b0;
      lst_ret_valid_q <= 1'b0;
      lst_drop_valid_q <= 1'b0;
      lst_evt_inc_q <= {(EVT_CODES * EVT_INC_BITS) {1'b0}};
    end else begin
      lst_out_valid_s5 <= gnt_lane;
      lst_free_valid <= gnt_any && !gnt_fill;
      lst_ret_valid_q <= gnt_any;
      lst_drop_valid_q <= gnt_any && gnt_disc && gnt_last;
      lst_evt_inc_q <= {(EVT_CODES * EVT_INC_BITS) {1'b0}};
      if (gnt_any && gnt_last && gnt_disc) begin
        lst_evt_inc_q[evt_code(gnt_list)*EVT_INC_BITS+:EVT_INC_BITS] <= EVT_ONE;
      end else if (gnt_lane && gnt_last && !gnt_fill && buf_lk_crcbad) begin
        lst_evt_inc_q[EVT_STOMP_CRC*EVT_INC_BITS+:EVT_INC_BITS] <= EVT_ONE;
      end
    end
  end

  function automatic [EVT_BITS-1:0] evt_code;
    input [LIST_BITS-1:0] index;
    begin
      evt_code = hd_drop_q[index] ? hd_reason_q[index] : EVT_DROP_CRC;
    end
  endfunction

  always @(posedge clk) begin
    lst_out_fill_s5 <= gnt_fill;
    lst_out_head_s5 <= gnt_hdr;
    lst_out_tail_s5 <= gnt_last;
    lst_out_stomp_s5 <= gnt_last && (gnt_fill || buf_lk_stomp || buf_lk_crcbad);
    lst_out_col_s5 <= gnt_col;
    lst_out_orow_s5 <= gnt_port[PORT_BITS-1:TILE_BITS];
    lst_out_vc_s5 <= gnt_vc;
    lst_out_level_s5 <= hd_level_q[gnt_list];
    lst_out_class_s5 <= hd_class_q[gnt_list];
    lst_out_pool_s5 <= gnt_rsv_ok ? POOL_RESERVED : POOL_SHARED;
    lst_out_rw_s5 <= hd_rw_q[gnt_list];
    lst_free_slot <= gnt_slot;
    lst_ret_pool_q <= hd_pool_q[gnt_list];
    lst_ret_vc_q <= gnt_vc;
    lst_drop_vc_q <= gnt_vc;
    lst_drop_c0_q <= (hd_class_q[gnt_list] == 2'd0);
    lst_drop_fwd_q <= !hd_drop_q[gnt_list];
    lst_drop_port_q <= hd_port_q[gnt_list];
    lst_drop_epoch_q <= hd_rw_q[gnt_list][RW_EPOCH_BIT];
  end

endmodule
