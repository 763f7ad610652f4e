// Proved class 0 segment properties of the ordering unit, restated for simulation
module rvr_fv_inport_order_chk #(
    parameter int VCS = 12,
    parameter int VC_BITS = 4,
    parameter int SEG_BITS = 12,
    parameter int VERSION_BITS = 8,
    parameter int CFG_BITS = 19,
    parameter int DEST_BITS = 20,
    parameter int PORT_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [VERSION_BITS-1:0] lnk_version,
    input logic [CFG_BITS-1:0] cfg,
    input logic trk_c0_valid,
    input logic [VC_BITS-1:0] trk_c0_vc,
    input logic [VERSION_BITS-1:0] trk_c0_version,
    input logic trk_c0_bank,
    input logic trk_c0_same,
    input logic [DEST_BITS-1:0] trk_c0_dest,
    input logic trk_c0_drop,
    input logic [PORT_BITS-1:0] trk_c0_port,
    input logic [SEG_BITS-1:0] ord_tag,
    input logic [VCS*SEG_BITS-1:0] ord_segment_q
);

  localparam logic [VERSION_BITS-1:0] VERSION_HALF = 1 << (VERSION_BITS - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // cycles out of reset, counted to three
  logic [1:0] up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= '0;
    else if (up_q != 2'd3) up_q <= up_q + 2'd1;
  end

  // version and configuration one to three cycles back
  logic [CFG_BITS-1:0] cfg_d1;
  logic [CFG_BITS-1:0] cfg_d2;
  logic [CFG_BITS-1:0] cfg_d3;
  logic [VERSION_BITS-1:0] ver_d1;
  logic [VERSION_BITS-1:0] ver_d2;
  logic [VERSION_BITS-1:0] ver_d3;

  always_ff @(posedge clk) begin
    cfg_d1 <= cfg;
    cfg_d2 <= cfg_d1;
    cfg_d3 <= cfg_d2;
    ver_d1 <= lnk_version;
    ver_d2 <= ver_d1;
    ver_d3 <= ver_d2;
  end

  wire cfg_step_s1 = cfg_d2 != cfg_d3;
  wire ver_step_s1 = ver_d2 != ver_d3;

  // The proof assumes these of the route unit and the version count, so here they are
  // checked.
  a_fv_order_version_step :
  assert property (up_q != 2'd0 |-> VERSION_BITS'(lnk_version - ver_d1) <= 1);

  a_fv_order_result :
  assert property (trk_c0_valid |-> up_q >= 2'd2 && trk_c0_vc < VCS && trk_c0_version == ver_d2);

  // Previous decision of each VC, the binding of its segment, and what moved since
  // that decision's first route cycle. A new or unbound segment takes the binding of
  // the decision.
  logic [VCS-1:0] seen_q;
  logic [VCS-1:0] bound_q;
  logic [VCS-1:0] bank_q;
  logic [VCS-1:0] cfg_q;
  logic [SEG_BITS-1:0] tag_q[VCS];
  logic [VERSION_BITS-1:0] version_q[VCS];
  logic [VERSION_BITS-1:0] moved_q[VCS];
  wire cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (trk_c0_valid && trk_c0_vc == VC_BITS'(v)) begin
          seen_q[v] <= 1'b1;
          tag_q[v] <= ord_tag;
          version_q[v] <= trk_c0_version;
          moved_q[v] <= '0;
          cfg_q[v] <= 1'b0;
          if (!seen_q[v] || cause || !bound_q[v]) begin
            bound_q[v] <= !trk_c0_same;
            bank_q[v]  <= trk_c0_bank;
          end
        end else begin
          moved_q[v] <= (moved_q[v] + VERSION_BITS'(ver_step_s1) >= VERSION_HALF) ? VERSION_HALF :
              moved_q[v] + VERSION_BITS'(ver_step_s1);
          cfg_q[v] <= cfg_q[v] || cfg_step_s1;
        end
      end
    end
  end

  // causes for the decision in hand
  wire check = trk_c0_valid && trk_c0_vc < VCS && seen_q[trk_c0_vc];
  wire [VERSION_BITS-1:0] moved = moved_q[trk_c0_vc] + VERSION_BITS'(ver_step_s1);
  wire new_version = trk_c0_version != version_q[trk_c0_vc];
  wire new_turn = moved >= VERSION_HALF;
  wire new_bank = !trk_c0_same && bound_q[trk_c0_vc] && trk_c0_bank != bank_q[trk_c0_vc];
  wire new_cfg = cfg_q[trk_c0_vc] || cfg_step_s1;
  assign cause = new_version || new_turn || new_bank || new_cfg;
  wire [SEG_BITS-1:0] last_tag = tag_q[trk_c0_vc];

  a_fv_order_same :
  assert property (check |-> (ord_tag == last_tag) == !cause);

  a_fv_order_tag :
  assert property (check |-> ord_tag == last_tag + SEG_BITS'(cause));

  // segment steps by one at a new tag and holds otherwise
  genvar g;
  generate
    for (g = 0; g < VCS; g++) begin : g_vc
      wire decide = trk_c0_valid && trk_c0_vc == VC_BITS'(g);
      wire [SEG_BITS-1:0] segment = ord_segment_q[g*SEG_BITS+:SEG_BITS];
      logic [SEG_BITS-1:0] segment_d1;
      logic [SEG_BITS-1:0] tag_d1;
      logic decide_d1;

      always_ff @(posedge clk) begin
        segment_d1 <= segment;
        tag_d1 <= ord_tag;
        decide_d1 <= decide;
      end

      a_fv_order_segment :
      assert property (up_q != 2'd0 && decide_d1 |-> segment == tag_d1 &&
          SEG_BITS'(tag_d1 - segment_d1) <= 1);

      a_fv_order_hold :
      assert property (up_q != 2'd0 && !decide_d1 |-> segment == segment_d1);
    end
  endgenerate

  // Last routed decision for each VC and destination, with the number of tag changes
  // of its VC so far. Two decisions pair up when their tags are equal and the VC took
  // no other tag between them, so a tag that comes back after a whole turn of the
  // segment does not pair. Drops are left out, because a hop limit or misroute drop
  // depends on the header, not only on the tables.
  typedef struct packed {
    int unsigned changes;
    logic [SEG_BITS-1:0] tag;
    logic [PORT_BITS-1:0] port;
    logic bank;
  } routed_t;

  routed_t routed_q[logic [VC_BITS+DEST_BITS-1:0]];
  int unsigned changes_q[VCS];

  wire [VC_BITS+DEST_BITS-1:0] key = {trk_c0_vc, trk_c0_dest};
  wire new_tag = trk_c0_valid && seen_q[trk_c0_vc] && ord_tag != last_tag;

  // The pair is registered and checked one cycle later. The table is written with
  // blocking assignments because Verilator takes no nonblocking one to an associative
  // array.
  routed_t earlier;
  logic pair_q;
  routed_t earlier_q;
  logic [PORT_BITS-1:0] port_d1;
  logic bank_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routed_q.delete();
      for (int v = 0; v < VCS; v++) changes_q[v] <= 0;
      pair_q <= 1'b0;
    end else begin
      pair_q <= 1'b0;
      if (trk_c0_valid && trk_c0_vc < VCS && !trk_c0_drop) begin
        if (routed_q.exists(key)) begin
          earlier = routed_q[key];
          pair_q <= earlier.changes == changes_q[trk_c0_vc] && !new_tag && earlier.tag == ord_tag;
          earlier_q <= earlier;
          port_d1 <= trk_c0_port;
          bank_d1 <= trk_c0_bank;
        end
        routed_q[key] = '{changes_q[trk_c0_vc] + 32'(new_tag), ord_tag, trk_c0_port, trk_c0_bank};
      end
      if (new_tag) changes_q[trk_c0_vc] <= changes_q[trk_c0_vc] + 1;
    end
  end

  // one destination, one segment, one output
  a_fv_order_pair :
  assert property (pair_q |-> port_d1 == earlier_q.port);

  c_fv_order_pair_across :
  cover property (pair_q && bank_d1 != earlier_q.bank);

  // each cause alone
  c_fv_order_same :
  cover property (check && !cause);
  c_fv_order_version :
  cover property (check && new_version && !new_turn && !new_bank && !new_cfg);
  c_fv_order_turn :
  cover property (check && new_turn && !new_version && !new_bank && !new_cfg);
  c_fv_order_bank :
  cover property (check && new_bank && !new_version && !new_turn && !new_cfg);
  c_fv_order_cfg_s1 :
  cover property (check && cfg_step_s1 && !cfg_q[trk_c0_vc] && !new_version && !new_turn &&
      !new_bank);
  c_fv_order_cfg_before :
  cover property (check && cfg_q[trk_c0_vc] && !cfg_step_s1 && !new_version && !new_turn &&
      !new_bank);

endmodule

bind rvr_inport rvr_fv_inport_order_chk #(
    .VCS         (VCS),
    .VC_BITS     (VC_BITS),
    .SEG_BITS    (SEG_BITS),
    .VERSION_BITS(VERSION_BITS),
    .CFG_BITS    (BANKS * BANK_STATE_BITS + GROUP_IDX_BITS + LOCAL_IDX_BITS),
    .DEST_BITS   (HDR_DEST_BITS),
    .PORT_BITS   (PORT_BITS)
) u_fv_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lnk_version   (lnk_version),
    .cfg           ({cfg_bank_state, cfg_own_group, cfg_own_router}),
    .trk_c0_valid  (trk_done && trk_class0),
    .trk_c0_vc     (trk_vc_s3),
    .trk_c0_version(rte_res_version_s3),
    .trk_c0_bank   (rte_res_rw_s3[RW_EPOCH_BIT]),
    .trk_c0_same   (rte_res_same_s3),
    .trk_c0_dest   (trk_hdr_s3[HDR_DEST_LSB+:HDR_DEST_BITS]),
    .trk_c0_drop   (rte_res_drop_s3),
    .trk_c0_port   (rte_res_port_s3),
    .ord_tag       (ord_tag),
    .ord_segment_q (ord_segment_q)
);
