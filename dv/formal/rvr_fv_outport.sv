// Property wrapper for rvr_outport: output VC exclusivity, whole packets on each
// link VC and downstream credit conservation
module rvr_fv_outport #(
    parameter integer RADIX = 4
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
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    rvr_link_up,
    cfg_vc_map,
    cfg_ds_shared,
    cfg_ds_rsv,
    rcf_hold,
    rcf_entry,
    rcf_fence_set,
    rcf_fence_vc
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer QL_BITS = 4;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer REQS = TILE_DIM * QUEUES;
  localparam integer POOLS = VCS + 1;
  localparam integer SHARED_INDEX = VCS;

  // Credits the next router can hold in one pool, the largest buffer of the product.
  localparam integer PEER_FLITS = 512;
  localparam integer GHOST_BITS = CRD_COUNT_BITS + 2;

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

  // credit channel, link state and map
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;
  input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [VCS-1:0] rvr_out_vc_empty;
  input wire rvr_link_up;
  input wire [QUEUES*VC_BITS-1:0] cfg_vc_map;

  // remap hold and fence, free
  input wire [CRD_COUNT_BITS-1:0] cfg_ds_shared;
  input wire [VCS-1:0] cfg_ds_rsv;
  input wire rcf_hold;
  input wire [QL_BITS-1:0] rcf_entry;
  input wire rcf_fence_set;
  input wire [VC_BITS-1:0] rcf_fence_vc;

  rvr_outport #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .til_col_valid_s8(til_col_valid_s8),
      .til_col_data_s8(til_col_data_s8),
      .til_col_head_s8(til_col_head_s8),
      .til_col_tail_s8(til_col_tail_s8),
      .til_col_stomp_s8(til_col_stomp_s8),
      .til_col_ql_s8(til_col_ql_s8),
      .til_col_pool_s8(til_col_pool_s8),
      .til_col_inport_s8(til_col_inport_s8),
      .til_col_invc_s8(til_col_invc_s8),
      .out_ccrd_valid_q(),
      .out_ccrd_ql_q(),
      .out_ccrd_pool_q(),
      .rvr_out_flit_valid(),
      .rvr_out_flit_data(),
      .rvr_out_flit_vc(),
      .rvr_out_flit_head(),
      .rvr_out_flit_tail(),
      .rvr_out_flit_pool(),
      .rvr_out_flit_stomp(),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .rvr_out_crd_count(rvr_out_crd_count),
      .rvr_out_vc_empty(rvr_out_vc_empty),
      .rvr_link_up(rvr_link_up),
      .cfg_vc_map(cfg_vc_map),
      .cfg_ds_shared(cfg_ds_shared),
      .cfg_ds_rsv(cfg_ds_rsv),
      .rcf_hold(rcf_hold),
      .rcf_entry(rcf_entry),
      .rcf_fence_set(rcf_fence_set),
      .rcf_fence_vc(rcf_fence_vc),
      .out_ql_active(),
      .out_rsv_seen_q(),
      .out_fence_q(),
      .out_fence_vc_q(),
      .out_idle_q(),
      .out_dep_valid_q(),
      .out_dep_inport_q(),
      .out_dep_invc_q(),
      .out_dep_class0_q(),
      .out_evt_valid_q(),
      .out_evt_code_q(),
      .out_vc_empty_q(),
      .cfg_own_role(2'd1),
      .cfg_hint_send(1'b0),
      .cfg_occ_thresh(30'd0),
      .rte_slot_hint_q(32'd0),
      .out_occ_q()
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // pending grant, its take and tail picks as the unit sees them
  wire [VCS-1:0] pending_vc = dut.u_vcstate.pending_vc;
  wire [VCS-1:0] take_rsv_vc = dut.out_take_rsv_vc;
  wire take_shr = dut.out_take_shr;
  wire [LEN_BITS-1:0] take_len = dut.out_take_len;
  wire [VCS-1:0] tail_pick = dut.out_pick_gnt & dut.u_vcstate.out_vc_last;
  wire [VCS-1:0] vc_busy_q = dut.u_vcstate.out_vc_busy_q;

  // map entries name a VC
  integer s;

  always @(*) begin
    for (s = 0; s < QUEUES; s = s + 1) begin
      assume (cfg_vc_map[s*VC_BITS+:VC_BITS] < VCS);
    end
  end

  // headers on the column channels carry a packet length of 1 to 9 flits
  always @(*) begin
    for (s = 0; s < TILE_DIM; s = s + 1) begin
      if (til_col_valid_s8[s] && til_col_head_s8[s]) begin
        assume (til_col_data_s8[s*FLIT_BITS+HDR_LEN_LSB+:LEN_BITS] >= 1);
        assume (til_col_data_s8[s*FLIT_BITS+HDR_LEN_LSB+:LEN_BITS] <= MAX_PKT);
      end
    end
  end

  // Credit ghost: credits received while the link is up, minus credits taken, cleared
  // after a link fall. It follows the unit's one-cycle input register. A take is known
  // in the write cycle of its grant, so the ghost keeps the credits of the cycle before
  // with that cycle's message (base_q), and the credits of this cycle are that less the
  // pending take. A link that is up as reset ends counts as down until the pin has been
  // low once.
  reg down_seen_q;
  reg link_d1_q;
  reg link_d2_q;
  reg crd_d1_valid_q;
  reg [VC_BITS-1:0] crd_d1_vc_q;
  reg crd_d1_pool_q;
  reg [CRD_COUNT_BITS-1:0] crd_d1_count_q;
  reg signed [GHOST_BITS-1:0] base_q[0:POOLS-1];
  reg signed [GHOST_BITS-1:0] ghost[0:POOLS-1];
  reg signed [GHOST_BITS-1:0] base_next[0:POOLS-1];
  reg [CRD_COUNT_BITS-1:0] unit_crd[0:POOLS-1];
  integer p;

  always @(*) begin
    for (p = 0; p < POOLS; p = p + 1) begin
      unit_crd[p] = (p == SHARED_INDEX) ? dut.out_shr_crd :
          dut.out_rsv_crd[p*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      ghost[p] = base_q[p];
      if ((p == SHARED_INDEX) ? take_shr : take_rsv_vc[p]) begin
        ghost[p] = ghost[p] - $signed({{(GHOST_BITS - LEN_BITS) {1'b0}}, take_len});
      end
      base_next[p] = ghost[p];
      if (crd_d1_valid_q && ((p == SHARED_INDEX) ? crd_d1_pool_q == POOL_SHARED :
          crd_d1_pool_q == POOL_RESERVED && crd_d1_vc_q == p)) begin
        base_next[p] = base_next[p] + $signed({2'b00, crd_d1_count_q});
      end
    end
  end

  // The next router keeps the credit protocol: it never gives more than its
  // reserved space per VC or its shared pool, as PORT_DS_POOL describes it. Excess
  // credits are discarded by design, and they are checked in the unit test.
  reg [CRD_COUNT_BITS-1:0] ds_shared_q;
  reg [VCS-1:0] ds_rsv_q;
  reg ds_seen_q;

  always @(posedge clk) begin
    ds_seen_q <= 1'b1;
    ds_shared_q <= cfg_ds_shared;
    ds_rsv_q <= cfg_ds_rsv;
  end

  always @(*) begin
    if (ds_seen_q) assume (cfg_ds_shared == ds_shared_q && cfg_ds_rsv == ds_rsv_q);
    assume (cfg_ds_shared <= PEER_FLITS);
    for (p = 0; p < POOLS; p = p + 1) begin
      if (rst_n && link_d2_q) begin
        if (p == SHARED_INDEX) assume (ghost[p] <= $signed({2'b00, cfg_ds_shared}));
        else assume (ghost[p] <= (cfg_ds_rsv[p] ? MAX_PKT : 0));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_seen_q <= 1'b0;
      link_d1_q <= 1'b0;
      link_d2_q <= 1'b0;
      crd_d1_valid_q <= 1'b0;
      crd_d1_vc_q <= {VC_BITS{1'b0}};
      crd_d1_pool_q <= POOL_RESERVED;
      crd_d1_count_q <= {CRD_COUNT_BITS{1'b0}};
      for (p = 0; p < POOLS; p = p + 1) base_q[p] <= {GHOST_BITS{1'b0}};
    end else begin
      down_seen_q <= down_seen_q || !rvr_link_up;
      link_d1_q <= rvr_link_up && down_seen_q;
      link_d2_q <= link_d1_q;
      crd_d1_valid_q <= rvr_out_crd_valid && rvr_link_up && down_seen_q;
      crd_d1_vc_q <= rvr_out_crd_vc;
      crd_d1_pool_q <= rvr_out_crd_pool;
      crd_d1_count_q <= rvr_out_crd_count;
      for (p = 0; p < POOLS; p = p + 1) begin
        base_q[p] <= link_d1_q ? base_next[p] : {GHOST_BITS{1'b0}};
      end
    end
  end

  // packets written to each VC and not yet finished, the pending one not counted
  reg [1:0] vc_pkts_q[0:VCS-1];
  integer v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VCS; v = v + 1) vc_pkts_q[v] <= 2'd0;
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        if (pending_vc[v] && !tail_pick[v]) begin
          vc_pkts_q[v] <= (vc_pkts_q[v] == 2'd3) ? 2'd3 : vc_pkts_q[v] + 2'd1;
        end else if (!pending_vc[v] && tail_pick[v]) begin
          vc_pkts_q[v] <= vc_pkts_q[v] - 2'd1;
        end
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        assert ({1'b0, vc_pkts_q[v]} + {2'b00, pending_vc[v]} <= 3'd1);
      end
      for (p = 0; p < POOLS; p = p + 1) begin
        assert (ghost[p] >= 0);
        assert (unit_crd[p] == ghost[p][CRD_COUNT_BITS-1:0]);
        assert (link_d2_q || unit_crd[p] == {CRD_COUNT_BITS{1'b0}});
      end
      assert (!((|take_rsv_vc) || take_shr) || link_d2_q);
    end
  end

  // reachability: takes from both pools, and a handoff of a VC in the cycle its tail is
  // picked, once after a pending 1-flit packet
  always @(*) begin
    if (rst_n) begin
      cover ((|take_rsv_vc) && take_len == MAX_PKT);
      cover (take_shr && ghost[SHARED_INDEX] > MAX_PKT);
      cover (dut.u_vcalloc.hand_commit);
      cover (dut.u_vcalloc.hand_commit && |(pending_vc & tail_pick));
    end
  end

  // helper invariants for induction
  wire [REQS-1:0] win_sel_q = dut.u_vcalloc.win_sel_q;
  wire [QUEUES-1:0] win_ql_q = dut.u_vcalloc.win_ql_q;
  wire [QUEUES-1:0] win_rsv_ql_q = dut.u_vcalloc.win_rsv_ql_q;
  wire [MAX_PKT:0] win_shift = dut.out_win_shr_shift_q;
  reg [QUEUES-1:0] win_fold;
  integer i;

  always @(*) begin
    win_fold = {QUEUES{1'b0}};
    for (i = 0; i < REQS; i = i + 1) if (win_sel_q[i]) win_fold[i%QUEUES] = 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      assert (dut.u_credit.out_down_seen_q == down_seen_q);
      assert (dut.out_link_up_q == link_d1_q);
      if (link_d1_q) begin
        assert (dut.u_credit.out_crd_valid_q == crd_d1_valid_q);
        assert (dut.u_credit.out_crd_vc_q == crd_d1_vc_q);
        assert (dut.u_credit.out_crd_pool_q == crd_d1_pool_q);
        assert (dut.u_credit.out_crd_count_q == crd_d1_count_q);
      end
      for (v = 0; v < VCS; v = v + 1) begin
        assert (vc_pkts_q[v] == {1'b0, vc_busy_q[v]});
      end
      assert ((pending_vc & vc_busy_q) == {VCS{1'b0}});
      if (dut.out_link_up_q) begin
        assert (dut.u_credit.ds_shared_q == cfg_ds_shared);
        assert (dut.u_credit.ds_rsv_q == cfg_ds_rsv);
      end

      // winner register
      assert ((win_sel_q & (win_sel_q - 1'b1)) == {REQS{1'b0}});
      assert (win_ql_q == win_fold);
      assert ((win_rsv_ql_q & ~win_ql_q) == {QUEUES{1'b0}});
      assert ((win_shift & (win_shift - 1'b1)) == {(MAX_PKT + 1) {1'b0}} && win_shift != 0);
      assert (!((|win_rsv_ql_q) && take_shr));
      assert (!(take_shr && !(|win_ql_q)));
      if (!dut.u_vcalloc.win_link_q) assert (win_rsv_ql_q == 0 && !take_shr);
      assert (dut.u_vcalloc.win_link_q == link_d2_q);
      if (take_shr) assert (win_shift[take_len] && take_len >= 1 && take_len <= MAX_PKT);
      if (|take_rsv_vc) assert (take_len >= 1 && take_len <= MAX_PKT);
      for (s = 0; s < QUEUES; s = s + 1) begin
        assert (dut.u_vcalloc.map_hot_q[s*VCS+:VCS] != 0 && (dut.u_vcalloc.map_hot_q[s*VCS+:VCS] &
            (dut.u_vcalloc.map_hot_q[s*VCS+:VCS] - 1'b1)) == 0);
        assert (dut.u_vcalloc.map_in_q[s*VCS+:VCS] != 0 && (dut.u_vcalloc.map_in_q[s*VCS+:VCS] &
            (dut.u_vcalloc.map_in_q[s*VCS+:VCS] - 1'b1)) == 0);
      end
    end
  end

  // The fit vectors that a request can read are exact: bit k-1 is set when the held
  // credits cover k flits. A reserved pool that the pending grant took from is read
  // through the one-flit vector, and only when the pending packet has one flit.
  integer f;

  always @(*) begin
    if (rst_n) begin
      for (f = 1; f <= MAX_PKT; f = f + 1) begin
        assert (dut.out_shr_fit[f-1] == (dut.out_shr_crd >= f));
        for (v = 0; v < VCS; v = v + 1) begin
          if (!take_rsv_vc[v]) begin
            assert (dut.out_rsv_fit[v*MAX_PKT+f-1] ==
                (dut.out_rsv_crd[v*CRD_COUNT_BITS+:CRD_COUNT_BITS] >= f));
          end else if (take_len == 1) begin
            assert (dut.out_rsv_fit_one[v*MAX_PKT+f-1] ==
                (dut.out_rsv_crd[v*CRD_COUNT_BITS+:CRD_COUNT_BITS] >= f));
          end
        end
      end
    end
  end

  // helper invariants of the credit pools: flags follow the counts, the pending take is
  // covered without a clamp, and the count is the ghost before the take
  genvar gp;
  generate
    for (gp = 0; gp <= VCS; gp = gp + 1) begin : g_pool_inv
      integer k;

      always @(*) begin
        if (rst_n) begin
          for (k = 1; k <= ((gp == VCS) ? 2 * MAX_PKT : MAX_PKT + 1); k = k + 1) begin
            assert (dut.u_credit.g_pool[gp].ge_q[k-1] == (dut.u_credit.g_pool[gp].count_q >= k));
          end
          assert (dut.u_credit.g_pool[gp].count_q >= dut.u_credit.g_pool[gp].take_len);
          assert ({1'b0, dut.u_credit.g_pool[gp].count_q} == base_q[gp]);
          if (!link_d2_q) assert (dut.u_credit.g_pool[gp].count_q == 0);
        end
      end
    end
  endgenerate

  // helper: each VC's one-hot owner register names its registered row and queue
  always @(*) begin : b_owner_hot
    integer v;
    integer i;

    if (rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        for (i = 0; i < REQS; i = i + 1) begin
          assert (dut.u_vcstate.vc_owner_q[v*REQS+i] ==
              ((dut.u_vcstate.out_vc_row_q[v*TILE_BITS+:TILE_BITS] == i / QUEUES) &&
              (dut.u_vcstate.out_vc_ql_q[v*4+:4] == i % QUEUES)));
        end
      end
    end
  end

endmodule
