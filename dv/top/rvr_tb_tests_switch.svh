// Switch row and column tests, included in rvr_tb_top

function automatic int switch_tile_dim();
  int dim = 1;
  while (dim * dim < RADIX) dim *= 2;
  return dim;
endfunction

// ---------------------------------------------------------------- port plans

// vc_class_mix and the tests of rvr_tb_tests_order.svh run on the basic
// topology (terminal, terminal, local, global in every group of four ports)
// and column_held on terminals alone.
function automatic void switch_role_plan(string test);
  role_plan.delete();
  for (int p = 0; p < RADIX; p++)
    case (test)
      "column_held": role_plan.push_back(ROLE_TERMINAL);
      default: role_plan.push_back(p % 4 < 2 ? ROLE_TERMINAL : (p % 4 == 2 ? ROLE_LOCAL : ROLE_GLOBAL));
    endcase
endfunction

// ---------------------------------------------------------------- output watch

// packets that have sent their header but not their tail, per VC of one output
int open_port = -1;
bit [VCS-1:0] open_vcs;
longint unsigned open_last_flit;

always @(posedge clk) begin
  if (open_port >= 0 && out_flit_valid[open_port] && link_up[open_port]) begin
    automatic int v = out_flit_vc[open_port*VC_BITS+:VC_BITS];
    open_last_flit <= cycle;
    if (out_flit_head[open_port]) open_vcs[v] <= 1'b1;
    if (out_flit_tail[open_port]) open_vcs[v] <= 1'b0;
  end
end

function automatic string vc_list(bit [VCS-1:0] set);
  string s = "";
  for (int v = 0; v < VCS; v++)
    if (set[v]) s = {s, s == "" ? "" : " ", $sformatf("%0d", v)};
  return s == "" ? "none" : s;
endfunction

// ---------------------------------------------------------------- classes on one input VC

localparam integer MIX_PACKETS = 12;
localparam integer MIX_LATENCY = 12;
localparam integer MIX_WATCH = 1000;

// Reset in the middle of traffic and bring the router up again, as test_reset
// does, so that the next case starts on a router that is not stuck.
task automatic mix_restart();
  #0.4 rst_n = 0;
  repeat (4) @(posedge clk);
  for (int p = 0; p < RADIX; p++) port_ctl(p).clear_queues();
  repeat (4) @(posedge clk);
  sb.on_reset();
  model.reset();
  repeat (10) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  ut.rd_expect(REG_ID, ID_VALUE, '1, "first access after reset");
  setup(0);
  calm_links();
endtask

// Each input of srcs sends MIX_PACKETS packets of len flits to group g behind
// the global port, classes alternating between cls[0] and cls[1], all queued
// in one cycle. With split set each class takes VC class*3 at the input,
// otherwise every packet takes VC 0. The bound is the output's own time for
// every flit at one flit per cycle plus the zero-load latency, doubled.
task automatic mix_case(string name, int srcs[$], int cls[2], int len, bit split,
                        output bit stuck);
  int out_port = global_ports[0];
  bit [19:0] dest = direct_dest[out_port];
  int total = srcs.size() * MIX_PACKETS;
  int bound = 2 * (total * len + MIX_LATENCY);
  int left;
  int left_at_bound;
  int took;
  longint unsigned start;
  rvr_packet sent[$];
  rvr_link_ctl out = port_ctl(out_port);

  foreach (srcs[k])
    for (int i = 0; i < MIX_PACKETS; i++) begin
      int c = cls[i%2];
      bit [31:0] rw = role_of[srcs[k]] == ROLE_TERMINAL ? 32'h0 :
          make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, 1);
      sent.push_back(sb.make(srcs[k], split ? c * LEVELS : 0, c, len, dest, rw));
    end

  // every packet queued in one cycle
  open_port = out_port;
  open_vcs = '0;
  @(negedge clk);
  start = cycle;
  foreach (sent[i]) port_ctl(sent[i].src_port).send(sent[i]);

  took = -1;
  left_at_bound = total;
  for (int t = 0; t < MIX_WATCH && took < 0; t++) begin
    @(posedge clk);
    left = 0;
    foreach (sent[i]) left += !sent[i].delivered;
    if (t == bound - 1) left_at_bound = left;
    if (left == 0) took = int'(cycle - start);
  end
  if (took >= 0 && took <= bound) left_at_bound = 0;
  stuck = took < 0;

  if (took >= 0 && took <= bound)
    $display("vc_class_mix: %s: %0d of %0d packets left in %0d cycles, bound %0d", name, total,
             total, took, bound);
  else if (took >= 0)
    $display("vc_class_mix: %s: %0d of %0d packets left by the bound of %0d cycles, all after %0d",
             name, total - left_at_bound, total, bound, took);
  else begin
    int held = out.out_crd_shr;
    int most = out.ds_buf_flits;
    logic [31:0] rcf;
    for (int v = 0; v < VCS; v++) held += out.out_crd_rsv[v];
    ut.rd(ut.port_reg(out_port, PREG_RCF), rcf);
    $display("vc_class_mix: %s: %0d of %0d packets left by the bound of %0d cycles and %0d after %0d cycles, the last flit at cycle %0d",
             name, total - left_at_bound, total, bound, total - left, MIX_WATCH,
             open_last_flit - start);
    $display("vc_class_mix: %s: port %0d stopped with packets half sent on VCs %s, holding %0d of %0d downstream credits, PORT_RCF %h",
             name, out_port, vc_list(open_vcs), held, most, rcf);
  end
  if (took < 0 || took > bound)
    tb_error($sformatf("vc_class_mix: %s: %0d of %0d packets still in the router after %0d cycles",
                       name, left_at_bound, total, bound));

  // class 0 of each input in injection order
  foreach (srcs[k]) begin
    longint unsigned last = 0;
    foreach (sent[i])
      if (sent[i].src_port == srcs[k] && sent[i].cls() == 0 && sent[i].delivered) begin
        if (exit_cycle[sent[i].id] <= last)
          tb_error($sformatf("vc_class_mix: %s: class 0 packet %0d of input %0d left out of order",
                             name, sent[i].id, srcs[k]));
        last = exit_cycle[sent[i].id];
      end
  end
  open_port = -1;

  if (stuck) mix_restart();
  else wait_idle();
endtask

// Two inputs of one switch row send class 0 and another class on one input VC
// toward one global port, then the cases that never shared a row queue.
task automatic test_vc_class_mix();
  int dim = switch_tile_dim();
  int stuck_cases = 0;
  bit stuck;
  calm_links();

  mix_case("inputs 0 and 1, VC 0, classes 0 and 1, 9 flits", '{0, 1}, '{0, 1}, MAX_PKT, 0,
           stuck);
  stuck_cases += stuck;
  mix_case("inputs 0 and 1, VC 0, classes 0 and 2, 9 flits", '{0, 1}, '{0, 2}, MAX_PKT, 0,
           stuck);
  stuck_cases += stuck;
  mix_case("inputs 0 and 1, VC 0, classes 0 and 3, 9 flits", '{0, 1}, '{0, 3}, MAX_PKT, 0,
           stuck);
  stuck_cases += stuck;
  mix_case($sformatf("inputs %0d and %0d, VC 0, classes 0 and 1, 9 flits", dim, dim + 1),
           '{dim, dim + 1}, '{0, 1}, MAX_PKT, 0, stuck);
  stuck_cases += stuck;
  mix_case("inputs 0 and 1, VC 0, classes 0 and 1, 5 flits", '{0, 1}, '{0, 1}, 5, 0, stuck);
  stuck_cases += stuck;

  // cases in which no row queue holds two classes that lead to one output
  mix_case("inputs 0 and 1, classes 0 and 1 on VCs 0 and 3, 9 flits", '{0, 1}, '{0, 1}, MAX_PKT,
           1, stuck);
  stuck_cases += stuck;
  mix_case("inputs 0 and 1, VC 0, classes 1 and 2, 9 flits", '{0, 1}, '{1, 2}, MAX_PKT, 0,
           stuck);
  stuck_cases += stuck;
  mix_case("inputs 0 and 1, VC 0, classes 2 and 3, 9 flits", '{0, 1}, '{2, 3}, MAX_PKT, 0,
           stuck);
  stuck_cases += stuck;
  mix_case($sformatf("inputs 0 and %0d, VC 0, classes 0 and 1, 9 flits", dim), '{0, dim}, '{0, 1},
           MAX_PKT, 0, stuck);
  stuck_cases += stuck;
  mix_case("input 0, VC 0, classes 0 and 1, 9 flits", '{0}, '{0, 1}, MAX_PKT, 0, stuck);
  stuck_cases += stuck;

  $display("vc_class_mix: %0d of 10 cases stopped for good", stuck_cases);
endtask

// ---------------------------------------------------------------- column credit loop

// The column reserve against the column credit loop, as doc/architecture.rst
// (Credit loops) states them: five reserved flits per column queue against a
// loop of seven cycles for a header that waits for its output VC, so a queue
// whose pool has no shared space left sends five flits in every seven cycles,
// and 9-flit packets on the 9 reserved credits of the next router go at nine
// flits in fifteen cycles.
localparam integer COLUMN_HELD_FLITS = 5;
localparam integer COLUMN_HELD_CYCLES = 7;
localparam integer COLUMN_NINE_FLITS = 9;
localparam integer COLUMN_NINE_CYCLES = 15;

localparam integer COLUMN_HELD_PACKETS = 7;
localparam integer COLUMN_HELD_SETTLE = 100;
localparam integer COLUMN_HELD_LIMIT = 4000;
localparam integer COLUMN_HELD_WARMUP = 200;
localparam integer COLUMN_HELD_WINDOW = 3000;
localparam [VCS-1:0] COLUMN_PEER_RSV = 12'h248;
localparam [VCS-1:0] COLUMN_HELD_VCS = 12'h240;

// One-flit or 9-flit class 1 packets from input 0 on VC 3 to dst, measured at
// dst's pins
task automatic column_stream(int dst, int len, output real rate);
  int src = 0;
  int vc = LEVELS;
  longint unsigned start_flits;
  longint unsigned start_cycle;
  rvr_link_ctl feed = port_ctl(src);
  rvr_link_ctl out = port_ctl(dst);

  traffic_on = 1;
  fork
    while (traffic_on) begin
      if (feed.txq[vc].size() < 4) feed.send(sb.make(src, vc, 1, len, direct_dest[dst], 32'h0));
      @(posedge clk);
    end
  join_none
  repeat (COLUMN_HELD_WARMUP) @(posedge clk);
  start_flits = out.rx_flits;
  start_cycle = cycle;
  repeat (COLUMN_HELD_WINDOW) @(posedge clk);
  rate = real'(out.rx_flits - start_flits) / real'(cycle - start_cycle);
  traffic_on = 0;
  wait_idle();
endtask

// Input held_src sends COLUMN_HELD_PACKETS 9-flit packets on each of VCs 6
// and 9 to dst, whose next router keeps every flit of those VCs. Once the
// packets that found credits have left, the rest stay in the router and fill
// the shared space of held_src's row in dst's column pool. Input 0 then
// streams beside them.
task automatic column_held_run(int dst, int held_src, output real rate_one, output real rate_nine,
                               output int stayed);
  int quiet_for = 0;
  int left_after;
  rvr_packet held[$];
  rvr_link_ctl out = port_ctl(dst);
  rvr_link_ctl feed = port_ctl(held_src);

  out.crd_hold_vc = COLUMN_HELD_VCS;
  credit_hold_declared[dst] = 1;
  for (int i = 0; i < COLUMN_HELD_PACKETS; i++) begin
    held.push_back(sb.make(held_src, 2 * LEVELS, 2, MAX_PKT, direct_dest[dst], 32'h0));
    feed.send(held[$]);
    held.push_back(sb.make(held_src, 3 * LEVELS, 3, MAX_PKT, direct_dest[dst], 32'h0));
    feed.send(held[$]);
  end
  for (int i = 0; i < COLUMN_HELD_LIMIT && quiet_for < COLUMN_HELD_SETTLE; i++) begin
    @(posedge clk);
    quiet_for = feed.queued() == 0 && feed.tx_active == 0 && flit_idle > 0 ? quiet_for + 1 : 0;
  end
  stayed = 0;
  foreach (held[k]) stayed += !held[k].delivered;
  if (quiet_for < COLUMN_HELD_SETTLE)
    tb_error($sformatf("column_held: the held traffic from input %0d to port %0d did not settle",
                       held_src, dst));
  if (stayed == 0)
    tb_error($sformatf("column_held: every held packet from input %0d left port %0d", held_src, dst));

  column_stream(dst, 1, rate_one);
  column_stream(dst, MAX_PKT, rate_nine);

  // the packets that stayed must still be inside
  left_after = 0;
  foreach (held[k]) left_after += held[k].delivered;
  if (left_after != held.size() - stayed)
    tb_error($sformatf("column_held: %0d held packets left port %0d while its credits were held",
                       left_after - (held.size() - stayed), dst));
  // The link model frees the held flits only at its next edge, so wait for
  // them before the router is seen as idle.
  out.crd_hold_vc = '0;
  credit_hold_declared[dst] = 0;
  for (int i = 0; i < COLUMN_HELD_LIMIT && out.rx_outstanding != 0; i++) @(posedge clk);
  wait_idle();
endtask

// The next routers reserve VCs 3, 6 and 9, and port 1's keeps every flit of
// VCs 6 and 9. Input 0 streams on VC 3 to port 1 while held packets of input
// 1 (its own switch row) or of the first input of the next row fill the
// column pool's shared space.
task automatic test_column_held();
  int dst = 1;
  int other = switch_tile_dim();
  int stayed_same;
  int stayed_other;
  real stated;
  real tolerance;
  real nine_least;
  real same_one;
  real same_nine;
  real other_one;
  real other_nine;
  calm_links();

  foreach (active_ports[k]) begin
    int p = active_ports[k];
    rvr_link_ctl c = port_ctl(p);
    c.ds_rsv_set = COLUMN_PEER_RSV;
    relink(p, ut.port_reg(p, PREG_DS_POOL),
           {4'h0, COLUMN_PEER_RSV, 16'h0} | 32'(c.ds_buf_flits - 3 * MAX_PKT));
  end

  column_held_run(dst, 1, same_one, same_nine, stayed_same);
  column_held_run(dst, other, other_one, other_nine, stayed_other);

  // The window can cut the pattern at both ends, by one flit at each. A 9-flit
  // packet on VC 3 waits at port 1 for all 9 reserved credits of the next
  // router, because the held packets have taken its shared space, so the link
  // credit loop limits the 9-flit stream as well. Its run beside held packets
  // of another row, whose column pool keeps its shared space, gives that limit.
  stated = real'(COLUMN_HELD_FLITS) / real'(COLUMN_HELD_CYCLES);
  if (stated > 1.0) stated = 1.0;
  nine_least = real'(COLUMN_NINE_FLITS) / real'(COLUMN_NINE_CYCLES);
  tolerance = 2.0 / real'(COLUMN_HELD_WINDOW);
  $display("column_held: RADIX %0d, input 0 VC 3 class 1 to port %0d over %0d cycles, %0d and %0d held packets stayed inside",
           RADIX, dst, COLUMN_HELD_WINDOW, stayed_same, stayed_other);
  $display("column_held: held from input 1 (same row): 1-flit %0.3f, 9-flit %0.3f; held from input %0d (other row): 1-flit %0.3f, 9-flit %0.3f; stated %0d in %0d (%0.3f)",
           same_one, same_nine, other, other_one, other_nine, COLUMN_HELD_FLITS,
           COLUMN_HELD_CYCLES, stated);

  if (same_one < stated - tolerance || same_one > stated + tolerance)
    tb_error($sformatf("column_held: 1-flit stream beside held packets of its row %0.3f, stated %0.3f",
                       same_one, stated));
  if (same_nine < nine_least - tolerance)
    tb_error($sformatf("column_held: 9-flit stream beside held packets of its row %0.3f, at least %0.3f expected",
                       same_nine, nine_least));
  if (other_one < 1.0 - tolerance)
    tb_error($sformatf("column_held: 1-flit stream beside held packets of another row %0.3f, one flit per cycle expected",
                       other_one));
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit switch_test_known(string test);
  return test inside {"vc_class_mix", "column_held"};
endfunction

function automatic int switch_test_id(string test);
  case (test)
    "vc_class_mix": return 46;
    "column_held": return 47;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 46);
  test_vc_class_mix();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 47);
  test_column_held();
  ctrl_finished++;
end
