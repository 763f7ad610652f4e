// Role-change boundaries, advertisement rounds and remap peer checks, included in rvr_tb_top

// ---------------------------------------------------------------- pin history

longint unsigned axi_b_cycle;
longint unsigned axi_ar_cycle;
longint unsigned rcf_cmd_cycle;
longint unsigned irq_link_rise;
bit irq_link_last;

always @(posedge clk) begin
  if (axi_bvalid && axi_bready) axi_b_cycle <= cycle;
  if (axi_arvalid && axi_arready) axi_ar_cycle <= cycle;
  if (axi_awvalid && axi_awready && axi_awaddr == REG_RCF_CMD) rcf_cmd_cycle <= cycle;
  if (irq_link && !irq_link_last) irq_link_rise <= cycle;
  irq_link_last <= irq_link;
end

// first credit message on rvr_out_crd_* of one port since the watch was armed
int out_crd_port = -1;
longint unsigned out_crd_first;

always @(posedge clk) begin
  if (out_crd_port >= 0 && out_crd_first == 0 && out_crd_valid[out_crd_port])
    out_crd_first <= cycle;
end

task automatic watch_out_credit(int p);
  out_crd_first = 0;
  out_crd_port  = p;
endtask

// The register file takes a write in the cycle after the later of its address
// and data handshakes, and a read in the cycle after its address handshake.
function automatic longint unsigned write_taken();
  return (axi_aw_cycle > axi_w_cycle ? axi_aw_cycle : axi_w_cycle) + 1;
endfunction

task automatic cfg_write(int p, int role, output logic [1:0] resp, output longint unsigned taken);
  logic [31:0] unused;
  bit lost;
  ut.transfer(1, ut.port_reg(p, PREG_CFG), cfg_word(p, role), 4'hF, unused, resp, lost);
  taken = write_taken();
endtask

task automatic read_at(logic [15:0] addr, output logic [31:0] data, output longint unsigned taken);
  ut.rd(addr, data);
  taken = axi_ar_cycle + 1;
endtask

task automatic wait_reconfig_rise(longint unsigned prior, output longint unsigned rise,
                                  input string what);
  for (int i = 0; i < ROLE_IRQ_WAIT && irq_reconfig_rise == prior; i++) @(posedge clk);
  rise = irq_reconfig_rise;
  if (rise == prior) tb_error($sformatf("%s: rvr_irq_reconfig did not rise", what));
endtask

function automatic int next_role(int role);
  case (role)
    ROLE_TERMINAL: return ROLE_LOCAL;
    ROLE_LOCAL: return ROLE_GLOBAL;
    default: return ROLE_TERMINAL;
  endcase
endfunction

// polls ROLE_STATUS until busy clears and gives the window in which the change ended
task automatic role_end_window(string what, output logic [31:0] data,
                               output longint unsigned end_lo, output longint unsigned end_hi);
  longint unsigned asked;
  end_lo = cycle;
  data = 32'h1;
  for (int i = 0; i < 4000 && data[0]; i++) begin
    repeat (4) @(posedge clk);
    asked = cycle;
    ut.rd(ADDR_ROLE_STATUS, data);
    if (data[0]) end_lo = asked;
  end
  end_hi = cycle;
  if (data[0]) tb_error($sformatf("%s: role change still pending after 16,000 cycles", what));
endtask

// ---------------------------------------------------------------- role write at the end of a change

localparam integer IDLE_END = 13;
localparam integer AGAIN_TIMEOUT = 40;
localparam integer AGAIN_COMMIT_FIRST = 6;
localparam integer AGAIN_COMMIT_LAST = 18;
localparam integer AGAIN_ABORT_FIRST = AGAIN_TIMEOUT - 6;
localparam integer AGAIN_ABORT_LAST = AGAIN_TIMEOUT + 4;

// One trial after a change put in force: a change of p from r0 to r1 with
// nothing routed to p, so that it ends in E = w + 13, then k cycles after the
// first write a write of role r2 to p itself. A write taken up to E + 1 is
// refused and leaves ROLE_STATUS with the outcome of the first change, and one
// taken from E + 2 starts the change from r1 to r2.
task automatic again_commit_trial(int p, int k, ref int refused, ref int accepted,
                                  ref int edge_refused, ref int edge_accepted);
  int r0 = model.role[p];
  int r1 = next_role(r0);
  int r2 = next_role(r1);
  logic [1:0] resp;
  logic [31:0] data;
  longint unsigned w1;
  longint unsigned w2;
  longint unsigned rise_before;
  longint unsigned rise;
  longint unsigned e;
  longint unsigned end_lo;
  longint unsigned end_hi;
  ut.wr(REG_IRQ_STATUS, (32'h1 << IRQ_ROLE_DONE_BIT) | (32'h1 << IRQ_ROLE_ABORT_BIT));
  repeat (2) @(posedge clk);
  rise_before = irq_reconfig_rise;

  cfg_write(p, r1, resp, w1);
  if (resp != AXI_RESP_OKAY) begin
    tb_error($sformatf("role_again: role write %0d to %0d at port %0d answered %0d", r0, r1, p, resp));
    return;
  end
  model.role_change_start(p, r1);
  while (cycle < w1 + k) @(posedge clk);
  cfg_write(p, r2, resp, w2);

  // end of the first change
  wait_reconfig_rise(rise_before, rise, "role_again");
  if (rise == rise_before) return;
  e = rise - 2;
  model.role_change_end(0, e, rise);
  if (e != w1 + IDLE_END)
    tb_error($sformatf("role_again: change of idle port %0d written in %0d ended in %0d, %0d expected",
                       p, w1, e, w1 + IDLE_END));

  // the second write
  if (w2 <= e + 1 && resp != AXI_RESP_SLVERR)
    tb_error($sformatf("role_again: role write at port %0d taken at E + (%0d) was answered %0d, SLVERR expected",
                       p, longint'(w2) - longint'(e), resp));
  if (w2 >= e + 2 && resp != AXI_RESP_OKAY)
    tb_error($sformatf("role_again: role write at port %0d taken at E + (%0d) was answered %0d, OKAY expected",
                       p, longint'(w2) - longint'(e), resp));
  if (resp == AXI_RESP_SLVERR) begin
    refused++;
    if (w2 == e + 1) edge_refused++;
    ut.rd(ADDR_ROLE_STATUS, data);
    if (data != role_status_word(p, r1, ROLE_CODE_DONE, 0))
      tb_error($sformatf("role_again: ROLE_STATUS %h after a refusal at E + (%0d), %h expected", data,
                         longint'(w2) - longint'(e), role_status_word(p, r1, ROLE_CODE_DONE, 0)));
    ut.rd_expect(ut.port_reg(p, PREG_CFG), cfg_word(p, r1), '1, "role_again: PORT_CFG after a refusal");
  end else if (resp == AXI_RESP_OKAY) begin
    accepted++;
    if (w2 == e + 2) edge_accepted++;
    model.role_change_start(p, r2);
    ut.rd(ADDR_ROLE_STATUS, data);
    if ((data & ~32'h1) != role_status_word(p, r2, ROLE_CODE_DONE, 0))
      tb_error($sformatf("role_again: ROLE_STATUS %h after the role write at E + (%0d), %h with busy expected",
                         data, longint'(w2) - longint'(e), role_status_word(p, r2, ROLE_CODE_DONE, 1)));
    role_end_window("role_again", data, end_lo, end_hi);
    model.role_change_end(data[7:4] != ROLE_CODE_DONE, end_lo, end_hi);
    if (data != role_status_word(p, r2, ROLE_CODE_DONE, 0))
      tb_error($sformatf("role_again: ROLE_STATUS %h after the second change of port %0d", data, p));
    ut.rd_expect(ut.port_reg(p, PREG_CFG), cfg_word(p, r2), '1, "role_again: PORT_CFG after the second change");
  end else tb_error($sformatf("role_again: role write at port %0d answered %0d", p, resp));
  ut.rd_expect(REG_ROUTE_VERSION, 32'(model.route_version), '1, "role_again: ROUTE_VERSION");
endtask

// One trial after an abort: p has a packet that cannot leave, so a change of
// p ends with ABORT in E = w + T exactly. k cycles after the first write the
// same role is written again. A write taken up to E is refused, and one taken
// from E + 1 starts a new change, which aborts T cycles after its own write.
task automatic again_abort_trial(int p, int k, int keep_src, int keep_dst, ref int refused,
                                 ref int accepted, ref int edge_refused, ref int edge_accepted);
  int r0 = model.role[p];
  int r1 = next_role(r0);
  logic [1:0] resp;
  logic [31:0] data;
  longint unsigned w1;
  longint unsigned w2;
  longint unsigned rise_before;
  longint unsigned rise;
  longint unsigned e;
  ut.wr(REG_IRQ_STATUS, (32'h1 << IRQ_ROLE_DONE_BIT) | (32'h1 << IRQ_ROLE_ABORT_BIT));
  repeat (2) @(posedge clk);
  rise_before = irq_reconfig_rise;

  // Flits elsewhere keep the router checker's idle-credit rule away from the held packet.
  port_ctl(keep_src).send(gen_packet(keep_src, keep_dst, 1, 2));

  cfg_write(p, r1, resp, w1);
  if (resp != AXI_RESP_OKAY) begin
    tb_error($sformatf("role_again: role write %0d to %0d at port %0d answered %0d", r0, r1, p, resp));
    return;
  end
  model.role_change_start(p, r1);
  while (cycle < w1 + k) @(posedge clk);
  cfg_write(p, r1, resp, w2);

  // the first change times out
  e = w1 + AGAIN_TIMEOUT;
  wait_reconfig_rise(rise_before, rise, "role_again");
  if (rise == rise_before) return;
  if (rise != e + 2)
    tb_error($sformatf("role_again: change of port %0d written in %0d aborted with rvr_irq_reconfig rising in %0d, %0d expected",
                       p, w1, rise, e + 2));
  model.role_change_end(1, e, rise);
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_ROLE_ABORT_BIT);

  if (w2 <= e && resp != AXI_RESP_SLVERR)
    tb_error($sformatf("role_again: role write at port %0d taken at E + (%0d) of an abort was answered %0d, SLVERR expected",
                       p, longint'(w2) - longint'(e), resp));
  if (w2 >= e + 1 && resp != AXI_RESP_OKAY)
    tb_error($sformatf("role_again: role write at port %0d taken at E + (%0d) of an abort was answered %0d, OKAY expected",
                       p, longint'(w2) - longint'(e), resp));
  if (resp == AXI_RESP_SLVERR) begin
    refused++;
    if (w2 == e) edge_refused++;
    ut.rd(ADDR_ROLE_STATUS, data);
    if (data != role_status_word(p, r1, ROLE_CODE_ABORT, 0))
      tb_error($sformatf("role_again: ROLE_STATUS %h after a refusal at E + (%0d) of an abort, %h expected",
                         data, longint'(w2) - longint'(e), role_status_word(p, r1, ROLE_CODE_ABORT, 0)));
    ut.rd_expect(ut.port_reg(p, PREG_CFG), cfg_word(p, r0), '1, "role_again: PORT_CFG after an abort");
  end else if (resp == AXI_RESP_OKAY) begin
    accepted++;
    if (w2 == e + 1) edge_accepted++;
    model.role_change_start(p, r1);
    ut.rd(ADDR_ROLE_STATUS, data);
    if (data != role_status_word(p, r1, ROLE_CODE_ABORT, 1))
      tb_error($sformatf("role_again: ROLE_STATUS %h after the role write at E + (%0d) of an abort, %h expected",
                         data, longint'(w2) - longint'(e), role_status_word(p, r1, ROLE_CODE_ABORT, 1)));
    ut.rd(ut.port_reg(p, PREG_STATUS), data);
    if (!data[STATUS_ROLE_PEND_BIT] || data[PSTATUS_USABLE_BIT])
      tb_error($sformatf("role_again: PORT_STATUS %h of port %0d with the second change pending", data, p));

    // the second change aborts in its own w + T
    rise_before = irq_reconfig_rise;
    wait_reconfig_rise(rise_before, rise, "role_again");
    if (rise == rise_before) return;
    if (rise != w2 + AGAIN_TIMEOUT + 2)
      tb_error($sformatf("role_again: second change of port %0d written in %0d aborted with rvr_irq_reconfig rising in %0d, %0d expected",
                         p, w2, rise, w2 + AGAIN_TIMEOUT + 2));
    model.role_change_end(1, rise - 2, rise);
    ut.rd_expect(ADDR_ROLE_STATUS, role_status_word(p, r1, ROLE_CODE_ABORT, 0), '1,
                 "role_again: ROLE_STATUS after the second abort");
  end else tb_error($sformatf("role_again: role write at port %0d answered %0d", p, resp));
  ut.rd_expect(REG_ROUTE_VERSION, 32'(model.route_version), '1, "role_again: ROUTE_VERSION");
endtask

// A role write to the port of the change that has just ended, swept over the
// end cycle E: after a change put in force (accepted from E + 2) and after an
// abort (accepted from E + 1). E comes from rvr_irq_reconfig, which rises in
// E + 2, and after an abort also from the write and ROLE_TIMEOUT.
task automatic test_role_again();
  int p = local_ports[0];
  int src = term_ports[0];
  int keep_src = term_ports[term_ports.size()-1];
  int keep_dst = global_ports[0];
  int refused = 0;
  int accepted = 0;
  int edge_refused = 0;
  int edge_accepted = 0;
  int code;
  rvr_packet stuck;
  calm_links();
  wait_idle();

  // after a change put in force
  set_irq_enable(32'h1 << IRQ_ROLE_DONE_BIT);
  for (int k = AGAIN_COMMIT_FIRST; k <= AGAIN_COMMIT_LAST; k++)
    again_commit_trial(p, k, refused, accepted, edge_refused, edge_accepted);
  $display("role_again: after a change put in force, %0d writes refused (%0d in E + 1) and %0d accepted (%0d in E + 2)",
           refused, edge_refused, accepted, edge_accepted);
  if (edge_refused == 0 || edge_accepted == 0)
    tb_error("role_again: the sweep after a change put in force missed E + 1 or E + 2");
  if (model.role[p] != role_of[p]) ut.role_change(p, role_of[p], code);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);

  // after an abort
  refused = 0;
  accepted = 0;
  edge_refused = 0;
  edge_accepted = 0;
  hold_credits(p, 1);
  hold_one(src, p, stuck);
  ut.wr(ADDR_ROLE_TIMEOUT, AGAIN_TIMEOUT);
  set_irq_enable(32'h1 << IRQ_ROLE_ABORT_BIT);
  for (int k = AGAIN_ABORT_FIRST; k <= AGAIN_ABORT_LAST; k++)
    again_abort_trial(p, k, keep_src, keep_dst, refused, accepted, edge_refused, edge_accepted);
  $display("role_again: after an abort, %0d writes refused (%0d in E) and %0d accepted (%0d in E + 1)",
           refused, edge_refused, accepted, edge_accepted);
  if (edge_refused == 0 || edge_accepted == 0)
    tb_error("role_again: the sweep after an abort missed E or E + 1");
  hold_credits(p, 0);
  wait_delivered(stuck, 2000);
  if (!stuck.delivered) tb_error($sformatf("role_again: held packet %0d not delivered", stuck.id));
  ut.wr(ADDR_ROLE_TIMEOUT, ROLE_TIMEOUT_RESET);
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  inject_random(5);
endtask

// ---------------------------------------------------------------- bound of E and the new role

localparam integer BOUND_ROUTER = 30;
localparam integer BOUND_GROUP_STEP = 300;
localparam integer BOUND_HOLD = 60;
localparam integer BOUND_TAIL = 40;
localparam integer DRAIN_EXTRA = 2;

rvr_packet bound_a[$];
rvr_packet bound_b[$];
bit bound_stream_on;

// A and B packets arrive from another router and have x as their only
// candidate. A (phase 1, local flag clear) may take x only as a local port, B
// (phase 0, local flag set) only as a global port.
function automatic rvr_packet bound_packet(int src, bit kind_a, int group);
  bit [31:0] rw;
  bit [19:0] dest;
  if (kind_a) begin
    rw   = make_rw(PHASE_ONE_GLOBAL, 0, 0, 0, model.active_bank, 1);
    dest = make_dest(OWN_GROUP, BOUND_ROUTER, 0);
  end else begin
    rw   = make_rw(PHASE_SOURCE, 1, 0, 0, model.active_bank, 1);
    dest = make_dest(group, 0, 0);
  end
  return sb.make(src, kind_a ? LEVELS + 1 : LEVELS, 1, 1, dest, rw);
endfunction

// One A or B packet per cycle while the stream is on. Their fate is judged by
// the test against E, which the model learns only from the interrupt, so the
// scoreboard takes each of them as one whose route may have moved.
task automatic bound_stream(int src, int group);
  bit kind_a = 0;
  while (bound_stream_on) begin
    if (port_ctl(src).queued() < 2) begin
      rvr_packet p = bound_packet(src, kind_a, group);
      if (kind_a) bound_a.push_back(p);
      else bound_b.push_back(p);
      port_ctl(src).send(p);
      kind_a = !kind_a;
    end
    for (int i = bound_a.size() - 4; i < bound_a.size(); i++)
      if (i >= 0 && bound_a[i].injected) bound_a[i].strict = 0;
    for (int i = bound_b.size() - 4; i < bound_b.size(); i++)
      if (i >= 0 && bound_b[i].injected) bound_b[i].strict = 0;
    @(posedge clk);
  end
endtask

// router entry and group entry that hold x alone, in both banks
task automatic bound_tables(int x, int group);
  int only[$];
  only = '{x};
  for (int round = 0; round < 2; round++) begin
    int bank = 1 - model.active_bank;
    ut.bank_cmd(BANK_CMD_OPEN, bank);
    ut.tbl_write(TBL_ROUTER, bank, BOUND_ROUTER, router_entry(only));
    ut.tbl_write(TBL_GROUP, bank, group, group_entry(only));
    ut.bank_cmd(BANK_CMD_CLOSE, bank);
    if (round == 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  end
endtask

// A global port x changes to local while packets routed to it wait for its
// credits, which come back 60 cycles after the write. E, from the rise of
// rvr_irq_reconfig, must lie between w + 13 and the later of w + 13 and the
// last drained header plus 7, and after the credits came back. A stream of A
// and B packets from a local input shows which role the route lookups see:
// from the write's response to E the port is in no candidate set, and from
// E + 3 it is there as a local port.
task automatic test_role_bound();
  int x = global_ports[0];
  int src = local_ports[0];
  int d = term_ports[0];
  int group = (OWN_GROUP + BOUND_GROUP_STEP) % GROUPS;
  rvr_packet drain[$];
  rvr_packet stuck;
  logic [1:0] resp;
  logic [31:0] data;
  logic [31:0] unused;
  bit lost;
  longint unsigned w;
  longint unsigned r;
  longint unsigned e;
  longint unsigned h = 0;
  longint unsigned released;
  longint unsigned busy_read;
  longint unsigned rise_before;
  longint unsigned rise;
  longint unsigned disabled0;
  longint unsigned disabled1;
  longint unsigned noroute0;
  longint unsigned noroute1;
  int a_before = 0;
  int a_edge = 0;
  int a_after = 0;
  int b_in = 0;
  int b_edge = 0;
  int b_after = 0;
  int dropped = 0;
  int late = 0;
  int code;
  calm_links();
  wait_idle();
  bound_tables(x, group);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(32'h1 << IRQ_ROLE_DONE_BIT);
  ut.read_cnt(src, 8 * EVT_DROP_DISABLED, disabled0);
  ut.read_cnt(src, 8 * EVT_DROP_NOROUTE, noroute0);

  // packets routed to x as a global port wait for its credits
  hold_credits(x, 1);
  for (int i = 0; i < 4 * BUF_FLITS / MAX_PKT && stuck == null; i++) begin
    rvr_packet p = gen_packet(d, x, MAX_PKT, 1);
    drain.push_back(p);
    port_ctl(d).send(p);
    wait_delivered(p, FLOW_SETTLE);
    if (!p.delivered) stuck = p;
  end
  if (stuck == null) begin
    tb_error($sformatf("role_bound: no packet waits toward port %0d with its credits held", x));
    hold_credits(x, 0);
    return;
  end
  for (int i = 0; i < DRAIN_EXTRA; i++) begin
    drain.push_back(gen_packet(d, x, MAX_PKT, 1));
    port_ctl(d).send(drain[$]);
  end
  repeat (40) @(posedge clk);

  // the role write, then the stream from the cycle after its response
  rise_before = irq_reconfig_rise;
  ut.transfer(1, ut.port_reg(x, PREG_CFG), cfg_word(x, ROLE_LOCAL), 4'hF, unused, resp, lost);
  w = write_taken();
  @(negedge clk);
  r = axi_b_cycle;
  if (resp != AXI_RESP_OKAY) tb_error($sformatf("role_bound: role write at port %0d answered %0d", x, resp));
  model.role_change_start(x, ROLE_LOCAL);
  bound_a.delete();
  bound_b.delete();
  bound_stream_on = 1;
  fork
    bound_stream(src, group);
  join_none

  // busy while the drain waits, then the credits come back
  while (cycle < w + IDLE_END + 4) @(posedge clk);
  for (int i = 0; i < 3; i++) begin
    read_at(ADDR_ROLE_STATUS, data, busy_read);
    if (!data[0])
      tb_error($sformatf("role_bound: ROLE_STATUS %h in cycle %0d, with packets routed to port %0d still held",
                         data, busy_read, x));
  end
  while (cycle < w + BOUND_HOLD) @(posedge clk);
  watch_out_credit(x);
  hold_credits(x, 0);
  wait_reconfig_rise(rise_before, rise, "role_bound");
  e = rise - 2;
  released = out_crd_first;
  model.role_change_end(0, e, rise);
  repeat (BOUND_TAIL) @(posedge clk);
  bound_stream_on = 0;
  wait_idle();

  // E against the write, the credits and the last drained header
  foreach (drain[i]) begin
    if (!drain[i].delivered) tb_error($sformatf("role_bound: packet %0d toward port %0d not delivered", drain[i].id, x));
    else if (drain[i].head_out_cycle > h) h = drain[i].head_out_cycle;
  end
  foreach (bound_b[i])
    if (bound_b[i].delivered && bound_b[i].head_out_cycle > h) h = bound_b[i].head_out_cycle;
  $display("role_bound: write taken in %0d, response in %0d, credits back in %0d, last drained header in %0d, E = %0d (w + %0d, h + %0d)",
           w, r, released, h, e, longint'(e) - longint'(w), longint'(e) - longint'(h));
  if (e < w + IDLE_END) tb_error($sformatf("role_bound: E = %0d is before w + 13 = %0d", e, w + IDLE_END));
  if (e > w + IDLE_END && e > h + 7)
    tb_error($sformatf("role_bound: E = %0d is after both w + 13 = %0d and h + 7 = %0d", e,
                       w + IDLE_END, h + 7));
  if (released == 0 || e <= released)
    tb_error($sformatf("role_bound: E = %0d, but the credits of the held packets came back in %0d", e,
                       released));
  if (stuck.head_out_cycle <= released)
    tb_error($sformatf("role_bound: held packet %0d left in %0d, before its credits in %0d", stuck.id,
                       stuck.head_out_cycle, released));

  // which role the lookups saw, by first route cycle (header on the pins plus one)
  foreach (bound_a[i]) begin
    rvr_packet p = bound_a[i];
    longint unsigned f = p.inject_cycle + 2;
    if (!p.injected) continue;
    if (!p.delivered) dropped++;
    if (f <= e) begin
      a_before++;
      if (p.delivered)
        tb_error($sformatf("role_bound: A packet %0d, first route cycle %0d (E + (%0d)), left on port %0d as a local hop",
                           p.id, f, longint'(f) - longint'(e), exit_port[p.id]));
    end else if (f <= e + 2) a_edge++;
    else begin
      a_after++;
      if (!p.delivered || exit_port[p.id] != x) begin
        late++;
        tb_error($sformatf("role_bound: A packet %0d, first route cycle %0d (E + (%0d)), did not leave on port %0d as a local hop",
                           p.id, f, longint'(f) - longint'(e), x));
      end
    end
  end
  foreach (bound_b[i]) begin
    rvr_packet p = bound_b[i];
    longint unsigned f = p.inject_cycle + 2;
    if (!p.injected) continue;
    if (!p.delivered) dropped++;
    if (f <= e) b_in++;
    else if (f <= e + 2) b_edge++;
    else b_after++;
    if (p.delivered)
      tb_error($sformatf("role_bound: B packet %0d, first route cycle %0d (write response in %0d, E + (%0d)), left on port %0d as a global hop",
                         p.id, f, r, longint'(f) - longint'(e), exit_port[p.id]));
  end
  $display("role_bound: A packets %0d routed by E, %0d in E + 1 and E + 2, %0d from E + 3 (%0d not out on port %0d); B packets %0d, %0d and %0d",
           a_before, a_edge, a_after, late, x, b_in, b_edge, b_after);
  if (a_before == 0 || a_after == 0 || b_in == 0 || b_after == 0)
    tb_error("role_bound: the stream did not cover both sides of E");

  // B is switched off under the old role up to E and not counted under the new one
  ut.read_cnt(src, 8 * EVT_DROP_DISABLED, disabled1);
  ut.read_cnt(src, 8 * EVT_DROP_NOROUTE, noroute1);
  $display("role_bound: input %0d counted %0d DROP_DISABLED and %0d DROP_NOROUTE for %0d dropped stream packets",
           src, disabled1 - disabled0, noroute1 - noroute0, dropped);
  if (disabled1 - disabled0 < longint'(b_in) || disabled1 - disabled0 > longint'(b_in + b_edge))
    tb_error($sformatf("role_bound: DROP_DISABLED of port %0d grew by %0d, %0d to %0d expected", src,
                       disabled1 - disabled0, b_in, b_in + b_edge));
  if (disabled1 - disabled0 + noroute1 - noroute0 != longint'(dropped))
    tb_error($sformatf("role_bound: DROP_DISABLED and DROP_NOROUTE of port %0d grew by %0d for %0d dropped packets",
                       src, disabled1 - disabled0 + noroute1 - noroute0, dropped));
  ut.rd_expect(ADDR_ROLE_STATUS, role_status_word(x, ROLE_LOCAL, ROLE_CODE_DONE, 0), '1,
               "role_bound: ROLE_STATUS");
  ut.rd_expect(ut.port_reg(x, PREG_CFG), cfg_word(x, ROLE_LOCAL), '1, "role_bound: PORT_CFG");
  ut.rd_expect(REG_ROUTE_VERSION, 32'(model.route_version), '1, "role_bound: ROUTE_VERSION");

  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  ut.role_change(x, role_of[x], code);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  inject_random(5);
endtask

// ---------------------------------------------------------------- credit advertisement round

typedef struct {
  longint unsigned t;
  int vc;
  bit pool;
  int count;
} crd_message_t;

int round_port = -1;
bit round_armed;
bit round_open;
bit round_done;
bit round_cut;
bit round_up;
bit round_up_last;
longint unsigned round_rise;
crd_message_t round_msgs[$];
int round_after;

// Collects the messages on rvr_in_crd_* of round_port from the rise of its
// link up to the first cycle without one, then counts the messages after it.
always @(posedge clk) begin
  if (round_port >= 0) begin
    round_up = link_up[round_port];
    if (round_up && !round_up_last && round_armed) begin
      round_armed = 0;
      round_open = 1;
      round_done = 0;
      round_cut = 0;
      round_after = 0;
      round_rise = cycle;
      round_msgs.delete();
    end
    if (round_open) begin
      if (!round_up) begin
        round_open = 0;
        round_done = 1;
        round_cut  = 1;
      end else if (in_crd_valid[round_port])
        round_msgs.push_back('{cycle, int'(in_crd_vc[VC_BITS*round_port+:VC_BITS]),
                               in_crd_pool[round_port],
                               int'(in_crd_count[CRD_COUNT_BITS*round_port+:CRD_COUNT_BITS])});
      else if (round_msgs.size() > 0) begin
        round_open = 0;
        round_done = 1;
      end
    end else if (round_done && round_up && in_crd_valid[round_port]) round_after++;
    round_up_last = round_up;
  end
end

task automatic round_watch(int s);
  round_up_last = link_up[s];
  round_port = s;
endtask

// pool index of a message: the VC for reserved credits, VCS for shared ones
function automatic int round_pool(crd_message_t m);
  return m.pool == POOL_SHARED ? VCS : m.vc;
endfunction

// the free space that the input must advertise, from the sender's credits
function automatic void sender_space(int s, ref int space[VCS+1]);
  rvr_link_ctl c = port_ctl(s);
  for (int v = 0; v < VCS; v++) space[v] = c.tx_rsv[v];
  space[VCS] = c.tx_shr;
endfunction

task automatic round_wait(int s, string what);
  for (int i = 0; i < 3000 && !round_done; i++) @(posedge clk);
  if (!round_done) tb_error($sformatf("crd_round %s: no advertisement at port %0d", what, s));
endtask

// The round must hold exactly the pools with space, each once with its whole
// space, in consecutive cycles, and nothing may follow while nothing frees.
task automatic round_exact(int s, int space[VCS+1], string what);
  int sent[VCS+1];
  int pools = 0;
  int expect_pools = 0;
  string text = "";
  round_wait(s, what);
  repeat (30) @(posedge clk);
  for (int k = 0; k <= VCS; k++) begin
    sent[k] = -1;
    if (space[k] > 0) expect_pools++;
  end
  foreach (round_msgs[i]) begin
    int k = round_pool(round_msgs[i]);
    text = {text, $sformatf(" %0d:%0d", k, round_msgs[i].count)};
    if (sent[k] >= 0)
      tb_error($sformatf("crd_round %s: pool %0d sent twice in the round at port %0d", what, k, s));
    else pools++;
    sent[k] = round_msgs[i].count;
  end
  $display("crd_round %s: port %0d link up in %0d, round of %0d messages from %0d (pool:count%s), %0d messages after it",
           what, s, round_rise, round_msgs.size(),
           round_msgs.size() > 0 ? round_msgs[0].t : 0, text, round_after);
  if (round_cut) tb_error($sformatf("crd_round %s: link of port %0d fell in the round", what, s));
  if (pools != expect_pools || round_msgs.size() != expect_pools)
    tb_error($sformatf("crd_round %s: %0d messages over %0d pools at port %0d, %0d pools have space",
                       what, round_msgs.size(), pools, s, expect_pools));
  for (int k = 0; k <= VCS; k++)
    if (space[k] > 0 && sent[k] != space[k])
      tb_error($sformatf("crd_round %s: pool %0d advertised %0d credits at port %0d, it has %0d free",
                         what, k, sent[k] < 0 ? 0 : sent[k], s, space[k]));
  if (round_after != 0)
    tb_error($sformatf("crd_round %s: %0d credit messages after the round at port %0d with nothing freed",
                       what, round_after, s));
endtask

// 9-flit class 1 packets from s toward x, whose credits are held, until the
// input of s holds a whole packet, then on a second VC until its reserved
// pool is full
task automatic round_fill(int s, int x, ref rvr_packet sent[$]);
  hold_credits(x, 1);
  for (int i = 0; i < 8 * BUF_FLITS / MAX_PKT && input_backlog(s) < MAX_PKT; i++) begin
    rvr_packet p = sb.make(s, LEVELS, 1, MAX_PKT, direct_dest[x], 32'h0);
    sent.push_back(p);
    port_ctl(s).send(p);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  for (int i = 0; i < 4 && port_ctl(s).tx_rsv[LEVELS+1] > 0; i++) begin
    rvr_packet p = sb.make(s, LEVELS + 1, 1, port_ctl(s).tx_rsv[LEVELS+1], direct_dest[x], 32'h0);
    sent.push_back(p);
    port_ctl(s).send(p);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  if (input_backlog(s) < MAX_PKT || port_ctl(s).tx_rsv[LEVELS+1] != 0 || port_ctl(s).queued() != 0)
    tb_error($sformatf("crd_round: input %0d holds only %0d flits, %0d reserved credits of VC %0d free, %0d packets not sent",
                       s, input_backlog(s), port_ctl(s).tx_rsv[LEVELS+1], LEVELS + 1,
                       port_ctl(s).queued()));
  repeat (40) @(posedge clk);
endtask

task automatic round_drop(int s, int down);
  round_armed = 1;
  round_done = 0;
  port_ctl(s).drop(down, 0);
  wait_link_state(s, 0);
endtask

localparam integer ROUND_DOWN = 10;
localparam integer ROUND_DOWN_LONG = 400;
localparam integer ROUND_SWEEP = 16;
localparam [11:0] ROUND_RSV_SET = 12'h0F3;

// The advertisement at every rise of a link, seen at rvr_in_crd_*: an idle
// input, an input holding a packet in a full reserved pool, credits freed
// while the link was down, a smaller reserved set, and releases swept over
// the round so that credits free while it runs.
task automatic test_crd_round();
  int s = term_ports[term_ports.size()-1];
  int x = local_ports[0];
  int space[VCS+1];
  int full[VCS+1];
  int sweep_ok = 0;
  int sweep_merged = 0;
  rvr_packet sent[$];
  calm_links();
  wait_idle();
  round_watch(s);
  for (int v = 0; v < VCS; v++) full[v] = MAX_PKT;
  full[VCS] = BUF_FLITS - VCS * MAX_PKT;

  // idle input
  round_drop(s, ROUND_DOWN);
  round_exact(s, full, "idle");

  // a packet held in the input
  round_fill(s, x, sent);
  sender_space(s, space);
  round_drop(s, ROUND_DOWN);
  round_exact(s, space, "held");

  // the held packets leave while the link is down
  round_drop(s, ROUND_DOWN_LONG);
  hold_credits(x, 0);
  foreach (sent[i]) wait_delivered(sent[i], 2000);
  foreach (sent[i])
    if (!sent[i].delivered) tb_error($sformatf("crd_round: packet %0d not delivered", sent[i].id));
  if (port_ctl(s).up) tb_error($sformatf("crd_round: link of port %0d up again before the packets left", s));
  round_exact(s, full, "freed while down");
  sent.delete();

  // a smaller reserved set
  ut.set_link_en(s, 0);
  wait_link_state(s, 0);
  ut.set_rsv_vc(s, ROUND_RSV_SET);
  for (int v = 0; v < VCS; v++) space[v] = ROUND_RSV_SET[v] ? MAX_PKT : 0;
  space[VCS] = BUF_FLITS - 6 * MAX_PKT;
  round_armed = 1;
  round_done  = 0;
  ut.set_link_en(s, 1);
  round_exact(s, space, "six reserved VCs");
  for (int i = 0; i < 12; i++) port_ctl(s).send(gen_packet(s, -1, 0, 1 + i % 3));
  wait_idle();
  ut.set_link_en(s, 0);
  wait_link_state(s, 0);
  ut.set_rsv_vc(s, RSV_VC_RESET);
  round_armed = 1;
  round_done  = 0;
  ut.set_link_en(s, 1);
  round_exact(s, full, "every VC reserved again");

  // Releases swept over the round. Which pool frees when is timing inside the
  // router, so each round is held to its rule: every pool that had space sends
  // once in it, with at least that space, and no pool sends twice in it.
  for (int k = 0; k < ROUND_SWEEP; k++) begin
    int sent_count[VCS+1];
    bit repeat_seen = 0;
    bit ok = 1;
    bit merged = 0;
    round_fill(s, x, sent);
    sender_space(s, space);
    round_drop(s, ROUND_DOWN);
    repeat (ROUND_DOWN - 6 + k) @(posedge clk);
    hold_credits(x, 0);
    round_wait(s, "sweep");
    for (int j = 0; j <= VCS; j++) sent_count[j] = -1;
    foreach (round_msgs[i]) begin
      int j = round_pool(round_msgs[i]);
      if (sent_count[j] >= 0) repeat_seen = 1;
      if (!repeat_seen) sent_count[j] = round_msgs[i].count;
    end
    for (int j = 0; j <= VCS; j++) begin
      if (sent_count[j] > space[j]) merged = 1;
      if (space[j] > 0 && sent_count[j] < space[j]) begin
        ok = 0;
        tb_error($sformatf("crd_round sweep %0d: pool %0d of port %0d advertised %0d credits in its round, it had %0d free at the fall",
                           k, j, s, sent_count[j] < 0 ? 0 : sent_count[j], space[j]));
      end
    end
    if (ok) sweep_ok++;
    if (merged) sweep_merged++;
    foreach (sent[i]) wait_delivered(sent[i], 2000);
    sent.delete();
    wait_idle();
  end
  $display("crd_round: %0d of %0d rounds with credits freed around them kept the rule, %0d of them with a freed credit inside",
           sweep_ok, ROUND_SWEEP, sweep_merged);
  if (sweep_merged == 0) tb_error("crd_round: no credit freed inside a round of the sweep");
  round_port = -1;
  inject_random(5);
endtask

// ---------------------------------------------------------------- peer check of a remap walk

localparam integer PEER_VC = 9;
localparam integer PEER_FLAP = 8;
localparam integer PEER_GRACE = 18;
localparam integer PEER_POLLS = 60;

// a map entry of PORT_VC_MAP0 or PORT_VC_MAP1, written with link enable clear
task automatic map_entry_write(int p, int entry, int vc);
  logic [15:0] addr = ut.port_reg(p, entry < 8 ? PREG_VC_MAP0 : PREG_VC_MAP1);
  logic [31:0] data;
  int slot = entry % 8;
  ut.rd(addr, data);
  data[4*slot+:4] = vc[3:0];
  ut.wr(addr, data);
  model.vc_map[p][entry] = vc[3:0];
endtask

// The walk of a remap of class 1 level 0 to VC 9 over ports p1 and p2 waits
// at p1 behind a packet whose upstream has stopped. Meanwhile the link of p2
// falls and rises, and its new session does not reserve VC 9. The swap at p2
// goes ahead, and PORT_RCF bit 28 of p2 reads 1 from the first cycle in which
// PORT_VC_MAP reads the new entry, which reads of both registers in turn must
// show, and IRQ_STATUS bit 8 two cycles later.
task automatic test_peer_walk();
  int p1 = local_ports[0];
  int p2 = global_ports[0];
  int src = term_ports[0];
  int entry = LEVELS;
  rvr_link_ctl c2 = port_ctl(p2);
  bit [63:0] ports;
  longint unsigned sent;
  longint unsigned cmd_before;
  longint unsigned first_msg;
  longint unsigned old_map_last = 0;
  longint unsigned new_map_first = 0;
  longint unsigned miss_first = 0;
  longint unsigned clear_last = 0;
  longint unsigned rise_before;
  rvr_packet stuck;
  int status;
  int at;
  logic [31:0] data;
  calm_links();
  wait_idle();
  ut.wr(REG_QUIESCE_BOUND, QUIESCE_MAX);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(32'h1 << IRQ_PEER_MISS_BIT);

  // VC 9 unused at p2: class 3 level 0 joins class 2 level 0 on VC 6
  ut.set_link_en(p2, 0);
  wait_link_state(p2, 0);
  map_entry_write(p2, 3 * LEVELS, 2 * LEVELS);
  ut.set_link_en(p2, 1);
  wait_link_state(p2, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(p2, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != 12'hFFF)
    tb_error($sformatf("peer_walk: PORT_RCF %h of port %0d before the remap", data, p2));

  // a packet in progress on p1 whose upstream stops after three flits
  sent  = port_ctl(src).tx_flits;
  stuck = gen_packet(src, p1, MAX_PKT, 1);
  port_ctl(src).send(stuck);
  while (port_ctl(src).tx_flits < sent + 3) @(posedge clk);
  port_ctl(src).tx_enable = 0;
  repeat (30) @(posedge clk);

  ports = port_bit(p1) | port_bit(p2);
  cmd_before = rcf_cmd_cycle;
  rise_before = irq_link_rise;
  fork
    ut.remap(ports, entry, PEER_VC, status, at);
    begin
      logic [31:0] map0;
      logic [31:0] rcf;
      longint unsigned at_map;
      longint unsigned at_rcf;
      for (int i = 0; i < 2000 && rcf_cmd_cycle == cmd_before; i++) @(posedge clk);

      // p2 flaps, and its next router no longer reserves VC 9
      c2.ds_rsv_set = 12'hFFF & ~(12'h1 << PEER_VC);
      c2.ds_buf_flits = BUF_FLITS - MAX_PKT;
      c2.drop(PEER_FLAP, 0);
      wait_link_state(p2, 0);
      watch_out_credit(p2);
      wait_link_state(p2, 1);
      for (int i = 0; i < 200 && out_crd_first == 0; i++) @(posedge clk);
      first_msg = out_crd_first;
      while (cycle < first_msg + PEER_GRACE + 6) @(posedge clk);
      ut.rd(ut.port_reg(p2, PREG_RCF), data);
      if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != c2.ds_rsv_set)
        tb_error($sformatf("peer_walk: PORT_RCF %h of port %0d after the flap, before the walk reached it",
                           data, p2));
      ut.rd(ut.port_reg(p1, PREG_VC_MAP0), map0);
      ut.rd(ut.port_reg(p2, PREG_VC_MAP0), data);
      if (map0[4*entry+:4] != 4'(entry) || data[4*entry+:4] != 4'(entry))
        tb_error($sformatf("peer_walk: PORT_VC_MAP0 %h at port %0d and %h at port %0d before the upstream resumed",
                           map0, p1, data, p2));
      ut.rd(ADDR_RCF_STATUS, data);
      if (!data[0]) tb_error($sformatf("peer_walk: RCF_STATUS %h, the walk ended before the upstream resumed", data));
      ut.rd(REG_IRQ_STATUS, data);
      if (data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_walk: IRQ_STATUS %h before the swap at port %0d", data, p2));

      // the walk reaches p2; the map and PORT_RCF are read in turn
      port_ctl(src).tx_enable = 1;
      for (int i = 0; i < PEER_POLLS && (miss_first == 0 || new_map_first == 0); i++) begin
        read_at(ut.port_reg(p2, PREG_VC_MAP0), map0, at_map);
        if (map0[4*entry+:4] == 4'(PEER_VC)) begin
          if (new_map_first == 0) new_map_first = at_map;
        end else begin
          old_map_last = at_map;
          if (miss_first != 0)
            tb_error($sformatf("peer_walk: PORT_VC_MAP0 %h of port %0d in %0d, PORT_RCF bit 28 already read 1 in %0d",
                               map0, p2, at_map, miss_first));
        end
        read_at(ut.port_reg(p2, PREG_RCF), rcf, at_rcf);
        if (rcf[RCF_PEER_MISS_BIT]) begin
          if (miss_first == 0) miss_first = at_rcf;
        end else begin
          clear_last = at_rcf;
          if (new_map_first != 0)
            tb_error($sformatf("peer_walk: PORT_RCF %h of port %0d in %0d, PORT_VC_MAP0 read the new entry in %0d",
                               rcf, p2, at_rcf, new_map_first));
        end
      end
    end
  join
  $display("peer_walk: first credit of the new session of port %0d in %0d; map read old in %0d and new in %0d, bit 28 read 0 in %0d and 1 in %0d, rvr_irq_link rose in %0d",
           p2, first_msg, old_map_last, new_map_first, clear_last, miss_first, irq_link_rise);
  if (status != RCF_ST_DONE) tb_error($sformatf("peer_walk: remap status %0d at port %0d, DONE expected", status, at));
  ut.rd_expect(ADDR_RCF_DONE0, 32'(ports[31:0]), '1, "peer_walk: RCF_DONE0");
  if (new_map_first == 0 || miss_first == 0)
    tb_error($sformatf("peer_walk: port %0d never showed the new map with PORT_RCF bit 28", p2));
  if (irq_link_rise == rise_before)
    tb_error("peer_walk: rvr_irq_link did not rise for PORT_RCF bit 28");
  else if (irq_link_rise < old_map_last + 3 || irq_link_rise > new_map_first + 2)
    tb_error($sformatf("peer_walk: rvr_irq_link rose in %0d, between %0d and %0d expected", irq_link_rise,
                       old_map_last + 3, new_map_first + 2));
  ut.rd(ut.port_reg(p2, PREG_RCF), data);
  if (!data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_walk: PORT_RCF %h of port %0d after the walk", data, p2));
  ut.rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_walk: IRQ_STATUS %h after the walk", data));
  wait_delivered(stuck, 2000);
  if (!stuck.delivered) tb_error($sformatf("peer_walk: packet %0d on port %0d not delivered", stuck.id, p1));

  // class 1 level 0 leaves p2 on VC 9 with shared credits alone
  for (int i = 0; i < 8; i++) port_ctl(src).send(gen_packet(src, p2, 0, 1));
  wait_idle();

  c2.ds_rsv_set = 12'hFFF;
  c2.ds_buf_flits = BUF_FLITS;
  relink(p2);
  ut.rd(ut.port_reg(p2, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_walk: PORT_RCF %h of port %0d with VC 9 reserved again", data, p2));
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  inject_random(5);
endtask

// ---------------------------------------------------------------- map write with the link still up

// With link enable clear but the link still up, a PORT_VC_MAP write onto VC 9,
// which PORT_DS_POOL reserves and this session has not advertised, is accepted
// and makes PORT_RCF bit 28 read 1 from the cycle after the write is taken,
// so rvr_irq_link rises two cycles later. Bit 28 reads 0 once the link is down.
task automatic test_peer_map_up();
  int x = local_ports[0];
  int entry = 3 * LEVELS;
  rvr_link_ctl c = port_ctl(x);
  logic [1:0] resp;
  logic [31:0] data;
  logic [31:0] map1;
  logic [31:0] unused;
  bit lost;
  longint unsigned w;
  longint unsigned prior;
  longint unsigned after;
  longint unsigned rise_before;
  calm_links();
  wait_idle();
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(32'h1 << IRQ_PEER_MISS_BIT);

  // a session whose next router does not reserve VC 9, with the map off it
  ut.set_link_en(x, 0);
  wait_link_state(x, 0);
  map_entry_write(x, entry, 2 * LEVELS);
  c.ds_rsv_set = 12'hFFF & ~(12'h1 << PEER_VC);
  c.ds_buf_flits = BUF_FLITS - MAX_PKT;
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != c.ds_rsv_set)
    tb_error($sformatf("peer_map_up: PORT_RCF %h of port %0d with the map off VC %0d", data, x, PEER_VC));

  // link enable falls, the link stays up
  link_en_hold[x] = 1;
  ut.set_link_en(x, 0);
  repeat (8) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_STATUS), data);
  if (!data[PSTATUS_LINK_UP_BIT] || data[PSTATUS_LINK_EN_BIT] || link_en[x] || !link_up[x])
    tb_error($sformatf("peer_map_up: PORT_STATUS %h, rvr_link_en %b, rvr_link_up %b", data, link_en[x],
                       link_up[x]));
  read_at(ut.port_reg(x, PREG_RCF), data, prior);
  if (data[RCF_PEER_MISS_BIT]) tb_error($sformatf("peer_map_up: PORT_RCF %h before the map write", data));

  // entry 9 back onto VC 9
  rise_before = irq_link_rise;
  ut.rd(ut.port_reg(x, PREG_VC_MAP1), map1);
  map1[4*(entry-8)+:4] = 4'(PEER_VC);
  ut.transfer(1, ut.port_reg(x, PREG_VC_MAP1), map1, 4'hF, unused, resp, lost);
  w = write_taken();
  if (resp != AXI_RESP_OKAY)
    tb_error($sformatf("peer_map_up: PORT_VC_MAP1 write %h with link enable clear answered %0d", map1, resp));
  else model.vc_map[x][entry] = PEER_VC;
  read_at(ut.port_reg(x, PREG_RCF), data, after);
  $display("peer_map_up: map write taken in %0d, PORT_RCF read %h in %0d, rvr_irq_link rose in %0d",
           w, data, after, irq_link_rise);
  if (!data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_map_up: PORT_RCF %h in %0d after the map write taken in %0d", data, after, w));
  repeat (4) @(posedge clk);
  if (irq_link_rise == rise_before || irq_link_rise != w + 3)
    tb_error($sformatf("peer_map_up: rvr_irq_link rose in %0d, %0d expected (write taken in %0d)",
                       irq_link_rise == rise_before ? 0 : irq_link_rise, w + 3, w));
  ut.rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_map_up: IRQ_STATUS %h after the map write", data));

  // the link falls at last
  link_en_hold[x] = 0;
  wait_link_state(x, 0);
  repeat (4) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != 0)
    tb_error($sformatf("peer_map_up: PORT_RCF %h of port %0d with the link down", data, x));

  // a session that reserves every VC
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PEER_MISS_BIT);
  c.ds_rsv_set = 12'hFFF;
  c.ds_buf_flits = BUF_FLITS;
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_map_up: PORT_RCF %h of port %0d with every VC reserved", data, x));
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_PEER_MISS_BIT])
    tb_error($sformatf("peer_map_up: IRQ_STATUS %h after a session with every VC reserved", data));
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  inject_random(5);
endtask

// ---------------------------------------------------------------- peer miss and the remap command's map

localparam integer CMD_READS = 12;

bit peer_watch_stop;

// reads of PORT_RCF of x while a remap command is handled, each with bit 28 at want
task automatic peer_miss_watch(int x, bit want, string what);
  logic [31:0] data;
  longint unsigned at;
  int reads = 0;
  while (!peer_watch_stop || reads < CMD_READS) begin
    read_at(ut.port_reg(x, PREG_RCF), data, at);
    reads++;
    if (data[RCF_PEER_MISS_BIT] != want || data[RCF_PEER_NONE_BIT])
      tb_error($sformatf("peer_cmd_map: PORT_RCF %h of port %0d in %0d %s, bit 28 at %0d expected", data,
                         x, at, what, want));
  end
endtask

task automatic peer_irq_clear_expect(string what);
  logic [31:0] data;
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_PEER_MISS_BIT] || irq_link)
    tb_error($sformatf("peer_cmd_map: IRQ_STATUS %h, rvr_irq_link %b %s", data, irq_link, what));
endtask

// PORT_RCF bit 28 follows the map that the port uses, whatever map a remap
// command names. The next router of x leaves VC 9 out of its reserved set.
// A command that would put x on VC 9 is refused, and bit 28 stays 0. With x
// back on VC 9, a command that moves entry 9 off it over p1 and x aborts at
// p1, so x keeps VC 9 and bit 28 stays 1. A walk over p1 alone leaves it at
// 1 as well, and only the walk that swaps x clears it. Bit 28 never rises
// in all this, so IRQ_STATUS bit 8 stays clear.
task automatic test_peer_cmd_map();
  int p1 = local_ports[0];
  int x = global_ports[0];
  int src = term_ports[0];
  int entry = 3 * LEVELS;
  int off_vc = 2 * LEVELS;
  rvr_link_ctl c = port_ctl(x);
  longint unsigned sent;
  longint unsigned rise_before;
  rvr_packet stuck;
  int status;
  int at;
  logic [31:0] data;
  calm_links();
  wait_idle();
  if (p1 >= x) tb_error($sformatf("peer_cmd_map: port %0d must come before port %0d in the walk", p1, x));
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(32'h1 << IRQ_PEER_MISS_BIT);

  // a session without VC 9 at the peer, with x off VC 9
  ut.set_link_en(x, 0);
  wait_link_state(x, 0);
  map_entry_write(x, entry, off_vc);
  c.ds_rsv_set = 12'hFFF & ~(12'h1 << PEER_VC);
  c.ds_buf_flits = BUF_FLITS - MAX_PKT;
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != c.ds_rsv_set)
    tb_error($sformatf("peer_cmd_map: PORT_RCF %h of port %0d with the map off VC %0d", data, x, PEER_VC));
  peer_irq_clear_expect("with the map off the missing VC");

  // class 1 level 0 onto VC 9 is refused with PEER
  rise_before = irq_link_rise;
  peer_watch_stop = 0;
  fork
    begin
      ut.remap(port_bit(x), LEVELS, PEER_VC, status, at);
      peer_watch_stop = 1;
    end
    peer_miss_watch(x, 0, "around a refused command onto the missing VC");
  join
  repeat (4) @(posedge clk);
  peer_irq_clear_expect("after a refused command");
  if (irq_link_rise != rise_before) tb_error("peer_cmd_map: rvr_irq_link rose for a refused command");

  // x back on VC 9: bit 28 reads 1 and sets bit 8, which is then cleared
  ut.set_link_en(x, 0);
  wait_link_state(x, 0);
  map_entry_write(x, entry, PEER_VC);
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_cmd_map: PORT_RCF %h of port %0d with the map on VC %0d", data, x, PEER_VC));
  ut.rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_cmd_map: IRQ_STATUS %h after bit 28 rose", data));
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PEER_MISS_BIT);
  repeat (2) @(posedge clk);
  peer_irq_clear_expect("after the clear");

  // a command onto an advertised VC, refused while the map keeps VC 9
  ut.remap(port_bit(x), LEVELS, 0, status, at);
  if (status != RCF_ST_PEER || at != x)
    tb_error($sformatf("peer_cmd_map: remap of entry %0d to VC 0 with VC %0d still mapped ended %0d at port %0d",
                       LEVELS, PEER_VC, status, at));

  // a walk over p1 and x that times out at p1 behind a stopped upstream
  ut.wr(REG_QUIESCE_BOUND, 40);
  sent  = port_ctl(src).tx_flits;
  stuck = gen_packet(src, p1, MAX_PKT, 3);
  port_ctl(src).send(stuck);
  while (port_ctl(src).tx_flits < sent + 3) @(posedge clk);
  port_ctl(src).tx_enable = 0;
  repeat (30) @(posedge clk);
  rise_before = irq_link_rise;
  peer_watch_stop = 0;
  fork
    begin
      ut.remap(port_bit(p1) | port_bit(x), entry, off_vc, status, at);
      peer_watch_stop = 1;
    end
    peer_miss_watch(x, 1, "while a walk that names it is held at an earlier port");
  join
  if (status != RCF_ST_ABORT || at != p1)
    tb_error($sformatf("peer_cmd_map: remap status %0d at port %0d, ABORT at %0d expected", status, at, p1));
  ut.rd_expect(ADDR_RCF_DONE0, 32'h0, '1, "peer_cmd_map: RCF_DONE0 after the abort");
  ut.rd(ut.port_reg(x, PREG_VC_MAP1), data);
  if (data[4*(entry-8)+:4] != 4'(PEER_VC))
    tb_error($sformatf("peer_cmd_map: PORT_VC_MAP1 %h of port %0d after the abort", data, x));
  repeat (4) @(posedge clk);
  peer_irq_clear_expect("after the abort");
  if (irq_link_rise != rise_before) tb_error("peer_cmd_map: rvr_irq_link rose during the aborted walk");
  port_ctl(src).tx_enable = 1;
  wait_delivered(stuck, 2000);
  if (!stuck.delivered) tb_error($sformatf("peer_cmd_map: packet %0d on port %0d not delivered", stuck.id, p1));
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_RECONFIG_ABORT);

  // a walk over p1 alone
  ut.wr(REG_QUIESCE_BOUND, QUIESCE_MAX);
  peer_watch_stop = 0;
  fork
    begin
      ut.remap(port_bit(p1), entry, off_vc, status, at);
      peer_watch_stop = 1;
    end
    peer_miss_watch(x, 1, "during a walk that does not name it");
  join
  if (status != RCF_ST_DONE) tb_error($sformatf("peer_cmd_map: remap of port %0d status %0d", p1, status));
  repeat (4) @(posedge clk);
  peer_irq_clear_expect("after a walk of another port");

  // the walk that swaps x
  ut.remap(port_bit(x), entry, off_vc, status, at);
  if (status != RCF_ST_DONE) tb_error($sformatf("peer_cmd_map: remap of port %0d status %0d", x, status));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_cmd_map: PORT_RCF %h of port %0d once its map is off VC %0d", data, x, PEER_VC));
  peer_irq_clear_expect("after the swap");
  for (int i = 0; i < 8; i++) port_ctl(src).send(gen_packet(src, x, 0, 3));
  wait_idle();

  c.ds_rsv_set = 12'hFFF;
  c.ds_buf_flits = BUF_FLITS;
  relink(x);
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  inject_random(5);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit role_test_known(string test);
  return test inside {"role_again", "role_bound", "crd_round", "peer_walk", "peer_map_up",
                      "peer_cmd_map"};
endfunction

function automatic int role_test_id(string test);
  case (test)
    "role_again": return 35;
    "role_bound": return 36;
    "crd_round": return 37;
    "peer_walk": return 38;
    "peer_map_up": return 39;
    "peer_cmd_map": return 40;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 35);
  test_role_again();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 36);
  test_role_bound();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 37);
  test_crd_round();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 38);
  test_peer_walk();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 39);
  test_peer_map_up();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 40);
  test_peer_cmd_map();
  ctrl_finished++;
end
