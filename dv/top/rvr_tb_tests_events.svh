// Bank reuse under traffic, class 0 order across the banks and the ingress
// event order, included in rvr_tb_top

// ---------------------------------------------------------------- bank reuse

// The link models of local and global ports stand for the neighbour routers.
// Each stamps its packets with its own active bank and keeps the seen and
// present flags that software would read there. A neighbour's packet is
// present while it waits in the neighbour (its link model's queue or the
// held list), and its seen flag is set by the packets it stamps and by the
// headers it receives from us. The link delivers a flit one cycle after the
// link model drives it, so that is the longest link delay.
localparam integer BANK_LINK_DELAY = 1;
localparam integer BANK_NB_READ = 6;
localparam integer BANK_RETRY_GAP = 60;
localparam integer BANK_RULE_TRIES = 200;
localparam integer BANK_ROUTERS = 2;
localparam integer BANK_GROUPS = 2;
localparam integer BANK_TERMS_MAX = 4;
localparam integer BANK_LOAD = 50;

typedef struct {
  int src;
  int in_vc;
  int cls;
  bit [19:0] dest;
  bit from_router;
  int in_epoch;
  longint unsigned t_in;
  longint unsigned t_out;
  int n;
  int port0;
  int port1;
  int vc0;
  int vc1;
  bit [31:0] rw0;
  bit [31:0] rw1;
  int bank0;
  int bank1;
  int gen0;
  int gen1;
  bit exited;
  int used;
} bank_route_t;

bank_route_t bank_routes[int unsigned];
int unsigned bank_c0_last[bit [39:0]];
int bank_stamp_gen[int unsigned];
bit bank_watch;
bit bank_traffic_on;

// Bank commands as the monitor sees them. A header on the pins from the
// call of a command up to its response may see the banks before or after it.
bit bank_cmd_busy;
longint unsigned bank_cmd_end;
int bank_prev_state[BANKS];
int bank_prev_active;
int bank_next_state[BANKS];
int bank_next_active;
int bank_gen[BANKS];

typedef struct {
  int cmd;
  int bank;
  longint unsigned called;
  longint unsigned taken;
  longint unsigned resp;
} bank_cmd_t;
bank_cmd_t bank_cmd_log[$];

// Neighbour routers. A neighbour stamps for the entries that the fabric's
// bank held when it last committed (nb_gen), and a packet routed here with
// other entries of that bank is stale.
int nb_ports[$];
int nb_active[RADIX];
int nb_gen[RADIX];
bit nb_seen[RADIX][BANKS];
rvr_packet nb_held_pkt[$];
int nb_held_port[$];
longint unsigned nb_held_release[$];

// tallies
longint unsigned bank_exits[BANKS];
longint unsigned bank_restamped;
longint unsigned bank_restamped_port[RADIX];
longint unsigned bank_stale;
longint unsigned bank_window_heads;

function automatic int bank_use(int p, bit [31:0] rw, int state[BANKS], int active);
  int e = rw[RW_EPOCH_BIT];
  if (model.role[p] == ROLE_TERMINAL) return active;
  return state[e] == BANK_OPEN ? active : e;
endfunction

// Header on an input: the exits that the banks allow at this point, from
// the tables as they stand. A bank's entries change only while it is open,
// and the exit is compared with these later.
function automatic void bank_note_in(int p, int vc, flit_t h);
  bank_route_t r;
  int unsigned id = h[95:64];
  bit [31:0] rw = hdr_rw(h);
  bit [BANKS-1:0] use_mask = '0;
  if (h[127:96] != ~h[95:64]) return;
  r = '{default: 0};
  r.src = p;
  r.in_vc = vc;
  r.cls = hdr_class(h);
  r.dest = hdr_dest(h);
  r.t_in = cycle;
  r.from_router = model.role[p] != ROLE_TERMINAL;
  r.in_epoch = rw[RW_EPOCH_BIT];
  r.used = -1;
  if (bank_cmd_busy || cycle <= bank_cmd_end) begin
    use_mask[bank_use(p, rw, bank_prev_state, bank_prev_active)] = 1'b1;
    use_mask[bank_use(p, rw, bank_next_state, bank_next_active)] = 1'b1;
    bank_window_heads++;
  end else use_mask[bank_use(p, rw, model.bank_state, model.active_bank)] = 1'b1;
  for (int b = 0; b < BANKS; b++) begin
    rvr_route_pred pr;
    int k;
    if (!use_mask[b]) continue;
    pr = model.predict(h, p, 0, b);
    k = -1;
    for (int i = 0; i < pr.n && k < 0; i++) if (pr.win[pr.port[i]]) k = i;
    if (pr.kind != EVT_NONE || k < 0) begin
      tb_error($sformatf("bank test: packet %0d from port %0d has no exit in bank %0d (kind %0d)", id,
                         p, b, pr.kind));
      continue;
    end
    if (r.n == 0) begin
      r.port0 = pr.port[k];
      r.vc0 = pr.vc[k];
      r.rw0 = pr.rw[k];
      r.bank0 = b;
      r.gen0 = bank_gen[b];
    end else begin
      r.port1 = pr.port[k];
      r.vc1 = pr.vc[k];
      r.rw1 = pr.rw[k];
      r.bank1 = b;
      r.gen1 = bank_gen[b];
    end
    r.n++;
  end
  bank_routes[id] = r;
endfunction

// bank commands called from 100 cycles before t to 100 after
function automatic string bank_cmds_near(longint unsigned t);
  string s = "";
  foreach (bank_cmd_log[i])
    if (bank_cmd_log[i].called + 100 >= t && bank_cmd_log[i].called <= t + 100)
      s = {s, $sformatf(" %s bank %0d called %0d taken %0d response %0d;",
                        bank_cmd_log[i].cmd == BANK_CMD_OPEN ? "open" :
                        (bank_cmd_log[i].cmd == BANK_CMD_CLOSE ? "close" : "commit"),
                        bank_cmd_log[i].bank, bank_cmd_log[i].called, bank_cmd_log[i].taken,
                        bank_cmd_log[i].resp)};
  return s == "" ? " none" : s;
endfunction

function automatic string bank_options(bank_route_t r);
  string s = "";
  if (r.n > 0) s = $sformatf("bank %0d: port %0d VC %0d rw %h", r.bank0, r.port0, r.vc0, r.rw0);
  if (r.n > 1) s = {s, $sformatf("; bank %0d: port %0d VC %0d rw %h", r.bank1, r.port1, r.vc1, r.rw1)};
  return s;
endfunction

// Header on an output: the exit must be one that a closed bank gave when
// the header came in.
function automatic void bank_note_out(int p, int vc, flit_t h);
  int unsigned id = h[95:64];
  bit [31:0] rw = hdr_rw(h);
  bank_route_t r;
  int k = -1;
  int b;
  int g;
  if (h[127:96] != ~h[95:64]) return;
  if (model.role[p] != ROLE_TERMINAL) nb_seen[p][rw[RW_EPOCH_BIT]] = 1'b1;
  if (!bank_routes.exists(id)) begin
    tb_error($sformatf("bank test: packet %0d leaves port %0d, its header was not seen at an input", id,
                       p));
    return;
  end
  r = bank_routes[id];
  if (r.exited) return;
  if (r.n > 0 && r.port0 == p && r.vc0 == vc && r.rw0 == rw) k = 0;
  else if (r.n > 1 && r.port1 == p && r.vc1 == vc && r.rw1 == rw) k = 1;
  bank_routes[id].exited = 1'b1;
  bank_routes[id].t_out = cycle;
  if (r.from_router && rw[RW_EPOCH_BIT] != r.in_epoch) begin
    bank_restamped++;
    bank_restamped_port[r.src]++;
  end
  if (r.cls == 0) bank_c0_check(id, r, p);
  if (k < 0) begin
    tb_error($sformatf(
             "bank test: packet %0d from port %0d (epoch %0d, header in at %0d) left port %0d VC %0d rw %h at %0d; the banks allowed %s; bank commands near:%s",
             id, r.src, r.in_epoch, r.t_in, p, vc, rw, cycle, bank_options(r), bank_cmds_near(r.t_in)));
    return;
  end
  b = k == 0 ? r.bank0 : r.bank1;
  g = k == 0 ? r.gen0 : r.gen1;
  bank_routes[id].used = b;
  bank_exits[b]++;
  if (r.from_router && b == r.in_epoch && bank_stamp_gen.exists(id) && bank_stamp_gen[id] != g)
    bank_stale++;
endfunction

// A class 0 packet that leaves after a younger one of its input, VC and
// destination is reported with both, for the designer. The scoreboard
// counts the error.
function automatic void bank_c0_check(int unsigned id, bank_route_t r, int p);
  bit [39:0] key = {r.src[7:0], r.in_vc[7:0], 4'h0, r.dest};
  if (bank_c0_last.exists(key)) begin
    bank_route_t y = bank_routes[bank_c0_last[key]];
    if (y.t_in > r.t_in) begin
      $display("bank test: class 0 packet %0d (input %0d VC %0d, dest %h, epoch %0d, header in at %0d) leaves port %0d at %0d after packet %0d (epoch %0d, header in at %0d, left port %0d at %0d); bank commands near:%s",
               id, r.src, r.in_vc, r.dest, r.in_epoch, r.t_in, p, cycle, bank_c0_last[key],
               y.in_epoch, y.t_in, y.used >= 0 ? (y.used == y.bank0 ? y.port0 : y.port1) : -1,
               y.t_out, bank_cmds_near(r.t_in));
      return;
    end
  end
  bank_c0_last[key] = id;
endfunction

always @(posedge clk) begin
  if (bank_watch && rst_n)
    for (int p = 0; p < RADIX; p++) begin
      if (in_flit_valid[p] && in_flit_head[p] && link_up[p])
        bank_note_in(p, int'(in_flit_vc[p*VC_BITS+:VC_BITS]), in_flit_data[p*FLIT_BITS+:FLIT_BITS]);
      if (out_flit_valid[p] && out_flit_head[p])
        bank_note_out(p, int'(out_flit_vc[p*VC_BITS+:VC_BITS]), out_flit_data[p*FLIT_BITS+:FLIT_BITS]);
    end
end

// ---- tables

function automatic int bank_terms();
  return term_ports.size() < BANK_TERMS_MAX ? term_ports.size() : BANK_TERMS_MAX;
endfunction

// outputs that lead to other routers
function automatic int bank_hop_port(int i);
  int hops[$];
  foreach (local_ports[k]) hops.push_back(local_ports[k]);
  foreach (global_ports[k]) hops.push_back(global_ports[k]);
  return hops[i%hops.size()];
endfunction

function automatic int bank_router(int i);
  return router_of_local(i);
endfunction

function automatic int bank_group(int i);
  return (OWN_GROUP + 1 + i) % GROUPS;
endfunction

// Generation g moves every entry to another port than g - 1 gives it, so the
// bank that routed a packet shows at the pins.
task automatic bank_write_gen(int b, int gen, int gap);
  int one[$];
  for (int t = 0; t < bank_terms(); t++) begin
    one = '{term_ports[(t+gen)%term_ports.size()]};
    ut.tbl_write(TBL_TERMINAL, b, t, router_entry(one));
    repeat (gap) @(posedge clk);
  end
  for (int i = 0; i < BANK_ROUTERS; i++) begin
    one = '{bank_hop_port(i + gen)};
    ut.tbl_write(TBL_ROUTER, b, bank_router(i), router_entry(one));
    repeat (gap) @(posedge clk);
  end
  for (int i = 0; i < BANK_GROUPS; i++) begin
    one = '{bank_hop_port(i + gen + 1)};
    ut.tbl_write(TBL_GROUP, b, bank_group(i), group_entry(one));
    repeat (gap) @(posedge clk);
  end
endtask

task automatic bank_step(int cmd, int b);
  longint unsigned called = cycle;
  bank_prev_state = model.bank_state;
  bank_prev_active = model.active_bank;
  bank_next_state = model.bank_state;
  bank_next_active = model.active_bank;
  case (cmd)
    BANK_CMD_OPEN: bank_next_state[b] = BANK_OPEN;
    BANK_CMD_CLOSE: bank_next_state[b] = BANK_STANDBY;
    default: begin
      bank_next_active = 1 - model.active_bank;
      bank_next_state[bank_next_active] = BANK_ACTIVE;
      bank_next_state[model.active_bank] = BANK_STANDBY;
    end
  endcase
  bank_cmd_busy = 1;
  ut.bank_cmd(cmd, b);
  // the response's handshake cycle lands at the end of this edge
  #0.01;
  bank_cmd_end = cycle;
  bank_cmd_busy = 0;
  bank_cmd_log.push_back('{cmd, b, called, write_taken(), axi_b_cycle});
  tb_note($sformatf("bank command %0d bank %0d: called %0d, taken %0d, response %0d", cmd, b, called,
                    write_taken(), axi_b_cycle));
endtask

// open, write a generation entry by entry, close
task automatic bank_rewrite(int b, int gen, int gap);
  bank_step(BANK_CMD_OPEN, b);
  bank_write_gen(b, gen, gap);
  bank_gen[b] = gen;
  bank_step(BANK_CMD_CLOSE, b);
endtask

// ---- traffic

function automatic bit [19:0] bank_dest();
  int pick = $urandom_range(3);
  if (pick < 2) return make_dest(OWN_GROUP, OWN_ROUTER, $urandom_range(bank_terms() - 1));
  if (pick == 2)
    return make_dest(OWN_GROUP, bank_router($urandom_range(BANK_ROUTERS - 1)), $urandom_range(31));
  return make_dest(bank_group($urandom_range(BANK_GROUPS - 1)), $urandom_range(31), $urandom_range(31));
endfunction

function automatic rvr_packet bank_packet(int src);
  int cls = $urandom_range(CLASSES - 1);
  bit [31:0] rw = '0;
  rvr_packet p;
  if (model.role[src] != ROLE_TERMINAL) begin
    rw = make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, nb_active[src], $urandom_range(1, 3));
    nb_seen[src][nb_active[src]] = 1'b1;
  end
  p = sb.make(src, cls * LEVELS + $urandom_range(LEVELS - 1), cls, $urandom_range(1, MAX_PKT),
              bank_dest(), rw);
  if (model.role[src] != ROLE_TERMINAL) bank_stamp_gen[p.id] = nb_gen[src];
  return p;
endfunction

task automatic bank_traffic(int load_pct);
  while (bank_traffic_on) begin
    for (int i = 0; i < nb_held_pkt.size(); i++)
      if (nb_held_release[i] <= cycle) begin
        port_ctl(nb_held_port[i]).send(nb_held_pkt[i]);
        nb_held_pkt.delete(i);
        nb_held_port.delete(i);
        nb_held_release.delete(i);
        i--;
      end
    foreach (active_ports[k]) begin
      rvr_link_ctl c = port_ctl(active_ports[k]);
      if (c.up && c.queued() < 2 && $urandom_range(99) < load_pct)
        c.send(bank_packet(active_ports[k]));
    end
    @(posedge clk);
  end
endtask

// ---- neighbours

function automatic bit nb_present(int p, int e);
  rvr_link_ctl c = port_ctl(p);
  for (int v = 0; v < VCS; v++)
    foreach (c.txq[v][i]) if (hdr_rw(c.txq[v][i].flit[0]) [RW_EPOCH_BIT] == e[0]) return 1;
  foreach (nb_held_pkt[i])
    if (nb_held_port[i] == p && hdr_rw(nb_held_pkt[i].flit[0]) [RW_EPOCH_BIT] == e[0]) return 1;
  return 0;
endfunction

// A neighbour commits. With hold set, one packet it stamped with the old
// bank just before stays inside it until its release is set.
localparam longint unsigned NB_UNSET = '1;

task automatic nb_commit(int p, int new_epoch, bit hold);
  if (hold) begin
    nb_held_pkt.push_back(bank_packet(p));
    nb_held_port.push_back(p);
    nb_held_release.push_back(NB_UNSET);
  end
  nb_active[p] = new_epoch;
  nb_gen[p] = bank_gen[new_epoch];
  tb_note($sformatf("neighbour %0d stamps bank %0d", p, new_epoch));
endtask

// Every router commits, one at a time in a random order, lag_lo to lag_hi
// cycles apart. The held packet leaves its neighbour hold cycles after the
// last commit, so the rule meets it whatever the order was.
task automatic bank_fabric_commit(int hold_port, int hold, int lag_lo, int lag_hi);
  int order[$];
  int new_epoch = 1 - model.active_bank;
  order.push_back(-1);
  foreach (nb_ports[i]) order.push_back(nb_ports[i]);
  order.shuffle();
  foreach (order[i]) begin
    if (order[i] < 0) bank_step(BANK_CMD_COMMIT, 0);
    else nb_commit(order[i], new_epoch, order[i] == hold_port && hold > 0);
    repeat ($urandom_range(lag_lo, lag_hi)) @(posedge clk);
  end
  foreach (nb_held_release[i]) if (nb_held_release[i] == NB_UNSET) nb_held_release[i] = cycle + longint'(hold);
endtask

// ---- the software rule

int bank_dirty_dut_seen;
int bank_dirty_dut_present;
int bank_dirty_nb;

// One pass: both flags of every router, one router at a time in a random order
task automatic bank_pass(int e, output bit clean);
  int order[$];
  logic [31:0] seen;
  logic [31:0] present;
  clean = 1;
  order.push_back(-1);
  foreach (nb_ports[i]) order.push_back(nb_ports[i]);
  order.shuffle();
  foreach (order[i]) begin
    if (order[i] < 0) begin
      ut.rd(ADDR_EPOCH_SEEN, seen);
      ut.rd(ADDR_EPOCH_PRESENT, present);
      if (seen[e]) bank_dirty_dut_seen++;
      if (present[e]) bank_dirty_dut_present++;
      if (seen[e] || present[e]) clean = 0;
    end else begin
      repeat (BANK_NB_READ) @(posedge clk);
      if (nb_seen[order[i]][e] || nb_present(order[i], e)) begin
        bank_dirty_nb++;
        clean = 0;
      end
    end
  end
endtask

// After a fabric-wide commit: clear the seen flag of e on every router, wait
// longer than the link delay, read every router, wait longer than the link
// delay plus 16 cycles after the last read, read every router again. A pass
// that shows e starts the rule over.
task automatic bank_rule_wait(int e, output int tries);
  bit clean = 0;
  tries = 0;
  while (!clean && tries < BANK_RULE_TRIES) begin
    tries++;
    ut.wr(ADDR_EPOCH_SEEN, 32'h1 << e);
    foreach (nb_ports[i]) nb_seen[nb_ports[i]][e] = 1'b0;
    repeat (BANK_LINK_DELAY + 1) @(posedge clk);
    bank_pass(e, clean);
    if (clean) begin
      repeat (BANK_LINK_DELAY + 17) @(posedge clk);
      bank_pass(e, clean);
    end
    if (!clean) repeat (BANK_RETRY_GAP) @(posedge clk);
  end
  if (!clean) tb_error($sformatf("bank %0d never passed the reuse rule in %0d tries", e, tries));
endtask

// What software cannot see: no packet of bank e may be left anywhere once
// both passes came out clean.
function automatic void bank_check_drained(int e);
  foreach (bank_routes[id]) begin
    bank_route_t r = bank_routes[id];
    if (!r.exited && (r.bank0 == e || (r.n > 1 && r.bank1 == e)))
      tb_error($sformatf(
               "bank %0d passed the reuse rule with packet %0d (port %0d, header in at %0d) still routed with it; %s",
               e, id, r.src, r.t_in, bank_options(r)));
  end
  foreach (nb_ports[i])
    if (nb_present(nb_ports[i], e))
      tb_error($sformatf("bank %0d passed the reuse rule with a packet of it in neighbour %0d", e,
                         nb_ports[i]));
endfunction

// ---- common set-up and end

longint unsigned bank_evt_start[EVT_CODES];

// Both banks get generation 0 before any traffic, the second one as standby.
task automatic bank_start();
  calm_links();
  nb_ports.delete();
  foreach (active_ports[k]) if (role_of[active_ports[k]] != ROLE_TERMINAL) nb_ports.push_back(active_ports[k]);
  for (int b = 0; b < BANKS; b++) bank_gen[b] = 0;
  bank_rewrite(1 - model.active_bank, 0, 0);
  bank_step(BANK_CMD_COMMIT, 0);
  bank_rewrite(1 - model.active_bank, 0, 0);
  foreach (nb_ports[i]) begin
    nb_active[nb_ports[i]] = model.active_bank;
    nb_gen[nb_ports[i]] = bank_gen[model.active_bank];
    for (int b = 0; b < BANKS; b++) nb_seen[nb_ports[i]][b] = 1'b0;
  end
  bank_routes.delete();
  bank_c0_last.delete();
  bank_stamp_gen.delete();
  for (int b = 0; b < BANKS; b++) bank_exits[b] = 0;
  for (int p = 0; p < RADIX; p++) bank_restamped_port[p] = 0;
  bank_restamped = 0;
  bank_stale = 0;
  bank_window_heads = 0;
  ut.read_all_evt(bank_evt_start);
  bank_watch = 1;
  bank_traffic_on = 1;
  fork
    bank_traffic(BANK_LOAD);
  join_none
  repeat (300) @(posedge clk);
endtask

// Traffic stops, the router drains, and every packet must have left once on
// an exit its banks allowed, with no drop of any kind.
task automatic bank_finish(string what, output longint unsigned delta[EVT_CODES]);
  longint unsigned now[EVT_CODES];
  int drop_codes[7] = '{
      EVT_DROP_CRC,
      EVT_DROP_OVERFLOW,
      EVT_DROP_NOROUTE,
      EVT_DROP_MISROUTE,
      EVT_DROP_HOPLIMIT,
      EVT_DROP_LINKDOWN,
      EVT_DROP_DISABLED
  };
  int left = 0;
  bank_traffic_on = 0;
  for (int i = 0; i < 20000 && nb_held_pkt.size() > 0; i++) begin
    if (nb_held_release[0] <= cycle) begin
      port_ctl(nb_held_port[0]).send(nb_held_pkt[0]);
      nb_held_pkt.delete(0);
      nb_held_port.delete(0);
      nb_held_release.delete(0);
    end
    @(posedge clk);
  end
  drain();
  bank_watch = 0;
  foreach (bank_routes[id]) if (!bank_routes[id].exited) left++;
  if (left > 0) tb_error($sformatf("%s: %0d packets did not leave", what, left));
  ut.read_all_evt(now);
  for (int e = 0; e < EVT_CODES; e++) delta[e] = now[e] - bank_evt_start[e];
  foreach (drop_codes[i])
    if (delta[drop_codes[i]] != 0)
      tb_error($sformatf("%s: EVT_TOTAL[%0d] grew by %0d, no packet may be dropped", what,
                         drop_codes[i], delta[drop_codes[i]]));
endtask

// Bank reuse as software does it under traffic: write the standby bank,
// commit on every router, wait by the two-pass rule for the bank that just
// went standby, write it, commit back, and so on. A neighbour keeps a packet
// of the old bank for 400 to 1,200 cycles after each fabric-wide commit, so
// the rule has to wait for it.
localparam integer BANK_ROUNDS = 4;

task automatic test_bank_reuse();
  int tries;
  int tries_all = 0;
  int tries_most = 0;
  longint unsigned waited;
  longint unsigned waited_most = 0;
  longint unsigned delta[EVT_CODES];
  longint unsigned t0;
  bank_start();
  for (int round = 0; round < BANK_ROUNDS; round++) begin
    int e = 1 - model.active_bank;
    t0 = cycle;
    bank_rule_wait(e, tries);
    waited = cycle - t0;
    tries_all += tries;
    if (tries > tries_most) tries_most = tries;
    if (waited > waited_most) waited_most = waited;
    bank_check_drained(e);
    tb_note($sformatf("bank_reuse: bank %0d reopened after %0d tries, %0d cycles", e, tries, waited));
    bank_rewrite(e, round + 1, $urandom_range(10, 40));
    bank_fabric_commit(pick(nb_ports), $urandom_range(400, 1200), 20, 200);
    if (round > 0 && tries < 2)
      tb_error($sformatf("bank_reuse: the rule passed at its first try in round %0d, with a packet held in a neighbour",
                         round));
  end
  bank_finish("bank_reuse", delta);
  $display("bank_reuse: %0d commits, %0d headers (%0d in a command window), %0d routed with bank 0 and %0d with bank 1, %0d re-stamped, %0d stale",
           BANK_ROUNDS, bank_routes.size(), bank_window_heads, bank_exits[0], bank_exits[1],
           bank_restamped, bank_stale);
  $display("bank_reuse: %0d tries of the rule in all, at most %0d, longest wait %0d cycles; passes that showed the bank: %0d by EPOCH_SEEN, %0d by EPOCH_PRESENT, %0d in a neighbour",
           tries_all, tries_most, waited_most, bank_dirty_dut_seen, bank_dirty_dut_present,
           bank_dirty_nb);
  if (bank_stale != 0)
    tb_error($sformatf("bank_reuse: %0d headers routed with other entries of their bank than the ones their neighbour stamped them for",
                       bank_stale));
  if (bank_restamped != 0 || delta[EVT_RESTAMP] != 0)
    tb_error($sformatf("bank_reuse: %0d exits re-stamped and RESTAMP grew by %0d, although no bank was opened before the rule allowed it",
                       bank_restamped, delta[EVT_RESTAMP]));
  if (bank_exits[0] == 0 || bank_exits[1] == 0) tb_error("bank_reuse: a bank routed no packet");
  if (bank_dirty_dut_seen + bank_dirty_dut_present == 0)
    tb_error("bank_reuse: no pass saw the bank in our EPOCH_SEEN or EPOCH_PRESENT, so the router's flags were not put to use");
endtask

// The rule broken: the bank that has just gone standby is opened at once
// after our commit, while the neighbours still stamp it, written and closed
// before they commit. Its headers are re-stamped while it is open, and routed
// with its new entries once it is closed. Then the same after the commit back.
localparam integer BANK_LAG = 1500;

longint unsigned bank_open_restamps;
longint unsigned bank_closed_stale;

task automatic test_bank_reuse_early();
  longint unsigned delta[EVT_CODES];
  longint unsigned restamps_before;
  longint unsigned stale_before;
  longint unsigned t_commit;
  longint unsigned got;
  int tries;
  bank_start();

  // standby bank written under the rule, then the early reopen of the old one
  for (int round = 0; round < 2; round++) begin
    int e = 1 - model.active_bank;
    int old_bank;
    if (round == 0) begin
      bank_rule_wait(e, tries);
      bank_check_drained(e);
      bank_rewrite(e, 1, 10);
    end
    old_bank = model.active_bank;
    bank_step(BANK_CMD_COMMIT, 0);
    t_commit = cycle;
    restamps_before = bank_restamped;
    bank_step(BANK_CMD_OPEN, old_bank);
    bank_write_gen(old_bank, round + 2, 40);
    bank_gen[old_bank] = round + 2;
    repeat (40) @(posedge clk);
    if (bank_restamped == restamps_before)
      tb_error($sformatf("bank_reuse_early: no header of open bank %0d arrived, the case was not made",
                         old_bank));
    bank_open_restamps += bank_restamped - restamps_before;
    stale_before = bank_stale;
    bank_step(BANK_CMD_CLOSE, old_bank);
    if (cycle > t_commit + BANK_LAG - 200)
      tb_error($sformatf("bank_reuse_early: bank %0d closed %0d cycles after the commit, the neighbours' lag is %0d",
                         old_bank, cycle - t_commit, BANK_LAG));
    while (cycle < t_commit + BANK_LAG) @(posedge clk);
    foreach (nb_ports[i]) nb_commit(nb_ports[i], model.active_bank, 1'b0);
    repeat (300) @(posedge clk);
    if (bank_stale == stale_before)
      tb_error($sformatf("bank_reuse_early: no header stamped for the old entries of bank %0d arrived after its close",
                         old_bank));
    bank_closed_stale += bank_stale - stale_before;
  end
  bank_finish("bank_reuse_early", delta);

  // one RESTAMP for every header that left re-stamped, on its own input too
  if (delta[EVT_RESTAMP] != bank_restamped)
    tb_error($sformatf("bank_reuse_early: RESTAMP grew by %0d, %0d headers left re-stamped",
                       delta[EVT_RESTAMP], bank_restamped));
  foreach (nb_ports[i]) begin
    ut.read_cnt(nb_ports[i], 8 * EVT_RESTAMP, got);
    if (got != bank_restamped_port[nb_ports[i]])
      tb_error($sformatf("bank_reuse_early: port %0d CNT_EVT[RESTAMP] %0d, %0d of its headers left re-stamped",
                         nb_ports[i], got, bank_restamped_port[nb_ports[i]]));
  end
  $display("bank_reuse_early: %0d headers (%0d in a command window), %0d routed with bank 0 and %0d with bank 1",
           bank_routes.size(), bank_window_heads, bank_exits[0], bank_exits[1]);
  $display("bank_reuse_early: %0d re-stamped in all (%0d while the early bank was being written), %0d stamped for the old entries of their bank and routed with its new ones, RESTAMP grew by %0d",
           bank_restamped, bank_open_restamps, bank_closed_stale, delta[EVT_RESTAMP]);
  // the scoreboard predicts re-stamps at the header, which a command window blurs
  restamp_exact = 0;
endtask

// ---------------------------------------------------------------- ingress event order

// The framing watch follows one input at its pins. Each flit is logged with
// the ingress events of a lower code than FRAMING that it brings (a stomped
// tail, a packet cut by a header) and whether it is a framing fault. An
// ingress event costs one cycle in the input's queue, so bit 1 of IRQ_STATUS,
// which rvr_irq_error shows in the same cycle with bit 1 enabled alone,
// comes no later than FRAME_DELAY cycles after the fault plus one cycle for
// each lower-code event that goes first.
localparam integer FRAME_DELAY = 5;
localparam integer FRAME_STREAM = 300;
localparam integer FRAME_STREAM_VC = 3;
localparam integer FRAME_OTHER_VC = 6;
localparam integer FRAME_STRAY_VC = 5;

int frame_port = -1;
bit frame_armed;
bit frame_in_prog[VCS];
int frame_left[VCS];
longint unsigned frame_log_cycle[$];
int frame_log_lower[$];
bit frame_log_fault[$];
bit frame_irq_seen;
longint unsigned frame_irq_at;
bit frame_fault_seen;
longint unsigned frame_r_cycle;
longint unsigned frame_ar_cycle;

always @(posedge clk) begin
  if (axi_arvalid && axi_arready) frame_ar_cycle <= cycle;
  if (axi_rvalid && axi_rready) frame_r_cycle <= cycle;
  if (frame_port >= 0 && rst_n) begin
    automatic int p = frame_port;
    automatic int lower = 0;
    automatic bit fault = 0;
    if (in_flit_valid[p] && link_up[p]) begin
      automatic int v = in_flit_vc[p*VC_BITS+:VC_BITS];
      automatic bit tail = in_flit_tail[p];
      automatic bit stomp = in_flit_stomp[p];
      if (in_flit_head[p]) begin
        if (frame_in_prog[v]) begin
          fault = 1;
          lower++;
        end
        frame_left[v] = hdr_len(in_flit_data[p*FLIT_BITS+:FLIT_BITS]) - 1;
        frame_in_prog[v] = !tail && frame_left[v] > 0;
        if (tail && stomp) lower++;
      end else if (!frame_in_prog[v]) fault = 1;
      else begin
        frame_left[v]--;
        if (tail || frame_left[v] == 0) frame_in_prog[v] = 0;
        if (tail && stomp) lower++;
      end
      if (frame_armed) begin
        frame_log_cycle.push_back(cycle);
        frame_log_lower.push_back(lower);
        frame_log_fault.push_back(fault);
        if (fault) frame_fault_seen = 1;
      end
    end
    if (frame_armed && irq_error && !frame_irq_seen) begin
      frame_irq_seen = 1;
      frame_irq_at   = cycle;
    end
  end
end

// bit 1 alone enabled, status clear, line low, log empty
task automatic frame_arm(int p);
  set_irq_enable(32'h1 << IRQ_ERR_FRAMING);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  repeat (4) @(posedge clk);
  if (irq_error) tb_error("framing: rvr_irq_error high after the status was cleared");
  frame_log_cycle.delete();
  frame_log_lower.delete();
  frame_log_fault.delete();
  frame_irq_seen = 0;
  frame_fault_seen = 0;
  frame_port = p;
  frame_armed = 1;
endtask

function automatic rvr_packet frame_stomped(int src, int dst, int vc);
  rvr_packet p = gen_packet(src, dst, 1, 1);
  p.vc = vc;
  p.stomp_in = 1;
  return p;
endfunction

function automatic rvr_packet frame_stray(int src, int vc);
  rvr_packet p = sb.make(src, vc, 0, 1, 20'h0, 32'h0);
  p.frame = FRAME_STRAY;
  p.stray_flits = 1;
  return p;
endfunction

// a 9-flit packet on vc that stops after four flits, and the stomped one-flit
// header on the same VC that cuts it
task automatic frame_send_cut(int src, int dst, int other, int vc);
  rvr_packet p = gen_packet(src, other, MAX_PKT, 2);
  p.vc = vc;
  p.frame = FRAME_HEADER_EARLY;
  p.frame_at = 4;
  port_ctl(src).send(p);
  port_ctl(src).send(frame_stomped(src, dst, vc));
endtask

// Judges one case from the log: one fault, no idle cycle up to the last
// lower-code event, the stated bound of bit 1 and, with must_hold set, no
// bit 1 before the last lower-code event.
task automatic frame_judge(string what, bit must_hold, output longint unsigned fault_at,
                           output longint unsigned stream_end, output longint unsigned irq_at);
  longint unsigned first = 0;
  longint unsigned bound;
  int lower_after = 0;
  int idle = 0;
  int faults = 0;
  longint unsigned prev = 0;
  frame_armed = 0;
  fault_at = 0;
  stream_end = 0;
  irq_at = frame_irq_at;
  foreach (frame_log_cycle[i]) begin
    if (frame_log_fault[i]) begin
      faults++;
      if (faults == 1) fault_at = frame_log_cycle[i];
    end
    if (frame_log_lower[i] > 0) stream_end = frame_log_cycle[i];
  end
  if (faults != 1) begin
    tb_error($sformatf("%s: %0d framing faults on the input pins, one sent", what, faults));
    return;
  end
  foreach (frame_log_cycle[i]) begin
    longint unsigned t = frame_log_cycle[i];
    if (first == 0) first = t;
    else if (t <= stream_end && t - prev > 1) idle += int'(t - prev - 1);
    prev = t;
    if (t + 1 >= fault_at && t <= stream_end) lower_after += frame_log_lower[i];
  end
  if (idle > 0)
    tb_error($sformatf("%s: the input idled %0d cycles between %0d and %0d, the stream was not at line rate",
                       what, idle, first, stream_end));
  bound = fault_at + FRAME_DELAY + longint'(lower_after);
  if (!frame_irq_seen) begin
    tb_error($sformatf("%s: IRQ_STATUS bit 1 never set, framing fault at %0d", what, fault_at));
    return;
  end
  if (irq_at < fault_at)
    tb_error($sformatf("%s: IRQ_STATUS bit 1 at %0d, before the framing fault at %0d", what, irq_at,
                       fault_at));
  if (irq_at > bound)
    tb_error($sformatf("%s: IRQ_STATUS bit 1 at %0d, fault at %0d with %0d lower-code events from %0d to %0d, so %0d at the latest",
                       what, irq_at, fault_at, lower_after, fault_at - 1, stream_end, bound));
  if (must_hold && irq_at <= stream_end)
    tb_error($sformatf("%s: IRQ_STATUS bit 1 at %0d while lower-code events kept coming up to %0d",
                       what, irq_at, stream_end));
  $display("%s: fault at %0d, %0d lower-code events from %0d to %0d, bit 1 at %0d (%0d cycles after the fault, bound %0d)",
           what, fault_at, lower_after, fault_at - 1, stream_end, irq_at, irq_at - fault_at, bound);
endtask

// ERR_CAPTURE names the input and FRAMING, then the status is cleared
task automatic frame_capture_check(string what, int src);
  ut.rd_expect(REG_ERR_CAPTURE, 32'h8000_0000 | (32'(EVT_FRAMING) << 8) | 32'(src), '1,
               {what, ": ERR_CAPTURE"});
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(0);
endtask

// counter reads during a stream, with the cycles of their handshakes
longint unsigned frame_read_value[$];
longint unsigned frame_read_code[$];
longint unsigned frame_read_ar[$];
longint unsigned frame_read_r[$];
bit frame_reading;

task automatic frame_reader(int src);
  logic [31:0] data;
  int code;
  while (frame_reading) begin
    if (frame_fault_seen) begin
      code = frame_read_code.size() % 2 == 0 ? EVT_FRAMING : EVT_STOMP_FILL;
      ut.rd(cnt_addr(src, 8 * code), data);
      // let the handshake cycles of this read land first
      #0.01;
      frame_read_value.push_back(data);
      frame_read_code.push_back(code);
      frame_read_ar.push_back(frame_ar_cycle);
      frame_read_r.push_back(frame_r_cycle);
    end
    repeat (20) @(posedge clk);
  end
endtask

// One-flit stomped packets at line rate on one VC of a terminal input, and a
// framing fault on the same input after FRAME_STREAM of them, FRAME_STREAM
// more behind it. With cut clear the fault is a stray flit on a VC of its
// own. With cut set it is a stomped header that cuts a packet in progress on
// another VC, which brings STOMP_FILL and STOMP_ARRIVED beside FRAMING.
task automatic frame_stream(string what, bit cut);
  int src = term_ports[0];
  int dst = term_ports[term_ports.size()-1];
  int other = local_ports[0];
  int sent = 0;
  longint unsigned fault_at;
  longint unsigned stream_end;
  longint unsigned irq_at;
  longint unsigned got;
  int held_reads = 0;
  calm_links();
  wait_idle();
  frame_arm(src);
  frame_read_value.delete();
  frame_read_code.delete();
  frame_read_ar.delete();
  frame_read_r.delete();
  frame_reading = 1;
  fork
    frame_reader(src);
  join_none
  while (sent < 2 * FRAME_STREAM) begin
    if (port_ctl(src).txq[FRAME_STREAM_VC].size() < 4) begin
      port_ctl(src).send(frame_stomped(src, dst, FRAME_STREAM_VC));
      sent++;
      if (sent == FRAME_STREAM) begin
        if (cut) frame_send_cut(src, dst, other, FRAME_OTHER_VC);
        else port_ctl(src).send(frame_stray(src, FRAME_STRAY_VC));
      end
    end
    @(posedge clk);
  end
  wait_idle();
  repeat (40) @(posedge clk);
  frame_reading = 0;
  repeat (40) @(posedge clk);
  frame_judge(what, cut, fault_at, stream_end, irq_at);
  frame_capture_check(what, src);

  // With a packet cut, a counter read whose data handshake came before the
  // last lower-code event cannot include the held FRAMING event.
  foreach (frame_read_value[i]) begin
    if (frame_read_r[i] > stream_end) continue;
    held_reads++;
    if (cut && frame_read_code[i] == EVT_FRAMING && frame_read_value[i] != 0)
      tb_error($sformatf("%s: CNT_EVT[FRAMING] of port %0d read %0d in a read taken at %0d and returned at %0d, while lower-code events kept coming up to %0d",
                         what, src, frame_read_value[i], frame_read_ar[i] + 1, frame_read_r[i],
                         stream_end));
  end
  begin
    string line = "";
    foreach (frame_read_value[i])
      if (frame_read_r[i] <= stream_end)
        if (frame_read_code[i] == EVT_FRAMING)
          line = {line, $sformatf(" framing %0d at %0d,", frame_read_value[i], frame_read_r[i])};
        else line = {line, $sformatf(" fill %0d at %0d,", frame_read_value[i], frame_read_r[i])};
    $display("%s: %0d counter reads returned during the stream:%s", what, held_reads, line);
  end
  if (held_reads < 4) tb_error($sformatf("%s: only %0d counter reads during the stream", what, held_reads));

  // every event once, on its own counter and in the total
  ut.read_cnt(src, 8 * EVT_STOMP_ARRIVED, got);
  if (got != longint'(sent + (cut ? 1 : 0)))
    tb_error($sformatf("%s: CNT_EVT[STOMP_ARRIVED] %0d, %0d stomped tails sent", what, got,
                       sent + (cut ? 1 : 0)));
  ut.read_cnt(src, 8 * EVT_FRAMING, got);
  if (got != 1) tb_error($sformatf("%s: CNT_EVT[FRAMING] %0d, one fault sent", what, got));
  ut.read_cnt(src, 8 * EVT_STOMP_FILL, got);
  if (got != (cut ? 1 : 0))
    tb_error($sformatf("%s: CNT_EVT[STOMP_FILL] %0d, %0d packets cut", what, got, cut ? 1 : 0));
  frame_port = -1;
endtask

task automatic test_framing_stream();
  frame_stream("framing_stream", 0);
endtask

task automatic test_framing_cut();
  frame_stream("framing_cut", 1);
endtask

// The bound on an idle input: a stray flit alone, a stray flit right behind
// a burst of stomped one-flit packets on the same VC, and a stomped header
// that cuts a packet, each with nothing else on the input.
task automatic test_framing_idle();
  int src = term_ports[0];
  int dst = term_ports[term_ports.size()-1];
  int other = local_ports[0];
  longint unsigned fault_at;
  longint unsigned stream_end;
  longint unsigned irq_at;
  calm_links();
  for (int round = 0; round < 3; round++) begin
    string what = round == 0 ? "framing_idle: stray" : (round == 1 ? "framing_idle: burst" : "framing_idle: cut");
    wait_idle();
    frame_arm(src);
    case (round)
      0: port_ctl(src).send(frame_stray(src, FRAME_STRAY_VC));
      1: begin
        for (int i = 0; i < 20; i++) port_ctl(src).send(frame_stomped(src, dst, FRAME_STREAM_VC));
        port_ctl(src).send(frame_stray(src, FRAME_STREAM_VC));
      end
      default: frame_send_cut(src, dst, other, FRAME_OTHER_VC);
    endcase
    wait_idle();
    repeat (20) @(posedge clk);
    frame_judge(what, 0, fault_at, stream_end, irq_at);
    frame_capture_check(what, src);
  end
  frame_port = -1;
endtask

// ---------------------------------------------------------------- class 0 order across the banks

// Terminal entry 20 names port x in bank 0 and port y in bank 1, entries 21
// and 22 name x and y in both. A local input receives class 0 packet A for
// terminal 20 on VC 0, routed with one bank to a port whose next router keeps
// every credit, and then B for terminal 20 on VC 0, stamped with the other
// bank. B must leave after A, although its own port is free.
localparam integer EPOCH_GROUP = 5;
localparam integer EPOCH_ROUTER = 3;
localparam integer EPOCH_TERM_SPLIT = 20;
localparam integer EPOCH_TERM_X = 21;
localparam integer EPOCH_TERM_Y = 22;
// A is routed within the 12 cycles of zero load and its tail is in 8 cycles
// after its header, so B comes well after A waits at its output.
localparam integer EPOCH_GAP = 40;
localparam integer EPOCH_HOLD = 300;
localparam integer EPOCH_WAIT = 2000;

bit epoch_watch;
longint unsigned epoch_in_cycle[int unsigned];

always @(posedge clk) begin
  if (epoch_watch)
    for (int p = 0; p < RADIX; p++)
      if (in_flit_valid[p] && in_flit_head[p] && link_up[p])
        epoch_in_cycle[in_flit_data[p*FLIT_BITS+FLOW_ID_LSB+:32]] = cycle;
end

// At RADIX 4 ports 0 and 1 are terminal, 2 local and 3 global. Larger
// builds keep the usual layout.
function automatic void events_role_plan(string test);
  role_plan.delete();
  if (test == "bank_epoch_order" && RADIX == 4)
    role_plan = '{ROLE_TERMINAL, ROLE_TERMINAL, ROLE_LOCAL, ROLE_GLOBAL};
endfunction

task automatic epoch_write_bank(int b, int x, int y);
  int one[$];
  ut.bank_cmd(BANK_CMD_OPEN, b);
  one = '{b == 0 ? x : y};
  ut.tbl_write(TBL_TERMINAL, b, EPOCH_TERM_SPLIT, router_entry(one));
  one = '{x};
  ut.tbl_write(TBL_TERMINAL, b, EPOCH_TERM_X, router_entry(one));
  one = '{y};
  ut.tbl_write(TBL_TERMINAL, b, EPOCH_TERM_Y, router_entry(one));
  ut.bank_cmd(BANK_CMD_CLOSE, b);
endtask

function automatic rvr_packet epoch_packet(int src, int term, int len, bit [31:0] rw);
  return sb.make(src, 0, 0, len, make_dest(EPOCH_GROUP, EPOCH_ROUTER, term), rw);
endfunction

// One case. Class 0 packets from terminal input fill_src to fill_term use up
// the reserved credits of VC 0 at port x and enough shared ones that a
// 9-flit packet fits in neither pool. A (epoch_a) then waits at x, and B
// (the other epoch) follows it EPOCH_GAP cycles later. The next router behind
// x returns its credits EPOCH_HOLD cycles after B's header.
task automatic epoch_case(string what, int x, int y, int epoch_a, int fill_src, int fill_term,
                          int src);
  rvr_link_ctl held = port_ctl(x);
  int shared = BUF_FLITS - VCS * MAX_PKT;
  int fills = 1 + shared / MAX_PKT;
  bit [31:0] rw_a = make_rw(PHASE_SOURCE, 1, 0, 0, epoch_a, 1);
  bit [31:0] rw_b = make_rw(PHASE_SOURCE, 1, 0, 0, 1 - epoch_a, 1);
  rvr_packet fill[$];
  rvr_packet a;
  rvr_packet b;
  longint unsigned released;
  bit b_left_held;
  int b_port;

  if (held.out_crd_rsv[0] != MAX_PKT || held.out_crd_shr != shared)
    tb_error($sformatf("%s: port %0d holds %0d reserved credits of VC 0 and %0d shared before the case, %0d and %0d advertised",
                       what, x, held.out_crd_rsv[0], held.out_crd_shr, MAX_PKT, shared));
  hold_credits(x, 1);
  for (int i = 0; i < fills; i++) begin
    fill.push_back(epoch_packet(fill_src, fill_term, MAX_PKT, 32'h0));
    port_ctl(fill_src).send(fill[$]);
  end
  for (int i = 0; i < EPOCH_WAIT && !fill[$].delivered; i++) @(posedge clk);
  foreach (fill[i])
    if (!fill[i].delivered || exit_port[fill[i].id] != x)
      tb_error($sformatf("%s: filler %0d of %0d did not leave port %0d", what, i + 1, fills, x));
  if (held.out_crd_rsv[0] >= MAX_PKT || held.out_crd_shr >= MAX_PKT)
    tb_error($sformatf("%s: after %0d fillers port %0d still holds %0d reserved credits of VC 0 and %0d shared, A would fit",
                       what, fills, x, held.out_crd_rsv[0], held.out_crd_shr));

  a = epoch_packet(src, EPOCH_TERM_SPLIT, MAX_PKT, rw_a);
  port_ctl(src).send(a);
  for (int i = 0; i < EPOCH_WAIT && !a.injected; i++) @(posedge clk);
  repeat (EPOCH_GAP) @(posedge clk);
  b = epoch_packet(src, EPOCH_TERM_SPLIT, 1, rw_b);
  port_ctl(src).send(b);
  for (int i = 0; i < EPOCH_WAIT && !b.injected; i++) @(posedge clk);
  repeat (EPOCH_HOLD) @(posedge clk);
  if (a.head_seen)
    tb_error($sformatf("%s: A (packet %0d) left port %0d while its next router kept every credit",
                       what, a.id, exit_port[a.id]));
  b_left_held = b.head_seen;
  released = cycle;
  hold_credits(x, 0);

  for (int i = 0; i < EPOCH_WAIT && !(a.delivered && b.delivered); i++) @(posedge clk);
  if (!a.delivered || !b.delivered) begin
    tb_error($sformatf("%s: A (packet %0d) %s and B (packet %0d) %s %0d cycles after the credits of port %0d came back",
                       what, a.id, a.delivered ? "left" : "did not leave", b.id,
                       b.delivered ? "left" : "did not leave", EPOCH_WAIT, x));
    return;
  end
  b_port = exit_port[b.id];
  if (exit_port[a.id] != x)
    tb_error($sformatf("%s: A (epoch %0d) left port %0d, its bank names port %0d", what, epoch_a,
                       exit_port[a.id], x));
  if (b_port != y)
    tb_error($sformatf("%s: B (epoch %0d) left port %0d, its bank names port %0d", what,
                       1 - epoch_a, b_port, y));
  if (exit_cycle[b.id] <= exit_cycle[a.id])
    tb_error($sformatf("%s: class 0 order, B (packet %0d, epoch %0d, header in %0d) left port %0d in %0d, %0d cycles after its header and %0s, before A (packet %0d, epoch %0d, header in %0d), which left port %0d in %0d after its credits came back in %0d",
                       what, b.id, 1 - epoch_a, epoch_in_cycle[b.id], b_port, exit_cycle[b.id],
                       exit_cycle[b.id] - epoch_in_cycle[b.id],
                       b_left_held ? "while A waited" : "after the credits came back", a.id,
                       epoch_a, epoch_in_cycle[a.id], exit_port[a.id], exit_cycle[a.id], released));
  $display("bank_epoch_order: %s: A rw %h in %0d, out on port %0d in %0d; B rw %h in %0d, out on port %0d in %0d; credits of port %0d back from %0d",
           what, rw_a, epoch_in_cycle[a.id], exit_port[a.id], exit_cycle[a.id], rw_b,
           epoch_in_cycle[b.id], b_port, exit_cycle[b.id], x, released);
  wait_idle();
endtask

// Both cases on one set of entries: bank 0 active and bank 1 standby, both
// closed, and no register written once the first case starts.
task automatic test_bank_epoch_order();
  int x = term_ports[0];
  int y = term_ports[1];
  int fill_src = term_ports[1];
  int src = local_ports[0];
  calm_links();
  ut.set_own(EPOCH_GROUP, EPOCH_ROUTER);
  epoch_write_bank(1 - model.active_bank, x, y);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  epoch_write_bank(1 - model.active_bank, x, y);
  if (model.active_bank != 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.check_bank_status();
  wait_idle();
  epoch_watch = 1;
  epoch_case("A bank 0, B bank 1", x, y, 0, fill_src, EPOCH_TERM_X, src);
  epoch_case("A bank 1, B bank 0", y, x, 1, fill_src, EPOCH_TERM_Y, src);
  epoch_watch = 0;
endtask

// ---------------------------------------------------------------- class 0 rate across epochs

// One class 0 stream on VC 0 of a local input, as a neighbour sends it while
// the fabric commits: its headers carry epochs in a set pattern, both banks
// are closed and hold the same entries for the destinations, and every next
// router returns credits at once. Pattern 0 keeps epoch 0, pattern 1
// alternates 0 and 1, pattern 2 changes every EPOCH_RUN headers.
localparam integer EPOCH_PACKETS = 192;
localparam integer EPOCH_RUN = 8;
// Both destinations are bank-free in every pattern, so patterns b and c must
// take pattern a's time. The window ends on headers of two outputs, and we
// allow a cycle at each end for where the output arbiters put them.
localparam integer EPOCH_EDGE = 2;

function automatic int epoch_of(int pattern, int i);
  case (pattern)
    0: return 0;
    1: return i % 2;
    default: return (i / EPOCH_RUN) % 2;
  endcase
endfunction

// Sends one stream, packet i to dests[i % size] with rw_base and the epoch of
// the pattern, and measures it at the output pins from the header of packet
// EPOCH_PACKETS / 4 to the last header out. Returns the flits whose headers
// left in that window, its length in cycles and the epoch changes between
// consecutive headers of the measured packets.
task automatic epoch_stream(string what, int src, bit [19:0] dests[$], bit [31:0] rw_base,
                            int pattern, int len, ref rvr_packet stream[$], output int flits,
                            output longint unsigned cycles, output int changes);
  int first = EPOCH_PACKETS / 4;
  longint unsigned t0;
  longint unsigned t1 = 0;
  stream.delete();
  for (int i = 0; i < EPOCH_PACKETS; i++) begin
    bit [31:0] rw = rw_base;
    rw[RW_EPOCH_BIT] = epoch_of(pattern, i);
    stream.push_back(sb.make(src, 0, 0, len, dests[i%dests.size()], rw));
    port_ctl(src).send(stream[i]);
  end
  foreach (stream[i]) wait_delivered(stream[i], 40 * EPOCH_PACKETS * MAX_PKT);
  wait_idle();

  flits = 0;
  cycles = 0;
  changes = 0;
  foreach (stream[i])
    if (!stream[i].delivered || !exit_cycle.exists(stream[i].id)) begin
      tb_error($sformatf("%s: packet %0d (pattern %0d, length %0d) not delivered", what,
                         stream[i].id, pattern, len));
      return;
    end
  t0 = exit_cycle[stream[first].id];
  foreach (stream[i]) if (exit_cycle[stream[i].id] > t1) t1 = exit_cycle[stream[i].id];
  foreach (stream[i]) begin
    longint unsigned t = exit_cycle[stream[i].id];
    if (t >= t0 && t < t1) flits += len;
    if (i > first && epoch_of(pattern, i) != epoch_of(pattern, i - 1)) changes++;
  end
  cycles = t1 - t0;

  // per destination in order at the pins
  begin
    longint unsigned last[bit [19:0]];
    foreach (stream[i]) begin
      bit [19:0] d = stream[i].dest();
      if (last.exists(d) && exit_cycle[stream[i].id] <= last[d])
        tb_error($sformatf("%s: packet %0d for %h left in %0d, not after the one before it (%0d)",
                           what, stream[i].id, d, exit_cycle[stream[i].id], last[d]));
      last[d] = exit_cycle[stream[i].id];
    end
  end
endtask

function automatic real epoch_rate_of(int flits, longint unsigned cycles);
  return cycles == 0 ? 0.0 : real'(flits) / real'(cycles);
endfunction

task automatic test_epoch_rate();
  string names[3] = '{"a (epoch 0)", "b (0,1,0,1)", "c (every 8)"};
  int lengths[2] = '{1, MAX_PKT};
  int src = local_ports[0];
  int far_term = term_ports[term_ports.size()-1];
  bit [31:0] rw_base = make_rw(0, 1, 0, 0, 0, 1);
  bit [19:0] dests[$];
  rvr_packet stream[$];
  int flits;
  longint unsigned cycles;
  longint unsigned base_cycles;
  int changes;
  real rate;
  real base_per_flit;
  real per_change;
  string noun;
  calm_links();

  // both banks closed, with the same terminal entries
  ut.check_bank_status();
  for (int b = 0; b < BANKS; b++)
    if (model.bank_state[b] == BANK_OPEN) tb_error($sformatf("epoch_rate: bank %0d is open", b));
  foreach (term_ports[t])
    if (model.term_tbl[0][t] != model.term_tbl[1][t])
      tb_error($sformatf("epoch_rate: the banks differ in terminal entry %0d", t));

  foreach (lengths[l])
    for (int ndest = 1; ndest <= 2; ndest++) begin
      dests.delete();
      dests.push_back(direct_dest[far_term]);
      if (ndest == 2) dests.push_back(direct_dest[term_ports[0]]);
      noun = ndest == 2 ? "destinations" : "destination";
      base_per_flit = 0.0;
      base_cycles = 0;
      for (int pattern = 0; pattern < 3; pattern++) begin
        epoch_stream("epoch_rate", src, dests, rw_base, pattern, lengths[l], stream, flits, cycles,
                     changes);
        if (cycles == 0 || flits == 0) begin
          tb_error($sformatf("epoch_rate: pattern %s, %0d-flit, %0d %s: no window measured",
                             names[pattern], lengths[l], ndest, noun));
          continue;
        end
        rate = epoch_rate_of(flits, cycles);
        if (pattern == 0) begin
          base_per_flit = real'(cycles) / real'(flits);
          base_cycles = cycles;
        end
        per_change = changes == 0 ? 0.0 :
            (real'(cycles) - base_per_flit * real'(flits)) / real'(changes);
        $display("epoch_rate: pattern %s, %0d-flit, %0d %s: %0d flits in %0d cycles, %0.3f flits per cycle, %0d epoch changes, %0.1f cycles per change",
                 names[pattern], lengths[l], ndest, noun, flits, cycles, rate, changes,
                 per_change);

        // One destination is the single-flow case, one flit per cycle at
        // every length. Two destinations on two outputs must take pattern a's time.
        if (ndest == 1 && rate < 1.0)
          tb_error($sformatf("epoch_rate: pattern %s, %0d-flit, 1 destination at %0.3f flits per cycle, one expected",
                             names[pattern], lengths[l], rate));
        if (ndest == 2 && pattern != 0 && base_cycles != 0 && cycles > base_cycles + EPOCH_EDGE)
          tb_error($sformatf("epoch_rate: pattern %s, %0d-flit, 2 destinations in %0d cycles, pattern a took %0d and at most %0d more are allowed",
                             names[pattern], lengths[l], cycles, base_cycles, EPOCH_EDGE));
      end
    end
  $display("epoch_rate: input %0d VC 0 to port %0d and to ports %0d and %0d, %0d packets a run, measured from packet %0d",
           src, far_term, far_term, term_ports[0], EPOCH_PACKETS, EPOCH_PACKETS / 4);
endtask

// ---------------------------------------------------------------- epoch mix

// Both banks are closed and give other exits for a few destinations, and every
// neighbour header names either bank at random. Consecutive class 0 headers of
// one input VC and destination are then often routed with different banks
// while the older one still waits for its output. Software also opens,
// rewrites, closes and commits the standby bank under traffic.
localparam integer MIX_TERMS_MAX = 3;
localparam integer MIX_ROUTERS = 3;
localparam integer MIX_GROUPS = 3;
localparam integer MIX_KINDS = 3;
localparam integer MIX_C0_VCS = 2;
localparam integer MIX_C0_PCT = 70;
localparam integer MIX_LOAD = 60;
localparam integer MIX_QUEUE = 3;
localparam integer MIX_ROUNDS = 8;

int mix_terms;
int mix_port[BANKS][MIX_KINDS][MIX_TERMS_MAX];
bit mix_stalls_on;
bit mix_stalls_done;
bit mix_watch;

// consecutive class 0 headers of one neighbour input, VC and destination
int unsigned mix_last[bit [39:0]];
longint unsigned mix_c0_heads;
longint unsigned mix_pairs_apart;
longint unsigned mix_pairs_inside;
longint unsigned mix_pairs_split;
longint unsigned mix_held;
longint unsigned mix_rewrites;

function automatic int mix_count(int kind);
  return kind == 0 ? mix_terms : (kind == 1 ? MIX_ROUTERS : MIX_GROUPS);
endfunction

// outputs an entry of the kind can name: terminal ports, or ports to other routers
function automatic void mix_ports_of(int kind, ref int ports[$]);
  ports.delete();
  if (kind == 0) foreach (term_ports[k]) ports.push_back(term_ports[k]);
  else begin
    foreach (local_ports[k]) ports.push_back(local_ports[k]);
    foreach (global_ports[k]) ports.push_back(global_ports[k]);
  end
endfunction

function automatic bit [19:0] mix_dest_of(int kind, int i);
  case (kind)
    0: return make_dest(OWN_GROUP, OWN_ROUTER, i);
    1: return make_dest(OWN_GROUP, router_of_local(i), i);
    default: return make_dest(group_of_global(i), i, 0);
  endcase
endfunction

task automatic mix_write(int b, int kind, int i);
  int one[$] = '{mix_port[b][kind][i]};
  case (kind)
    0: ut.tbl_write(TBL_TERMINAL, b, i, router_entry(one));
    1: ut.tbl_write(TBL_ROUTER, b, router_of_local(i), router_entry(one));
    default: ut.tbl_write(TBL_GROUP, b, group_of_global(i), group_entry(one));
  endcase
endtask

// Bank b takes port (i + b + kind) of the entry's list, so every entry
// differs between the banks.
task automatic mix_fill(int b);
  int ports[$];
  bank_step(BANK_CMD_OPEN, b);
  for (int kind = 0; kind < MIX_KINDS; kind++) begin
    mix_ports_of(kind, ports);
    for (int i = 0; i < mix_count(kind); i++) begin
      mix_port[b][kind][i] = ports[(i+b+kind)%ports.size()];
      mix_write(b, kind, i);
    end
  end
  bank_step(BANK_CMD_CLOSE, b);
endtask

// some entries of open bank b move to a port that the other bank does not give them
task automatic mix_rewrite(int b, int entries, int gap_lo, int gap_hi);
  int ports[$];
  for (int n = 0; n < entries; n++) begin
    int kind = $urandom_range(MIX_KINDS - 1);
    int i = $urandom_range(mix_count(kind) - 1);
    int choice[$];
    mix_ports_of(kind, ports);
    foreach (ports[k]) if (ports[k] != mix_port[1-b][kind][i]) choice.push_back(ports[k]);
    mix_port[b][kind][i] = pick(choice);
    mix_write(b, kind, i);
    mix_rewrites++;
    repeat ($urandom_range(gap_lo, gap_hi)) @(posedge clk);
  end
endtask

function automatic rvr_packet mix_packet(int src);
  int cls = $urandom_range(99) < MIX_C0_PCT ? 0 : $urandom_range(1, CLASSES - 1);
  int vc = cls == 0 ? $urandom_range(MIX_C0_VCS - 1) : cls * LEVELS + $urandom_range(LEVELS - 1);
  int kind = $urandom_range(MIX_KINDS - 1);
  bit [31:0] rw = '0;
  if (role_of[src] != ROLE_TERMINAL)
    rw = make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, $urandom_range(1), $urandom_range(1, 3));
  return sb.make(src, vc, cls, $urandom_range(1, MAX_PKT),
                 mix_dest_of(kind, $urandom_range(mix_count(kind) - 1)), rw);
endfunction

task automatic mix_traffic();
  while (bank_traffic_on) begin
    foreach (active_ports[k]) begin
      rvr_link_ctl c = port_ctl(active_ports[k]);
      if (c.up && c.queued() < MIX_QUEUE && $urandom_range(99) < MIX_LOAD)
        c.send(mix_packet(active_ports[k]));
    end
    @(posedge clk);
  end
endtask

// one output at a time returns no credits for a while, so its packets wait
task automatic mix_stalls();
  while (mix_stalls_on) begin
    int p = pick(active_ports);
    repeat ($urandom_range(50, 400)) @(posedge clk);
    if (!mix_stalls_on) break;
    hold_credits(p, 1, 1);
    mix_held++;
    repeat ($urandom_range(100, 600)) @(posedge clk);
    hold_credits(p, 0);
  end
  mix_stalls_done = 1;
endtask

// The pair counts read the routes that bank_note_in keeps. The younger
// header's own route is worked out here, because that monitor may take the
// same edge after this one.
function automatic void mix_note_in(int p, int vc, flit_t h);
  bit [31:0] rw = hdr_rw(h);
  int unsigned id = h[95:64];
  bit [39:0] key = {p[7:0], vc[7:0], 4'h0, hdr_dest(h)};
  if (hdr_class(h) != 0 || h[127:96] != ~h[95:64]) return;
  mix_c0_heads++;
  if (mix_last.exists(key) && bank_routes.exists(mix_last[key])) begin
    bank_route_t older = bank_routes[mix_last[key]];
    if (older.in_epoch != rw[RW_EPOCH_BIT]) begin
      mix_pairs_apart++;
      if (!older.exited) begin
        rvr_route_pred pr = model.predict(h, p, 0, bank_use(p, rw, model.bank_state, model.active_bank));
        mix_pairs_inside++;
        for (int k = 0; k < pr.n; k++)
          if (pr.win[pr.port[k]] && older.n == 1 && older.port0 != pr.port[k]) mix_pairs_split++;
      end
    end
  end
  mix_last[key] = id;
endfunction

always @(posedge clk) begin
  if (mix_watch && rst_n)
    for (int p = 0; p < RADIX; p++)
      if (in_flit_valid[p] && in_flit_head[p] && link_up[p] && role_of[p] != ROLE_TERMINAL)
        mix_note_in(p, int'(in_flit_vc[p*VC_BITS+:VC_BITS]), in_flit_data[p*FLIT_BITS+:FLIT_BITS]);
end

task automatic test_epoch_mix();
  longint unsigned delta[EVT_CODES];
  longint unsigned got;
  int standby;
  randomize_links(1);
  mix_terms = term_ports.size() < MIX_TERMS_MAX ? term_ports.size() : MIX_TERMS_MAX;
  nb_ports.delete();
  foreach (active_ports[k]) if (role_of[active_ports[k]] != ROLE_TERMINAL) nb_ports.push_back(active_ports[k]);

  // both banks before traffic, the second one left standby
  mix_fill(1 - model.active_bank);
  bank_step(BANK_CMD_COMMIT, 0);
  mix_fill(1 - model.active_bank);

  bank_routes.delete();
  bank_c0_last.delete();
  bank_stamp_gen.delete();
  mix_last.delete();
  for (int b = 0; b < BANKS; b++) bank_exits[b] = 0;
  for (int p = 0; p < RADIX; p++) bank_restamped_port[p] = 0;
  bank_restamped = 0;
  bank_window_heads = 0;
  ut.read_all_evt(bank_evt_start);
  bank_watch = 1;
  mix_watch = 1;
  bank_traffic_on = 1;
  mix_stalls_on = 1;
  mix_stalls_done = 0;
  fork
    mix_traffic();
    mix_stalls();
  join_none

  // standby bank opened, partly rewritten, closed and committed under traffic
  for (int round = 0; round < MIX_ROUNDS; round++) begin
    repeat ($urandom_range(1500, 2500)) @(posedge clk);
    standby = 1 - model.active_bank;
    bank_step(BANK_CMD_OPEN, standby);
    mix_rewrite(standby, $urandom_range(2, 6), 20, 120);
    repeat ($urandom_range(200, 600)) @(posedge clk);
    bank_step(BANK_CMD_CLOSE, standby);
    repeat ($urandom_range(100, 800)) @(posedge clk);
    bank_step(BANK_CMD_COMMIT, 0);
  end
  repeat (2000) @(posedge clk);

  mix_stalls_on = 0;
  wait (mix_stalls_done);
  bank_finish("epoch_mix", delta);
  mix_watch = 0;

  // a re-stamp shows as a neighbour header leaving with the other epoch
  if (delta[EVT_RESTAMP] != bank_restamped)
    tb_error($sformatf("epoch_mix: RESTAMP grew by %0d, %0d headers left re-stamped",
                       delta[EVT_RESTAMP], bank_restamped));
  foreach (nb_ports[i]) begin
    ut.read_cnt(nb_ports[i], 8 * EVT_RESTAMP, got);
    if (got != bank_restamped_port[nb_ports[i]])
      tb_error($sformatf("epoch_mix: port %0d CNT_EVT[RESTAMP] %0d, %0d of its headers left re-stamped",
                         nb_ports[i], got, bank_restamped_port[nb_ports[i]]));
  end
  restamp_exact = 0;

  $display("epoch_mix: %0d headers (%0d in a command window), %0d routed with bank 0 and %0d with bank 1, %0d re-stamped, %0d commits, %0d entries rewritten under traffic, %0d output stalls",
           bank_routes.size(), bank_window_heads, bank_exits[0], bank_exits[1], bank_restamped,
           MIX_ROUNDS, mix_rewrites, mix_held);
  $display("epoch_mix: %0d class 0 neighbour headers; pairs of one input, VC and destination that named different banks: %0d, with the older still inside: %0d, and of those routed to different ports: %0d",
           mix_c0_heads, mix_pairs_apart, mix_pairs_inside, mix_pairs_split);
  if (mix_pairs_inside == 0)
    tb_error("epoch_mix: no class 0 pair of different banks was in the router together, the case was not made");
  if (bank_restamped == 0) tb_error("epoch_mix: no header of an open bank arrived");
  if (bank_exits[0] == 0 || bank_exits[1] == 0) tb_error("epoch_mix: a bank routed no packet");
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit events_test_known(string test);
  return test inside {"bank_reuse", "bank_reuse_early", "framing_stream", "framing_cut",
                      "framing_idle", "bank_epoch_order", "epoch_rate", "epoch_mix"};
endfunction

function automatic int events_test_id(string test);
  case (test)
    "bank_reuse": return 53;
    "bank_reuse_early": return 54;
    "framing_stream": return 55;
    "framing_cut": return 56;
    "framing_idle": return 57;
    "bank_epoch_order": return 58;
    "epoch_rate": return 62;
    "epoch_mix": return 63;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 53);
  test_bank_reuse();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 54);
  test_bank_reuse_early();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 55);
  test_framing_stream();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 56);
  test_framing_cut();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 57);
  test_framing_idle();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 58);
  test_bank_epoch_order();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 62);
  test_epoch_rate();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 63);
  test_epoch_mix();
  ctrl_finished++;
end
