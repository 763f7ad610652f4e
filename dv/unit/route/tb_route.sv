// Unit testbench for rvr_route with its own reference model
module tb_route #(
    parameter integer RADIX   = 16,
    parameter integer PORT_ID = 5
);

  // Field positions and codes, taken from the interface specification rather than from
  // the RTL include files, so the model does not share a mistake with the design.
  localparam int DEST_TERM_LSB = 0;
  localparam int DEST_ROUTER_LSB = 5;
  localparam int DEST_GROUP_LSB = 10;
  localparam int RW_LSB = 32;
  localparam int PHASE_LSB = 0;
  localparam int LOCAL_BIT = 2;
  localparam int NONMIN_BIT = 3;
  localparam int VGROUP_LSB = 4;
  localparam int EPOCH_BIT = 14;
  localparam int HOPS_LSB = 15;

  localparam bit [1:0] DISABLED = 2'd0;
  localparam bit [1:0] TERMINAL = 2'd1;
  localparam bit [1:0] LOCAL = 2'd2;
  localparam bit [1:0] GLOBAL = 2'd3;

  localparam bit [1:0] ACTIVE = 2'd0;
  localparam bit [1:0] STANDBY = 2'd1;
  localparam bit [1:0] OPEN = 2'd2;

  localparam bit [1:0] SEL_GROUP = 2'd0;
  localparam bit [1:0] SEL_ROUTER = 2'd1;
  localparam bit [1:0] SEL_TERMINAL = 2'd2;

  localparam bit [3:0] NONE = 4'd0;
  localparam bit [3:0] NOROUTE = 4'd3;
  localparam bit [3:0] MISROUTE = 4'd4;
  localparam bit [3:0] HOPLIMIT = 4'd5;
  localparam bit [3:0] RESTAMP = 4'd11;
  localparam bit [3:0] DROP_DISABLED = 4'd13;

  localparam int GROUP_ENTRIES = 1024;
  localparam int LOCAL_ENTRIES = 32;
  localparam int CLEAR_CYCLES = 1024;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int PORT_BITS = $clog2(RADIX);

  // ports
  logic clk;
  logic rst_n;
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
  logic [9:0] cfg_own_group;
  logic [4:0] cfg_own_router;
  logic [2*RADIX-1:0] cfg_port_role;
  logic [RADIX-1:0] lnk_usable;
  logic [RADIX-1:0] lnk_off;
  logic [7:0] lnk_version;
  logic [3:0] cfg_hop_limit;
  logic [3:0] cfg_bank_state;
  logic cfg_tbl_wr_valid;
  logic [1:0] cfg_tbl_wr_sel;
  logic cfg_tbl_wr_bank;
  logic [9:0] cfg_tbl_wr_index;
  logic [43:0] cfg_tbl_wr_data;
  logic cfg_tbl_rd_valid;
  logic [1:0] cfg_tbl_rd_sel;
  logic cfg_tbl_rd_bank;
  logic [9:0] cfg_tbl_rd_index;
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
      .cfg_own_group     (cfg_own_group),
      .cfg_own_router    (cfg_own_router),
      .cfg_port_role     (cfg_port_role),
      .lnk_usable        (lnk_usable),
      .lnk_off           (lnk_off),
      .lnk_version       (lnk_version),
      .cfg_hop_limit     (cfg_hop_limit),
      .cfg_bank_state    (cfg_bank_state),
      .cfg_class_mode    (8'd0),
      .cfg_class_bias    (32'd0),
      .rte_occ_bc_q      ('0),
      .rte_hint_bc_q     ('0),
      .cfg_tbl_wr_valid  (cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel    (cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank   (cfg_tbl_wr_bank),
      .cfg_tbl_wr_index  (cfg_tbl_wr_index),
      .cfg_tbl_wr_data   (cfg_tbl_wr_data),
      .cfg_tbl_rd_valid  (cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel    (cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank   (cfg_tbl_rd_bank),
      .cfg_tbl_rd_index  (cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q (rte_tbl_rd_data_q),
      .rte_init_done_q   (rte_init_done_q),
      .rte_evt_valid_q   (rte_evt_valid_q),
      .rte_evt_code_q    (rte_evt_code_q)
  );

  // clock and watchdog, two time units per cycle
  int m_cycles_since_reset;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // the model counts the clear cycles itself
  function automatic int cycle();
    return int'($time / 2);
  endfunction

  always @(posedge clk) begin
    if (cycle() > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle());
  end

  // the model counts the clear cycles itself
  always @(posedge clk) begin
    if (!rst_n) m_cycles_since_reset <= 0;
    else m_cycles_since_reset <= m_cycles_since_reset + 1;
  end

  // reference model state, as software and the link state unit see it

  bit [43:0] m_group[2][GROUP_ENTRIES];
  bit [27:0] m_router[2][LOCAL_ENTRIES];
  bit [6:0] m_term[2][LOCAL_ENTRIES];
  bit [1:0] m_bank_state[2];
  bit [1:0] m_role[RADIX];
  bit m_usable[RADIX];
  bit m_off[RADIX];

  typedef struct {
    int issued;
    bit drop;
    bit [3:0] reason;
    int port;
    bit [1:0] level;
    bit [31:0] rw;
    bit [7:0] version;
    bit restamp;
    bit [3:0] legal;
    bit check;
    bit same;
  } result_t;

  result_t expect_q[$];

  typedef struct {
    string name;
    int issued;
    int drop;
    bit [3:0] reason;
    int port;
    int epoch;
    int restamp;
    int same;
  } hand_t;

  hand_t hand;
  bit hand_valid;
  int hand_checked;
  bit [43:0] read_q[$];
  int read_issued_q[$];
  int errors;
  int results_checked;
  int reads_checked;
  int forwarded;
  int dropped[16];
  int restamps;
  int checks;
  int checks_same;
  int checks_same_found;
  int checks_bound;
  int bound_forwarded;

  function automatic bit model_init_done();
    return m_cycles_since_reset >= CLEAR_CYCLES;
  endfunction

  function automatic bit active_bank();
    return (m_bank_state[1] == ACTIVE);
  endfunction

  function automatic bit [1:0] xor_fold(bit [19:0] dest);
    bit [1:0] h = 0;
    for (int i = 0; i < 20; i += 2) h ^= dest[i+:2];
    return h;
  endfunction

  // The candidates that a header reads in one bank
  function automatic void model_candidates(bit [63:0] hdr, bit bank, output int cand_port[4],
                                           output bit cand_valid[4]);
    bit [31:0] rw = hdr[RW_LSB+:32];
    bit [9:0] target = (rw[NONMIN_BIT] && rw[PHASE_LSB+:2] == 0) ? rw[VGROUP_LSB+:10] :
        hdr[DEST_GROUP_LSB+:10];
    bit [4:0] dest_router = hdr[DEST_ROUTER_LSB+:5];
    bit [4:0] dest_term = hdr[DEST_TERM_LSB+:5];
    for (int k = 0; k < 4; k++) begin
      cand_port[k]  = 0;
      cand_valid[k] = 0;
    end
    if (target != cfg_own_group) begin
      for (int k = 0; k < 4; k++) begin
        cand_port[k]  = int'(m_group[bank][target][11*k+:6]);
        cand_valid[k] = m_group[bank][target][11*k+10];
      end
    end else if (dest_router != cfg_own_router) begin
      for (int k = 0; k < 4; k++) begin
        cand_port[k]  = int'(m_router[bank][dest_router][7*k+:6]);
        cand_valid[k] = m_router[bank][dest_router][7*k+6];
      end
    end else begin
      cand_port[0]  = int'(m_term[bank][dest_term][5:0]);
      cand_valid[0] = m_term[bank][dest_term][6];
    end
    if (!model_init_done()) for (int k = 0; k < 4; k++) cand_valid[k] = 0;
  endfunction

  // Deterministic choice of the other bank for the bank check: the same legal rule and
  // the same start at the hash slot as the decision itself.
  function automatic void model_other_choice(bit [63:0] hdr, bit bank, output bit found,
                                             output int port);
    bit [31:0] rw = hdr[RW_LSB+:32];
    bit [1:0] phase = rw[PHASE_LSB+:2];
    bit dest_here = (hdr[DEST_GROUP_LSB+:10] == cfg_own_group) &&
        (hdr[DEST_ROUTER_LSB+:5] == cfg_own_router);
    int cand_port[4];
    bit cand_valid[4];
    bit legal[4];
    bit [1:0] start = xor_fold(hdr[19:0]);
    model_candidates(hdr, bank, cand_port, cand_valid);
    for (int k = 0; k < 4; k++) begin
      bit hop_ok = 0;
      if (cand_valid[k] && cand_port[k] < RADIX) begin
        case (cfg_port_role[2*cand_port[k]+:2])
          LOCAL: hop_ok = !rw[LOCAL_BIT];
          GLOBAL: hop_ok = phase < (rw[NONMIN_BIT] ? 2 : 1);
          TERMINAL: hop_ok = dest_here;
          default: hop_ok = 0;
        endcase
        hop_ok = hop_ok && lnk_usable[cand_port[k]];
      end
      legal[k] = hop_ok;
    end
    found = 0;
    port  = 0;
    for (int i = 3; i >= 0; i--) begin
      int k = (int'(start) + i) % 4;
      if (legal[k]) begin
        found = 1;
        port  = cand_port[k];
      end
    end
  endfunction

  // The routing rules of the interface specification, section Routing and Containment.
  function automatic result_t model_route(bit [63:0] hdr, bit reroute);
    result_t r;
    bit [31:0] rw = hdr[RW_LSB+:32];
    bit [1:0] phase = rw[PHASE_LSB+:2];
    bit local_flag = rw[LOCAL_BIT];
    bit nonmin = rw[NONMIN_BIT];
    bit [9:0] vgroup = rw[VGROUP_LSB+:10];
    bit epoch = rw[EPOCH_BIT];
    bit [3:0] hops = rw[HOPS_LSB+:4];
    bit [9:0] dest_group = hdr[DEST_GROUP_LSB+:10];
    bit [4:0] dest_router = hdr[DEST_ROUTER_LSB+:5];
    bit [4:0] dest_term = hdr[DEST_TERM_LSB+:5];
    bit [1:0] own_role = cfg_port_role[2*PORT_ID+:2];
    bit [1:0] state[2] = '{cfg_bank_state[1:0], cfg_bank_state[3:2]};
    bit active = (state[1] == ACTIVE);
    bit bank;
    bit [9:0] target;
    int cand_port[4];
    bit cand_valid[4];
    bit dest_here;
    bit in_valiant;
    bit found = 0;
    bit [1:0] start;
    int chosen = 0;
    bit any_off = 0;
    bit any_open = 0;
    bit other_found;
    int other_port;

    r = '{default: 0};
    r.issued = cycle();
    r.version = lnk_version;

    // bank
    if (own_role == TERMINAL) begin
      bank = active;
    end else if (state[epoch] == OPEN) begin
      bank = active;
      r.restamp = !reroute;
    end else begin
      bank = epoch;
    end

    // candidates
    target = (nonmin && phase == 0) ? vgroup : dest_group;
    model_candidates(hdr, bank, cand_port, cand_valid);

    // legality
    dest_here = (dest_group == cfg_own_group) && (dest_router == cfg_own_router);
    for (int k = 0; k < 4; k++) begin
      bit ok = cand_valid[k] && cand_port[k] < RADIX;
      if (ok) begin
        bit hop_ok;
        bit [1:0] role = cfg_port_role[2*cand_port[k]+:2];
        case (role)
          LOCAL: hop_ok = !local_flag;
          GLOBAL: hop_ok = phase < (nonmin ? 2 : 1);
          TERMINAL: hop_ok = dest_here;
          default: hop_ok = 1;
        endcase
        if (hop_ok && lnk_off[cand_port[k]]) any_off = 1;
        if (hop_ok && !lnk_off[cand_port[k]]) any_open = 1;
        ok = hop_ok && role != DISABLED && lnk_usable[cand_port[k]];
      end
      r.legal[k] = ok;
    end

    // deterministic minimal choice
    start = xor_fold(hdr[19:0]);
    for (int i = 3; i >= 0; i--) begin
      int k = (int'(start) + i) % 4;
      if (r.legal[k]) begin
        found  = 1;
        chosen = k;
      end
    end

    // containment
    in_valiant = nonmin && phase == 1 && vgroup == cfg_own_group;
    if (!reroute && hops > cfg_hop_limit) begin
      r.drop   = 1;
      r.reason = HOPLIMIT;
    end else if (!reroute && own_role == GLOBAL && dest_group != cfg_own_group && !in_valiant) begin
      r.drop   = 1;
      r.reason = MISROUTE;
    end else if (!found) begin
      r.drop   = 1;
      r.reason = (any_off && !any_open) ? DROP_DISABLED : NOROUTE;
    end else begin
      r.reason = NONE;
    end

    // Bank check of a class 0 header from another router, when the other bank is not
    // open. A drop is always bank-free, and a checked decision is bank-free unless both
    // banks find a candidate and name different ports.
    r.check = (hdr[21:20] == 0) && own_role != TERMINAL && state[!bank] != OPEN;
    model_other_choice(hdr, !bank, other_found, other_port);
    r.same = r.drop ||
        (r.check && !(found && other_found && cand_port[chosen] != other_port));

    // result and routing word
    r.port = cand_port[chosen];
    r.level = phase;
    r.rw = '0;
    r.rw[PHASE_LSB+:2] = phase;
    r.rw[LOCAL_BIT] = local_flag;
    r.rw[NONMIN_BIT] = nonmin;
    r.rw[VGROUP_LSB+:10] = vgroup;
    r.rw[EPOCH_BIT] = bank;
    r.rw[HOPS_LSB+:4] = hops;
    if (found && cfg_port_role[2*cand_port[chosen]+:2] == LOCAL) begin
      r.rw[LOCAL_BIT]   = 1;
      r.rw[HOPS_LSB+:4] = (hops == 15) ? 15 : hops + 1;
    end else if (found && cfg_port_role[2*cand_port[chosen]+:2] == GLOBAL) begin
      r.rw[PHASE_LSB+:2] = phase + 1;
      r.rw[LOCAL_BIT] = 0;
      r.rw[HOPS_LSB+:4] = (hops == 15) ? 15 : hops + 1;
    end
    return r;
  endfunction

  // driver

  // The control plane switches a port off for its enable bit or a disabled role, and a
  // switched-off port is never usable.
  task automatic drive_config();
    for (int p = 0; p < RADIX; p++) begin
      cfg_port_role[2*p+:2] = m_role[p];
      lnk_off[p] = m_off[p] || m_role[p] == DISABLED;
      lnk_usable[p] = m_usable[p] && !lnk_off[p];
    end
    cfg_bank_state = {m_bank_state[1], m_bank_state[0]};
  endtask

  // end the cycle and drop the one-cycle requests
  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      inp_rte_valid_s1   = 0;
      inp_rte_reroute_s1 = 0;
      cfg_tbl_wr_valid   = 0;
      cfg_tbl_rd_valid   = 0;
    end
  endtask

  // a header in this cycle; call after any configuration change of the cycle
  task automatic issue(bit [63:0] hdr, bit reroute = 0);
    drive_config();
    inp_rte_valid_s1 = 1;
    inp_rte_hdr_s1 = hdr;
    inp_rte_reroute_s1 = reroute;
  endtask

  // The model runs on the inputs at the edge that samples the request, so it sees
  // exactly the configuration that the design sees.
  always @(posedge clk) begin
    if (rst_n && inp_rte_valid_s1) begin
      automatic result_t r = model_route(inp_rte_hdr_s1, inp_rte_reroute_s1);
      if (hand_valid && hand.issued == r.issued) check_hand_worked(r);
      expect_q.push_back(r);
    end
  end

  task automatic write_entry(bit [1:0] sel, bit bank, int index, bit [43:0] data);
    cfg_tbl_wr_valid = 1;
    cfg_tbl_wr_sel   = sel;
    cfg_tbl_wr_bank  = bank;
    cfg_tbl_wr_index = index[9:0];
    cfg_tbl_wr_data  = data;
    case (sel)
      SEL_GROUP: m_group[bank][index] = data;
      SEL_ROUTER: m_router[bank][index] = data[27:0];
      default: m_term[bank][index] = data[6:0];
    endcase
  endtask

  task automatic read_entry(bit [1:0] sel, bit bank, int index);
    cfg_tbl_rd_valid = 1;
    cfg_tbl_rd_sel   = sel;
    cfg_tbl_rd_bank  = bank;
    cfg_tbl_rd_index = index[9:0];
    case (sel)
      SEL_GROUP: read_q.push_back(m_group[bank][index]);
      SEL_ROUTER: read_q.push_back({16'd0, m_router[bank][index]});
      default: read_q.push_back({37'd0, m_term[bank][index]});
    endcase
    read_issued_q.push_back(cycle());
  endtask

  // bank commands, as the control plane would apply them
  task automatic bank_open(bit bank);
    if (m_bank_state[bank] != STANDBY) $fatal(1, "test error: open of a bank that is not standby");
    m_bank_state[bank] = OPEN;
    drive_config();
  endtask

  task automatic bank_close(bit bank);
    if (m_bank_state[bank] != OPEN) $fatal(1, "test error: close of a bank that is not open");
    m_bank_state[bank] = STANDBY;
    drive_config();
  endtask

  task automatic bank_commit();
    bit next = !active_bank();
    if (m_bank_state[next] != STANDBY) $fatal(1, "test error: commit without a standby bank");
    m_bank_state[next] = ACTIVE;
    m_bank_state[!next] = STANDBY;
    lnk_version = lnk_version + 1;
    drive_config();
  endtask

  function automatic bit [63:0] make_hdr(bit [9:0] group, bit [4:0] router, bit [4:0] term,
                                         bit [1:0] phase, bit local_flag, bit nonmin,
                                         bit [9:0] vgroup, bit epoch, bit [3:0] hops);
    bit [63:0] h = '0;
    h[DEST_GROUP_LSB+:10] = group;
    h[DEST_ROUTER_LSB+:5] = router;
    h[DEST_TERM_LSB+:5] = term;
    h[21:20] = 2'($urandom_range(0, 3));
    h[25:22] = 4'($urandom_range(1, 9));
    h[RW_LSB+PHASE_LSB+:2] = phase;
    h[RW_LSB+LOCAL_BIT] = local_flag;
    h[RW_LSB+NONMIN_BIT] = nonmin;
    h[RW_LSB+VGROUP_LSB+:10] = vgroup;
    h[RW_LSB+EPOCH_BIT] = epoch;
    h[RW_LSB+HOPS_LSB+:4] = hops;
    return h;
  endfunction

  function automatic bit [10:0] gcand(int port, bit valid, int slot = 0);
    return {valid, 4'(slot), 6'(port)};
  endfunction

  function automatic bit [6:0] rcand(int port, bit valid);
    return {valid, 6'(port)};
  endfunction

  // a destination in router r of group g whose hash is h
  function automatic bit [63:0] hdr_with_hash(bit [9:0] group, bit [4:0] router, bit [1:0] hash,
                                              bit [1:0] phase, bit local_flag, bit [3:0] hops);
    bit [63:0] h;
    for (int t = 0; t < 32; t++) begin
      h = make_hdr(group, router, 5'(t), phase, local_flag, 0, 0, active_bank(), hops);
      if (xor_fold(h[19:0]) == hash) return h;
    end
    $fatal(1, "test error: no terminal gives hash %0d", hash);
    return h;
  endfunction

  // monitor

  always @(negedge clk) begin
    if (!rst_n) begin
      expect_q.delete();
      read_q.delete();
      read_issued_q.delete();
    end else begin
      if (rte_init_done_q !== model_init_done()) begin
        error($sformatf(
              "init_done %b, model %b after %0d cycles",
              rte_init_done_q,
              model_init_done(),
              m_cycles_since_reset
              ));
      end
      if (rte_res_valid_s3) check_result();
      else if (rte_evt_valid_q) error("route event without a result");
      if (rte_tbl_rd_valid_q) check_read();
    end
  end

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle(), text);
  endtask

  task automatic check_result();
    result_t r;
    if (expect_q.size() == 0) begin
      error("result without a request");
      return;
    end
    r = expect_q.pop_front();
    results_checked++;
    if (cycle() - r.issued != 2)
      error($sformatf("result %0d cycles after its request", cycle() - r.issued));
    if (rte_res_drop_s3 !== r.drop || rte_res_reason_s3 !== r.reason) begin
      error($sformatf(
            "drop %b reason %0d, model drop %b reason %0d (legal %b)",
            rte_res_drop_s3,
            rte_res_reason_s3,
            r.drop,
            r.reason,
            r.legal
            ));
    end else if (!r.drop) begin
      if (rte_res_port_s3 !== PORT_BITS'(r.port)) begin
        error($sformatf("port %0d, model %0d (legal %b)", rte_res_port_s3, r.port, r.legal));
      end
      if (rte_res_level_s3 !== r.level)
        error($sformatf("level %0d, model %0d", rte_res_level_s3, r.level));
      if (rte_res_rw_s3 !== r.rw)
        error($sformatf("routing word %h, model %h", rte_res_rw_s3, r.rw));
    end
    if (rte_res_version_s3 !== r.version) error("route version differs from the model");
    if (rte_evt_valid_q !== r.restamp)
      error($sformatf("restamp event %b, model %b", rte_evt_valid_q, r.restamp));
    if (rte_evt_valid_q && rte_evt_code_q !== RESTAMP) error("route event code is not RESTAMP");
    if (rte_res_same_s3 !== r.same)
      error($sformatf("same bit %b, model %b (check %b)", rte_res_same_s3, r.same, r.check));
    if (r.check) checks++;
    if (r.check && r.same) checks_same++;
    if (r.check && r.same && !r.drop) checks_same_found++;
    if (r.check && !r.same) checks_bound++;
    if (!r.drop && !r.same) bound_forwarded++;
    if (r.drop) dropped[r.reason]++;
    else forwarded++;
    if (r.restamp) restamps++;
  endtask

  task automatic check_read();
    bit [43:0] data;
    int issued;
    if (read_q.size() == 0) begin
      error("read-back answer without a request");
      return;
    end
    data   = read_q.pop_front();
    issued = read_issued_q.pop_front();
    reads_checked++;
    if (cycle() - issued != 2)
      error($sformatf("read-back %0d cycles after its request", cycle() - issued));
    if (rte_tbl_rd_data_q !== data)
      error($sformatf("read-back %h, model %h", rte_tbl_rd_data_q, data));
  endtask

  // wait for the pipeline to empty
  task automatic drain();
    tick(3);
    if (expect_q.size() != 0 || read_q.size() != 0) error("requests left without an answer");
  endtask

  // A hand-worked result for the header issued in this cycle. The model must agree
  // with it, and the design is compared with the model. Port, epoch and restamp are
  // checked when not negative.
  // A hand-worked result for the header issued in this cycle. The model must agree
  // with it, and the design is compared with the model. A negative drop, port, epoch
  // or restamp is not checked.
  task automatic expect_last(string name, int drop, bit [3:0] reason, int port = -1, int epoch = -1,
                             int restamp = -1, int same = -1);
    hand_valid = 1;
    hand.name = name;
    hand.issued = cycle();
    hand.drop = drop;
    hand.reason = reason;
    hand.port = port;
    hand.epoch = epoch;
    hand.restamp = restamp;
    hand.same = same;
  endtask

  task automatic check_hand_worked(result_t r);
    hand_valid = 0;
    hand_checked++;
    if ((hand.drop >= 0 && (r.drop != hand.drop[0] || r.reason != hand.reason)) ||
        (hand.port >= 0 && !r.drop && r.port != hand.port) ||
        (hand.epoch >= 0 && r.rw[EPOCH_BIT] != hand.epoch[0]) ||
        (hand.restamp >= 0 && r.restamp != hand.restamp[0]) ||
        (hand.same >= 0 && r.same != hand.same[0])) begin
      error($sformatf(
            "%s: model gives drop %b reason %0d port %0d epoch %0d restamp %0d same %b",
            hand.name,
            r.drop,
            r.reason,
            r.port,
            r.rw[EPOCH_BIT],
            r.restamp,
            r.same
            ));
    end
  endtask

  // scenarios

  bit [9:0] own_group;
  bit [4:0] own_router;
  bit [9:0] groups[8];
  bit [4:0] routers[4];

  task automatic reset_router(int cycles);
    rst_n = 0;
    inp_rte_valid_s1 = 0;
    cfg_tbl_wr_valid = 0;
    cfg_tbl_rd_valid = 0;
    repeat (cycles) @(negedge clk);
    // every table is invalid again and bank 0 is active
    foreach (m_group[b, i]) m_group[b][i] = '0;
    foreach (m_router[b, i]) m_router[b][i] = '0;
    foreach (m_term[b, i]) m_term[b][i] = '0;
    m_bank_state[0] = ACTIVE;
    m_bank_state[1] = STANDBY;
    drive_config();
    rst_n = 1;
  endtask

  // mostly ports of this router, sometimes a number at or above RADIX
  function automatic int random_port();
    if (RADIX < 64 && $urandom_range(0, 9) == 0) return $urandom_range(RADIX, 63);
    return $urandom_range(0, RADIX - 1);
  endfunction

  function automatic bit [43:0] random_group_entry();
    bit [43:0] e = '0;
    for (int k = 0; k < 4; k++) begin
      int port = random_port();
      e[11*k+:11] = gcand(port, $urandom_range(0, 3) != 0, $urandom_range(0, 15));
    end
    return e;
  endfunction

  function automatic bit [27:0] random_router_entry();
    bit [27:0] e = '0;
    for (int k = 0; k < 4; k++) begin
      int port = random_port();
      e[7*k+:7] = rcand(port, $urandom_range(0, 3) != 0);
    end
    return e;
  endfunction

  // fill the interesting entries of one open bank, one write per cycle
  task automatic program_bank(bit bank);
    foreach (groups[g]) begin
      write_entry(SEL_GROUP, bank, groups[g], random_group_entry());
      tick();
    end
    for (int r = 0; r < LOCAL_ENTRIES; r++) begin
      write_entry(SEL_ROUTER, bank, r, {16'd0, random_router_entry()});
      tick();
      write_entry(SEL_TERMINAL, bank, r, {
                  37'd0, rcand($urandom_range(0, RADIX - 1), $urandom_range(0, 7) != 0)});
      tick();
    end
  endtask

  task automatic random_roles();
    for (int p = 0; p < RADIX; p++) begin
      int pick = $urandom_range(0, 7);
      m_role[p]   = (pick == 0) ? DISABLED : (pick == 1) ? TERMINAL : (pick < 5) ? LOCAL : GLOBAL;
      m_usable[p] = $urandom_range(0, 7) != 0;
      m_off[p]    = $urandom_range(0, 7) == 0;
    end
  endtask

  function automatic bit [63:0] random_hdr();
    bit [9:0] group;
    bit [4:0] router;
    bit [4:0] term;
    bit [3:0] hops;
    bit nonmin;
    bit [1:0] phase;
    bit local_flag;
    bit [9:0] vgroup;
    bit epoch;
    group  = groups[$urandom_range(0, 7)];
    router = routers[$urandom_range(0, 3)];
    if ($urandom_range(0, 2) == 0) router = own_router;
    term = 5'($urandom_range(0, 31));
    hops = 4'($urandom_range(0, cfg_hop_limit));
    if ($urandom_range(0, 4) == 0) hops = 4'($urandom_range(0, 15));
    nonmin = $urandom_range(0, 1);
    phase = 2'($urandom_range(0, 2));
    local_flag = $urandom_range(0, 3) == 0;
    vgroup = groups[$urandom_range(0, 7)];
    if ($urandom_range(0, 3) == 0) vgroup = own_group;
    epoch = $urandom_range(0, 1);
    // a global input mostly sees packets that belong to this group
    if (m_role[PORT_ID] == GLOBAL && $urandom_range(0, 3) != 0) begin
      if (nonmin && phase == 1) vgroup = own_group;
      else group = own_group;
    end
    return make_hdr(group, router, term, phase, local_flag, nonmin, vgroup, epoch, hops);
  endfunction

  // after reset: lookups during the clear find nothing, the clear leaves zeros
  task automatic test_init();
    $display("test init");
    m_role[PORT_ID] = LOCAL;
    for (int p = 0; p < RADIX; p++) begin
      m_usable[p] = 1;
      m_off[p] = 0;
    end
    // an access in the first cycle after reset ends
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, 0, 0));
    expect_last("lookup in the first cycle after reset", 1, NOROUTE);
    tick();
    for (int i = 0; i < 200; i++) begin
      issue(random_hdr());
      tick();
    end
    while (!model_init_done()) tick();
    drain();
    bank_open(1);
    tick();
    read_entry(SEL_GROUP, 1, 0);
    tick();
    read_entry(SEL_GROUP, 1, GROUP_ENTRIES - 1);
    tick();
    for (int i = 0; i < 40; i++) begin
      read_entry(SEL_GROUP, 1, $urandom_range(0, GROUP_ENTRIES - 1));
      tick();
      read_entry(SEL_ROUTER, 1, $urandom_range(0, 31));
      tick();
      read_entry(SEL_TERMINAL, 1, $urandom_range(0, 31));
      tick();
    end
    bank_close(1);
    // bank 0 is active and empty
    for (int i = 0; i < 50; i++) begin
      bit [63:0] h = random_hdr();
      m_role[PORT_ID] = 2'($urandom_range(1, 2));
      h[RW_LSB+HOPS_LSB+:4] = 0;
      issue(h);
      expect_last("lookup of an empty table", 1, NOROUTE);
      tick();
    end
    drain();
  endtask

  // A read issued in the cycle right after a write of the same entry must return
  // the new entry, in every table and bank.
  task automatic write_then_read(bit bank);
    for (int i = 0; i < 16; i++) begin
      int index = groups[i%8];
      write_entry(SEL_GROUP, bank, index, random_group_entry());
      tick();
      read_entry(SEL_GROUP, bank, index);
      tick();
      write_entry(SEL_ROUTER, bank, i, {16'd0, random_router_entry()});
      tick();
      read_entry(SEL_ROUTER, bank, i);
      tick();
      write_entry(SEL_TERMINAL, bank, 31 - i, {37'd0, 7'($urandom)});
      tick();
      read_entry(SEL_TERMINAL, bank, 31 - i);
      tick();
    end
  endtask

  // every table kind written through the broadcast and read back, back to back
  task automatic test_tables();
    $display("test tables");
    bank_open(1);
    tick();
    write_entry(SEL_GROUP, 1, 0, random_group_entry());
    tick();
    write_entry(SEL_GROUP, 1, GROUP_ENTRIES - 1, random_group_entry());
    tick();
    program_bank(1);
    read_entry(SEL_GROUP, 1, 0);
    tick();
    read_entry(SEL_GROUP, 1, GROUP_ENTRIES - 1);
    tick();
    foreach (groups[g]) begin
      read_entry(SEL_GROUP, 1, groups[g]);
      tick();
    end
    for (int r = 0; r < LOCAL_ENTRIES; r++) begin
      read_entry(SEL_ROUTER, 1, r);
      tick();
      read_entry(SEL_TERMINAL, 1, r);
      tick();
    end
    write_then_read(1);
    bank_close(1);
    tick();
    bank_commit();
    tick();
    bank_open(0);
    tick();
    program_bank(0);
    write_then_read(0);
    bank_close(0);
    tick();
    drain();
  endtask

  // each own role and each candidate role under each escalation state
  task automatic test_roles_escalation();
    bit [1:0] own_roles[3] = '{TERMINAL, LOCAL, GLOBAL};
    $display("test roles and escalation");
    for (int p = 0; p < RADIX; p++) begin
      m_usable[p] = 1;
      m_off[p] = 0;
    end
    bank_open(!active_bank());
    tick();
    // group entry: one candidate of each role, plus a disabled one
    for (int p = 0; p < RADIX; p++) m_role[p] = LOCAL;
    m_role[1] = TERMINAL;
    m_role[2] = DISABLED;
    m_role[3] = GLOBAL;
    m_role[4] = LOCAL;
    m_role[PORT_ID] = LOCAL;
    drive_config();
    write_entry(SEL_GROUP, !active_bank(), groups[1], {
                gcand(4, 1), gcand(3, 1), gcand(2, 1), gcand(1, 1)});
    tick();
    write_entry(SEL_ROUTER, !active_bank(), routers[0], {
                16'd0, rcand(4, 1), rcand(3, 1), rcand(2, 1), rcand(1, 1)});
    tick();
    write_entry(SEL_TERMINAL, !active_bank(), 7, {37'd0, rcand(1, 1)});
    tick();
    write_entry(SEL_TERMINAL, !active_bank(), 8, {37'd0, rcand(4, 1)});
    tick();
    bank_close(!active_bank());
    tick();
    bank_commit();
    tick();
    foreach (own_roles[o]) begin
      for (int phase = 0; phase < 3; phase++) begin
        for (int flags = 0; flags < 4; flags++) begin
          bit local_flag = flags[0];
          bit nonmin = flags[1];
          for (int t = 0; t < 4; t++) begin
            bit [63:0] h;
            m_role[PORT_ID] = own_roles[o];
            case (t)
              0:
              h = make_hdr(groups[1], routers[0], 0, 2'(phase), local_flag, nonmin, own_group, 0,
                           0);
              1:
              h = make_hdr(own_group, routers[0], 0, 2'(phase), local_flag, nonmin, groups[1], 0,
                           0);
              2:
              h = make_hdr(own_group, own_router, 7, 2'(phase), local_flag, nonmin, groups[1], 0,
                           0);
              default:
              h = make_hdr(own_group, own_router, 8, 2'(phase), local_flag, nonmin, groups[2], 0,
                           0);
            endcase
            h[RW_LSB+EPOCH_BIT] = active_bank();
            issue(h);
            tick();
          end
        end
      end
    end
    // hand-worked cases
    m_role[PORT_ID] = LOCAL;
    issue(make_hdr(own_group, own_router, 7, 0, 0, 0, 0, active_bank(), 0));
    expect_last("terminal hop at the destination router", 0, NONE, 1);
    tick();
    issue(make_hdr(own_group, own_router, 8, 0, 1, 0, 0, active_bank(), 0));
    expect_last("terminal entry naming a local port after a local hop", 1, NOROUTE);
    tick();
    issue(make_hdr(own_group, routers[0], 3, 1, 1, 0, 0, active_bank(), 2));
    expect_last("minimal packet in phase 1 after a local hop, disabled port 2 counts", 1,
                DROP_DISABLED);
    tick();
    issue(make_hdr(own_group, routers[0], 3, 1, 0, 1, groups[1], active_bank(), 2));
    expect_last("non-minimal packet in phase 1 may take a global hop", 0, NONE);
    tick();
    drain();
  endtask

  // a packet over a local hop must take the one global port of its entry
  task automatic test_local_then_global();
    int global_port = 3;
    int local_ports[3] = '{4, 6, 7};
    $display("test local hop then global port");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    m_role[global_port] = GLOBAL;
    m_role[PORT_ID] = LOCAL;
    for (int position = 0; position < 4; position++) begin
      bit [43:0] e = '0;
      int next_local = 0;
      for (int k = 0; k < 4; k++) begin
        if (k == position) e[11*k+:11] = gcand(global_port, 1, 5);
        else e[11*k+:11] = gcand(local_ports[next_local++], 1);
      end
      bank_open(!active_bank());
      tick();
      write_entry(SEL_GROUP, !active_bank(), groups[2], e);
      tick();
      bank_close(!active_bank());
      tick();
      bank_commit();
      tick();
      for (int hash = 0; hash < 4; hash++) begin
        issue(hdr_with_hash(groups[2], routers[1], 2'(hash), 0, 1, 1));
        expect_last($sformatf("global port at slot %0d, hash %0d", position, hash), 0, NONE,
                    global_port);
        tick();
        // the same without the local flag follows the hash
        issue(hdr_with_hash(groups[2], routers[1], 2'(hash), 0, 0, 1));
        expect_last($sformatf("hash %0d picks its own slot", hash), 0, NONE, int'(e[11*hash+:6]));
        tick();
      end
    end
    drain();
  endtask

  // hop limit first, then misroute at a global input, then no route
  task automatic test_containment();
    $display("test containment");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    m_role[1] = TERMINAL;
    m_role[3] = GLOBAL;
    cfg_hop_limit = 5;
    bank_open(!active_bank());
    tick();
    write_entry(SEL_GROUP, !active_bank(), groups[3], {
                gcand(3, 1), gcand(3, 1), gcand(3, 1), gcand(3, 1)});
    tick();
    write_entry(SEL_GROUP, !active_bank(), groups[4], '0);
    tick();
    write_entry(SEL_ROUTER, !active_bank(), routers[2], {16'd0, {4{rcand(4, 1)}}});
    tick();
    write_entry(SEL_TERMINAL, !active_bank(), 3, {37'd0, rcand(1, 1)});
    tick();
    bank_close(!active_bank());
    tick();
    bank_commit();
    tick();

    m_role[PORT_ID] = GLOBAL;
    issue(make_hdr(groups[3], 0, 0, 1, 0, 0, 0, active_bank(), 6));
    expect_last("over the hop limit and misrouted", 1, HOPLIMIT);
    tick();
    issue(make_hdr(groups[3], 0, 0, 1, 0, 0, 0, active_bank(), 5));
    expect_last("at the hop limit, misrouted", 1, MISROUTE);
    tick();
    issue(make_hdr(groups[3], 0, 0, 1, 0, 0, 0, active_bank(), 6), 1);
    expect_last("re-route skips both checks", 1, NOROUTE);
    tick();
    issue(make_hdr(groups[3], 0, 0, 1, 0, 1, own_group, active_bank(), 2));
    expect_last("non-minimal in phase 1 in its Valiant group", 0, NONE, 3);
    tick();
    issue(make_hdr(groups[3], 0, 0, 0, 0, 1, own_group, active_bank(), 2));
    expect_last("non-minimal in phase 0 at a global input", 1, MISROUTE);
    tick();
    issue(make_hdr(own_group, routers[2], 0, 2, 0, 1, groups[3], active_bank(), 3));
    expect_last("non-minimal in phase 2 in its destination group", 0, NONE);
    tick();
    issue(make_hdr(groups[3], 0, 0, 1, 0, 1, groups[4], active_bank(), 2));
    expect_last("non-minimal in phase 1 in a third group", 1, MISROUTE);
    tick();

    // a Valiant packet whose first global hop lands in its destination group
    issue(make_hdr(own_group, own_router, 3, 1, 0, 1, groups[3], active_bank(), 1));
    expect_last("non-minimal in phase 1 at its destination router", 0, NONE, 1);
    tick();
    issue(make_hdr(own_group, routers[2], 0, 1, 0, 1, groups[4], active_bank(), 1));
    expect_last("non-minimal in phase 1 in its destination group", 0, NONE, 4);
    tick();
    m_role[PORT_ID] = LOCAL;
    issue(make_hdr(groups[3], 0, 0, 0, 1, 0, 0, active_bank(), 1));
    expect_last("misroute is not checked at a local input", 0, NONE, 3);
    tick();
    issue(make_hdr(groups[4], 0, 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("empty group entry", 1, NOROUTE);
    tick();
    m_usable[3] = 0;
    issue(make_hdr(groups[3], 0, 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("only candidate unusable", 1, NOROUTE);
    tick();
    m_usable[3] = 1;
    m_role[3]   = DISABLED;
    issue(make_hdr(groups[3], 0, 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("only candidate disabled", 1, DROP_DISABLED);
    tick();
    m_role[3] = GLOBAL;
    for (int limit = 0; limit < 16; limit += 5) begin
      cfg_hop_limit = 4'(limit);
      for (int hops = 0; hops < 16; hops++) begin
        issue(make_hdr(groups[3], 0, 0, 0, 0, 0, 0, active_bank(), 4'(hops)));
        tick();
      end
    end
    cfg_hop_limit = 5;
    drain();
  endtask

  // DROP_DISABLED against DROP_NOROUTE: only candidates that escalation allows count,
  // whether their port is switched off or only down, and a disabled role always counts
  task automatic test_switched_off();
    bit [10:0] beyond = (RADIX < 64) ? gcand(RADIX, 1) : gcand(0, 0);
    $display("test switched-off candidates");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    m_role[1] = TERMINAL;
    m_role[2] = DISABLED;
    m_role[3] = GLOBAL;
    m_role[PORT_ID] = LOCAL;
    bank_open(!active_bank());
    tick();
    write_entry(SEL_ROUTER, !active_bank(), routers[3], {
                16'd0, rcand(0, 0), rcand(0, 0), rcand(1, 1), rcand(4, 1)});
    tick();
    write_entry(SEL_ROUTER, !active_bank(), routers[1], {
                16'd0, rcand(2, 1), rcand(7, 0), rcand(6, 1), rcand(4, 1)});
    tick();
    write_entry(SEL_GROUP, !active_bank(), groups[6], {gcand(0, 0), beyond, gcand(4, 1), gcand(3, 1)});
    tick();
    write_entry(SEL_TERMINAL, !active_bank(), 9, {37'd0, rcand(1, 1)});
    tick();
    bank_close(!active_bank());
    tick();
    bank_commit();
    tick();

    // a local port switched off beside a terminal port of another router
    m_off[4] = 1;
    issue(make_hdr(own_group, routers[3], 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("switched-off port beside one escalation rules out", 1, DROP_DISABLED);
    tick();
    issue(make_hdr(own_group, routers[3], 0, 0, 0, 0, 0, active_bank(), 1), 1);
    expect_last("the same as a re-route", 1, DROP_DISABLED);
    tick();
    issue(make_hdr(own_group, routers[3], 0, 0, 0, 0, 0, active_bank(), 15), 1);
    expect_last("re-route over the hop limit", 1, DROP_DISABLED);
    tick();
    issue(make_hdr(own_group, routers[3], 0, 0, 1, 0, 0, active_bank(), 1));
    expect_last("switched-off port that escalation rules out", 1, NOROUTE);
    tick();
    m_off[4] = 0;
    m_usable[4] = 0;
    issue(make_hdr(own_group, routers[3], 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("local port only down", 1, NOROUTE);
    tick();

    // switched off, down, invalid and disabled side by side
    m_off[4] = 1;
    m_usable[6] = 0;
    issue(make_hdr(own_group, routers[1], 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("switched-off port beside one only down", 1, NOROUTE);
    tick();
    m_usable[6] = 1;
    issue(make_hdr(own_group, routers[1], 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("the one left usable", 0, NONE, 6);
    tick();
    m_off[6] = 1;
    issue(make_hdr(own_group, routers[1], 0, 0, 0, 0, 0, active_bank(), 1));
    expect_last("every allowed candidate switched off", 1, DROP_DISABLED);
    tick();

    // a global port under escalation, with a port number beyond RADIX beside it
    m_off[3] = 1;
    m_off[4] = 0;
    m_usable[4] = 1;
    issue(make_hdr(groups[6], 0, 0, 0, 1, 0, 0, active_bank(), 1));
    expect_last("switched-off global port after a local hop", 1, DROP_DISABLED);
    tick();
    issue(make_hdr(groups[6], 0, 0, 1, 1, 0, 0, active_bank(), 2));
    expect_last("switched-off global port that escalation rules out", 1, NOROUTE);
    tick();

    // terminal port at its own router
    m_off[1] = 1;
    issue(make_hdr(own_group, own_router, 9, 0, 0, 0, 0, active_bank(), 1));
    expect_last("switched-off terminal port", 1, DROP_DISABLED);
    tick();
    m_off[1] = 0;
    m_usable[1] = 0;
    issue(make_hdr(own_group, own_router, 9, 0, 0, 0, 0, active_bank(), 1));
    expect_last("terminal port only down", 1, NOROUTE);
    tick();
    drain();
  endtask

  // headers naming an open bank, at each input role
  task automatic test_restamp();
    bit open_bank;
    $display("test restamp");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    open_bank = !active_bank();
    bank_open(open_bank);
    tick();
    m_role[PORT_ID] = LOCAL;
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, open_bank, 0));
    expect_last("epoch names the open bank", -1, NONE, -1, active_bank(), 1);
    tick();
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, open_bank, 0), 1);
    expect_last("re-route naming the open bank", -1, NONE, -1, active_bank(), 0);
    tick();
    m_role[PORT_ID] = TERMINAL;
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, open_bank, 0));
    expect_last("terminal input", -1, NONE, -1, active_bank(), 0);
    tick();
    m_role[PORT_ID] = GLOBAL;
    for (int i = 0; i < 20; i++) begin
      issue(make_hdr(own_group, routers[i%4], 0, 1, 0, 0, 0, $urandom_range(0, 1), 1));
      tick();
    end
    // the open takes effect between two back-to-back headers
    bank_close(open_bank);
    m_role[PORT_ID] = LOCAL;
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, open_bank, 0));
    expect_last("standby epoch bank keeps its epoch", -1, NONE, -1, open_bank, 0);
    tick();
    bank_open(open_bank);
    issue(make_hdr(groups[1], 0, 0, 0, 0, 0, 0, open_bank, 0));
    expect_last("next header after the open", -1, NONE, -1, active_bank(), 1);
    tick();
    bank_close(open_bank);
    tick();
    drain();
  endtask

  // a commit between two back-to-back headers from a terminal input
  task automatic test_commit();
    bit first_bank;
    $display("test commit between headers");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    m_role[PORT_ID] = TERMINAL;
    first_bank = !active_bank();
    bank_open(first_bank);
    tick();
    write_entry(SEL_GROUP, first_bank, groups[5], {4{gcand(7, 1)}});
    tick();
    bank_close(first_bank);
    tick();
    bank_commit();
    tick();
    bank_open(!first_bank);
    tick();
    write_entry(SEL_GROUP, !first_bank, groups[5], {4{gcand(6, 1)}});
    tick();
    bank_close(!first_bank);
    tick();
    issue(make_hdr(groups[5], 0, 0, 0, 0, 0, 0, 0, 0));
    expect_last("header before the commit", 0, NONE, 7, first_bank, 0);
    tick();
    bank_commit();
    issue(make_hdr(groups[5], 0, 0, 0, 0, 0, 0, 0, 0));
    expect_last("header after the commit", 0, NONE, 6, !first_bank, 0);
    tick();
    drain();
  endtask

  function automatic bit [63:0] with_class(bit [63:0] h, bit [1:0] traffic_class, bit epoch);
    h[21:20] = traffic_class;
    h[RW_LSB+EPOCH_BIT] = epoch;
    return h;
  endfunction

  // The bank check on entries written by hand into both banks. Bank x is written first
  // and committed, bank y is written second and stays standby. Each case runs with
  // the header's epoch naming either bank, and the model's same bit must match the
  // value worked out here.
  task automatic test_bank_check();
    bit x;
    bit y;
    bit [63:0] h;
    bit [3:0] limit;
    $display("test bank check");
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    m_role[1] = TERMINAL;
    m_role[3] = GLOBAL;
    m_role[PORT_ID] = LOCAL;
    for (int b = 0; b < 2; b++) if (m_bank_state[b] == OPEN) bank_close(b);

    // groups[1] differs only in candidate 2, groups[2] has a candidate in bank x only,
    // groups[3] has none in either bank, and the router and terminal entries are equal
    x = !active_bank();
    y = !x;
    bank_open(x);
    tick();
    write_entry(SEL_GROUP, x, groups[1], {gcand(8, 1), gcand(7, 1), gcand(6, 1, 3), gcand(4, 1)});
    tick();
    write_entry(SEL_GROUP, x, groups[2], {gcand(0, 0), gcand(0, 0), gcand(0, 0), gcand(4, 1)});
    tick();
    write_entry(SEL_GROUP, x, groups[3], {gcand(4, 0), gcand(6, 0), gcand(7, 0), gcand(8, 0)});
    tick();
    write_entry(SEL_ROUTER, x, routers[0], {
                16'd0, rcand(9, 1), rcand(8, 1), rcand(7, 1), rcand(6, 1)});
    tick();
    write_entry(SEL_TERMINAL, x, 7, {37'd0, rcand(1, 1)});
    tick();
    bank_close(x);
    tick();
    bank_commit();
    tick();
    bank_open(y);
    tick();
    write_entry(SEL_GROUP, y, groups[1], {gcand(8, 1), gcand(9, 1), gcand(6, 1, 7), gcand(4, 1)});
    tick();
    write_entry(SEL_GROUP, y, groups[2], {gcand(0, 0), gcand(0, 0), gcand(0, 0), gcand(4, 0)});
    tick();
    write_entry(SEL_GROUP, y, groups[3], {gcand(4, 0), gcand(6, 0), gcand(7, 0), gcand(8, 0)});
    tick();
    write_entry(SEL_ROUTER, y, routers[0], {
                16'd0, rcand(9, 1), rcand(8, 1), rcand(7, 1), rcand(6, 1)});
    tick();
    write_entry(SEL_TERMINAL, y, 7, {37'd0, rcand(1, 1)});
    tick();
    bank_close(y);
    tick();

    // a local input, epoch x (active) and epoch y (standby), back to back
    for (int i = 0; i < 2; i++) begin
      bit epoch = (i == 0) ? x : y;
      h = with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, epoch);
      issue(h);
      expect_last("group entries differing only in a candidate not chosen", 0, NONE, 4, epoch, 0, 1);
      tick();
      issue(h, 1);
      expect_last("the same as a re-route", 0, NONE, 4, epoch, 0, 1);
      tick();
      issue(with_class(h, 1, epoch));
      expect_last("class 1 is not checked", 0, NONE, 4, epoch, 0, 0);
      tick();
      issue(with_class(hdr_with_hash(groups[1], routers[1], 1, 0, 0, 1), 0, epoch));
      expect_last("candidate 1 differs in its slot only", 0, NONE, 6, epoch, 0, 1);
      tick();
      issue(with_class(hdr_with_hash(groups[1], routers[1], 2, 0, 0, 1), 0, epoch));
      expect_last("candidate 2 differs between the banks", 0, NONE, (epoch == x) ? 7 : 9, epoch, 0,
                  0);
      tick();
      issue(with_class(hdr_with_hash(groups[2], routers[1], 3, 0, 0, 1), 0, epoch));
      if (epoch == x) expect_last("only this bank finds a candidate", 0, NONE, 4, epoch, 0, 1);
      else expect_last("only the other bank finds a candidate", 1, NOROUTE, -1, epoch, 0, 1);
      tick();
      issue(with_class(hdr_with_hash(groups[3], routers[1], 1, 0, 0, 1), 0, epoch));
      expect_last("neither bank finds a candidate", 1, NOROUTE, -1, epoch, 0, 1);
      tick();
      issue(with_class(hdr_with_hash(groups[3], routers[1], 1, 0, 0, 1), 1, epoch));
      expect_last("a class 1 drop", 1, NOROUTE, -1, epoch, 0, 1);
      tick();
      issue(with_class(hdr_with_hash(own_group, routers[0], 2, 0, 0, 1), 0, epoch));
      expect_last("equal router entries", 0, NONE, 8, epoch, 0, 1);
      tick();
      issue(with_class(make_hdr(own_group, own_router, 7, 0, 0, 0, 0, 0, 1), 0, epoch));
      expect_last("equal terminal entries", 0, NONE, 1, epoch, 0, 1);
      tick();
    end

    // the legal filter acts on both banks alike
    m_usable[4] = 0;
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, y));
    expect_last("hash slot down in both banks, next one equal", 0, NONE, 6, y, 0, 1);
    tick();
    m_usable[6] = 0;
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, x));
    expect_last("two slots down, the choice falls on the one that differs", 0, NONE, 7, x, 0, 0);
    tick();
    m_usable[4] = 1;
    m_usable[6] = 1;

    // a global input, routed inside the group
    m_role[PORT_ID] = GLOBAL;
    issue(with_class(hdr_with_hash(own_group, routers[0], 1, 1, 0, 1), 0, y));
    expect_last("global input, equal router entries", 0, NONE, 7, y, 0, 1);
    tick();

    // a terminal input is never checked
    m_role[PORT_ID] = TERMINAL;
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, y));
    expect_last("terminal input", 0, NONE, 4, x, 0, 0);
    tick();
    issue(with_class(hdr_with_hash(own_group, routers[0], 3, 0, 0, 1), 0, x));
    expect_last("terminal input, equal router entries", 0, NONE, 9, x, 0, 0);
    tick();
    limit = cfg_hop_limit;
    cfg_hop_limit = 4;
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 5), 0, y));
    expect_last("hop limit drop from a terminal input", 1, HOPLIMIT, -1, -1, 0, 1);
    tick();
    cfg_hop_limit = limit;

    // the other bank open: no check, whether the epoch names the open bank or not
    m_role[PORT_ID] = LOCAL;
    bank_open(y);
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, x));
    expect_last("other bank open", 0, NONE, 4, x, 0, 0);
    tick();
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, y));
    expect_last("re-stamped header", 0, NONE, 4, x, 1, 0);
    tick();
    bank_close(y);
    issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, y));
    expect_last("bank closed in the cycle of the header", 0, NONE, 4, y, 0, 1);
    tick();

    // An alternating stream of epochs to one destination, with a commit in the middle.
    // The check reads the active bank on every other header, so the prefetch must
    // move away from the lookup's half.
    for (int i = 0; i < 64; i++) begin
      if (i == 32) bank_commit();
      issue(with_class(hdr_with_hash(groups[1], routers[1], 0, 0, 0, 1), 0, i % 2));
      expect_last("alternating epochs", 0, NONE, 4, i % 2, 0, 1);
      tick();
    end
    drain();
  endtask

  // an entry of the bank being written, related to the other bank's entry
  function automatic bit [43:0] related_entry(bit [1:0] sel, bit [43:0] other);
    int pick = $urandom_range(0, 2);
    int k = $urandom_range(0, 3);
    bit [43:0] e = other;
    if (pick == 2) begin
      case (sel)
        SEL_GROUP: e = random_group_entry();
        SEL_ROUTER: e = {16'd0, random_router_entry()};
        default: e = {37'd0, rcand(random_port(), $urandom_range(0, 3) != 0)};
      endcase
    end else if (pick == 1) begin
      case (sel)
        SEL_GROUP: e[11*k+:11] = gcand(random_port(), $urandom_range(0, 3) != 0, k);
        SEL_ROUTER: e[7*k+:7] = rcand(random_port(), $urandom_range(0, 3) != 0);
        default: e[6:0] = rcand(random_port(), $urandom_range(0, 1));
      endcase
    end
    return e;
  endfunction

  function automatic bit [43:0] model_entry(bit [1:0] sel, bit bank, int index);
    case (sel)
      SEL_GROUP: return m_group[bank][index];
      SEL_ROUTER: return {16'd0, m_router[bank][index]};
      default: return {37'd0, m_term[bank][index]};
    endcase
  endfunction

  task automatic write_related(bit [1:0] sel, bit bank, int index);
    write_entry(sel, bank, index, related_entry(sel, model_entry(sel, !bank, index)));
  endtask

  // Random traffic, mostly class 0 with either epoch, on banks whose entries are equal,
  // differ in one candidate or are unrelated, each a third of the time. Rewrites of the
  // open bank keep that mix.
  task automatic test_random_banks(int cycles);
    bit open_bank;
    $display("test random on related banks, %0d cycles", cycles);
    random_roles();
    for (int b = 0; b < 2; b++) if (m_bank_state[b] == OPEN) bank_close(b);
    for (int pass = 0; pass < 2; pass++) begin
      open_bank = !active_bank();
      bank_open(open_bank);
      tick();
      foreach (groups[g]) begin
        write_related(SEL_GROUP, open_bank, groups[g]);
        tick();
      end
      for (int r = 0; r < LOCAL_ENTRIES; r++) begin
        write_related(SEL_ROUTER, open_bank, r);
        tick();
        write_related(SEL_TERMINAL, open_bank, r);
        tick();
      end
      bank_close(open_bank);
      tick();
      if (pass == 0) bank_commit();
      tick();
    end
    for (int c = 0; c < cycles; c++) begin
      int pick = $urandom_range(0, 999);
      if (pick < 10) begin
        random_roles();
      end else if (pick < 60) begin
        int p = $urandom_range(0, RADIX - 1);
        m_usable[p] = !m_usable[p];
      end
      if (m_bank_state[0] != OPEN && m_bank_state[1] != OPEN) begin
        if (pick >= 995) bank_open(!active_bank());
        else if (pick >= 990) bank_commit();
      end else begin
        int kind = $urandom_range(0, 9);
        open_bank = (m_bank_state[1] == OPEN);
        if (kind < 4) write_related(SEL_GROUP, open_bank, groups[$urandom_range(0, 7)]);
        else if (kind < 6) write_related(SEL_ROUTER, open_bank, $urandom_range(0, 31));
        else if (kind < 8) write_related(SEL_TERMINAL, open_bank, $urandom_range(0, 31));
        else if ($urandom_range(0, 2) == 0) bank_close(open_bank);
      end
      if ($urandom_range(0, 9) != 0) begin
        bit [63:0] h = random_hdr();
        if ($urandom_range(0, 3) != 0) h[21:20] = 0;
        issue(h, $urandom_range(0, 9) == 0);
      end
      tick();
    end
    drain();
  endtask

  // everything at once, a header in almost every cycle
  task automatic test_random(int cycles);
    $display("test random, %0d cycles", cycles);
    random_roles();
    for (int c = 0; c < cycles; c++) begin
      int pick = $urandom_range(0, 999);
      if (pick < 20) begin
        random_roles();
      end else if (pick < 40) begin
        int p = $urandom_range(0, RADIX - 1);
        m_usable[p] = !m_usable[p];
        lnk_version = lnk_version + 1;
      end else if (pick < 45) begin
        cfg_hop_limit = 4'($urandom_range(2, 15));
      end
      // bank sequence: open the standby bank, rewrite some entries, close, commit
      if (m_bank_state[0] != OPEN && m_bank_state[1] != OPEN) begin
        if (pick >= 990) bank_open(!active_bank());
        else if (pick >= 980) bank_commit();
      end else begin
        bit open_bank = (m_bank_state[1] == OPEN);
        int kind = $urandom_range(0, 9);
        if (kind < 5) begin
          write_entry(SEL_GROUP, open_bank, groups[$urandom_range(0, 7)], random_group_entry());
        end else if (kind < 7) begin
          write_entry(SEL_ROUTER, open_bank, $urandom_range(0, 31), {16'd0, random_router_entry()});
        end else if (kind < 8) begin
          write_entry(SEL_TERMINAL, open_bank, $urandom_range(0, 31), {
                      37'd0, rcand($urandom_range(0, 63), $urandom_range(0, 3) != 0)});
        end else if (kind < 9) begin
          read_entry(2'($urandom_range(0, 2)), open_bank, $urandom_range(0, 31));
        end else if ($urandom_range(0, 3) == 0) begin
          bank_close(open_bank);
        end
      end
      if ($urandom_range(0, 9) != 0) issue(random_hdr(), $urandom_range(0, 9) == 0);
      tick();
    end
    drain();
  endtask

  // a reset with headers in the pipeline
  task automatic test_reset();
    $display("test reset under traffic");
    random_roles();
    for (int i = 0; i < 5; i++) begin
      issue(random_hdr());
      tick();
    end
    issue(random_hdr());
    reset_router(3);
    test_init();
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_route RADIX %0d PORT_ID %0d seed %0d", RADIX, PORT_ID, seed);

    errors = 0;
    own_group = 10'($urandom_range(0, 1023));
    own_router = 5'($urandom_range(0, 31));
    groups[0] = own_group;
    for (int g = 1; g < 8; g++) groups[g] = own_group ^ 10'(g * 37);
    for (int r = 0; r < 4; r++) routers[r] = own_router ^ 5'(r + 1);
    cfg_own_group = own_group;
    cfg_own_router = own_router;
    cfg_hop_limit = 5;
    lnk_version = 0;
    inp_rte_hdr_s1 = '0;
    cfg_tbl_wr_sel = 0;
    cfg_tbl_wr_bank = 0;
    cfg_tbl_wr_index = 0;
    cfg_tbl_wr_data = 0;
    cfg_tbl_rd_sel = 0;
    cfg_tbl_rd_bank = 0;
    cfg_tbl_rd_index = 0;
    inp_rte_reroute_s1 = 0;
    for (int p = 0; p < RADIX; p++) begin
      m_role[p]   = LOCAL;
      m_usable[p] = 1;
      m_off[p]    = 0;
    end
    reset_router(4);

    test_init();
    test_tables();
    test_roles_escalation();
    test_local_then_global();
    test_containment();
    test_switched_off();
    test_restamp();
    test_commit();
    test_random(20000);
    test_reset();
    test_tables();
    test_random(5000);
    test_bank_check();
    test_random_banks(20000);

    $display(
        "results %0d: forwarded %0d, no route %0d, disabled %0d, misroute %0d, hop limit %0d",
        results_checked, forwarded, dropped[NOROUTE], dropped[DROP_DISABLED], dropped[MISROUTE],
        dropped[HOPLIMIT]);
    $display("restamps %0d, read-backs %0d, hand-worked results %0d", restamps, reads_checked,
             hand_checked);
    $display("bank checks %0d: bank-free %0d, of which forwarded %0d, bank-bound %0d", checks,
             checks_same, checks_same_found, checks_bound);
    $display("bank-bound forwards %0d, of which checked %0d", bound_forwarded, checks_bound);
    if (forwarded == 0 || dropped[NOROUTE] == 0 || dropped[DROP_DISABLED] == 0 ||
        dropped[MISROUTE] == 0 ||
        dropped[HOPLIMIT] == 0 || restamps == 0 || reads_checked == 0 ||
        checks_same_found == 0 || checks_bound == 0 || bound_forwarded == checks_bound) begin
      error("a result kind was never seen");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
