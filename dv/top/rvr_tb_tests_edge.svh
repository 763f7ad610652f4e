// Corner-case tests of fences, sessions, role changes and link drops, included in rvr_tb_top

// ---------------------------------------------------------------- pin history

longint unsigned axi_aw_cycle;
longint unsigned axi_w_cycle;
longint unsigned irq_reconfig_rise;
bit irq_reconfig_last;

always @(posedge clk) begin
  if (axi_awvalid && axi_awready) axi_aw_cycle <= cycle;
  if (axi_wvalid && axi_wready) axi_w_cycle <= cycle;
  if (irq_reconfig && !irq_reconfig_last) irq_reconfig_rise <= cycle;
  irq_reconfig_last <= irq_reconfig;
end

// class 0 packet from another router, of any length
function automatic rvr_packet c0_len(int src, int vc, int out_port, int len, bit fence = 0,
                                     int fence_vc = 0);
  bit [31:0] rw = make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, 2);
  rw[RW_FENCE_BIT] = fence;
  rw[RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS] = fence_vc[RW_FENCE_VC_BITS-1:0];
  return sb.make(src, vc, 0, len, direct_dest[out_port], rw);
endfunction

// ---------------------------------------------------------------- remap fence wrap

localparam integer WRAP_PACKETS = 1100;
localparam integer WRAP_WAIT = 2000;

// A fenced packet on VC b waits in the input behind a blocked head of its own
// VC while the older class 0 packets of its fence VC a leave and 1,100 more
// of VC a pass it. Its fence opened when the older ones had gone, so once VC
// a is quiet and the head is let go, it must leave within WRAP_WAIT cycles.
task automatic test_fence_wrap();
  int src = local_ports[0];
  int x = term_ports[0];
  int y = term_ports.size() > 1 ? term_ports[1] : global_ports[0];
  int a = 0;
  int b = 3;
  int waiting = 0;
  int backlog;
  longint unsigned released;
  rvr_packet older[$];
  rvr_packet passing[$];
  rvr_packet head;
  rvr_packet fenced;
  calm_links();

  // older packets of VC a held toward x
  hold_credits(x, 1);
  for (int i = 0; i < FENCE_OLDER; i++) begin
    older.push_back(c0_from(src, a, x));
    port_ctl(src).send(older[$]);
  end
  repeat (300) @(posedge clk);
  foreach (older[i]) if (!older[i].delivered) waiting++;
  if (waiting == 0) tb_error($sformatf("fence_wrap: no class 0 packet of VC %0d waits", a));

  // VC b toward y until a packet waits in the input, where the fenced packet
  // queues behind it
  backlog = input_backlog(src);
  hold_credits(y, 1);
  for (int i = 0; i < 8 * BUF_FLITS / MAX_PKT && input_backlog(src) < backlog + MAX_PKT; i++) begin
    head = c0_from(src, b, y);
    port_ctl(src).send(head);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  if (input_backlog(src) < backlog + MAX_PKT) begin
    tb_error($sformatf("fence_wrap: no packet of VC %0d waits in input %0d toward port %0d", b, src, y));
    hold_credits(y, 0);
    hold_credits(x, 0);
    return;
  end
  fenced = c0_len(src, b, y, 1, 1, a);
  port_ctl(src).send(fenced);
  for (int i = 0; i < 2000 && !fenced.injected; i++) @(posedge clk);
  repeat (100) @(posedge clk);

  // the older packets leave, then more than 1,024 of VC a pass the fenced one
  hold_credits(x, 0);
  for (int i = 0; i < WRAP_PACKETS; i++) begin
    passing.push_back(c0_len(src, a, x, 1));
    port_ctl(src).send(passing[$]);
  end
  wait_delivered(passing[$], 20 * WRAP_PACKETS);
  foreach (older[i])
    if (!older[i].delivered) tb_error($sformatf("fence_wrap: older packet %0d not delivered", older[i].id));
  if (!passing[$].delivered)
    tb_error($sformatf("fence_wrap: the %0d packets of VC %0d did not all leave", WRAP_PACKETS, a));
  if (fenced.delivered || head.delivered)
    tb_error($sformatf("fence_wrap: packet %0d or %0d left with port %0d credits held", head.id,
                       fenced.id, y));

  // VC a is quiet, the head is let go
  repeat (100) @(posedge clk);
  released = cycle;
  hold_credits(y, 0);
  wait_delivered(fenced, WRAP_WAIT);
  if (fenced.delivered)
    $display("fence_wrap: %0d class 0 packets of VC %0d passed the fenced packet, which left %0d cycles after its head was let go",
             WRAP_PACKETS + waiting, a, exit_cycle[fenced.id] - released);
  else begin
    $display("fence_wrap: %0d class 0 packets of VC %0d passed the fenced packet, which is still held %0d cycles after its head was let go",
             WRAP_PACKETS + waiting, a, WRAP_WAIT);
    tb_error($sformatf("fence_wrap: fenced packet %0d held with VC %0d quiet and every older packet gone",
                       fenced.id, a));

    // More packets of VC a bring a wrapped compare round, so that the run drains.
    for (int i = 0; i < WRAP_PACKETS; i++) port_ctl(src).send(c0_len(src, a, x, 1));
    wait_delivered(fenced, 40 * WRAP_PACKETS);
    if (!fenced.delivered) tb_error($sformatf("fence_wrap: fenced packet %0d never left", fenced.id));
  end
  if (head.delivered && fenced.delivered && exit_cycle[fenced.id] < exit_cycle[head.id])
    tb_error($sformatf("fence_wrap: fenced packet %0d left before packet %0d ahead of it on VC %0d",
                       fenced.id, head.id, b));
  wait_idle();
endtask

// ---------------------------------------------------------------- link sessions in quick succession

localparam integer FLAP_RISES = 6;
localparam integer FLAP_SEND_WAIT = 150;
localparam integer FLAP_PACKETS = 3;

// Link of src down and up once, with nothing of src on the wire. A drop that
// finds four sessions pending keeps the port's link enable low until one of
// them opens, so with x given the link must stay down for a while, and then x
// is let go and the link must come back.
localparam integer FLAP_HOLD_CHECK = 200;

task automatic flap_link(int src, int x = -1);
  for (int i = 0; i < FLAP_SEND_WAIT && (port_ctl(src).queued() > 0 || port_ctl(src).tx_active > 0);
       i++)
    @(posedge clk);
  for (int i = 0; i < 2000 && port_ctl(src).tx_active > 0; i++) @(posedge clk);
  port_ctl(src).drop(30, 0);
  wait_link_state(src, 0);
  if (x >= 0) begin
    // link enable falls in the second cycle after the link
    repeat (3) @(posedge clk);
    for (int i = 0; i < FLAP_HOLD_CHECK; i++) begin
      @(posedge clk);
      if (link_en[src] || port_ctl(src).up)
        tb_error($sformatf("session_flap: port %0d link enabled with four sessions pending", src));
    end
    hold_credits(x, 0);
  end
  wait_link_state(src, 1);
  repeat (20) @(posedge clk);
endtask

// Input src holds class 0 packets toward x, whose credits are held, while
// its link drops six times. After each rise three class 0 packets for the
// same destination arrive on a VC of its own (1 to 6), and one class 1 packet
// for the free port y. The fifth drop finds four sessions pending, so the link
// stays down until x is let go. Every class 0 packet must leave exactly once
// and after every packet that arrived before its rise, and new traffic must
// flow.
task automatic test_session_flap();
  int src = term_ports[0];
  int x = term_ports[term_ports.size()-1];
  int y = local_ports[0];
  rvr_packet first[$];
  rvr_packet session[FLAP_RISES][$];
  rvr_packet earlier[$];
  rvr_packet free_c1[$];
  rvr_packet p;
  calm_links();

  // class 0 packets of VC 0 held in the input
  hold_credits(x, 1);
  for (int i = 0; i < 8 * BUF_FLITS / MAX_PKT && input_backlog(src) < 2 * MAX_PKT; i++) begin
    p = c0_to(src, 0, x);
    first.push_back(p);
    port_ctl(src).send(p);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  if (!first[$].injected) begin
    port_ctl(src).clear_queues();
    void'(first.pop_back());
  end
  if (input_backlog(src) < 2 * MAX_PKT)
    tb_error($sformatf("session_flap: input %0d holds only %0d flits", src, input_backlog(src)));

  // six drops. The first four rises open sessions, which hold their class 0
  // packets, and the fifth drop finds four pending.
  for (int s = 0; s < FLAP_RISES; s++) begin
    if (s == 4) begin
      repeat (FLAP_SEND_WAIT) @(posedge clk);
      for (int r = 0; r < 4; r++) begin
        wait_delivered(free_c1[r], 2000);
        if (!free_c1[r].delivered)
          tb_error($sformatf("session_flap: class 1 packet %0d after rise %0d held", free_c1[r].id,
                             r + 1));
        foreach (session[r][i])
          if (session[r][i].delivered)
            tb_error($sformatf("session_flap: packet %0d after rise %0d left while older ones wait",
                               session[r][i].id, r + 1));
      end
    end
    flap_link(src, s == 4 ? x : -1);
    for (int i = 0; i < FLAP_PACKETS; i++) begin
      p = sb.make(src, s + 1, 0, 2, direct_dest[x], 32'h0);
      session[s].push_back(p);
      port_ctl(src).send(p);
    end
    p = c0_to(src, VCS - 1, y, 1);
    free_c1.push_back(p);
    port_ctl(src).send(p);
  end
  // every packet leaves
  foreach (first[i]) wait_delivered(first[i], 20000);
  for (int s = 0; s < FLAP_RISES; s++)
    foreach (session[s][i]) wait_delivered(session[s][i], 20000);
  foreach (free_c1[i]) wait_delivered(free_c1[i], 20000);
  wait_idle();

  // order per input and destination across every rise
  for (int s = 0; s < FLAP_RISES; s++)
    foreach (session[s][i])
      $display("session_flap: packet %0d after rise %0d on VC %0d left at %0d", session[s][i].id,
               s + 1, session[s][i].vc, session[s][i].delivered ? exit_cycle[session[s][i].id] : 0);
  earlier = first;
  for (int s = 0; s < FLAP_RISES; s++) begin
    check_sessions(earlier, session[s], $sformatf("session_flap rise %0d", s + 1));
    foreach (session[s][i]) earlier.push_back(session[s][i]);
  end
  foreach (free_c1[i])
    if (!free_c1[i].delivered) tb_error($sformatf("session_flap: class 1 packet %0d not delivered", free_c1[i].id));

  // traffic flows again
  p = c0_to(src, 0, x);
  port_ctl(src).send(p);
  wait_delivered(p, 400);
  if (!p.delivered) tb_error($sformatf("session_flap: packet %0d after the flaps not delivered", p.id));
endtask

// ---------------------------------------------------------------- role write against the commit

localparam integer COMMIT_FIRST = 2;
localparam integer COMMIT_LAST = 40;
localparam integer ROLE_IRQ_WAIT = 2000;

function automatic logic [31:0] cfg_word(int p, int role);
  return (32'(role) << CFG_ROLE_LSB) | (32'(model.enable[p]) << CFG_ENABLE_BIT) |
      (32'(model.link_en[p]) << CFG_LINK_EN_BIT) | (32'(model.slot[p]) << CFG_SLOT_LSB);
endfunction

// polls ROLE_STATUS until busy clears and returns the cycles around the end
task automatic role_poll_end(output logic [31:0] data, output longint unsigned end_lo,
                             output longint unsigned end_hi);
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
  if (data[0]) tb_error("role_commit: role change still pending after 16,000 cycles");
endtask

// One trial: a role change of p, then offset cycles later a PORT_CFG write
// that would start one at q. The register file takes the write in the cycle
// after the later of its address and data handshakes. rvr_irq_reconfig rises
// two cycles after the end cycle of p's change, so a write whose later
// handshake is two or more cycles before the rise is taken no later than the
// commit cycle that follows the end cycle and is refused, and a later one
// starts q's change. A refusal leaves ROLE_STATUS with p's outcome, DONE, and
// busy clear.
task automatic commit_trial(int p, int q, int offset, ref int refused, ref int accepted,
                            ref int near);
  int p_role = model.role[p] == ROLE_LOCAL ? ROLE_GLOBAL : ROLE_LOCAL;
  int q_role = model.role[q] == ROLE_LOCAL ? ROLE_GLOBAL : ROLE_LOCAL;
  logic [31:0] q_before = cfg_word(q, model.role[q]);
  logic [31:0] data;
  logic [1:0] resp;
  bit lost;
  longint unsigned start;
  longint unsigned wrote;
  longint unsigned rise_before;
  longint unsigned rise;
  longint unsigned end_lo;
  longint unsigned end_hi;
  ut.wr(REG_IRQ_STATUS, (32'h1 << IRQ_ROLE_DONE_BIT) | (32'h1 << IRQ_ROLE_ABORT_BIT));
  repeat (2) @(posedge clk);
  rise_before = irq_reconfig_rise;

  ut.wr(ut.port_reg(p, PREG_CFG), cfg_word(p, p_role));
  model.role_change_start(p, p_role);
  start = cycle;
  while (cycle < start + offset) @(posedge clk);
  ut.transfer(1, ut.port_reg(q, PREG_CFG), cfg_word(q, q_role), 4'hF, data, resp, lost);
  wrote = axi_aw_cycle > axi_w_cycle ? axi_aw_cycle : axi_w_cycle;

  // end of p's change
  for (int i = 0; i < ROLE_IRQ_WAIT && irq_reconfig_rise == rise_before; i++) @(posedge clk);
  if (irq_reconfig_rise == rise_before) begin
    tb_error($sformatf("role_commit: no role change done interrupt %0d cycles after the write to port %0d",
                       ROLE_IRQ_WAIT, p));
    return;
  end
  rise = irq_reconfig_rise;
  model.role_change_end(0, rise - 2, rise);

  // outcome of the write to q
  if (resp == AXI_RESP_SLVERR) refused++;
  else if (resp == AXI_RESP_OKAY) accepted++;
  else tb_error($sformatf("role_commit: PORT_CFG write of port %0d answered %0d", q, resp));
  if (wrote + 2 <= rise && resp != AXI_RESP_SLVERR)
    tb_error($sformatf("role_commit: role write at port %0d in cycle %0d accepted, rvr_irq_reconfig rose at %0d",
                       q, wrote, rise));
  else if (wrote + 2 > rise && resp != AXI_RESP_OKAY)
    tb_error($sformatf("role_commit: role write at port %0d in cycle %0d refused, rvr_irq_reconfig rose at %0d",
                       q, wrote, rise));
  if (resp == AXI_RESP_SLVERR && wrote + 3 >= rise) near++;
  if (wrote + 6 >= rise && wrote <= rise + 6)
    $display("role_commit: write at port %0d %0d cycles from the rise of rvr_irq_reconfig, %s", q,
             longint'(wrote) - longint'(rise), resp == AXI_RESP_OKAY ? "accepted" : "refused");

  if (resp == AXI_RESP_OKAY) begin
    model.role_change_start(q, q_role);
    role_poll_end(data, end_lo, end_hi);
    model.role_change_end(data[7:4] == ROLE_CODE_DONE ? 0 : 1, end_lo, end_hi);
    if (data != role_status_word(q, q_role, ROLE_CODE_DONE, 0))
      tb_error($sformatf("role_commit: ROLE_STATUS %h after the role change of port %0d", data, q));
    ut.rd_expect(ut.port_reg(q, PREG_CFG), cfg_word(q, q_role), '1, "role_commit: PORT_CFG of the second port");
  end else begin
    ut.rd(ADDR_ROLE_STATUS, data);
    if (data != role_status_word(p, p_role, ROLE_CODE_DONE, 0))
      tb_error($sformatf("role_commit: ROLE_STATUS %h after the write at %0d was refused, %h expected (rvr_irq_reconfig rose at %0d)",
                         data, wrote, role_status_word(p, p_role, ROLE_CODE_DONE, 0), rise));
    ut.rd_expect(ut.port_reg(q, PREG_CFG), q_before, '1, "role_commit: PORT_CFG after a refused write");
  end
  ut.rd_expect(ut.port_reg(p, PREG_CFG), cfg_word(p, p_role), '1, "role_commit: PORT_CFG of the first port");
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_ROLE_ABORT_BIT]) tb_error($sformatf("role_commit: IRQ_STATUS %h, a role change aborted", data));
  ut.rd_expect(REG_ROUTE_VERSION, 32'(model.route_version), '1, "role_commit: ROUTE_VERSION");
endtask

// A role write at another port swept over the cycles around the commit of a
// role change, with no traffic so that the change ends 14 or so cycles after
// its write.
task automatic test_role_commit();
  int p = local_ports[0];
  int q = global_ports[0];
  int refused = 0;
  int accepted = 0;
  int near = 0;
  int code;
  calm_links();
  wait_idle();
  set_irq_enable(32'h1 << IRQ_ROLE_DONE_BIT);
  for (int offset = COMMIT_FIRST; offset <= COMMIT_LAST; offset++)
    commit_trial(p, q, offset, refused, accepted, near);
  $display("role_commit: %0d writes refused, %0d accepted, %0d refused in the end or commit cycle",
           refused, accepted, near);
  if (refused == 0 || accepted == 0 || near == 0)
    tb_error("role_commit: the sweep did not reach the end cycle and both sides of it");
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);

  // roles back as planned
  if (model.role[p] != role_of[p]) ut.role_change(p, role_of[p], code);
  if (model.role[q] != role_of[q]) ut.role_change(q, role_of[q], code);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  inject_random(5);
endtask

// ---------------------------------------------------------------- link down at a header pick

localparam integer PICK_FIRST = 2;
localparam integer PICK_LAST = 28;

// Two packets for x, then x's link falls d cycles after the first header is
// on the input, for every d from before the first header reaches the output
// to after the second tail has left. Each packet leaves whole, is lost whole
// on the wire in the two cycles after the fall and not counted, or is
// counted once, as DROP_LINKDOWN at x or, when its header is routed while
// the link is down, as DROP_NOROUTE at src. x sends the next packet after the
// new advertisement.
task automatic test_linkdown_pick();
  int src = term_ports[0];
  int x = local_ports[0];
  int whole = 0;
  int dropped = 0;
  int wire_total = 0;
  calm_links();
  for (int d = PICK_FIRST; d <= PICK_LAST; d++) begin
    rvr_packet pkt[2];
    longint unsigned count_before;
    longint unsigned count_after;
    longint unsigned noroute_before;
    longint unsigned noroute_after;
    int lost = 0;
    int on_wire = 0;
    wait_idle();
    ut.read_cnt(x, 8 * EVT_DROP_LINKDOWN, count_before);
    ut.read_cnt(src, 8 * EVT_DROP_NOROUTE, noroute_before);
    pkt[0] = gen_packet(src, x, 3, 1);
    pkt[1] = gen_packet(src, x, MAX_PKT, 2);
    foreach (pkt[k]) port_ctl(src).send(pkt[k]);
    for (int i = 0; i < 2000 && !pkt[0].injected; i++) @(posedge clk);
    while (cycle < pkt[0].inject_cycle + d) @(posedge clk);
    port_ctl(x).drop(30, 0);
    wait_link_state(x, 0);
    wait_link_state(x, 1);
    wait_idle();

    ut.read_cnt(x, 8 * EVT_DROP_LINKDOWN, count_after);
    ut.read_cnt(src, 8 * EVT_DROP_NOROUTE, noroute_after);
    count_after += noroute_after - noroute_before;
    foreach (pkt[k]) begin
      if (pkt[k].delivered) whole++;
      else if (pkt[k].wire_lost) begin
        on_wire++;
        wire_total++;
      end
      else begin
        dropped++;
        lost++;
      end
    end
    if (count_after - count_before != longint'(lost))
      tb_error($sformatf("linkdown_pick: fall %0d cycles after the header, DROP_LINKDOWN of port %0d and DROP_NOROUTE of port %0d grew by %0d for %0d packets dropped and %0d lost on the wire",
                         d, x, src, count_after - count_before, lost, on_wire));

    // the next packet goes on the new advertisement
    pkt[0] = gen_packet(src, x, MAX_PKT, 1);
    port_ctl(src).send(pkt[0]);
    wait_delivered(pkt[0], 400);
    if (!pkt[0].delivered)
      tb_error($sformatf("linkdown_pick: packet %0d after the fall at %0d not delivered", pkt[0].id, d));
  end
  $display("linkdown_pick: %0d falls, %0d packets left whole, %0d lost whole on the wire, %0d cut or dropped",
           PICK_LAST - PICK_FIRST + 1, whole, wire_total, dropped);
endtask

// ---------------------------------------------------------------- peer check after reset

// PORT_RCF bits 28 and 29 of every port, and IRQ_STATUS bit 8
task automatic peer_clear_check(string what);
  logic [31:0] data;
  for (int p = 0; p < RADIX; p++) begin
    ut.rd(ut.port_reg(p, PREG_RCF), data);
    if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
      tb_error($sformatf("peer_reset: PORT_RCF of port %0d reads %h %s", p, data, what));
  end
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_reset: IRQ_STATUS %h %s", data, what));
endtask

// Every peer sends its whole advertisement within the grace, so neither bit
// has read 1 at any port and IRQ_STATUS bit 8 has stayed clear since reset.
task automatic peer_after_bringup(string what);
  repeat (140) @(posedge clk);
  peer_clear_check(what);
endtask

task automatic router_reset();
  #0.4 rst_n = 0;
  repeat (4) @(posedge clk);
  for (int q = 0; q < RADIX; q++) port_ctl(q).clear_queues();
  repeat (4) @(posedge clk);
  sb.on_reset();
  model.reset();
  irq_enable_shadow = 0;
  for (int q = 0; q < RADIX; q++) port_ctl(q).excess_sent = 0;
  @(negedge clk);
  rst_n = 1;
endtask

// PORT_RCF and IRQ_STATUS bit 8 from reset: clear after a bring-up with
// every VC reserved at the peers, then after a reset that meets a live peer
// miss, in the first access, before any link is up and after the next
// bring-up.
task automatic test_peer_reset();
  int x = local_ports[0];
  int v = 7;
  rvr_link_ctl c = port_ctl(x);
  logic [31:0] data;
  peer_after_bringup("after the bring-up");

  // a live peer miss: the next router of x stops reserving VC 7
  c.ds_rsv_set = 12'hFFF & ~(12'h1 << v);
  relink(x, ut.port_reg(x, PREG_DS_POOL),
         {4'h0, c.ds_rsv_set, 16'h0} | 32'(BUF_FLITS - (VCS - 1) * MAX_PKT));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[RCF_PEER_MISS_BIT])
    tb_error($sformatf("peer_reset: PORT_RCF of port %0d reads %h with VC %0d not reserved", x, data, v));
  ut.rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_PEER_MISS_BIT]) tb_error($sformatf("peer_reset: IRQ_STATUS %h with a peer miss", data));

  // reset with the miss live, then read before any link is up
  router_reset();
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data != RCF_IDLE)
    tb_error($sformatf("peer_reset: PORT_RCF of port %0d reads %h in the first access after reset", x,
                       data));
  peer_clear_check("before any link is up");
  c.ds_rsv_set = 12'hFFF;
  setup(0);
  peer_after_bringup("after the bring-up that follows the reset");
  inject_random(5);
endtask

// ---------------------------------------------------------------- bad CRC on a packet cut at an output

localparam integer CUT_DOWN = 40;
localparam integer CUT_PAUSE_FLITS = 3;

// One 9-flit packet from src to x with one bit of its tail CRC flipped, and
// x's link falls once flits_out of its flits have left x. With pause set, the
// source stops after three flits and sends the rest once x is down, or with
// resume_up set once x is up again, so the input finds the bad CRC after the
// cut. The header has been read toward the switch in every case, so the
// input counts STOMP_CRC and not DROP_CRC, and x counts DROP_LINKDOWN once
// unless the whole packet left before the fall or in the two cycles after it.
task automatic crc_cut_trial(int src, int x, int flits_out, bit pause, bit resume_up, ref int cut,
                             ref int on_wire, ref int whole);
  rvr_packet p;
  int bad_bit;
  longint unsigned sent;
  longint unsigned stomp_before;
  longint unsigned stomp_after;
  longint unsigned crc_before;
  longint unsigned crc_after;
  longint unsigned down_before;
  longint unsigned down_after;
  string what;
  what = $sformatf("crc_cut: fall after %0d flits%s", flits_out,
                   pause ? (resume_up ? ", source resumed after the rise" : ", source resumed while down") : "");
  wait_idle();
  ut.read_cnt(src, 8 * EVT_STOMP_CRC, stomp_before);
  ut.read_cnt(src, 8 * EVT_DROP_CRC, crc_before);
  ut.read_cnt(x, 8 * EVT_DROP_LINKDOWN, down_before);
  p = gen_packet(src, x, MAX_PKT, 1);
  bad_bit = TAIL_CRC_LSB + $urandom_range(CRC_BITS - 1);
  p.flit[MAX_PKT-1][bad_bit] = ~p.flit[MAX_PKT-1][bad_bit];
  p.corrupt_crc = 1;
  port_ctl(x).drop_after_flits = flits_out;
  port_ctl(x).drop(CUT_DOWN, 3);
  sent = port_ctl(src).tx_flits;
  port_ctl(src).send(p);
  if (pause) begin
    while (port_ctl(src).tx_flits < sent + CUT_PAUSE_FLITS) @(posedge clk);
    port_ctl(src).tx_enable = 0;
  end
  wait_link_state(x, 0);
  if (pause && !resume_up) begin
    repeat (8) @(posedge clk);
    port_ctl(src).tx_enable = 1;
  end
  wait_link_state(x, 1);
  if (pause && resume_up) begin
    repeat (8) @(posedge clk);
    port_ctl(src).tx_enable = 1;
  end
  wait_idle();
  port_ctl(x).drop_after_flits = -1;

  ut.read_cnt(src, 8 * EVT_STOMP_CRC, stomp_after);
  ut.read_cnt(src, 8 * EVT_DROP_CRC, crc_after);
  ut.read_cnt(x, 8 * EVT_DROP_LINKDOWN, down_after);
  if (!p.delivered && !p.partial_seen && !p.wire_lost)
    tb_error($sformatf("%s: packet %0d neither left, cut nor lost on the wire", what, p.id));
  if (p.delivered) whole++;
  if (p.partial_seen) cut++;
  if (p.wire_lost) on_wire++;
  if (stomp_after - stomp_before != 1 || crc_after != crc_before)
    tb_error($sformatf("%s: STOMP_CRC of port %0d grew by %0d and DROP_CRC by %0d, 1 and 0 expected", what,
                       src, stomp_after - stomp_before, crc_after - crc_before));
  if (down_after - down_before != longint'(p.partial_seen))
    tb_error($sformatf("%s: DROP_LINKDOWN of port %0d grew by %0d, %0d expected", what, x,
                       down_after - down_before, p.partial_seen));
  if (pause && !p.partial_seen) tb_error($sformatf("%s: the packet was not cut", what));

  // the next packet goes on the new advertisement
  p = gen_packet(src, x, MAX_PKT, 1);
  port_ctl(src).send(p);
  wait_delivered(p, 400);
  if (!p.delivered) tb_error($sformatf("%s: packet %0d after the fall not delivered", what, p.id));
endtask

task automatic test_crc_cut();
  int src = term_ports[0];
  int x = local_ports[0];
  int cut = 0;
  int on_wire = 0;
  int whole = 0;
  int trials = 0;
  calm_links();
  for (int flits_out = 1; flits_out < MAX_PKT; flits_out++) begin
    crc_cut_trial(src, x, flits_out, 0, 0, cut, on_wire, whole);
    trials++;
  end
  for (int flits_out = 1; flits_out < CUT_PAUSE_FLITS; flits_out++)
    for (int up = 0; up < 2; up++) begin
      crc_cut_trial(src, x, flits_out, 1, up, cut, on_wire, whole);
      trials++;
    end
  $display("crc_cut: %0d packets with a bad CRC, %0d cut at port %0d, %0d left whole and stomped, %0d lost whole on the wire",
           trials, cut, x, whole, on_wire);
  if (cut == 0) tb_error("crc_cut: no packet was cut at the output");
endtask

// ---------------------------------------------------------------- remap hold against a header at an idle output

localparam integer HOLD_LEAD_FIRST = -16;
localparam integer HOLD_LEAD_LAST = 24;
localparam integer HOLD_BOUND = 4;
localparam integer HOLD_LATENCY = 13;

// header and tail cycles on the pins of one output, by packet id
int hold_port = -1;
int hold_open[VCS];
int hold_vc[int unsigned];
longint unsigned hold_head_at[int unsigned];
longint unsigned hold_tail_at[int unsigned];

always @(posedge clk) begin
  if (hold_port >= 0 && out_flit_valid[hold_port] && link_up[hold_port]) begin
    int v;
    int unsigned id;
    v = int'(out_flit_vc[hold_port*VC_BITS+:VC_BITS]);
    if (out_flit_head[hold_port] && v < VCS) begin
      id = out_flit_data[hold_port*FLIT_BITS+64+:32];
      hold_open[v] = int'(id);
      hold_vc[id] = v;
      hold_head_at[id] = cycle;
    end
    if (out_flit_tail[hold_port] && v < VCS) hold_tail_at[hold_open[v]] = cycle;
  end
end

typedef struct {
  int offset;
  int len;
  bit on_new;
  int delay;
  int status;
  int head_rel;
  int tail_rel;
} hold_trial_t;

hold_trial_t hold_trials[$];
longint unsigned hold_map_reads[$];
logic [3:0] hold_map_seen[$];

// One packet of class 1 level 0 from src to x, sent lead cycles before a
// remap of entry 3 at x with a bound of 4 (after it when lead is negative).
// Offsets and exits count from w, the cycle in which the command is taken.
task automatic hold_trial(int src, int x, int lead, int len);
  int entry = LEVELS;
  int a = model.vc_map[x][entry];
  int b = a == LEVELS ? 2 * LEVELS : LEVELS;
  int status;
  int at;
  longint unsigned w;
  hold_trial_t t;
  rvr_packet p;
  logic [31:0] data;
  wait_idle();
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  p = gen_packet(src, x, len, 1);
  fork
    begin
      if (lead < 0) repeat (-lead) @(posedge clk);
      ut.remap(port_bit(x), entry, b, status, at);
    end
    begin
      if (lead > 0) repeat (lead) @(posedge clk);
      port_ctl(src).send(p);
    end
  join
  w = write_taken();
  wait_delivered(p, 2000);
  wait_idle();
  t.len = len;
  t.status = status;
  if (!p.delivered || !hold_vc.exists(p.id) || !hold_tail_at.exists(p.id)) begin
    tb_error($sformatf("remap_first_hold: packet %0d sent %0d cycles before the command not seen whole", p.id, lead));
    return;
  end
  t.offset = int'(longint'(p.inject_cycle) - longint'(w));
  t.on_new = hold_vc[p.id] == b;
  t.head_rel = int'(longint'(hold_head_at[p.id]) - longint'(w));
  t.tail_rel = int'(longint'(hold_tail_at[p.id]) - longint'(w));
  t.delay = int'(longint'(hold_head_at[p.id]) - longint'(p.inject_cycle)) - HOLD_LATENCY;
  if (hold_vc[p.id] != a && hold_vc[p.id] != b)
    tb_error($sformatf("remap_first_hold: packet %0d left on VC %0d, remap from %0d to %0d", p.id, hold_vc[p.id], a, b));
  ut.rd(ut.port_reg(x, PREG_VC_MAP0), data);
  if (data[4*entry+:4] != 4'(status == RCF_ST_DONE ? b : a))
    tb_error($sformatf("remap_first_hold: PORT_VC_MAP0 %h after a remap that ended %0d", data, status));
  if (status == RCF_ST_ABORT) begin
    ut.rd_expect(ADDR_RCF_DONE0, 32'h0, '1, "remap_first_hold: RCF_DONE0 after an abort");
    if (t.on_new)
      tb_error($sformatf("remap_first_hold: packet %0d left on the new VC %0d of a remap that aborted", p.id, b));
  end
  if (t.on_new && (t.delay < 0 || t.delay >= HOLD_BOUND))
    tb_error($sformatf("remap_first_hold: packet %0d on the new VC held %0d cycles beyond the zero-load latency",
                       p.id, t.delay));
  if (!t.on_new && t.delay != 0)
    tb_error($sformatf("remap_first_hold: packet %0d on the old VC held %0d cycles beyond the zero-load latency",
                       p.id, t.delay));
  hold_trials.push_back(t);
endtask

// A remap at x with no packet, and PORT_VC_MAP0 read back to back meanwhile.
// Gives the last read of the old entry and the first of the new one, counted
// from the cycle in which the command is taken.
task automatic hold_map_poll(int x, output int old_last, output int new_first);
  int entry = LEVELS;
  int a = model.vc_map[x][entry];
  int b = a == LEVELS ? 2 * LEVELS : LEVELS;
  int status;
  int at;
  longint unsigned w;
  wait_idle();
  hold_map_reads.delete();
  hold_map_seen.delete();
  fork
    ut.remap(port_bit(x), entry, b, status, at);
    begin
      logic [31:0] data;
      longint unsigned taken;
      @(posedge clk);
      while (!(axi_awvalid && axi_awready && axi_awaddr == ADDR_RCF_CMD)) @(posedge clk);
      for (int i = 0; i < 12; i++) begin
        read_at(ut.port_reg(x, PREG_VC_MAP0), data, taken);
        hold_map_reads.push_back(taken);
        hold_map_seen.push_back(data[4*entry+:4]);
      end
    end
  join
  w = write_taken();
  old_last = -1000;
  new_first = 1000;
  foreach (hold_map_reads[i]) begin
    int rel = int'(longint'(hold_map_reads[i]) - longint'(w));
    if (hold_map_seen[i] == 4'(a) && rel > old_last) old_last = rel;
    if (hold_map_seen[i] == 4'(b) && rel < new_first) new_first = rel;
  end
  if (status != RCF_ST_DONE || new_first == 1000)
    tb_error($sformatf("remap_first_hold: remap of an idle level ended %0d, new entry read in %0d", status, new_first));
endtask

// The first held cycle H of the controller cannot be seen at the pins, so a
// one-flit and a nine-flit packet are swept over the remap command, one trial
// per cycle, with a bound of 4 on an idle port. A header whose grant would
// fall in H + 1 to H + 3 waits for the new VC, so every such trial leaves on
// it in one cycle P relative to the command, 1 to 3 cycles late. The grant
// of a header that would leave in P - 4 falls in H, so that header leaves on
// the old VC in time and the remap aborts. Every trial that leaves on the old
// VC is on time, and a swap needs every such tail to have left before those
// of the aborted trials.
task automatic test_remap_first_hold();
  int src = term_ports[0];
  int x = local_ports[0];
  int lens[2] = '{1, MAX_PKT};
  int plateau = 0;
  bit plateau_seen = 0;
  int done_tail_last = -1000;
  int abort_tail_first = 1000;
  int counts[4];
  int map_old_last;
  int map_new_first;
  calm_links();
  hold_port = x;
  hold_trials.delete();
  ut.wr(REG_QUIESCE_BOUND, HOLD_BOUND);
  hold_map_poll(x, map_old_last, map_new_first);
  foreach (lens[i])
    for (int lead = HOLD_LEAD_FIRST; lead <= HOLD_LEAD_LAST; lead++) hold_trial(src, x, lead, lens[i]);

  // the cycle in which the held headers leave
  foreach (hold_trials[i]) begin
    hold_trial_t t = hold_trials[i];
    if (!t.on_new || t.delay == 0) continue;
    if (!plateau_seen) plateau = t.head_rel;
    else if (t.head_rel != plateau)
      tb_error($sformatf("remap_first_hold: held headers leave %0d and %0d cycles after the command", plateau,
                         t.head_rel));
    plateau_seen = 1;
  end
  if (!plateau_seen) tb_error("remap_first_hold: no header was held by the remap");

  // the header granted in the first held cycle, and the one after it
  foreach (lens[i]) begin
    bit first_seen = 0;
    bit next_seen = 0;
    foreach (hold_trials[k]) begin
      hold_trial_t t = hold_trials[k];
      if (t.len != lens[i]) continue;
      if (t.offset + HOLD_LATENCY == plateau - HOLD_BOUND) begin
        first_seen = 1;
        if (t.on_new || t.status != RCF_ST_ABORT)
          tb_error($sformatf("remap_first_hold: %0d-flit header granted in the first held cycle left on the %s VC, remap status %0d",
                             t.len, t.on_new ? "new" : "old", t.status));
      end
      if (t.offset + HOLD_LATENCY == plateau - HOLD_BOUND + 1) begin
        next_seen = 1;
        if (!t.on_new || t.delay != HOLD_BOUND - 1)
          tb_error($sformatf("remap_first_hold: %0d-flit header due in the second held cycle left on the %s VC %0d cycles late",
                             t.len, t.on_new ? "new" : "old", t.delay));
      end
    end
    if (!first_seen || !next_seen)
      tb_error($sformatf("remap_first_hold: the %0d-flit sweep did not reach the first two held cycles", lens[i]));
  end

  // swaps on the old VC need the tail out before that of any aborted trial
  counts = '{0, 0, 0, 0};
  foreach (hold_trials[i]) begin
    hold_trial_t t = hold_trials[i];
    if (t.on_new) counts[2]++;
    else if (t.status == RCF_ST_ABORT) begin
      counts[1]++;
      if (t.tail_rel < abort_tail_first) abort_tail_first = t.tail_rel;
    end else begin
      counts[0]++;
      if (t.tail_rel > done_tail_last) done_tail_last = t.tail_rel;
    end
  end
  if (counts[0] > 0 && counts[1] > 0 && done_tail_last >= abort_tail_first)
    tb_error($sformatf("remap_first_hold: a remap swapped with a tail on the old VC %0d cycles after the command, and one aborted with its tail at %0d",
                       done_tail_last, abort_tail_first));
  $display("remap_first_hold: %0d trials, %0d swapped with the packet on the old VC, %0d aborted, %0d on the new VC; held headers left %0d cycles after the command, last swapped tail %0d, first aborted tail %0d",
           hold_trials.size(), counts[0], counts[1], counts[2], plateau, done_tail_last, abort_tail_first);
  $display("remap_first_hold: with no packet, PORT_VC_MAP0 read the old entry %0d and the new one %0d cycles after the command",
           map_old_last, map_new_first);
  foreach (hold_trials[i])
    tb_note($sformatf("remap_first_hold: %0d flits, in at %0d, out at %0d to %0d, %s VC, %0d late, status %0d",
                      hold_trials[i].len, hold_trials[i].offset, hold_trials[i].head_rel, hold_trials[i].tail_rel,
                      hold_trials[i].on_new ? "new" : "old", hold_trials[i].delay, hold_trials[i].status));
  hold_port = -1;
  ut.wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  inject_random(5);
endtask

// ---------------------------------------------------------------- dispatch

initial begin
  wait (ctrl_request == 29);
  test_fence_wrap();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 30);
  test_session_flap();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 31);
  test_role_commit();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 32);
  test_linkdown_pick();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 33);
  test_peer_reset();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 41);
  test_crc_cut();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 42);
  test_remap_first_hold();
  ctrl_finished++;
end
