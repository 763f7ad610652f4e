// Top-level tests, included in rvr_tb_top

localparam integer OWN_GROUP = 37;
localparam integer OWN_ROUTER = 9;
localparam integer QUIET_CYCLES = 2200;
localparam integer STALL_LIMIT = 256;

int role_of[RADIX];
int term_ports[$];
int local_ports[$];
int global_ports[$];
int active_ports[$];
bit [19:0] direct_dest[RADIX];
int remote_groups[$];
bit traffic_on;
bit all_active;
bit restamp_exact = 1;
int overflow_port = -1;
int flit_idle;
bit order_flow;
bit write_peer_pools;
int role_plan[$];

always @(posedge clk) begin
  if (in_flit_valid != '0 || out_flit_valid != '0) flit_idle <= 0;
  else flit_idle <= flit_idle + 1;
end

// ---------------------------------------------------------------- setup

task automatic reset_router(int cycles = 12);
  #0.3 rst_n = 0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  // an access in the first cycle after release must complete
  ut.rd_expect(REG_ID, ID_VALUE, '1, "first access after reset");
endtask

// roles spread over every tile row and column
function automatic void plan_roles();
  int pattern[4] = '{ROLE_TERMINAL, ROLE_LOCAL, ROLE_GLOBAL, ROLE_TERMINAL};
  term_ports.delete();
  local_ports.delete();
  global_ports.delete();
  active_ports.delete();
  for (int p = 0; p < RADIX; p++) begin
    role_of[p] = pattern[p%4];
    if (RADIX >= 16 && p == RADIX - 1 && !all_active) role_of[p] = ROLE_DISABLED;
    if (role_plan.size() == RADIX) role_of[p] = role_plan[p];
    case (role_of[p])
      ROLE_TERMINAL: term_ports.push_back(p);
      ROLE_LOCAL: local_ports.push_back(p);
      ROLE_GLOBAL: global_ports.push_back(p);
      default: ;
    endcase
    if (role_of[p] != ROLE_DISABLED) active_ports.push_back(p);
  end
endfunction

function automatic int router_of_local(int j);
  return j < OWN_ROUTER ? j : j + 1;
endfunction

function automatic int group_of_global(int k);
  return (OWN_GROUP + 1 + k) % GROUPS;
endfunction

function automatic logic [TBL_DATA_BITS-1:0] group_entry(int ports[$]);
  logic [TBL_DATA_BITS-1:0] e = '0;
  for (int k = 0; k < ports.size() && k < CANDIDATES; k++) begin
    e[GCAND_BITS*k+GCAND_PORT_LSB+:PORT_ID_BITS] = ports[k];
    e[GCAND_BITS*k+GCAND_SLOT_LSB+:SLOT_BITS] = $urandom_range(GLOBAL_SLOTS - 1);
    e[GCAND_BITS*k+GCAND_VALID_BIT] = 1;
  end
  return e;
endfunction

function automatic logic [TBL_DATA_BITS-1:0] router_entry(int ports[$]);
  logic [TBL_DATA_BITS-1:0] e = '0;
  for (int k = 0; k < ports.size() && k < CANDIDATES; k++) begin
    e[RCAND_BITS*k+:PORT_ID_BITS]   = ports[k];
    e[RCAND_BITS*k+RCAND_VALID_BIT] = 1;
  end
  return e;
endfunction

function automatic int pick(int from[$]);
  return from[$urandom_range(from.size()-1)];
endfunction

// Table contents: every output is the first candidate of one destination.
// With multi set, entries get up to three more candidates, some of which
// the legality filter must remove.
logic [TBL_DATA_BITS-1:0] plan_term[TERMINALS];
logic [TBL_DATA_BITS-1:0] plan_router[ROUTERS];
logic [TBL_DATA_BITS-1:0] plan_group[$];

function automatic void plan_tables(bit multi);
  int c[$];
  plan_group.delete();
  remote_groups.delete();
  for (int t = 0; t < TERMINALS; t++) begin
    plan_term[t] = '0;
    if (t < term_ports.size()) begin
      c = '{term_ports[t]};
      plan_term[t] = router_entry(c);
      direct_dest[term_ports[t]] = make_dest(OWN_GROUP, OWN_ROUTER, t);
    end
  end
  for (int r = 0; r < ROUTERS; r++) plan_router[r] = '0;
  foreach (local_ports[j]) begin
    int r = router_of_local(j);
    if (r >= ROUTERS) continue;
    c = '{local_ports[j]};
    if (multi) begin
      int extra = $urandom_range(3);
      for (int k = 0; k < extra; k++)
      case ($urandom_range(
          9
      ))
        0: c.push_back(RADIX - 1);  // disabled at radix 16 and up
        1: c.push_back(pick(term_ports));  // terminal hop to another router
        2, 3: c.push_back(pick(global_ports));
        default: c.push_back(pick(local_ports));
      endcase
    end
    plan_router[r] = router_entry(c);
    direct_dest[local_ports[j]] = make_dest(OWN_GROUP, r, 0);
  end
  foreach (global_ports[k]) begin
    c = '{global_ports[k]};
    if (multi) begin
      int extra = $urandom_range(3);
      for (int i = 0; i < extra; i++)
      case ($urandom_range(
          7
      ))
        0: c.push_back(RADIX - 1);
        1, 2: c.push_back(pick(local_ports));
        default: c.push_back(pick(global_ports));
      endcase
    end
    plan_group.push_back(group_entry(c));
    remote_groups.push_back(group_of_global(k));
    direct_dest[global_ports[k]] = make_dest(group_of_global(k), 0, 0);
  end
endfunction

// both banks get the plan: bank 1 first, committed, then bank 0 as standby
task automatic write_tables();
  int sel[$];
  int index[$];
  logic [TBL_DATA_BITS-1:0] data[$];
  for (int t = 0; t < TERMINALS; t++)
    if (plan_term[t] != '0) begin
      sel.push_back(TBL_TERMINAL);
      index.push_back(t);
      data.push_back(plan_term[t]);
    end
  for (int r = 0; r < ROUTERS; r++)
    if (plan_router[r] != '0) begin
      sel.push_back(TBL_ROUTER);
      index.push_back(r);
      data.push_back(plan_router[r]);
    end
  foreach (plan_group[k]) begin
    sel.push_back(TBL_GROUP);
    index.push_back(remote_groups[k]);
    data.push_back(plan_group[k]);
  end
  for (int round = 0; round < 2; round++) begin
    int bank = 1 - round;
    ut.bank_cmd(BANK_CMD_OPEN, bank);
    foreach (sel[i]) ut.tbl_write(sel[i], bank, index[i], data[i]);
    ut.bank_cmd(BANK_CMD_CLOSE, bank);
    if (round == 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  end
endtask

task automatic wait_links(int limit = 3000);
  for (int i = 0; i < limit; i++) begin
    bit all = 1;
    foreach (active_ports[k]) begin
      rvr_link_ctl c = port_ctl(active_ports[k]);
      int held = c.tx_shr;
      for (int v = 0; v < VCS; v++) held += c.tx_rsv[v];
      if (!c.up || held != BUF_FLITS) all = 0;
    end
    if (all) return;
    @(posedge clk);
  end
  tb_error("links did not come up with every credit advertised");
endtask

// Software bring-up: identity, roles, both table banks, then the links.
task automatic setup(bit multi);
  ut.wait_init_done();
  ut.check_bank_status();
  ut.set_own(OWN_GROUP, OWN_ROUTER);
  plan_roles();
  plan_tables(multi);
  if (order_flow) plan_flow();
  for (int p = 0; p < RADIX; p++) ut.port_cfg(p, role_of[p], 1, 0, p % GLOBAL_SLOTS);
  // the link models have this build's buffer with every VC reserved
  if (write_peer_pools)
    for (int p = 0; p < RADIX; p++)
      ut.wr(ut.port_reg(p, PREG_DS_POOL), 32'h0FFF_0000 | 32'(BUF_FLITS - VCS * MAX_PKT));
  write_tables();
  ut.check_bank_status();
  foreach (active_ports[k]) ut.set_link_en(active_ports[k], 1);
  wait_links();
endtask

// ---------------------------------------------------------------- traffic

// A packet for the destination of out_port (-1 any). Inputs from other
// routers carry a Valiant routing word that makes every next hop legal.
function automatic rvr_packet gen_packet(int src, int out_port = -1, int len = 0, int cls = -1);
  bit [19:0] dest;
  bit [31:0] rw = '0;
  if (out_port < 0) out_port = pick(active_ports);
  dest = direct_dest[out_port];
  case (role_of[out_port])
    ROLE_LOCAL: dest[HDR_TERM_LSB+:HDR_TERM_BITS] = $urandom;
    ROLE_GLOBAL: begin
      dest[HDR_TERM_LSB+:HDR_TERM_BITS] = $urandom;
      dest[HDR_ROUTER_LSB+:HDR_ROUTER_BITS] = $urandom;
    end
    default: ;
  endcase
  if (len == 0) len = $urandom_range(1, MAX_PKT);
  if (cls < 0) cls = $urandom_range(CLASSES - 1);
  if (role_of[src] != ROLE_TERMINAL)
    rw = make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, $urandom_range(1, 3));
  return sb.make(src, cls * LEVELS + $urandom_range(LEVELS - 1), cls, len, dest, rw);
endfunction

// delays: 0 short, 1 mixed, 2 mixed with the full 100 m round trip
task automatic randomize_links(int delays);
  foreach (active_ports[k]) begin
    rvr_link_ctl c = port_ctl(active_ports[k]);
    case (delays == 0 ? 7 : $urandom_range(
        7
    ))
      0: c.crd_delay = 0;
      1: c.crd_delay = 1;
      2: c.crd_delay = 3;
      3: c.crd_delay = 17;
      4: c.crd_delay = 64;
      5: c.crd_delay = delays == 2 ? 513 : 9;
      default: c.crd_delay = $urandom_range(0, 12);
    endcase
    c.in_crd_delay = $urandom_range(0, 4);
    c.gap_pct = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(10, 70);
    c.interleave = $urandom_range(3) != 0;
  end
endtask

task automatic calm_links();
  foreach (active_ports[k]) begin
    rvr_link_ctl c = port_ctl(active_ports[k]);
    c.crd_delay = 0;
    c.in_crd_delay = 0;
    c.gap_pct = 0;
    c.interleave = 1;
  end
endtask

task automatic inject_random(int per_port);
  foreach (active_ports[k])
    for (int i = 0; i < per_port; i++) port_ctl(active_ports[k]).send(gen_packet(active_ports[k]));
endtask

// keeps every input near a target load until traffic_on clears
task automatic background_traffic(int load_pct);
  while (traffic_on) begin
    foreach (active_ports[k]) begin
      rvr_link_ctl c = port_ctl(active_ports[k]);
      if (c.up && c.queued() < 2 && $urandom_range(99) < load_pct)
        c.send(gen_packet(active_ports[k]));
    end
    @(posedge clk);
  end
endtask

function automatic bit links_busy();
  for (int p = 0; p < RADIX; p++) begin
    rvr_link_ctl c = port_ctl(p);
    if (c.queued() + c.tx_active + c.rx_active > 0) return 1;
  end
  return 0;
endfunction

// wait until every packet has left and the pins were quiet long enough for
// the checker to look at the credits
task automatic drain(int limit = 400000);
  for (int i = 0; i < limit; i++) begin
    @(posedge clk);
    if (links_busy()) continue;
    if (flit_idle >= QUIET_CYCLES) return;
  end
  tb_error($sformatf(
           "not drained after %0d cycles, %0d packets still expected", limit, sb.outstanding()));
endtask

// ---------------------------------------------------------------- checks

// event totals against the model, then the credits at every link model
task automatic final_checks(bit exact_restamp, int skip_port);
  longint unsigned got[EVT_CODES];
  int expect_fixed[EVT_CODES];
  int flex;
  int lost;
  int codes[9] = '{
      EVT_DROP_CRC,
      EVT_DROP_OVERFLOW,
      EVT_DROP_MISROUTE,
      EVT_DROP_HOPLIMIT,
      EVT_STOMP_CRC,
      EVT_STOMP_ARRIVED,
      EVT_STOMP_FILL,
      EVT_FRAMING,
      EVT_RESTAMP
  };
  drain();
  ut.read_all_evt(got);
  sb.tally(expect_fixed, flex, lost);
  foreach (codes[i]) begin
    int e = codes[i];
    if (e == EVT_RESTAMP && !exact_restamp) continue;
    if (got[e] != longint'(expect_fixed[e]))
      tb_error($sformatf("EVT_TOTAL[%0d] = %0d, model expects %0d", e, got[e], expect_fixed[e]));
  end
  begin
    longint unsigned either = got[EVT_DROP_NOROUTE] + got[EVT_DROP_LINKDOWN] +
        got[EVT_DROP_DISABLED];
    longint unsigned most = expect_fixed[EVT_DROP_NOROUTE] + expect_fixed[EVT_DROP_LINKDOWN] +
        expect_fixed[EVT_DROP_DISABLED] + flex;
    if (either != most || got[EVT_DROP_NOROUTE] < longint'(expect_fixed[EVT_DROP_NOROUTE]) ||
        got[EVT_DROP_LINKDOWN] < longint'(expect_fixed[EVT_DROP_LINKDOWN]) ||
        got[EVT_DROP_DISABLED] < longint'(expect_fixed[EVT_DROP_DISABLED]))
      tb_error($sformatf(
               "DROP_NOROUTE %0d + DROP_LINKDOWN %0d + DROP_DISABLED %0d, model expects %0d no-route, %0d cut at an output, %0d disabled, %0d in all",
               got[EVT_DROP_NOROUTE],
               got[EVT_DROP_LINKDOWN],
               got[EVT_DROP_DISABLED],
               expect_fixed[EVT_DROP_NOROUTE],
               expect_fixed[EVT_DROP_LINKDOWN],
               expect_fixed[EVT_DROP_DISABLED],
               most
               ));
  end
  $display(
      "totals: crc %0d/%0d overflow %0d noroute %0d misroute %0d hoplimit %0d linkdown %0d stomp crc %0d arrived %0d fill %0d framing %0d restamp %0d reroute %0d",
      got[EVT_DROP_CRC], expect_fixed[EVT_DROP_CRC], got[EVT_DROP_OVERFLOW], got[EVT_DROP_NOROUTE],
      got[EVT_DROP_MISROUTE], got[EVT_DROP_HOPLIMIT], got[EVT_DROP_LINKDOWN], got[EVT_STOMP_CRC],
      got[EVT_STOMP_ARRIVED], got[EVT_STOMP_FILL], got[EVT_FRAMING], got[EVT_RESTAMP],
      got[EVT_REROUTE]);
  check_nonmin_total(got[EVT_NONMIN], got[EVT_REROUTE], flex);

  // every input credit back at its sender, every downstream buffer empty
  foreach (active_ports[k]) begin
    int p = active_ports[k];
    rvr_link_ctl c = port_ctl(p);
    int held = c.tx_shr;
    for (int v = 0; v < VCS; v++) held += c.tx_rsv[v];
    if (!c.up || p == skip_port) continue;
    if (held != BUF_FLITS)
      tb_error($sformatf(
               "port %0d: sender holds %0d credits at the end, buffer is %0d", p, held, BUF_FLITS));
    if (c.rx_outstanding != 0)
      tb_error($sformatf("port %0d: %0d downstream credits not returned", p, c.rx_outstanding));
  end
endtask

// ---------------------------------------------------------------- tests

// register steps run from a list, so each access has one call site
typedef struct {
  bit write;
  logic [15:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  logic [31:0] mask;
  logic [1:0] resp;
  string name;
} step_t;
step_t steps[$];

function automatic void step_rd(logic [15:0] addr, logic [31:0] expect_data, logic [31:0] mask = '1,
                                logic [1:0] resp = AXI_RESP_OKAY, string name = "");
  steps.push_back('{0, addr, expect_data, 4'hF, mask, resp, name});
endfunction

function automatic void step_wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                                logic [1:0] resp = AXI_RESP_OKAY);
  steps.push_back('{1, addr, data, strb, '1, resp, ""});
endfunction

task automatic run_steps();
  logic [31:0] data;
  foreach (steps[i]) begin
    step_t st = steps[i];
    if (st.write) ut.wr_strb(st.addr, st.data, st.strb, st.resp);
    else begin
      ut.rd(st.addr, data, st.resp);
      if (st.resp == AXI_RESP_OKAY && (data & st.mask) !== (st.data & st.mask))
        tb_error($sformatf("%s: read %h = %h, expected %h", st.name, st.addr, data, st.data));
      if (st.resp != AXI_RESP_OKAY && data !== '0)
        tb_error($sformatf("refused read %h returns %h, expected zero", st.addr, data));
    end
  end
  steps.delete();
endtask

task automatic test_regs();
  logic [TBL_DATA_BITS-1:0] entry;
  int bank_steps[$];
  int tsel[6] = '{TBL_GROUP, TBL_GROUP, TBL_ROUTER, TBL_ROUTER, TBL_TERMINAL, 3};
  int tbank[6] = '{0, 1, 1, 1, 1, 1};
  int tindex[6] = '{5, 1023, 31, 32, 7, 0};
  logic [TBL_DATA_BITS-1:0] tdata[6] = '{
      44'h123,
      44'hABC_DEF0_1234,
      44'h0FF_FFFF,
      44'h1,
      44'h45,
      44'h1
  };

  // reset values
  step_rd(REG_ID, ID_VALUE, '1, AXI_RESP_OKAY, "ID");
  step_rd(REG_BUILD, 32'(RADIX) | (32'(BUF_FLITS) << 8) | (32'(VCS) << 20), '1, AXI_RESP_OKAY,
          "BUILD");
  step_rd(REG_OWN_ID, 0, '1, AXI_RESP_OKAY, "OWN_ID");
  step_rd(REG_HOP_LIMIT, HOP_LIMIT_RESET, '1, AXI_RESP_OKAY, "HOP_LIMIT");
  step_rd(REG_QUIESCE_BOUND, QUIESCE_RESET, '1, AXI_RESP_OKAY, "QUIESCE_BOUND");
  step_rd(REG_CLASS_MODE, 0, '1, AXI_RESP_OKAY, "CLASS_MODE");
  step_rd(REG_CLASS_BIAS, 0, '1, AXI_RESP_OKAY, "CLASS_BIAS");
  step_rd(REG_IRQ_STATUS, 0, '1, AXI_RESP_OKAY, "IRQ_STATUS");
  step_rd(REG_IRQ_ENABLE, 0, '1, AXI_RESP_OKAY, "IRQ_ENABLE");
  step_rd(REG_ROUTE_VERSION, 0, '1, AXI_RESP_OKAY, "ROUTE_VERSION");
  step_rd(REG_BANK_STATUS, 32'h4, 32'hFF, AXI_RESP_OKAY, "BANK_STATUS");
  step_rd(REG_ERR_CAPTURE, 0, '1, AXI_RESP_OKAY, "ERR_CAPTURE");
  for (int p = 0; p < RADIX; p += (RADIX > 4 ? 5 : 1)) begin
    step_rd(ut.port_reg(p, PREG_CFG), 0, '1, AXI_RESP_OKAY, "PORT_CFG");
    step_rd(ut.port_reg(p, PREG_RSV_VC), 32'hFFF, '1, AXI_RESP_OKAY, "PORT_RSV_VC");
    step_rd(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_3210, '1, AXI_RESP_OKAY, "PORT_VC_MAP0");
    step_rd(ut.port_reg(p, PREG_VC_MAP1), 32'h0000_BA98, '1, AXI_RESP_OKAY, "PORT_VC_MAP1");
    step_rd(ut.port_reg(p, PREG_STATUS), 0, 32'hF000_FFFF, AXI_RESP_OKAY, "PORT_STATUS");
  end
  for (int e = 1; e < EVT_TOTALS; e++) begin
    step_rd(REG_EVT_BASE + 16'(8 * e), 0, '1, AXI_RESP_OKAY, "EVT_TOTAL low");
    step_rd(REG_EVT_BASE + 16'(8 * e + 4), 0, '1, AXI_RESP_OKAY, "EVT_TOTAL high");
  end

  // holes, read-only registers and ports above RADIX
  step_rd(16'h004C, 0, '1, AXI_RESP_DECERR);
  step_rd(16'h0800, 0, '1, AXI_RESP_DECERR);
  step_rd(ut.port_reg(0, 5'h1C), 0, '1, AXI_RESP_DECERR);
  if (RADIX < 64) step_rd(ut.port_reg(RADIX, PREG_CFG), 0, '1, AXI_RESP_DECERR);
  step_wr(REG_ID, 32'h1234_5678, 4'hF, AXI_RESP_DECERR);
  step_wr(16'h004C, 32'h1, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_BANK_STATUS, 32'h0, 4'hF, AXI_RESP_DECERR);
  step_wr(ut.port_reg(0, PREG_STATUS), 32'h7, 4'hF, AXI_RESP_DECERR);
  step_rd(REG_ID, ID_VALUE, '1, AXI_RESP_OKAY, "ID after write");

  // field widths and byte strobes
  step_wr(REG_HOP_LIMIT, '1);
  step_rd(REG_HOP_LIMIT, 32'hF, '1, AXI_RESP_OKAY, "HOP_LIMIT width");
  step_wr(REG_HOP_LIMIT, HOP_LIMIT_RESET);
  step_wr(REG_QUIESCE_BOUND, '1);
  step_rd(REG_QUIESCE_BOUND, 32'h1FF, '1, AXI_RESP_OKAY, "QUIESCE_BOUND width");
  step_wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  step_wr(REG_CLASS_MODE, '1, 4'hF, AXI_RESP_SLVERR);
  step_wr(REG_CLASS_MODE, 32'hFFFF_FFFC);
  step_rd(REG_CLASS_MODE, 32'hFC, '1, AXI_RESP_OKAY, "CLASS_MODE class 0 reads zero");
  step_wr(REG_CLASS_MODE, 0);
  step_wr(REG_OWN_ID, '1, 4'b0001);
  step_rd(REG_OWN_ID, 32'h0000_00FF, '1, AXI_RESP_OKAY, "OWN_ID byte 0");
  step_wr(REG_OWN_ID, '1, 4'b0100);
  step_rd(REG_OWN_ID, 32'h001F_00FF, '1, AXI_RESP_OKAY, "OWN_ID byte 2");
  step_wr(REG_OWN_ID, '1, 4'b0010);
  step_rd(REG_OWN_ID, 32'h001F_03FF, '1, AXI_RESP_OKAY, "OWN_ID byte 1");
  step_wr(REG_OWN_ID, 0);

  // command registers act only with every strobe
  step_wr(REG_BANK_CMD, 32'h11, 4'b0001, AXI_RESP_SLVERR);
  step_wr(REG_STATS_CTRL, 32'h1, 4'b0011, AXI_RESP_SLVERR);
  step_wr(REG_TBL_CMD, 32'h1, 4'b1110, AXI_RESP_SLVERR);
  step_rd(REG_BANK_STATUS, 32'h4, 32'hFF, AXI_RESP_OKAY, "BANK_STATUS after refused command");
  run_steps();

  // bank commands, each checked against the model's refusal rules
  ut.wait_init_done();
  bank_steps = '{
      BANK_CMD_OPEN,
      0,
      BANK_CMD_CLOSE,
      1,
      BANK_CMD_OPEN,
      1,
      BANK_CMD_COMMIT,
      0,
      BANK_CMD_OPEN,
      1
  };
  for (int i = 0; i < bank_steps.size(); i += 2) begin
    ut.bank_cmd(bank_steps[i], bank_steps[i+1]);
    ut.check_bank_status();
  end

  // table window: refusals for a closed bank, index range and table 3
  foreach (tsel[i]) ut.tbl_write(tsel[i], tbank[i], tindex[i], tdata[i]);
  foreach (tsel[i]) begin
    if (i != 1 && i != 2 && i != 4) continue;
    ut.tbl_read(tsel[i], tbank[i], tindex[i], entry);
    if (entry !== tdata[i])
      tb_error($sformatf(
               "table %0d entry %0d read back %h, wrote %h", tsel[i], tindex[i], entry, tdata[i]));
  end
  step_wr(REG_TBL_ADDR, 32'(TBL_GROUP) << TBL_ADDR_SEL_LSB);
  step_wr(REG_TBL_CMD, 32'(TBL_CMD_READ), 4'hF, AXI_RESP_SLVERR);
  run_steps();
  bank_steps = '{BANK_CMD_COMMIT, 0, BANK_CMD_CLOSE, 1, BANK_CMD_COMMIT, 0};
  for (int i = 0; i < bank_steps.size(); i += 2) ut.bank_cmd(bank_steps[i], bank_steps[i+1]);
  ut.check_bank_status();
  step_rd(REG_ROUTE_VERSION, 32'(model.route_version), '1, AXI_RESP_OKAY, "ROUTE_VERSION");

  // maps and reserved sets only while link_en is clear
  step_wr(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3200, 4'hF, AXI_RESP_SLVERR);
  step_wr(ut.port_reg(0, PREG_VC_MAP1), 32'h0000_CA98, 4'hF, AXI_RESP_SLVERR);
  step_rd(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3210, '1, AXI_RESP_OKAY, "VC map after refusal");
  step_wr(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3201);
  step_rd(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3201, '1, AXI_RESP_OKAY, "VC map");
  step_wr(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3210);
  step_wr(ut.port_reg(0, PREG_RSV_VC), 32'h0FF);
  step_rd(ut.port_reg(0, PREG_RSV_VC), 32'h0FF, '1, AXI_RESP_OKAY, "PORT_RSV_VC");
  step_wr(ut.port_reg(0, PREG_RSV_VC), 32'hFFF);
  step_wr(ut.port_reg(0, PREG_CFG), 32'h0000_0331);
  step_rd(ut.port_reg(0, PREG_CFG), 32'h0000_0331, '1, AXI_RESP_OKAY, "PORT_CFG");
  step_wr(ut.port_reg(0, PREG_VC_MAP0), 32'h7654_3201, 4'hF, AXI_RESP_SLVERR);
  step_wr(ut.port_reg(0, PREG_RSV_VC), 32'h0FF, 4'hF, AXI_RESP_SLVERR);
  step_rd(ut.port_reg(0, PREG_STATUS), 32'h4, 32'h4, AXI_RESP_OKAY, "PORT_STATUS link enable");
  step_wr(ut.port_reg(0, PREG_CFG), 32'h0);

  // interrupt status is write-one-to-clear
  step_wr(REG_IRQ_ENABLE, 32'h1F);
  step_rd(REG_IRQ_ENABLE, 32'h1F, '1, AXI_RESP_OKAY, "IRQ_ENABLE");
  step_wr(REG_IRQ_STATUS, 32'h1F);
  step_rd(REG_IRQ_STATUS, 0, 32'h1B, AXI_RESP_OKAY, "IRQ_STATUS after clear");
  step_wr(REG_IRQ_ENABLE, 0);
  step_wr(REG_STATS_CTRL, 32'h1);
  run_steps();
endtask

// every input to every output at zero load, then all at once
task automatic test_basic(int pairs_per_input);
  calm_links();
  sb.measure_latency = 1;
  foreach (active_ports[i]) begin
    for (int j = 0; j < pairs_per_input; j++) begin
      int out = (pairs_per_input >= active_ports.size()) ? active_ports[j % active_ports.size()] :
            pick(
          active_ports
      );
      port_ctl(active_ports[i]).send(gen_packet(active_ports[i], out));
      for (int w = 0; w < 300 && (sb.live.size() > 0 || links_busy()); w++) @(posedge clk);
      repeat (4) @(posedge clk);
    end
  end
  sb.measure_latency = 0;
  $display(
      "latency: header in to header out, %0d packets at zero load, min %0d max %0d mean %0.2f cycles (limit 12)",
      sb.lat_n, sb.lat_min, sb.lat_max, real'(sb.lat_sum) / real'(sb.lat_n));
  if (sb.lat_max > 12) tb_error($sformatf("zero-load latency %0d cycles exceeds 12", sb.lat_max));
  inject_random(20);
endtask

task automatic test_random(int per_port, int delays);
  randomize_links(delays);
  inject_random(per_port);
endtask

// CRC, stomp, framing and overflow at the inputs
task automatic test_errors();
  int victim;
  int ovf_port;
  int bad_bit;
  rvr_packet p;
  logic [31:0] data;
  randomize_links(1);

  foreach (active_ports[k]) begin
    int src = active_ports[k];
    rvr_link_ctl c = port_ctl(src);
    for (int i = 0; i < 6; i++) c.send(gen_packet(src));
    p = gen_packet(src);
    bad_bit = TAIL_CRC_LSB + $urandom_range(31);
    p.flit[p.len-1][bad_bit] = ~p.flit[p.len-1][bad_bit];
    p.corrupt_crc = 1;
    c.send(p);
    p = gen_packet(src);
    p.stomp_in = 1;
    c.send(p);
    case (k % 4)
      0: begin
        p = gen_packet(src, -1, $urandom_range(3, MAX_PKT));
        p.frame = FRAME_EARLY_TAIL;
        p.frame_at = $urandom_range(0, p.len - 2);
        c.send(p);
      end
      1: begin
        p = gen_packet(src, -1, $urandom_range(2, MAX_PKT));
        p.frame = FRAME_MISSING_TAIL;
        c.send(p);
      end
      2: begin
        p = gen_packet(src, -1, $urandom_range(3, MAX_PKT));
        p.frame = FRAME_HEADER_EARLY;
        p.frame_at = $urandom_range(1, p.len - 1);
        c.send(p);
        // the next header on the same VC is what cuts the packet
        begin
          rvr_packet next = gen_packet(src);
          next.vc = p.vc;
          c.send(next);
        end
      end
      default: begin
        p = sb.make(src, 0, 0, 2, 20'h0, 32'h0);
        p.frame = FRAME_STRAY;
        p.stray_flits = 2;
        c.send(p);
        p = sb.make(src, 1, 0, 1, 20'h0, 32'h0);
        p.flit[0][HDR_LEN_LSB+:LEN_BITS] = 0;
        p.frame = FRAME_BAD_LENGTH;
        p.stray_flits = 2;
        p.len = 2;
        c.send(p);
      end
    endcase
    for (int i = 0; i < 6; i++) c.send(gen_packet(src));
  end
  drain();

  // overflow: a header in the reserved pool of a VC outside the reserved set
  ovf_port = active_ports[0];
  ut.set_link_en(ovf_port, 0);
  repeat (20) @(posedge clk);
  ut.set_rsv_vc(ovf_port, 12'h7FF);
  ut.set_link_en(ovf_port, 1);
  for (int i = 0; i < 2000 && !port_ctl(ovf_port).up; i++) @(posedge clk);
  repeat (40) @(posedge clk);
  p = gen_packet(ovf_port, -1, 4);
  p.vc = 11;
  p.force_pool = POOL_RESERVED;
  port_ctl(ovf_port).send(p);
  port_ctl(ovf_port).send(gen_packet(ovf_port));
  drain();
  ut.rd(REG_IRQ_STATUS, data);
  if (data[1:0] != 2'b11)
    tb_error($sformatf("IRQ_STATUS %h: overflow and framing bits expected", data));
  ut.rd(REG_ERR_CAPTURE, data);
  if (!data[31]) tb_error("ERR_CAPTURE not valid after errors");
  ut.wr(REG_IRQ_STATUS, 32'h3);
  ut.rd_expect(REG_ERR_CAPTURE, 0, 32'h8000_0000, "ERR_CAPTURE after clear");
  overflow_port = ovf_port;
endtask

// link drops in the middle of packets, both directions
task automatic test_linkdrop();
  randomize_links(1);
  foreach (active_ports[k]) begin
    rvr_link_ctl c = port_ctl(active_ports[k]);
    c.gap_pct = 0;
  end
  inject_random(40);
  repeat (300) @(posedge clk);
  foreach (active_ports[k]) begin
    int mode = 1 + (k % 2);
    int cycles = (k % 3 == 0) ? 10 : $urandom_range(20, 200);
    port_ctl(active_ports[k]).drop(cycles, mode);
    repeat ($urandom_range(20, 80)) @(posedge clk);
  end
  inject_random(10);
endtask

// reset in the middle of traffic with the links up, then a second round
task automatic test_reset(int round);
  randomize_links(1);
  inject_random(round == 0 ? 100 : 40);
  if (round > 0) return;
  repeat (200 + $urandom_range(200)) @(posedge clk);
  if (sb.live.size() == 0 || !links_busy()) tb_error("no traffic in flight at the reset");
  tb_note($sformatf("reset with %0d packets in flight", sb.live.size()));
  #0.4 rst_n = 0;
  repeat (4) @(posedge clk);
  for (int p = 0; p < RADIX; p++) port_ctl(p).clear_queues();
  repeat (4) @(posedge clk);
  sb.on_reset();
  model.reset();
  for (int p = 0; p < RADIX; p++)
    if (port_ctl(p).up) tb_error($sformatf("port %0d link up in reset", p));
  repeat (10) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  ut.rd_expect(REG_ID, ID_VALUE, '1, "first access after reset");
endtask

// containment: no route, misroute, hop limit, re-stamp, escalation filter
task automatic test_contain();
  rvr_packet p;
  calm_links();

  foreach (active_ports[k]) begin
    int src = active_ports[k];
    rvr_link_ctl c = port_ctl(src);
    // unprogrammed group and an empty terminal entry
    p = gen_packet(src);
    p.flit[0][HDR_GROUP_LSB+:HDR_GROUP_BITS] = (OWN_GROUP + 600) % GROUPS;
    p.seal();
    c.send(p);
    if (term_ports.size() < TERMINALS) begin
      p = gen_packet(src, term_ports[0]);
      p.flit[0][HDR_TERM_LSB+:HDR_TERM_BITS] = TERMINALS - 1;
      p.seal();
      c.send(p);
    end
    // over the hop limit
    if (role_of[src] != ROLE_TERMINAL) begin
      p = gen_packet(src);
      p.flit[0][HDR_RW_LSB+RW_HOPS_LSB+:RW_HOPS_BITS] = model.hop_limit + 1;
      c.send(p);
      p = gen_packet(src);
      p.flit[0][HDR_RW_LSB+RW_HOPS_LSB+:RW_HOPS_BITS] = model.hop_limit;
      c.send(p);
    end
    // minimal packet in phase 1 arriving in a group that is not its own
    if (role_of[src] == ROLE_GLOBAL) begin
      p = gen_packet(src, pick(global_ports));
      p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = make_rw(1, 0, 0, 0, model.active_bank, 1);
      c.send(p);
      // Valiant packet that reached its intermediate group
      p = gen_packet(src, pick(global_ports));
      p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = make_rw(1, 0, 1, OWN_GROUP, model.active_bank, 1);
      c.send(p);
      // minimal packet at its destination group: global candidates are illegal
      p = gen_packet(src, pick(local_ports));
      p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = make_rw(1, 0, 0, 0, model.active_bank, 1);
      c.send(p);
    end
    // Local hop already taken: only global and terminal candidates are legal.
    // A router entry with disabled port RADIX-1 beside local ports gives
    // DROP_DISABLED, as the disabled port counts and the local ones do not.
    if (role_of[src] == ROLE_LOCAL) begin
      for (int i = 0; i < 4; i++) begin
        p = gen_packet(src);
        p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = make_rw(1, 1, 1, OWN_GROUP, model.active_bank, 2);
        c.send(p);
      end
    end
  end
  drain();

  // headers naming an open bank are routed with the active bank
  ut.bank_cmd(BANK_CMD_OPEN, 1 - model.active_bank);
  foreach (active_ports[k]) begin
    int src = active_ports[k];
    if (role_of[src] == ROLE_TERMINAL) continue;
    for (int i = 0; i < 3; i++) begin
      p = gen_packet(src);
      p.flit[0][HDR_RW_LSB+RW_EPOCH_BIT] = 1 - model.active_bank;
      port_ctl(src).send(p);
    end
  end
  drain();
  ut.bank_cmd(BANK_CMD_CLOSE, 1 - model.active_bank);
endtask

// Stall report: when an input first waits past the limit, print the VCs of its
// queued packets with their credits, and for every output the cycles it sent in
// the last 256 and the flits still waiting for it.
bit stall_report_on;
bit [RADIX-1:0] out_sent_hist[256];
int out_hist_at;
bit [RADIX-1:0] stall_reported;

always @(posedge clk) begin
  out_sent_hist[out_hist_at] <= out_flit_valid;
  out_hist_at <= (out_hist_at + 1) % 256;
  if (stall_report_on && sb != null)
    for (int p = 0; p < RADIX; p++)
    if (!stall_reported[p] && port_ctl(p).stall == STALL_LIMIT + 1) begin
      automatic rvr_link_ctl c = port_ctl(p);
      automatic string line = "";
      int busy[RADIX];
      int wanted[RADIX];
      stall_reported[p] = 1;
      for (int o = 0; o < RADIX; o++) begin
        busy[o]   = 0;
        wanted[o] = 0;
        for (int h = 0; h < 256; h++) busy[o] += out_sent_hist[h][o];
      end
      foreach (sb.live[id])
      if (sb.live[id].pred != null && sb.live[id].injected && !sb.live[id].delivered)
        for (int k = 0; k < sb.live[id].pred.n; k++) wanted[sb.live[id].pred.port[k]] += sb.live[id].len;
      for (int v = 0; v < VCS; v++)
      if (c.txq[v].size() > 0)
        line = {line, $sformatf(" VC %0d: %0d queued, first %0d flits, %0d reserved credits;", v,
                                c.txq[v].size(), c.txq[v][0].len, c.tx_rsv[v])};
      $display("stall: cycle %0d input %0d waits %0d cycles, %0d shared credits;%s", cycle, p,
               c.stall, c.tx_shr, line);
      line = "";
      for (int o = 0; o < RADIX; o++) line = {line, $sformatf(" %0d:%0d/%0d", o, busy[o], wanted[o])};
      $display("stall:   output: cycles sent of the last 256 / flits waiting for it:%s", line);
    end
end

// Reconfiguration traffic. Every input offers exactly load_pct percent of its
// line rate, and each packet is aimed at an output drawn uniformly from those
// that the routes of the moment reach from its input. Drawing destinations
// uniformly instead would offer a port the load of every destination that a
// step moves onto it (a commit that sends two terminals to one port offers it
// 1.6), which no router can carry. The plan is worked out again whenever the
// usable ports or the tables change, from class 0 decisions, which are always
// deterministic. A switched-off port's input offers nothing while it is off,
// because at RADIX 4 the other three outputs could not carry four inputs at 0.8.
localparam integer RCF_SAMPLES = 16;
bit [19:0] rcf_dest[RADIX][RADIX][$];
int rcf_reach[RADIX][$];
int rcf_plan_mask = -1;
int rcf_plan_table = -1;
int rcf_plans;
real rcf_peak;
int rcf_peak_port;

function automatic bit [19:0] rcf_sample_dest(int out_port);
  bit [19:0] dest = direct_dest[out_port];
  case (role_of[out_port])
    ROLE_LOCAL: dest[HDR_TERM_LSB+:HDR_TERM_BITS] = $urandom;
    ROLE_GLOBAL: begin
      dest[HDR_TERM_LSB+:HDR_TERM_BITS] = $urandom;
      dest[HDR_ROUTER_LSB+:HDR_ROUTER_BITS] = $urandom;
    end
    default: ;
  endcase
  return dest;
endfunction

function automatic bit [31:0] rcf_rw(int src);
  if (role_of[src] == ROLE_TERMINAL) return '0;
  return make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, $urandom_range(1, 3));
endfunction

// offer of each output under the plan, in flits per cycle
function automatic void rcf_plan(int load_pct);
  real offer[RADIX];
  rcf_plan_mask = model.mask_gen;
  rcf_plan_table = model.table_gen;
  rcf_plans++;
  for (int o = 0; o < RADIX; o++) offer[o] = 0.0;
  foreach (active_ports[k]) begin
    int src = active_ports[k];
    rcf_reach[src].delete();
    for (int o = 0; o < RADIX; o++) rcf_dest[src][o].delete();
    foreach (active_ports[j])
    for (int n = 0; n < RCF_SAMPLES; n++) begin
      flit_t h = '0;
      rvr_route_pred pr;
      h[HDR_DEST_LSB+:HDR_DEST_BITS] = rcf_sample_dest(active_ports[j]);
      h[HDR_CLASS_LSB+:HDR_CLASS_BITS] = 2'd0;
      h[HDR_LEN_LSB+:LEN_BITS] = 1;
      h[HDR_RW_LSB+:HDR_RW_BITS] = rcf_rw(src);
      pr = model.predict(h, src, 0, -1);
      if (pr.kind != EVT_NONE || pr.n == 0) continue;
      for (int o = 0; o < RADIX; o++)
      if (pr.win[o]) begin
        rcf_dest[src][o].push_back(h[HDR_DEST_LSB+:HDR_DEST_BITS]);
        break;
      end
    end
    for (int o = 0; o < RADIX; o++)
      if (rcf_dest[src][o].size() > 0 && !model.switched_off(src)) rcf_reach[src].push_back(o);
    if (model.link_up[src])
      foreach (rcf_reach[src][i]) offer[rcf_reach[src][i]] += load_pct / 100.0 / rcf_reach[src].size();
  end
  for (int o = 0; o < RADIX; o++)
  if (offer[o] > rcf_peak) begin
    rcf_peak = offer[o];
    rcf_peak_port = o;
  end
endfunction

task automatic reconfig_traffic(int load_pct, bit uniform);
  real budget[RADIX];
  int next_len[RADIX];
  foreach (active_ports[k]) begin
    budget[active_ports[k]]   = 0.0;
    next_len[active_ports[k]] = $urandom_range(1, MAX_PKT);
  end
  while (traffic_on) begin
    if (model.mask_gen != rcf_plan_mask || model.table_gen != rcf_plan_table) rcf_plan(load_pct);
    foreach (active_ports[k]) begin
      int src = active_ports[k];
      rvr_link_ctl c = port_ctl(src);
      if (!c.up || rcf_reach[src].size() == 0) continue;
      budget[src] += load_pct / 100.0;
      if (budget[src] >= next_len[src]) begin
        int o = rcf_reach[src][$urandom_range(rcf_reach[src].size() - 1)];
        bit [19:0] dest = rcf_dest[src][o][$urandom_range(rcf_dest[src][o].size() - 1)];
        int cls = $urandom_range(CLASSES - 1);
        if (uniform) dest = rcf_sample_dest(pick(active_ports));
        c.send(sb.make(src, cls * LEVELS + $urandom_range(LEVELS - 1), cls, next_len[src], dest,
                       rcf_rw(src)));
        budget[src] -= next_len[src];
        next_len[src] = $urandom_range(1, MAX_PKT);
      end
    end
    @(posedge clk);
  end
endtask

// cycles that a script waits, for a run of the same traffic without it
function automatic int script_wait_cycles(string script);
  int fd = $fopen(script, "r");
  int total = 0;
  string line;
  string cmd;
  int n;
  if (fd == 0) return 0;
  while (!$feof(fd)) begin
    line = "";
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "%s %d", cmd, n) == 2 && cmd == "wait") total += n;
  end
  $fclose(fd);
  return total;
endfunction

// Software reconfiguration under traffic from a script. Every packet must
// leave except those whose only route was a switched-off port, each counted
// as DROP_DISABLED, and no input may wait more than STALL_LIMIT cycles. With
// +NO_SCRIPT the same traffic runs for the script's wait cycles without it,
// and +UNIFORM_DEST draws destinations uniformly, which overloads ports after
// some steps and is kept to show that case.
task automatic test_reconfig(string script);
  longint unsigned got[EVT_CODES];
  longint unsigned other = 0;
  int undelivered;
  int worst = 0;
  int worst_port = 0;
  bit no_script = $test$plusargs("NO_SCRIPT");
  bit uniform = $test$plusargs("UNIFORM_DEST");
  randomize_links(0);
  foreach (active_ports[k]) port_ctl(active_ports[k]).gap_pct = 0;
  rcf_peak = 0.0;
  stall_report_on = 1;
  traffic_on = 1;
  fork
    reconfig_traffic(80, uniform);
  join_none
  repeat (200) @(posedge clk);
  if (no_script) repeat (script_wait_cycles(script)) @(posedge clk);
  else ut.run_script(script);
  repeat (500) @(posedge clk);
  traffic_on = 0;
  restamp_exact = 0;
  drain();

  undelivered = sb.live.size();
  ut.read_all_evt(got);
  foreach (active_ports[k])
    if (port_ctl(active_ports[k]).max_stall > worst) begin
      worst = port_ctl(active_ports[k]).max_stall;
      worst_port = active_ports[k];
    end
  if (no_script)
    $display("reconfig: traffic alone, longest input stall %0d cycles at port %0d (limit %0d)", worst,
             worst_port, STALL_LIMIT);
  else
    $display(
        "reconfig: longest input stall %0d cycles at port %0d (limit %0d), %0d remaps done, %0d aborted",
        worst, worst_port, STALL_LIMIT, ut.remaps_done, ut.remaps_aborted);
  $display(
      "reconfig: %0d packets, %0d not delivered; discards: disabled %0d noroute %0d linkdown %0d misroute %0d hoplimit %0d crc %0d overflow %0d; reroute %0d restamp %0d",
      sb.injected, undelivered, got[EVT_DROP_DISABLED], got[EVT_DROP_NOROUTE],
      got[EVT_DROP_LINKDOWN], got[EVT_DROP_MISROUTE], got[EVT_DROP_HOPLIMIT], got[EVT_DROP_CRC],
      got[EVT_DROP_OVERFLOW], got[EVT_REROUTE], got[EVT_RESTAMP]);
  $display("reconfig: %0d traffic plans, highest offer to one output %.3f of line rate at port %0d",
           rcf_plans, rcf_peak, rcf_peak_port);
  if (uniform) $display("reconfig: destinations drawn uniformly (+UNIFORM_DEST), not by the plan");
  if (rcf_peak > 1.0 && !uniform)
    tb_error($sformatf("reconfig: the traffic offers port %0d %.3f of its line rate", rcf_peak_port,
                       rcf_peak));
  if (worst > STALL_LIMIT)
    tb_error($sformatf("reconfig: input %0d stalled %0d cycles, limit %0d", worst_port, worst,
                       STALL_LIMIT));
  other = got[EVT_DROP_NOROUTE] + got[EVT_DROP_LINKDOWN] + got[EVT_DROP_MISROUTE] +
      got[EVT_DROP_HOPLIMIT] + got[EVT_DROP_CRC] + got[EVT_DROP_OVERFLOW];
  if (other != 0) tb_error($sformatf("reconfig: %0d packets dropped for a reason other than a switched-off port", other));
  if (got[EVT_DROP_DISABLED] != longint'(undelivered))
    tb_error($sformatf("reconfig: %0d packets not delivered, %0d counted as DROP_DISABLED", undelivered,
                       got[EVT_DROP_DISABLED]));
  if (ut.remaps_aborted != 0 || ut.remaps_refused != 0)
    tb_error($sformatf("reconfig: %0d remaps aborted and %0d refused", ut.remaps_aborted,
                       ut.remaps_refused));
endtask

// uniform random traffic on every port, accepted throughput over a window
task automatic test_throughput(int warmup, int window);
  longint unsigned rx_start[RADIX];
  longint unsigned tx_start[RADIX];
  longint unsigned rx_total = 0;
  longint unsigned tx_total = 0;
  int ports = active_ports.size();
  calm_links();
  traffic_on = 1;
  fork
    while (traffic_on) begin
      foreach (active_ports[k]) begin
        rvr_link_ctl c = port_ctl(active_ports[k]);
        if (c.queued() < 16) c.send(gen_packet(active_ports[k]));
      end
      @(posedge clk);
    end
  join_none
  repeat (warmup) @(posedge clk);
  for (int p = 0; p < RADIX; p++) begin
    rx_start[p] = port_ctl(p).rx_flits;
    tx_start[p] = port_ctl(p).tx_flits;
  end
  repeat (window) @(posedge clk);
  for (int p = 0; p < RADIX; p++) begin
    rx_total += port_ctl(p).rx_flits - rx_start[p];
    tx_total += port_ctl(p).tx_flits - tx_start[p];
  end
  traffic_on = 0;
  $display(
      "throughput: RADIX %0d, %0d ports injecting uniform random 1-9 flit packets at full offered load",
      RADIX, ports);
  $display(
      "throughput: window %0d cycles after %0d warm-up, accepted %0.4f of port bandwidth (out), %0.4f (in), target 0.85",
      window, warmup, real'(rx_total) / real'(ports * window),
      real'(tx_total) / real'(ports * window));
  if (real'(rx_total) / real'(ports * window) < 0.85)
    tb_error("accepted throughput below the 85% target");
  for (int p = 0; p < RADIX; p++) port_ctl(p).clear_queues();
endtask

// ---------------------------------------------------------------- class 0 order

// One class 0 flow from a terminal input to a router of our group whose entry
// holds two minimal ports, a local one and a global one.
localparam integer FLOW_ID_LSB = 64;
localparam integer FLOW_SETTLE = 200;
localparam integer FLOW_HOLD = 1500;

int flow_src;
bit [19:0] flow_dest;
int flow_cand[$];
int exit_port[int unsigned];
longint unsigned exit_cycle[int unsigned];

always @(posedge clk) begin
  for (int p = 0; p < RADIX; p++)
  if (out_flit_valid[p] && out_flit_head[p] && link_up[p]) begin
    exit_port[out_flit_data[p*FLIT_BITS+FLOW_ID_LSB+:32]]  = p;
    exit_cycle[out_flit_data[p*FLIT_BITS+FLOW_ID_LSB+:32]] = cycle;
  end
end

function automatic void plan_flow();
  int r = router_of_local(0);
  flow_src = term_ports[0];
  flow_cand = '{local_ports[0], global_ports[0]};
  plan_router[r] = router_entry(flow_cand);
  flow_dest = make_dest(OWN_GROUP, r, 1);
endfunction

function automatic rvr_packet flow_packet(int len);
  return sb.make(flow_src, 0, 0, len, flow_dest, 32'h0);
endfunction

function automatic void hold_credits(int port, bit hold, bit declared = 0);
  rvr_link_ctl c = port_ctl(port);
  c.crd_hold = hold;
  credit_hold_declared[port] = hold && declared;
endfunction

task automatic wait_delivered(rvr_packet p, int limit);
  for (int i = 0; i < limit && !p.delivered; i++) @(posedge clk);
endtask

// Finds the port X that the flow takes, holds X's downstream credits and sends
// full-length packets of the flow until one stops in the router.
task automatic flow_stall(output int x, output int y, output rvr_packet stuck, input bit declared = 0);
  rvr_packet probe;
  calm_links();
  probe = flow_packet(2);
  port_ctl(flow_src).send(probe);
  wait_delivered(probe, 2000);
  if (!probe.delivered || !exit_port.exists(probe.id)) begin
    tb_error("class 0 flow: first packet not delivered");
    x = flow_cand[0];
  end else x = exit_port[probe.id];
  if (x == flow_cand[0]) y = flow_cand[1];
  else if (x == flow_cand[1]) y = flow_cand[0];
  else
    tb_error($sformatf(
             "class 0 flow left on port %0d, neither %0d nor %0d", x, flow_cand[0], flow_cand[1]));
  tb_note($sformatf("class 0 flow takes port %0d, other candidate %0d", x, y));

  hold_credits(x, 1, declared);
  stuck = null;
  for (int i = 0; i < 4 * BUF_FLITS / MAX_PKT && stuck == null; i++) begin
    rvr_packet p = flow_packet(MAX_PKT);
    port_ctl(flow_src).send(p);
    wait_delivered(p, FLOW_SETTLE);
    if (!p.delivered) stuck = p;
  end
  if (stuck == null) begin
    tb_error($sformatf("class 0 flow never stopped with port %0d credits held", x));
    stuck = flow_packet(1);
  end
endtask

// the two packets must both be delivered, first before second
task automatic check_flow_pair(rvr_packet first, rvr_packet second, int x, int y, string what);
  wait_delivered(first, 20000);
  wait_delivered(second, 20000);
  if (!first.delivered || !second.delivered) begin
    tb_error($sformatf("%s: packets %0d and %0d not both delivered", what, first.id, second.id));
    return;
  end
  if (!(exit_port[first.id] inside {x, y}) || !(exit_port[second.id] inside {x, y}))
    tb_error($sformatf(
             "%s: left on ports %0d and %0d, candidates %0d and %0d",
             what,
             exit_port[first.id],
             exit_port[second.id],
             x,
             y
             ));
  if (exit_cycle[first.id] >= exit_cycle[second.id])
    tb_error($sformatf(
             "%s: packet %0d left port %0d at %0d, not before packet %0d on port %0d at %0d",
             what,
             first.id,
             exit_port[first.id],
             exit_cycle[first.id],
             second.id,
             exit_port[second.id],
             exit_cycle[second.id]
             ));
  tb_note($sformatf(
          "%s: packet %0d left port %0d at %0d, packet %0d left port %0d at %0d",
          what,
          first.id,
          exit_port[first.id],
          exit_cycle[first.id],
          second.id,
          exit_port[second.id],
          exit_cycle[second.id]
          ));
endtask

// flits the input still holds for the flow's sender, which are the youngest
// of the flow because its VC keeps one ordered list
function automatic int flow_backlog();
  rvr_link_ctl c = port_ctl(flow_src);
  int held = c.tx_shr;
  for (int v = 0; v < VCS; v++) held += c.tx_rsv[v];
  return BUF_FLITS - held;
endfunction

// Sends full-length packets of the flow behind a stalled one until the input
// holds a whole packet that it has not read toward the switch.
task automatic flow_fill_input(ref rvr_packet sent[$], output rvr_packet held);
  held = null;
  for (int i = 0; i < 4 * BUF_FLITS / MAX_PKT && held == null; i++) begin
    rvr_packet p = flow_packet(MAX_PKT);
    port_ctl(flow_src).send(p);
    sent.push_back(p);
    repeat (FLOW_SETTLE) @(posedge clk);
    if (p.injected && !p.delivered && flow_backlog() >= MAX_PKT) held = p;
  end
  if (held == null) begin
    tb_error($sformatf("class 0 flow: no packet stays at the input, backlog %0d flits",
                       flow_backlog()));
    held = sent[$];
  end
  tb_note($sformatf("class 0 flow: packet %0d waits at the input, backlog %0d flits", held.id,
                    flow_backlog()));
endtask

// every packet of the list leaves through x or y, after the one before it
task automatic check_flow_list(rvr_packet flow[$], int x, int y, string what);
  for (int i = 1; i < flow.size(); i++) check_flow_pair(flow[i-1], flow[i], x, y, what);
endtask

// Ordering model case D1: A waits at the input behind packet S, which holds
// port X. X is switched off and an epoch committed, then C is sent. A is
// routed again and leaves through the other port, after S and before C.
task automatic test_order_disable();
  int x;
  int y;
  int standby;
  logic [31:0] version_before;
  logic [31:0] version_after;
  rvr_packet s;
  rvr_packet a;
  rvr_packet c;
  rvr_packet flow[$];
  flow_stall(x, y, s);
  flow.push_back(s);
  flow_fill_input(flow, a);

  ut.rd(REG_ROUTE_VERSION, version_before);
  ut.set_enable(x, 0);
  standby = 1 - model.active_bank;
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  ut.bank_cmd(BANK_CMD_CLOSE, standby);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.rd(REG_ROUTE_VERSION, version_after);
  if (version_after[7:0] != 8'(version_before + 2))
    tb_error($sformatf(
             "order_disable: ROUTE_VERSION %0d after disable and commit, %0d before",
             version_after,
             version_before
             ));
  if (version_after != 32'(model.route_version))
    tb_error($sformatf("ROUTE_VERSION %0d, model expects %0d", version_after, model.route_version));

  c = flow_packet(MAX_PKT);
  port_ctl(flow_src).send(c);
  flow.push_back(c);
  repeat (FLOW_HOLD) @(posedge clk);
  foreach (flow[i])
    if (flow[i].delivered && !s.delivered)
      tb_error($sformatf("order_disable: packet %0d left before S %0d", flow[i].id, s.id));
  hold_credits(x, 0);
  check_flow_list(flow, x, y, "order_disable");
  if (s.delivered && exit_port[s.id] != x)
    tb_error($sformatf("order_disable: S %0d left port %0d, it was in the switch toward %0d", s.id,
                       exit_port[s.id], x));
  if (a.delivered && exit_port[a.id] != y)
    tb_error($sformatf("order_disable: A %0d left port %0d, the other port %0d expected", a.id,
                       exit_port[a.id], y));
  if (c.delivered && exit_port[c.id] != y)
    tb_error($sformatf("order_disable: C %0d left port %0d, port %0d expected", c.id, exit_port[c.id], y));
endtask

// Ordering model case D2: Z is in the switch toward X, whose next router
// returns no credits, and A waits at the input behind it. X is switched off.
// A is routed again to the other port and does not leave before Z, which
// leaves X once credits return because the link stays up.
task automatic test_order_held();
  int x;
  int y;
  bit z_in_switch;
  rvr_packet z;
  rvr_packet a;
  rvr_packet flow[$];
  flow_stall(x, y, z);
  repeat (FLOW_SETTLE) @(posedge clk);
  z_in_switch = flow_backlog() == 0;
  if (!z_in_switch)
    tb_note($sformatf("order_held: Z %0d still at the input, backlog %0d flits", z.id,
                      flow_backlog()));
  flow.push_back(z);
  flow_fill_input(flow, a);

  ut.set_enable(x, 0);
  repeat (FLOW_HOLD) @(posedge clk);
  foreach (flow[i])
    if (flow[i].delivered && !z.delivered)
      tb_error($sformatf("order_held: packet %0d left port %0d before Z %0d", flow[i].id,
                         exit_port[flow[i].id], z.id));
  hold_credits(x, 0);
  check_flow_list(flow, x, y, "order_held");
  if (z_in_switch && z.delivered && exit_port[z.id] != x)
    tb_error($sformatf("order_held: Z %0d left port %0d, it was in the switch toward %0d", z.id,
                       exit_port[z.id], x));
  if (a.delivered && exit_port[a.id] != y)
    tb_error($sformatf("order_held: A %0d left port %0d, it waited at the input and port %0d expected",
                       a.id, exit_port[a.id], y));
endtask

// ---------------------------------------------------------------- main

initial begin
  string test;
  string script;
  int max_cycles;
  int rounds;
  if (!$value$plusargs("TEST=%s", test)) test = "basic";
  if (!$value$plusargs("SCRIPT=%s", script)) script = "";
  if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
  quiet = !$test$plusargs("VERBOSE");
  if (!crc_self_test()) tb_error("CRC-32 check value");
  model = new(RADIX, BUF_FLITS);
  sb = new(RADIX);
  for (int p = 0; p < RADIX; p++) begin
    rvr_link_ctl c;
    c = port_ctl(p);
    c.ds_buf_flits = BUF_FLITS;
  end
  fork
    begin
      @(posedge clk);
      while (cycle < max_cycles) @(posedge clk);
      $display("ERROR: cycle limit %0d reached", max_cycles);
      $fatal(1, "cycle limit");
    end
  join_none
  reset_router();
  watchdog_on = 1;
  $display("test %s, RADIX %0d, BUF_FLITS %0d", test, RADIX, BUF_FLITS);
  all_active = test == "throughput";
  order_flow = test inside {"order_disable", "order_held", "role_change_c0"};
  if (switch_test_known(test) || order_test_known(test)) switch_role_plan(test);
  if (events_test_known(test)) events_role_plan(test);
  rounds = test == "reset" ? 2 : 1;
  write_peer_pools = ctrl_test_known(test) || test == "reconfig" || route_test_single_tables(test);
  for (int round = 0; round < rounds; round++) begin
    if (test != "regs" && !ctrl_no_setup(test) && !route_test_own_setup(test))
      setup(!(test == "basic" || test == "throughput" || test == "errors" || order_flow ||
              route_test_single_tables(test) ||
              ctrl_test_known(test)));
    case (test)
      "regs": test_regs();
      "basic": test_basic(RADIX <= 16 ? RADIX : 4);
      "random": test_random(RADIX <= 4 ? 200 : (RADIX <= 16 ? 80 : 16), 1);
      "backpressure": test_random(RADIX <= 4 ? 120 : 40, 2);
      "errors": test_errors();
      "linkdrop": test_linkdrop();
      "reset": test_reset(round);
      "contain": test_contain();
      "reconfig": test_reconfig(script);
      "throughput": test_throughput(2000, 20000);
      "order_disable": test_order_disable();
      "order_held": test_order_held();
      default: begin
        bit known;
        route_test_run(test, known);
        if (!known) ctrl_test(test);
      end
    endcase
  end
  if (test != "regs") final_checks(restamp_exact, overflow_port);
  port_counter_check(restamp_exact);
  begin
    int falls;
    int window[2];
    falls = 0;
    window = '{0, 0};
    for (int p = 0; p < RADIX; p++) begin
      falls += port_ctl(p).down_events;
      for (int w = 0; w < 2; w++) window[w] += port_ctl(p).loss_flits[w];
    end
    if (falls > 0)
      $display("loss window: %0d link falls, %0d flits in the first cycle after a fall, %0d in the second",
               falls, window[0], window[1]);
  end
  $display(
      "test %s: %0d packets injected, %0d delivered (%0d stomped), %0d lost on the wire at a link fall, %0d AXI accesses, %0d cycles",
      test, sb.injected, sb.delivered, sb.stomped, sb.wire_lost, ut.accesses, cycle);
  if (errors != 0) begin
    $display("FAIL: %s with %0d errors", test, errors);
    $fatal(1, "FAIL");
  end
  $display("PASS: %s", test);
  $finish;
end
