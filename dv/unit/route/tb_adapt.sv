// Unit testbench for adaptive selection: route decisions, stored hints, occupancy levels
// and slot hints, each against a model written from the interface specification
module tb_adapt #(
    parameter integer RADIX   = 16,
    parameter integer PORT_ID = 1
);

  // Field positions and codes, retyped from the interface specification.
  localparam int RW_LSB = 32;
  localparam int PHASE_LSB = 0;
  localparam int LOCAL_BIT = 2;
  localparam int NONMIN_BIT = 3;
  localparam int VGROUP_LSB = 4;
  localparam int EPOCH_BIT = 14;
  localparam int HOPS_LSB = 15;
  localparam int HINT_LSB = 19;
  localparam int SLOT_LSB = 21;

  localparam bit [1:0] DISABLED = 2'd0;
  localparam bit [1:0] TERMINAL = 2'd1;
  localparam bit [1:0] LOCAL = 2'd2;
  localparam bit [1:0] GLOBAL = 2'd3;

  localparam bit [1:0] ACTIVE = 2'd0;
  localparam bit [1:0] STANDBY = 2'd1;
  localparam bit [1:0] OPEN = 2'd2;

  localparam int DETERMINISTIC = 0;
  localparam int MIN_ADAPTIVE = 1;
  localparam int UGAL = 2;
  localparam int VALIANT = 3;

  localparam bit [3:0] NONE = 4'd0;
  localparam bit [3:0] NOROUTE = 4'd3;
  localparam bit [3:0] MISROUTE = 4'd4;
  localparam bit [3:0] HOPLIMIT = 4'd5;
  localparam bit [3:0] RESTAMP = 4'd11;
  localparam bit [3:0] DROP_DISABLED = 4'd13;
  localparam bit [3:0] NONMIN = 4'd15;

  localparam int GROUPS = 1024;
  localparam int SLOTS = 16;
  localparam int CLEAR_CYCLES = 1024;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PORT_BITS = $clog2(RADIX);

  // fabric seen by the route unit: own group 7, router 3, destination group 100
  localparam bit [9:0] OWN_GROUP = 10'd7;
  localparam bit [4:0] OWN_ROUTER = 5'd3;
  localparam bit [9:0] DEST_GROUP = 10'd100;

  logic clk;
  logic rst_n;
  int errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int cycle();
    return int'($time / 2);
  endfunction

  always @(posedge clk) begin
    if (cycle() > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle());
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle(), text);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // route unit

  logic inp_rte_valid_s1;
  logic [63:0] inp_rte_hdr_s1;
  logic inp_rte_reroute_s1;
  wire rte_res_valid_s3;
  wire [PORT_BITS-1:0] rte_res_port_s3;
  wire [1:0] rte_res_level_s3;
  wire rte_res_drop_s3;
  wire [3:0] rte_res_reason_s3;
  wire [31:0] rte_res_rw_s3;
  wire [7:0] rte_res_version_s3;
  wire rte_res_same_s3;
  logic [2*RADIX-1:0] cfg_port_role;
  logic [RADIX-1:0] lnk_usable;
  logic [RADIX-1:0] lnk_off;
  logic [3:0] cfg_bank_state;
  logic [7:0] cfg_class_mode;
  logic [31:0] cfg_class_bias;
  logic [8*RADIX-1:0] rte_occ_bc_q;
  logic [32*RADIX-1:0] rte_hint_bc_q;
  logic cfg_tbl_wr_valid;
  logic [1:0] cfg_tbl_wr_sel;
  logic cfg_tbl_wr_bank;
  logic [9:0] cfg_tbl_wr_index;
  logic [43:0] cfg_tbl_wr_data;
  wire rte_tbl_rd_valid_q;
  wire [43:0] rte_tbl_rd_data_q;
  wire rte_init_done_q;
  wire rte_evt_valid_q;
  wire [3:0] rte_evt_code_q;

  rvr_route #(
      .RADIX(RADIX)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_port_id       (PORT_ID[PORT_BITS-1:0]),
      .inp_rte_valid_s1  (inp_rte_valid_s1),
      .inp_rte_hdr_s1    (inp_rte_hdr_s1),
      .inp_rte_reroute_s1(inp_rte_reroute_s1),
      .rte_res_valid_s3  (rte_res_valid_s3),
      .rte_res_port_s3   (rte_res_port_s3),
      .rte_res_level_s3  (rte_res_level_s3),
      .rte_res_drop_s3   (rte_res_drop_s3),
      .rte_res_reason_s3 (rte_res_reason_s3),
      .rte_res_rw_s3     (rte_res_rw_s3),
      .rte_res_version_s3(rte_res_version_s3),
      .rte_res_same_s3   (rte_res_same_s3),
      .cfg_own_group     (OWN_GROUP),
      .cfg_own_router    (OWN_ROUTER),
      .cfg_port_role     (cfg_port_role),
      .lnk_usable        (lnk_usable),
      .lnk_off           (lnk_off),
      .lnk_version       (8'd0),
      .cfg_hop_limit     (4'd5),
      .cfg_bank_state    (cfg_bank_state),
      .cfg_class_mode    (cfg_class_mode),
      .cfg_class_bias    (cfg_class_bias),
      .rte_occ_bc_q      (rte_occ_bc_q),
      .rte_hint_bc_q     (rte_hint_bc_q),
      .cfg_tbl_wr_valid  (cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel    (cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank   (cfg_tbl_wr_bank),
      .cfg_tbl_wr_index  (cfg_tbl_wr_index),
      .cfg_tbl_wr_data   (cfg_tbl_wr_data),
      .cfg_tbl_rd_valid  (1'b0),
      .cfg_tbl_rd_sel    (2'd0),
      .cfg_tbl_rd_bank   (1'b0),
      .cfg_tbl_rd_index  (10'd0),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q (rte_tbl_rd_data_q),
      .rte_init_done_q   (rte_init_done_q),
      .rte_evt_valid_q   (rte_evt_valid_q),
      .rte_evt_code_q    (rte_evt_code_q)
  );

  // model state
  bit [43:0] m_group[2][GROUPS];
  bit [27:0] m_router[2][32];
  bit [1:0] m_role[RADIX];
  bit m_usable[RADIX];
  bit m_off[RADIX];
  bit [1:0] m_bank_state[2];
  int m_mode[4];
  int m_bias[4];
  bit [1:0] m_occ[RADIX][4];
  bit [1:0] m_hint[RADIX][SLOTS];

  // A port is switched off by its enable bit or a disabled role, and a switched-off
  // port is never usable, as the control plane derives both.
  function automatic bit switched_off(int p);
    return m_off[p] || m_role[p] == DISABLED;
  endfunction

  function automatic bit usable(int p);
    return m_usable[p] && !switched_off(p);
  endfunction

  task automatic drive_config();
    for (int p = 0; p < RADIX; p++) begin
      cfg_port_role[2*p+:2] = m_role[p];
      lnk_usable[p] = usable(p);
      lnk_off[p] = switched_off(p);
      for (int c = 0; c < 4; c++) rte_occ_bc_q[8*p+2*c+:2] = m_occ[p][c];
      for (int s = 0; s < SLOTS; s++) rte_hint_bc_q[32*p+2*s+:2] = m_hint[p][s];
    end
    cfg_bank_state = {m_bank_state[1], m_bank_state[0]};
    cfg_class_mode = '0;
    cfg_class_bias = '0;
    for (int c = 0; c < 4; c++) begin
      cfg_class_mode[2*c+:2] = 2'(m_mode[c]);
      cfg_class_bias[8*c+:8] = 8'(m_bias[c]);
    end
  endtask

  function automatic bit active_bank();
    return (m_bank_state[1] == ACTIVE);
  endfunction

  function automatic bit [1:0] xor_fold(bit [19:0] dest);
    bit [1:0] h = 0;
    for (int i = 0; i < 20; i += 2) h ^= dest[i+:2];
    return h;
  endfunction

  // least cost, ties to the first in circular order from the hash slot
  function automatic int least(bit legal[4], int cost[4], int hash, output int min_cost);
    int best = -1;
    min_cost = 99;
    for (int i = 0; i < 4; i++) begin
      int k = (hash + i) % 4;
      if (legal[k] && cost[k] < min_cost) begin
        best = k;
        min_cost = cost[k];
      end
    end
    return best;
  endfunction

  typedef struct {
    int issued;
    bit drop;
    bit [3:0] reason;
    int port;
    bit [1:0] level;
    bit [31:0] rw;
    bit [3:0] event_code;
    bit valiant;
    bit in_nonmin;
    int want_valiant;
    int want_port;
    string name;
  } result_t;

  result_t expect_q[$];
  result_t last;
  int results;
  int nonmin_seen;
  int valiant_groups[$];

  // Adaptive selection of the interface specification. The prefetch entry is not part
  // of the specification's state, so the model takes which entry is held from the
  // design and decides everything else itself.
  function automatic result_t model_route(bit [63:0] hdr, bit reroute, bit pf_valid, bit pf_bank,
                                          bit [9:0] pf_group);
    result_t r;
    bit [31:0] rw = hdr[RW_LSB+:32];
    bit [1:0] phase = rw[PHASE_LSB+:2];
    bit local_flag = rw[LOCAL_BIT];
    bit nonmin = rw[NONMIN_BIT];
    bit [9:0] vgroup = rw[VGROUP_LSB+:10];
    bit epoch = rw[EPOCH_BIT];
    bit [3:0] hops = rw[HOPS_LSB+:4];
    bit [9:0] dest_group = hdr[19:10];
    bit [4:0] dest_router = hdr[9:5];
    int cls = hdr[21:20];
    int mode = (cls == 0) ? DETERMINISTIC : m_mode[cls];
    bit [1:0] own_role = m_role[PORT_ID];
    bit bank;
    bit [9:0] target;
    bit from_group;
    int port[4];
    int slot[4];
    bit valid[4];
    bit legal[4];
    int cost[4];
    int vport[4];
    bit vlegal[4];
    int vcost[4];
    bit dest_here = (dest_group == OWN_GROUP) && (dest_router == OWN_ROUTER);
    bit decide;
    bit use_entry;
    int hash = xor_fold(hdr[19:0]);
    int chosen;
    int vchosen;
    int min_cost;
    int val_cost;
    bit go_valiant;
    bit found;
    bit [1:0] chosen_role;
    bit in_valiant;
    bit any_off = 0;
    bit any_open = 0;

    r = '{default: 0};
    r.issued = cycle();
    r.want_valiant = -1;
    r.want_port = -1;
    r.in_nonmin = nonmin;

    // bank and candidates
    if (own_role == TERMINAL || m_bank_state[epoch] == OPEN) bank = active_bank();
    else bank = epoch;
    r.event_code = (own_role != TERMINAL && m_bank_state[epoch] == OPEN && !reroute) ?
        RESTAMP : NONE;
    target = (nonmin && phase == 0) ? vgroup : dest_group;
    from_group = (target != OWN_GROUP);
    for (int k = 0; k < 4; k++) begin
      if (from_group) begin
        port[k]  = int'(m_group[bank][target][11*k+:6]);
        slot[k]  = int'(m_group[bank][target][11*k+6+:4]);
        valid[k] = m_group[bank][target][11*k+10];
      end else begin
        port[k]  = int'(m_router[bank][dest_router][7*k+:6]);
        slot[k]  = 0;
        valid[k] = m_router[bank][dest_router][7*k+6];
      end
    end

    // minimal candidates: legality and cost
    for (int k = 0; k < 4; k++) begin
      bit ok = valid[k] && port[k] < RADIX;
      if (ok) begin
        bit hop_ok;
        case (m_role[port[k]])
          LOCAL: hop_ok = !local_flag;
          GLOBAL: hop_ok = phase < (nonmin ? 2 : 1);
          TERMINAL: hop_ok = dest_here;
          default: hop_ok = 1;
        endcase
        if (hop_ok && switched_off(port[k])) any_off = 1;
        if (hop_ok && !switched_off(port[k])) any_open = 1;
        ok = hop_ok && usable(port[k]);
      end
      legal[k] = ok;
      cost[k] = 0;
      if (ok && mode != DETERMINISTIC) begin
        cost[k] = m_occ[port[k]][cls];
        if (from_group && m_role[port[k]] == LOCAL) cost[k] += m_hint[port[k]][slot[k]];
      end
    end
    chosen = least(legal, cost, hash, min_cost);
    found = (chosen >= 0);

    // Valiant candidates of a source decision
    decide = own_role == TERMINAL && phase == 0 && !nonmin && dest_group != OWN_GROUP &&
        (mode == UGAL || mode == VALIANT);
    use_entry = decide && pf_valid && pf_bank == bank && pf_group != dest_group &&
        pf_group != OWN_GROUP;
    for (int k = 0; k < 4; k++) begin
      bit [10:0] c = m_group[pf_bank][pf_group][11*k+:11];
      bit ok = use_entry && c[10] && int'(c[5:0]) < RADIX;
      vport[k] = int'(c[5:0]);
      if (ok) begin
        ok = usable(vport[k]) && (m_role[vport[k]] == LOCAL || m_role[vport[k]] == GLOBAL);
      end
      vlegal[k] = ok;
      vcost[k] = 0;
      if (ok) begin
        vcost[k] = m_occ[vport[k]][cls];
        if (m_role[vport[k]] == LOCAL) vcost[k] += m_hint[vport[k]][int'(c[9:6])];
      end
    end
    vchosen = least(vlegal, vcost, hash, val_cost);
    go_valiant = 0;
    if (decide && vchosen >= 0) begin
      if (mode == VALIANT) go_valiant = 1;
      else go_valiant = !found || (min_cost > 2 * val_cost + m_bias[cls]);
    end

    // containment
    in_valiant = nonmin && phase == 1 && vgroup == OWN_GROUP;
    if (!reroute && hops > 5) begin
      r.drop   = 1;
      r.reason = HOPLIMIT;
    end else if (!reroute && own_role == GLOBAL && dest_group != OWN_GROUP && !in_valiant) begin
      r.drop   = 1;
      r.reason = MISROUTE;
    end else if (!found && !go_valiant) begin
      // the Valiant entry does not count toward DROP_DISABLED
      r.drop   = 1;
      r.reason = (any_off && !any_open) ? DROP_DISABLED : NOROUTE;
    end

    // result and routing word
    r.valiant = go_valiant && !r.drop;
    r.port = go_valiant ? vport[vchosen] : (found ? port[chosen] : 0);
    chosen_role = m_role[r.port];
    r.level = phase;
    r.rw = '0;
    r.rw[PHASE_LSB+:2] = phase;
    r.rw[LOCAL_BIT] = local_flag;
    r.rw[NONMIN_BIT] = nonmin || go_valiant;
    r.rw[VGROUP_LSB+:10] = go_valiant ? pf_group : vgroup;
    r.rw[EPOCH_BIT] = bank;
    r.rw[HOPS_LSB+:4] = hops;
    if (chosen_role == LOCAL) begin
      r.rw[LOCAL_BIT]   = 1;
      r.rw[HOPS_LSB+:4] = (hops == 15) ? 15 : hops + 1;
    end else if (chosen_role == GLOBAL) begin
      r.rw[PHASE_LSB+:2] = phase + 1;
      r.rw[LOCAL_BIT] = 0;
      r.rw[HOPS_LSB+:4] = (hops == 15) ? 15 : hops + 1;
    end
    if (r.valiant && !reroute) r.event_code = NONMIN;
    return r;
  endfunction

  // driver

  int want_valiant_next;
  int want_port_next;
  string name_next;

  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      inp_rte_valid_s1   = 0;
      inp_rte_reroute_s1 = 0;
      cfg_tbl_wr_valid   = 0;
    end
  endtask

  task automatic issue(bit [63:0] hdr, string name = "", int want_valiant = -1, int want_port = -1,
                       bit reroute = 0);
    drive_config();
    inp_rte_valid_s1 = 1;
    inp_rte_hdr_s1 = hdr;
    inp_rte_reroute_s1 = reroute;
    want_valiant_next = want_valiant;
    want_port_next = want_port;
    name_next = name;
  endtask

  // the model runs at the edge that samples the request
  always @(posedge clk) begin
    if (rst_n && inp_rte_valid_s1) begin
      automatic result_t r = model_route(
          inp_rte_hdr_s1,
          inp_rte_reroute_s1,
          dut.u_valiant.rte_pf_valid_q,
          dut.u_valiant.rte_pf_bank_q,
          dut.u_valiant.rte_pf_group_q
      );
      r.want_valiant = want_valiant_next;
      r.want_port = want_port_next;
      r.name = name_next;
      expect_q.push_back(r);
    end
  end

  always @(negedge clk) begin
    if (rst_n && rte_res_valid_s3) begin
      result_t r;
      if (expect_q.size() == 0) begin
        error("result without a request");
      end else begin
        r = expect_q.pop_front();
        check_result(r);
      end
    end else if (rst_n && rte_evt_valid_q) begin
      error("route event without a result");
    end
  end

  task automatic check_result(result_t r);
    string tag = (r.name == "") ? "random" : r.name;
    bit got_valiant = !rte_res_drop_s3 && rte_res_rw_s3[NONMIN_BIT] && !r.in_nonmin;
    results++;
    if (rte_res_drop_s3 !== r.drop || rte_res_reason_s3 !== r.reason)
      error($sformatf("%s: drop %b reason %0d, model drop %b reason %0d", tag, rte_res_drop_s3,
                      rte_res_reason_s3, r.drop, r.reason));
    if (!r.drop) begin
      if (int'(rte_res_port_s3) != r.port)
        error($sformatf("%s: port %0d, model %0d", tag, rte_res_port_s3, r.port));
      if (rte_res_rw_s3 !== r.rw)
        error($sformatf("%s: routing word %h, model %h", tag, rte_res_rw_s3, r.rw));
      if (rte_res_level_s3 !== r.level) error($sformatf("%s: level %0d", tag, rte_res_level_s3));
    end
    if ((rte_evt_valid_q ? rte_evt_code_q : NONE) !== r.event_code)
      error($sformatf("%s: event %0d valid %b, model %0d", tag, rte_evt_code_q, rte_evt_valid_q,
                      r.event_code));
    // the hand expectation of a directed case checks that the case does what it says
    if (r.want_valiant >= 0 && (r.valiant != r.want_valiant[0]))
      error($sformatf("%s: test expects valiant %0d, model gives %b", tag, r.want_valiant,
                      r.valiant));
    if (r.want_port >= 0 && r.port != r.want_port)
      error($sformatf("%s: test expects port %0d, model gives %0d", tag, r.want_port, r.port));
    if (got_valiant) begin
      nonmin_seen++;
      valiant_groups.push_back(int'(rte_res_rw_s3[VGROUP_LSB+:10]));
    end
    last = r;
  endtask

  task automatic drain();
    int guard = 0;
    tick(1);
    while (expect_q.size() != 0 && guard < 10) begin
      tick(1);
      guard++;
    end
    if (expect_q.size() != 0) error("results missing");
  endtask

  // tables

  task automatic write_group(bit bank, int index, bit [43:0] data);
    cfg_tbl_wr_valid = 1;
    cfg_tbl_wr_sel   = 2'd0;
    cfg_tbl_wr_bank  = bank;
    cfg_tbl_wr_index = index[9:0];
    cfg_tbl_wr_data  = data;
    m_group[bank][index] = data;
    tick(1);
  endtask

  task automatic write_router(bit bank, int index, bit [27:0] data);
    cfg_tbl_wr_valid = 1;
    cfg_tbl_wr_sel   = 2'd1;
    cfg_tbl_wr_bank  = bank;
    cfg_tbl_wr_index = index[9:0];
    cfg_tbl_wr_data  = {16'd0, data};
    m_router[bank][index] = data;
    tick(1);
  endtask

  function automatic bit [10:0] gcand(int port, bit valid, int slot = 0);
    return {valid, 4'(slot), 6'(port)};
  endfunction

  function automatic bit [43:0] gentry(bit [10:0] c0, bit [10:0] c1, bit [10:0] c2, bit [10:0] c3);
    return {c3, c2, c1, c0};
  endfunction

  // Minimal candidates toward the destination group: global 10 and 11, local 4 (slot 2)
  // and local 5 (slot 9). Every other group, in bank 0, offers global 12, local 6 (slot
  // 3), global 13 and local 7 (slot 5); in bank 1, global 14, local 8 (slot 1), global
  // 15 and local 9 (slot 4).
  localparam bit [43:0] DEST_ENTRY = {1'b1, 4'd9, 6'd5, 1'b1, 4'd2, 6'd4, 1'b1, 4'd0, 6'd11,
                                      1'b1, 4'd0, 6'd10};
  localparam bit [43:0] OTHER_ENTRY0 = {1'b1, 4'd5, 6'd7, 1'b1, 4'd0, 6'd13, 1'b1, 4'd3, 6'd6,
                                        1'b1, 4'd0, 6'd12};
  localparam bit [43:0] OTHER_ENTRY1 = {1'b1, 4'd4, 6'd9, 1'b1, 4'd0, 6'd15, 1'b1, 4'd1, 6'd8,
                                        1'b1, 4'd0, 6'd14};

  // Each bank is opened, written, closed and committed in turn, so bank 0 ends up
  // active and bank 1 standby.
  task automatic load_bank(bit bank, bit [43:0] other);
    m_bank_state[bank] = OPEN;
    drive_config();
    tick(1);
    for (int g = 0; g < GROUPS; g++) begin
      if (g == int'(OWN_GROUP)) continue;
      write_group(bank, g, (g == int'(DEST_GROUP)) ? DEST_ENTRY : other);
    end
    write_router(bank, 10, {1'b1, 6'd6, 1'b1, 6'd5, 1'b1, 6'd4, 1'b0, 6'd0});
    m_bank_state[bank] = STANDBY;
    drive_config();
    tick(1);
    commit();
    tick(1);
  endtask

  task automatic load_tables();
    load_bank(1, OTHER_ENTRY1);
    load_bank(0, OTHER_ENTRY0);
    tick(8);
  endtask

  task automatic commit();
    bit next = !active_bank();
    m_bank_state[next]  = ACTIVE;
    m_bank_state[!next] = STANDBY;
    drive_config();
  endtask

  // headers

  function automatic bit [63:0] make_hdr(int cls, bit [1:0] hash, bit [9:0] group = DEST_GROUP,
                                         bit [4:0] router = 5'd0, bit [1:0] phase = 0,
                                         bit nonmin = 0, bit [9:0] vgroup = 0);
    bit [63:0] h;
    for (int t = 0; t < 32; t++) begin
      h = '0;
      h[19:10] = group;
      h[9:5] = router;
      h[4:0] = 5'(t);
      h[21:20] = 2'(cls);
      h[25:22] = 4'd1;
      h[RW_LSB+PHASE_LSB+:2] = phase;
      h[RW_LSB+NONMIN_BIT] = nonmin;
      h[RW_LSB+VGROUP_LSB+:10] = vgroup;
      h[RW_LSB+EPOCH_BIT] = active_bank();
      if (xor_fold(h[19:0]) == hash) return h;
    end
    $fatal(1, "test error: no terminal gives hash %0d", hash);
    return h;
  endfunction

  task automatic default_fabric();
    for (int p = 0; p < RADIX; p++) begin
      m_role[p] = (p < 4) ? TERMINAL : (p < 10) ? LOCAL : GLOBAL;
      m_usable[p] = 1;
      m_off[p] = 0;
      for (int c = 0; c < 4; c++) m_occ[p][c] = 0;
      for (int s = 0; s < SLOTS; s++) m_hint[p][s] = 0;
    end
    for (int c = 0; c < 4; c++) begin
      m_mode[c] = DETERMINISTIC;
      m_bias[c] = 0;
    end
    drive_config();
  endtask

  // set every port's occupancy for class c
  task automatic occ_all(int cls, int level);
    for (int p = 0; p < RADIX; p++) m_occ[p][cls] = 2'(level);
  endtask

  // a few idle cycles so the prefetch entry is held
  task automatic warm();
    tick(4);
    if (!dut.u_valiant.rte_pf_valid_q) error("prefetch entry not held after idle cycles");
  endtask

  // ---------------------------------------------------------------------------
  // directed route cases

  task automatic test_deterministic();
    default_fabric();
    occ_all(1, 3);
    m_occ[11][1] = 0;
    warm();
    // hash slot 0 names global 10, which the deterministic mode takes despite its cost
    issue(make_hdr(1, 0), "deterministic ignores cost", 0, 10);
    tick(2);
    m_usable[10] = 0;
    issue(make_hdr(1, 0), "deterministic next in circular order", 0, 11);
    tick(2);
    drain();
  endtask

  task automatic test_min_adaptive();
    default_fabric();
    m_mode[1] = MIN_ADAPTIVE;
    occ_all(1, 2);
    m_occ[11][1] = 1;
    warm();
    issue(make_hdr(1, 0), "least cost", 0, 11);
    tick(2);
    // ties: 10 and 11 at 1, hash slot 1 names 11 first
    m_occ[10][1] = 1;
    issue(make_hdr(1, 1), "tie from hash slot 1", 0, 11);
    tick(2);
    issue(make_hdr(1, 3), "tie from hash slot 3 wraps to 10", 0, 10);
    tick(2);
    // hints raise the local candidates: local 4 at occupancy 0 plus hint 3 of slot 2
    occ_all(1, 2);
    m_occ[4][1] = 0;
    m_occ[5][1] = 1;
    m_hint[4][2] = 3;
    issue(make_hdr(1, 0), "hint added to a local candidate", 0, 5);
    tick(2);
    m_hint[4][2] = 0;
    m_hint[4][3] = 3;
    issue(make_hdr(1, 0), "hint of another slot ignored", 0, 4);
    tick(2);
    // a hint on a global candidate's port never counts
    m_occ[10][1] = 0;
    m_hint[10][0] = 3;
    m_occ[4][1] = 1;
    issue(make_hdr(1, 0), "hint ignored on a global port", 0, 10);
    tick(2);
    // router table candidates carry no slot, so no hint
    m_occ[4][1] = 1;
    m_occ[5][1] = 1;
    m_occ[6][1] = 0;
    m_hint[6][0] = 3;
    issue(make_hdr(1, 0, OWN_GROUP, 5'd10), "router table, no hint", 0, 6);
    tick(2);
    drain();
  endtask

  task automatic test_ugal();
    default_fabric();
    m_mode[2] = UGAL;
    warm();
    // minimal 3, Valiant 1: 3 > 2 + 0 goes non-minimal
    occ_all(2, 3);
    m_occ[12][2] = 1;
    m_occ[13][2] = 1;
    m_occ[6][2] = 1;
    m_occ[7][2] = 1;
    issue(make_hdr(2, 0), "ugal 3 > 2*1+0", 1, 12);
    tick(2);
    // equal to the threshold stays minimal
    m_occ[10][2] = 2;
    issue(make_hdr(2, 0), "ugal 2 = 2*1+0", 0, 10);
    tick(2);
    // bias 1 keeps 3 minimal
    m_occ[10][2] = 3;
    m_bias[2] = 1;
    issue(make_hdr(2, 0), "ugal 3 = 2*1+1", 0);
    tick(2);
    // bias 7 keeps the worst minimal against the best Valiant
    m_bias[2] = 7;
    occ_all(2, 3);
    for (int p = 12; p < 14; p++) m_occ[p][2] = 0;
    m_occ[6][2] = 0;
    m_occ[7][2] = 0;
    issue(make_hdr(2, 0), "ugal bias 7", 0);
    tick(2);
    // Valiant 0 and bias 0: any minimal cost above 0 goes non-minimal
    m_bias[2] = 0;
    occ_all(2, 1);
    m_occ[13][2] = 0;
    issue(make_hdr(2, 0), "ugal 1 > 0", 1, 13);
    tick(2);
    // hints count on Valiant local candidates: local 6 slot 3, local 7 slot 5
    occ_all(2, 3);
    m_occ[6][2] = 0;
    m_occ[7][2] = 0;
    m_hint[6][3] = 2;
    m_hint[7][5] = 1;
    issue(make_hdr(2, 0), "ugal valiant hint", 1, 7);
    tick(2);
    // no minimal candidate legal but a Valiant one: non-minimal
    m_hint[6][3] = 0;
    m_hint[7][5] = 0;
    for (int p = 10; p < 12; p++) m_usable[p] = 0;
    m_usable[4] = 0;
    m_usable[5] = 0;
    issue(make_hdr(2, 1), "ugal no minimal", 1);
    tick(2);
    drain();
  endtask

  task automatic test_valiant();
    default_fabric();
    m_mode[3] = VALIANT;
    occ_all(3, 2);
    m_occ[6][3] = 0;
    warm();
    issue(make_hdr(3, 0), "valiant least cost", 1, 6);
    tick(2);
    // every Valiant candidate disabled: minimal
    m_usable[12] = 0;
    m_usable[13] = 0;
    m_role[6] = DISABLED;
    m_usable[7] = 0;
    issue(make_hdr(3, 2), "valiant all disabled", 0, 4);
    tick(2);
    // nothing legal at all
    for (int p = 4; p < 6; p++) m_usable[p] = 0;
    for (int p = 10; p < 12; p++) m_usable[p] = 0;
    issue(make_hdr(3, 0), "no legal candidate");
    tick(2);
    drain();
    if (last.reason != NOROUTE) error("no legal candidate: not contained as no route");
    // Minimal candidates switched off and no legal Valiant candidate. The Valiant entry
    // holds the disabled port 6 and ports that are only down, and it is not counted.
    for (int p = 4; p < 6; p++) m_off[p] = 1;
    for (int p = 10; p < 12; p++) m_off[p] = 1;
    issue(make_hdr(3, 0), "minimal entry switched off");
    tick(2);
    drain();
    if (last.reason != DROP_DISABLED) error("minimal entry switched off: not DROP_DISABLED");
    // one minimal candidate only down
    m_off[11] = 0;
    issue(make_hdr(3, 1), "one minimal candidate down");
    tick(2);
    drain();
    if (last.reason != NOROUTE) error("one minimal candidate down: not DROP_NOROUTE");
    // minimal entry switched off, a Valiant candidate legal: non-minimal
    m_off[11] = 1;
    m_usable[12] = 1;
    issue(make_hdr(3, 2), "valiant past a switched-off entry", 1, 12);
    tick(2);
    drain();
  endtask

  task automatic test_no_decision();
    default_fabric();
    m_mode[2] = UGAL;
    m_mode[3] = VALIANT;
    occ_all(2, 3);
    occ_all(3, 3);
    m_occ[12][2] = 0;
    m_occ[12][3] = 0;
    warm();
    // class 0 stays deterministic even with mode bits set
    m_mode[0] = VALIANT;
    issue(make_hdr(0, 0), "class 0 deterministic", 0, 10);
    tick(2);
    m_mode[0] = DETERMINISTIC;
    // a packet with nonmin already set is followed, not decided again
    issue(make_hdr(3, 0, DEST_GROUP, 0, 0, 1, 10'd300), "nonmin followed", 0, 12);
    tick(2);
    // destination in our own group
    issue(make_hdr(3, 1, OWN_GROUP, 5'd10), "own group", 0);
    tick(2);
    // a re-route decides again but reports no event
    issue(make_hdr(3, 0), "reroute", 1, 12, 1);
    tick(2);
    // a local input never decides
    m_role[PORT_ID] = LOCAL;
    issue(make_hdr(3, 0), "local input", 0);
    tick(2);
    m_role[PORT_ID] = TERMINAL;
    drain();
  endtask

  // Back-to-back one-flit headers in Valiant mode, half of them to a destination in
  // each half of the group table. The entry is refilled beside every lookup, so the
  // intermediate groups of the run must spread: the non-minimal decisions name at
  // least three quarters as many groups as there are headers, and no group more than
  // four times.
  localparam int PF_RUN = 256;

  task automatic test_prefetch();
    int first_group;
    int uses[int];
    int busiest;
    default_fabric();
    m_mode[3] = VALIANT;
    warm();
    valiant_groups.delete();
    for (int i = 0; i < PF_RUN; i++) begin
      bit [9:0] group = (i % 4 < 2) ? DEST_GROUP : DEST_GROUP ^ 10'd1;
      issue(make_hdr(3, 2'(i), group), "back to back");
      tick(1);
    end
    drain();
    // an entry that holds the destination group offers no Valiant candidate
    if (valiant_groups.size() < PF_RUN - 8) error("back to back headers not non-minimal");
    foreach (valiant_groups[i]) begin
      if (uses.exists(valiant_groups[i])) uses[valiant_groups[i]]++;
      else uses[valiant_groups[i]] = 1;
    end
    busiest = 0;
    foreach (uses[g]) if (uses[g] > busiest) busiest = uses[g];
    $display("prefetch: %0d back-to-back decisions named %0d groups, at most %0d times each",
             valiant_groups.size(), uses.num(), busiest);
    if (uses.num() < PF_RUN * 3 / 4 || busiest > 4)
      error("intermediate groups not spread under back-to-back headers");
    first_group = valiant_groups[$];

    // the entry changes in idle cycles
    tick(6);
    issue(make_hdr(3, 0), "after idle", 1);
    tick(2);
    drain();
    if (valiant_groups[$] == first_group) error("prefetch entry not refilled in idle cycles");

    // commit: headers in the commit cycle and the next see no usable entry and go
    // minimal, and one after the refill uses the new bank's entry
    commit();
    issue(make_hdr(3, 0), "commit cycle", 0, 10);
    tick(1);
    issue(make_hdr(3, 0), "cycle after commit", 0, 10);
    tick(2);
    drain();
    tick(4);
    issue(make_hdr(3, 0), "refilled from the new bank", 1);
    tick(2);
    drain();
    if (!(last.port inside {14, 15, 8, 9})) error("Valiant candidate not from the new bank");
  endtask

  // ---------------------------------------------------------------------------
  // random decisions

  task automatic test_random(int count);
    default_fabric();
    for (int n = 0; n < count; n++) begin
      // change the fabric only between requests
      if (n % 8 == 0) begin
        tick(3);
        for (int c = 1; c < 4; c++) begin
          m_mode[c] = $urandom_range(0, 3);
          m_bias[c] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : $urandom_range(0, 3);
        end
        for (int p = 0; p < RADIX; p++) begin
          m_usable[p] = ($urandom_range(0, 5) != 0);
          m_off[p] = ($urandom_range(0, 7) == 0);
          for (int c = 0; c < 4; c++) m_occ[p][c] = 2'($urandom);
          for (int s = 0; s < SLOTS; s++) m_hint[p][s] = 2'($urandom);
        end
        m_role[PORT_ID] = ($urandom_range(0, 3) == 0) ? LOCAL : TERMINAL;
      end
      begin
        bit [9:0] group = ($urandom_range(0, 5) == 0) ? OWN_GROUP : DEST_GROUP;
        bit nonmin = ($urandom_range(0, 7) == 0);
        issue(make_hdr($urandom_range(0, 3), 2'($urandom), group, 5'd10, 0, nonmin,
                       10'($urandom_range(0, 1023))), "", -1, -1, $urandom_range(0, 9) == 0);
      end
      tick($urandom_range(1, 3));
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // stored hints

  logic h_link;
  logic h_valid;
  logic h_reroute;
  logic [5:0] h_field;
  logic [1:0] h_role;
  logic [11:0] h_age;
  wire [31:0] h_hint;

  rvr_inport_hint u_hint_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_link_s1       (h_link),
      .inp_rte_valid_s1  (h_valid),
      .inp_rte_reroute_s1(h_reroute),
      .inp_rte_hint_s1   (h_field),
      .cfg_own_role      (h_role),
      .cfg_hint_age      (h_age),
      .inp_hint          (h_hint)
  );

  // each slot lives for exactly the programmed age after the edge that stores it
  bit hm_live[SLOTS];
  bit [1:0] hm_value[SLOTS];
  int hm_count[SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (hm_live[s]) hm_live[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!h_link) begin
          hm_live[s] <= 0;
        end else if (h_valid && !h_reroute && h_role == LOCAL && int'(h_field[5:2]) == s) begin
          hm_live[s]  <= (h_age != 0);
          hm_value[s] <= h_field[1:0];
          hm_count[s] <= 0;
        end else if (hm_live[s]) begin
          if (hm_count[s] + 1 >= int'(h_age)) hm_live[s] <= 0;
          else hm_count[s] <= hm_count[s] + 1;
        end
      end
    end
  end

  int hint_checks;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (h_hint[2*s+:2] !== (hm_live[s] ? hm_value[s] : 2'd0))
          error($sformatf("hint slot %0d reads %0d, model %0d", s, h_hint[2*s+:2],
                          hm_live[s] ? hm_value[s] : 2'd0));
      end
      hint_checks <= hint_checks + 1;
    end
  end

  task automatic hint_put(int slot, int value, bit reroute = 0);
    h_valid = 1;
    h_reroute = reroute;
    h_field = {4'(slot), 2'(value)};
    @(negedge clk);
    h_valid = 0;
    h_reroute = 0;
  endtask

  function automatic bit [1:0] hint_slot(int slot);
    return h_hint[2*slot+:2];
  endfunction

  task automatic test_hints();
    h_link = 1;
    h_role = LOCAL;
    h_age = 12'd20;
    @(negedge clk);
    // lifetime of exactly 20 cycles
    hint_put(3, 2);
    repeat (20) begin
      if (hint_slot(3) != 2) error("hint expired early");
      @(negedge clk);
    end
    if (hint_slot(3) != 0) error("hint not expired after its age");
    // a refresh restarts the age
    hint_put(4, 3);
    repeat (15) @(negedge clk);
    hint_put(4, 1);
    repeat (10) @(negedge clk);
    if (hint_slot(4) != 1) error("refreshed hint expired");
    // re-routes, other roles and age 0 store nothing
    hint_put(5, 3, 1);
    h_role = GLOBAL;
    hint_put(6, 3);
    h_role = LOCAL;
    h_age = 12'd0;
    hint_put(7, 3);
    if (hint_slot(5) != 0 || hint_slot(6) != 0 || hint_slot(7) != 0) error("hint stored");
    // a shorter age applies to hints already stored
    h_age = 12'd100;
    hint_put(8, 2);
    repeat (30) @(negedge clk);
    h_age = 12'd10;
    @(negedge clk);
    if (hint_slot(8) != 0) error("hint outlived a shorter age");
    // link down clears everything
    h_age = 12'd4000;
    for (int s = 0; s < SLOTS; s++) hint_put(s, 1 + s % 3);
    h_link = 0;
    @(negedge clk);
    @(negedge clk);
    if (h_hint != 0) error("hints kept over a link down");
    h_link = 1;
    // random writes and ages
    repeat (3000) begin
      if ($urandom_range(0, 200) == 0) h_age = 12'($urandom_range(0, 60));
      if ($urandom_range(0, 500) == 0) h_link = !h_link;
      if ($urandom_range(0, 300) == 0) h_role = 2'($urandom);
      h_valid = ($urandom_range(0, 3) == 0);
      h_reroute = ($urandom_range(0, 7) == 0);
      h_field = 6'($urandom);
      @(negedge clk);
    end
    h_valid = 0;
  endtask

  // ---------------------------------------------------------------------------
  // occupancy levels

  logic [12*10-1:0] o_rsv;
  logic [9:0] o_shr;
  logic [47:0] o_map;
  logic [29:0] o_thresh;
  wire [7:0] o_occ;

  rvr_outport_occ u_occ_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .out_rsv_crd_q (o_rsv),
      .out_shr_crd_q (o_shr),
      .cfg_vc_map    (o_map),
      .cfg_occ_thresh(o_thresh),
      .out_occ_q     (o_occ)
  );

  task automatic test_occ(int count);
    int checks = 0;
    o_map = 48'hBA98_7654_3210;
    for (int n = 0; n < count; n++) begin
      int t1 = $urandom_range(0, 300);
      int t2 = t1 + $urandom_range(0, 300);
      int t3 = t2 + $urandom_range(0, 300);
      for (int v = 0; v < 12; v++) o_rsv[10*v+:10] = 10'($urandom_range(0, 9));
      o_shr = 10'($urandom_range(0, 800));
      o_thresh = {10'(t3), 10'(t2), 10'(t1)};
      if (n % 5 == 0) begin
        // a permuted map, one level per VC
        int order[12];
        foreach (order[i]) order[i] = i;
        order.shuffle();
        foreach (order[i]) o_map[4*i+:4] = 4'(order[i]);
      end
      if (n % 7 == 0) begin
        o_rsv = '0;
        o_shr = '0;
      end
      repeat (3) @(negedge clk);
      for (int c = 0; c < 4; c++) begin
        int held = o_shr;
        int want;
        for (int l = 0; l < 3; l++) held += o_rsv[10*o_map[4*(3*c+l)+:4]+:10];
        want = (held < t1) + (held < t2) + (held < t3);
        if (int'(o_occ[2*c+:2]) != want)
          error($sformatf("class %0d held %0d level %0d, model %0d", c, held, o_occ[2*c+:2], want));
        checks++;
      end
    end
    $display("occupancy: %0d levels checked", checks);
  endtask

  // ---------------------------------------------------------------------------
  // slot hints of our own global ports

  logic [8*RADIX-1:0] b_occ;
  logic [32*RADIX-1:0] b_hint;
  logic [2*RADIX-1:0] b_role;
  logic [4*RADIX-1:0] b_slot;
  wire [8*RADIX-1:0] b_occ_bc;
  wire [32*RADIX-1:0] b_hint_bc;
  wire [31:0] b_slot_hint;

  rvr_route_bcast #(
      .RADIX(RADIX)
  ) u_bcast_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_occ_q      (b_occ),
      .inp_hint       (b_hint),
      .cfg_port_role  (b_role),
      .cfg_port_slot  (b_slot),
      .rte_occ_bc_q   (b_occ_bc),
      .rte_hint_bc_q  (b_hint_bc),
      .rte_slot_hint_q(b_slot_hint)
  );

  task automatic test_slot_hints(int count);
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < RADIX; p++) begin
        b_role[2*p+:2] = 2'($urandom);
        b_slot[4*p+:4] = 4'($urandom_range(0, (n % 2) ? 15 : 3));
        b_occ[8*p+:8] = 8'($urandom);
        if ($urandom_range(0, 2) == 0) b_occ[8*p+:8] = '0;
      end
      b_hint = {RADIX{32'($urandom)}};
      repeat (3) @(negedge clk);
      if (b_occ_bc !== b_occ || b_hint_bc !== b_hint) error("broadcast registers differ");
      for (int s = 0; s < SLOTS; s++) begin
        int want = 0;
        for (int p = 0; p < RADIX; p++) begin
          if (b_role[2*p+:2] == GLOBAL && int'(b_slot[4*p+:4]) == s) begin
            for (int c = 0; c < 4; c++) if (int'(b_occ[8*p+2*c+:2]) > want) want = b_occ[8*p+2*c+:2];
          end
        end
        if (int'(b_slot_hint[2*s+:2]) != want)
          error($sformatf("slot %0d hint %0d, model %0d", s, b_slot_hint[2*s+:2], want));
      end
    end
  endtask

  // ---------------------------------------------------------------------------

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n = 0;
    inp_rte_valid_s1 = 0;
    inp_rte_reroute_s1 = 0;
    inp_rte_hdr_s1 = '0;
    cfg_tbl_wr_valid = 0;
    cfg_tbl_wr_sel = 0;
    cfg_tbl_wr_bank = 0;
    cfg_tbl_wr_index = 0;
    cfg_tbl_wr_data = 0;
    h_link = 0;
    h_valid = 0;
    h_reroute = 0;
    h_field = 0;
    h_role = LOCAL;
    h_age = 0;
    o_rsv = '0;
    o_shr = '0;
    o_map = '0;
    o_thresh = '0;
    b_occ = '0;
    b_hint = '0;
    b_role = '0;
    b_slot = '0;
    m_bank_state[0] = ACTIVE;
    m_bank_state[1] = STANDBY;
    default_fabric();
    repeat (3) @(negedge clk);
    rst_n = 1;
    // the first cycle after reset sees every broadcast, level and hint at its reset value
    if (b_slot_hint !== '0 || b_occ_bc !== '0 || b_hint_bc !== '0)
      error("broadcast registers not zero in the first cycle after reset");
    if (o_occ !== '0 || h_hint !== '0) error("levels or hints not zero in the first cycle after reset");
    repeat (CLEAR_CYCLES + 2) @(negedge clk);
    if (!rte_init_done_q) error("tables not initialised");

    fork
      begin
        test_hints();
      end
      begin
        test_occ(300);
        test_slot_hints(200);
      end
      begin
        load_tables();
        test_deterministic();
        test_min_adaptive();
        test_ugal();
        test_valiant();
        test_no_decision();
        test_prefetch();
        test_random(3000);
      end
    join

    $display("route: %0d results checked, %0d non-minimal; hints: %0d cycles checked", results,
             nonmin_seen, hint_checks);
    if (errors == 0 && results > 3000 && nonmin_seen > 50) $display("PASS tb_adapt");
    else $fatal(1, "FAIL tb_adapt: %0d errors", errors);
    $finish;
  end

endmodule
