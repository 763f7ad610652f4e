// Per-port counters, credit-excess and link-event registers, included in tb_ctrl

  // reference of one observed counter, as (period, count after that period)
  int obs_port = -1;
  int obs_offset = -1;
  longint obs_period[$];
  longint unsigned obs_count[$];

  // An event driven at the edge that ends period c is seen by the design in period c + 1.
  function automatic void count_port_event(input int port, input int offset, input longint period);
    expected_port[port][offset]++;
    if (port == obs_port && offset == obs_offset) begin
      if (obs_period.size() > 0 && obs_period[$] == period) begin
        obs_count[$] = expected_port[port][offset];
      end else begin
        obs_period.push_back(period);
        obs_count.push_back(expected_port[port][offset]);
      end
    end
  endfunction

  // events of the observed counter in periods up to and including the given one
  function automatic longint unsigned obs_upto(input longint period);
    longint unsigned value = 0;
    foreach (obs_period[i]) if (obs_period[i] <= period) value = obs_count[i];
    return value;
  endfunction

  function automatic void obs_start(input int port, input int offset);
    obs_port = port;
    obs_offset = offset;
    obs_period.delete();
    obs_count.delete();
  endfunction

  function automatic void model_clear_ports();
    for (int p = 0; p < RADIX; p++) for (int o = 0; o < CNT_OFFSETS; o++) expected_port[p][o] = 0;
  endfunction

  // flit and credit-excess traffic of every port
  typedef enum int {
    TRAFFIC_IDLE,
    TRAFFIC_RANDOM,
    TRAFFIC_FULL,
    TRAFFIC_ONE_PORT
  } traffic_mode_e;
  traffic_mode_e traffic_mode = TRAFFIC_IDLE;
  int traffic_port = 0;
  int excess_pulse_port = -1;

  initial begin
    in_flit_valid = '0;
    in_flit_head = '0;
    out_flit_valid = '0;
    out_flit_head = '0;
    crd_excess = '0;
  end

  always @(posedge clk) begin
    bit valid_in, head_in, valid_out, head_out, excess;
    for (int p = 0; p < RADIX; p++) begin
      valid_in = 1'b0;
      head_in = 1'b0;
      valid_out = 1'b0;
      head_out = 1'b0;
      excess = 1'b0;
      case (traffic_mode)
        TRAFFIC_RANDOM: begin
          valid_in = ($urandom_range(99) < 80);
          head_in = ($urandom_range(3) == 0);
          valid_out = ($urandom_range(99) < 80);
          head_out = ($urandom_range(3) == 0);
          excess = ($urandom_range(99) < 5);
        end
        TRAFFIC_FULL: begin
          valid_in = 1'b1;
          head_in = 1'b1;
          valid_out = 1'b1;
          head_out = 1'b1;
          excess = 1'b1;
        end
        TRAFFIC_ONE_PORT: begin
          valid_in = (p == traffic_port);
          head_in = (p == traffic_port);
        end
        default: ;
      endcase
      if (p == excess_pulse_port) excess = 1'b1;
      in_flit_valid[p] <= valid_in;
      in_flit_head[p] <= head_in;
      out_flit_valid[p] <= valid_out;
      out_flit_head[p] <= head_out;
      crd_excess[p] <= excess;
      if (valid_out) count_port_event(p, OFF_FLIT_OUT, cycle + 1);
      if (valid_out && head_out) count_port_event(p, OFF_PKT_OUT, cycle + 1);
      if (excess) begin
        count_port_event(p, int'(EVT_CRD_EXCESS), cycle + 1);
        expected_total[EVT_CRD_EXCESS]++;
      end
    end
  end

  // Flits in count only while the link is up, so they are tallied from the pins as
  // the design samples them, with the link state of the same cycle. A link that is up
  // as reset ends counts as down until it has been low once.
  bit [RADIX-1:0] link_down_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) link_down_seen <= '0;
    else link_down_seen <= link_down_seen | ~link_up;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        if (in_flit_valid[p] && link_up[p] && link_down_seen[p])
          count_port_event(p, OFF_FLIT_IN, cycle);
        if (in_flit_valid[p] && in_flit_head[p] && link_up[p] && link_down_seen[p])
          count_port_event(p, OFF_PKT_IN, cycle);
      end
    end
  end

  // periods of the last read and write handshakes
  longint last_ar_period = 0;
  longint last_r_period = 0;
  longint last_aw_period = 0;
  longint last_b_period = 0;

  always @(posedge clk) begin
    if (arvalid && arready) last_ar_period <= cycle;
    if (rvalid && rready) last_r_period <= cycle;
    if (awvalid && awready) last_aw_period <= cycle;
    if (bvalid && bready) last_b_period <= cycle;
  end

  function automatic bit [15:0] cnt_addr(input int port, input int offset, input bit high);
    return CNT_BASE + 16'(port * 256) + 16'(offset * 8) + (high ? 16'd4 : 16'd0);
  endfunction

  task automatic read_counter(input int port, input int offset, output longint unsigned value);
    logic [31:0] low, high;
    rd(cnt_addr(port, offset, 1'b0), low);
    rd(cnt_addr(port, offset, 1'b1), high);
    value = {high, low};
  endtask

  // every counter of every port against the model
  task automatic check_all_counters(input string what);
    longint unsigned value;
    for (int p = 0; p < RADIX; p++) begin
      for (int o = 1; o < CNT_OFFSETS; o++) begin
        read_counter(p, o, value);
        check(value == expected_port[p][o], $sformatf(
              "%s: port %0d offset 0x%02h reads %0d, expected %0d",
              what,
              p,
              o * 8,
              value,
              expected_port[p][o]
              ));
      end
    end
  endtask

  task automatic clear_counters_idle();
    wr(STATS_CTRL, 32'h3, 4'hF, OKAY, "clear totals and counters");
    model_clear_ports();
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
  endtask

  task automatic test_counter_map();
    bit [15:0] unused[$];
    $display("test: per-port counter map");
    clear_counters_idle();
    check_all_counters("after clear");
    unused = {
      cnt_addr(0, 0, 0),
      cnt_addr(0, 0, 1),
      cnt_addr(RADIX - 1, 20, 0),
      cnt_addr(RADIX - 1, 31, 1),
      CNT_BASE - 16'd4,
      16'h3FFC
    };
    if (RADIX < 64) unused.push_back(cnt_addr(RADIX, 1, 0));
    if (RADIX < 64) unused.push_back(cnt_addr(63, OFF_FLIT_OUT, 1));
    foreach (unused[i]) begin
      rd_expect(unused[i], 0, DECERR, "unused counter address read");
      wr(unused[i], 32'hFFFF_FFFF, 4'hF, DECERR, "unused counter address write");
    end
    for (int o = 1; o < CNT_OFFSETS; o++) begin
      wr(cnt_addr(RADIX - 1, o, 0), 32'h1234_5678, 4'hF, DECERR, "counter low write");
      wr(cnt_addr(0, o, 1), 32'h1234_5678, 4'hF, DECERR, "counter high write");
    end
    check_all_counters("after refused writes");
    // STATS_CTRL port field
    wr(STATS_CTRL, 32'h4 | (32'(RADIX - 1) << 16), 4'hF, OKAY, "clear the last port");
    if (RADIX < 64) wr(STATS_CTRL, 32'h4 | (32'(RADIX) << 16), 4'hF, SLVERR, "clear port RADIX");
    wr(STATS_CTRL, 32'h6, 4'h7, SLVERR, "clear with partial strobes");
    wr(STATS_CTRL, 32'h0, 4'hF, OKAY, "STATS_CTRL with no clear");
  endtask

  // random events, flits and excess on every port, then every counter read back
  task automatic test_counters_random();
    $display("test: per-port counters under random traffic");
    clear_counters_idle();
    link_up <= '1;
    wait_cycles(4);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear link change");
    for (int round = 0; round < 3; round++) begin
      evt_density = 60 + 15 * round;
      evt_random_codes = CODES;
      evt_mode <= EVT_RANDOM;
      traffic_mode <= TRAFFIC_RANDOM;
      wait_cycles(2000);
      // a link goes down while flits arrive, so flits in stop counting on it
      link_up[0] <= (round != 1);
      wait_cycles(500);
      evt_mode <= EVT_IDLE;
      traffic_mode <= TRAFFIC_IDLE;
      wait_cycles(10);
      check_all_counters($sformatf("random round %0d", round));
      for (int c = 1; c <= CODES; c++) begin
        longint unsigned value;
        read_total(c, value);
        check(value == expected_total[c], $sformatf(
              "total of code %0d is %0d, expected %0d", c, value, expected_total[c]));
      end
    end
    evt_random_codes = DRIVEN_CODES;
    link_up <= '0;
    wait_cycles(4);
    clear_event_bits();
    clear_counters_idle();
  endtask

  // Every source of every port reports in every cycle: four events of one code per
  // port and cycle, the most a counter can take, plus every flit counter and excess.
  // Software reads meanwhile, which takes slots from the drain.
  task automatic test_counters_burst();
    longint unsigned value;
    $display("test: all ports report in every cycle");
    clear_counters_idle();
    link_up <= '1;
    wait_cycles(2);
    for (int code = 1; code <= DRIVEN_CODES; code += 5) begin
      evt_fixed_code <= code;
      evt_mode <= EVT_ALL_ONE_CODE;
      traffic_mode <= TRAFFIC_FULL;
      for (int n = 0; n < 300; n++) begin
        int port = $urandom_range(RADIX - 1);
        read_counter(port, $urandom_range(CNT_OFFSETS - 1, 1), value);
      end
      evt_mode <= EVT_IDLE;
      traffic_mode <= TRAFFIC_IDLE;
      wait_cycles(10);
      check_all_counters($sformatf("burst of code %0d", code));
    end
    driven_edges.delete();
    link_up <= '0;
    wait_cycles(4);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear after burst");
    clear_counters_idle();
  endtask

  // One counter counts in every cycle while software reads it over and over, back to
  // back with the drain and with itself. Each value must hold every event reported
  // 4 or more cycles before its address handshake and none after its data handshake.
  task automatic test_counter_read_while_counting();
    longint unsigned value;
    longint unsigned low_bound, high_bound;
    int port;
    $display("test: read while counting");
    clear_counters_idle();
    link_up <= '1;
    wait_cycles(2);
    for (int trial = 0; trial < 4; trial++) begin
      port = (trial * 5 + 1) % RADIX;
      obs_start(port, OFF_FLIT_IN);
      traffic_port <= port;
      traffic_mode <= TRAFFIC_ONE_PORT;
      for (int n = 0; n < 200; n++) begin
        logic [31:0] low, high;
        rd(cnt_addr(port, OFF_FLIT_IN, 1'b0), low);
        @(negedge clk);
        low_bound  = obs_upto(last_ar_period - 4);
        high_bound = obs_upto(last_r_period);
        if (n % 3 == 0) begin
          rd(cnt_addr(port, OFF_FLIT_IN, 1'b1), high);
          value = {high, low};
        end else begin
          value = {32'd0, low};
        end
        check(value >= low_bound && value <= high_bound, $sformatf(
              "read %0d of port %0d: %0d outside [%0d, %0d]", n, port, value, low_bound, high_bound));
        if (n % 7 == 0) wait_cycles($urandom_range(80));
      end
      traffic_mode <= TRAFFIC_IDLE;
      wait_cycles(5);
      read_counter(port, OFF_FLIT_IN, value);
      check(value == expected_port[port][OFF_FLIT_IN], $sformatf(
            "port %0d flits in after reads: %0d, expected %0d",
            port,
            value,
            expected_port[port][OFF_FLIT_IN]
            ));
    end
    obs_start(-1, -1);
    link_up <= '0;
    wait_cycles(4);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear link change");
    clear_counters_idle();
  endtask

  // A clear of one port meets events in every cycle. Events before the write's
  // address handshake are gone, events after its response are counted, and the
  // other ports lose nothing.
  task automatic test_counter_clear_meets_events();
    longint unsigned value;
    longint unsigned low_bound, high_bound;
    int port;
    $display("test: clear meets events");
    clear_counters_idle();
    for (int trial = 0; trial < 6; trial++) begin
      port = (trial * 3) % RADIX;
      evt_fixed_code <= 4'(trial % DRIVEN_CODES + 1);
      wait_cycles(1);
      obs_start(port, trial % DRIVEN_CODES + 1);
      evt_mode <= EVT_ALL_ONE_CODE;
      wait_cycles(20 + trial);
      if (trial % 2 == 0) wr(STATS_CTRL, 32'h4 | (32'(port) << 16), 4'hF, OKAY, "clear one port");
      else wr(STATS_CTRL, 32'h2, 4'hF, OKAY, "clear every port");
      wait_cycles(30);
      evt_mode <= EVT_IDLE;
      wait_cycles(10);
      low_bound  = obs_upto(64'h7FFF_FFFF_FFFF_FFFF) - obs_upto(last_b_period);
      high_bound = obs_upto(64'h7FFF_FFFF_FFFF_FFFF) - obs_upto(last_aw_period - 1);
      read_counter(port, trial % DRIVEN_CODES + 1, value);
      check(value >= low_bound && value <= high_bound, $sformatf(
            "port %0d after a clear under events: %0d outside [%0d, %0d]",
            port,
            value,
            low_bound,
            high_bound
            ));
      // a port that was not cleared keeps every event
      if (trial % 2 == 0 && RADIX > 1) begin
        int other = (port + 1) % RADIX;
        read_counter(other, trial % DRIVEN_CODES + 1, value);
        check(value == expected_port[other][trial%DRIVEN_CODES+1], $sformatf(
              "port %0d beside a cleared port: %0d, expected %0d",
              other,
              value,
              expected_port[other][trial%DRIVEN_CODES+1]
              ));
      end
      clear_counters_idle();
      driven_edges.delete();
    end
    obs_start(-1, -1);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear after clears");
  endtask

  // The low half of one counter word of bank 0 is preloaded just below the carry
  // through the RAM model, which saves 2^32 cycles. The preload is written while the sweep is far
  // from the word, so no access is in flight. Pairs read across the carry must be
  // whole 64-bit values.
  task automatic test_counter_carry();
    localparam int SLOT = OFF_FLIT_IN - 1;
    longint unsigned value, low_bound, high_bound, base;
    logic [31:0] low, high;
    int port;
    $display("test: 64-bit counter across the 32-bit carry");
    clear_counters_idle();
    link_up <= '1;
    wait_cycles(200);
    for (int phase = 0; phase < 6; phase++) begin
      port = (phase * 3) % 4;
      wait_cycles(200);
      base = 64'hFFFF_FFFF - 64'(40 + 13 * phase);
      wait (dut.u_counters.g_bank[0].u_bank.cnt_swp_port_q == 2'((port % 4) + 2) &&
            dut.u_counters.g_bank[0].u_bank.cnt_swp_slot_q == 5'd0);
      @(negedge clk);
      dut.u_counters.g_bank[0].u_bank.u_ram.g_flop.mem[(port%4)*32+SLOT] =
          {32'd0, base[31:0]} + 64'(expected_port[port][OFF_FLIT_IN]);
      expected_port[port][OFF_FLIT_IN] += base;
      obs_start(port, OFF_FLIT_IN);
      traffic_port <= port;
      traffic_mode <= TRAFFIC_ONE_PORT;
      for (int n = 0; n < 40; n++) begin
        rd(cnt_addr(port, OFF_FLIT_IN, 1'b0), low);
        @(negedge clk);
        low_bound = obs_upto(last_ar_period - 4);
        if (low_bound == 0) low_bound = base;
        rd(cnt_addr(port, OFF_FLIT_IN, 1'b1), high);
        @(negedge clk);
        high_bound = obs_upto(last_r_period);
        if (high_bound == 0) high_bound = expected_port[port][OFF_FLIT_IN];
        value = {high, low};
        check(value >= low_bound && value <= high_bound, $sformatf(
              "carry phase %0d pair %0d: %0h outside [%0h, %0h]",
              phase,
              n,
              value,
              low_bound,
              high_bound
              ));
      end
      traffic_mode <= TRAFFIC_IDLE;
      wait_cycles(5);
      read_counter(port, OFF_FLIT_IN, value);
      check(value == expected_port[port][OFF_FLIT_IN] && value > 64'hFFFF_FFFF, $sformatf(
            "port %0d after the carry: %0h, expected %0h",
            port,
            value,
            expected_port[port][OFF_FLIT_IN]
            ));
      // a high read of another counter returns its own high word
      rd_expect(cnt_addr(port, OFF_PKT_OUT, 1'b1), 32'd0, OKAY, "high word of another counter");
      rd_expect(cnt_addr(port, OFF_FLIT_IN, 1'b1), 32'd1, OKAY, "live high word after the carry");
      clear_counters_idle();
      rd_expect(cnt_addr(port, OFF_FLIT_IN, 1'b1), 32'd0, OKAY, "high word after a clear");
    end
    obs_start(-1, -1);
    link_up <= '0;
    wait_cycles(4);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear link change");
  endtask

  task automatic test_ds_pool();
    $display("test: PORT_DS_POOL");
    for (int p = 0; p < RADIX; p++) begin
      rd_expect(port_addr(p, PORT_DS_POOL), DS_POOL_RESET, OKAY, "PORT_DS_POOL reset");
      check(cfg_ds_shared_q[p*10+:10] == 10'd404 && cfg_ds_rsv_q[p*12+:12] == 12'hFFF,
            "PORT_DS_POOL outputs at reset");
    end
    wr(port_addr(RADIX - 1, PORT_DS_POOL), 32'hFFFF_FFFF, 4'hF, OKAY, "PORT_DS_POOL all ones");
    rd_expect(port_addr(RADIX - 1, PORT_DS_POOL), 32'h0FFF_03FF, OKAY, "PORT_DS_POOL fields");
    wr(port_addr(RADIX - 1, PORT_DS_POOL), 32'h0123_0014, 4'h3, OKAY, "PORT_DS_POOL low bytes");
    rd_expect(port_addr(RADIX - 1, PORT_DS_POOL), 32'h0FFF_0014, OKAY, "strobed bytes only");
    wait_cycles(1);
    check(cfg_ds_shared_q[(RADIX-1)*10+:10] == 10'd20, "shared limit output");
    wr(port_addr(RADIX - 1, PORT_CFG), CFG_LINK_EN, 4'hF, OKAY, "link_en");
    wr(port_addr(RADIX - 1, PORT_DS_POOL), DS_POOL_RESET, 4'hF, SLVERR, "refused with link_en");
    rd_expect(port_addr(RADIX - 1, PORT_DS_POOL), 32'h0FFF_0014, OKAY, "unchanged");
    wr(port_addr(RADIX - 1, PORT_CFG), 0, 4'hF, OKAY, "link_en clear");
    wr(port_addr(RADIX - 1, PORT_DS_POOL), DS_POOL_RESET, 4'hF, OKAY, "PORT_DS_POOL back");
    rd_expect(port_addr(RADIX - 1, PORT_DS_POOL), DS_POOL_RESET, OKAY, "back to reset");
    rd_expect(port_addr(0, 16'h14), 0, DECERR, "offset 0x14");
  endtask

  task automatic clear_event_bits();
    wr(LINK_EVENT0, 32'hFFFF_FFFF, 4'hF, OKAY, "clear link events");
    wr(LINK_EVENT1, 32'hFFFF_FFFF, 4'hF, OKAY, "clear link events");
    wr(CRD_EXCESS0, 32'hFFFF_FFFF, 4'hF, OKAY, "clear excess");
    wr(CRD_EXCESS1, 32'hFFFF_FFFF, 4'hF, OKAY, "clear excess");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear status");
  endtask

  task automatic test_link_events();
    bit [63:0] mask;
    $display("test: LINK_EVENT registers");
    clear_event_bits();
    rd_expect(LINK_EVENT0, 0, OKAY, "LINK_EVENT0 clear");
    rd_expect(LINK_EVENT1, 0, OKAY, "LINK_EVENT1 clear");
    mask = '0;
    for (int p = 0; p < RADIX; p += 3) mask[p] = 1'b1;
    link_up <= mask[RADIX-1:0];
    wait_cycles(4);
    rd_expect(LINK_EVENT0, mask[31:0], OKAY, "LINK_EVENT0 after rises");
    rd_expect(LINK_EVENT1, mask[63:32], OKAY, "LINK_EVENT1 after rises");
    wr(LINK_EVENT0, 32'h0000_0001, 4'hF, OKAY, "W1C port 0");
    rd_expect(LINK_EVENT0, mask[31:0] & ~32'h1, OKAY, "port 0 cleared");
    wr(LINK_EVENT0, 32'hFFFF_FFFF, 4'h0, OKAY, "no strobes");
    rd_expect(LINK_EVENT0, mask[31:0] & ~32'h1, OKAY, "nothing cleared without strobes");
    wr(LINK_EVENT0, 32'hFFFF_FFFF, 4'hF, OKAY, "clear");
    wr(LINK_EVENT1, 32'hFFFF_FFFF, 4'hF, OKAY, "clear");
    rd_expect(LINK_EVENT0, 0, OKAY, "cleared");
    rd_expect(LINK_EVENT1, 0, OKAY, "cleared");
    // an event meeting its clearing write leaves the bit set
    for (int offset = 0; offset < 4; offset++) begin
      fork
        wr(LINK_EVENT0, 32'h1, 4'hF, OKAY, "clear port 0 while it changes");
        begin
          do @(posedge clk); while (!(awvalid && awready));
          repeat (offset) @(posedge clk);
          link_up[0] <= ~link_up[0];
        end
      join
      wait_cycles(3);
      rd_expect(LINK_EVENT0, 32'h1, OKAY, $sformatf("port 0 change %0d cycles after", offset));
      wr(LINK_EVENT0, 32'h1, 4'hF, OKAY, "clear");
    end
    link_up <= '0;
    wait_cycles(4);
    wr(LINK_EVENT0, 32'hFFFF_FFFF, 4'hF, OKAY, "clear");
    wr(LINK_EVENT1, 32'hFFFF_FFFF, 4'hF, OKAY, "clear");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
  endtask

  task automatic test_crd_excess_irq();
    bit [63:0] mask;
    int port;
    $display("test: credit excess interrupt, CRD_EXCESS and ERR_CAPTURE");
    clear_counters_idle();
    clear_event_bits();
    rd_expect(IRQ_STATUS, 0, OKAY, "status clear");
    port = RADIX - 1;
    excess_pulse_port <= port;
    @(posedge clk);
    excess_pulse_port <= -1;
    wait_cycles(5);
    rd_expect(IRQ_STATUS, 1 << IRQ_EXCESS, OKAY, "excess bit");
    rd_expect(ERR_CAPTURE, 32'h8000_0000 | (14 << 8) | port, OKAY, "excess captured");
    mask = '0;
    mask[port] = 1'b1;
    rd_expect(CRD_EXCESS0, mask[31:0], OKAY, "CRD_EXCESS0");
    rd_expect(CRD_EXCESS1, mask[63:32], OKAY, "CRD_EXCESS1");
    check(!irq_error, "error line masked");
    wr(IRQ_ENABLE, 1 << IRQ_EXCESS, 4'hF, OKAY, "enable excess");
    wait_cycles(2);
    check(irq_error && !irq_link && !irq_reconfig, "error line for excess");
    wr(IRQ_STATUS, 1 << IRQ_EXCESS, 4'hF, OKAY, "clear excess bit");
    wait_cycles(2);
    check(!irq_error, "error line drops");
    rd_expect(ERR_CAPTURE, 0, OKAY, "capture cleared");
    rd_expect(port < 32 ? CRD_EXCESS0 : CRD_EXCESS1, 32'(1) << (port % 32), OKAY,
              "per-port bit kept until its own clear");
    wr(port < 32 ? CRD_EXCESS0 : CRD_EXCESS1, 32'(1) << (port % 32), 4'hF, OKAY, "clear port bit");
    rd_expect(CRD_EXCESS0, 0, OKAY, "CRD_EXCESS0 clear");
    rd_expect(CRD_EXCESS1, 0, OKAY, "CRD_EXCESS1 clear");
    // an input error and an excess at one port in one cycle: the input error is captured
    if (RADIX > 1) begin
      err_port_a <= 1;
      err_port_b <= 1;
      evt_mode <= EVT_ERRORS;
      excess_pulse_port <= 1;
      @(posedge clk);
      evt_mode <= EVT_IDLE;
      excess_pulse_port <= -1;
      wait_cycles(5);
      rd_expect(ERR_CAPTURE, 32'h8000_0000 | (10 << 8) | 1, OKAY, "input error ahead of excess");
      rd_expect(IRQ_STATUS, (1 << IRQ_EXCESS) | (1 << IRQ_FRAMING), OKAY, "both bits");
      wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
      wr(CRD_EXCESS0, 32'hFFFF_FFFF, 4'hF, OKAY, "clear");
    end
    wr(IRQ_ENABLE, 0, 4'hF, OKAY, "disable");
    check_all_counters("after excess");
    clear_counters_idle();
  endtask

  // A reset while counters count and software reads them, then a counter read in the
  // first cycle after the reset.
  task automatic test_counter_reset_first_access();
    logic [31:0] value;
    logic [ 1:0] resp;
    $display("test: reset under counting and a counter read right after it");
    link_up <= '1;
    evt_fixed_code <= 3;
    evt_mode <= EVT_ALL_ONE_CODE;
    traffic_mode <= TRAFFIC_FULL;
    wait_cycles(50);
    bfm.rready_delay = 20;
    fork
      bfm.read(cnt_addr(0, 3, 1'b0), value, resp);
      begin
        wait_cycles(6);
        rst_n <= 1'b0;
        evt_mode <= EVT_IDLE;
        traffic_mode <= TRAFFIC_IDLE;
        link_up <= '0;
      end
    join
    check(bfm.aborted, "counter read cut by reset");
    bfm.rready_delay = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
    model_clear_ports();
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
    driven_edges.delete();
    rd_expect(cnt_addr(RADIX - 1, OFF_FLIT_OUT, 1'b0), 0, OKAY, "counter read right after reset");
    check_all_counters("after reset");
    wait (rte_init_done_q);
  endtask

  // A link that stays up through a reset belongs to a session from before it. Until the
  // link has been low, the port shows no link, raises no event, counts no flit in and
  // keeps its link enable low. The fall then raises nothing, and the next rise is an
  // ordinary link event.
  task automatic test_link_reset_up();
    bit [63:0] all_ports;
    $display("test: reset with every link up");
    all_ports = '0;
    for (int p = 0; p < RADIX; p++) all_ports[p] = 1'b1;
    link_up <= '1;
    wait_cycles(4);
    clear_event_bits();
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    model_clear_ports();
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
    driven_edges.delete();
    traffic_port <= 0;
    traffic_mode <= TRAFFIC_ONE_PORT;
    wait (rte_init_done_q);
    for (int p = 0; p < RADIX; p++)
      wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "port on");
    wait_cycles(3);
    check(cfg_link_en_q == '0, "link enables wait for the links to go down");
    check(lnk_usable_q == '0, "no port usable on a link left up through reset");
    rd_expect(LINK_EVENT0, 0, OKAY, "no link event at release");
    rd_expect(LINK_EVENT1, 0, OKAY, "no link event at release");
    rd_expect(IRQ_STATUS, 0, OKAY, "no link interrupt at release");
    for (int p = 0; p < RADIX; p++)
      rd_expect(port_addr(p, PORT_STATUS), {4'd0, vc_empty[p*12+:12], 16'd0}, OKAY,
                "PORT_STATUS with the link left up through reset");
    traffic_mode <= TRAFFIC_IDLE;
    wait_cycles(4);
    check_all_counters("flits of the old session");

    link_up <= '0;
    wait_cycles(4);
    rd_expect(LINK_EVENT0, 0, OKAY, "no link event at the fall");
    rd_expect(LINK_EVENT1, 0, OKAY, "no link event at the fall");
    rd_expect(IRQ_STATUS, 0, OKAY, "no link interrupt at the fall");
    check(cfg_link_en_q == all_ports[RADIX-1:0], "link enables once the links are down");

    link_up <= '1;
    wait_cycles(4);
    rd_expect(LINK_EVENT0, all_ports[31:0], OKAY, "link event at the rise");
    rd_expect(LINK_EVENT1, all_ports[63:32], OKAY, "link event at the rise");
    rd_expect(IRQ_STATUS, 1 << IRQ_LINK, OKAY, "link interrupt at the rise");
    for (int p = 0; p < RADIX; p++)
      rd_expect(port_addr(p, PORT_STATUS), {4'd0, vc_empty[p*12+:12], 13'd0, 3'b111}, OKAY,
                "PORT_STATUS after the rise");

    link_up <= '0;
    for (int p = 0; p < RADIX; p++) wr(port_addr(p, PORT_CFG), 0, 4'hF, OKAY, "port off");
    wait_cycles(4);
    clear_event_bits();
  endtask
