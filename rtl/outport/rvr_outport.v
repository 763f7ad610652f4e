// Rovuma-RTR output port.
// Flits from the TILE_DIM column channels of this port wait in one column pool per
// tile row, queued by (class, level). A header at a queue head is granted an output
// VC with downstream credits for the whole packet, the column arbiter then moves
// one flit per cycle from the granted packets to the link, and every popped flit
// returns its column credit to the tile row it came from.
module rvr_outport #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    til_col_valid_s8,
    til_col_data_s8,
    til_col_head_s8,
    til_col_tail_s8,
    til_col_stomp_s8,
    til_col_ql_s8,
    til_col_pool_s8,
    til_col_inport_s8,
    til_col_invc_s8,
    out_ccrd_valid_q,
    out_ccrd_ql_q,
    out_ccrd_pool_q,
    rvr_out_flit_valid,
    rvr_out_flit_data,
    rvr_out_flit_vc,
    rvr_out_flit_head,
    rvr_out_flit_tail,
    rvr_out_flit_pool,
    rvr_out_flit_stomp,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    rvr_link_up,
    cfg_vc_map,
    cfg_ds_shared,
    cfg_ds_rsv,
    out_crd_excess_q,
    rcf_hold,
    rcf_entry,
    rcf_fence_set,
    rcf_fence_vc,
    out_ql_active,
    out_rsv_seen_q,
    out_fence_q,
    out_fence_vc_q,
    out_idle_q,
    out_dep_valid_q,
    out_dep_inport_q,
    out_dep_invc_q,
    out_dep_class0_q,
    out_hdr_pick_q,
    out_hdr_epoch_q,
    out_evt_valid_q,
    out_evt_code_q,
    out_vc_empty_q,
    cfg_own_role,
    cfg_hint_send,
    cfg_occ_thresh,
    rte_slot_hint_q,
    out_occ_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer ROW_BITS = (TILE_DIM > 1) ? TILE_BITS : 1;
  localparam integer QL_BITS = 4;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer REQS = TILE_DIM * QUEUES;

  // column pool sideband
  localparam integer SIDE_HEAD = 0;
  localparam integer SIDE_TAIL = 1;
  localparam integer SIDE_STOMP = 2;
  localparam integer SIDE_POOL = 3;
  localparam integer SIDE_LEN_LSB = 4;
  localparam integer SIDE_INPORT_LSB = SIDE_LEN_LSB + LEN_BITS;
  localparam integer SIDE_INVC_LSB = SIDE_INPORT_LSB + PORT_BITS;
  localparam integer SIDE_BITS = SIDE_INVC_LSB + VC_BITS;

  input wire clk;
  input wire rst_n;

  // column channels, index = tile row
  input wire [TILE_DIM-1:0] til_col_valid_s8;
  input wire [TILE_DIM*FLIT_BITS-1:0] til_col_data_s8;
  input wire [TILE_DIM-1:0] til_col_head_s8;
  input wire [TILE_DIM-1:0] til_col_tail_s8;
  input wire [TILE_DIM-1:0] til_col_stomp_s8;
  input wire [TILE_DIM*QL_BITS-1:0] til_col_ql_s8;
  input wire [TILE_DIM-1:0] til_col_pool_s8;
  input wire [TILE_DIM*PORT_BITS-1:0] til_col_inport_s8;
  input wire [TILE_DIM*VC_BITS-1:0] til_col_invc_s8;
  output wire [TILE_DIM-1:0] out_ccrd_valid_q;
  output wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q;
  output wire [TILE_DIM-1:0] out_ccrd_pool_q;

  // link
  output wire rvr_out_flit_valid;
  output wire [FLIT_BITS-1:0] rvr_out_flit_data;
  output wire [VC_BITS-1:0] rvr_out_flit_vc;
  output wire rvr_out_flit_head;
  output wire rvr_out_flit_tail;
  output wire rvr_out_flit_pool;
  output wire rvr_out_flit_stomp;
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;
  input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [VCS-1:0] rvr_out_vc_empty;
  input wire rvr_link_up;

  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;
  input wire [CRD_COUNT_BITS-1:0] cfg_ds_shared;
  input wire [VCS-1:0] cfg_ds_rsv;

  // reconfiguration: remap hold, fence start and their status
  input wire rcf_hold;
  input wire [QL_BITS-1:0] rcf_entry;
  input wire rcf_fence_set;
  input wire [VC_BITS-1:0] rcf_fence_vc;
  output wire [QUEUES-1:0] out_ql_active;
  output wire [VCS-1:0] out_rsv_seen_q;
  output wire [LEVELS-1:0] out_fence_q;
  output wire [LEVELS*VC_BITS-1:0] out_fence_vc_q;
  output wire out_idle_q;

  // credit limits of the next router's input, and excess reports
  output wire out_crd_excess_q;

  // notices, events and status
  output wire out_dep_valid_q;
  output wire [PORT_BITS-1:0] out_dep_inport_q;
  output wire [VC_BITS-1:0] out_dep_invc_q;
  output wire out_dep_class0_q;
  output wire out_hdr_pick_q;
  output wire out_hdr_epoch_q;
  output wire out_evt_valid_q;
  output wire [EVT_BITS-1:0] out_evt_code_q;
  output wire [VCS-1:0] out_vc_empty_q;

  // adaptive selection: occupancy out, hints into headers
  input wire [ROLE_BITS-1:0] cfg_own_role;
  input wire cfg_hint_send;
  input wire [3*OCC_LIMIT_BITS-1:0] cfg_occ_thresh;
  input wire [HINT_VEC_BITS-1:0] rte_slot_hint_q;
  output wire [OCC_VEC_BITS-1:0] out_occ_q;

  // queue heads of every pool, index row*QUEUES + ql
  wire [REQS-1:0] out_head_valid;
  wire [REQS-1:0] out_head_first;
  wire [REQS-1:0] out_head_last;
  wire [REQS*LEN_BITS-1:0] out_head_len;

  // entry behind each head, a header when the head is a tail
  wire [REQS-1:0] out_second_valid;
  wire [REQS-1:0] out_second_first;
  wire [REQS-1:0] out_second_last;
  wire [REQS*LEN_BITS-1:0] out_second_len;

  // pops and popped flits
  wire [TILE_DIM-1:0] out_pop_valid;
  wire [TILE_DIM*QL_BITS-1:0] out_pop_ql;
  wire [TILE_DIM-1:0] out_pool_valid;
  wire [TILE_DIM*FLIT_BITS-1:0] out_pool_data;
  wire [TILE_DIM-1:0] out_pool_head;
  wire [TILE_DIM-1:0] out_pool_tail;
  wire [TILE_DIM-1:0] out_pool_stomp;
  wire [TILE_DIM-1:0] out_pool_cpool;
  wire [TILE_DIM*PORT_BITS-1:0] out_pool_inport;
  wire [TILE_DIM*VC_BITS-1:0] out_pool_invc;

  // column pools
  genvar r;
  genvar q;
  generate
    for (r = 0; r < TILE_DIM; r = r + 1) begin : g_pool
      wire [SIDE_BITS-1:0] wr_side;
      wire [QUEUES*SIDE_BITS-1:0] head_side;
      wire [QUEUES*SIDE_BITS-1:0] second_side;
      wire [SIDE_BITS-1:0] pop_side;

      assign wr_side[SIDE_HEAD] = til_col_head_s8[r];
      assign wr_side[SIDE_TAIL] = til_col_tail_s8[r];
      assign wr_side[SIDE_STOMP] = til_col_stomp_s8[r];
      assign wr_side[SIDE_POOL] = til_col_pool_s8[r];
      assign wr_side[SIDE_LEN_LSB+:LEN_BITS] = til_col_data_s8[r*FLIT_BITS+HDR_LEN_LSB+:LEN_BITS];
      assign wr_side[SIDE_INPORT_LSB+:PORT_BITS] = til_col_inport_s8[r*PORT_BITS+:PORT_BITS];
      assign wr_side[SIDE_INVC_LSB+:VC_BITS] = til_col_invc_s8[r*VC_BITS+:VC_BITS];

      rvr_pool #(
          .DEPTH(POOL_FLITS),
          .QUEUES(QUEUES),
          .DATA_BITS(FLIT_BITS),
          .SIDE_BITS(SIDE_BITS),
          .BYPASS(0)
      ) u_pool (
          .clk(clk),
          .rst_n(rst_n),
          .wr_valid(til_col_valid_s8[r]),
          .wr_queue(til_col_ql_s8[r*QL_BITS+:QL_BITS]),
          .wr_data(til_col_data_s8[r*FLIT_BITS+:FLIT_BITS]),
          .wr_side(wr_side),
          .head_valid(out_head_valid[r*QUEUES+:QUEUES]),
          .head_side(head_side),
          .second_valid(out_second_valid[r*QUEUES+:QUEUES]),
          .second_side(second_side),
          .stored_head_valid(),
          .stored_head_side(),
          .stored_second_valid(),
          .stored_second_side(),
          .pop_valid(out_pop_valid[r]),
          .pop_queue(out_pop_ql[r*QL_BITS+:QL_BITS]),
          .out_valid(out_pool_valid[r]),
          .out_data(out_pool_data[r*FLIT_BITS+:FLIT_BITS]),
          .out_side(pop_side)
      );

      for (q = 0; q < QUEUES; q = q + 1) begin : g_head
        assign out_head_first[r*QUEUES+q] = head_side[q*SIDE_BITS+SIDE_HEAD];
        assign out_head_last[r*QUEUES+q] = head_side[q*SIDE_BITS+SIDE_TAIL];
        assign out_head_len[(r*QUEUES+q)*LEN_BITS+:LEN_BITS] =
            head_side[q*SIDE_BITS+SIDE_LEN_LSB+:LEN_BITS];
        assign out_second_first[r*QUEUES+q] = second_side[q*SIDE_BITS+SIDE_HEAD];
        assign out_second_last[r*QUEUES+q] = second_side[q*SIDE_BITS+SIDE_TAIL];
        assign out_second_len[(r*QUEUES+q)*LEN_BITS+:LEN_BITS] =
            second_side[q*SIDE_BITS+SIDE_LEN_LSB+:LEN_BITS];
      end

      assign out_pool_head[r] = pop_side[SIDE_HEAD];
      assign out_pool_tail[r] = pop_side[SIDE_TAIL];
      assign out_pool_stomp[r] = pop_side[SIDE_STOMP];
      assign out_pool_cpool[r] = pop_side[SIDE_POOL];
      assign out_pool_inport[r*PORT_BITS+:PORT_BITS] = pop_side[SIDE_INPORT_LSB+:PORT_BITS];
      assign out_pool_invc[r*VC_BITS+:VC_BITS] = pop_side[SIDE_INVC_LSB+:VC_BITS];
    end
  endgenerate

  // downstream credits
  wire out_link_up_q;
  wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd;
  wire [CRD_COUNT_BITS-1:0] out_shr_crd;
  wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  wire [VCS*MAX_PKT-1:0] out_rsv_fit_one;
  wire [MAX_PKT-1:0] out_shr_fit;
  wire [VCS-1:0] out_take_rsv_vc;
  wire out_take_shr;
  wire [LEN_BITS-1:0] out_take_len;
  wire [MAX_PKT:0] out_win_shr_shift_q;

  rvr_outport_credit u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_link_up(rvr_link_up),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .rvr_out_crd_count(rvr_out_crd_count),
      .rvr_out_vc_empty(rvr_out_vc_empty),
      .out_take_rsv_vc(out_take_rsv_vc),
      .out_take_shr(out_take_shr),
      .out_take_len(out_take_len),
      .out_win_shr_shift_q(out_win_shr_shift_q),
      .cfg_ds_shared(cfg_ds_shared),
      .cfg_ds_rsv(cfg_ds_rsv),
      .out_crd_excess_q(out_crd_excess_q),
      .out_link_up_q(out_link_up_q),
      .out_rsv_crd(out_rsv_crd),
      .out_shr_crd(out_shr_crd),
      .out_rsv_fit(out_rsv_fit),
      .out_rsv_fit_one(out_rsv_fit_one),
      .out_shr_fit(out_shr_fit),
      .out_vc_empty_q(out_vc_empty_q)
  );

  // remap fence
  wire [QUEUES-1:0] out_ql_busy_q;
  wire [LEVELS-1:0] out_fence_mark;
  wire [LEVELS*VC_BITS-1:0] out_fence_mark_vc;
  reg [QUEUES-1:0] rcf_hold_ql;
  integer h;

  always @(*) begin
    for (h = 0; h < QUEUES; h = h + 1) rcf_hold_ql[h] = rcf_hold && (rcf_entry == h[QL_BITS-1:0]);
  end

  rvr_outport_fence u_fence (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .out_link_up_q(out_link_up_q),
      .out_rsv_crd_q(out_rsv_crd),
      .out_shr_crd_q(out_shr_crd),
      .out_vc_empty_q(out_vc_empty_q),
      .cfg_ds_shared(cfg_ds_shared),
      .cfg_ds_rsv(cfg_ds_rsv),
      .rcf_fence_set(rcf_fence_set),
      .rcf_fence_level(rcf_entry[1:0]),
      .rcf_fence_vc(rcf_fence_vc),
      .out_pool_empty(!(|out_head_valid)),
      .out_ql_busy_q(out_ql_busy_q),
      .out_fence_q(out_fence_q),
      .out_fence_vc_q(out_fence_vc_q),
      .out_idle_q(out_idle_q),
      .out_fence_mark(out_fence_mark),
      .out_fence_mark_vc(out_fence_mark_vc),
      .out_rsv_seen_q(out_rsv_seen_q)
  );

  // VC allocation, VC ownership with the pending grant merged in
  wire [VCS-1:0] out_pick_gnt;
  wire [VCS*ROW_BITS-1:0] out_vc_row;
  wire [VCS*QL_BITS-1:0] out_vc_ql;
  wire [VCS-1:0] out_vc_pool;
  wire [VCS-1:0] out_vc_drop;
  wire [VCS-1:0] out_vc_fence;
  wire [VCS*VC_BITS-1:0] out_vc_fence_vc;
  wire [VCS-1:0] out_vc_ready;
  wire [QUEUES*VC_BITS-1:0] out_vc_map_q;
  wire [QUEUES-1:0] out_qr_free;
  wire [QUEUES-1:0] out_qr_ending;
  wire [QUEUES-1:0] out_qr_tail_pick;
  wire [QUEUES*MAX_PKT-1:0] out_qr_rsv_fit;
  wire [QUEUES-1:0] out_ql_free;
  wire [QUEUES-1:0] out_ql_cover_max;
  wire [QUEUES*MAX_PKT-1:0] out_ql_rsv_fit;
  wire [REQS-1:0] out_owns_ending;
  wire out_tail_picked;
  wire [ROW_BITS-1:0] out_pick_row;
  wire [QL_BITS-1:0] out_pick_ql;
  wire [REQS-1:0] out_win_sel_q;
  wire [QUEUES-1:0] out_win_ql_q;
  wire [QUEUES-1:0] out_win_rsv_ql_q;
  wire out_win_link_q;
  wire [LEVELS-1:0] out_win_mark_q;
  wire [LEVELS*VC_BITS-1:0] out_win_mark_vc_q;
  wire [QUEUES*VCS-1:0] out_map_hot_q;
  wire [QUEUES*VCS-1:0] out_map_in_q;
  wire [REQS-1:0] out_hq_valid_q;
  wire [REQS-1:0] out_hq_last_q;

  rvr_outport_vcalloc #(
      .TILE_DIM(TILE_DIM)
  ) u_vcalloc (
      .clk(clk),
      .rst_n(rst_n),
      .out_head_valid(out_head_valid),
      .out_head_first(out_head_first),
      .out_head_last(out_head_last),
      .out_head_len(out_head_len),
      .out_second_valid(out_second_valid),
      .out_second_first(out_second_first),
      .out_second_last(out_second_last),
      .out_second_len(out_second_len),
      .out_pop_valid(out_pop_valid),
      .out_pop_ql(out_pop_ql),
      .cfg_vc_map(cfg_vc_map),
      .rcf_hold(rcf_hold_ql),
      .out_fence_mark(out_fence_mark),
      .out_fence_mark_vc(out_fence_mark_vc),
      .out_link_up_q(out_link_up_q),
      .out_shr_fit(out_shr_fit),
      .out_qr_free(out_qr_free),
      .out_qr_ending(out_qr_ending),
      .out_qr_tail_pick(out_qr_tail_pick),
      .out_qr_rsv_fit(out_qr_rsv_fit),
      .out_ql_free(out_ql_free),
      .out_ql_cover_max(out_ql_cover_max),
      .out_ql_rsv_fit(out_ql_rsv_fit),
      .out_owns_ending(out_owns_ending),
      .out_tail_picked(out_tail_picked),
      .out_pick_row(out_pick_row),
      .out_pick_ql(out_pick_ql),
      .out_take_shr(out_take_shr),
      .out_take_len(out_take_len),
      .out_win_shr_shift_q(out_win_shr_shift_q),
      .out_win_sel_q(out_win_sel_q),
      .out_win_ql_q(out_win_ql_q),
      .out_win_rsv_ql_q(out_win_rsv_ql_q),
      .out_win_link_q(out_win_link_q),
      .out_win_mark_q(out_win_mark_q),
      .out_win_mark_vc_q(out_win_mark_vc_q),
      .out_map_hot_q(out_map_hot_q),
      .out_map_in_q(out_map_in_q),
      .out_hq_valid_q(out_hq_valid_q),
      .out_hq_last_q(out_hq_last_q),
      .out_ql_active(out_ql_active),
      .out_ql_busy_q(out_ql_busy_q),
      .out_vc_map_q(out_vc_map_q)
  );

  rvr_outport_vcstate #(
      .TILE_DIM(TILE_DIM)
  ) u_vcstate (
      .clk(clk),
      .rst_n(rst_n),
      .out_win_sel_q(out_win_sel_q),
      .out_win_ql_q(out_win_ql_q),
      .out_win_rsv_ql_q(out_win_rsv_ql_q),
      .out_take_len(out_take_len),
      .out_win_link_q(out_win_link_q),
      .out_win_mark_q(out_win_mark_q),
      .out_win_mark_vc_q(out_win_mark_vc_q),
      .out_map_hot_q(out_map_hot_q),
      .out_map_in_q(out_map_in_q),
      .out_hq_valid_q(out_hq_valid_q),
      .out_hq_last_q(out_hq_last_q),
      .out_link_up_q(out_link_up_q),
      .out_rsv_fit(out_rsv_fit),
      .out_rsv_fit_one(out_rsv_fit_one),
      .out_shr_fit(out_shr_fit),
      .out_pick_gnt(out_pick_gnt),
      .out_take_rsv_vc(out_take_rsv_vc),
      .out_vc_row(out_vc_row),
      .out_vc_ql(out_vc_ql),
      .out_vc_pool(out_vc_pool),
      .out_vc_drop(out_vc_drop),
      .out_vc_fence(out_vc_fence),
      .out_vc_fence_vc(out_vc_fence_vc),
      .out_vc_ready(out_vc_ready),
      .out_qr_free(out_qr_free),
      .out_qr_ending(out_qr_ending),
      .out_qr_tail_pick(out_qr_tail_pick),
      .out_qr_rsv_fit(out_qr_rsv_fit),
      .out_ql_free(out_ql_free),
      .out_ql_cover_max(out_ql_cover_max),
      .out_ql_rsv_fit(out_ql_rsv_fit),
      .out_owns_ending(out_owns_ending),
      .out_tail_picked(out_tail_picked),
      .out_pick_row(out_pick_row),
      .out_pick_ql(out_pick_ql)
  );

  // occupancy levels and hint insertion
  wire out_hint_insert;
  wire [RW_HINT_BITS+RW_HINT_SLOT_BITS-1:0] out_hint_field;
  wire out_hdr_send;

  rvr_outport_occ u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .out_rsv_crd_q(out_rsv_crd),
      .out_shr_crd_q(out_shr_crd),
      .cfg_vc_map(out_vc_map_q),
      .cfg_occ_thresh(cfg_occ_thresh),
      .out_occ_q(out_occ_q)
  );

  rvr_outport_hint u_hint (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_own_role(cfg_own_role),
      .cfg_hint_send(cfg_hint_send),
      .rte_slot_hint_q(rte_slot_hint_q),
      .out_hdr_send(out_hdr_send),
      .out_hint_insert(out_hint_insert),
      .out_hint_field(out_hint_field)
  );

  // column arbitration and transmit
  rvr_outport_xmit #(
      .TILE_DIM (TILE_DIM),
      .PORT_BITS(PORT_BITS)
  ) u_xmit (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_link_up(rvr_link_up),
      .out_link_up_q(out_link_up_q),
      .out_vc_ready(out_vc_ready),
      .out_vc_row(out_vc_row),
      .out_vc_ql(out_vc_ql),
      .out_vc_pool(out_vc_pool),
      .out_vc_drop(out_vc_drop),
      .out_vc_fence(out_vc_fence),
      .out_vc_fence_vc(out_vc_fence_vc),
      .out_pick_gnt(out_pick_gnt),
      .out_pop_valid(out_pop_valid),
      .out_pop_ql(out_pop_ql),
      .out_pool_valid(out_pool_valid),
      .out_pool_data(out_pool_data),
      .out_pool_head(out_pool_head),
      .out_pool_tail(out_pool_tail),
      .out_pool_stomp(out_pool_stomp),
      .out_pool_cpool(out_pool_cpool),
      .out_pool_inport(out_pool_inport),
      .out_pool_invc(out_pool_invc),
      .out_ccrd_valid_q(out_ccrd_valid_q),
      .out_ccrd_ql_q(out_ccrd_ql_q),
      .out_ccrd_pool_q(out_ccrd_pool_q),
      .rvr_out_flit_valid(rvr_out_flit_valid),
      .rvr_out_flit_data(rvr_out_flit_data),
      .rvr_out_flit_vc(rvr_out_flit_vc),
      .rvr_out_flit_head(rvr_out_flit_head),
      .rvr_out_flit_tail(rvr_out_flit_tail),
      .rvr_out_flit_pool(rvr_out_flit_pool),
      .rvr_out_flit_stomp(rvr_out_flit_stomp),
      .out_dep_valid_q(out_dep_valid_q),
      .out_dep_inport_q(out_dep_inport_q),
      .out_dep_invc_q(out_dep_invc_q),
      .out_dep_class0_q(out_dep_class0_q),
      .out_hdr_pick_q(out_hdr_pick_q),
      .out_hdr_epoch_q(out_hdr_epoch_q),
      .out_evt_valid_q(out_evt_valid_q),
      .out_evt_code_q(out_evt_code_q),
      .out_hint_insert(out_hint_insert),
      .out_hint_field(out_hint_field),
      .out_hdr_send(out_hdr_send)
  );

endmodule
