// Packet lists and read scheduler of the input port. Packets with a known route wait
// in lists per (input VC, target column) for classes 1 to 3 and in one ordered list
// per input VC for class 0, and the scheduler picks one head per cycle by age class
// and round robin, interleaving lists flit by flit but never two open packets of one
// VC toward one column. Each list keeps its head, second packet and read state in an
// rvr_inport_list of its own, while this module decodes the list events, selects the
// granted list's fields and holds the packet links, the class 0 fences and the row
// credits.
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
    ev_link_tail,
    ev_link_stomp,
    ev_link_crcbad,
    ev_link_cut,
    ev_cut_valid,
    ev_cut_slot,
    ev_bad_valid,
    ev_bad_slot,
    ev_bad_value,
    buf_force_valid,
    buf_force_bank,
    buf_keep_off,
    ing_wr_valid,
    rdo_valid_q,
    buf_copy_hit,
    lst_rd_valid,
    lst_rd_slot,
    lst_rd_hold,
    lst_rd_early,
    lst_lk_slot,
    buf_lk_next,
    buf_lk_nextv,
    buf_lk_tail,
    buf_lk_stomp,
    buf_lk_crcbad,
    buf_lk_cut,
    lst_lk_head_slot,
    buf_lk_head_next,
    buf_lk_head_nextv,
    buf_lk_head_tail,
    buf_lk_head_stomp,
    buf_lk_head_crcbad,
    buf_lk_head_cut,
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
  input wire ev_link_tail;
  input wire ev_link_stomp;
  input wire ev_link_crcbad;
  input wire ev_link_cut;
  input wire [VCS-1:0] ev_cut_valid;
  input wire [VCS*BUF_ADDR_BITS-1:0] ev_cut_slot;
  input wire ev_bad_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_bad_slot;
  input wire ev_bad_value;

  // buffer
  input wire buf_force_valid;
  input wire [BANK_BITS-1:0] buf_force_bank;
  input wire [BUF_BANKS-1:0] buf_keep_off;
  input wire ing_wr_valid;
  input wire rdo_valid_q;
  input wire buf_copy_hit;
  output wire lst_rd_valid;
  output wire [BUF_ADDR_BITS-1:0] lst_rd_slot;
  output wire lst_rd_hold;
  output wire lst_rd_early;
  output reg [BUF_ADDR_BITS-1:0] lst_lk_slot;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  input wire buf_lk_nextv;
  input wire buf_lk_tail;
  input wire buf_lk_stomp;
  input wire buf_lk_crcbad;
  input wire buf_lk_cut;
  output reg [BUF_ADDR_BITS-1:0] lst_lk_head_slot;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_head_next;
  input wire buf_lk_head_nextv;
  input wire buf_lk_head_tail;
  input wire buf_lk_head_stomp;
  input wire buf_lk_head_crcbad;
  input wire buf_lk_head_cut;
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

  // read register, loaded at the pick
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

  // list state, one rvr_inport_list per list
  wire [BUF_CNT_BITS-1:0] lst_count_q[0:NLISTS-1];
  wire [NLISTS-1:0] lst_many_q;
  wire [NLISTS-1:0] lst_more_q;
  wire [NLISTS-1:0] lst_valid;
  wire [BUF_ADDR_BITS-1:0] lst_tail_q[0:NLISTS-1];
  wire [NLISTS-1:0] hd_ready_q;
  wire [NLISTS-1:0] hd_rr_q;
  wire [BUF_ADDR_BITS-1:0] hd_slot_q[0:NLISTS-1];
  wire [PORT_BITS-1:0] hd_port_q[0:NLISTS-1];
  wire [RW_PHASE_BITS-1:0] hd_level_q[0:NLISTS-1];
  wire [HDR_RW_BITS-1:0] hd_rw_q[0:NLISTS-1];
  wire [SEG_BITS-1:0] hd_tag_q[0:NLISTS-1];
  wire [EVT_BITS-1:0] hd_reason_q[0:NLISTS-1];
  wire [HDR_CLASS_BITS-1:0] hd_class_q[0:NLISTS-1];
  wire [LEN_BITS-1:0] hd_len_q[0:NLISTS-1];
  wire [NLISTS-1:0] hd_pool_q;
  wire [NLISTS-1:0] hd_drop_q;
  wire [NLISTS-1:0] nx_valid_q;
  wire [BUF_ADDR_BITS-1:0] nx_slot_q[0:NLISTS-1];
  wire [BUF_ADDR_BITS-1:0] nx_link_q[0:NLISTS-1];
  wire [NLISTS-1:0] rd_ok_q;
  wire [NLISTS-1:0] rd_fill_q;
  wire [NLISTS-1:0] rd_started_q;
  wire [BUF_ADDR_BITS-1:0] rd_slot_q[0:NLISTS-1];
  wire [LEN_BITS-1:0] rd_sent_q[0:NLISTS-1];

  // eligibility, flit and advance of every list in this cycle
  wire [NLISTS-1:0] lst_disc;
  wire [NLISTS-1:0] lst_cand;
  wire [NLISTS-1:0] lst_req;
  wire [NLISTS-1:0] lst_need_rr;
  wire [NLISTS-1:0] lst_rsv_ok;
  wire [NLISTS-1:0] lst_last;
  wire [NLISTS-1:0] lst_stomp;
  wire [NLISTS-1:0] lst_crcbad;
  wire [BUF_ADDR_BITS-1:0] lst_move_slot[0:NLISTS-1];
  wire [NLISTS-1:0] adv_hit;
  wire [NLISTS*VC_BITS-1:0] lst_vc_table;
  wire [NLISTS*TILE_BITS-1:0] lst_col;

  // sideband of every list's read slot
  wire [NLISTS-1:0] lst_sb_tail;
  wire [NLISTS-1:0] lst_sb_stomp;
  wire [NLISTS-1:0] lst_sb_crcbad;
  wire [NLISTS-1:0] lst_sb_cut;
  wire [NLISTS-1:0] lst_sb_nextv;
  wire [BUF_ADDR_BITS-1:0] lst_sb_next[0:NLISTS-1];

  // Packets from the second on link to the next one of their list in pkt_next_q.
  // A header slot is freed when the header is read, so only the links out of
  // packets that have not started are written and read.
  // one flat vector, so that synthesis keeps the links in flops
  reg [BUF_FLITS*BUF_ADDR_BITS-1:0] pkt_next_q;
  reg [BUF_FLITS-1:0] slot_bad_q;

  // descriptor read of the third packet
  reg ld_valid_q;
  reg [LIST_BITS-1:0] ld_list_q;
  reg [BUF_ADDR_BITS-1:0] ld_slot_q;

  // class 0 fence per input VC
  reg [SEG_BITS-1:0] fence_tag_q[0:VCS-1];
  reg [INFLIGHT_BITS-1:0] fence_inflight_q[0:VCS-1];
  reg [VCS-1:0] fence_stale_q;

  // remap fence of each class 0 list, held in rvr_inport_fence
  wire [VCS-1:0] hd_remap_q;

  // session fence of the head and second packet of each class 0 list
  reg [VCS-1:0] hd_ses_q;
  reg [SESSION_BITS-1:0] hd_ses_id_q[0:VCS-1];
  reg [VCS-1:0] nx_ses_q;
  reg [SESSION_BITS-1:0] nx_ses_id_q[0:VCS-1];
  reg [VCS-1:0] session_held;

  // row pool credits per tile column
  reg [RSV_CRD_BITS-1:0] row_rsv_q[0:TILE_DIM*VCS-1];
  reg [SH_CRD_BITS-1:0] row_sh_q[0:TILE_DIM-1];
  reg [TILE_DIM*VCS-1:0] row_rsv_ok;
  reg [TILE_DIM-1:0] row_sh_ok;
  integer so;

  always @(*) begin
    for (so = 0; so < TILE_DIM * VCS; so = so + 1) begin
      row_rsv_ok[so] = (row_rsv_q[so] != {RSV_CRD_BITS{1'b0}});
    end
    for (so = 0; so < TILE_DIM; so = so + 1) row_sh_ok[so] = (row_sh_q[so] != {SH_CRD_BITS{1'b0}});
  end

  // pick
  // While the read register may hold, no list is granted. The gate sits at the
  // arbiter, inside this module, where its fanout can be buffered.

  wire [NLISTS-1:0] arb_req;
  wire [NLISTS-1:0] gnt_onehot;
  wire gnt_any;

  rvr_arb #(
      .N(NLISTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .accept (1'b1),
      .gnt    (gnt_onehot),
      .gnt_any(gnt_any)
  );

  // Every field of the granted list is an AND-OR of the one-hot grant. Indexed by the
  // encoded list number they waited for its encode and for a buffer tree of about
  // 650 ps on its fanout.
  localparam integer GF_SLOT = 0;
  localparam integer GF_MOVE = GF_SLOT + BUF_ADDR_BITS;
  localparam integer GF_LINK = GF_MOVE + BUF_ADDR_BITS;
  localparam integer GF_PORT = GF_LINK + BUF_ADDR_BITS;
  localparam integer GF_COL = GF_PORT + PORT_BITS;
  localparam integer GF_VC = GF_COL + TILE_BITS;
  localparam integer GF_LEVEL = GF_VC + VC_BITS;
  localparam integer GF_CLASS = GF_LEVEL + RW_PHASE_BITS;
  localparam integer GF_RW = GF_CLASS + HDR_CLASS_BITS;
  localparam integer GF_REASON = GF_RW + HDR_RW_BITS;
  localparam integer GF_FLAGS = GF_REASON + EVT_BITS;
  localparam integer GF_FILL = GF_FLAGS;
  localparam integer GF_DISC = GF_FLAGS + 1;
  localparam integer GF_STARTED = GF_FLAGS + 2;
  localparam integer GF_LAST = GF_FLAGS + 3;
  localparam integer GF_STOMP = GF_FLAGS + 4;
  localparam integer GF_CRCBAD = GF_FLAGS + 5;
  localparam integer GF_RSV = GF_FLAGS + 6;
  localparam integer GF_POOL = GF_FLAGS + 7;
  localparam integer GF_DROP = GF_FLAGS + 8;
  localparam integer GF_MANY = GF_FLAGS + 9;
  localparam integer GF_MORE = GF_FLAGS + 10;
  localparam integer GF_NXVALID = GF_FLAGS + 11;
  localparam integer GF_AP = GF_FLAGS + 12;
  localparam integer GF_LD = GF_FLAGS + 13;
  localparam integer GF_BITS = GF_FLAGS + 14;

  reg [GF_BITS-1:0] lst_fields[0:NLISTS-1];
  reg [GF_BITS-1:0] gnt_fields;
  reg [NLISTS-1:0] field_bit;
  reg [NLISTS-1:0] gnt_bit;
  reg [LIST_BITS-1:0] gnt_list;
  wire [NLISTS-1:0] ap_hit;
  wire [NLISTS-1:0] ld_hit;
  integer gf;
  integer gb;
  integer i;

  always @(*) begin
    for (gf = 0; gf < NLISTS; gf = gf + 1) begin
      lst_fields[gf] = {GF_BITS{1'b0}};
      lst_fields[gf][GF_SLOT+:BUF_ADDR_BITS] = rd_slot_q[gf];
      lst_fields[gf][GF_MOVE+:BUF_ADDR_BITS] = lst_move_slot[gf];
      lst_fields[gf][GF_LINK+:BUF_ADDR_BITS] = nx_link_q[gf];
      lst_fields[gf][GF_PORT+:PORT_BITS] = hd_port_q[gf];
      lst_fields[gf][GF_COL+:TILE_BITS] = lst_col[gf*TILE_BITS+:TILE_BITS];
      lst_fields[gf][GF_VC+:VC_BITS] = lst_vc_table[gf*VC_BITS+:VC_BITS];
      lst_fields[gf][GF_LEVEL+:RW_PHASE_BITS] = hd_level_q[gf];
      lst_fields[gf][GF_CLASS+:HDR_CLASS_BITS] = hd_class_q[gf];
      lst_fields[gf][GF_RW+:HDR_RW_BITS] = hd_rw_q[gf];
      lst_fields[gf][GF_REASON+:EVT_BITS] = hd_reason_q[gf];
      lst_fields[gf][GF_FILL] = rd_fill_q[gf];
      lst_fields[gf][GF_DISC] = lst_disc[gf];
      lst_fields[gf][GF_STARTED] = rd_started_q[gf];
      lst_fields[gf][GF_LAST] = lst_last[gf];
      lst_fields[gf][GF_STOMP] = lst_stomp[gf];
      lst_fields[gf][GF_CRCBAD] = lst_crcbad[gf];
      lst_fields[gf][GF_RSV] = lst_rsv_ok[gf];
      lst_fields[gf][GF_POOL] = hd_pool_q[gf];
      lst_fields[gf][GF_DROP] = hd_drop_q[gf];
      lst_fields[gf][GF_MANY] = lst_many_q[gf];
      lst_fields[gf][GF_MORE] = lst_more_q[gf];
      lst_fields[gf][GF_NXVALID] = nx_valid_q[gf];
      lst_fields[gf][GF_AP] = ap_hit[gf];
      lst_fields[gf][GF_LD] = ld_hit[gf];
    end
    for (gb = 0; gb < GF_BITS; gb = gb + 1) begin
      for (i = 0; i < NLISTS; i = i + 1) field_bit[i] = lst_fields[i][gb];
      gnt_fields[gb] = |(gnt_onehot & field_bit);
    end
    for (gb = 0; gb < LIST_BITS; gb = gb + 1) begin
      for (i = 0; i < NLISTS; i = i + 1) gnt_bit[i] = i[gb];
      gnt_list[gb] = |(gnt_onehot & gnt_bit);
    end
  end

  // granted list fields
  wire [BUF_ADDR_BITS-1:0] gnt_slot = gnt_fields[GF_SLOT+:BUF_ADDR_BITS];
  wire [PORT_BITS-1:0] gnt_port = gnt_fields[GF_PORT+:PORT_BITS];
  wire [TILE_BITS-1:0] gnt_col = gnt_fields[GF_COL+:TILE_BITS];
  wire [VC_BITS-1:0] gnt_vc = gnt_fields[GF_VC+:VC_BITS];
  wire [EVT_BITS-1:0] gnt_reason = gnt_fields[GF_REASON+:EVT_BITS];
  wire gnt_fill = gnt_fields[GF_FILL];
  wire gnt_disc = gnt_fields[GF_DISC];
  wire gnt_hdr = !gnt_fields[GF_STARTED];
  wire gnt_last = gnt_fields[GF_LAST];
  wire gnt_stomp = gnt_fields[GF_STOMP];
  wire gnt_crcbad = gnt_fields[GF_CRCBAD];
  wire gnt_rsv_ok = gnt_fields[GF_RSV];
  wire gnt_drop = gnt_fields[GF_DROP];
  wire gnt_lane = gnt_any && !gnt_disc;
  wire [VCS-1:0] c0_launch = gnt_onehot[C0_BASE+:VCS] & ~rd_started_q[C0_BASE+:VCS] &
      ~lst_disc[C0_BASE+:VCS];

  function automatic [VC_BITS-1:0] list_vc_of;
    input [LIST_BITS-1:0] index;
    begin
      list_vc_of = lst_vc_table[index*VC_BITS+:VC_BITS];
    end
  endfunction

  // Read register. A flit goes early, from the header copy or as a filler, when the
  // output stage holds no flit. An SRAM read into the one open bank that a write must
  // take holds the register, and while the read may hold no list is granted. The
  // block works from the ingress valid flag because the write enable comes too late
  // for the requests, so it can cost a pick that the hold then does not need. The
  // free slot register is the read slot as well.
  wire rd_sram = lst_out_valid_s5 && !lst_out_fill_s5;
  wire rd_forced = rd_sram && buf_force_valid &&
      lst_free_slot[BUF_ADDR_BITS-1-:BANK_BITS] == buf_force_bank;

  assign lst_rd_early = lst_out_valid_s5 && !rdo_valid_q && (lst_out_fill_s5 || buf_copy_hit);
  assign lst_rd_hold  = rd_forced && !lst_rd_early && ing_wr_valid;
  assign lst_rd_valid = rd_sram && !lst_rd_early && !lst_rd_hold;
  assign lst_rd_slot  = lst_free_slot;
  assign arb_req      = lst_req & {NLISTS{!rd_forced}};

  // Head advance: the granted list sends its tail, or the re-route engine takes out a
  // class 1-3 head. The second packet moves up in the same edge, from its registers or
  // from the descriptor read of the last cycle, and the third is read now. Each list
  // takes the advance from its own grant bit and tail flag, and the shared decisions
  // below are worked out for both outcomes with the tail flag of the grant last.

  // A pop waits while a packet is appended to an empty list, which takes the head
  // lookup port that the popped list's new head needs.
  wire [BUF_CNT_BITS-1:0] ap_count = lst_count_q[trk_ap_list];
  wire pop_go = rr_pop_valid && !(trk_ap_valid && ap_count == {BUF_CNT_BITS{1'b0}});
  wire fin_valid = gnt_any && gnt_last;
  wire adv_valid = fin_valid || pop_go;
  wire [LIST_BITS-1:0] adv_list = fin_valid ? gnt_list : rr_pop_list;
  wire adv_second = fin_valid ? gnt_fields[GF_MANY] : (pop_go && lst_many_q[rr_pop_list]);
  wire adv_read = fin_valid ? gnt_fields[GF_MORE] : (pop_go && lst_more_q[rr_pop_list]);
  wire adv_pending = fin_valid ? !gnt_fields[GF_NXVALID] : !nx_valid_q[rr_pop_list];
  wire [BUF_ADDR_BITS-1:0] ld_link = pkt_next_q[ld_slot_q*BUF_ADDR_BITS+:BUF_ADDR_BITS];
  wire [BUF_ADDR_BITS-1:0] adv_nx_link = fin_valid ? gnt_fields[GF_LINK+:BUF_ADDR_BITS] :
      nx_link_q[rr_pop_list];
  wire [BUF_ADDR_BITS-1:0] adv_third = adv_pending ? ld_link : adv_nx_link;

  // list numbers of this cycle's events
  wire [NLISTS-1:0] rr_pop_hit;
  wire [NLISTS-1:0] up_hit;
  wire [NLISTS-1:0] mark_hit;

  genvar l;
  generate
    for (l = 0; l < NLISTS; l = l + 1) begin : g_hit
      assign rr_pop_hit[l] = pop_go && (rr_pop_list == l);
      assign ap_hit[l] = (trk_ap_list == l);
      assign ld_hit[l] = (ld_list_q == l);
      assign up_hit[l] = trk_up_valid && (trk_up_list == l);
      assign mark_hit[l] = rr_mark_valid && (rr_mark_list == l);
    end
  endgenerate

  wire ld_adv = fin_valid ? gnt_fields[GF_LD] : (pop_go && rr_pop_list == ld_list_q);
  wire ld_to_next = ld_valid_q && !ld_adv;

  assign lst_rr_pop_ack = pop_go && !fin_valid;
  assign lst_rr_rf_ack = rr_rf_req && !adv_read;
  assign lst_rf_re = adv_read || rr_rf_req;
  assign lst_rf_raddr = adv_read ? adv_third : rr_rf_slot;

  // place of an appended packet, for the links and class 0 fences kept here
  wire ap_adv = fin_valid ? gnt_fields[GF_AP] : (pop_go && rr_pop_list == trk_ap_list);
  wire ap_empty = ap_adv ? (ap_count == ONE_PACKET) : (ap_count == {BUF_CNT_BITS{1'b0}});
  wire ap_second = ap_adv ? (ap_count == TWO_PACKETS) : (ap_count == ONE_PACKET);

  // CRC flag of a header slot, forwarding the write in flight
  wire ap_bad = (ev_bad_valid && ev_bad_slot == trk_ap_slot) ? ev_bad_value : slot_bad_q[trk_ap_slot];
  wire ld_bad = (ev_bad_valid && ev_bad_slot == ld_slot_q) ? ev_bad_value : slot_bad_q[ld_slot_q];

  // The lists see the live mask one edge after the route lookups, so that the pick
  // starts from a flag per list instead of a RADIX-to-1 select behind the input.
  wire live_rf = lnk_usable[rf_rdata[DESC_PORT_LSB+:PORT_BITS]];
  wire live_ap = lnk_usable[trk_ap_desc[DESC_PORT_LSB+:PORT_BITS]];
  wire live_up = lnk_usable[trk_up_desc[DESC_PORT_LSB+:PORT_BITS]];

  // link events per input VC
  reg [VCS-1:0] ev_link_vc_hit;
  integer ev;

  always @(*) begin
    for (ev = 0; ev < VCS; ev = ev + 1) begin
      ev_link_vc_hit[ev] = ev_link_valid && ev_link_vc == ev[VC_BITS-1:0];
    end
  end

  // open packets on the row bus
  // A tile's row pool queues an input's flits by VC alone, while a column lane carries
  // one packet from header to tail. Two open packets of one VC toward one column would
  // share that queue, and each could block the other's lane, so a list starts a header
  // only while the other kind of list of its VC has no packet open toward the column.
  // A discard never reaches the row bus, so it neither holds nor waits for the lane.
  wire [NLISTS-1:0] lst_open = rd_started_q & ~lst_disc;

  // lists

  // A class 1-3 list takes the credit flags and link states of its own column. A
  // class 0 list follows the column of its head and takes its VC's fences.
  genvar r;
  generate
    for (l = 0; l < NLISTS; l = l + 1) begin : g_list
      localparam integer ORDERED = (l < C0_BASE) ? 0 : 1;
      localparam integer LIST_VC = (l < C0_BASE) ? (l / TILE_DIM) : (l - C0_BASE);
      localparam integer LIST_COL = (l < C0_BASE) ? (l % TILE_DIM) : 0;
      localparam integer CREDIT_COLS = (l < C0_BASE) ? 1 : TILE_DIM;
      localparam integer LIVE_PORTS = (l < C0_BASE) ? TILE_DIM : RADIX;
      localparam [TILE_BITS-1:0] COL_CONST = LIST_COL[TILE_BITS-1:0];
      localparam [VC_BITS-1:0] VC_CONST = LIST_VC[VC_BITS-1:0];
      wire [LIVE_PORTS-1:0] list_usable;
      wire [CREDIT_COLS-1:0] list_rsv_ok;
      wire [CREDIT_COLS-1:0] list_sh_ok;
      wire list_fence;
      wire list_lane;
      wire list_session;

      if (l < C0_BASE) begin : g_c123
        for (r = 0; r < TILE_DIM; r = r + 1) begin : g_row
          assign list_usable[r] = lnk_usable[r*TILE_DIM+LIST_COL];
        end
        assign list_rsv_ok = row_rsv_ok[LIST_COL*VCS+LIST_VC];
        assign list_sh_ok = row_sh_ok[LIST_COL];
        assign list_fence = 1'b1;
        assign list_session = 1'b1;
        assign list_lane = !(lst_open[C0_BASE+LIST_VC] &&
                             lst_col[(C0_BASE+LIST_VC)*TILE_BITS+:TILE_BITS] == COL_CONST);
        assign lst_col[l*TILE_BITS+:TILE_BITS] = COL_CONST;
      end else begin : g_c0
        for (r = 0; r < TILE_DIM; r = r + 1) begin : g_col
          assign list_rsv_ok[r] = row_rsv_ok[r*VCS+LIST_VC];
        end
        assign list_usable = lnk_usable;
        assign list_sh_ok = row_sh_ok;
        assign list_session = !session_held[LIST_VC];
        assign list_fence = !hd_remap_q[LIST_VC] &&
            ((fence_inflight_q[LIST_VC] == {INFLIGHT_BITS{1'b0}}) ||
             (!fence_stale_q[LIST_VC] && fence_tag_q[LIST_VC] == hd_tag_q[l]));
        wire [TILE_DIM-1:0] vc_open = lst_open[LIST_VC*TILE_DIM+:TILE_DIM];
        assign list_lane = !vc_open[hd_port_q[l][TILE_BITS-1:0]];
        assign lst_col[l*TILE_BITS+:TILE_BITS] = hd_port_q[l][TILE_BITS-1:0];
      end

      assign lst_vc_table[l*VC_BITS+:VC_BITS] = VC_CONST;

      rvr_inport_list #(
          .RADIX    (RADIX),
          .BUF_FLITS(BUF_FLITS),
          .ORDERED  (ORDERED)
      ) u_list (
          .clk               (clk),
          .rst_n             (rst_n),
          .lst_append        (trk_ap_valid && ap_hit[l]),
          .lst_update        (up_hit[l]),
          .lst_mark          (mark_hit[l]),
          .lst_load_due      (ld_valid_q && ld_hit[l]),
          .lst_grant         (gnt_onehot[l]),
          .lst_pop           (rr_pop_hit[l] && !fin_valid),
          .ap_bad            (ap_bad),
          .trk_ap_slot       (trk_ap_slot),
          .trk_ap_desc       (trk_ap_desc),
          .trk_up_desc       (trk_up_desc),
          .rf_rdata          (rf_rdata),
          .ld_link           (ld_link),
          .ld_bad            (ld_bad),
          .live_ap           (live_ap),
          .live_up           (live_up),
          .live_rf           (live_rf),
          .ev_link_valid     (ev_link_vc_hit[LIST_VC]),
          .ev_link_prev      (ev_link_prev),
          .ev_link_new       (ev_link_new),
          .ev_link_tail      (ev_link_tail),
          .ev_link_stomp     (ev_link_stomp),
          .ev_link_crcbad    (ev_link_crcbad),
          .ev_link_cut       (ev_link_cut),
          .ev_cut_valid      (ev_cut_valid[LIST_VC]),
          .ev_cut_slot       (ev_cut_slot[LIST_VC*BUF_ADDR_BITS+:BUF_ADDR_BITS]),
          .ev_bad_valid      (ev_bad_valid),
          .ev_bad_slot       (ev_bad_slot),
          .ev_bad_value      (ev_bad_value),
          .buf_keep_off      (buf_keep_off),
          .buf_lk_next       (buf_lk_next),
          .buf_lk_nextv      (buf_lk_nextv),
          .buf_lk_tail       (buf_lk_tail),
          .buf_lk_stomp      (buf_lk_stomp),
          .buf_lk_crcbad     (buf_lk_crcbad),
          .buf_lk_cut        (buf_lk_cut),
          .buf_lk_head_next  (buf_lk_head_next),
          .buf_lk_head_nextv (buf_lk_head_nextv),
          .buf_lk_head_tail  (buf_lk_head_tail),
          .buf_lk_head_stomp (buf_lk_head_stomp),
          .buf_lk_head_crcbad(buf_lk_head_crcbad),
          .buf_lk_head_cut   (buf_lk_head_cut),
          .lnk_usable        (list_usable),
          .row_rsv_ok        (list_rsv_ok),
          .row_sh_ok         (list_sh_ok),
          .fence_open        (list_fence),
          .lane_free         (list_lane),
          .session_open      (list_session),
          .lst_count_q       (lst_count_q[l]),
          .lst_many_q        (lst_many_q[l]),
          .lst_more_q        (lst_more_q[l]),
          .lst_valid         (lst_valid[l]),
          .lst_tail_q        (lst_tail_q[l]),
          .hd_ready_q        (hd_ready_q[l]),
          .hd_rr_q           (hd_rr_q[l]),
          .hd_slot_q         (hd_slot_q[l]),
          .hd_port_q         (hd_port_q[l]),
          .hd_level_q        (hd_level_q[l]),
          .hd_rw_q           (hd_rw_q[l]),
          .hd_tag_q          (hd_tag_q[l]),
          .hd_reason_q       (hd_reason_q[l]),
          .hd_class_q        (hd_class_q[l]),
          .hd_len_q          (hd_len_q[l]),
          .hd_pool_q         (hd_pool_q[l]),
          .hd_drop_q         (hd_drop_q[l]),
          .nx_valid_q        (nx_valid_q[l]),
          .nx_slot_q         (nx_slot_q[l]),
          .nx_link_q         (nx_link_q[l]),
          .rd_ok_q           (rd_ok_q[l]),
          .rd_fill_q         (rd_fill_q[l]),
          .rd_started_q      (rd_started_q[l]),
          .rd_slot_q         (rd_slot_q[l]),
          .rd_sent_q         (rd_sent_q[l]),
          .lst_disc          (lst_disc[l]),
          .lst_cand          (lst_cand[l]),
          .lst_req           (lst_req[l]),
          .lst_need_rr       (lst_need_rr[l]),
          .lst_rsv_ok        (lst_rsv_ok[l]),
          .lst_last          (lst_last[l]),
          .lst_stomp         (lst_stomp[l]),
          .lst_crcbad        (lst_crcbad[l]),
          .lst_move_slot     (lst_move_slot[l]),
          .adv_hit           (adv_hit[l]),
          .lst_sb_tail       (lst_sb_tail[l]),
          .lst_sb_stomp      (lst_sb_stomp[l]),
          .lst_sb_crcbad     (lst_sb_crcbad[l]),
          .lst_sb_cut        (lst_sb_cut[l]),
          .lst_sb_nextv      (lst_sb_nextv[l]),
          .lst_sb_next       (lst_sb_next[l])
      );
    end
  endgenerate

  // Re-route candidate, lowest index first. The lists below each one are found by a
  // prefix OR in log2(NLISTS) levels, as in rvr_arb.
  reg [NLISTS-1:0] rr_below;
  reg [NLISTS-1:0] rr_first;
  reg [NLISTS-1:0] rr_bit;
  integer rs;
  integer rb;
  integer i_1;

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

  // descriptor read, lookup slots, links and CRC flags

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_q <= 1'b0;
      ld_list_q  <= {LIST_BITS{1'b0}};
      ld_slot_q  <= {BUF_ADDR_BITS{1'b0}};
    end else begin
      ld_valid_q <= adv_read;
      ld_list_q  <= adv_list;
      ld_slot_q  <= adv_third;
    end
  end

  // A tail that is the head may have had its header slot freed and handed to
  // another packet already, so we link only behind the second packet and later.
  always @(posedge clk) begin
    lst_lk_slot <= gnt_fields[GF_MOVE+:BUF_ADDR_BITS];
    lst_lk_head_slot <= (trk_ap_valid && ap_empty) ? trk_ap_slot : nx_slot_q[rr_pop_list];

    if (trk_ap_valid && !ap_empty && !ap_second) begin
      pkt_next_q[lst_tail_q[trk_ap_list]*BUF_ADDR_BITS+:BUF_ADDR_BITS] <= trk_ap_slot;
    end

    if (ev_bad_valid) slot_bad_q[ev_bad_slot] <= ev_bad_value;
  end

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
          {{(INFLIGHT_BITS - 1) {1'b0}}, c0_launch[v_2]} -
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
      for (v = 0; v < VCS; v = v + 1) begin
        if (c0_launch[v]) fence_tag_q[v] <= hd_tag_q[C0_BASE+v];
      end
    end
  end

  wire [VC_BITS-1:0] ap_c0 = list_vc_of(trk_ap_list);
  wire [VC_BITS-1:0] ld_c0 = list_vc_of(ld_list_q);
  wire ap_is_c0 = (trk_ap_list >= C0_BASE[LIST_BITS-1:0]);
  wire ld_is_c0 = (ld_list_q >= C0_BASE[LIST_BITS-1:0]);

  // class 0 heads that move up, per input VC
  wire [VCS-1:0] c0_move = adv_hit[C0_BASE+:VCS] & lst_many_q[C0_BASE+:VCS];
  wire [VCS-1:0] c0_pending = ~nx_valid_q[C0_BASE+:VCS];
  integer m_3;
  integer m_4;

  // remap fence per class 0 list
  genvar fv;
  generate
    for (fv = 0; fv < VCS; fv = fv + 1) begin : g_fence
      localparam [VC_BITS-1:0] FENCE_VC = fv;

      rvr_inport_fence #(
          .RADIX    (RADIX),
          .BUF_FLITS(BUF_FLITS)
      ) u_fence (
          .clk        (clk),
          .rst_n      (rst_n),
          .fnc_ap_head(trk_ap_valid && ap_is_c0 && ap_empty && ap_c0 == FENCE_VC),
          .fnc_ap_next(trk_ap_valid && ap_is_c0 && ap_second && ap_c0 == FENCE_VC),
          .fnc_ld_next(ld_to_next && ld_is_c0 && ld_c0 == FENCE_VC),
          .fnc_move   (c0_move[fv]),
          .fnc_move_rf(c0_pending[fv]),
          .ap_fence   (trk_ap_desc[DESC_FENCE_BIT]),
          .ap_fence_vc(trk_ap_desc[DESC_FENCE_VC_LSB+:VC_BITS]),
          .ap_target  (trk_ap_desc[DESC_TARGET_LSB+:FENCE_CNT_BITS]),
          .rf_fence   (rf_rdata[DESC_FENCE_BIT]),
          .rf_fence_vc(rf_rdata[DESC_FENCE_VC_LSB+:VC_BITS]),
          .rf_target  (rf_rdata[DESC_TARGET_LSB+:FENCE_CNT_BITS]),
          .ord_gone_q (ord_gone_q),
          .hd_remap_q (hd_remap_q[fv])
      );
    end
  endgenerate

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
        if (c0_move[m_3])
          hd_ses_q[m_3] <= c0_pending[m_3] ? rf_rdata[DESC_SESSION_BIT] : nx_ses_q[m_3];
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
  // A granted list takes the reserved credit of its column and VC when it has one and
  // a shared one otherwise. The takes are worked out per list from the one-hot grant.
  integer c;
  reg [TILE_DIM*VCS-1:0] row_rsv_take;
  reg [TILE_DIM-1:0] row_sh_take;
  reg [NLISTS-1:0] lst_take_rsv;
  reg [NLISTS-1:0] lst_take_sh;
  integer tk;
  integer tc;
  integer tv;

  always @(*) begin
    for (tk = 0; tk < NLISTS; tk = tk + 1) begin
      lst_take_rsv[tk] = gnt_onehot[tk] && !lst_disc[tk] && lst_rsv_ok[tk];
      lst_take_sh[tk]  = gnt_onehot[tk] && !lst_disc[tk] && !lst_rsv_ok[tk];
    end
    for (tc = 0; tc < TILE_DIM; tc = tc + 1) begin
      row_sh_take[tc] = 1'b0;
      for (tv = 0; tv < VCS; tv = tv + 1) begin
        row_rsv_take[tc*VCS+tv] = lst_take_rsv[tv*TILE_DIM+tc] ||
            (lst_take_rsv[C0_BASE+tv] && lst_col[(C0_BASE+tv)*TILE_BITS+:TILE_BITS] == tc[TILE_BITS-1:0]);
        row_sh_take[tc] = row_sh_take[tc] || lst_take_sh[tv*TILE_DIM+tc] ||
            (lst_take_sh[C0_BASE+tv] && lst_col[(C0_BASE+tv)*TILE_BITS+:TILE_BITS] == tc[TILE_BITS-1:0]);
      end
    end
  end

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
            {{(SH_CRD_BITS - 1) {1'b0}}, row_sh_take[c]};
        for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
          row_rsv_q[c*VCS+v_1] <= row_rsv_q[c*VCS+v_1] +
              {{(RSV_CRD_BITS - 1) {1'b0}}, til_rcrd_valid[c] && til_rcrd_pool[c] == POOL_RESERVED &&
               til_rcrd_vc[c*VC_BITS+:VC_BITS] == v_1[VC_BITS-1:0]} -
              {{(RSV_CRD_BITS - 1) {1'b0}}, row_rsv_take[c*VCS+v_1]};
        end
      end
    end
  end

  // flit toward the row bus
  wire [EVT_BITS-1:0] gnt_evt_code = gnt_drop ? gnt_reason : EVT_DROP_CRC;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_out_valid_s5 <= 1'b0;
      lst_free_valid <= 1'b0;
      lst_ret_valid_q <= 1'b0;
      lst_drop_valid_q <= 1'b0;
      lst_evt_inc_q <= {(EVT_CODES * EVT_INC_BITS) {1'b0}};
    end else begin
      if (!lst_rd_hold) begin
        lst_out_valid_s5 <= gnt_lane;
        lst_free_valid   <= gnt_any && !gnt_fill;
        lst_ret_valid_q  <= gnt_any;
      end
      lst_drop_valid_q <= gnt_any && gnt_disc && gnt_last;
      lst_evt_inc_q <= {(EVT_CODES * EVT_INC_BITS) {1'b0}};
      if (gnt_any && gnt_last && gnt_disc) begin
        lst_evt_inc_q[gnt_evt_code*EVT_INC_BITS+:EVT_INC_BITS] <= EVT_ONE;
      end else if (gnt_lane && gnt_last && gnt_crcbad) begin
        lst_evt_inc_q[EVT_STOMP_CRC*EVT_INC_BITS+:EVT_INC_BITS] <= EVT_ONE;
      end
    end
  end


  always @(posedge clk) begin
    if (!lst_rd_hold) begin
      lst_out_fill_s5 <= gnt_fill;
      lst_out_head_s5 <= gnt_hdr;
      lst_out_tail_s5 <= gnt_last;
      lst_out_stomp_s5 <= gnt_last && gnt_stomp;
      lst_out_col_s5 <= gnt_col;
      lst_out_orow_s5 <= gnt_port[PORT_BITS-1:TILE_BITS];
      lst_out_vc_s5 <= gnt_vc;
      lst_out_level_s5 <= gnt_fields[GF_LEVEL+:RW_PHASE_BITS];
      lst_out_class_s5 <= gnt_fields[GF_CLASS+:HDR_CLASS_BITS];
      lst_out_pool_s5 <= gnt_rsv_ok ? POOL_RESERVED : POOL_SHARED;
      lst_out_rw_s5 <= gnt_fields[GF_RW+:HDR_RW_BITS];
      lst_free_slot <= gnt_slot;
      lst_ret_pool_q <= gnt_fields[GF_POOL];
      lst_ret_vc_q <= gnt_vc;
    end
    lst_drop_vc_q <= gnt_vc;
    lst_drop_c0_q <= (gnt_fields[GF_CLASS+:HDR_CLASS_BITS] == 2'd0);
    lst_drop_fwd_q <= !gnt_drop;
    lst_drop_port_q <= gnt_port;
    lst_drop_epoch_q <= gnt_fields[GF_RW+RW_EPOCH_BIT];
  end

endmodule

