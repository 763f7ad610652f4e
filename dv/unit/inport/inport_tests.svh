// Test cases of the input port testbench, included in tb_inport

// one header at an idle input, then every class and length
task automatic test_smoke();
  int id;
  start();
  id = new_packet(0, 1, OWN_GROUP, OWN_ROUTER, 4, 1, 32'd0, MODE_NORMAL);
  drain("latency");
  // the pins carry the flit from the edge of inject_cycle, and the sink samples the
  // row lane one edge after it is registered
  if (first_row_cycle[id] - pkts[id].inject_cycle - 1 != 6)
    fail($sformatf(
         "zero-load latency %0d edges, expected 6", first_row_cycle[id] - pkts[id].inject_cycle - 1
         ));
  else $display("zero-load latency: 6 edges from the pins to inp_row_*_s6");
  for (int len = 1; len <= MAX_PKT; len++) begin
    for (int cls = 0; cls < 4; cls++) void'(random_packet((len + cls) % VCS, cls));
  end
  expect_modes();
  finish_test("smoke");
endtask

// random traffic with row backpressure and link credit delay
task automatic test_random(int packets);
  start();
  fork
    begin
      while (1) begin
        wait_cycles($urandom_range(5, 60));
        tile_hold = TILE_DIM'($urandom_range(0, (1 << TILE_DIM) - 1));
        row_delay = $urandom_range(0, 12);
        send_idle_pct = $urandom_range(0, 40);
      end
    end
  join_none
  crd_delay = $urandom_range(0, 8);
  for (int i = 0; i < packets; i++) begin
    int vc = $urandom_range(0, VCS - 1);
    int cls = $urandom_range(0, 3);
    int id = random_packet(vc, cls);
    int r = $urandom_range(0, 99);
    if (r < 4) pkts[id].mode = MODE_CORRUPT;
    else if (r < 7) pkts[id].mode = MODE_STOMP;
    if (i % 50 == 49) while (vcq[vc].size() >= 4) wait_cycles(1);
  end
  while (!all_sent()) wait_cycles(10);
  disable fork;
  tile_hold = '0;
  send_idle_pct = 0;
  expect_modes();
  finish_test("random");
endtask

function automatic bit all_sent();
  for (int v = 0; v < VCS; v++) if (cur_act[v] || vcq[v].size() > 0) return 0;
  return 1;
endfunction

// stop the row lane until the buffer is nearly full, then read it at a limited rate
task automatic test_bank();
  start();
  tile_hold = '1;
  // short packets, so no pool is left with a fragment too small for the next packet
  for (int i = 0; i < 400; i++) begin
    int id = random_packet(i % VCS, 1 + i % 3);
    pkts[id].len = 1 + i % 3;
    pkts[id].sent_len = pkts[id].len;
    pkts[id].hdr[25:22] = 4'(pkts[id].len);
    pkts[id].crc = packet_crc(id, pkts[id].len, pkts[id].hdr);
  end
  while (BUF_FLITS - free_slots() < BUF_FLITS * 8 / 10 && !all_sent()) wait_cycles(1);
  measure = 1;
  fork
    begin
      while (!all_sent()) begin
        tile_hold = TILE_DIM'($urandom_range(0, (1 << TILE_DIM) - 1));
        wait_cycles($urandom_range(1, 6));
      end
    end
  join
  measure   = 0;
  tile_hold = '0;
  $display(
      "bank conflict: %0d of %0d read cycles lost (%0.2f%%) above 80%% fill, peak fill %0d of %0d",
      lost_cycles, read_cycles, read_cycles ? 100.0 * lost_cycles / read_cycles : 0.0, fill_max,
      BUF_FLITS);
  expect_modes();
  finish_test("bank");
endtask

// a header arrives on a VC whose packet has already started toward the switch
task automatic test_early_hdr();
  int a, b;
  start();
  for (int v = 0; v < 4; v++) begin
    a = new_packet(v, 9, OWN_GROUP, OWN_ROUTER, v, 1, 32'd0, MODE_CUT, 2 + v);
    while (pkts[a].inject_cycle < 0 || cur_act[v]) wait_cycles(1);
    wait_cycles(20);
    if (!dut.u_lists.rd_started_q[0] && !dut.u_lists.rd_started_q[1] && first_row_cycle.exists(
            a
        ) == 0)
      fail($sformatf("packet %0d did not start before the early header", a));
    b = random_packet(v, 1);
    void'(random_packet(v, 2));
  end
  for (int i = 0; i < 100; i++)
    void'(random_packet($urandom_range(0, VCS - 1), $urandom_range(0, 3)));
  expect_modes();
  finish_test("early_hdr");
endtask

// corrupted CRCs at every distance between header launch and tail
task automatic test_crc();
  int drops, stomps;
  start();
  for (int round = 0; round < 40; round++) begin
    send_idle_pct = (round % 8) * 12;
    tile_hold = (round % 3 == 0) ? '1 : '0;
    for (int i = 0; i < 6; i++) begin
      int id = random_packet($urandom_range(0, VCS - 1), $urandom_range(0, 3));
      if (i % 2 == 0) pkts[id].mode = MODE_CORRUPT;
      else if (i == 3) pkts[id].mode = MODE_STOMP;
    end
    wait_cycles($urandom_range(5, 40));
    tile_hold = '0;
    while (!all_sent()) wait_cycles(5);
  end
  send_idle_pct = 0;
  expect_modes();
  finish_test("crc");
  drops  = evt_total(EVT_DROP_CRC);
  stomps = evt_total(EVT_STOMP_CRC);
  $display("CRC outcome: %0d dropped, %0d stomped", drops, stomps);
  if (drops == 0 || stomps == 0) $fatal(1, "CRC test did not reach both outcomes");
endtask

// Forced bank. The buffer is filled to within two slots with the row lane stopped,
// then read at a random rate while the sender refills freed slots with gaps, so three
// banks stay full for long stretches and bursts of writes start right after picks. A
// second fill is then read one row credit at a time while only stray flits arrive.
// They return their credits and are never written, so a read of the last open bank
// must pass them without a hold.
localparam int FORCED_PACKETS = 600;
localparam int FORCED_STRAYS = 40;

task automatic forced_fill(int count);
  tile_hold = '1;
  for (int i = 0; i < count; i++) begin
    int id = random_packet(i % VCS, 1 + i % 3);
    pkts[id].len = 1;
    pkts[id].sent_len = 1;
    pkts[id].hdr[25:22] = 4'd1;
    pkts[id].crc = packet_crc(id, 1, pkts[id].hdr);
  end
  while (free_slots() > 1 && !all_sent()) wait_cycles(1);
endtask

task automatic forced_read(int release_pct);
  while (!all_sent()) begin
    tile_hold = ($urandom_range(0, 99) < release_pct) ? '0 : '1;
    wait_cycles(1);
  end
  tile_hold = '0;
endtask

task automatic test_forced();
  int holds, blocks;
  // no reserved VCs, so strays and packets draw on the same shared credits
  start(12'h000);
  forced_fill(FORCED_PACKETS);
  send_idle_pct = 50;
  forced_read(20);
  send_idle_pct = 0;
  drain("forced");
  holds  = hold_cycles;
  blocks = block_cycles;
  forced_fill(FORCED_PACKETS);
  send_en = 0;
  fork
    begin
      // one row credit of one column now and then, so one slot frees at a time
      for (int i = 0; i < FORCED_STRAYS * 2; i++) begin
        tile_hold = TILE_DIM'(~(1 << (i % TILE_DIM)));
        wait_cycles(1);
        tile_hold = '1;
        wait_cycles(20);
      end
    end
    for (int i = 0; i < FORCED_STRAYS; i++) send_stray(4, 1'b0, 0);
  join
  holds  = hold_cycles - holds;
  blocks = block_cycles - blocks;
  send_en = 1;
  forced_read(20);
  $display(
      "forced bank: %0d cycles held (longest %0d), %0d picks blocked, %0d cycles kept off; with strays %0d cycles three banks full, %0d reads of the last open bank passed, %0d held",
      hold_cycles, hold_longest, block_cycles, keep_off_cycles, stray_forced, blocks, holds);
  expect_modes();
  finish_test("forced");
endtask

// headers that do not fit their pool, with the row lane stopped so no space frees
task automatic test_overflow();
  int id;
  start();
  tile_hold = '1;
  for (int i = 0; i < 60; i++) void'(random_packet(i % VCS, 1 + i % 3));
  wait_cycles(400);
  // a reserved-pool header longer than the VC's free reserved space
  id = new_packet(5, 9, OWN_GROUP, OWN_ROUTER, 1, 1, 32'd0, MODE_OVERFLOW);
  wait_cycles(50);
  // a shared-pool header longer than the free shared space
  id = new_packet(6, 9, OWN_GROUP, OWN_ROUTER, 2, 1, 32'd0, MODE_OVERFLOW);
  wait_cycles(50);
  tile_hold = '0;
  for (int i = 0; i < 50; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes();
  finish_test("overflow");
endtask

// framing faults: early tail, missing tail, stray flits and bad lengths
task automatic send_stray(int vc, bit head, int len);
  bit [511:0] f = raw_flit(9999, 1, 64'd0);
  if (head) f[25:22] = 4'(len);
  while (sh_crd == 0) wait_cycles(1);
  sh_crd--;
  force_data = f;
  force_vc = 4'(vc);
  force_head = head;
  force_tail = 1'b0;
  force_pool = 1'b1;
  force_stomp = 1'b0;
  force_valid = 1;
  while (force_valid) wait_cycles(1);
  expect_evt[EVT_FRAMING]++;
endtask

task automatic test_fill();
  start();
  void'(new_packet(0, 6, OWN_GROUP, OWN_ROUTER, 1, 1, 32'd0, MODE_EARLY_TAIL, 3));
  void'(new_packet(1, 4, OWN_GROUP, OWN_ROUTER, 2, 2, 32'd0, MODE_NOTAIL));
  void'(new_packet(2, 1, OWN_GROUP, OWN_ROUTER, 3, 0, 32'd0, MODE_NOTAIL));
  void'(new_packet(3, 5, OWN_GROUP, OWN_ROUTER, 3, 0, 32'd0, MODE_EARLY_TAIL, 1));
  while (!all_sent()) wait_cycles(2);
  send_stray(4, 1'b0, 0);
  send_stray(5, 1'b1, 0);
  send_stray(6, 1'b1, 12);
  for (int i = 0; i < 40; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes();
  finish_test("fill");
endtask

// link drops with a partial packet on every VC, comes back after 10 cycles
task automatic drop_link(int cycles);
  // stop the sender a cycle first, so no flit is on the pins as the link falls
  send_en = 0;
  wait_cycles(1);
  link_up = 1'b0;
  for (int v = 0; v < VCS; v++) begin
    if (cur_act[v]) begin
      pkts[cur_id[v]].mode = MODE_LINKCUT;
      pkts[cur_id[v]].sent_len = cur_idx[v];
      cur_act[v] = 0;
    end
  end
  wait_cycles(cycles);
  // the link layer trains again only once the port's link_en is back
  while (ses_block) wait_cycles(1);
  link_up = 1'b1;
  send_en = 1;
endtask

task automatic test_link_flap();
  start();
  crd_delay = 0;
  for (int round = 0; round < 3; round++) begin
    for (int v = 0; v < VCS; v++)
    void'(new_packet(v, 9, OWN_GROUP, OWN_ROUTER, v, v / 3, 32'd0, MODE_NORMAL));
    send_idle_pct = 60;
    wait_cycles(40);
    @(posedge clk);
    drop_link(10);
    send_idle_pct = 0;
    while (!all_sent()) wait_cycles(5);
    drain("link flap");
  end
  for (int i = 0; i < 100; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes();
  finish_test("link_flap");
endtask

// credit advertisement at a rising link_up, and a new reserved set
int adv_msgs;
int adv_rsv[VCS];
int adv_sh;
bit adv_watch = 0;
always @(posedge clk) begin
  if (adv_watch && crd_valid) begin
    adv_msgs++;
    if (crd_pool) adv_sh += crd_count;
    else adv_rsv[crd_vc] += crd_count;
  end
end

task automatic test_advert();
  start();
  // buffer empty: one message per reserved VC and one shared
  link_up = 1'b0;
  wait_cycles(5);
  adv_msgs = 0;
  adv_sh   = 0;
  foreach (adv_rsv[v]) adv_rsv[v] = 0;
  adv_watch = 1;
  link_up   = 1'b1;
  wait_cycles(30);
  adv_watch = 0;
  if (adv_msgs != VCS + 1) fail($sformatf("advertisement took %0d messages", adv_msgs));
  foreach (adv_rsv[v])
    if (adv_rsv[v] != MAX_PKT) fail($sformatf("VC %0d advertised %0d", v, adv_rsv[v]));
  if (adv_sh != BUF_FLITS - VCS * MAX_PKT) fail($sformatf("shared advertised %0d", adv_sh));

  // packets held in the buffer count as used
  tile_hold = '1;
  for (int i = 0; i < 30; i++) void'(random_packet(i % VCS, 1 + i % 3));
  // Whether 30 random packets fit beside held row pools depends on the row pools'
  // shared space, so the test also goes on once the sender has stopped for 200 cycles.
  while (!all_sent() && cyc - last_progress < 200) wait_cycles(5);
  wait_cycles(30);
  drop_link(6);
  tile_hold = '0;
  drain("advert");
  check_conservation();

  // a new reserved set takes effect at a rising link_up with the buffer empty
  rsv_vc = 12'h00f;
  drop_link(6);
  wait_cycles(30);
  if (dut.u_credit.crd_rsv_set_q != 12'h00f) fail("reserved set not taken");
  for (int i = 0; i < 80; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes();
  finish_test("advert");
endtask

// a packet that arrived over a local hop may only take the global port of its entry
task automatic test_localhop();
  bit [31:0] rw = '0;
  start();
  rw[2] = 1'b1;
  rw[18:15] = 4'd1;
  for (int i = 0; i < 40; i++) begin
    int id = new_packet(i % VCS, 1 + i % MAX_PKT, 3 + 4 * (i % 3), i % 32, i % 32, i % 4, rw,
                        MODE_NORMAL);
  end
  expect_modes();
  finish_test("localhop");
  foreach (pkts[i])
    if (pkts[i].delivered_port != 2)
      fail($sformatf("packet %0d left on port %0d", i, pkts[i].delivered_port));
  if (errors != 0) $fatal(1, "FAIL localhop");
endtask

// class 0 order through a re-route: the head's output becomes unusable while it waits
task automatic test_reroute();
  int a, c, port;
  start();
  tile_hold = '1;
  for (int i = 0; i < 5; i++) void'(new_packet(0, 5, 1, 0, 0, 0, 32'd0, MODE_NORMAL));
  for (int i = 0; i < 3; i++) void'(new_packet(4, 4, 1, 0, 0, 1, 32'd0, MODE_NORMAL));
  wait_cycles(200);
  a = new_packet(0, 3, 1, 0, 0, 0, 32'd0, MODE_NORMAL);
  c = new_packet(0, 2, 1, 0, 0, 0, 32'd0, MODE_NORMAL);
  wait_cycles(100);
  port = pkts[0].delivered_port;
  if (port < 0) port = 2;
  usable[port] = 1'b0;
  version = version + 1;
  wait_cycles(5);
  tile_hold = '0;
  drain("reroute");
  if (!pkts[a].delivered || !pkts[c].delivered) fail("packet A or C did not leave");
  else if (first_row_cycle[a] > first_row_cycle[c]) fail("packet C left before packet A");
  if (evt_total(EVT_REROUTE) == 0) fail("no re-route counted");
  $display("re-routes counted: %0d", evt_total(EVT_REROUTE));
  usable[port] = 1'b1;
  version = version + 1;
  for (int i = 0; i < 60; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes();
  finish_test("reroute");
endtask

// reset in the middle of traffic, then traffic again
task automatic test_reset();
  start();
  for (int i = 0; i < 200; i++) void'(random_packet(i % VCS, i % 4));
  wait_cycles(300);
  rst_n   = 1'b0;
  link_up = 1'b0;
  foreach (pkts[i]) pkts[i].inject_cycle = -1;
  reset_models();
  wait_cycles(3);
  foreach (evt_ing[e]) begin
    evt_ing[e] = 0;
    evt_rd[e]  = 0;
  end
  rst_n = 1'b1;
  while (!init_done) wait_cycles(1);

  // No route lookup may start out of reset. Either bank is opened in turn, so a
  // lookup of the header left in the route stage would raise a re-stamp event.
  for (int b = 0; b < 2; b++) begin
    int events;
    bank_state = (b == 0) ? BANKS_OPEN1 : BANKS_OPEN0;
    wait_cycles(2);
    rst_n = 1'b0;
    wait_cycles(3);
    events = rte_evt_count;
    rst_n  = 1'b1;
    wait_cycles(10);
    if (rte_evt_count != events)
      fail($sformatf(
           "%0d route events after reset with bank state %b", rte_evt_count - events, bank_state));
  end
  bank_state = BANKS_RESET;
  while (!init_done) wait_cycles(1);

  load_tables();
  link_up = 1'b1;
  for (int i = 0; i < 200; i++) void'(random_packet(i % VCS, i % 4));
  foreach (pkts[i]) if (i < 200) pkts[i].mode = MODE_NORMAL;
  expect_modes_from(200);
  finish_test("reset");
endtask

// Reset while the link stays up: the link belongs to a session from before the reset,
// so the input takes in none of its flits and returns no credit until the link has
// been low. The next rise advertises the whole buffer once.
task automatic force_flit(int vc, bit head, int len);
  bit [511:0] f = raw_flit(9999, 1, 64'd0);
  if (head) f[25:22] = 4'(len);
  force_data = f;
  force_vc = 4'(vc);
  force_head = head;
  force_tail = 1'b0;
  force_pool = 1'b1;
  force_stomp = 1'b0;
  force_valid = 1;
  while (force_valid) wait_cycles(1);
endtask

bit old_watch = 0;
int old_lookups;
always @(posedge clk) if (old_watch && dut.inp_rte_valid_s1) old_lookups++;

task automatic test_reset_up();
  int first;
  start();
  for (int i = 0; i < 100; i++) void'(random_packet(i % VCS, i % 4));
  wait_cycles(150);
  rst_n = 1'b0;
  foreach (pkts[i]) pkts[i].inject_cycle = -1;
  reset_models();
  wait_cycles(3);
  foreach (evt_ing[e]) begin
    evt_ing[e] = 0;
    evt_rd[e]  = 0;
  end
  adv_msgs = 0;
  adv_sh   = 0;
  foreach (adv_rsv[v]) adv_rsv[v] = 0;
  adv_watch = 1;
  old_lookups = 0;
  old_watch = 1;
  rst_n = 1'b1;

  // the rest of an old packet and a new header, as the far end still sends them
  force_flit(2, 1'b0, 0);
  force_flit(2, 1'b0, 0);
  force_flit(5, 1'b1, 3);
  force_flit(5, 1'b0, 0);
  wait_cycles(40);
  old_watch = 0;
  if (adv_msgs != 0) fail($sformatf("%0d credit messages on the link left up through reset", adv_msgs));
  if (dut.u_credit.crd_alloc_total != 0)
    fail($sformatf("%0d flits allocated from the old session", dut.u_credit.crd_alloc_total));
  for (int e = 1; e < EVT_CODES; e++)
    if (evt_total(e) != 0) fail($sformatf("event %0d counted %0d times from the old session", e, evt_total(e)));
  if (old_lookups != 0) fail($sformatf("%0d route lookups from the old session", old_lookups));

  // the link falls and comes back: one whole advertisement
  link_up = 1'b0;
  wait_cycles(5);
  link_up = 1'b1;
  wait_cycles(30);
  adv_watch = 0;
  if (adv_msgs != VCS + 1) fail($sformatf("advertisement took %0d messages", adv_msgs));
  foreach (adv_rsv[v])
    if (adv_rsv[v] != MAX_PKT) fail($sformatf("VC %0d advertised %0d", v, adv_rsv[v]));
  if (adv_sh != BUF_FLITS - VCS * MAX_PKT) fail($sformatf("shared advertised %0d", adv_sh));

  while (!init_done) wait_cycles(1);
  load_tables();
  first = pkts.size();
  for (int i = 0; i < 100; i++) void'(random_packet(i % VCS, i % 4));
  expect_modes_from(first);
  finish_test("reset_up");
endtask

function automatic void expect_modes_from(int first);
  foreach (pkts[i]) begin
    int reason;
    if (i < first) continue;
    void'(legal_ports(pkts[i].hdr, '1, reason, bank_of(i)));
    if (reason != 0) expect_evt[reason]++;
  end
endfunction

// One flow of back-to-back packets from one VC to one output, for every length and
// for an unordered and the ordered class. The row lane must carry one flit per cycle
// from the header of the fifth packet to the tail of the last.
localparam int RATE_PACKETS = 40;
localparam int RATE_SKIP = 4;

task automatic test_rate();
  int ids[$];
  int flits, cycles;
  start();
  crd_delay = 0;
  row_delay = 0;
  for (int cls = 0; cls < 2; cls++) begin
    for (int len = 1; len <= MAX_PKT; len++) begin
      ids.delete();
      for (int i = 0; i < RATE_PACKETS; i++)
        ids.push_back(new_packet(3, len, OWN_GROUP, OWN_ROUTER, 2, 1 - cls, 32'd0, MODE_NORMAL));
      drain("rate");
      flits  = (RATE_PACKETS - RATE_SKIP) * len;
      cycles = last_row_cycle[ids[RATE_PACKETS-1]] - first_row_cycle[ids[RATE_SKIP]] + 1;
      $display("single flow: class %0d length %0d, %0d flits in %0d cycles (%0.3f per cycle)",
               1 - cls, len, flits, cycles, real'(flits) / cycles);
      if (cycles != flits)
        fail($sformatf("single flow of length %0d class %0d left gaps on the row lane", len,
                       1 - cls));
    end
  end
  expect_modes();
  finish_test("rate");
endtask

// Class 0 tags through a wrap of the 8-bit route version. P waits behind Q, whose tag
// differs, while the version moves on by 256, and H arrives with P's 8-bit version.
// H must not enter the switch while P is in it. The second half wraps the version
// while the older packet is already in the switch.
task automatic c0_packet(output int id, input int vc);
  id = new_packet(vc, 2, OWN_GROUP, OWN_ROUTER, 1, 0, 32'd0, MODE_NORMAL);
endtask

task automatic step_version(int steps);
  for (int k = 0; k < steps; k++) begin
    version = version + 1;
    wait_cycles(1);
  end
  wait_cycles(5);
endtask

task automatic test_version_wrap();
  int q, p, h, a, b;
  start();
  dep_hold = 1;
  c0_packet(q, 0);
  while (!pkts[q].delivered) wait_cycles(1);
  step_version(1);
  c0_packet(p, 0);
  wait_cycles(60);
  if (first_row_cycle.exists(p)) fail("P entered the switch beside an older tag");
  step_version(256);
  c0_packet(h, 0);
  wait_cycles(60);
  dep_budget = 1;
  dep_hold   = 0;
  while (!pkts[p].delivered) wait_cycles(1);
  wait_cycles(60);
  if (first_row_cycle.exists(h)) fail("H entered the switch while P was in it");
  dep_budget = -1;
  drain("version wrap before launch");
  if (!pkts[h].delivered || first_row_cycle[h] <= dep_cycle[p])
    fail("H did not wait for the departure of P");

  dep_hold = 1;
  c0_packet(a, 0);
  while (!pkts[a].delivered) wait_cycles(1);
  step_version(256);
  c0_packet(b, 0);
  wait_cycles(60);
  if (first_row_cycle.exists(b)) fail("B entered the switch while A was in it");
  dep_hold = 0;
  drain("version wrap after launch");
  if (!pkts[b].delivered || first_row_cycle[b] <= dep_cycle[a])
    fail("B did not wait for the departure of A");
  $display("version wrap: H waited for P, B waited for A");
  expect_modes();
  finish_test("version_wrap");
endtask

// Remap fence at the next router (design review D5 and C3). Two class 0 packets of
// VC 3 are in the switch when F arrives on VC 5 with fence VC 3, and a third arrives
// after F. F must stay out of the switch until the first two have gone, and must not
// wait for the third. A second fenced packet must not wait for a VC 3 packet that is
// dropped at this input.
localparam int FENCE_VC = 3;
localparam int FENCED_VC = 5;

task automatic test_remap_fence();
  int a1, a2, a3, f, d, a4, g, p0, f2, p2;
  bit [31:0] rw = '0;
  bit [31:0] rw_back = '0;
  start();
  rw[25] = 1'b1;
  rw[29:26] = 4'(FENCE_VC);
  rw_back[25] = 1'b1;
  rw_back[29:26] = 4'(FENCED_VC);
  dep_hold = 1;
  c0_packet(a1, FENCE_VC);
  c0_packet(a2, FENCE_VC);
  while (!pkts[a1].delivered || !pkts[a2].delivered) wait_cycles(1);
  f = new_packet(FENCED_VC, 1, OWN_GROUP, OWN_ROUTER, 2, 0, rw, MODE_NORMAL);
  while (pkts[f].inject_cycle < 0) wait_cycles(1);
  c0_packet(a3, FENCE_VC);
  while (!pkts[a3].delivered) wait_cycles(1);
  wait_cycles(60);
  if (first_row_cycle.exists(f)) fail("F entered the switch before any VC 3 packet had gone");
  dep_budget = 1;
  dep_hold   = 0;
  wait_cycles(60);
  if (first_row_cycle.exists(f)) fail("F entered the switch with one older VC 3 packet left");
  dep_budget = 1;
  for (int k = 0; k < 100 && !first_row_cycle.exists(f); k++) wait_cycles(1);
  if (!first_row_cycle.exists(f)) fail("F still waits after both older VC 3 packets had gone");
  else if (first_row_cycle[f] <= dep_cycle[a2]) fail("F left before the departure of a2");
  if (dep_cycle.exists(a3)) fail("the notice of a3 was let through");
  dep_budget = -1;
  drain("remap fence");

  // a dropped VC 3 packet counts as gone
  dep_hold = 1;
  d = new_packet(FENCE_VC, 2, 2, 0, 1, 0, 32'd0, MODE_NORMAL);
  c0_packet(a4, FENCE_VC);
  while (!pkts[a4].delivered) wait_cycles(1);
  g = new_packet(FENCED_VC, 1, OWN_GROUP, OWN_ROUTER, 2, 0, rw, MODE_NORMAL);
  wait_cycles(60);
  if (first_row_cycle.exists(g)) fail("G entered the switch before a4 had gone");
  dep_hold = 0;
  drain("remap fence with a drop");
  if (!pkts[g].delivered || first_row_cycle[g] <= dep_cycle[a4])
    fail("G did not wait for the departure of a4");

  // design review O2: a later VC 3 packet dropped at the input must not count for
  // an older one that is still in the switch
  dep_hold = 1;
  c0_packet(p0, FENCE_VC);
  while (!pkts[p0].delivered) wait_cycles(1);
  f2 = new_packet(FENCED_VC, 1, OWN_GROUP, OWN_ROUTER, 2, 0, rw, MODE_NORMAL);
  while (pkts[f2].inject_cycle < 0) wait_cycles(1);
  p2 = new_packet(FENCE_VC, 2, OWN_GROUP, OWN_ROUTER, 1, 0, rw_back, MODE_CORRUPT);
  while (pkts[p2].inject_cycle < 0) wait_cycles(1);
  wait_cycles(60);
  if (first_row_cycle.exists(f2)) fail("fenced packet entered while p0 was in the switch");
  dep_hold = 0;
  drain("remap fence with a later drop");
  if (!pkts[f2].delivered || first_row_cycle[f2] <= dep_cycle[p0])
    fail("fenced packet did not wait for the departure of p0");
  $display("remap fence: F left %0d cycles after the second notice, G after a4, and a later drop did not count",
           first_row_cycle[f] - dep_cycle[a2]);
  expect_modes();
  finish_test("remap_fence");
endtask

// Re-route rate. Fillers first use up every row pool credit of column 1, so the
// 48 one-flit packets that follow (every VC, every class) stay at the input toward
// one port of that column. The port then becomes unusable and every waiting packet
// is routed again to the other port of the column, which holds it as well. The
// figure is the time from the mask change to the last re-route result. The engine
// takes one head every second cycle while no header arrives, so 48 re-routes must
// be done within 2 * 48 cycles plus the route pipeline.
localparam int RR_PACKETS = 48;
localparam int RR_BOUND = 2 * RR_PACKETS + 8;

int rr_last_cycle = 0;
always @(posedge clk) if (rst_n && dut.trk_done && dut.trk_reroute_s3) rr_last_cycle <= cyc;

task automatic rr_filler(int vc, int len);
  int id = new_packet(vc, len, OWN_GROUP, 1, 0, 1, 32'd0, MODE_NORMAL);
  while (!pkts[id].delivered) wait_cycles(1);
endtask

task automatic test_reroute_rate();
  int change, events, port, done;
  start();
  tile_hold = '1;
  for (int v = 0; v < VCS; v++) rr_filler(v, ROW_RSV);
  rr_filler(0, ROW_SHARED / 2);
  rr_filler(1, ROW_SHARED / 2);
  for (int i = 0; i < RR_PACKETS; i++)
    void'(new_packet(i % VCS, 1, OWN_GROUP, 0, 0, (i / VCS) % 4, 32'd0, MODE_NORMAL));
  while (!all_sent()) wait_cycles(1);
  wait_cycles(30);
  for (int i = pkts.size() - RR_PACKETS; i < pkts.size(); i++)
    if (first_row_cycle.exists(i)) fail($sformatf("packet %0d left with the row credits held", i));
  events = evt_total(EVT_REROUTE);
  port = dut.u_lists.hd_port_q[VCS*TILE_DIM];
  usable[port] = 1'b0;
  version = version + 1;
  change = cyc;
  wait_cycles(400);
  done = evt_total(EVT_REROUTE) - events;
  $display("re-route rate: %0d re-routes, the last %0d cycles after the mask change", done,
           rr_last_cycle - change);
  if (done != RR_PACKETS) fail($sformatf("%0d re-routes, expected %0d", done, RR_PACKETS));
  else if (rr_last_cycle - change > RR_BOUND)
    fail($sformatf("re-routes took %0d cycles, more than %0d", rr_last_cycle - change, RR_BOUND));
  tile_hold = '0;
  drain("reroute rate");
  usable[port] = 1'b1;
  version = version + 1;
  expect_modes();
  finish_test("reroute_rate");
endtask

// Class 0 session fence. Three class 0 packets of VC 0 are in the switch with their
// departures held when the link goes down and up. Class 0 packets of the new session
// on any VC wait until all three have gone, class 1 does not wait, and a second
// session opened while the first is pending waits for the first session's packets too.
task automatic test_session();
  int old[3];
  int n1, n2, n3, c1;
  start();
  dep_hold = 1;
  for (int k = 0; k < 3; k++) c0_packet(old[k], 0);
  for (int k = 0; k < 3; k++) while (!pkts[old[k]].delivered) wait_cycles(1);
  drop_link(10);
  wait_cycles(4);
  n1 = new_packet(5, 1, OWN_GROUP, OWN_ROUTER, 2, 0, 32'd0, MODE_NORMAL);
  n2 = new_packet(0, 2, OWN_GROUP, OWN_ROUTER, 1, 0, 32'd0, MODE_NORMAL);
  c1 = new_packet(6, 1, OWN_GROUP, OWN_ROUTER, 3, 1, 32'd0, MODE_NORMAL);
  wait_cycles(60);
  if (!pkts[c1].delivered) fail("class 1 packet held by the session fence");
  if (first_row_cycle.exists(n1) || first_row_cycle.exists(n2))
    fail("class 0 packet of the new session entered before the old ones had gone");

  // a second session while the first is pending
  drop_link(10);
  wait_cycles(4);
  n3 = new_packet(7, 1, OWN_GROUP, OWN_ROUTER, 0, 0, 32'd0, MODE_NORMAL);
  wait_cycles(40);
  if (first_row_cycle.exists(n3)) fail("second session entered at once");

  // two of the three old packets go: still held
  dep_budget = 2;
  dep_hold   = 0;
  wait_cycles(60);
  if (first_row_cycle.exists(n1) || first_row_cycle.exists(n2) || first_row_cycle.exists(n3))
    fail("new session entered with one old packet left");
  dep_hold = 1;
  dep_budget = 1;
  dep_hold = 0;
  for (int k = 0; k < 200 && !(first_row_cycle.exists(n1) && first_row_cycle.exists(n2)); k++)
    wait_cycles(1);
  if (!first_row_cycle.exists(n1) || !first_row_cycle.exists(n2))
    fail("first session still held after every old packet had gone");
  else if (first_row_cycle[n1] <= dep_cycle[old[2]] && first_row_cycle[n1] <= dep_cycle[old[1]])
    fail("first session entered before the last old departure");
  wait_cycles(30);
  if (first_row_cycle.exists(n3)) fail("second session entered before the first had gone");
  dep_budget = -1;
  drain("session fence");
  if (!pkts[n3].delivered) fail("second session never entered");
  else if (first_row_cycle[n3] <= dep_cycle[n1] || first_row_cycle[n3] <= dep_cycle[n2])
    fail("second session entered before the first session's packets had gone");
  $display("session fence: first session entered %0d cycles after the last old departure",
           first_row_cycle[n1] - dep_cycle[old[2]]);
  expect_modes();
  finish_test("session");
endtask

// Six link drops within one drain of held class 0 packets. The fifth and the sixth
// fall with four sessions pending, so the port must keep link_en low until the
// oldest of them opens, and every session's packet may enter only after the packets
// of the sessions before it have gone.
task automatic session_rise(output int id, input int vc);
  drop_link(10);
  wait_cycles(4);
  id = new_packet(vc, 1, OWN_GROUP, OWN_ROUTER, 2, 0, 32'd0, MODE_NORMAL);
endtask

// Takes the link down with four sessions pending and checks that link_en stays low.
task automatic expect_block(string what);
  if (dut.u_session.ses_pending_q != 3'd4)
    fail($sformatf("%s: %0d sessions pending, expected four", what, dut.u_session.ses_pending_q));
  send_en = 0;
  wait_cycles(1);
  link_up = 1'b0;
  wait_cycles(3);
  for (int k = 0; k < 60; k++) begin
    if (!ses_block) fail($sformatf("%s: link_en back with four sessions pending", what));
    wait_cycles(1);
  end
endtask

task automatic test_session_full();
  int old[3];
  int s[6];
  int block_end;
  start();
  dep_hold = 1;
  for (int k = 0; k < 3; k++) c0_packet(old[k], 0);
  for (int k = 0; k < 3; k++) while (!pkts[old[k]].delivered) wait_cycles(1);
  for (int k = 0; k < 4; k++) begin
    session_rise(s[k], 1 + k);
    while (pkts[s[k]].inject_cycle < 0) wait_cycles(1);
  end

  // fifth drop: the three old packets go, session 1 opens and link_en returns
  expect_block("fifth drop");
  dep_budget = 3;
  dep_hold   = 0;
  for (int k = 0; k < 200 && ses_block; k++) wait_cycles(1);
  if (ses_block) fail("link_en still low after the oldest session opened");
  block_end = cyc;
  link_up = 1'b1;
  send_en = 1;
  wait_cycles(4);
  s[4] = new_packet(5, 1, OWN_GROUP, OWN_ROUTER, 2, 0, 32'd0, MODE_NORMAL);
  while (pkts[s[4]].inject_cycle < 0) wait_cycles(1);
  for (int k = 0; k < 200 && !first_row_cycle.exists(s[0]); k++) wait_cycles(1);
  if (!first_row_cycle.exists(s[0])) fail("first session never entered");
  wait_cycles(20);

  // sixth drop while sessions 2 to 5 are pending
  expect_block("sixth drop");
  dep_budget = -1;
  while (ses_block) wait_cycles(1);
  link_up = 1'b1;
  send_en = 1;
  wait_cycles(4);
  s[5] = new_packet(6, 1, OWN_GROUP, OWN_ROUTER, 2, 0, 32'd0, MODE_NORMAL);
  drain("session queue full");
  foreach (s[k]) begin
    if (!pkts[s[k]].delivered || !first_row_cycle.exists(s[k])) begin
      fail($sformatf("session %0d packet not delivered", k + 1));
    end else if (k == 0) begin
      foreach (old[j])
        if (first_row_cycle[s[0]] <= dep_cycle[old[j]])
          fail("session 1 entered before an old packet had gone");
    end else begin
      for (int j = 0; j < k; j++)
        if (first_row_cycle[s[k]] <= dep_cycle[s[j]])
          fail($sformatf("session %0d entered before the packet of session %0d had gone", k + 1,
                         j + 1));
    end
  end
  $display("session queue full: six drops, link_en back %0d cycles after the last old departure",
           block_end - dep_cycle[old[2]]);
  expect_modes();
  finish_test("session_full");
endtask

// Remap fence behind a blocked head. F (VC 5, fence VC 3) waits behind H, whose column
// has no row credits, while 1,100 class 0 packets of VC 3 pass and go. With 11-bit
// counts the difference would have wrapped and F would wait for ever once VC 3 is
// quiet, so F must leave as soon as H does.
localparam int WRAP_PACKETS = 1100;

task automatic test_fence_wrap();
  int a1, h, f, last;
  bit [31:0] rw = '0;
  start();
  rw[25] = 1'b1;
  rw[29:26] = 4'(FENCE_VC);
  dep_hold = 1;
  c0_packet(a1, FENCE_VC);
  while (!pkts[a1].delivered) wait_cycles(1);

  // column 1 out of row credits, reserved and shared
  tile_hold[1] = 1'b1;
  for (int v = 0; v < VCS; v++) rr_filler(v, ROW_RSV);
  rr_filler(0, ROW_SHARED / 2);
  rr_filler(1, ROW_SHARED / 2);
  h = new_packet(FENCED_VC, 1, OWN_GROUP, 1, 0, 0, 32'd0, MODE_NORMAL);
  f = new_packet(FENCED_VC, 1, OWN_GROUP, OWN_ROUTER, 2, 0, rw, MODE_NORMAL);
  while (pkts[f].inject_cycle < 0) wait_cycles(1);
  dep_hold = 0;

  for (int i = 0; i < WRAP_PACKETS; i++) last = new_packet(FENCE_VC, 1, OWN_GROUP, OWN_ROUTER, 1, 0, 32'd0, MODE_NORMAL);
  while (!dep_cycle.exists(last)) wait_cycles(1);
  wait_cycles(20);
  if (first_row_cycle.exists(h) || first_row_cycle.exists(f)) fail("H or F entered without row credits");

  // VC 3 is quiet; H gets its credits and F must follow
  tile_hold[1] = 1'b0;
  for (int k = 0; k < 200 && !first_row_cycle.exists(f); k++) wait_cycles(1);
  if (!first_row_cycle.exists(f)) fail("F held after its fence had opened");
  drain("fence wrap");
  if (pkts[f].delivered && first_row_cycle[f] <= first_row_cycle[h]) fail("F entered before H");
  $display("remap fence behind a blocked head: F left %0d cycles after H, %0d VC %0d packets gone meanwhile",
           first_row_cycle[f] - first_row_cycle[h], WRAP_PACKETS + 1, FENCE_VC);
  expect_modes();
  finish_test("fence_wrap");
endtask

// Classes 0 and 1-3 on one input VC toward one tile column at line rate, 9-flit and
// 5-flit packets in turn. The stand-in tile holds that VC's row queue in the column
// now and then, so one list of the VC stops inside a packet while the other has a
// header ready, and the row lane gate must hold it. The last phase adds traffic of
// the other VCs toward the other column, so that more lists meet at the arbiter.
localparam int MIX_VC = 4;
localparam int MIX_COL = 1;
localparam int MIX_PACKETS = 160;

// list numbers of rvr_inport_lists
localparam int MIX_C0_BASE = VCS * TILE_DIM;
localparam int MIX_LISTS = VCS * (TILE_DIM + 1);
// AGE_T3 of the list arbiter is 16
localparam int MIX_BOUND = 16 + MIX_LISTS - 1;

// Lane gate waits, per VC, column and kind of the waiting list (0 the class 0 list).
// A wait starts when a header is at the head of one list while the other list of its
// VC has a packet open toward the header's column, and ends when the header is
// granted. It counts the tails of the holding list granted meanwhile, the packet open
// at the start included.
bit gate_watch = 0;
bit gate_on[VCS][TILE_DIM][2];
int gate_start[VCS][TILE_DIM][2];
int gate_tails[VCS][TILE_DIM][2];
int gate_holds = 0;
int gate_tails_max = 0;
int gate_cycles_max = 0;

function automatic int list_col(int list);
  return int'(dut.u_lists.hd_port_q[list]) % TILE_DIM;
endfunction

always @(posedge clk) begin
  if (!rst_n || !gate_watch) begin
    foreach (gate_on[v, c, k]) gate_on[v][c][k] = 0;
  end else begin
    for (int v = 0; v < VCS; v++) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        for (int k = 0; k < 2; k++) begin
          automatic int held = (k == 0) ? MIX_C0_BASE + v : v * TILE_DIM + c;
          automatic int holder = (k == 0) ? v * TILE_DIM + c : MIX_C0_BASE + v;
          automatic bit header = dut.u_lists.lst_valid[held] && dut.u_lists.hd_ready_q[held] &&
              !dut.u_lists.rd_started_q[held] && !dut.u_lists.lst_disc[held] &&
              (k == 1 || list_col(held) == c);
          automatic bit holder_open = dut.u_lists.rd_started_q[holder] &&
              !dut.u_lists.lst_disc[holder] && (k == 0 || list_col(holder) == c);
          automatic bit granted = dut.u_lists.gnt_onehot[held] && header;

          if (!gate_on[v][c][k] && header && holder_open) begin
            gate_on[v][c][k] = 1;
            gate_start[v][c][k] = cyc;
            gate_tails[v][c][k] = 0;
            gate_holds++;
          end
          if (gate_on[v][c][k]) begin
            if (dut.u_lists.gnt_onehot[holder] && dut.u_lists.gnt_last && !dut.u_lists.gnt_disc &&
                (k == 0 || list_col(holder) == c))
              gate_tails[v][c][k]++;
            if (granted || !header) begin
              gate_on[v][c][k] = 0;
              if (gate_tails[v][c][k] > gate_tails_max) gate_tails_max = gate_tails[v][c][k];
              if (cyc - gate_start[v][c][k] > gate_cycles_max)
                gate_cycles_max = cyc - gate_start[v][c][k];
            end
          end
        end
      end
    end
  end
end

task automatic test_vc_mix();
  // routers 7 and 9 leave on port 3, router 4 on port 1 or 3, all in column 1
  int routers[3] = '{7, 9, 4};
  int holds, holds_all, tails_all, cycles_all;
  start();
  gate_watch = 1;
  holds_all  = 0;
  tails_all  = 0;
  cycles_all = 0;
  for (int phase = 0; phase < 4; phase++) begin
    int cls = (phase == 3) ? 1 : phase + 1;
    int first = pkts.size();
    string beside = (phase == 3) ? " beside the other VCs" : "";
    holds = gate_holds;
    gate_tails_max = 0;
    gate_cycles_max = 0;
    fork
      begin
        while (1) begin
          wait_cycles($urandom_range(10, 40));
          row_hold[MIX_COL][MIX_VC] = 1;
          wait_cycles($urandom_range(5, 30));
          row_hold[MIX_COL][MIX_VC] = 0;
        end
      end
    join_none

    // class 0 of 9 and class c of 5 flits, then class 0 of 5 and class c of 9
    for (int i = 0; i < MIX_PACKETS; i++) begin
      int len = (i % 4 == 0 || i % 4 == 3) ? 9 : 5;
      void'(new_packet(MIX_VC, len, OWN_GROUP, routers[(i / 2) % 3], 1, (i % 2) ? cls : 0,
                       32'd0, MODE_NORMAL));
    end
    if (phase == 3) begin
      for (int i = 0; i < MIX_PACKETS; i++) begin
        int vc = i % (VCS - 1);
        if (vc >= MIX_VC) vc++;
        void'(new_packet(vc, $urandom_range(1, MAX_PKT), OWN_GROUP, OWN_ROUTER, i % 32,
                         $urandom_range(0, 3), 32'd0, MODE_NORMAL));
      end
    end
    while (!all_sent()) wait_cycles(5);
    disable fork;
    row_hold[MIX_COL][MIX_VC] = 0;
    drain("vc mix");

    for (int i = first; i < pkts.size(); i++)
      if (!pkts[i].delivered) fail($sformatf("packet %0d did not leave", i));
    holds = gate_holds - holds;
    $display(
        "lane gate, classes 0 and %0d%s: %0d headers held, holding list packets per wait at most %0d, longest wait %0d cycles",
        cls, beside, holds, gate_tails_max, gate_cycles_max);
    if (holds == 0) fail($sformatf("the gate held no header with classes 0 and %0d", cls));
    holds_all += holds;
    if (gate_tails_max > tails_all) tails_all = gate_tails_max;
    if (gate_cycles_max > cycles_all) cycles_all = gate_cycles_max;
  end

  if (tails_all > MIX_BOUND)
    fail($sformatf("a header waited for %0d packets of the holding list, bound %0d", tails_all,
                   MIX_BOUND));
  if (queue_mixed != 0) fail($sformatf("%0d flits mixed in a row queue", queue_mixed));
  $display(
      "lane gate: %0d headers held, holding list packets per wait at most %0d against a bound of %0d, longest wait %0d cycles",
      holds_all, tails_all, MIX_BOUND, cycles_all);
  expect_modes();
  finish_test("vc_mix");
endtask

// Class 0 segment steps on the bank and the configuration. Class 0 headers of VC 6 at
// this local input keep their epoch and are routed with its bank, all toward group 4,
// which bank 0 sends to port 2 and bank 1 to port 3, so every decision is bank-bound.
// In each phase X is in the switch, its departure notice held, when Y is routed, and
// the two differ in epoch, bank state or OWN_ID or not at all. A change is placed in
// Y's first route cycle, a cycle before or a cycle after it. The notice of X is then
// let through alone, and Y2 follows Y.
localparam int STEP_VC = 6;
localparam int STEP_GROUP = 4;

typedef enum int {
  STEP_NONE,
  STEP_BANKS,
  STEP_OWN_ROUTER,
  STEP_OWN_GROUP,
  STEP_REOPEN
} step_change_e;

// Route state of each header of the VC in its first route cycle, the cycle after the
// pins: the bank it is routed with and the bank state and OWN_ID changes so far.
bit step_watch = 0;
int step_changes = 0;
bit [3:0] step_banks;
bit [14:0] step_own;
int step_s1_id = -1;
int step_state[int];
int step_held = 0;
int step_beside = 0;

always @(posedge clk) begin
  if (!rst_n || !step_watch) begin
    step_s1_id = -1;
  end else begin
    if (bank_state != step_banks || {own_group, own_router} != step_own) step_changes++;
    if (step_s1_id >= 0) begin
      if (!dut.inp_rte_valid_s1)
        fail($sformatf("packet %0d: no route lookup in the cycle after its header", step_s1_id));
      step_state[step_s1_id] = step_changes * 2 + route_bank(pkts[step_s1_id].hdr, bank_state);
    end
    step_s1_id = (in_valid && in_head && in_vc == 4'(STEP_VC)) ? int'(in_data[95:64]) : -1;
  end
  step_banks = bank_state;
  step_own   = {own_group, own_router};
end

// an older packet of the VC in the switch that was routed in another state
function automatic bit step_clash(int id);
  foreach (step_state[j])
    if (j < id && first_row_cycle.exists(j) && !dep_cycle.exists(j) &&
        step_state[j] != step_state[id])
      return 1;
  return 0;
endfunction

always @(posedge clk) begin
  if (rst_n && step_watch && row_valid && row_head && row_class == 0 && row_vc == 4'(STEP_VC)) begin
    automatic int id = row_data[95:64];
    if (!step_state.exists(id)) fail($sformatf("packet %0d entered with no route state", id));
    else if (step_clash(id))
      fail($sformatf("class 0 packet %0d entered the switch beside an older one of another route state",
                     id));
  end
end

function automatic int step_packet(bit epoch);
  bit [31:0] rw = '0;
  rw[14] = epoch;
  return new_packet(STEP_VC, 2, STEP_GROUP, 0, 1, 0, rw, MODE_NORMAL);
endfunction

// The packet must be in the switch exactly when no older packet there has another
// route state, and that must be what the phase meant.
task automatic step_expect(int id, bit waits, string what);
  bit clash = step_clash(id);
  if (!step_state.exists(id)) fail($sformatf("%s: packet %0d was not routed", what, id));
  if (clash != waits)
    fail($sformatf("%s: packet %0d %s an older packet of another route state in the switch", what,
                   id, clash ? "has" : "has no"));
  if (!clash && !first_row_cycle.exists(id))
    fail($sformatf("%s: packet %0d held beside packets of its own route state", what, id));
  if (clash && first_row_cycle.exists(id))
    fail($sformatf("%s: packet %0d entered beside another route state", what, id));
  if (clash) step_held++;
  else step_beside++;
endtask

task automatic step_apply(step_change_e change);
  case (change)
    STEP_BANKS: bank_state = BANKS_OPEN1;
    STEP_OWN_ROUTER: own_router = 5'(OWN_ROUTER + 1);
    STEP_OWN_GROUP: own_group = 10'(OWN_GROUP + 1);
    default: ;
  endcase
endtask

task automatic step_phase(string what, bit x_epoch, bit y_epoch, step_change_e change, int offset,
                          bit y_waits);
  int x, y, y2;
  dep_hold   = 1;
  dep_budget = -1;
  x = step_packet(x_epoch);
  while (!pkts[x].delivered) wait_cycles(1);
  if (change == STEP_REOPEN) begin
    wait_cycles(4);
    @(negedge clk) bank_state = BANKS_OPEN1;
    wait_cycles(4);
    @(negedge clk) bank_state = BANKS_RESET;
  end

  // Changes are made at a negative edge, so that the next edge samples them. The
  // header is on the pins one cycle before its first route cycle.
  y = step_packet(y_epoch);
  if (change != STEP_NONE && change != STEP_REOPEN) begin
    do @(negedge clk); while (!(in_valid && in_head && int'(in_data[95:64]) == y));
    repeat (offset + 1) @(negedge clk);
    step_apply(change);
  end
  wait_cycles(60);
  step_expect(y, y_waits, what);

  dep_budget = 1;
  dep_hold   = 0;
  while (!pkts[y].delivered) wait_cycles(1);
  y2 = step_packet(y_epoch);
  wait_cycles(60);
  step_expect(y2, offset > 0, {what, ", second packet"});
  dep_budget = -1;
  drain(what);

  @(negedge clk);
  bank_state = BANKS_RESET;
  own_group  = 10'(OWN_GROUP);
  own_router = 5'(OWN_ROUTER);
  wait_cycles(4);
endtask

task automatic test_c0_bank_step();
  start();
  tbl_write_bank(0, 1, STEP_GROUP, gcand(0, 3));
  step_watch = 1;
  step_phase("equal route state", 0, 0, STEP_NONE, 0, 0);
  step_phase("epoch 0 then 1", 0, 1, STEP_NONE, 0, 1);
  step_phase("epoch 1 then 0", 1, 0, STEP_NONE, 0, 1);
  step_phase("bank 1 opened in the first route cycle", 0, 0, STEP_BANKS, 0, 1);
  step_phase("bank 1 opened a cycle before", 0, 0, STEP_BANKS, -1, 1);
  step_phase("bank 1 opened a cycle after", 0, 0, STEP_BANKS, 1, 0);
  step_phase("bank 1 opened and closed between", 0, 0, STEP_REOPEN, 0, 1);
  step_phase("OWN_ID router in the first route cycle", 1, 1, STEP_OWN_ROUTER, 0, 1);
  step_phase("OWN_ID group a cycle before", 0, 0, STEP_OWN_GROUP, -1, 1);

  // epochs in pairs at full rate, with the notices running
  for (int i = 0; i < 24; i++) void'(step_packet(1'((i / 2) % 2)));
  drain("alternating epochs");

  $display("class 0 step: %0d packets held behind another route state, %0d entered beside their own",
           step_held, step_beside);
  expect_modes();
  finish_test("c0_bank_step");
endtask

// Bank-free class 0 decisions. Group 0 has port 2 in both banks, group 4 has port 2 in
// bank 0 and port 3 in bank 1, and group 2 has no candidate in either, so its packets
// are dropped. Headers of VC 7 at this local input keep their epoch. A stream to group
// 0 with alternating epochs must keep one tag and the VC's full rate, while group 4
// packets of the two epochs must still be held behind one another.
localparam int FREE_VC = 7;
localparam int FREE_GROUP = 0;
localparam int MOVED_GROUP = 4;
localparam int DROP_GROUP = 2;
localparam int FREE_PACKETS = 40;

// tag, bank check bit and bank of every decision of the VC, in header order
bit free_watch = 0;
int free_ids[$];
int free_tag[int];
bit free_same[int];
int free_bank[int];

always @(posedge clk) begin
  if (rst_n && free_watch && dut.trk_done && dut.trk_class0 && dut.trk_vc_s3 == 4'(FREE_VC)) begin
    if (free_ids.size() == 0) begin
      fail("class 0 decision on the bank-free VC with no packet sent");
    end else begin
      automatic int id = free_ids.pop_front();
      free_tag[id]  = int'(dut.ord_tag);
      free_same[id] = dut.rte_res_same_s3;
      free_bank[id] = int'(dut.rte_res_rw_s3[14]);
    end
  end
end

function automatic int free_packet(int group, bit epoch, int len);
  bit [31:0] rw = '0;
  int id;
  rw[14] = epoch;
  id = new_packet(FREE_VC, len, group, 0, 1, 0, rw, MODE_NORMAL);
  free_ids.push_back(id);
  return id;
endfunction

task automatic free_expect(string what, int id, int tag, bit same, int bank);
  if (!free_tag.exists(id)) begin
    fail($sformatf("%s: packet %0d was not routed", what, id));
    return;
  end
  if (free_tag[id] != tag)
    fail($sformatf("%s: packet %0d has tag %0d, expected %0d", what, id, free_tag[id], tag));
  if (free_same[id] != same)
    fail($sformatf("%s: packet %0d is bank-%s", what, id, free_same[id] ? "free" : "bound"));
  if (free_bank[id] != bank)
    fail($sformatf("%s: packet %0d routed with bank %0d", what, id, free_bank[id]));
endtask

task automatic free_entered(string what, int id, bit entered);
  wait_cycles(60);
  if (first_row_cycle.exists(id) != entered)
    fail($sformatf("%s: packet %0d %s the switch", what, id, entered ? "did not enter" : "entered"));
endtask

task automatic test_c0_bank_free();
  int ids[$];
  int flits, cycles, tag, saved_crd, saved_row, restamps;
  int a, b, x, f, d, y, z, g, r1, r2;
  start();
  tbl_write_bank(0, 1, MOVED_GROUP, gcand(0, 3));
  free_watch = 1;

  // alternating epochs toward group 0 at full rate
  saved_crd = crd_delay;
  saved_row = row_delay;
  crd_delay = 0;
  row_delay = 0;
  for (int len = 1; len <= MAX_PKT; len += MAX_PKT - 1) begin
    ids.delete();
    for (int i = 0; i < FREE_PACKETS; i++) ids.push_back(free_packet(FREE_GROUP, 1'(i % 2), len));
    drain("bank-free stream");
    flits  = (FREE_PACKETS - RATE_SKIP) * len;
    cycles = last_row_cycle[ids[FREE_PACKETS-1]] - first_row_cycle[ids[RATE_SKIP]] + 1;
    $display("bank-free stream: length %0d, epochs alternating, %0d flits in %0d cycles (%0.3f per cycle)",
             len, flits, cycles, real'(flits) / cycles);
    if (cycles != flits)
      fail($sformatf("bank-free stream of length %0d left gaps on the row lane", len));
    tag = free_tag.exists(ids[0]) ? free_tag[ids[0]] : -1;
    foreach (ids[i]) free_expect("bank-free stream", ids[i], tag, 1'b1, i % 2);
  end
  crd_delay = saved_crd;
  row_delay = saved_row;

  // A of bank 0 binds the segment, and B of bank 1 waits until A has left
  dep_hold = 1;
  a = free_packet(MOVED_GROUP, 0, 2);
  while (!pkts[a].delivered) wait_cycles(1);
  b = free_packet(MOVED_GROUP, 1, 2);
  free_entered("moved destination, bank 1 behind bank 0", b, 0);
  free_expect("moved destination, first", a, tag, 1'b0, 0);
  free_expect("moved destination, second", b, tag + 1, 1'b0, 1);
  dep_hold = 0;
  drain("moved destination");
  if (!pkts[b].delivered || first_row_cycle[b] <= dep_cycle[a])
    fail("moved destination: B did not wait for the departure of A");
  if (pkts[a].delivered_port != 2 || pkts[b].delivered_port != 3)
    fail($sformatf("moved destination left on ports %0d and %0d", pkts[a].delivered_port,
                   pkts[b].delivered_port));

  // a bank-free decision and a drop of bank 0 between two of bank 1 keep the segment
  dep_hold = 1;
  x = free_packet(MOVED_GROUP, 1, 2);
  while (!pkts[x].delivered) wait_cycles(1);
  f = free_packet(FREE_GROUP, 0, 2);
  d = free_packet(DROP_GROUP, 0, 2);
  y = free_packet(MOVED_GROUP, 1, 2);
  free_entered("bank-free between bound, free one", f, 1);
  free_entered("bank-free between bound, dropped one", d, 0);
  free_entered("bank-free between bound, second bound one", y, 1);
  free_expect("bank-free between bound, first bound one", x, tag + 1, 1'b0, 1);
  free_expect("bank-free between bound, free one", f, tag + 1, 1'b1, 0);
  free_expect("bank-free between bound, dropped one", d, tag + 1, 1'b1, 0);
  free_expect("bank-free between bound, second bound one", y, tag + 1, 1'b0, 1);
  z = free_packet(MOVED_GROUP, 0, 2);
  free_entered("bank 0 after a segment bound to bank 1", z, 0);
  free_expect("bank 0 after a segment bound to bank 1", z, tag + 2, 1'b0, 0);
  dep_hold = 0;
  drain("bank-free between bound");
  if (!pkts[z].delivered || first_row_cycle[z] <= dep_cycle[x] || first_row_cycle[z] <= dep_cycle[y])
    fail("bank 0 after a segment bound to bank 1: Z did not wait for X and Y");

  // a version step starts an unbound segment, which a later bank-bound decision binds
  dep_hold = 1;
  x = free_packet(MOVED_GROUP, 0, 2);
  while (!pkts[x].delivered) wait_cycles(1);
  step_version(1);
  f = free_packet(FREE_GROUP, 0, 2);
  g = free_packet(MOVED_GROUP, 1, 2);
  free_entered("version step, free one", f, 0);
  free_expect("version step, bound one before", x, tag + 2, 1'b0, 0);
  free_expect("version step, free one", f, tag + 3, 1'b1, 0);
  free_expect("version step, bound one after", g, tag + 3, 1'b0, 1);
  dep_budget = 1;
  dep_hold   = 0;
  while (!dep_cycle.exists(x)) wait_cycles(1);
  free_entered("version step, bound one after", g, 1);
  dep_budget = -1;
  drain("version step");

  // with bank 1 open, a header of epoch 1 is re-stamped to bank 0 and is bank-bound
  @(negedge clk) bank_state = BANKS_OPEN1;
  wait_cycles(4);
  restamps = rte_evt_count;
  dep_hold = 1;
  r1 = free_packet(FREE_GROUP, 1, 2);
  while (!pkts[r1].delivered) wait_cycles(1);
  r2 = free_packet(FREE_GROUP, 0, 2);
  free_entered("bank 1 open, second", r2, 1);
  free_expect("bank 1 open, re-stamped", r1, tag + 4, 1'b0, 0);
  free_expect("bank 1 open, second", r2, tag + 4, 1'b0, 0);
  if (rte_evt_count != restamps + 1)
    fail($sformatf("bank 1 open: %0d route events, expected one re-stamp", rte_evt_count - restamps));
  dep_hold = 0;
  drain("bank 1 open");
  @(negedge clk) bank_state = BANKS_RESET;
  wait_cycles(4);

  // A bank-free decision of bank 1 leaves the binding to bank 0 in place, so a
  // bank-bound decision of bank 1 after it steps and waits. The bank state change just
  // made steps the segment at X.
  dep_hold = 1;
  x = free_packet(MOVED_GROUP, 0, 2);
  while (!pkts[x].delivered) wait_cycles(1);
  f = free_packet(FREE_GROUP, 1, 2);
  y = free_packet(MOVED_GROUP, 1, 2);
  free_entered("bank-free between banks, free one", f, 1);
  free_entered("bank-free between banks, bank 1 after bank 0", y, 0);
  free_expect("bank-free between banks, bank 0", x, tag + 5, 1'b0, 0);
  free_expect("bank-free between banks, free one", f, tag + 5, 1'b1, 1);
  free_expect("bank-free between banks, bank 1 after bank 0", y, tag + 6, 1'b0, 1);
  dep_hold = 0;
  drain("bank-free between banks");
  if (!pkts[y].delivered || first_row_cycle[y] <= dep_cycle[x])
    fail("bank-free between banks: Y did not wait for the departure of X");

  // A bank-bound decision that steps the segment for another cause binds the new
  // segment, so a bank-bound decision of the other bank after it steps again.
  dep_hold = 1;
  step_version(1);
  g = free_packet(MOVED_GROUP, 1, 2);
  while (!pkts[g].delivered) wait_cycles(1);
  z = free_packet(MOVED_GROUP, 0, 2);
  free_entered("bound by a version step, bank 0 after bank 1", z, 0);
  free_expect("bound by a version step, bank 1", g, tag + 7, 1'b0, 1);
  free_expect("bound by a version step, bank 0 after bank 1", z, tag + 8, 1'b0, 0);
  dep_hold = 0;
  drain("bound by a version step");
  if (!pkts[z].delivered || first_row_cycle[z] <= dep_cycle[g])
    fail("bound by a version step: Z did not wait for the departure of G");

  $display("class 0 bank-free: %0d decisions, last tag %0d", free_tag.size(), tag + 8);
  expect_modes();
  finish_test("c0_bank_free");
endtask
