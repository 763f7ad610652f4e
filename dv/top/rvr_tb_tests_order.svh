// Class 0 order across route-state changes that leave ROUTE_VERSION alone, included in rvr_tb_top

localparam integer ORDER_GROUP = 5;
localparam integer ORDER_ROUTER = 3;
localparam integer ORDER_NEW_GROUP = 6;
localparam integer ORDER_FILL_TERM = 7;
localparam integer ORDER_TERM = 20;
localparam integer ORDER_SETTLE = 60;
localparam integer ORDER_HOLD = 300;
localparam integer ORDER_WAIT = 3000;
localparam integer ORDER_B_LEN = 4;

// The tests use the first ports of the basic topology at any RADIX: the
// stalled terminal output, the terminal input that stalls it, the local
// input of A and B, and the global output of the group entry.
function automatic int order_stall_port();
  return term_ports[0];
endfunction

function automatic int order_fill_port();
  return term_ports[1];
endfunction

function automatic int order_src_port();
  return local_ports[0];
endfunction

// Class 0 from the local input on VC 0 for (5, 3, 20). The routing word has
// the local hop of this phase taken, so both a terminal hop and a global hop
// are legal, and the level at either output is 0.
function automatic rvr_packet order_packet(int len, bit epoch);
  bit [31:0] rw = make_rw(PHASE_SOURCE, 1, 0, 0, epoch, 1);
  return sb.make(order_src_port(), 0, 0, len, make_dest(ORDER_GROUP, ORDER_ROUTER, ORDER_TERM), rw);
endfunction

// Identity (5, 3), then bank 0 active and bank 1 standby. In both banks
// terminal 7 is the stalled port and group 5 the first global port. Terminal
// 20 is term0 in bank 0 and term1 in bank 1.
task automatic order_tables(int term0, int term1);
  int one[$];
  ut.set_own(ORDER_GROUP, ORDER_ROUTER);
  for (int b = 0; b < BANKS; b++) begin
    if (model.active_bank == b) ut.bank_cmd(BANK_CMD_COMMIT, 0);
    ut.bank_cmd(BANK_CMD_OPEN, b);
    one = '{order_stall_port()};
    ut.tbl_write(TBL_TERMINAL, b, ORDER_FILL_TERM, router_entry(one));
    one = '{b == 0 ? term0 : term1};
    ut.tbl_write(TBL_TERMINAL, b, ORDER_TERM, router_entry(one));
    one = '{global_ports[0]};
    ut.tbl_write(TBL_GROUP, b, ORDER_GROUP, group_entry(one));
    ut.bank_cmd(BANK_CMD_CLOSE, b);
  end
  if (model.active_bank != 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.check_bank_status();
endtask

// The stalled port's next router keeps every flit. Class 0 packets of 9
// flits from the terminal input take its 9 reserved credits of VC 0 and then
// the shared pool, 9 at a time, until fewer than 9 shared credits are left.
task automatic order_fill(string what);
  int stall = order_stall_port();
  int shared = BUF_FLITS - VCS * MAX_PKT;
  int count = 1 + shared / MAX_PKT;
  rvr_link_ctl c = port_ctl(stall);
  rvr_packet fill[$];
  calm_links();
  wait_idle();
  hold_credits(stall, 1, 1);
  for (int i = 0; i < count; i++) begin
    rvr_packet p = sb.make(order_fill_port(), 0, 0, MAX_PKT,
                           make_dest(ORDER_GROUP, ORDER_ROUTER, ORDER_FILL_TERM), 32'h0);
    port_ctl(order_fill_port()).send(p);
    fill.push_back(p);
  end
  foreach (fill[i]) wait_delivered(fill[i], ORDER_WAIT);
  foreach (fill[i])
    if (!fill[i].delivered || exit_port[fill[i].id] != stall)
      tb_error($sformatf("%s: filler %0d of %0d did not leave port %0d", what, i, count, stall));
  if (c.out_crd_rsv[0] != 0 || c.out_crd_shr >= MAX_PKT)
    tb_error($sformatf("%s: port %0d holds %0d reserved credits of VC 0 and %0d shared after %0d fillers, a 9-flit packet would not wait",
                       what, stall, c.out_crd_rsv[0], c.out_crd_shr, count));
endtask

// A is sent and must stay in the router.
task automatic order_send_a(string what, rvr_packet a);
  port_ctl(order_src_port()).send(a);
  for (int i = 0; i < ORDER_WAIT && !a.injected; i++) @(posedge clk);
  repeat (ORDER_SETTLE) @(posedge clk);
  if (!a.injected || a.head_seen)
    tb_error($sformatf("%s: A (packet %0d) did not wait for port %0d, the case was not made", what, a.id,
                       order_stall_port()));
endtask

// B is sent, the hold ends ORDER_HOLD cycles after its header, and both
// must leave on their ports, B after A.
task automatic order_finish(string what, rvr_packet a, rvr_packet b, int b_port);
  port_ctl(order_src_port()).send(b);
  for (int i = 0; i < ORDER_WAIT && !b.injected; i++) @(posedge clk);
  repeat (ORDER_HOLD) @(posedge clk);
  if (a.head_seen)
    tb_error($sformatf("%s: A (packet %0d) left port %0d while its next router returned no credit",
                       what, a.id, exit_port[a.id]));
  hold_credits(order_stall_port(), 0);
  wait_delivered(a, ORDER_WAIT);
  wait_delivered(b, ORDER_WAIT);
  if (!a.delivered || !b.delivered) begin
    tb_error($sformatf("%s: A (packet %0d) %s and B (packet %0d) %s", what, a.id,
                       a.delivered ? "left" : "did not leave", b.id,
                       b.delivered ? "left" : "did not leave"));
    return;
  end
  if (exit_port[a.id] != order_stall_port())
    tb_error($sformatf("%s: A (packet %0d) left port %0d, port %0d expected", what, a.id,
                       exit_port[a.id], order_stall_port()));
  if (exit_port[b.id] != b_port)
    tb_error($sformatf("%s: B (packet %0d) left port %0d, port %0d expected", what, b.id,
                       exit_port[b.id], b_port));
  if (exit_cycle[b.id] <= exit_cycle[a.id])
    tb_error($sformatf("%s: B (packet %0d, header in at %0d) left port %0d at %0d, before A (packet %0d, header in at %0d) left port %0d at %0d",
                       what, b.id, b.inject_cycle, exit_port[b.id], exit_cycle[b.id], a.id,
                       a.inject_cycle, exit_port[a.id], exit_cycle[a.id]));
  $display("%s: A header in at %0d, out of port %0d at %0d; B header in at %0d, out of port %0d at %0d",
           what, a.inject_cycle, exit_port[a.id], exit_cycle[a.id], b.inject_cycle, exit_port[b.id],
           exit_cycle[b.id]);
endtask

task automatic order_version_same(string what, logic [31:0] earlier);
  logic [31:0] version;
  ut.rd(REG_ROUTE_VERSION, version);
  if (version != earlier || version != 32'(model.route_version))
    tb_error($sformatf("%s: ROUTE_VERSION %0d after the change, %0d before, model %0d", what,
                       version, earlier, model.route_version));
endtask

// A of epoch 1 is routed with bank 1 to the stalled port. Bank 1 is opened,
// terminal 20 rewritten to the other terminal port and closed again, and B of
// epoch 1 is routed with the new entry.
task automatic test_bank_rewrite_order();
  string what = "bank_rewrite_order";
  int other = order_fill_port();
  logic [31:0] version;
  rvr_packet a;
  rvr_packet b;
  int one[$];
  order_tables(other, order_stall_port());
  order_fill(what);
  a = order_packet(MAX_PKT, 1);
  order_send_a(what, a);

  ut.rd(REG_ROUTE_VERSION, version);
  ut.bank_cmd(BANK_CMD_OPEN, 1);
  one = '{other};
  ut.tbl_write(TBL_TERMINAL, 1, ORDER_TERM, router_entry(one));
  ut.bank_cmd(BANK_CMD_CLOSE, 1);
  order_version_same(what, version);

  b = order_packet(ORDER_B_LEN, 1);
  order_finish(what, a, b, other);
endtask

// A of epoch 1 is routed with bank 1 to the stalled port. Bank 1 is opened,
// and B of epoch 1 is re-stamped and routed with bank 0 to the other port.
task automatic test_restamp_order();
  string what = "restamp_order";
  int other = order_fill_port();
  int src = order_src_port();
  logic [31:0] version;
  longint unsigned restamp_before;
  longint unsigned restamp_after;
  rvr_packet a;
  rvr_packet b;
  order_tables(other, order_stall_port());
  order_fill(what);
  a = order_packet(MAX_PKT, 1);
  order_send_a(what, a);

  ut.read_cnt(src, 8 * EVT_RESTAMP, restamp_before);
  ut.rd(REG_ROUTE_VERSION, version);
  ut.bank_cmd(BANK_CMD_OPEN, 1);
  order_version_same(what, version);

  b = order_packet(ORDER_B_LEN, 1);
  order_finish(what, a, b, other);
  ut.bank_cmd(BANK_CMD_CLOSE, 1);
  ut.read_cnt(src, 8 * EVT_RESTAMP, restamp_after);
  if (restamp_after != restamp_before + 1)
    tb_error($sformatf("%s: CNT_EVT[RESTAMP] of port %0d grew by %0d, B alone was re-stamped", what,
                       src, restamp_after - restamp_before));
endtask

// A for (5, 3, 20) goes by the terminal table to the stalled port. OWN_ID
// then moves to group 6, so B for the same endpoint goes by the group entry
// of group 5 to the global port. The interface gives no cycle from which a
// header sees a new OWN_ID, so B comes ORDER_SETTLE cycles after the write.
task automatic test_own_id_order();
  string what = "own_id_order";
  logic [31:0] version;
  rvr_packet a;
  rvr_packet b;
  order_tables(order_stall_port(), order_stall_port());
  order_fill(what);
  a = order_packet(MAX_PKT, 0);
  order_send_a(what, a);

  ut.rd(REG_ROUTE_VERSION, version);
  ut.set_own(ORDER_NEW_GROUP, ORDER_ROUTER);
  order_version_same(what, version);
  repeat (ORDER_SETTLE) @(posedge clk);

  b = order_packet(ORDER_B_LEN, 0);
  order_finish(what, a, b, global_ports[0]);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit order_test_known(string test);
  return test inside {"bank_rewrite_order", "restamp_order", "own_id_order"};
endfunction

function automatic int order_test_id(string test);
  case (test)
    "bank_rewrite_order": return 59;
    "restamp_order": return 60;
    "own_id_order": return 61;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 59);
  test_bank_rewrite_order();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 60);
  test_restamp_order();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 61);
  test_own_id_order();
  ctrl_finished++;
end
