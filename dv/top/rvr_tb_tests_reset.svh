// Router resets that meet links which stay up, included in rvr_tb_top

localparam integer LONG_RESET = 8;
localparam integer OLD_SESSION_LEAD = 3;
localparam integer ADVERT_SETTLE = 40;
localparam integer RESET_TRAFFIC = 20;
localparam integer LATE_FALL = 1500;
localparam integer PEER_PORT = 1;

typedef struct {
  int reset_cycles;
  int fall_after;
  bit old_session;
  bit early_enable;
} reset_round_t;

// Pin watch, armed at the release of reset. Credit messages of each input
// until its link is first seen low, then every message after the link rises
// again, by pool (VCS is the shared pool).
bit up_watch_on;
bit [RADIX-1:0] up_seen_low;
bit [RADIX-1:0] up_seen_rise;
longint unsigned release_cycle;
longint unsigned assert_cycle;
longint unsigned low_cycle[RADIX];
longint unsigned rise_cycle[RADIX];
int early_msgs[RADIX];
longint unsigned early_first[RADIX];
int advert_msgs[RADIX];
int advert_sends[RADIX][VCS+1];
int advert_count[RADIX][VCS+1];
longint unsigned advert_first[RADIX];
longint unsigned advert_last[RADIX];
int old_flits_after[RADIX];
int early_out_flits[RADIX];
int early_enable_cycles[RADIX];
logic [31:0] status_after[RADIX];
logic [31:0] rcf_after[RADIX];
bit status_link_pin[RADIX];

always @(posedge clk) begin
  if (up_watch_on)
    for (int p = 0; p < RADIX; p++) begin
      if (!up_seen_low[p]) begin
        if (!link_up[p]) begin
          up_seen_low[p] = 1;
          low_cycle[p] = cycle;
        end else begin
          if (in_crd_valid[p]) begin
            if (early_msgs[p] == 0) early_first[p] = cycle;
            early_msgs[p]++;
          end
          if (in_flit_valid[p]) old_flits_after[p]++;
          if (out_flit_valid[p]) early_out_flits[p]++;
        end
      end else if (!up_seen_rise[p] && link_up[p]) begin
        up_seen_rise[p] = 1;
        rise_cycle[p] = cycle;
      end
      if (link_en[p] && (!up_seen_low[p] || cycle <= low_cycle[p] + 1)) early_enable_cycles[p]++;
      if (up_seen_rise[p] && link_up[p] && in_crd_valid[p]) begin
        automatic int j = in_crd_pool[p] ? VCS : int'(in_crd_vc[VC_BITS*p+:VC_BITS]);
        if (j > VCS) j = VCS;
        if (advert_msgs[p] == 0) advert_first[p] = cycle;
        advert_last[p] = cycle;
        advert_msgs[p]++;
        advert_sends[p][j]++;
        advert_count[p][j] += int'(in_crd_count[CRD_COUNT_BITS*p+:CRD_COUNT_BITS]);
      end
    end
end

task automatic up_watch_arm();
  for (int p = 0; p < RADIX; p++) begin
    low_cycle[p] = 0;
    rise_cycle[p] = 0;
    early_msgs[p] = 0;
    early_first[p] = 0;
    advert_msgs[p] = 0;
    advert_first[p] = 0;
    advert_last[p] = 0;
    old_flits_after[p] = 0;
    early_out_flits[p] = 0;
    early_enable_cycles[p] = 0;
    for (int j = 0; j <= VCS; j++) begin
      advert_sends[p][j] = 0;
      advert_count[p][j] = 0;
    end
  end
  up_seen_low = '0;
  up_seen_rise = '0;
  up_watch_on = 1;
endtask

// Reset for reset_cycles edges while every link is up. The link
// layer keeps each link up until fall_after cycles after rvr_link_en falls.
// The small delays keep the hold change clear of the link model's own edge.
task automatic reset_links_up(int reset_cycles, int fall_after);
  up_watch_on = 0;
  link_en_hold = '1;
  @(posedge clk);
  #0.3 rst_n = 0;
  assert_cycle = cycle;
  fork
    begin
      if (fall_after > 1) begin
        repeat (fall_after - 1) @(posedge clk);
        #0.2;
      end
      link_en_hold = '0;
    end
  join_none
  sb.on_reset();
  model.reset();
  irq_enable_shadow = 0;
  for (int q = 0; q < RADIX; q++) port_ctl(q).excess_sent = 0;
  repeat (reset_cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  release_cycle = cycle;
  up_watch_arm();
  tb_note($sformatf("reset asserted in cycle %0d, released in cycle %0d", assert_cycle, release_cycle));
  ut.rd_expect(REG_ID, ID_VALUE, '1, "first access after reset");
endtask

// PORT_STATUS and PORT_RCF of every port, with the link pin of the read
task automatic status_after_release();
  for (int p = 0; p < RADIX; p++) begin
    ut.rd(ut.port_reg(p, PREG_STATUS), status_after[p]);
    status_link_pin[p] = link_up[p];
    ut.rd(ut.port_reg(p, PREG_RCF), rcf_after[p]);
  end
endtask

// Two class 1 packets on one VC of input src to a group with no table entry,
// the first one started OLD_SESSION_LEAD flits before the reset, so that the
// rest of it and all of the second one reach the router after the release
// while the link is still up. They are contained before the reset, so no
// output holds a part of them when it hits.
task automatic old_session_start(int src);
  rvr_link_ctl c = port_ctl(src);
  bit [19:0] dest = make_dest((OWN_GROUP + 600) % GROUPS, 0, 0);
  longint unsigned start = c.tx_flits;
  c.send(sb.make(src, LEVELS, 1, MAX_PKT, dest, 32'h0));
  c.send(sb.make(src, LEVELS, 1, MAX_PKT, dest, 32'h0));
  for (int i = 0; i < 200 && c.tx_flits < start + OLD_SESSION_LEAD; i++) @(posedge clk);
  if (c.tx_flits < start + OLD_SESSION_LEAD)
    tb_error($sformatf("reset_link_up: port %0d sent %0d flits of the old session before the reset, %0d wanted",
                       src, c.tx_flits - start, OLD_SESSION_LEAD));
endtask

// No credit message from the release until the link is seen low
task automatic early_check(string what);
  for (int p = 0; p < RADIX; p++) begin
    if (!up_seen_low[p]) begin
      tb_error($sformatf("reset_link_up %s: link of port %0d never seen low after the reset", what, p));
      continue;
    end
    if (early_msgs[p] != 0)
      tb_error($sformatf("reset_link_up %s: input %0d sent %0d credit messages from cycle %0d after the release, its link still up until cycle %0d",
                         what, p, early_msgs[p], early_first[p] - release_cycle - 1,
                         low_cycle[p] - release_cycle - 1));
    if (early_out_flits[p] != 0)
      tb_error($sformatf("reset_link_up %s: output %0d sent %0d flits before its link was seen low",
                         what, p, early_out_flits[p]));
    if (early_enable_cycles[p] != 0)
      tb_error($sformatf("reset_link_up %s: rvr_link_en of port %0d high in %0d cycles before the second cycle after its link was seen low",
                         what, p, early_enable_cycles[p]));
    if (status_after[p][2:0] != 3'b000 || rcf_after[p][29:16] != '0)
      tb_error($sformatf("reset_link_up %s: port %0d reads PORT_STATUS %h and PORT_RCF %h after the release, rvr_link_up %0d",
                         what, p, status_after[p], rcf_after[p], status_link_pin[p]));
  end
endtask

// No link event, link or peer interrupt and no credit excess from a link that
// stayed up through the reset, and the credit message sent to port
// PEER_PORT in that time was ignored
task automatic quiet_check(string what, bit peer_message);
  logic [31:0] data;
  longint unsigned excess;
  rvr_link_ctl peer = port_ctl(PEER_PORT);
  ut.rd(REG_LINK_EVENT0, data);
  if (data != '0) tb_error($sformatf("reset_link_up %s: LINK_EVENT0 reads %h", what, data));
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_LINK_CHANGE] || data[IRQ_PEER_MISS] || data[IRQ_CRD_EXCESS])
    tb_error($sformatf("reset_link_up %s: IRQ_STATUS reads %h", what, data));
  ut.rd(REG_CRD_EXCESS0, data);
  ut.read_cnt(PEER_PORT, 8 * EVT_CRD_EXCESS, excess);
  if (data != '0 || excess != 0)
    tb_error($sformatf("reset_link_up %s: CRD_EXCESS0 reads %h and CRD_EXCESS of port %0d %0d", what,
                       data, PEER_PORT, excess));
  if (peer_message && peer.excess_sent != 1)
    tb_error($sformatf("reset_link_up %s: the link model of port %0d sent %0d credit messages after the release, one wanted",
                       what, PEER_PORT, peer.excess_sent));
  peer.excess_sent = 0;
endtask

// Exactly one advertisement round of the whole buffer after the rise
task automatic advert_check(string what);
  foreach (active_ports[k]) begin
    int p = active_ports[k];
    int pools = VCS + 1;
    for (int j = 0; j <= VCS; j++) begin
      int full = j < VCS ? MAX_PKT : BUF_FLITS - VCS * MAX_PKT;
      if (advert_sends[p][j] != 1 || advert_count[p][j] != full)
        tb_error($sformatf("reset_link_up %s: input %0d pool %0d sent %0d messages with %0d credits after the rise, one with %0d expected",
                           what, p, j, advert_sends[p][j], advert_count[p][j], full));
    end
    if (advert_msgs[p] != pools || advert_last[p] - advert_first[p] != longint'(pools - 1))
      tb_error($sformatf("reset_link_up %s: input %0d sent %0d messages in cycles %0d to %0d after the rise, %0d in consecutive cycles expected",
                         what, p, advert_msgs[p], advert_first[p] - rise_cycle[p],
                         advert_last[p] - rise_cycle[p], pools));
  end
endtask

task automatic reset_round(reset_round_t r);
  string what = $sformatf("(%0d-cycle reset, link low %0d cycles after link enable)", r.reset_cycles,
                          r.fall_after);
  int src = term_ports[0];
  bit peer_message = r.fall_after >= 40 && !r.early_enable;
  rvr_link_ctl peer = port_ctl(PEER_PORT);
  longint unsigned got[EVT_CODES];
  longint unsigned flit_in;
  longint unsigned pkt_in;
  calm_links();
  wait_idle();
  wait_links();

  if (r.old_session) begin
    what = {what, " with old session flits"};
    old_session_start(src);
  end
  if (r.early_enable) what = {what, " and link enable set while it is up"};
  reset_links_up(r.reset_cycles, r.fall_after);

  // a reserved credit message for VC 0 while the link is still up
  if (peer_message) begin
    peer.excess_vc = 0;
    peer.excess_pool = POOL_RESERVED;
    peer.excess_count = MAX_PKT;
    peer.excess_req = 1;
    repeat (2) @(posedge clk);
  end
  status_after_release();

  // Software brings the router up while the links are still up, so link
  // enable is set long before they fall.
  if (r.early_enable) begin
    setup(0);
    if (link_up != '1) tb_error($sformatf("reset_link_up %s: links %b fell before link enable was set", what, link_up));
    for (int p = 0; p < RADIX; p++) wait_link_state(p, 0);
    wait_links();
    early_check(what);
  end else begin
    for (int p = 0; p < RADIX; p++) wait_link_state(p, 0);
    repeat (8) @(posedge clk);
    early_check(what);
    quiet_check(what, peer_message);
  end

  // the watch samples the pins ahead of the edge that changes them
  for (int p = 0; p < RADIX; p++)
    $display("reset_link_up %s: port %0d link low from %0d cycles after reset assertion, %0d after release, %0d credit messages and %0d flits arriving before, PORT_STATUS %h after the release with rvr_link_up %0d",
             what, p, low_cycle[p] - assert_cycle - 1, low_cycle[p] - release_cycle - 1,
             early_msgs[p], old_flits_after[p], status_after[p], status_link_pin[p]);

  // Flits of the old session that arrive before the link is seen low count
  // in no counter. The scoreboard forgets them with the reset.
  if (r.old_session) begin
    ut.read_cnt(src, OFS_FLIT_IN, flit_in);
    ut.read_cnt(src, OFS_PKT_IN, pkt_in);
    for (int e = 1; e < EVT_CODES; e++) ut.read_cnt(src, 8 * e, got[e]);
    $display("reset_link_up %s: %0d flits arrived at input %0d after the release, which counted FLIT_IN %0d, PKT_IN %0d, FRAMING %0d, DROP_NOROUTE %0d",
             what, old_flits_after[src], src, flit_in, pkt_in, got[EVT_FRAMING], got[EVT_DROP_NOROUTE]);
    if (old_flits_after[src] == 0)
      tb_error($sformatf("reset_link_up %s: no flit of the old session arrived after the release", what));
    if (flit_in != 0 || pkt_in != 0)
      tb_error($sformatf("reset_link_up %s: input %0d counted FLIT_IN %0d and PKT_IN %0d", what, src,
                         flit_in, pkt_in));
    for (int e = 1; e < EVT_CODES; e++)
      if (got[e] != 0)
        tb_error($sformatf("reset_link_up %s: input %0d counted event %0d %0d times", what, src, e,
                           got[e]));
    for (int p = 0; p < RADIX; p++) pin_flit_in[p] = 0;
    for (int p = 0; p < RADIX; p++) pin_pkt_in[p] = 0;
    sb.on_reset();
  end

  // bring-up: the new session advertises once
  if (!r.early_enable) setup(0);
  repeat (ADVERT_SETTLE) @(posedge clk);
  up_watch_on = 0;
  advert_check(what);

  inject_random(RESET_TRAFFIC);
  wait_idle();
endtask

// Resets of one and of several cycles, with every link up and idle, whose
// link layer takes each link low 1, 12 or 40 cycles after rvr_link_en falls.
// Two rounds reset while a packet of the old session is in flight, and in the
// last one the links stay up until software has set link enable again.
// +RESET_ROUND=n runs round n alone.
task automatic test_reset_link_up();
  reset_round_t rounds[$];
  int only = -1;
  void'($value$plusargs("RESET_ROUND=%d", only));
  rounds.push_back('{1, 12, 0, 0});
  rounds.push_back('{1, 1, 0, 0});
  rounds.push_back('{1, 40, 0, 0});
  rounds.push_back('{LONG_RESET, 1, 0, 0});
  rounds.push_back('{LONG_RESET, 12, 0, 0});
  rounds.push_back('{LONG_RESET, 40, 0, 0});
  rounds.push_back('{1, 40, 1, 0});
  rounds.push_back('{LONG_RESET, 40, 1, 0});
  rounds.push_back('{1, LATE_FALL, 0, 1});
  foreach (rounds[i]) if (only < 0 || only == i) reset_round(rounds[i]);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit reset_test_known(string test);
  return test == "reset_link_up";
endfunction

function automatic int reset_test_id(string test);
  case (test)
    "reset_link_up": return 45;
    default: return 0;
  endcase
endfunction

initial begin
  wait (ctrl_request == 45);
  test_reset_link_up();
  ctrl_finished++;
end
