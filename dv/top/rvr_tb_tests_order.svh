// Class 0 order and rate across route-state changes and epochs, included in rvr_tb_top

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

// ---------------------------------------------------------------- class 0 across two banks

// Entries of the tests below, written to both banks. Bank 0 is active and
// bank 1 standby at the end, both closed.
typedef struct {
  int sel;
  int index;
  logic [TBL_DATA_BITS-1:0] data0;
  logic [TBL_DATA_BITS-1:0] data1;
} order_entry_t;

order_entry_t order_entries[$];

function automatic void order_entry(int sel, int index, logic [TBL_DATA_BITS-1:0] data0,
                                    logic [TBL_DATA_BITS-1:0] data1);
  order_entries.push_back('{sel, index, data0, data1});
endfunction

function automatic void order_term(int term, int port0, int port1);
  int one[$];
  logic [TBL_DATA_BITS-1:0] data0;
  one = '{port0};
  data0 = router_entry(one);
  one = '{port1};
  order_entry(TBL_TERMINAL, term, data0, router_entry(one));
endfunction

// group entry with a port or -1 (invalid) in each candidate slot, slot numbers 0
function automatic logic [TBL_DATA_BITS-1:0] order_group_entry(int ports[CANDIDATES]);
  logic [TBL_DATA_BITS-1:0] e = '0;
  for (int k = 0; k < CANDIDATES; k++)
    if (ports[k] >= 0) begin
      e[GCAND_BITS*k+GCAND_PORT_LSB+:PORT_ID_BITS] = ports[k];
      e[GCAND_BITS*k+GCAND_VALID_BIT] = 1;
    end
  return e;
endfunction

task automatic order_write_banks();
  ut.set_own(ORDER_GROUP, ORDER_ROUTER);
  for (int b = 0; b < BANKS; b++) begin
    if (model.active_bank == b) ut.bank_cmd(BANK_CMD_COMMIT, 0);
    ut.bank_cmd(BANK_CMD_OPEN, b);
    foreach (order_entries[i])
      ut.tbl_write(order_entries[i].sel, b, order_entries[i].index,
                   b == 0 ? order_entries[i].data0 : order_entries[i].data1);
    ut.bank_cmd(BANK_CMD_CLOSE, b);
  end
  if (model.active_bank != 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.check_bank_status();
  order_entries.delete();
endtask

// Deterministic choice of the interface: the first legal candidate in circular
// order from the hash slot of the destination, or -1.
function automatic int order_choice(int ports[CANDIDATES], bit [MAX_PORTS-1:0] legal,
                                    bit [19:0] dest);
  int h = hash_slot(dest);
  for (int i = 0; i < CANDIDATES; i++) begin
    int k = (h + i) % CANDIDATES;
    if (ports[k] >= 0 && ports[k] < RADIX && legal[ports[k]]) return ports[k];
  end
  return -1;
endfunction

// an endpoint of the group whose hash slot is the one asked for
function automatic bit [19:0] order_dest_at(int group, int slot);
  for (int t = 0; t < TERMINALS; t++)
    if (hash_slot(make_dest(group, 0, t)) == slot) return make_dest(group, 0, t);
  return make_dest(group, 0, 0);
endfunction

function automatic rvr_packet order_c0(bit [19:0] dest, int len, bit [31:0] rw);
  return sb.make(order_src_port(), 0, 0, len, dest, rw);
endfunction

// Streams of class 0 packets from the local input to dests with epochs 0 and 1
// in turn, at 1 and 9 flits. Packet i must leave by exits[i % size], and with
// check_rate set the stream must run at one flit per cycle.
task automatic order_alternate(string what, string label, bit [19:0] dests[$], int exits[$],
                               bit [31:0] rw_base, bit check_rate);
  int lengths[2] = '{1, MAX_PKT};
  rvr_packet stream[$];
  int flits;
  longint unsigned cycles;
  int changes;
  real rate;
  foreach (lengths[l]) begin
    epoch_stream(what, order_src_port(), dests, rw_base, 1, lengths[l], stream, flits, cycles,
                 changes);
    rate = epoch_rate_of(flits, cycles);
    $display("%s: %s, epochs 0,1,0,1, %0d-flit: %0d flits in %0d cycles, %0.3f flits per cycle",
             what, label, lengths[l], flits, cycles, rate);
    foreach (stream[i]) begin
      int want = exits[i%exits.size()];
      if (stream[i].delivered && exit_port[stream[i].id] != want)
        tb_error($sformatf("%s: %s, packet %0d (epoch %0d) left port %0d, port %0d expected", what,
                           label, stream[i].id, i % 2, exit_port[stream[i].id], want));
    end
    if (check_rate && (cycles == 0 || rate < 1.0))
      tb_error($sformatf("%s: %s, %0d-flit stream with epochs 0,1,0,1 at %0.3f flits per cycle, one expected",
                         what, label, lengths[l], rate));
  end
endtask

// Y (terminal 20) moves from P (the stalled port) in bank 0 to Q in bank 1.
// X (terminal 22) is Q in both banks and W (group 9) the first global port
// in both. A of Y and epoch 0 waits at P, X and W packets of both epochs
// follow on the same VC, then B of Y and epoch 1.
localparam integer MOVED_TERM_X = 22;
localparam integer MOVED_GROUP_W = 9;
localparam integer MOVED_EACH = 4;
localparam integer MOVED_WAIT = 200;

task automatic test_epoch_moved();
  string what = "epoch_moved";
  int p = order_stall_port();
  int q = order_fill_port();
  int w_port = global_ports[0];
  int src = order_src_port();
  int one[$];
  bit [19:0] dest_x = make_dest(ORDER_GROUP, ORDER_ROUTER, MOVED_TERM_X);
  bit [19:0] dest_w = make_dest(MOVED_GROUP_W, 0, 0);
  bit [19:0] dests[$];
  int exits[$];
  rvr_packet a;
  rvr_packet b;
  rvr_packet mid[$];
  longint unsigned last_in;
  longint unsigned last_out;
  int longest;
  int stuck;
  string first_stuck;
  bit all_out;

  order_term(ORDER_FILL_TERM, p, p);
  order_term(ORDER_TERM, p, q);
  order_term(MOVED_TERM_X, q, q);
  one = '{w_port};
  order_entry(TBL_GROUP, MOVED_GROUP_W, group_entry(one), group_entry(one));
  order_write_banks();
  order_fill(what);
  a = order_packet(MAX_PKT, 0);
  order_send_a(what, a);

  // X and W of both epochs behind A, lengths 1 to MOVED_EACH
  for (int i = 0; i < MOVED_EACH; i++)
    for (int e = 0; e < 2; e++) begin
      mid.push_back(order_c0(dest_x, i + 1, make_rw(PHASE_SOURCE, 1, 0, 0, e, 1)));
      mid.push_back(order_c0(dest_w, i + 1, make_rw(PHASE_SOURCE, 1, 0, 0, e, 1)));
    end
  foreach (mid[i]) port_ctl(src).send(mid[i]);
  for (int i = 0; i < MOVED_WAIT && !mid[$].injected; i++) @(posedge clk);
  for (int i = 0; i < MOVED_WAIT; i++) begin
    all_out = 1;
    foreach (mid[k]) if (!mid[k].delivered) all_out = 0;
    if (all_out) break;
    @(posedge clk);
  end

  // Every X and W decision is bank-free, so it keeps A's segment and its tag,
  // and the fence lets it into the switch while A waits at P.
  longest = 0;
  last_in = 0;
  last_out = 0;
  stuck = 0;
  first_stuck = "";
  foreach (mid[i]) begin
    int want = mid[i].dest() == dest_x ? q : w_port;
    if (mid[i].injected && mid[i].inject_cycle > last_in) last_in = mid[i].inject_cycle;
    if (!mid[i].delivered) begin
      if (stuck++ == 0)
        first_stuck = $sformatf("%s packet %0d of epoch %0d, %s",
                                mid[i].dest() == dest_x ? "X" : "W", mid[i].id, (i / 2) % 2,
                                mid[i].injected ?
                                $sformatf("header in at %0d", mid[i].inject_cycle) :
                                "not yet sent by the link model");
      continue;
    end
    if (exit_port[mid[i].id] != want)
      tb_error($sformatf("%s: packet %0d left port %0d, port %0d expected", what, mid[i].id,
                         exit_port[mid[i].id], want));
    if (int'(exit_cycle[mid[i].id] - mid[i].inject_cycle) > longest)
      longest = int'(exit_cycle[mid[i].id] - mid[i].inject_cycle);
    if (exit_cycle[mid[i].id] > last_out) last_out = exit_cycle[mid[i].id];
  end
  if (stuck > 0)
    tb_error($sformatf("%s: %0d of %0d X and W packets not out in cycle %0d while A waits at port %0d, the first %s",
                       what, stuck, mid.size(), cycle, p, first_stuck));
  if (a.head_seen)
    tb_error($sformatf("%s: A (packet %0d) left port %0d before the credits came back", what, a.id,
                       exit_port[a.id]));
  $display("%s: %0d of %0d X and W packets of both epochs out while A waits, last header in at %0d, last out at %0d, longest %0d cycles from header in to header out",
           what, mid.size() - stuck, mid.size(), last_in, last_out, longest);

  b = order_packet(ORDER_B_LEN, 1);
  order_finish(what, a, b, q);
  wait_idle();

  // nothing held: X and W with epochs in turn at one flit per cycle
  dests = '{dest_x};
  exits = '{q};
  order_alternate(what, "X", dests, exits, make_rw(PHASE_SOURCE, 1, 0, 0, 0, 1), 1);
  dests = '{dest_w};
  exits = '{w_port};
  order_alternate(what, "W", dests, exits, make_rw(PHASE_SOURCE, 1, 0, 0, 0, 1), 1);
endtask

// Y (terminal 20) is P in bank 0 and Q in bank 1, Z (terminal 23) Q in bank 0
// and P in bank 1. Y always comes with epoch 0 and Z with epoch 1, in turn on
// one VC, so both leave by P. Every decision is bank-bound and of the other
// bank than the one before, so the segment steps at every header. The rate is
// printed and not checked.
localparam integer PAIR_TERM_Z = 23;

task automatic test_epoch_pair_rate();
  string what = "epoch_pair_rate";
  int p = order_stall_port();
  int q = order_fill_port();
  bit [19:0] dests[$];
  int exits[$];
  calm_links();
  order_term(ORDER_TERM, p, q);
  order_term(PAIR_TERM_Z, q, p);
  order_write_banks();
  wait_idle();
  dests = '{
      make_dest(ORDER_GROUP, ORDER_ROUTER, ORDER_TERM),
      make_dest(ORDER_GROUP, ORDER_ROUTER, PAIR_TERM_Z)
  };
  exits = '{p, p};
  order_alternate(what, "Y epoch 0 and Z epoch 1", dests, exits,
                  make_rw(PHASE_SOURCE, 1, 0, 0, 0, 1), 0);
endtask

// Group destinations with several candidates and a routing word of phase 0
// with the local flag clear, so that global and local hops are legal and a
// terminal hop is not. P is the first global port and Q a local port. At
// RADIX 4 the only local port is the input itself, so Q is a U-turn there.
localparam integer CAND_GROUP_SWAP = 10;
localparam integer CAND_GROUP_TAIL = 11;
localparam integer CAND_GROUP_SKIP = 12;
localparam integer CAND_SETTLE = 60;

task automatic test_epoch_candidates();
  string what = "epoch_candidates";
  int p = global_ports[0];
  int q = local_ports.size() > 1 ? local_ports[1] : local_ports[0];
  int far = RADIX < MAX_PORTS ? RADIX : -1;
  bit [31:0] rw = make_rw(PHASE_SOURCE, 0, 0, 0, 0, 1);
  bit [19:0] dest_swap = order_dest_at(CAND_GROUP_SWAP, 2);
  bit [19:0] dest_tail = order_dest_at(CAND_GROUP_TAIL, 0);
  bit [19:0] dest_skip = order_dest_at(CAND_GROUP_SKIP, 1);
  int swap[BANKS][CANDIDATES];
  int tail[BANKS][CANDIDATES];
  int skip[BANKS][CANDIDATES];
  bit [MAX_PORTS-1:0] legal = '0;
  bit [19:0] dests[$];
  int exits[$];
  int choice[BANKS];
  string label;

  // Swap: [P, Q] in bank 0 and [Q, P] in bank 1. Tail: the banks differ only
  // behind the candidate taken. Skip: they differ only in a candidate that
  // escalation (a terminal port) or the port range rules out.
  swap[0] = '{p, q, -1, -1};
  swap[1] = '{q, p, -1, -1};
  tail[0] = '{p, q, -1, -1};
  tail[1] = '{p, -1, -1, -1};
  skip[0] = '{-1, term_ports[0], q, -1};
  skip[1] = '{-1, far, q, -1};
  order_entry(TBL_GROUP, CAND_GROUP_SWAP, order_group_entry(swap[0]), order_group_entry(swap[1]));
  order_entry(TBL_GROUP, CAND_GROUP_TAIL, order_group_entry(tail[0]), order_group_entry(tail[1]));
  order_entry(TBL_GROUP, CAND_GROUP_SKIP, order_group_entry(skip[0]), order_group_entry(skip[1]));
  calm_links();
  order_write_banks();
  wait_idle();
  foreach (local_ports[i]) legal[local_ports[i]] = 1;
  foreach (global_ports[i]) legal[global_ports[i]] = 1;

  // the banks choose differently, order kept and rate printed
  for (int b = 0; b < BANKS; b++) choice[b] = order_choice(swap[b], legal, dest_swap);
  if (choice[0] != p || choice[1] != q)
    tb_error($sformatf("%s: hash slot %0d of %h gives ports %0d and %0d, the case needs %0d and %0d",
                       what, hash_slot(dest_swap), dest_swap, choice[0], choice[1], p, q));
  dests = '{dest_swap};
  exits = '{choice[0], choice[1]};
  label = $sformatf("swap [%0d, %0d] and [%0d, %0d] from slot %0d", p, q, q, p,
                    hash_slot(dest_swap));
  order_alternate(what, label, dests, exits, rw, 0);

  // the banks differ only where the choice never looks
  for (int b = 0; b < BANKS; b++) choice[b] = order_choice(tail[b], legal, dest_tail);
  if (choice[0] != p || choice[1] != p)
    tb_error($sformatf("%s: tail entries give ports %0d and %0d, %0d expected in both", what,
                       choice[0], choice[1], p));
  dests = '{dest_tail};
  exits = '{p};
  label = $sformatf("tail [%0d, %0d] and [%0d, -] from slot %0d", p, q, p, hash_slot(dest_tail));
  order_alternate(what, label, dests, exits, rw, 1);

  for (int b = 0; b < BANKS; b++) choice[b] = order_choice(skip[b], legal, dest_skip);
  if (choice[0] != q || choice[1] != q)
    tb_error($sformatf("%s: skip entries give ports %0d and %0d, %0d expected in both", what,
                       choice[0], choice[1], q));
  dests = '{dest_skip};
  exits = '{q};
  label = $sformatf("skip [-, %0d, %0d] and [-, %0d, %0d] from slot %0d", term_ports[0], q, far,
                    q, hash_slot(dest_skip));
  order_alternate(what, label, dests, exits, rw, 1);

  // P switched off, so both banks choose Q
  ut.set_enable(p, 0);
  repeat (CAND_SETTLE) @(posedge clk);
  legal[p] = 0;
  for (int b = 0; b < BANKS; b++) choice[b] = order_choice(swap[b], legal, dest_swap);
  if (choice[0] != q || choice[1] != q)
    tb_error($sformatf("%s: with port %0d off the swap entries give ports %0d and %0d, %0d expected",
                       what, p, choice[0], choice[1], q));
  dests = '{dest_swap};
  exits = '{q};
  label = $sformatf("swap with port %0d off", p);
  order_alternate(what, label, dests, exits, rw, 1);
  ut.set_enable(p, 1);
  repeat (CAND_SETTLE) @(posedge clk);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit order_test_known(string test);
  return test inside {"bank_rewrite_order", "restamp_order", "own_id_order", "epoch_moved",
                      "epoch_candidates", "epoch_pair_rate"};
endfunction

function automatic int order_test_id(string test);
  case (test)
    "bank_rewrite_order": return 59;
    "restamp_order": return 60;
    "own_id_order": return 61;
    "epoch_moved": return 64;
    "epoch_candidates": return 65;
    "epoch_pair_rate": return 66;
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

initial begin
  wait (ctrl_request == 64);
  test_epoch_moved();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 65);
  test_epoch_candidates();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 66);
  test_epoch_pair_rate();
  ctrl_finished++;
end
