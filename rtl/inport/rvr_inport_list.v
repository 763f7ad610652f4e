// One packet list of the input port, instanced per list by rvr_inport_lists. It keeps
// the head and second packet's descriptors, the read position and the sideband of the
// read slot in registers, works out its own eligibility and tail flag from them, and
// advances when its tail is granted or its head is popped for a re-route. The list
// manager decodes the list events and selects the granted list's fields.
module rvr_inport_list #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512,
    parameter integer ORDERED = 1
) (
    clk,
    rst_n,
    lst_append,
    lst_update,
    lst_mark,
    lst_load_due,
    lst_grant,
    lst_pop,
    ap_bad,
    trk_ap_slot,
    trk_ap_desc,
    trk_up_desc,
    rf_rdata,
    ld_link,
    ld_bad,
    live_ap,
    live_up,
    live_rf,
    ev_link_valid,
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
    buf_keep_off,
    buf_lk_next,
    buf_lk_nextv,
    buf_lk_tail,
    buf_lk_stomp,
    buf_lk_crcbad,
    buf_lk_cut,
    buf_lk_head_next,
    buf_lk_head_nextv,
    buf_lk_head_tail,
    buf_lk_head_stomp,
    buf_lk_head_crcbad,
    buf_lk_head_cut,
    lnk_usable,
    row_rsv_ok,
    row_sh_ok,
    fence_open,
    lane_free,
    session_open,
    lst_count_q,
    lst_many_q,
    lst_more_q,
    lst_valid,
    lst_tail_q,
    hd_ready_q,
    hd_rr_q,
    hd_slot_q,
    hd_port_q,
    hd_level_q,
    hd_rw_q,
    hd_tag_q,
    hd_reason_q,
    hd_class_q,
    hd_len_q,
    hd_pool_q,
    hd_drop_q,
    nx_valid_q,
    nx_slot_q,
    nx_link_q,
    rd_ok_q,
    rd_fill_q,
    rd_started_q,
    rd_slot_q,
    rd_sent_q,
    lst_disc,
    lst_cand,
    lst_req,
    lst_need_rr,
    lst_rsv_ok,
    lst_last,
    lst_stomp,
    lst_crcbad,
    lst_move_slot,
    adv_hit,
    lst_sb_tail,
    lst_sb_stomp,
    lst_sb_crcbad,
    lst_sb_cut,
    lst_sb_nextv,
    lst_sb_next
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  // A class 1-3 list sends to one tile column, so it sees the credit flags and link
  // states of that column only, indexed by the output's tile row.
  localparam integer CREDIT_COLS = (ORDERED != 0) ? TILE_DIM : 1;
  localparam integer LIVE_PORTS = (ORDERED != 0) ? RADIX : TILE_DIM;
  localparam integer BANK_BITS = 2;
  localparam [BUF_CNT_BITS-1:0] ONE_PACKET = 1;
  localparam [BUF_CNT_BITS-1:0] TWO_PACKETS = 2;
  localparam [BUF_CNT_BITS-1:0] THREE_PACKETS = 3;

  input wire clk;
  input wire rst_n;

  // list events
  input wire lst_append;
  input wire lst_update;
  input wire lst_mark;
  input wire lst_load_due;
  input wire lst_grant;
  input wire lst_pop;
  input wire ap_bad;
  input wire [BUF_ADDR_BITS-1:0] trk_ap_slot;
  input wire [DESC_BITS-1:0] trk_ap_desc;
  input wire [DESC_BITS-1:0] trk_up_desc;
  input wire [DESC_BITS-1:0] rf_rdata;
  input wire [BUF_ADDR_BITS-1:0] ld_link;
  input wire ld_bad;
  input wire live_ap;
  input wire live_up;
  input wire live_rf;

  // ingress events of the list's VC
  input wire ev_link_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_link_prev;
  input wire [BUF_ADDR_BITS-1:0] ev_link_new;
  input wire ev_link_tail;
  input wire ev_link_stomp;
  input wire ev_link_crcbad;
  input wire ev_link_cut;
  input wire ev_cut_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_cut_slot;
  input wire ev_bad_valid;
  input wire [BUF_ADDR_BITS-1:0] ev_bad_slot;
  input wire ev_bad_value;

  // buffer
  input wire [BUF_BANKS-1:0] buf_keep_off;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  input wire buf_lk_nextv;
  input wire buf_lk_tail;
  input wire buf_lk_stomp;
  input wire buf_lk_crcbad;
  input wire buf_lk_cut;
  input wire [BUF_ADDR_BITS-1:0] buf_lk_head_next;
  input wire buf_lk_head_nextv;
  input wire buf_lk_head_tail;
  input wire buf_lk_head_stomp;
  input wire buf_lk_head_crcbad;
  input wire buf_lk_head_cut;

  // switch side
  input wire [LIVE_PORTS-1:0] lnk_usable;
  input wire [CREDIT_COLS-1:0] row_rsv_ok;
  input wire [CREDIT_COLS-1:0] row_sh_ok;
  input wire fence_open;
  input wire lane_free;
  input wire session_open;

  // packets in the list
  output reg [BUF_CNT_BITS-1:0] lst_count_q;
  output reg lst_many_q;
  output reg lst_more_q;
  output wire lst_valid;
  output reg [BUF_ADDR_BITS-1:0] lst_tail_q;

  // head packet
  output reg hd_ready_q;
  output reg hd_rr_q;
  output reg [BUF_ADDR_BITS-1:0] hd_slot_q;
  output reg [PORT_BITS-1:0] hd_port_q;
  output reg [RW_PHASE_BITS-1:0] hd_level_q;
  output reg [HDR_RW_BITS-1:0] hd_rw_q;
  output wire [SEG_BITS-1:0] hd_tag_q;
  output reg [EVT_BITS-1:0] hd_reason_q;
  output reg [HDR_CLASS_BITS-1:0] hd_class_q;
  output reg [LEN_BITS-1:0] hd_len_q;
  output reg hd_pool_q;
  output reg hd_drop_q;

  // second packet, and the slot of the third
  output reg nx_valid_q;
  output reg [BUF_ADDR_BITS-1:0] nx_slot_q;
  output reg [BUF_ADDR_BITS-1:0] nx_link_q;

  // read position of the head packet
  output reg rd_ok_q;
  output reg rd_fill_q;
  output reg rd_started_q;
  output reg [BUF_ADDR_BITS-1:0] rd_slot_q;
  output reg [LEN_BITS-1:0] rd_sent_q;

  // eligibility, flit and advance of this cycle
  output wire lst_disc;
  output wire lst_cand;
  output wire lst_req;
  output wire lst_need_rr;
  output wire lst_rsv_ok;
  output wire lst_last;
  output wire lst_stomp;
  output wire lst_crcbad;
  output wire [BUF_ADDR_BITS-1:0] lst_move_slot;
  output wire adv_hit;

  // sideband of the read slot in this cycle
  output reg lst_sb_tail;
  output reg lst_sb_stomp;
  output reg lst_sb_crcbad;
  output reg lst_sb_cut;
  output reg lst_sb_nextv;
  output reg [BUF_ADDR_BITS-1:0] lst_sb_next;

  // head and second packet
  reg hd_bad_q;
  reg hd_usable_q;
  reg nx_bad_q;
  reg nx_drop_q;
  reg nx_pool_q;
  reg [PORT_BITS-1:0] nx_port_q;
  reg [RW_PHASE_BITS-1:0] nx_level_q;
  reg [HDR_RW_BITS-1:0] nx_rw_q;
  reg [EVT_BITS-1:0] nx_reason_q;
  reg [HDR_CLASS_BITS-1:0] nx_class_q;
  reg [LEN_BITS-1:0] nx_len_q;
  reg rd_discard_q;

  // copy of the read slot's sideband, and the lookups of this cycle
  reg rd_tail_q;
  reg rd_stomp_q;
  reg rd_crcbad_q;
  reg rd_cut_q;
  reg rd_nextv_q;
  reg [BUF_ADDR_BITS-1:0] rd_next_q;
  reg rd_fresh_q;
  reg hd_fresh_q;

  // column and link state of the head and second packet
  wire sh_ok;
  wire live_hd;
  wire live_nx;

  generate
    if (ORDERED != 0) begin : g_ordered
      wire [TILE_BITS-1:0] head_col = hd_port_q[TILE_BITS-1:0];

      assign lst_rsv_ok = row_rsv_ok[head_col];
      assign sh_ok = row_sh_ok[head_col];
      assign live_hd = lnk_usable[hd_port_q];
      assign live_nx = lnk_usable[nx_port_q];
    end else begin : g_column
      assign lst_rsv_ok = row_rsv_ok[0];
      assign sh_ok = row_sh_ok[0];
      assign live_hd = lnk_usable[hd_port_q[PORT_BITS-1:TILE_BITS]];
      assign live_nx = lnk_usable[nx_port_q[PORT_BITS-1:TILE_BITS]];
    end
  endgenerate

  // eligibility
  wire list_active = lst_valid && hd_ready_q && !hd_rr_q && (rd_ok_q || rd_fill_q);
  wire list_hdr = !rd_started_q;
  wire list_sram = !rd_fill_q && !lst_disc;

  assign lst_valid = (lst_count_q != {BUF_CNT_BITS{1'b0}});
  assign lst_disc = rd_discard_q || (!rd_started_q && (hd_drop_q || hd_bad_q));
  assign lst_cand = list_active && session_open &&
      (lst_disc ||
       ((lst_rsv_ok || sh_ok) && (!list_hdr || (hd_usable_q && fence_open && lane_free))));
  assign lst_req = lst_cand && !(list_sram && buf_keep_off[rd_slot_q[BUF_ADDR_BITS-1-:BANK_BITS]]);
  assign lst_need_rr = lst_valid && hd_ready_q && !hd_rr_q && list_hdr && !lst_disc && !hd_usable_q;

  // sideband of the read slot

  // After a move to a slot at the last edge the list takes the slot's sideband from
  // this cycle's lookup, the read port after a grant and the head port after an append
  // or a pop. Otherwise it uses its own copy, with the writer's link and cut of this
  // cycle merged in, which is what a lookup of the slot would return now.
  wire ev_link_hit = ev_link_valid && ev_link_prev == rd_slot_q;
  wire ev_cut_hit = ev_cut_valid && ev_cut_slot == rd_slot_q;
  wire lst_wake = rd_started_q && !rd_ok_q && !rd_fill_q && ev_link_hit;

  always @(*) begin
    if (rd_fresh_q) begin
      lst_sb_tail = buf_lk_tail;
      lst_sb_stomp = buf_lk_stomp;
      lst_sb_crcbad = buf_lk_crcbad;
      lst_sb_cut = buf_lk_cut;
      lst_sb_nextv = buf_lk_nextv;
      lst_sb_next = buf_lk_next;
    end else if (hd_fresh_q) begin
      lst_sb_tail = buf_lk_head_tail;
      lst_sb_stomp = buf_lk_head_stomp;
      lst_sb_crcbad = buf_lk_head_crcbad;
      lst_sb_cut = buf_lk_head_cut;
      lst_sb_nextv = buf_lk_head_nextv;
      lst_sb_next = buf_lk_head_next;
    end else begin
      lst_sb_tail = rd_tail_q;
      lst_sb_stomp = rd_stomp_q;
      lst_sb_crcbad = rd_crcbad_q;
      lst_sb_cut = rd_cut_q;
      lst_sb_nextv = rd_nextv_q;
      lst_sb_next = rd_next_q;
    end
    lst_sb_cut   = lst_sb_cut || ev_cut_hit;
    lst_sb_nextv = lst_sb_nextv || ev_link_hit;
    if (ev_link_hit) lst_sb_next = ev_link_new;
  end

  // last flit and next read slot, ahead of the pick
  wire fill_last = (rd_sent_q + 1'b1 == hd_len_q);
  wire lst_step = !rd_fill_q && !lst_sb_cut && lst_sb_nextv;

  assign lst_last = rd_fill_q ? fill_last : lst_sb_tail;
  assign lst_stomp = rd_fill_q || lst_sb_stomp || lst_sb_crcbad;
  assign lst_crcbad = !rd_fill_q && lst_sb_crcbad;
  assign lst_move_slot = lst_last ? nx_slot_q : lst_sb_next;

  // advance, on the tail's grant or on a re-route pop
  wire nx_bad_now = nx_bad_q || (ev_bad_valid && ev_bad_value && ev_bad_slot == nx_slot_q);

  assign adv_hit = (lst_grant && lst_last) || lst_pop;

  // The list works out the place of an appended packet and whether the descriptor
  // read for it is still wanted from its own advance, so that no decision of the
  // grant has to reach every list.
  wire ap_empty = adv_hit ? (lst_count_q == ONE_PACKET) : (lst_count_q == {BUF_CNT_BITS{1'b0}});
  wire ap_second = adv_hit ? (lst_count_q == TWO_PACKETS) : (lst_count_q == ONE_PACKET);
  wire ap_third = adv_hit ? (lst_count_q == THREE_PACKETS) : (lst_count_q == TWO_PACKETS);
  wire lst_load = lst_load_due && !adv_hit;

  // packets in the list, for both outcomes of the advance
  wire [BUF_CNT_BITS-1:0] count_keep = lst_count_q + {{(BUF_CNT_BITS - 1) {1'b0}}, lst_append};
  wire [BUF_CNT_BITS-1:0] count_adv = count_keep - ONE_PACKET;
  wire [BUF_CNT_BITS-1:0] count_next = adv_hit ? count_adv : count_keep;
  wire many_next = adv_hit ? (count_adv > ONE_PACKET) : (count_keep > ONE_PACKET);
  wire more_next = adv_hit ? (count_adv > TWO_PACKETS) : (count_keep > TWO_PACKETS);

  // usable flag of next cycle's head
  reg usable_next;

  always @(*) begin
    if (lst_update) begin
      usable_next = live_up;
    end else if (lst_append && ap_empty) begin
      usable_next = live_ap;
    end else if (adv_hit && lst_many_q) begin
      usable_next = nx_valid_q ? live_nx : live_rf;
    end else begin
      usable_next = live_hd;
    end
  end

  // list state update

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_count_q <= {BUF_CNT_BITS{1'b0}};
      lst_many_q <= 1'b0;
      lst_more_q <= 1'b0;
      hd_ready_q <= 1'b0;
      hd_rr_q <= 1'b0;
      hd_bad_q <= 1'b0;
      hd_usable_q <= 1'b0;
      nx_valid_q <= 1'b0;
      nx_bad_q <= 1'b0;
      rd_ok_q <= 1'b0;
      rd_fill_q <= 1'b0;
      rd_started_q <= 1'b0;
      rd_discard_q <= 1'b0;
      rd_fresh_q <= 1'b0;
      hd_fresh_q <= 1'b0;
    end else begin
      // wake-up of a head waiting for the writer
      if (rd_started_q && !rd_ok_q && !rd_fill_q) begin
        if (ev_link_hit) rd_ok_q <= 1'b1;
        if (ev_cut_hit) rd_fill_q <= 1'b1;
      end
      if (ev_bad_valid && ev_bad_value && ev_bad_slot == hd_slot_q) hd_bad_q <= 1'b1;
      if (ev_bad_valid && ev_bad_value && ev_bad_slot == nx_slot_q) nx_bad_q <= 1'b1;

      // grant
      if (lst_grant) begin
        rd_started_q <= 1'b1;
        if (!rd_started_q && lst_disc) rd_discard_q <= 1'b1;
        if (!lst_last && !rd_fill_q && lst_sb_cut) begin
          rd_fill_q <= 1'b1;
        end else if (!lst_last && !rd_fill_q && !lst_sb_nextv) begin
          rd_ok_q <= 1'b0;
        end
      end

      // slot looked up in the next cycle
      rd_fresh_q <= lst_grant && (lst_last ? lst_many_q : lst_step);
      hd_fresh_q <= lst_pop && lst_many_q;

      // advance
      if (adv_hit) begin
        hd_ready_q <= lst_many_q;
        nx_valid_q <= 1'b0;
        hd_rr_q <= 1'b0;
        hd_bad_q <= nx_valid_q ? nx_bad_now : ld_bad;
        rd_ok_q <= 1'b1;
        rd_fill_q <= 1'b0;
        rd_started_q <= 1'b0;
        rd_discard_q <= 1'b0;
      end

      // packet count and the head's usable flag
      lst_count_q <= count_next;
      lst_many_q  <= many_next;
      lst_more_q  <= more_next;
      hd_usable_q <= usable_next;

      // second packet from the descriptor store
      if (lst_load) begin
        nx_valid_q <= 1'b1;
        nx_bad_q   <= ld_bad;
      end

      // append
      if (lst_append) begin
        if (ap_empty) begin
          hd_ready_q <= 1'b1;
          hd_rr_q <= 1'b0;
          hd_bad_q <= ap_bad;
          hd_fresh_q <= 1'b1;
          rd_ok_q <= 1'b1;
          rd_fill_q <= 1'b0;
          rd_started_q <= 1'b0;
          rd_discard_q <= 1'b0;
        end else if (ap_second) begin
          nx_valid_q <= 1'b1;
          nx_bad_q   <= ap_bad;
        end
      end

      // re-route mark and in-place result
      if (lst_mark) hd_rr_q <= 1'b1;
      if (lst_update) hd_rr_q <= 1'b0;
    end
  end

  // Descriptors, slots and sideband copies hold no reset, because the valid, ready
  // and lookup flags above guard every read of them.
  always @(posedge clk) begin
    rd_tail_q <= lst_wake ? ev_link_tail : lst_sb_tail;
    rd_stomp_q <= lst_wake ? ev_link_stomp : lst_sb_stomp;
    rd_crcbad_q <= lst_wake ? ev_link_crcbad : lst_sb_crcbad;
    rd_cut_q <= lst_wake ? ev_link_cut : lst_sb_cut;
    rd_nextv_q <= lst_wake ? 1'b0 : lst_sb_nextv;
    rd_next_q <= lst_sb_next;

    if (lst_grant && !lst_last) begin
      rd_sent_q <= rd_sent_q + 1'b1;
      if (lst_step) rd_slot_q <= lst_sb_next;
    end
    if (lst_wake) rd_slot_q <= ev_link_new;

    if (lst_load) begin
      load_next(rf_rdata);
      nx_link_q <= ld_link;
    end

    if (adv_hit && lst_many_q) begin
      if (nx_valid_q) move_next;
      else load_desc(rf_rdata);
      hd_slot_q <= nx_slot_q;
      rd_slot_q <= nx_slot_q;
      rd_sent_q <= {LEN_BITS{1'b0}};
      if (lst_more_q) nx_slot_q <= nx_valid_q ? nx_link_q : ld_link;
    end

    if (lst_append) begin
      lst_tail_q <= trk_ap_slot;
      if (ap_empty) begin
        hd_slot_q <= trk_ap_slot;
        load_desc(trk_ap_desc);
        rd_slot_q <= trk_ap_slot;
        rd_sent_q <= {LEN_BITS{1'b0}};
      end else if (ap_second) begin
        nx_slot_q <= trk_ap_slot;
        load_next(trk_ap_desc);
      end else if (ap_third) begin
        nx_link_q <= trk_ap_slot;
      end
    end

    if (lst_update) load_desc(trk_up_desc);
  end

  // Only a class 0 list compares its head's segment tag with the fence, so only those
  // lists keep the tags of their head and second packet.
  generate
    if (ORDERED != 0) begin : g_tag
      reg [SEG_BITS-1:0] head_tag_q;
      reg [SEG_BITS-1:0] next_tag_q;

      always @(posedge clk) begin
        if (lst_load) next_tag_q <= rf_rdata[DESC_TAG_LSB+:SEG_BITS];
        if (adv_hit && lst_many_q) begin
          head_tag_q <= nx_valid_q ? next_tag_q : rf_rdata[DESC_TAG_LSB+:SEG_BITS];
        end
        if (lst_append && ap_empty) begin
          head_tag_q <= trk_ap_desc[DESC_TAG_LSB+:SEG_BITS];
        end else if (lst_append && ap_second) begin
          next_tag_q <= trk_ap_desc[DESC_TAG_LSB+:SEG_BITS];
        end
        if (lst_update) head_tag_q <= trk_up_desc[DESC_TAG_LSB+:SEG_BITS];
      end

      assign hd_tag_q = head_tag_q;
    end else begin : g_untagged
      assign hd_tag_q = {SEG_BITS{1'b0}};
    end
  endgenerate

  task automatic load_desc;
    input [DESC_BITS-1:0] desc;
    begin
      hd_port_q <= desc[DESC_PORT_LSB+:PORT_BITS];
      hd_level_q <= desc[DESC_LEVEL_LSB+:DESC_LEVEL_BITS];
      hd_rw_q <= desc[DESC_RW_LSB+:HDR_RW_BITS];
      hd_drop_q <= desc[DESC_DROP_BIT];
      hd_reason_q <= desc[DESC_REASON_LSB+:EVT_BITS];
      hd_pool_q <= desc[DESC_POOL_BIT];
      hd_class_q <= desc[DESC_HDR_LSB+HDR_CLASS_LSB+:HDR_CLASS_BITS];
      hd_len_q <= desc[DESC_HDR_LSB+HDR_LEN_LSB+:LEN_BITS];
    end
  endtask

  task automatic load_next;
    input [DESC_BITS-1:0] desc;
    begin
      nx_port_q <= desc[DESC_PORT_LSB+:PORT_BITS];
      nx_level_q <= desc[DESC_LEVEL_LSB+:DESC_LEVEL_BITS];
      nx_rw_q <= desc[DESC_RW_LSB+:HDR_RW_BITS];
      nx_drop_q <= desc[DESC_DROP_BIT];
      nx_reason_q <= desc[DESC_REASON_LSB+:EVT_BITS];
      nx_pool_q <= desc[DESC_POOL_BIT];
      nx_class_q <= desc[DESC_HDR_LSB+HDR_CLASS_LSB+:HDR_CLASS_BITS];
      nx_len_q <= desc[DESC_HDR_LSB+HDR_LEN_LSB+:LEN_BITS];
    end
  endtask

  task automatic move_next;
    begin
      hd_port_q <= nx_port_q;
      hd_level_q <= nx_level_q;
      hd_rw_q <= nx_rw_q;
      hd_drop_q <= nx_drop_q;
      hd_reason_q <= nx_reason_q;
      hd_pool_q <= nx_pool_q;
      hd_class_q <= nx_class_q;
      hd_len_q <= nx_len_q;
    end
  endtask

endmodule
