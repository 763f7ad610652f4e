// Cycle figures of the interface at the pins: link falls, credit excess, remap walk

localparam integer FALL_DOWN = 30;
localparam integer FALL_SWEEP = MAX_PKT;
localparam integer FALL_SETTLE = 60;
localparam integer FALL_RELEASE = 20;
localparam integer FALL_WAIT = 400;
localparam integer EXCESS_LIMIT_CYCLES = 5;
localparam integer EXCESS_PHASES = 4;
localparam integer EXCESS_READS = 12;
localparam integer EXCESS_QUIET = 16;
localparam integer WALK_STRIDE = 19;
localparam integer WALK_ENTRY = LEVELS;
localparam integer WALK_WAIT = 200;

// ---------------------------------------------------------------- link falls at the pins

// One fall of a port's link as the pins show it. Offsets count from f, the
// first cycle in which rvr_link_up reads low, and r is the first cycle in
// which it reads high again. Credit messages are followed up to r + 2, the
// cycle before the advertisement may start, and output flits up to r - 1.
// A test can name a peer output that takes the port's input stream, and the
// record then keeps the flits the input holds at f (received less those out
// of the peer since the trial started) and the peer's flits from f - 4 on.
typedef struct {
  int port;
  longint unsigned f;
  longint unsigned r;
  int crd_last;
  int crd_late;
  int crd_late_first;
  int flit_last;
  int flit_late;
  int flit_late_first;
  bit [3:0] crd_before;
  bit [3:0] in_before;
  bit [3:0] out_before;
  int held;
  bit [31:0] peer_busy;
} fall_rec_t;

bit fall_watch;
bit fall_open[RADIX];
fall_rec_t fall_now[RADIX];
fall_rec_t fall_log[$];
bit [3:0] fall_crd_hist[RADIX];
bit [3:0] fall_in_hist[RADIX];
bit [3:0] fall_out_hist[RADIX];
bit [3:0] fall_peer_hist;
bit [RADIX-1:0] fall_up_q;
int fall_peer = -1;
longint unsigned fall_in_base;
longint unsigned fall_out_base;

always @(posedge clk) begin
  if (fall_watch && rst_n) begin
    for (int p = 0; p < RADIX; p++) begin
      int rel;
      if (fall_up_q[p] && !link_up[p]) begin
        fall_now[p] = '{p, cycle, 0, -1, 0, -1, -1, 0, -1, fall_crd_hist[p], fall_in_hist[p],
                        fall_out_hist[p], 0, '0};
        for (int j = 0; j < 4; j++) fall_now[p].peer_busy[3-j] = fall_peer_hist[j];
        if (fall_peer >= 0)
          fall_now[p].held = int'((pin_flit_in[p] - fall_in_base) - (pin_flit_out[fall_peer] - fall_out_base));
        fall_open[p] = 1;
      end
      if (fall_open[p]) begin
        rel = int'(cycle - fall_now[p].f);
        if (fall_now[p].r == 0 && link_up[p]) fall_now[p].r = cycle;
        if (fall_peer >= 0 && rel < 28) fall_now[p].peer_busy[rel+4] = out_flit_valid[fall_peer];
        if (in_crd_valid[p] && (fall_now[p].r == 0 || cycle <= fall_now[p].r + 2)) begin
          fall_now[p].crd_last = rel;
          if (rel >= 2) begin
            if (fall_now[p].crd_late == 0) fall_now[p].crd_late_first = rel;
            fall_now[p].crd_late++;
          end
        end
        if (out_flit_valid[p] && fall_now[p].r == 0) begin
          fall_now[p].flit_last = rel;
          if (rel >= 1) begin
            if (fall_now[p].flit_late == 0) fall_now[p].flit_late_first = rel;
            fall_now[p].flit_late++;
          end
        end
        if (fall_now[p].r != 0 && cycle >= fall_now[p].r + 2 && rel >= 27) begin
          fall_log.push_back(fall_now[p]);
          fall_open[p] = 0;
        end
      end
      fall_crd_hist[p] = {fall_crd_hist[p][2:0], in_crd_valid[p]};
      fall_in_hist[p]  = {fall_in_hist[p][2:0], in_flit_valid[p] && link_up[p]};
      fall_out_hist[p] = {fall_out_hist[p][2:0], out_flit_valid[p]};
    end
    if (fall_peer >= 0) fall_peer_hist = {fall_peer_hist[2:0], out_flit_valid[fall_peer]};
  end
  fall_up_q <= link_up;
end

// keeps three packets queued at src while fall_stream is set
bit fall_stream;

task automatic fall_feed(int src, int dst, int len, int cls);
  while (fall_stream) begin
    if (port_ctl(src).up && port_ctl(src).queued() < 3)
      port_ctl(src).send(gen_packet(src, dst, len, cls));
    @(posedge clk);
  end
endtask

// The rule of Link channels for one logged fall: no credit message from
// f + 2 and no flit from f + 1. The advertisement may not start before r + 3
// either, so a message up to r + 2 counts as late.
task automatic fall_check(fall_rec_t e, string what);
  if (e.crd_late != 0)
    tb_error($sformatf("%s: port %0d link low from cycle %0d (f), %0d credit messages from f + 2 up to the rise in %0d plus 2, the first in f + %0d",
                       what, e.port, e.f, e.crd_late, e.r, e.crd_late_first));
  if (e.flit_late != 0)
    tb_error($sformatf("%s: port %0d link low from cycle %0d (f), %0d flits out after f while the link was down, the first in f + %0d",
                       what, e.port, e.f, e.flit_late, e.flit_late_first));
endtask

// the sender of port s must hold the whole buffer again once the input is idle
task automatic fall_sender_full(int s, string what);
  rvr_link_ctl c = port_ctl(s);
  int held = c.tx_shr;
  for (int v = 0; v < VCS; v++) held += c.tx_rsv[v];
  if (held != BUF_FLITS)
    tb_error($sformatf("%s: sender of port %0d holds %0d credits after the fall, buffer is %0d", what, s,
                       held, BUF_FLITS));
endtask

task automatic fall_wait_logged(int logged, string what);
  for (int i = 0; i < FALL_WAIT && fall_log.size() == logged; i++) @(posedge clk);
  if (fall_log.size() == logged) tb_error($sformatf("%s: link fall not seen at the pins", what));
endtask

// Input p streams 9-flit (or one-flit) class 1 packets toward q while q's
// credits are held, until the input holds six whole packets. The credits of q
// then come back, so the input frees a slot in about every cycle while its
// sender refills it, and p's link falls k cycles after the next header on
// rvr_in_flit_*. The input must have received a flit in f - 4 to f - 1,
// still hold at least two whole packets at f, and q must send at least 8
// flits in f - 4 to f + 11. The input then has credits to return in f,
// f + 1 and f + 2.
task automatic fall_credit_trial(int p, int q, int len, int k, ref int last_at[3], ref int held_min,
                                ref int drain_min);
  int logged = fall_log.size();
  fall_rec_t e;
  wait_idle();
  fall_peer = q;
  fall_in_base = pin_flit_in[p];
  fall_out_base = pin_flit_out[q];
  hold_credits(q, 1);
  fall_stream = 1;
  fork
    fall_feed(p, q, len, 1);
  join_none
  for (int i = 0; i < FALL_WAIT && input_backlog(p) < 6 * MAX_PKT; i++) @(posedge clk);
  repeat (FALL_SETTLE) @(posedge clk);
  hold_credits(q, 0);
  repeat (FALL_RELEASE) @(posedge clk);
  @(posedge clk);
  while (!(in_flit_valid[p] && in_flit_head[p] && link_up[p])) @(posedge clk);
  repeat (k) @(posedge clk);
  port_ctl(p).drop(FALL_DOWN, 0);
  fall_stream = 0;
  fall_wait_logged(logged, "link_fall_credit");
  if (fall_log.size() == logged) return;
  e = fall_log[logged];
  wait_idle();
  fall_peer = -1;
  fall_sender_full(p, "link_fall_credit");

  // the case needs the input receiving, holding and freeing flits at the fall
  if (e.held < 2 * MAX_PKT || $countones(e.peer_busy[15:0]) < 8 || e.in_before == 0)
    tb_error($sformatf("link_fall_credit: port %0d, %0d-flit packets, fall %0d cycles after a header: input held %0d flits at f, port %0d sent %0d flits in f - 4 to f + 11, flits in f - 4 to f - 1 %b, the input was not receiving and freeing at the fall",
                       p, len, k, e.held, q, $countones(e.peer_busy[15:0]), e.in_before));
  if (e.held < held_min) held_min = e.held;
  if ($countones(e.peer_busy[15:0]) < drain_min) drain_min = $countones(e.peer_busy[15:0]);
  fall_check(e, "link_fall_credit");
  if (e.crd_last >= 0 && e.crd_last <= 1) last_at[e.crd_last]++;
  else last_at[2]++;
  tb_note($sformatf("link_fall_credit: port %0d, %0d-flit packets, k %0d: f %0d, r %0d, %0d flits held, credit messages in f - 4 to f - 1 %b, last f + %0d",
                    p, len, k, e.f, e.r, e.held, e.crd_before, e.crd_last));
endtask

// Credit side of Link channels: the input keeps no message after f + 1.
task automatic test_link_fall_credit();
  int p = term_ports[0];
  int q = local_ports[0];
  int last_at[3] = '{0, 0, 0};
  int lens[2] = '{MAX_PKT, 1};
  int trials = 0;
  int held_min = BUF_FLITS;
  int drain_min = 16;
  calm_links();
  fall_log.delete();
  fall_watch = 1;
  foreach (lens[i])
    for (int k = 0; k < FALL_SWEEP; k++) begin
      fall_credit_trial(p, q, lens[i], k, last_at, held_min, drain_min);
      trials++;
    end
  fall_watch = 0;
  $display("link_fall_credit: %0d falls of port %0d with its input receiving, at least %0d flits held at f and %0d of 16 cycles from f - 4 sending at port %0d; last credit message in f %0d times, in f + 1 %0d times, none from f %0d times",
           trials, p, held_min, drain_min, q, last_at[0], last_at[1], last_at[2]);
  if (last_at[0] + last_at[1] + last_at[2] != trials)
    tb_error("link_fall_credit: not every fall was logged");
  inject_random(5);
endtask

// Output x sends 9-flit class 1 packets from one input, or class 1 and
// class 2 packets from two inputs that interleave on the link, and its link
// falls k cycles after a header is on rvr_out_flit_*. With both set the
// input of x receives a stream of its own at the same time.
task automatic fall_flit_trial(int x, int src, int other, bit both, int k, ref int last_at[3]);
  int logged = fall_log.size();
  fall_rec_t e;
  wait_idle();
  fall_stream = 1;
  fork
    fall_feed(src, x, MAX_PKT, 1);
  join_none
  if (other >= 0)
    fork
      fall_feed(other, x, MAX_PKT, 2);
    join_none
  if (both)
    fork
      fall_feed(x, src, MAX_PKT, 1);
    join_none
  repeat (FALL_SETTLE) @(posedge clk);
  @(posedge clk);
  while (!(out_flit_valid[x] && out_flit_head[x])) @(posedge clk);
  repeat (k) @(posedge clk);
  port_ctl(x).drop(FALL_DOWN, 0);
  fall_stream = 0;
  fall_wait_logged(logged, "link_fall_flit");
  if (fall_log.size() == logged) return;
  e = fall_log[logged];
  wait_idle();
  if (e.out_before[0] == 0 && e.flit_last != 0)
    tb_error($sformatf("link_fall_flit: port %0d, fall %0d cycles after a header: no flit out in f - 1 or f, the stream did not run into the fall",
                       x, k));
  if (both) fall_sender_full(x, "link_fall_flit");
  fall_check(e, "link_fall_flit");
  if (e.flit_last >= 0 && e.flit_last <= 1) last_at[e.flit_last]++;
  else last_at[2]++;
  tb_note($sformatf("link_fall_flit: port %0d, k %0d, both %0d: f %0d, r %0d, last flit f + %0d, last credit f + %0d",
                    x, k, both, e.f, e.r, e.flit_last, e.crd_last));
endtask

// Flit side of Link channels: the output sends nothing after f.
task automatic test_link_fall_flit();
  int x = local_ports[0];
  int src = term_ports[0];
  int other = term_ports.size() > 1 ? term_ports[1] : global_ports[0];
  int last_at[3] = '{0, 0, 0};
  int trials = 0;
  calm_links();
  fall_log.delete();
  fall_watch = 1;
  for (int k = 0; k < FALL_SWEEP; k++) begin
    fall_flit_trial(x, src, -1, 0, k, last_at);
    fall_flit_trial(x, src, other, 0, k, last_at);
    fall_flit_trial(x, src, other, 1, k, last_at);
    trials += 3;
  end
  fall_watch = 0;
  $display("link_fall_flit: %0d falls of port %0d with its output sending, last flit in f %0d times, in f - 1 or earlier %0d times",
           trials, x, last_at[0], last_at[2]);
  if (last_at[0] + last_at[1] + last_at[2] != trials)
    tb_error("link_fall_flit: not every fall was logged");
  inject_random(5);
endtask

// ---------------------------------------------------------------- credit excess bound

// first credit message on rvr_out_crd_* of one port and the first cycle of
// rvr_irq_error high, both from the cycle the watch was armed
int excess_port = -1;
longint unsigned excess_msg;
longint unsigned excess_irq;

always @(posedge clk) begin
  if (excess_port >= 0) begin
    if (excess_msg == 0 && out_crd_valid[excess_port]) excess_msg <= cycle;
    if (excess_irq == 0 && irq_error) excess_irq <= cycle;
  end
end

// register reads taken during an excess trial, with their cycles
longint unsigned excess_read_at[$];
logic [31:0] excess_read_data[$];
bit excess_read_status[$];

task automatic excess_clear(string what);
  ut.wr(REG_CRD_EXCESS0, 32'hFFFF_FFFF);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  repeat (4) @(posedge clk);
  if (irq_error !== 1'b0) tb_error($sformatf("%s: rvr_irq_error high after the clear", what));
endtask

// One excess message at port q while the router holds every credit of the
// pool, so any count is above the limit. The message is sent phase cycles
// after a stream of CRD_EXCESS0 and IRQ_STATUS reads has started.
task automatic excess_trial(int q, bit pool, int vc, int count, int phase, ref int line_max,
                            ref int line_min, ref int read_last0, ref int read_first1);
  rvr_link_ctl c = port_ctl(q);
  string what = $sformatf("excess_irq: port %0d %s VC %0d count %0d phase %0d", q,
                          pool == POOL_SHARED ? "shared" : "reserved", vc, count, phase);
  longint unsigned cnt_before;
  longint unsigned cnt_after;
  int line;
  wait_idle();
  excess_clear(what);
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, cnt_before);
  excess_read_at.delete();
  excess_read_data.delete();
  excess_read_status.delete();
  excess_msg = 0;
  excess_irq = 0;
  excess_port = q;
  fork
    for (int i = 0; i < EXCESS_READS; i++) begin
      logic [31:0] data;
      longint unsigned taken;
      read_at(i % 2 == 0 ? REG_CRD_EXCESS0 : REG_IRQ_STATUS, data, taken);
      excess_read_at.push_back(taken);
      excess_read_data.push_back(data);
      excess_read_status.push_back(i % 2 == 1);
    end
    begin
      while (!(axi_arvalid && axi_arready)) @(posedge clk);
      repeat (phase) @(posedge clk);
      c.excess_pool = pool;
      c.excess_vc = vc;
      c.excess_count = count;
      c.excess_req = 1;
    end
  join
  for (int i = 0; i < 100 && (excess_msg == 0 || excess_irq == 0); i++) @(posedge clk);
  excess_port = -1;
  if (c.excess_req || excess_msg == 0) begin
    tb_error($sformatf("%s: the excess message was not sent", what));
    return;
  end
  if (excess_irq == 0) begin
    tb_error($sformatf("%s: message in cycle %0d, rvr_irq_error did not rise", what, excess_msg));
    return;
  end

  // the line from its flop, no later than 5 cycles after the message
  line = int'(longint'(excess_irq) - longint'(excess_msg));
  if (line < 1 || line > EXCESS_LIMIT_CYCLES)
    tb_error($sformatf("%s: message in cycle %0d, rvr_irq_error high from %0d, %0d cycles later, stated 1 to %0d",
                       what, excess_msg, excess_irq, line, EXCESS_LIMIT_CYCLES));
  if (line > line_max) line_max = line;
  if (line < line_min) line_min = line;

  // each read shows its own cycle
  foreach (excess_read_at[i]) begin
    int rel = int'(longint'(excess_read_at[i]) - longint'(excess_msg));
    logic [31:0] want = excess_read_status[i] ? (32'h1 << IRQ_CRD_EXCESS) : (32'h1 << q);
    logic [31:0] got = excess_read_status[i] ? (excess_read_data[i] & 32'h1FF) : excess_read_data[i];
    string name = excess_read_status[i] ? "IRQ_STATUS" : "CRD_EXCESS0";
    if (excess_read_status[i]) got &= ~(32'h1 << IRQ_LINK_CHANGE);
    if (rel <= 0 && got != 0)
      tb_error($sformatf("%s: %s read %h in cycle %0d, before the message in %0d", what, name, got,
                         excess_read_at[i], excess_msg));
    if (rel >= EXCESS_LIMIT_CYCLES && got != want)
      tb_error($sformatf("%s: %s read %h in cycle %0d, %0d cycles after the message, %h expected",
                         what, name, got, excess_read_at[i], rel, want));
    if (rel > 0 && rel < EXCESS_LIMIT_CYCLES && got != 0 && got != want)
      tb_error($sformatf("%s: %s read %h in cycle %0d, %0d cycles after the message", what, name, got,
                         excess_read_at[i], rel));
    if (got == 0 && rel > read_last0) read_last0 = rel;
    if (got == want && rel < read_first1) read_first1 = rel;
  end
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, cnt_after);
  if (cnt_after != cnt_before + 1)
    tb_error($sformatf("%s: CNT_EVT[CRD_EXCESS] went from %0d to %0d", what, cnt_before, cnt_after));
  tb_note($sformatf("%s: message %0d, rvr_irq_error %0d (+%0d)", what, excess_msg, excess_irq, line));
endtask

// Credit excess: the bit of CRD_EXCESS, IRQ_STATUS bit 5 and rvr_irq_error
// no later than 5 cycles after the message, at a reserved and a shared limit.
task automatic test_excess_irq();
  int line_max = 0;
  int line_min = 1000;
  int read_last0 = -1000;
  int read_first1 = 1000;
  int trials = 0;
  calm_links();
  set_irq_enable(32'h1 << IRQ_CRD_EXCESS);
  for (int phase = 0; phase < EXCESS_PHASES; phase++)
    foreach (active_ports[i]) begin
      int q = active_ports[i];
      excess_trial(q, POOL_RESERVED, 3, 1, phase, line_max, line_min, read_last0, read_first1);
      excess_trial(q, POOL_RESERVED, 7 + i % 4, MAX_PKT, phase, line_max, line_min, read_last0,
                   read_first1);
      excess_trial(q, POOL_SHARED, 0, 1, phase, line_max, line_min, read_last0, read_first1);
      excess_trial(q, POOL_SHARED, 0, BUF_FLITS - VCS * MAX_PKT, phase, line_max, line_min, read_last0,
                   read_first1);
      trials += 4;
    end
  $display("excess_irq: %0d excess messages, rvr_irq_error rose %0d to %0d cycles after the message (stated at most %0d); CRD_EXCESS0 and IRQ_STATUS read 0 up to %0d cycles after it and set from %0d",
           trials, line_min, line_max, EXCESS_LIMIT_CYCLES, read_last0, read_first1);
  excess_clear("excess_irq");
  set_irq_enable(0);
  inject_random(5);
endtask

// ---------------------------------------------------------------- exact credit returns

// The output's credits as the pins show them: messages while the link is up,
// less the whole length of every header, zeroed while the link is down. The
// router takes a packet's credits at its grant, before the header shows, so it
// never holds more than this. A message that brings this count exactly to
// the limit can therefore not be an excess.
int exact_port = -1;
int exact_rsv[VCS];
int exact_shr;
int exact_hits;
int exact_over;
int exact_msgs;
longint unsigned exact_irq;

function automatic int exact_limit(bit pool, int vc);
  if (pool == POOL_SHARED) return BUF_FLITS - VCS * MAX_PKT;
  return port_ctl(exact_port).ds_rsv_set[vc] ? MAX_PKT : 0;
endfunction

always @(posedge clk) begin
  if (exact_port >= 0) begin
    int q;
    int v;
    int count;
    int limit;
    int after;
    bit pool;
    q = exact_port;
    if (!link_up[q]) begin
      exact_shr = 0;
      for (int k = 0; k < VCS; k++) exact_rsv[k] = 0;
    end else begin
      if (out_crd_valid[q]) begin
        v = int'(out_crd_vc[q*VC_BITS+:VC_BITS]);
        pool = out_crd_pool[q];
        count = int'(out_crd_count[q*CRD_COUNT_BITS+:CRD_COUNT_BITS]);
        limit = exact_limit(pool, v);
        after = (pool == POOL_SHARED ? exact_shr : exact_rsv[v]) + count;
        exact_msgs++;
        if (after == limit) exact_hits++;
        if (after > limit) begin
          exact_over++;
          after = limit;
        end
        if (pool == POOL_SHARED) exact_shr = after;
        else exact_rsv[v] = after;
      end
      if (out_flit_valid[q] && out_flit_head[q]) begin
        v = int'(out_flit_vc[q*VC_BITS+:VC_BITS]);
        count = hdr_len(out_flit_data[q*FLIT_BITS+:FLIT_BITS]);
        if (out_flit_pool[q] == POOL_SHARED) exact_shr -= count;
        else exact_rsv[v] -= count;
      end
    end
    if (exact_irq == 0 && irq_error) exact_irq <= cycle;
  end
end

// n packets of len flits and class 1 from src to q while q's credits are
// held, so that they take q's reserved credits of one VC and then shared
// ones. The link model then returns them merged, which brings each counter
// back to its limit exactly.
task automatic exact_trial(int src, int q, int n, int len, string what);
  int hits = exact_hits;
  int msgs = exact_msgs;
  hold_credits(q, 1);
  for (int i = 0; i < n; i++) begin
    rvr_packet p = gen_packet(src, q, len, 1);
    p.vc = LEVELS;
    port_ctl(src).send(p);
  end
  repeat (300) @(posedge clk);
  hold_credits(q, 0);
  for (int i = 0; i < 200 && port_ctl(q).rx_outstanding > 0; i++) @(posedge clk);
  repeat (EXCESS_QUIET) @(posedge clk);
  wait_idle();
  if (exact_hits == hits)
    tb_error($sformatf("excess_exact: %s, no credit message brought a counter of port %0d to its limit",
                       what, q));
  tb_note($sformatf("excess_exact: %s, %0d messages, %0d of them to the limit exactly", what,
                    exact_msgs - msgs, exact_hits - hits));
endtask

// Exact credit returns: a message that brings a counter to its limit, and
// the advertisement after a link rise, raise no CRD_EXCESS.
task automatic test_excess_exact();
  int q = local_ports.size() > 0 ? local_ports[0] : active_ports[1];
  int src = term_ports[0];
  logic [31:0] data;
  longint unsigned v;
  calm_links();
  set_irq_enable(32'h1 << IRQ_CRD_EXCESS);
  excess_clear("excess_exact");
  exact_shr = 0;
  for (int k = 0; k < VCS; k++) exact_rsv[k] = 0;
  exact_hits = 0;
  exact_over = 0;
  exact_msgs = 0;
  exact_irq = 0;

  // the count starts at the advertisement of a new session
  exact_port = q;
  relink(q);
  wait_idle();
  if (exact_hits != VCS + 1)
    tb_error($sformatf("excess_exact: advertisement of port %0d brought %0d of 13 counters to their limit",
                       q, exact_hits));
  exact_trial(src, q, 2, 1, "two one-flit packets");
  exact_trial(src, q, MAX_PKT, 1, "nine one-flit packets");
  exact_trial(src, q, MAX_PKT + 5, 1, "fourteen one-flit packets");
  exact_trial(src, q, 3, MAX_PKT, "three 9-flit packets");
  repeat (EXCESS_QUIET) @(posedge clk);
  exact_port = -1;

  ut.rd(REG_CRD_EXCESS0, data);
  if (data != 0) tb_error($sformatf("excess_exact: CRD_EXCESS0 %h after exact returns", data));
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_CRD_EXCESS]) tb_error($sformatf("excess_exact: IRQ_STATUS %h after exact returns", data));
  if (exact_irq != 0) tb_error($sformatf("excess_exact: rvr_irq_error rose in cycle %0d", exact_irq));
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, v);
  if (v != 0) tb_error($sformatf("excess_exact: port %0d counts %0d CRD_EXCESS", q, v));
  if (exact_over != 0)
    tb_error($sformatf("excess_exact: %0d messages above the limit at the pins, none was sent", exact_over));
  $display("excess_exact: %0d credit messages at port %0d, %0d of them brought a counter exactly to its limit, no CRD_EXCESS",
           exact_msgs, q, exact_hits);
  excess_clear("excess_exact");
  set_irq_enable(0);
  inject_random(5);
endtask

// ---------------------------------------------------------------- remap walk time

// One remap of class 1 level 0 onto VC b over the ports of the list, on an
// idle router. Its time runs from the cycle in which the command is taken
// to the rise of rvr_irq_reconfig with IRQ_STATUS bit 4 alone enabled.
task automatic walk_once(bit [63:0] ports, int b, output int time_taken);
  int status;
  int at;
  int last = 0;
  longint unsigned prior;
  longint unsigned w;
  logic [31:0] data;
  time_taken = -1;
  wait_idle();
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  repeat (4) @(posedge clk);
  if (irq_reconfig !== 1'b0) tb_error("remap_walk: rvr_irq_reconfig high after the clear");
  prior = irq_reconfig_rise;
  ut.remap(ports, WALK_ENTRY, b, status, at);
  w = write_taken();
  for (int i = 0; i < WALK_WAIT && irq_reconfig_rise == prior; i++) @(posedge clk);
  for (int p = 0; p < RADIX; p++) if (ports[p]) last = p;
  if (status != RCF_ST_DONE || at != last)
    tb_error($sformatf("remap_walk: walk over %h ended with status %0d at port %0d, DONE at %0d expected",
                       ports, status, at, last));
  ut.rd(ADDR_RCF_DONE0, data);
  if (data != ports[31:0]) tb_error($sformatf("remap_walk: RCF_DONE0 %h after a walk over %h", data, ports));
  if (irq_reconfig_rise == prior) begin
    tb_error($sformatf("remap_walk: rvr_irq_reconfig did not rise after a walk over %h", ports));
    return;
  end
  time_taken = int'(longint'(irq_reconfig_rise) - longint'(w));
  for (int p = 0; p < RADIX; p++) begin
    if (!ports[p]) continue;
    ut.rd(ut.port_reg(p, PREG_VC_MAP0), data);
    if (data[4*WALK_ENTRY+:4] != 4'(b))
      tb_error($sformatf("remap_walk: port %0d PORT_VC_MAP0 %h after a walk onto VC %0d", p, data, b));
  end
endtask

// n ports from port lo up
function automatic bit [63:0] walk_range(int lo, int n);
  bit [63:0] m = '0;
  for (int p = lo; p < lo + n && p < RADIX; p++) m[p] = 1;
  return m;
endfunction

function automatic int walk_size(bit [63:0] ports);
  int n = 0;
  for (int p = 0; p < RADIX; p++) n += ports[p];
  return n;
endfunction

// The walk over n idle ports takes 19 cycles more for every port beyond
// the first. Every list moves class 1 level 0 from VC 3 to VC 6 and back, so
// each listed port swaps, and a last walk leaves the entry where it is.
task automatic test_remap_walk();
  bit [63:0] lists[$];
  bit [63:0] all = '0;
  bit [63:0] even = '0;
  int first = -1;
  int shortest = 1000;
  int longest = 0;
  int walks = 0;
  calm_links();
  // every port of the build takes part, the disabled one included
  for (int p = 0; p < RADIX; p++) begin
    all[p] = 1;
    if (p % 2 == 0) even[p] = 1;
    if (!port_ctl(p).up) begin
      ut.set_link_en(p, 1);
      wait_link_state(p, 1);
    end
  end
  wait_idle();
  set_irq_enable(32'h1 << IRQ_RECONFIG_DONE);
  for (int p = 0; p < RADIX; p++) lists.push_back(port_bit(p));
  for (int n = 2; n <= RADIX; n++) lists.push_back(walk_range(0, n));
  lists.push_back(walk_range(RADIX - 2, 2));
  lists.push_back(walk_range(1, RADIX - 1));
  lists.push_back(even);
  lists.push_back(even << 1);

  foreach (lists[i]) begin
    int n = walk_size(lists[i]);
    for (int round = 0; round < 2; round++) begin
      int t;
      walk_once(lists[i], round == 0 ? 2 * LEVELS : LEVELS, t);
      walks++;
      if (t < 0) continue;
      if (first < 0 && n == 1) first = t;
      if (first >= 0 && t != first + WALK_STRIDE * (n - 1))
        tb_error($sformatf("remap_walk: walk over %0d ports (%h) took %0d cycles, %0d for one port plus %0d for each further port expected",
                           n, lists[i], t, first, WALK_STRIDE));
      if (n == RADIX) begin
        if (t < shortest) shortest = t;
        if (t > longest) longest = t;
      end
      tb_note($sformatf("remap_walk: %0d ports %h, %0d cycles", n, lists[i], t));
    end
  end

  // a walk that leaves the entry on its VC takes the same time
  begin
    int t;
    walk_once(all, LEVELS, t);
    walks++;
    if (first >= 0 && t != first + WALK_STRIDE * (RADIX - 1))
      tb_error($sformatf("remap_walk: walk over every port onto the VC in use took %0d cycles, %0d expected",
                         t, first + WALK_STRIDE * (RADIX - 1)));
  end
  $display("remap_walk: %0d walks, one port %0d cycles from the command to rvr_irq_reconfig, all %0d ports %0d to %0d cycles (%0d plus %0d for each further port)",
           walks, first, RADIX, shortest, longest, first, WALK_STRIDE);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(0);
  for (int p = 0; p < RADIX; p++)
    if (role_of[p] == ROLE_DISABLED) begin
      ut.set_link_en(p, 0);
      wait_link_state(p, 0);
    end
  inject_random(5);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit iface_test_known(string test);
  return test inside {"link_fall_credit", "link_fall_flit", "excess_irq", "excess_exact",
                      "remap_walk"};
endfunction

function automatic int iface_test_id(string test);
  case (test)
    "link_fall_credit": return 48;
    "link_fall_flit": return 49;
    "excess_irq": return 50;
    "excess_exact": return 51;
    "remap_walk": return 52;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 48);
  test_link_fall_credit();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 49);
  test_link_fall_flit();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 50);
  test_excess_irq();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 51);
  test_excess_exact();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 52);
  test_remap_walk();
  ctrl_finished++;
end
