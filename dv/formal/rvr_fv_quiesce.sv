// Quiesce proof harness: rvr_reconf with the VC allocator of one output port on its
// hold and activity signals, and the port VC map register of rvr_ctrl_ports as a model
module rvr_fv_quiesce #(
    parameter integer RADIX = 4,
    parameter integer TILE_DIM = 2,
    parameter integer PORT = 1
) (
    clk,
    rst_n,
    cfg_bus_wr_valid,
    cfg_bus_wr_addr,
    cfg_bus_wr_data,
    cfg_bus_wr_strb,
    cfg_bus_rd_addr,
    cfg_quiesce_q,
    sw_map_write,
    sw_map,
    other_ql_active,
    out_rsv_seen_q,
    out_fence_q,
    out_fence_vc_q,
    out_idle_q,
    inp_row_valid_s6,
    inp_row_head_s6,
    inp_row_epoch_s6,
    out_head_valid,
    out_head_first,
    out_head_last,
    out_head_len,
    out_second_valid,
    out_second_first,
    out_second_last,
    out_second_len,
    out_pop_valid,
    out_pop_ql,
    out_fence_mark,
    out_fence_mark_vc,
    out_link_up_q,
    out_rsv_fit,
    out_rsv_fit_one,
    out_shr_fit,
    out_pick_gnt
);
  `include "rvr_defs.vh"

  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer MAP_BITS = QUEUES * VC_BITS;
  localparam integer REQS = TILE_DIM * QUEUES;
  localparam integer TILE_BITS = (TILE_DIM > 1) ? $clog2(TILE_DIM) : 1;
  localparam integer QL_BITS = 4;
  localparam integer HELD_BITS = 10;
  localparam [HELD_BITS-1:0] QUIESCE_MAX = 10'd256;

  input wire clk;
  input wire rst_n;
  input wire cfg_bus_wr_valid;
  input wire [15:2] cfg_bus_wr_addr;
  input wire [31:0] cfg_bus_wr_data;
  input wire [3:0] cfg_bus_wr_strb;
  input wire [15:2] cfg_bus_rd_addr;
  input wire [8:0] cfg_quiesce_q;
  input wire sw_map_write;
  input wire [RADIX*MAP_BITS-1:0] sw_map;
  input wire [RADIX*QUEUES-1:0] other_ql_active;
  input wire [RADIX*12-1:0] out_rsv_seen_q;
  input wire [RADIX*3-1:0] out_fence_q;
  input wire [RADIX*12-1:0] out_fence_vc_q;
  input wire [RADIX-1:0] out_idle_q;
  input wire [RADIX-1:0] inp_row_valid_s6;
  input wire [RADIX-1:0] inp_row_head_s6;
  input wire [RADIX-1:0] inp_row_epoch_s6;
  input wire [REQS-1:0] out_head_valid;
  input wire [REQS-1:0] out_head_first;
  input wire [REQS-1:0] out_head_last;
  input wire [REQS*LEN_BITS-1:0] out_head_len;
  input wire [REQS-1:0] out_second_valid;
  input wire [REQS-1:0] out_second_first;
  input wire [REQS-1:0] out_second_last;
  input wire [REQS*LEN_BITS-1:0] out_second_len;
  input wire [TILE_DIM-1:0] out_pop_valid;
  input wire [TILE_DIM*QL_BITS-1:0] out_pop_ql;
  input wire [LEVELS-1:0] out_fence_mark;
  input wire [LEVELS*VC_BITS-1:0] out_fence_mark_vc;
  input wire out_link_up_q;
  input wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  input wire [VCS*MAX_PKT-1:0] out_rsv_fit_one;
  input wire [MAX_PKT-1:0] out_shr_fit;
  input wire [VCS-1:0] out_pick_gnt;

  wire [RADIX-1:0] rcf_hold_q;
  wire [3:0] rcf_entry_q;
  wire rcf_busy_q;
  wire rcf_map_wr_valid_q;
  wire [$clog2(RADIX)-1:0] rcf_map_wr_port_q;
  wire [VC_BITS-1:0] rcf_map_wr_vc_q;
  wire [QUEUES-1:0] out_ql_active;
  reg [RADIX*MAP_BITS-1:0] cfg_vc_map_q;

  // activity of the connected port from its allocator, the others free
  wire [RADIX*QUEUES-1:0] ql_active;

  genvar gp;
  for (gp = 0; gp < RADIX; gp = gp + 1) begin : g_busy
    if (gp == PORT) begin : g_connected
      assign ql_active[gp*QUEUES+:QUEUES] = out_ql_active;
    end else begin : g_free
      assign ql_active[gp*QUEUES+:QUEUES] = other_ql_active[gp*QUEUES+:QUEUES];
    end
  end

  rvr_reconf #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .rcf_wr_hit(),
      .rcf_wr_resp(),
      .rcf_rd_hit(),
      .rcf_rd_data(),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .out_ql_active(ql_active),
      .out_rsv_seen_q(out_rsv_seen_q),
      .out_fence_q(out_fence_q),
      .out_fence_vc_q(out_fence_vc_q),
      .out_idle_q(out_idle_q),
      .inp_row_valid_s6(inp_row_valid_s6),
      .inp_row_head_s6(inp_row_head_s6),
      .inp_row_epoch_s6(inp_row_epoch_s6),
      .rcf_busy_q(rcf_busy_q),
      .rcf_hold_q(rcf_hold_q),
      .rcf_entry_q(rcf_entry_q),
      .rcf_fence_set_q(),
      .rcf_fence_vc_q(),
      .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
      .rcf_map_wr_port_q(rcf_map_wr_port_q),
      .rcf_map_wr_vc_q(rcf_map_wr_vc_q),
      .rcf_irq_abort_q(),
      .rcf_irq_done_q()
  );

  // Port VC map as rvr_ctrl_ports keeps it: the controller's entry write lands on the
  // edge after rcf_map_wr_valid_q, and software writes are refused while a walk runs.
  always @(posedge clk or negedge rst_n) begin : b_map
    integer p;
    integer e;

    if (!rst_n) begin
      cfg_vc_map_q <= sw_map;
    end else if (rcf_map_wr_valid_q) begin
      for (p = 0; p < RADIX; p = p + 1) begin
        for (e = 0; e < QUEUES; e = e + 1) begin
          if (rcf_map_wr_port_q == p && rcf_entry_q == e)
            cfg_vc_map_q[p*MAP_BITS+e*VC_BITS+:VC_BITS] <= rcf_map_wr_vc_q;
        end
      end
    end else if (sw_map_write && !rcf_busy_q) begin
      cfg_vc_map_q <= sw_map;
    end
  end

  // hold decode of rvr_outport
  reg [QUEUES-1:0] rcf_hold_ql;

  always @(*) begin : b_hold
    integer h;

    for (h = 0; h < QUEUES; h = h + 1)
      rcf_hold_ql[h] = rcf_hold_q[PORT] && (rcf_entry_q == h[QL_BITS-1:0]);
  end

  // allocator and VC state, connected as in rvr_outport
  wire [LEN_BITS-1:0] out_take_len;
  wire [QUEUES-1:0] out_qr_free;
  wire [QUEUES-1:0] out_qr_ending;
  wire [QUEUES-1:0] out_qr_tail_pick;
  wire [QUEUES*MAX_PKT-1:0] out_qr_rsv_fit;
  wire [QUEUES-1:0] out_ql_free;
  wire [QUEUES-1:0] out_ql_cover_max;
  wire [QUEUES*MAX_PKT-1:0] out_ql_rsv_fit;
  wire [REQS-1:0] out_owns_ending;
  wire out_tail_picked;
  wire [TILE_BITS-1:0] out_pick_row;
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
  ) u_alloc (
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
      .cfg_vc_map(cfg_vc_map_q[PORT*MAP_BITS+:MAP_BITS]),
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
      .out_take_shr(),
      .out_take_len(out_take_len),
      .out_win_shr_shift_q(),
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
      .out_ql_busy_q(),
      .out_vc_map_q()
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
      .out_take_rsv_vc(),
      .out_vc_row(),
      .out_vc_ql(),
      .out_vc_pool(),
      .out_vc_drop(),
      .out_vc_fence(),
      .out_vc_fence_vc(),
      .out_vc_ready(),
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

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The column arbiter picks at most one VC that is ready, and maps name real VCs.
  always @(*) begin : b_contract
    integer i;

    if (!started_q) assume (!rst_n);
    assume ((out_pick_gnt & (out_pick_gnt - 1'b1)) == {VCS{1'b0}});
    assume ((out_pick_gnt & ~u_vcstate.out_vc_ready) == {VCS{1'b0}});
    for (i = 0; i < RADIX * QUEUES; i = i + 1) begin
      assume (sw_map[i*VC_BITS+:VC_BITS] < VCS);
    end
  end

  // ghosts: held cycles of the port, the hold of the last two cycles, the map of the
  // last cycle, the entry in force. Last cycle's grant is the allocator's winner register.
  reg [HELD_BITS-1:0] held_q;
  reg [QUEUES-1:0] held_ql_q;
  reg [QUEUES-1:0] held_ql_2q;
  reg [MAP_BITS-1:0] map_last_q;
  reg swap_end_q;
  reg swap_seen_q;
  reg [VC_BITS-1:0] swap_vc_q;
  reg [3:0] swap_entry_q;

  wire [QUEUES-1:0] active_ql;

  genvar gq;
  for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_active
    wire [TILE_DIM-1:0] rows;

    genvar gr;
    for (gr = 0; gr < TILE_DIM; gr = gr + 1) begin : g_row
      assign rows[gr] = u_alloc.queue_active_q[gr*QUEUES+gq];
    end
    assign active_ql[gq] = |rows;
  end

  wire hold_port = rcf_hold_q[PORT];
  wire swap_here = rcf_map_wr_valid_q && (rcf_map_wr_port_q == PORT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {HELD_BITS{1'b0}};
      held_ql_q <= {QUEUES{1'b1}};
      held_ql_2q <= {QUEUES{1'b1}};
      map_last_q <= {MAP_BITS{1'b0}};
      swap_end_q <= 1'b0;
      swap_seen_q <= 1'b0;
      swap_vc_q <= {VC_BITS{1'b0}};
      swap_entry_q <= 4'd0;
    end else begin
      held_q <= hold_port ? held_q + 1'b1 : {HELD_BITS{1'b0}};
      held_ql_q <= rcf_hold_ql;
      held_ql_2q <= held_ql_q;
      map_last_q <= cfg_vc_map_q[PORT*MAP_BITS+:MAP_BITS];
      swap_end_q <= swap_here;
      swap_seen_q <= swap_end_q;
      if (swap_here) begin
        swap_vc_q <= rcf_map_wr_vc_q;
        swap_entry_q <= rcf_entry_q;
      end
    end
  end

  wire [VC_BITS-1:0] entry_vc = cfg_vc_map_q[PORT*MAP_BITS+swap_entry_q*VC_BITS+:VC_BITS];
  wire [VCS-1:0] swap_hot = {{(VCS - 1) {1'b0}}, 1'b1} << swap_vc_q;
  wire [VCS-1:0] entry_in_hot = u_alloc.map_in_q[swap_entry_q*VCS+:VCS];

  // the allocator's input copies of the map and the hold, one edge behind
  reg [QUEUES*VCS-1:0] map_last_hot;

  always @(*) begin : b_map_last
    integer e;
    integer v;

    for (e = 0; e < QUEUES; e = e + 1) begin
      for (v = 0; v < VCS; v = v + 1) begin
        map_last_hot[e*VCS+v] = (map_last_q[e*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // the quiesce bound, with one output held at a time
      assert (held_q <= QUIESCE_MAX);
      assert ((rcf_hold_q & (rcf_hold_q - 1'b1)) == {RADIX{1'b0}});

      // No header of a held queue is granted. The output registers the hold, so the
      // grant in the winner register must not be of a queue held two cycles ago.
      assert ((u_alloc.win_ql_q & held_ql_2q) == {QUEUES{1'b0}});

      // at the map write no packet of the entry is in progress on the old VC
      assert (!swap_here || !active_ql[rcf_entry_q]);

      // The hold lasts until the new entry is in force, in the map register and in the
      // allocator's input copies.
      assert (!swap_here || hold_port);
      assert (!swap_end_q || entry_vc == swap_vc_q);
      assert (!swap_end_q || u_alloc.hold_in_q[swap_entry_q]);
      assert (!swap_seen_q || entry_in_hot == swap_hot);
    end
  end

  // Held time counted at the output: the cycles in which the allocator's input copy of
  // the hold is up, and before them the controller's first held cycle, in which the
  // output can still grant. That copy resets to ones, so the first cycle after reset is
  // left out. The bound is the largest clamped value in force while the controller
  // held the port.
  localparam [8:0] BOUND_MIN = 9'd4;
  localparam [8:0] BOUND_MAX = 9'd256;
  wire [8:0] bound_now = (cfg_quiesce_q > BOUND_MAX) ? BOUND_MAX :
      (cfg_quiesce_q < BOUND_MIN) ? BOUND_MIN : cfg_quiesce_q;
  reg after_reset_q;
  reg [HELD_BITS-1:0] out_held_q;
  reg [8:0] out_bound_q;
  wire out_holding = after_reset_q && (|u_alloc.hold_in_q);
  wire [8:0] bound_held = (bound_now > out_bound_q) ? bound_now : out_bound_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_reset_q <= 1'b0;
      out_held_q <= {HELD_BITS{1'b0}};
      out_bound_q <= 9'd0;
    end else begin
      after_reset_q <= 1'b1;
      out_held_q <= out_holding ? out_held_q + 1'b1 : {HELD_BITS{1'b0}};
      if (hold_port) out_bound_q <= bound_held;
      else if (!out_holding) out_bound_q <= 9'd0;
    end
  end

  always @(*) begin
    if (rst_n && out_holding) assert (out_held_q + 10'd2 <= {1'b0, out_bound_q});
  end

  // helper invariants for the induction
  localparam [1:0] ST_HOLD = 2'd1;
  localparam [1:0] ST_QUIESCE = 2'd2;
  wire [1:0] state = dut.rcf_state_q;
  wire [8:0] wait_count = dut.rcf_wait_q;
  wire swapped = dut.rcf_swapped_q;
  wire mine = (dut.rcf_port_q == PORT);

  always @(*) begin
    if (rst_n) begin
      assert ((|rcf_hold_q) == ((state == ST_HOLD) || (state == ST_QUIESCE)));
      assert (!(|rcf_hold_q) || rcf_hold_q[dut.rcf_port_q]);
      if (state == ST_HOLD) assert (held_q == {HELD_BITS{1'b0}});
      if (swapped) assert (state == ST_QUIESCE);
      assert (rcf_map_wr_valid_q == swapped);
      if (swapped) assert (rcf_map_wr_port_q == dut.rcf_port_q);
      if (swapped) assert (rcf_map_wr_vc_q == dut.rcf_vc_q);
      assert (rcf_entry_q < QUEUES);
      assert (u_alloc.hold_in_q == held_ql_q);
      assert (u_alloc.hold_q == held_ql_2q);
      assert (u_alloc.map_in_q == map_last_hot);
      if (state == ST_QUIESCE) begin
        assert (wait_count >= 9'd2 && wait_count <= 9'd255);
        if (mine) assert (held_q == {1'b0, wait_count} - 1'b1 + {9'd0, swapped});
        if (swapped) assert (wait_count + 9'd2 <= 9'd256);
        if (mine && swapped) assert (!active_ql[rcf_entry_q]);
        if (mine && !swapped) assert (wait_count < out_bound_q);
        if (mine && swapped) assert (wait_count + 9'd2 <= out_bound_q);
      end
      if (hold_port) begin
        assert (out_holding == (held_q != {HELD_BITS{1'b0}}));
        assert (out_held_q == ((held_q == {HELD_BITS{1'b0}}) ? held_q : held_q - 1'b1));
      end
      if (!hold_port && out_holding) assert (held_ql_q != {QUEUES{1'b0}});
    end
  end

  // a swap and an abort at the connected port are reachable
  always @(*) begin
    if (rst_n) begin
      cover (swap_end_q && active_ql != {QUEUES{1'b0}});
      cover (held_q == 10'd12 && swapped && mine);
      cover (dut.rcf_irq_abort_q && mine);
    end
  end

endmodule
