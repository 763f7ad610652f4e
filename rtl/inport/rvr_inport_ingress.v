// Ingress register, per-VC framing and CRC of the input port. Every flit is checked
// against the state of its VC: a header allocates its whole length or drops the
// packet, body flits are linked behind the packet's last slot, and a packet cut short
// is marked at its last stored slot so that the read side finishes it with fillers.
// Stray flits are discarded here and their credit handed back at once.
module rvr_inport_ingress #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    rvr_link_up,
    rvr_in_flit_valid,
    rvr_in_flit_data,
    rvr_in_flit_vc,
    rvr_in_flit_head,
    rvr_in_flit_tail,
    rvr_in_flit_pool,
    rvr_in_flit_stomp,
    ing_link_up,
    ing_link_s1,
    ing_link_rise,
    ing_valid_s1,
    crd_rsv_free,
    crd_sh_free,
    buf_wr_slot,
    ing_wr_valid,
    ing_wr_data,
    ing_wr_tail,
    ing_wr_stomp,
    ing_wr_crcbad,
    ing_wr_cut,
    ing_wr_link,
    ing_wr_link_sb,
    ing_wr_prev,
    ing_wr_vc,
    ing_cut_valid,
    ing_cut_sb,
    ing_cut_slot,
    lst_free_valid,
    lst_free_slot,
    ing_bad_valid,
    ing_bad_slot,
    ing_bad_value,
    ing_hdr_accept,
    ing_hdr_pool,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_vc,
    ing_alloc_len,
    ing_stray_valid,
    ing_stray_pool,
    ing_stray_vc,
    ing_evt_inc
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"

  localparam integer INC_BITS = 4;
  localparam [CRC_BITS-1:0] CRC_INIT = {CRC_BITS{1'b1}};
  localparam [LEN_BITS-1:0] LEN_ONE = 1;
  localparam [LEN_BITS-1:0] LEN_MAX = MAX_PKT[LEN_BITS-1:0];
  localparam [VC_BITS-1:0] VC_LAST = VCS[VC_BITS-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;

  // pins
  input wire rvr_link_up;
  input wire rvr_in_flit_valid;
  input wire [FLIT_BITS-1:0] rvr_in_flit_data;
  input wire [VC_BITS-1:0] rvr_in_flit_vc;
  input wire rvr_in_flit_head;
  input wire rvr_in_flit_tail;
  input wire rvr_in_flit_pool;
  input wire rvr_in_flit_stomp;

  // link state
  output wire ing_link_up;
  output reg ing_link_s1;
  output wire ing_link_rise;
  output reg ing_valid_s1;

  // free space per pool
  input wire [VCS*LEN_BITS-1:0] crd_rsv_free;
  input wire [BUF_CNT_BITS-1:0] crd_sh_free;

  // buffer write
  input wire [BUF_ADDR_BITS-1:0] buf_wr_slot;
  output wire ing_wr_valid;
  output wire [FLIT_BITS-1:0] ing_wr_data;
  output wire ing_wr_tail;
  output wire ing_wr_stomp;
  output wire ing_wr_crcbad;
  output wire ing_wr_cut;
  output wire ing_wr_link;
  output wire ing_wr_link_sb;
  output wire [BUF_ADDR_BITS-1:0] ing_wr_prev;
  output wire [VC_BITS-1:0] ing_wr_vc;

  // packets cut short, marked at their last stored slot
  output reg [VCS-1:0] ing_cut_valid;
  output reg [VCS-1:0] ing_cut_sb;
  output wire [VCS*BUF_ADDR_BITS-1:0] ing_cut_slot;

  // slots freed by the read side
  input wire lst_free_valid;
  input wire [BUF_ADDR_BITS-1:0] lst_free_slot;

  // CRC result per header slot, written at the header and set by a failing tail
  output wire ing_bad_valid;
  output wire [BUF_ADDR_BITS-1:0] ing_bad_slot;
  output wire ing_bad_value;

  // accepted header
  output wire ing_hdr_accept;
  output wire ing_hdr_pool;

  // credit accounting
  output wire ing_alloc_valid;
  output wire ing_alloc_pool;
  output wire [VC_BITS-1:0] ing_alloc_vc;
  output wire [LEN_BITS-1:0] ing_alloc_len;
  output wire ing_stray_valid;
  output wire ing_stray_pool;
  output wire [VC_BITS-1:0] ing_stray_vc;

  // events, count per code this cycle
  output reg [EVT_CODES*INC_BITS-1:0] ing_evt_inc;

  // link as the port sees it
  // We count the link as down until the pin has been low once after reset, because a
  // link still up when reset ends carries a session whose state reset has cleared.
  // Every unit that reads the pin keeps the same flag.
  reg ing_down_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_down_seen_q <= 1'b0;
    else ing_down_seen_q <= ing_down_seen_q || !rvr_link_up;
  end

  assign ing_link_up = rvr_link_up && ing_down_seen_q;

  // ingress register

  reg ing_link_q;
  reg [FLIT_BITS-1:0] ing_data_s1;
  reg [VC_BITS-1:0] ing_vc_s1;
  reg ing_head_s1;
  reg ing_tail_s1;
  reg ing_pool_s1;
  reg ing_stomp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s1 <= 1'b0;
      ing_link_s1  <= 1'b0;
      ing_link_q   <= 1'b0;
    end else begin
      ing_valid_s1 <= rvr_in_flit_valid && ing_link_up;
      ing_link_s1  <= ing_link_up;
      ing_link_q   <= ing_link_s1;
    end
  end

  always @(posedge clk) begin
    if (rvr_in_flit_valid && ing_link_up) begin
      ing_data_s1  <= rvr_in_flit_data;
      ing_vc_s1    <= rvr_in_flit_vc;
      ing_head_s1  <= rvr_in_flit_head;
      ing_tail_s1  <= rvr_in_flit_tail;
      ing_pool_s1  <= rvr_in_flit_pool;
      ing_stomp_s1 <= rvr_in_flit_stomp;
    end
  end

  wire ing_link_fall = ing_link_q && !ing_link_s1;
  assign ing_link_rise = !ing_link_q && ing_link_s1;

  // per-VC packet state

  reg [VCS-1:0] pkt_active_q;
  reg [VCS-1:0] pkt_drop_q;
  reg [LEN_BITS-1:0] pkt_len_q[0:VCS-1];
  reg [LEN_BITS-1:0] pkt_cnt_q[0:VCS-1];
  reg [BUF_ADDR_BITS-1:0] pkt_last_q[0:VCS-1];
  reg [BUF_ADDR_BITS-1:0] pkt_hdr_q[0:VCS-1];
  reg [CRC_BITS-1:0] pkt_crc_q[0:VCS-1];

  // The reader frees a slot as soon as it has read it, even while the writer may
  // still link or mark it, and the slot can then be reused. Writes into the
  // sideband of a freed slot are therefore dropped; the reader is woken by the
  // event copy instead.
  reg [VCS-1:0] pkt_last_freed_q;
  reg [VCS-1:0] pkt_hdr_freed_q;
  reg [VCS-1:0] ing_last_freed;
  reg [VCS-1:0] ing_hdr_freed;
  integer f;

  always @(*) begin
    for (f = 0; f < VCS; f = f + 1) begin
      ing_last_freed[f] = pkt_last_freed_q[f] || (lst_free_valid && lst_free_slot == pkt_last_q[f]);
      ing_hdr_freed[f] = pkt_hdr_freed_q[f] || (lst_free_valid && lst_free_slot == pkt_hdr_q[f]);
    end
  end

  // flit classification

  wire ing_vc_ok = (ing_vc_s1 <= VC_LAST);
  wire [VC_BITS-1:0] ing_vc = ing_vc_ok ? ing_vc_s1 : {VC_BITS{1'b0}};
  wire [LEN_BITS-1:0] ing_len = ing_data_s1[HDR_LEN_LSB+:LEN_BITS];
  wire ing_len_ok = (ing_len != {LEN_BITS{1'b0}}) && (ing_len <= LEN_MAX);
  wire ing_act = pkt_active_q[ing_vc];
  wire ing_drp = pkt_drop_q[ing_vc];
  wire [LEN_BITS-1:0] ing_cnt_next = pkt_cnt_q[ing_vc] + 1'b1;
  wire ing_at_len = (ing_cnt_next == pkt_len_q[ing_vc]);
  wire [LEN_BITS-1:0] ing_rsv_free = crd_rsv_free[ing_vc*LEN_BITS+:LEN_BITS];
  wire [BUF_CNT_BITS-1:0] ing_len_wide = {{(BUF_CNT_BITS - LEN_BITS) {1'b0}}, ing_len};
  wire ing_fits = ing_pool_s1 ? (ing_len_wide <= crd_sh_free) : (ing_len <= ing_rsv_free);

  wire ing_is_hdr = ing_valid_s1 && ing_vc_ok && ing_head_s1;
  wire ing_is_body = ing_valid_s1 && ing_vc_ok && !ing_head_s1;
  wire ing_bad_vc = ing_valid_s1 && !ing_vc_ok;

  // header outcomes
  wire ing_cut_prev = ing_is_hdr && ing_act;
  wire ing_end_drop = ing_is_hdr && ing_drp;
  wire ing_hdr_stray = ing_is_hdr && !ing_len_ok;
  wire ing_accept = ing_is_hdr && ing_len_ok && ing_fits;
  wire ing_over = ing_is_hdr && ing_len_ok && !ing_fits;
  wire ing_single = ing_accept && (ing_len == LEN_ONE);

  // body outcomes
  wire ing_body_drop = ing_is_body && ing_drp;
  wire ing_body_stray = ing_is_body && !ing_drp && !ing_act;
  wire ing_body_store = ing_is_body && ing_act;

  // end of a stored packet
  wire ing_store = ing_accept || ing_body_store;
  wire ing_len_end = ing_single || (ing_body_store && ing_at_len);
  wire ing_complete = ing_len_end && ing_tail_s1;
  wire ing_notail = ing_len_end && !ing_tail_s1;
  wire ing_early_tail = ing_store && !ing_len_end && ing_tail_s1;
  wire ing_stomp_arrived = ing_complete && ing_stomp_s1;

  // CRC, routing word taken as zero in the header
  wire [FLIT_BITS-1:0] ing_crc_data;
  wire [CRC_BITS-1:0] ing_crc_state = ing_head_s1 ? CRC_INIT : pkt_crc_q[ing_vc];
  wire [CRC_BITS-1:0] ing_crc_next_64;
  wire [CRC_BITS-1:0] ing_crc_next_60;

  assign ing_crc_data = ing_head_s1 ?
      {ing_data_s1[FLIT_BITS-1:HDR_RW_LSB+HDR_RW_BITS], {HDR_RW_BITS{1'b0}}, ing_data_s1[HDR_RW_LSB-1:0]} :
      ing_data_s1;

  rvr_inport_crc u_crc (
      .crc_state  (ing_crc_state),
      .crc_data   (ing_crc_data),
      .crc_next_64(ing_crc_next_64),
      .crc_next_60(ing_crc_next_60)
  );

  wire ing_crc_ok = (~ing_crc_next_60 == ing_data_s1[TAIL_CRC_LSB+:CRC_BITS]);
  wire ing_crc_fail = ing_complete && !ing_stomp_s1 && !ing_crc_ok;

  // buffer write
  assign ing_wr_valid = ing_store;
  assign ing_wr_data = ing_data_s1;
  assign ing_wr_tail = ing_complete || ing_notail;
  assign ing_wr_stomp = ing_stomp_arrived || ing_notail;
  assign ing_wr_crcbad = ing_crc_fail;
  assign ing_wr_cut = ing_early_tail;
  assign ing_wr_link = ing_body_store;
  assign ing_wr_link_sb = ing_body_store && !ing_last_freed[ing_vc];
  assign ing_wr_prev = pkt_last_q[ing_vc];
  assign ing_wr_vc = ing_vc;

  // a header clears its CRC flag, a failing tail sets it
  assign ing_bad_valid = ing_accept || (ing_body_store && ing_crc_fail && !ing_hdr_freed[ing_vc]);
  assign ing_bad_slot = ing_accept ? buf_wr_slot : pkt_hdr_q[ing_vc];
  assign ing_bad_value = ing_crc_fail;

  assign ing_hdr_accept = ing_accept;
  assign ing_hdr_pool = ing_pool_s1;

  assign ing_alloc_valid = ing_accept;
  assign ing_alloc_pool = ing_pool_s1;
  assign ing_alloc_vc = ing_vc;
  assign ing_alloc_len = ing_len;

  assign ing_stray_valid = ing_hdr_stray || ing_body_stray;
  assign ing_stray_pool = ing_pool_s1;
  assign ing_stray_vc = ing_vc;

  // cut marks: link down cuts every partial packet, an early header its own VC's
  integer v;
  integer v_1;
  integer v_2;

  always @(*) begin
    for (v = 0; v < VCS; v = v + 1) begin
      ing_cut_valid[v] = pkt_active_q[v] && (ing_link_fall || (ing_cut_prev && ing_vc == v[VC_BITS-1:0]));
      ing_cut_sb[v] = ing_cut_valid[v] && !ing_last_freed[v];
    end
  end

  genvar g;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_cut_slot
      assign ing_cut_slot[g*BUF_ADDR_BITS+:BUF_ADDR_BITS] = pkt_last_q[g];
    end
  endgenerate

  // event counts
  reg [INC_BITS-1:0] ing_fill_count;
  reg [INC_BITS-1:0] ing_framing_count;

  always @(*) begin
    ing_fill_count = {INC_BITS{1'b0}};
    for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
      ing_fill_count = ing_fill_count + {{(INC_BITS - 1) {1'b0}}, ing_cut_valid[v_1]};
    end
    ing_fill_count = ing_fill_count + {{(INC_BITS - 1) {1'b0}}, ing_notail || ing_early_tail};

    ing_framing_count = {{(INC_BITS - 1) {1'b0}}, ing_cut_prev || ing_end_drop} +
        {{(INC_BITS - 1) {1'b0}}, ing_hdr_stray || ing_body_stray || ing_bad_vc} +
        {{(INC_BITS - 1) {1'b0}}, ing_notail || ing_early_tail};

    ing_evt_inc = {(EVT_CODES * INC_BITS) {1'b0}};
    ing_evt_inc[EVT_FRAMING*INC_BITS+:INC_BITS] = ing_framing_count;
    ing_evt_inc[EVT_STOMP_FILL*INC_BITS+:INC_BITS] = ing_fill_count;
    ing_evt_inc[EVT_DROP_OVERFLOW*INC_BITS+:INC_BITS] = {{(INC_BITS - 1) {1'b0}}, ing_over};
    ing_evt_inc[EVT_STOMP_ARRIVED*INC_BITS+:INC_BITS] = {
      {(INC_BITS - 1) {1'b0}}, ing_stomp_arrived
    };
  end

  // freed flags of each VC's header and last slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_last_freed_q <= {VCS{1'b0}};
      pkt_hdr_freed_q  <= {VCS{1'b0}};
    end else begin
      for (v_2 = 0; v_2 < VCS; v_2 = v_2 + 1) begin
        if (ing_store && ing_vc == v_2[VC_BITS-1:0]) pkt_last_freed_q[v_2] <= 1'b0;
        else pkt_last_freed_q[v_2] <= ing_last_freed[v_2];
        if (ing_accept && ing_vc == v_2[VC_BITS-1:0]) pkt_hdr_freed_q[v_2] <= 1'b0;
        else pkt_hdr_freed_q[v_2] <= ing_hdr_freed[v_2];
      end
    end
  end

  // VC state update

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_active_q <= {VCS{1'b0}};
      pkt_drop_q   <= {VCS{1'b0}};
    end else if (ing_link_fall) begin
      pkt_active_q <= {VCS{1'b0}};
      pkt_drop_q   <= {VCS{1'b0}};
    end else if (ing_is_hdr) begin
      pkt_active_q[ing_vc] <= ing_accept && !ing_len_end && !ing_early_tail;
      pkt_drop_q[ing_vc]   <= ing_over && (ing_len != LEN_ONE) && !ing_tail_s1;
    end else if (ing_body_drop) begin
      pkt_drop_q[ing_vc] <= !ing_tail_s1 && !ing_at_len;
    end else if (ing_body_store) begin
      pkt_active_q[ing_vc] <= !ing_len_end && !ing_early_tail;
    end
  end

  // Packet fields carry no reset, because each is written by the header that sets
  // the VC's active or drop bit before anything reads it.
  always @(posedge clk) begin
    if (ing_is_hdr) begin
      pkt_len_q[ing_vc] <= ing_len;
      pkt_cnt_q[ing_vc] <= LEN_ONE;
    end else if (ing_body_drop || ing_body_store) begin
      pkt_cnt_q[ing_vc] <= ing_cnt_next;
    end

    if (ing_accept) begin
      pkt_hdr_q[ing_vc] <= buf_wr_slot;
    end

    if (ing_store) begin
      pkt_last_q[ing_vc] <= buf_wr_slot;
      pkt_crc_q[ing_vc]  <= ing_crc_next_64;
    end
  end

endmodule
