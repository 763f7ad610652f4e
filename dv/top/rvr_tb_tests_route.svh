// Routing, adaptive selection and rate tests, included in rvr_tb_top

localparam integer ROUND_TRIP_100M = 513;
localparam integer FLOW_MIN_PACKETS = 40;
localparam integer FLOW_MIN_FLITS = 400;

// ---------------------------------------------------------------- model feed

// credits each output holds at the pins, and adaptive decisions ready to cost
always @(posedge clk) begin
  if (model != null && sb != null) begin
    for (int p = 0; p < RADIX; p++)
    model.sample_held(p, port_ctl(p).out_crd_shr, port_ctl(p).out_crd_rsv,
                      port_ctl(p).out_crd_sum_shr, port_ctl(p).out_crd_sum_rsv);
    sb.cost_pending();
  end
end

// ---------------------------------------------------------------- hooks

// Every exit that set the nonmin flag had a source decision that reported
// NONMIN, unless a re-route made it. A re-route can also send minimal a
// packet whose first decision reported NONMIN, and a packet that never left
// may have reported one too.
function automatic void check_nonmin_total(longint unsigned got, longint unsigned reroutes,
                                           int flexible);
  longint unsigned least = sb.nonmin_exits > reroutes ? sb.nonmin_exits - reroutes : 0;
  longint unsigned most = sb.nonmin_exits + reroutes + longint'(flexible);
  if (got < least || got > most)
    tb_error($sformatf("EVT_TOTAL[NONMIN] = %0d, model expects %0d to %0d", got, least, most));
endfunction

// tests that want one candidate per table entry
function automatic bit route_test_single_tables(string test);
  return test inside {"single_flow", "single_vc", "single_vc_rsv1", "row_shared_held", "adaptive",
                      "valiant_off", "hint_values"};
endfunction

task automatic route_test_run(string test, output bit known);
  known = 1;
  case (test)
    "single_flow": test_single_flow();
    "single_vc": test_single_vc(0);
    "single_vc_rsv1": test_single_vc(1);
    "row_shared_held": test_row_shared_held();
    "adaptive": test_adaptive();
    "valiant_off": test_valiant_off();
    "hint_values": test_hint_values();
    "misroute_dest": test_misroute_dest();
    default: known = 0;
  endcase
endtask

// tests that bring the router up themselves
function automatic bit route_test_own_setup(string test);
  return test == "misroute_dest";
endfunction

// ---------------------------------------------------------------- single flow

// Back-to-back packets of one length on one input VC, all to one output.
// Returns the output and input rates between packet `first` and the last one.
task automatic flow_rate(int src, int vc, int cls, bit [19:0] dest, int len, output real out_rate,
                         output real in_rate);
  rvr_packet flow[$];
  int n = FLOW_MIN_FLITS / len;
  int first;
  int last;
  if (n < FLOW_MIN_PACKETS) n = FLOW_MIN_PACKETS;
  for (int i = 0; i < n; i++) begin
    flow.push_back(sb.make(src, vc, cls, len, dest, 32'h0));
    port_ctl(src).send(flow[i]);
  end
  wait_delivered(flow[n-1], 20 * n * MAX_PKT + 2000);

  // the first quarter fills the pipeline and is left out
  first = n / 4;
  last  = n - 1;
  out_rate = 0.0;
  in_rate = 0.0;
  foreach (flow[i])
    if (!flow[i].delivered || !exit_cycle.exists(flow[i].id)) begin
      tb_error($sformatf("single flow: packet %0d of length %0d not delivered", flow[i].id, len));
      return;
    end
  out_rate = real'((last - first) * len) / real'(exit_cycle[flow[last].id] - exit_cycle[flow[first].id]);
  in_rate = real'((last - first) * len) / real'(flow[last].inject_cycle - flow[first].inject_cycle);
endtask

// One flow per class and length, from a terminal input to a terminal output
// in another tile row and column.
task automatic test_single_flow();
  int src;
  int dst;
  int classes[2] = '{1, 0};
  int met = 0;
  int runs = 0;
  real out_rate;
  real in_rate;
  src = term_ports[0];
  dst = term_ports[term_ports.size() > 2 ? 2 : 1];
  calm_links();
  foreach (classes[c]) begin
    int cls = classes[c];
    for (int len = 1; len <= MAX_PKT; len++) begin
      flow_rate(src, cls * LEVELS, cls, direct_dest[dst], len, out_rate, in_rate);
      runs++;
      $display("single_flow: class %0d length %0d, port %0d VC %0d to port %0d, out %0.3f in %0.3f flits per cycle",
               cls, len, src, cls * LEVELS, dst, out_rate, in_rate);
      if (out_rate >= 1.0) met++;
      else
        tb_error($sformatf(
                 "single flow of class %0d length %0d: %0.3f flits per cycle, one expected",
                 cls,
                 len,
                 out_rate
                 ));
      repeat (50) @(posedge clk);
    end
  end
  $display("single_flow: %0d of %0d flows at one flit per cycle", met, runs);
endtask

// ---------------------------------------------------------------- single VC, 100 m

// One VC streams full-length packets through an output whose link model
// returns every credit ROUND_TRIP_100M cycles after the flit arrived. With
// lone_rsv set, the next router reserves only the VC that the stream takes
// there and the rest of its buffer is shared.
task automatic test_single_vc(bit lone_rsv);
  int src;
  int dst;
  int vc = LEVELS;
  int out_vc;
  int reserved_vcs = VCS;
  int shared;
  int packets;
  real reach;
  real expect_rate;
  real rate;
  longint unsigned start_flits;
  longint unsigned start_cycle;
  longint unsigned output_credits = 0;
  longint unsigned input_flits = 0;
  int output_ready = 0;
  rvr_link_ctl out;

  src = term_ports[0];
  dst = term_ports[term_ports.size() > 2 ? 2 : 1];
  out = port_ctl(dst);
  out_vc = model.vc_map[dst][vc];
  calm_links();

  // The map still gives the other levels VCs that the next router does not
  // reserve, which PORT_RCF bit 28 reports. No packet takes them here.
  if (lone_rsv) begin
    reserved_vcs = 1;
    out.ds_rsv_set = 12'h1 << out_vc;
    relink(dst, ut.port_reg(dst, PREG_DS_POOL),
           {4'h0, out.ds_rsv_set, 16'h0} | 32'(out.ds_buf_flits - MAX_PKT));
  end
  shared = out.ds_buf_flits - MAX_PKT * reserved_vcs;

  // one packet in the reserved pool, the rest in the shared pool
  packets = 1 + shared / MAX_PKT;
  reach = real'(MAX_PKT + shared) / real'(ROUND_TRIP_100M);
  expect_rate = real'(packets * MAX_PKT) / real'(ROUND_TRIP_100M);
  out.crd_delay = ROUND_TRIP_100M;
  if (reach > 1.0) reach = 1.0;
  if (expect_rate > 1.0) expect_rate = 1.0;

  traffic_on = 1;
  fork
    while (traffic_on) begin
      if (port_ctl(src).queued() < 4)
        port_ctl(src).send(sb.make(src, vc, 1, MAX_PKT, direct_dest[dst], 32'h0));
      @(posedge clk);
    end
  join_none

  // two round trips to settle, then four to measure
  while (out.rx_flits == 0) @(posedge clk);
  repeat (2 * ROUND_TRIP_100M) @(posedge clk);
  start_flits = out.rx_flits;
  start_cycle = cycle;

  // The credits that the output holds and the flits that the input holds
  // tell whether the credit loop or the router limits the rate.
  for (int i = 0; i < 4 * ROUND_TRIP_100M; i++) begin
    rvr_link_ctl feed = port_ctl(src);
    int held = feed.tx_shr;
    for (int v = 0; v < VCS; v++) held += feed.tx_rsv[v];
    output_credits += out.out_crd_shr + out.out_crd_rsv[out_vc];
    input_flits += BUF_FLITS - held;
    if (out.out_crd_shr + out.out_crd_rsv[out_vc] >= MAX_PKT) output_ready++;
    @(posedge clk);
  end
  rate = real'(out.rx_flits - start_flits) / real'(cycle - start_cycle);
  traffic_on = 0;

  $display("single_vc: BUF_FLITS %0d, credit delay %0d cycles, %0d of %0d VCs reserved at the next router, one VC with %0d reserved and %0d shared flits",
           out.ds_buf_flits, ROUND_TRIP_100M, reserved_vcs, VCS, MAX_PKT, shared);
  $display("single_vc: in the window the output held %0.1f credits and the input %0.1f flits on average, and the output held a whole packet's credits in %0d of %0d cycles",
           real'(output_credits) / real'(4 * ROUND_TRIP_100M), real'(input_flits) / real'(4 * ROUND_TRIP_100M),
           output_ready, 4 * ROUND_TRIP_100M);
  $display("single_vc: measured %0.3f of line rate, %0.3f expected for %0d whole 9-flit packets in flight, reach stated as %0.3f",
           rate, expect_rate, packets, reach);

  // the loop is a few cycles longer than the cable delay alone
  if (rate < 0.97 * expect_rate)
    tb_error($sformatf("single VC at the 100 m round trip: %0.3f of line rate, at least %0.3f expected",
                       rate, 0.97 * expect_rate));
  out.crd_delay = 0;
endtask

// ---------------------------------------------------------------- row pool held by stalled VCs

localparam integer ROW_HELD_FILL_LIMIT = 4000;
localparam integer ROW_HELD_SETTLE = 200;
localparam integer ROW_HELD_WARMUP = 300;
localparam integer ROW_HELD_WINDOW = 3000;

// Two VCs of one input send one-flit packets toward output x, whose next
// router holds its credits, until each keeps two packets in the input buffer.
// Their flits then fill their reserved row space and the whole shared row
// space of the input's row pool in the tile of x's column. A third VC of the
// input streams 9-flit packets to output y in the same tile column, whose
// credits come back at once, and its rate at y's pins is measured.
task automatic test_row_shared_held();
  int src;
  int x = -1;
  int y;
  int tile_dim = 1;
  int vc = LEVELS;
  int stalled_vc[2] = '{2 * LEVELS, 2 * LEVELS + 1};
  int quiet_for = 0;
  int stalled_out;
  int stated_flits = ROW_POOL_RSV;
  int stated_cycles = ROW_POOL_RSV + 1;
  real stated;
  real tolerance;
  real rate;
  longint unsigned start_flits;
  longint unsigned start_cycle;
  rvr_packet stalled[$];
  rvr_link_ctl feed;
  rvr_link_ctl out;

  // x shares y's tile column, so both use one row pool of the input
  while (tile_dim * tile_dim < RADIX) tile_dim *= 2;
  src = term_ports[0];
  y = term_ports[1];
  foreach (active_ports[k]) begin
    int p = active_ports[k];
    if (x < 0 && p != src && p != y && p % tile_dim == y % tile_dim) x = p;
  end
  if (x < 0) begin
    tb_error($sformatf("row_shared_held: no output beside port %0d in its tile column", y));
    return;
  end
  feed = port_ctl(src);
  out = port_ctl(y);
  calm_links();

  // stall two VCs toward x until each keeps two packets at the input
  hold_credits(x, 1, 1);
  for (int i = 0; i < ROW_HELD_FILL_LIMIT && quiet_for < ROW_HELD_SETTLE; i++) begin
    bit backed_up = 1;
    foreach (stalled_vc[k]) begin
      int v = stalled_vc[k];
      if (feed.txq[v].size() == 0 && feed.tx_rsv[v] >= MAX_PKT - 1) begin
        stalled.push_back(sb.make(src, v, 2, 1, direct_dest[x], 32'h0));
        feed.send(stalled[$]);
      end
      if (feed.tx_rsv[v] > MAX_PKT - 2 || feed.txq[v].size() != 0) backed_up = 0;
    end
    quiet_for = backed_up ? quiet_for + 1 : 0;
    @(posedge clk);
  end
  if (quiet_for < ROW_HELD_SETTLE) begin
    tb_error($sformatf("row_shared_held: VCs %0d and %0d toward port %0d did not back up into input %0d",
                       stalled_vc[0], stalled_vc[1], x, src));
    hold_credits(x, 0);
    return;
  end
  stalled_out = 0;
  foreach (stalled[k]) stalled_out += stalled[k].delivered;
  tb_note($sformatf("row_shared_held: %0d packets sent toward port %0d, %0d left before its credits ran out",
                    stalled.size(), x, stalled_out));

  // stream one VC to y
  traffic_on = 1;
  fork
    while (traffic_on) begin
      if (feed.txq[vc].size() < 4) feed.send(sb.make(src, vc, 1, MAX_PKT, direct_dest[y], 32'h0));
      @(posedge clk);
    end
  join_none
  while (out.rx_flits == 0) @(posedge clk);
  repeat (ROW_HELD_WARMUP) @(posedge clk);
  start_flits = out.rx_flits;
  start_cycle = cycle;
  repeat (ROW_HELD_WINDOW) @(posedge clk);
  rate = real'(out.rx_flits - start_flits) / real'(cycle - start_cycle);
  traffic_on = 0;

  // The window can cut the repeating pattern at both ends, which moves the
  // count by at most one flit at each.
  stated = real'(stated_flits) / real'(stated_cycles);
  tolerance = 2.0 / real'(ROW_HELD_WINDOW);
  $display("row_shared_held: port %0d VC %0d to port %0d, VCs %0d and %0d of the input held toward port %0d, %0d flits reserved per VC in a row pool",
           src, vc, y, stalled_vc[0], stalled_vc[1], x, ROW_POOL_RSV);
  $display("row_shared_held: measured %0.4f flits per cycle over %0d cycles, stated %0d in %0d (%0.4f), tolerance %0.4f",
           rate, ROW_HELD_WINDOW, stated_flits, stated_cycles, stated, tolerance);

  // the stalled VCs must still hold the row space at the end of the window
  foreach (stalled_vc[k])
    if (feed.tx_rsv[stalled_vc[k]] > MAX_PKT - 2)
      tb_error($sformatf("row_shared_held: VC %0d no longer backs up into input %0d", stalled_vc[k], src));
  foreach (stalled[k]) stalled_out -= stalled[k].delivered;
  if (stalled_out != 0)
    tb_error($sformatf("row_shared_held: %0d packets left port %0d while its credits were held", -stalled_out, x));
  if (rate < stated - tolerance || rate > stated + tolerance)
    tb_error($sformatf("row_shared_held: %0.4f flits per cycle, %0d in %0d stated", rate, stated_flits,
                       stated_cycles));
  hold_credits(x, 0);
endtask

// ---------------------------------------------------------------- adaptive selection

localparam integer VALIANT_GROUPS = 40;
localparam integer VALIANT_GROUP_BASE = 300;
localparam integer ADAPT_QUEUE = 4;
localparam integer HINT_INTERVAL = 150;

int adapt_group = -1;
bit adapt_counting;
longint unsigned adapt_flits;
longint unsigned adapt_nonmin_flits;

// flits of packets for adapt_group leaving any output
always @(posedge clk) begin
  for (int p = 0; p < RADIX; p++)
  if (adapt_counting && out_flit_valid[p] && out_flit_head[p] && link_up[p] &&
      out_flit_data[p*FLIT_BITS+HDR_GROUP_LSB+:HDR_GROUP_BITS] == adapt_group) begin
    automatic int len = out_flit_data[p*FLIT_BITS+HDR_LEN_LSB+:LEN_BITS];
    adapt_flits += len;
    if (out_flit_data[p*FLIT_BITS+HDR_RW_LSB+RW_NONMIN_BIT]) adapt_nonmin_flits += len;
  end
end

// Group entries written into both banks, the active one last so the
// prefetch sees them in whichever bank it reads.
task automatic write_groups(int groups[$], logic [TBL_DATA_BITS-1:0] entries[$]);
  for (int round = 0; round < 2; round++) begin
    int bank = 1 - model.active_bank;
    ut.bank_cmd(BANK_CMD_OPEN, bank);
    foreach (groups[i]) ut.tbl_write(TBL_GROUP, bank, groups[i], entries[i]);
    ut.bank_cmd(BANK_CMD_CLOSE, bank);
    if (round == 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  end
endtask

// Intermediate groups reached through every global port but the slow one and
// through the local ports, so a source decision always has a Valiant group.
function automatic void valiant_plan(int slow, output int groups[$],
                                     output logic [TBL_DATA_BITS-1:0] entries[$]);
  int others[$];
  foreach (global_ports[k]) if (global_ports[k] != slow) others.push_back(global_ports[k]);
  foreach (local_ports[k]) others.push_back(local_ports[k]);
  groups.delete();
  entries.delete();
  for (int i = 0; i < VALIANT_GROUPS; i++) begin
    int c[$];
    int first = i % others.size();
    for (int k = 0; k < CANDIDATES && k < others.size(); k++)
    c.push_back(others[(first+k)%others.size()]);
    groups.push_back((OWN_GROUP + VALIANT_GROUP_BASE + i) % GROUPS);
    entries.push_back(group_entry(c));
  end
endfunction

function automatic rvr_packet adapt_packet(int src, int group, int cls, int len = 0);
  bit [19:0] dest = make_dest(group, $urandom_range(ROUTERS - 1), $urandom_range(TERMINALS - 1));
  if (len == 0) len = $urandom_range(1, MAX_PKT);
  return sb.make(src, cls * LEVELS, cls, len, dest, 32'h0);
endfunction

// Offered load toward one group from every terminal input, as a Bernoulli
// process per input. A packet that finds its input queue full is offered and
// not sent, so a saturated phase cannot build an endless backlog. With hints
// set, every local input also receives a one-flit packet with a random hint
// now and then, which changes the cost of local Valiant candidates.
task automatic adapt_phase(int group, int cls, real load, int warmup, int window, bit hints,
                           output real delivered, output real nonmin_share,
                           output longint unsigned offered_flits);
  real pkt_rate = load / ((1.0 + MAX_PKT) / 2.0) / real'(term_ports.size());
  int threshold = int'(pkt_rate * 1_000_000.0);
  longint unsigned offered_in_window = 0;
  traffic_on = 1;
  adapt_group = group;
  fork
    begin
      int t = 0;
      while (traffic_on) begin
        foreach (term_ports[k]) begin
          if ($urandom_range(999_999) < threshold) begin
            rvr_packet p = adapt_packet(term_ports[k], group, cls);
            if (adapt_counting) offered_in_window += p.len;
            if (port_ctl(term_ports[k]).queued() < ADAPT_QUEUE) port_ctl(term_ports[k]).send(p);
          end
        end
        @(posedge clk);
      end
    end
  join_none
  if (hints) begin
    fork
      while (traffic_on) begin
        foreach (local_ports[k]) begin
          rvr_packet p = gen_packet(local_ports[k], term_ports[0], 1, cls);
          p.flit[0][HDR_RW_LSB+RW_HINT_LSB+:RW_HINT_BITS] = $urandom_range(3);
          p.flit[0][HDR_RW_LSB+RW_HINT_SLOT_LSB+:RW_HINT_SLOT_BITS] = $urandom_range(GLOBAL_SLOTS - 1);
          port_ctl(local_ports[k]).send(p);
        end
        repeat (HINT_INTERVAL) @(posedge clk);
      end
    join_none
  end
  repeat (warmup) @(posedge clk);
  adapt_flits = 0;
  adapt_nonmin_flits = 0;
  adapt_counting = 1;
  repeat (window) @(posedge clk);
  adapt_counting = 0;
  traffic_on = 0;
  offered_flits = offered_in_window;
  delivered = real'(adapt_flits) / real'(window);
  nonmin_share = adapt_flits == 0 ? 0.0 : real'(adapt_nonmin_flits) / real'(adapt_flits);
  drain();
endtask

// One minimal global port returns credits at a quarter of the link rate and
// half a link of load goes to the group behind it, first with the class in
// minimal adaptive mode, then in UGAL.
task automatic test_adaptive();
  int slow;
  int group;
  int cls = 1;
  int groups[$];
  logic [TBL_DATA_BITS-1:0] entries[$];
  real minimal_rate;
  real ugal_rate;
  real minimal_nonmin;
  real ugal_nonmin;
  longint unsigned offered_min;
  longint unsigned offered_ugal;
  int window = RADIX >= 64 ? 10000 : 20000;
  slow = global_ports[0];
  group = group_of_global(0);
  valiant_plan(slow, groups, entries);
  write_groups(groups, entries);
  calm_links();
  port_ctl(slow).crd_period = 4;
  repeat (3000) @(posedge clk);

  ut.set_class_mode(cls, MODE_MIN_ADAPTIVE);
  adapt_phase(group, cls, 0.5, 2000, window, 0, minimal_rate, minimal_nonmin, offered_min);
  ut.set_class_mode(cls, MODE_UGAL);
  repeat (3000) @(posedge clk);
  adapt_phase(group, cls, 0.5, 2000, window, 1, ugal_rate, ugal_nonmin, offered_ugal);
  ut.set_class_mode(cls, MODE_DETERMINISTIC);
  port_ctl(slow).crd_period = 0;

  $display("adaptive: RADIX %0d, slow port %0d returns credits at 0.25 of link rate, 0.5 offered to group %0d from %0d terminal inputs, window %0d cycles",
           RADIX, slow, group, term_ports.size(), window);
  $display("adaptive: offered %0.3f (minimal) and %0.3f (UGAL) flits per cycle in the windows",
           real'(offered_min) / real'(window), real'(offered_ugal) / real'(window));
  $display("adaptive: UGAL delivers %0.3f flits per cycle, %0.1f%% of 0.5 (target 75%%), %0.1f%% of it non-minimal",
           ugal_rate, 100.0 * ugal_rate / 0.5, 100.0 * ugal_nonmin);
  $display("adaptive: minimal adaptive delivers %0.3f flits per cycle, %0.1f%% of 0.5",
           minimal_rate, 100.0 * minimal_rate / 0.5);
  $display("adaptive: source decisions %0d, non-minimal %0d, either within the occupancy window %0d, minimal where every other held group would go non-minimal %0d",
           sb.source_exits, sb.source_nonmin, sb.source_either, sb.source_min_unseen);
  if (ugal_rate < 0.75 * 0.5)
    tb_error($sformatf("UGAL delivers %0.3f flits per cycle to the slow group, target %0.3f",
                       ugal_rate, 0.75 * 0.5));
endtask

// Valiant mode with every Valiant candidate disabled goes minimal, and with
// the minimal port disabled too the packets are contained as unroutable.
task automatic test_valiant_off();
  int slow;
  int group;
  int cls = 2;
  int groups[$];
  logic [TBL_DATA_BITS-1:0] entries[$];
  int off[$];
  rvr_packet sent[$];
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  int nonmin;
  int per_port = RADIX >= 16 ? 12 : 30;
  slow = global_ports[0];
  group = group_of_global(0);
  valiant_plan(slow, groups, entries);
  write_groups(groups, entries);
  calm_links();
  ut.set_class_mode(cls, MODE_VALIANT);
  repeat (3000) @(posedge clk);

  // every Valiant candidate enabled: most packets go non-minimal
  foreach (term_ports[k])
    for (int i = 0; i < per_port; i++) begin
      sent.push_back(adapt_packet(term_ports[k], group, cls));
      port_ctl(term_ports[k]).send(sent[$]);
    end
  drain();
  nonmin = 0;
  foreach (sent[i]) if (sent[i].delivered && exit_port[sent[i].id] != slow) nonmin++;
  $display("valiant_off: Valiant mode, candidates enabled: %0d of %0d packets left non-minimal",
           nonmin, sent.size());
  if (nonmin == 0) tb_error("Valiant mode sent no packet non-minimal");

  // every Valiant candidate disabled: all go minimal through the slow port
  foreach (global_ports[k]) if (global_ports[k] != slow) off.push_back(global_ports[k]);
  foreach (local_ports[k]) off.push_back(local_ports[k]);
  foreach (off[k]) ut.set_enable(off[k], 0);
  repeat (200) @(posedge clk);
  sent.delete();
  foreach (term_ports[k])
    for (int i = 0; i < per_port; i++) begin
      sent.push_back(adapt_packet(term_ports[k], group, cls));
      port_ctl(term_ports[k]).send(sent[$]);
    end
  drain();
  nonmin = 0;
  foreach (sent[i])
    if (!sent[i].delivered) tb_error($sformatf("packet %0d not delivered with Valiant candidates disabled", sent[i].id));
    else if (exit_port[sent[i].id] != slow) nonmin++;
  $display("valiant_off: every Valiant candidate disabled: %0d of %0d packets left minimal through port %0d",
           sent.size() - nonmin, sent.size(), slow);

  // no candidate at all: each packet is contained and counted
  ut.read_evt(EVT_DROP_DISABLED, disabled_before);
  ut.set_enable(slow, 0);
  repeat (200) @(posedge clk);
  sent.delete();
  foreach (term_ports[k])
    for (int i = 0; i < per_port; i++) begin
      sent.push_back(adapt_packet(term_ports[k], group, cls));
      port_ctl(term_ports[k]).send(sent[$]);
    end
  drain();
  repeat (20) @(posedge clk);
  ut.read_evt(EVT_DROP_DISABLED, disabled_after);
  $display("valiant_off: no legal candidate: %0d packets sent, DROP_DISABLED grew by %0d",
           sent.size(), disabled_after - disabled_before);
  if (disabled_after - disabled_before != longint'(sent.size()))
    tb_error($sformatf("DROP_DISABLED grew by %0d, %0d packets had only switched-off candidates",
                       disabled_after - disabled_before, sent.size()));
  foreach (sent[i]) if (sent[i].delivered) tb_error($sformatf("packet %0d left without a legal candidate", sent[i].id));

  ut.set_enable(slow, 1);
  foreach (off[k]) ut.set_enable(off[k], 1);
  ut.set_class_mode(cls, MODE_DETERMINISTIC);
  repeat (200) @(posedge clk);
endtask

// ---------------------------------------------------------------- congestion hints

localparam integer HINT_STEP_CYCLES = 300;
localparam integer HINT_DOWN_CYCLES = 150;

// One-flit packets from every terminal input to every local output, so that
// each local output sends a header in nearly every cycle
task automatic hint_stream();
  while (traffic_on) begin
    foreach (term_ports[k]) begin
      rvr_link_ctl c = port_ctl(term_ports[k]);
      if (c.queued() < 2) c.send(gen_packet(term_ports[k], pick(local_ports), 1, 1));
    end
    @(posedge clk);
  end
endtask

// Credits of the outputs in ports are held, and three whole packets of class
// cls go to each of them, one per step. With the thresholds of
// test_hint_values each packet takes the class one level higher.
task automatic hint_walk(int ports[$], int cls);
  foreach (ports[k]) hold_credits(ports[k], 1);
  for (int step = 0; step < 3; step++) begin
    foreach (ports[k]) begin
      int src = term_ports[(k+step)%term_ports.size()];
      if (src == ports[k]) src = term_ports[(k+step+1)%term_ports.size()];
      port_ctl(src).send(gen_packet(src, ports[k], MAX_PKT, cls));
    end
    repeat (HINT_STEP_CYCLES) @(posedge clk);
  end
  foreach (ports[k]) hold_credits(ports[k], 0);
  repeat (HINT_STEP_CYCLES) @(posedge clk);
endtask

// Every local output writes the hint of one global slot into each header
// while HINT_CFG.send is set, and the scoreboard checks the value against
// the occupancy of the slot's global ports. The thresholds are set so that
// three 9-flit packets on held credits take a class from level 0 to 3. The
// global outputs climb with class 0 and then with class 2, the terminal
// outputs climb as well and must not show in any hint, and at last the link
// of a global port falls, which must read as level 3.
task automatic test_hint_values();
  int held_idle = BUF_FLITS - VCS * MAX_PKT + LEVELS * MAX_PKT;
  int shared_slot = model.slot[global_ports[0]];
  int walk[$];
  calm_links();

  // with more than one global port, the last two share a slot
  if (global_ports.size() > 1) begin
    int g = global_ports[global_ports.size()-1];
    shared_slot = model.slot[global_ports[global_ports.size()-2]];
    ut.port_cfg(g, model.role[g], model.enable[g], model.link_en[g], shared_slot);
  end
  ut.set_occ_thresh(held_idle - 23, held_idle - 14, held_idle - 3);
  ut.set_hint_cfg(model.hint_age, 1);
  traffic_on = 1;
  fork
    hint_stream();
  join_none
  repeat (MASK_SETTLE + HINT_BEFORE + 20) @(posedge clk);

  walk = global_ports;
  foreach (term_ports[k]) walk.push_back(term_ports[k]);
  hint_walk(walk, 0);
  walk.delete();
  walk.push_back(global_ports[global_ports.size()-1]);
  hint_walk(walk, 2);

  port_ctl(global_ports[0]).drop(HINT_DOWN_CYCLES, 0);
  wait_link_state(global_ports[0], 0);
  wait_link_state(global_ports[0], 1);
  repeat (HINT_STEP_CYCLES) @(posedge clk);
  traffic_on = 0;
  drain();

  $display("hint_values: %0d headers carried hints, %0d checked, %0d left out next to a change",
           sb.hint_headers, sb.hint_checked, sb.hint_skipped);
  $display("hint_values: on slots with a global port, hint 0 to 3 seen %0d %0d %0d %0d times, %0d %0d %0d %0d of them the only value the counters allowed",
           sb.hint_global[0], sb.hint_global[1], sb.hint_global[2], sb.hint_global[3],
           sb.hint_exact[0], sb.hint_exact[1], sb.hint_exact[2], sb.hint_exact[3]);
  for (int v = 0; v < 4; v++)
    if (sb.hint_exact[v] == 0)
      tb_error($sformatf("hint_values: no header carried hint %0d where the counters allowed only that value", v));
endtask

// ---------------------------------------------------------------- misroute check at a global input

localparam integer MISROUTE_GROUP = 40;
localparam integer MISROUTE_ROUTER = 6;
localparam integer MISROUTE_TERMINAL = 3;
localparam integer MISROUTE_IN = 3;
localparam integer MISROUTE_OUT = 0;
localparam integer MISROUTE_VALIANT = 300;
localparam integer MISROUTE_WAIT = 600;

// Router of group 40 whose port 3 is global and port 0 terminal, with
// terminal 3 on port 0 in both banks. The other ports keep their usual roles.
task automatic misroute_bringup();
  int ports[$];
  plan_roles();
  role_of[MISROUTE_IN] = ROLE_GLOBAL;
  role_of[MISROUTE_OUT] = ROLE_TERMINAL;
  term_ports.delete();
  local_ports.delete();
  global_ports.delete();
  foreach (role_of[p])
    case (role_of[p])
      ROLE_TERMINAL: term_ports.push_back(p);
      ROLE_LOCAL: local_ports.push_back(p);
      ROLE_GLOBAL: global_ports.push_back(p);
      default: ;
    endcase

  ut.wait_init_done();
  ut.check_bank_status();
  ut.set_own(MISROUTE_GROUP, MISROUTE_ROUTER);
  for (int p = 0; p < RADIX; p++) ut.port_cfg(p, role_of[p], 1, 0, p % GLOBAL_SLOTS);
  ports.push_back(MISROUTE_OUT);
  for (int round = 0; round < 2; round++) begin
    int bank = 1 - round;
    ut.bank_cmd(BANK_CMD_OPEN, bank);
    ut.tbl_write(TBL_TERMINAL, bank, MISROUTE_TERMINAL, router_entry(ports));
    ut.bank_cmd(BANK_CMD_CLOSE, bank);
    if (round == 0) ut.bank_cmd(BANK_CMD_COMMIT, 0);
  end
  ut.check_bank_status();
  foreach (active_ports[k]) ut.set_link_en(active_ports[k], 1);
  wait_links();
endtask

// One 2-flit class 1 packet on VC 3 of the global input, epoch 0 and one hop
// taken, and the growth of that input's DROP_MISROUTE counter.
task automatic misroute_case(string what, int group, bit nonmin, int valiant, bit dropped);
  rvr_packet p;
  longint unsigned misroutes_before;
  longint unsigned misroutes_after;
  bit [19:0] dest = make_dest(group, MISROUTE_ROUTER, MISROUTE_TERMINAL);
  bit [31:0] rw = make_rw(PHASE_ONE_GLOBAL, 0, nonmin, valiant, 0, 1);

  ut.read_cnt(MISROUTE_IN, 8 * EVT_DROP_MISROUTE, misroutes_before);
  p = sb.make(MISROUTE_IN, LEVELS, 1, 2, dest, rw);
  port_ctl(MISROUTE_IN).send(p);
  wait_delivered(p, MISROUTE_WAIT);
  repeat (20) @(posedge clk);
  ut.read_cnt(MISROUTE_IN, 8 * EVT_DROP_MISROUTE, misroutes_after);

  $display("misroute_dest: %s: group %0d, nonmin %0d, Valiant group %0d: %s, DROP_MISROUTE of port %0d grew by %0d",
           what, group, nonmin, valiant,
           p.delivered ? $sformatf("left on port %0d", exit_port[p.id]) : "did not leave",
           MISROUTE_IN, misroutes_after - misroutes_before);
  if (dropped) begin
    if (p.delivered) tb_error($sformatf("misroute_dest: %s: packet %0d left on port %0d", what, p.id,
                                        exit_port[p.id]));
    if (misroutes_after - misroutes_before != 1)
      tb_error($sformatf("misroute_dest: %s: DROP_MISROUTE grew by %0d, 1 expected", what, misroutes_after - misroutes_before));
  end else begin
    if (!p.delivered)
      tb_error($sformatf("misroute_dest: %s: packet %0d did not leave within %0d cycles", what, p.id,
                         MISROUTE_WAIT));
    else if (exit_port[p.id] != MISROUTE_OUT)
      tb_error($sformatf("misroute_dest: %s: packet %0d left on port %0d, port %0d expected", what, p.id,
                         exit_port[p.id], MISROUTE_OUT));
    if (misroutes_after != misroutes_before)
      tb_error($sformatf("misroute_dest: %s: DROP_MISROUTE grew by %0d", what, misroutes_after - misroutes_before));
  end
endtask

// A packet in phase 1 that arrives over a global port in its destination
// group is never a misroute, whatever its Valiant group. Only a packet that is
// in neither its Valiant group nor its destination group is dropped.
task automatic test_misroute_dest();
  int other = (MISROUTE_GROUP + 1) % GROUPS;
  misroute_bringup();
  calm_links();
  misroute_case("non-minimal in its destination group", MISROUTE_GROUP, 1, MISROUTE_VALIANT, 0);
  misroute_case("minimal in its destination group", MISROUTE_GROUP, 0, 0, 0);
  misroute_case("non-minimal in its Valiant group", MISROUTE_GROUP, 1, MISROUTE_GROUP, 0);
  misroute_case("non-minimal in neither group", other, 1, MISROUTE_VALIANT, 1);
endtask
