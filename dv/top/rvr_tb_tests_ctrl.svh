// Registers, statistics, interrupts, reconfiguration and corner-case tests, included in rvr_tb_top

localparam [15:0] ADDR_HINT_CFG = 16'h0060;
localparam [15:0] ADDR_OCC_THRESH = 16'h0064;
localparam [15:0] ADDR_RCF_CMD = 16'h0080;
localparam [15:0] ADDR_RCF_PORTS0 = 16'h0084;
localparam [15:0] ADDR_RCF_PORTS1 = 16'h0088;
localparam [15:0] ADDR_RCF_STATUS = 16'h008C;
localparam [15:0] ADDR_EPOCH_SEEN = 16'h0090;
localparam [15:0] ADDR_RCF_DONE0 = 16'h0094;
localparam [15:0] ADDR_RCF_DONE1 = 16'h0098;
localparam [15:0] CNT_BASE = 16'h4000;
localparam integer CNT_STRIDE = 256;
localparam integer OFS_PKT_IN = 'h80;
localparam integer OFS_FLIT_IN = 'h88;
localparam integer OFS_PKT_OUT = 'h90;
localparam integer OFS_FLIT_OUT = 'h98;
localparam integer IRQ_LINES = 3;
localparam integer RING = 64;

function automatic logic [15:0] cnt_addr(int p, int offset);
  return CNT_BASE + 16'(p * CNT_STRIDE) + 16'(offset);
endfunction

function automatic logic [31:0] occ_thresh_reset();
  logic [31:0] v = '0;
  for (int k = 1; k <= 3; k++) v[10*(k-1)+:10] = 10'((k * (BUF_FLITS - 81)) / 4);
  return v;
endfunction

// ---------------------------------------------------------------- pin tallies

// What the counters must read, tallied at the pins and cleared by reset or
// by a counter clear that the test issues while the router is idle.
longint unsigned pin_pkt_in[RADIX];
longint unsigned pin_flit_in[RADIX];
longint unsigned pin_pkt_out[RADIX];
longint unsigned pin_flit_out[RADIX];
int link_falls[RADIX];
int all_head_cycles;
bit [RADIX-1:0] link_up_q;

// read bounds of one watched port's flit counters
int watch_port = -1;
longint unsigned ring_in[RING];
longint unsigned watch_base_in;
longint unsigned ar_cycle;
longint unsigned aw_cycle;
longint unsigned b_cycle;
typedef struct {
  longint unsigned lower_in;
  longint unsigned upper_in;
  longint unsigned ar;
  longint unsigned r;
} read_bound_t;
read_bound_t read_log[$];

task automatic clear_pin_tallies();
  for (int p = 0; p < RADIX; p++) begin
    pin_pkt_in[p] = 0;
    pin_flit_in[p] = 0;
    pin_pkt_out[p] = 0;
    pin_flit_out[p] = 0;
    link_falls[p] = 0;
  end
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    clear_pin_tallies();
    read_log.delete();
  end else begin
    int heads;
    heads = 0;
    for (int p = 0; p < RADIX; p++) begin
      if (in_flit_valid[p] && link_up[p]) begin
        pin_flit_in[p]++;
        if (in_flit_head[p]) begin
          pin_pkt_in[p]++;
          heads++;
        end
      end
      if (out_flit_valid[p]) begin
        pin_flit_out[p]++;
        if (out_flit_head[p]) pin_pkt_out[p]++;
      end
      if (link_up_q[p] && !link_up[p]) link_falls[p]++;
    end
    if (heads > 0 && heads == active_ports.size()) all_head_cycles++;

    if (watch_port >= 0) begin
      ring_in[cycle%RING]  = pin_flit_in[watch_port];
    end
    if (axi_arvalid && axi_arready) ar_cycle = cycle;
    if (axi_awvalid && axi_awready) aw_cycle = cycle;
    if (axi_bvalid && axi_bready) b_cycle = cycle;
    if (axi_rvalid && axi_rready && watch_port >= 0)
      read_log.push_back('{ring_in[(ar_cycle-4)%RING], ring_in[cycle%RING], ar_cycle, cycle});
  end
  link_up_q <= link_up;
end

// ---------------------------------------------------------------- interrupt lines

// Each line is the registered OR of its enabled status bits. Checked while
// nothing can set a status bit, two cycles after the status read.
localparam [IRQ_BITS-1:0] LINE_ERROR = 9'b000_100011;
localparam [IRQ_BITS-1:0] LINE_LINK = 9'b100_000100;
localparam [IRQ_BITS-1:0] LINE_RECONFIG = 9'b011_011000;
logic [31:0] irq_enable_shadow;

task automatic set_irq_enable(logic [31:0] value);
  ut.wr(REG_IRQ_ENABLE, value);
  irq_enable_shadow = value;
endtask

task automatic check_irq_lines(string what, output logic [31:0] status);
  logic [IRQ_BITS-1:0] on;
  ut.rd(REG_IRQ_STATUS, status);
  repeat (2) @(posedge clk);
  on = status[IRQ_BITS-1:0] & irq_enable_shadow[IRQ_BITS-1:0];
  if (irq_error !== |(on & LINE_ERROR) || irq_link !== |(on & LINE_LINK) ||
      irq_reconfig !== |(on & LINE_RECONFIG))
    tb_error($sformatf(
             "%s: lines error %b link %b reconfig %b, IRQ_STATUS %h IRQ_ENABLE %h",
             what,
             irq_error,
             irq_link,
             irq_reconfig,
             status,
             irq_enable_shadow
             ));
endtask

// Every line is low in reset and until the first enable is written. The check
// starts at the second edge of a reset, because flops that start from random
// values with the internal reset already low take the reset at the first edge.
bit irq_reset_edge;
always @(posedge clk) begin
  if (!rst_n && irq_reset_edge && (irq_error || irq_link || irq_reconfig))
    tb_error($sformatf("interrupt line high in reset (%b%b%b)", irq_error, irq_link, irq_reconfig));
  irq_reset_edge <= !rst_n;
end

// One status bit against its line: set, masked, byte strobe without effect,
// cleared. The event has already happened.
task automatic irq_source_check(int bit_index, string name);
  logic [31:0] status;
  logic [31:0] one = 32'h1 << bit_index;
  set_irq_enable(0);
  check_irq_lines({name, " masked"}, status);
  if (!status[bit_index]) tb_error($sformatf("IRQ_STATUS bit %0d (%s) not set", bit_index, name));
  set_irq_enable(one);
  check_irq_lines({name, " enabled"}, status);
  set_irq_enable(~one & 32'h3F);
  check_irq_lines({name, " others enabled"}, status);
  set_irq_enable(one);
  ut.wr_strb(REG_IRQ_STATUS, one, 4'b1110, AXI_RESP_OKAY);
  check_irq_lines({name, " clear without its strobe"}, status);
  if (!status[bit_index]) tb_error($sformatf("%s cleared by a write without its byte strobe", name));
  ut.wr(REG_IRQ_STATUS, one);
  check_irq_lines({name, " cleared"}, status);
  if (status[bit_index]) tb_error($sformatf("IRQ_STATUS bit %0d (%s) not cleared", bit_index, name));
  set_irq_enable(0);
endtask

// ---------------------------------------------------------------- counter readback

// Per-port expectations for the packets still in the scoreboard, on top of
// what the delivered ones left in sb.port_evt. A packet cut at an output
// counts DROP_LINKDOWN there.
function automatic void expected_port_events(ref int fixed[RADIX][EVT_CODES], ref int flex_in[RADIX],
                                             output int partial);
  partial = 0;
  for (int p = 0; p < RADIX; p++) begin
    flex_in[p] = 0;
    for (int e = 0; e < EVT_CODES; e++) fixed[p][e] = sb.port_evt[p][e];
  end
  foreach (sb.live[id]) begin
    rvr_packet pk = sb.live[id];
    int s = pk.src_port;
    int counts[EVT_CODES];
    for (int e = 0; e < EVT_CODES; e++) counts[e] = 0;
    sb.count_events(pk, counts);
    for (int e = 0; e < EVT_CODES; e++) fixed[s][e] += counts[e];
    if (pk.partial_seen) begin
      partial++;
      fixed[pk.partial_port][EVT_DROP_LINKDOWN]++;
      if (pk.corrupt_crc && pk.cut_at < 0) fixed[s][EVT_STOMP_CRC]++;
    end else if (pk.corrupt_crc && pk.cut_at < 0) fixed[s][EVT_DROP_CRC]++;
    else if (pk.force_pool >= 0) fixed[s][EVT_DROP_OVERFLOW]++;
    else
      case (pk.kind)
        EVT_DROP_HOPLIMIT, EVT_DROP_MISROUTE: fixed[s][pk.kind]++;
        EVT_DROP_NOROUTE, EVT_DROP_DISABLED:
        if (sb.stable(pk)) fixed[s][pk.kind]++;
        else flex_in[s]++;
        default: flex_in[s]++;
      endcase
  end
endfunction

// a class was in UGAL or Valiant mode at some time since reset
function automatic bit nonmin_expected();
  return model.nonmin_modes_used;
endfunction

// Reads every per-port counter and every total at quiescence. Flit and
// packet counters must equal the pin tallies, event counters the
// scoreboard's per-port expectation, each total the sum over the ports, and
// the counts must balance: every header in leaves or is dropped once.
task automatic check_port_counters(bit exact_restamp);
  longint unsigned got[RADIX][EVT_CODES];
  longint unsigned tot[EVT_CODES];
  longint unsigned v;
  int fixed[RADIX][EVT_CODES];
  int flex_in[RADIX];
  int partial;
  longint unsigned sum_in = 0;
  longint unsigned sum_out = 0;
  longint unsigned bad_headers = 0;
  longint unsigned dropped = 0;
  int errors_before = errors;
  int exact[9] = '{
      EVT_DROP_CRC,
      EVT_DROP_OVERFLOW,
      EVT_DROP_MISROUTE,
      EVT_DROP_HOPLIMIT,
      EVT_STOMP_CRC,
      EVT_STOMP_ARRIVED,
      EVT_STOMP_FILL,
      EVT_FRAMING,
      EVT_RESTAMP
  };
  int drop_codes[7] = '{
      EVT_DROP_CRC,
      EVT_DROP_OVERFLOW,
      EVT_DROP_NOROUTE,
      EVT_DROP_MISROUTE,
      EVT_DROP_HOPLIMIT,
      EVT_DROP_LINKDOWN,
      EVT_DROP_DISABLED
  };

  expected_port_events(fixed, flex_in, partial);
  for (int p = 0; p < RADIX; p++) begin
    ut.read_cnt(p, OFS_PKT_IN, v);
    if (v != pin_pkt_in[p])
      tb_error($sformatf("port %0d CNT_PKT_IN %0d, %0d headers in at the pins", p, v, pin_pkt_in[p]));
    sum_in += v;
    ut.read_cnt(p, OFS_FLIT_IN, v);
    if (v != pin_flit_in[p])
      tb_error($sformatf("port %0d CNT_FLIT_IN %0d, %0d flits in at the pins", p, v, pin_flit_in[p]));
    ut.read_cnt(p, OFS_PKT_OUT, v);
    if (v != pin_pkt_out[p])
      tb_error($sformatf("port %0d CNT_PKT_OUT %0d, %0d headers out at the pins", p, v, pin_pkt_out[p]
               ));
    sum_out += v;
    ut.read_cnt(p, OFS_FLIT_OUT, v);
    if (v != pin_flit_out[p])
      tb_error($sformatf(
               "port %0d CNT_FLIT_OUT %0d, %0d flits out at the pins", p, v, pin_flit_out[p]));
    for (int e = 1; e < EVT_CODES; e++) ut.read_cnt(p, 8 * e, got[p][e]);
    bad_headers += sb.port_bad_headers[p];
  end
  ut.read_all_evt(tot);

  // totals are the sums of the ports
  for (int e = 1; e < EVT_CODES; e++) begin
    longint unsigned sum = 0;
    for (int p = 0; p < RADIX; p++) sum += got[p][e];
    if (sum != tot[e])
      tb_error($sformatf("EVT_TOTAL[%0d] = %0d, the ports' CNT_EVT[%0d] add up to %0d", e, tot[e], e,
                         sum));
  end

  // each port against the scoreboard
  for (int p = 0; p < RADIX; p++) begin
    foreach (exact[i]) begin
      int e = exact[i];
      if (e == EVT_RESTAMP && !exact_restamp) continue;
      if (got[p][e] != longint'(fixed[p][e]))
        tb_error($sformatf("port %0d CNT_EVT[%0d] = %0d, model expects %0d", p, e, got[p][e],
                           fixed[p][e]));
    end
    if (got[p][EVT_CRD_EXCESS] != longint'(port_ctl(p).excess_sent))
      tb_error($sformatf("port %0d CNT_EVT[CRD_EXCESS] = %0d, the link model sent %0d excess messages",
                         p, got[p][EVT_CRD_EXCESS], port_ctl(p).excess_sent));
    if (!nonmin_expected() && got[p][EVT_NONMIN] != 0)
      tb_error($sformatf("port %0d CNT_EVT[NONMIN] = %0d with every class minimal", p,
                         got[p][EVT_NONMIN]));
    // NONMIN counts source decisions. A re-route reports none, so a packet can
    // leave non-minimal without one, or leave minimal after its first decision
    // counted one. A packet that never left may have reported one too.
    if (got[p][EVT_NONMIN] + got[p][EVT_REROUTE] < longint'(sb.port_nonmin[p]) ||
        got[p][EVT_NONMIN] > longint'(sb.port_nonmin[p] + flex_in[p]) + got[p][EVT_REROUTE])
      tb_error($sformatf("port %0d CNT_EVT[NONMIN] = %0d, %0d packets from it left non-minimal, %0d re-routes",
                         p, got[p][EVT_NONMIN], sb.port_nonmin[p], got[p][EVT_REROUTE]));
    if (got[p][EVT_DROP_NOROUTE] < longint'(fixed[p][EVT_DROP_NOROUTE]) ||
        got[p][EVT_DROP_DISABLED] < longint'(fixed[p][EVT_DROP_DISABLED]) ||
        got[p][EVT_DROP_NOROUTE] + got[p][EVT_DROP_DISABLED] >
        longint'(fixed[p][EVT_DROP_NOROUTE] + fixed[p][EVT_DROP_DISABLED] + flex_in[p]))
      tb_error($sformatf(
               "port %0d no-route %0d disabled %0d, model expects %0d and %0d with %0d either way",
               p,
               got[p][EVT_DROP_NOROUTE],
               got[p][EVT_DROP_DISABLED],
               fixed[p][EVT_DROP_NOROUTE],
               fixed[p][EVT_DROP_DISABLED],
               flex_in[p]
               ));
    if (link_falls[p] == 0 && got[p][EVT_DROP_LINKDOWN] != 0)
      tb_error($sformatf("port %0d counts %0d DROP_LINKDOWN, its link never fell", p,
                         got[p][EVT_DROP_LINKDOWN]));
    if (got[p][EVT_DROP_LINKDOWN] < longint'(fixed[p][EVT_DROP_LINKDOWN]))
      tb_error($sformatf("port %0d counts %0d DROP_LINKDOWN, %0d packets were cut there", p,
                         got[p][EVT_DROP_LINKDOWN], fixed[p][EVT_DROP_LINKDOWN]));
  end

  // Every header in leaves or is dropped once. A packet cut at an output
  // counts both as sent and as DROP_LINKDOWN, and one that left whole in the
  // loss window after a fall counts as sent only.
  foreach (drop_codes[i]) dropped += tot[drop_codes[i]];
  begin
    longint signed twice = longint'(sum_out + dropped) - longint'(sum_in - bad_headers);
    if (twice != longint'(partial))
      tb_error($sformatf(
               "packets in %0d (less %0d bad headers), out %0d, dropped %0d: %0d counted twice, %0d packets cut at an output",
               sum_in,
               bad_headers,
               sum_out,
               dropped,
               twice,
               partial
               ));
    $display(
        "counters: %0d packets in, %0d out, %0d dropped (crc %0d overflow %0d noroute %0d misroute %0d hoplimit %0d linkdown %0d disabled %0d), %0d bad headers, excess %0d, %s",
        sum_in, sum_out, dropped, tot[EVT_DROP_CRC], tot[EVT_DROP_OVERFLOW],
        tot[EVT_DROP_NOROUTE], tot[EVT_DROP_MISROUTE], tot[EVT_DROP_HOPLIMIT],
        tot[EVT_DROP_LINKDOWN], tot[EVT_DROP_DISABLED], bad_headers, tot[EVT_CRD_EXCESS],
        errors == errors_before ? "match" : "MISMATCH");
  end
endtask

// ---------------------------------------------------------------- helpers

function automatic rvr_packet unroutable_packet(int src, int len = 1);
  rvr_packet p = gen_packet(src, -1, len);
  p.flit[0][HDR_GROUP_LSB+:HDR_GROUP_BITS] = (OWN_GROUP + 600) % GROUPS;
  p.seal();
  return p;
endfunction

task automatic wait_idle(int limit = 20000);
  for (int i = 0; i < limit; i++) begin
    if (!links_busy() && flit_idle > 64) return;
    @(posedge clk);
  end
  tb_error("router not idle");
endtask

task automatic wait_link_state(int p, bit up, int limit = 3000);
  for (int i = 0; i < limit && port_ctl(p).up != up; i++) @(posedge clk);
  if (port_ctl(p).up != up) tb_error($sformatf("port %0d link did not go %s", p, up ? "up" : "down"));
endtask

// link_en off and on again, with a change of the port's input or peer
// registers in between
task automatic relink(int p, logic [15:0] addr = '0, logic [31:0] data = '0);
  ut.set_link_en(p, 0);
  wait_link_state(p, 0);
  repeat (8) @(posedge clk);
  if (addr != '0) ut.wr(addr, data);
  ut.set_link_en(p, 1);
  wait_link_state(p, 1);
  repeat (40) @(posedge clk);
endtask

// ---------------------------------------------------------------- register map

int area_errors;
string area_name;

function automatic void area(string name);
  if (area_name != "")
    $display("regmap: %-28s %s (%0d errors)", area_name, errors == area_errors ? "ok" : "FAIL",
             errors - area_errors);
  area_name   = name;
  area_errors = errors;
endfunction

// PORT_STATUS bits this router drives itself, and PORT_RCF of an idle output
// with no fence and no advertisement since reset
localparam [31:0] STATUS_OWN_BITS = 32'hF000_FFFF;
localparam [31:0] RCF_IDLE = 32'h0000_0008;

// PORT_STATUS [27:16] follows the next router's VC-empty vector, also with
// the link down. Each link model holds a different pair of VCs busy, and
// the register must show the pins.
task automatic check_peer_vc_empty();
  logic [31:0] data;
  for (int round = 0; round < 2; round++) begin
    for (int p = 0; p < RADIX; p++) begin
      port_ctl(p).vc_hold = '0;
      if (round == 0) begin
        port_ctl(p).vc_hold[p%VCS] = 1;
        port_ctl(p).vc_hold[(p+5)%VCS] = 1;
      end
    end
    repeat (8) @(posedge clk);
    for (int p = 0; p < RADIX; p++) begin
      ut.rd(ut.port_reg(p, PREG_STATUS), data);
      if (data[27:16] !== out_vc_empty[p*VCS+:VCS] || data[27:16] !== ~port_ctl(p).vc_hold)
        tb_error($sformatf("port %0d PORT_STATUS %h, next router's VC-empty pins %h", p, data,
                           out_vc_empty[p*VCS+:VCS]));
    end
  end
endtask

// reset value of every register, checked before bring-up
task automatic walk_reset_values();
  area("reset values, globals");
  step_rd(REG_ID, ID_VALUE, '1, AXI_RESP_OKAY, "ID");
  step_rd(REG_BUILD, 32'(RADIX) | (32'(BUF_FLITS) << 8) | (32'(VCS) << 20), '1, AXI_RESP_OKAY,
          "BUILD");
  step_rd(REG_OWN_ID, 0, '1, AXI_RESP_OKAY, "OWN_ID");
  step_rd(REG_HOP_LIMIT, HOP_LIMIT_RESET, '1, AXI_RESP_OKAY, "HOP_LIMIT");
  step_rd(REG_QUIESCE_BOUND, QUIESCE_RESET, '1, AXI_RESP_OKAY, "QUIESCE_BOUND");
  step_rd(REG_CLASS_MODE, 0, '1, AXI_RESP_OKAY, "CLASS_MODE");
  step_rd(REG_CLASS_BIAS, 0, '1, AXI_RESP_OKAY, "CLASS_BIAS");
  step_rd(REG_IRQ_STATUS, 0, '1, AXI_RESP_OKAY, "IRQ_STATUS");
  step_rd(REG_IRQ_ENABLE, 0, '1, AXI_RESP_OKAY, "IRQ_ENABLE");
  step_rd(REG_ROUTE_VERSION, 0, '1, AXI_RESP_OKAY, "ROUTE_VERSION");
  step_rd(REG_STATS_CTRL, 0, '1, AXI_RESP_OKAY, "STATS_CTRL reads zero");
  step_rd(REG_BANK_CMD, 0, '1, AXI_RESP_OKAY, "BANK_CMD reads zero");
  step_rd(REG_BANK_STATUS, 32'h4, 32'hFF, AXI_RESP_OKAY, "BANK_STATUS");
  step_rd(REG_TBL_ADDR, 0, '1, AXI_RESP_OKAY, "TBL_ADDR");
  step_rd(REG_TBL_DATA0, 0, '1, AXI_RESP_OKAY, "TBL_DATA0");
  step_rd(REG_TBL_DATA1, 0, '1, AXI_RESP_OKAY, "TBL_DATA1");
  step_rd(REG_TBL_CMD, 0, '1, AXI_RESP_OKAY, "TBL_CMD reads zero");
  step_rd(REG_ERR_CAPTURE, 0, '1, AXI_RESP_OKAY, "ERR_CAPTURE");
  step_rd(REG_LINK_EVENT0, 0, '1, AXI_RESP_OKAY, "LINK_EVENT0");
  step_rd(REG_LINK_EVENT1, 0, '1, AXI_RESP_OKAY, "LINK_EVENT1");
  step_rd(REG_CRD_EXCESS0, 0, '1, AXI_RESP_OKAY, "CRD_EXCESS0");
  step_rd(REG_CRD_EXCESS1, 0, '1, AXI_RESP_OKAY, "CRD_EXCESS1");
  for (int b = 1; b < 4; b++) step_rd(REG_ID + 16'(b), ID_VALUE, '1, AXI_RESP_OKAY, "ID byte address");
  run_steps();

  area("reset values, adaptive range");
  step_rd(ADDR_HINT_CFG, 32'h400, '1, AXI_RESP_OKAY, "HINT_CFG");
  step_rd(ADDR_OCC_THRESH, occ_thresh_reset(), '1, AXI_RESP_OKAY, "OCC_THRESH");
  run_steps();

  area("reset values, reconfiguration");
  step_rd(ADDR_RCF_CMD, 0, '1, AXI_RESP_OKAY, "RCF_CMD reads zero");
  step_rd(ADDR_RCF_PORTS0, 0, '1, AXI_RESP_OKAY, "RCF_PORTS0");
  step_rd(ADDR_RCF_PORTS1, 0, '1, AXI_RESP_OKAY, "RCF_PORTS1");
  step_rd(ADDR_RCF_STATUS, 0, '1, AXI_RESP_OKAY, "RCF_STATUS");
  step_rd(ADDR_EPOCH_SEEN, 0, '1, AXI_RESP_OKAY, "EPOCH_SEEN");
  step_rd(ADDR_RCF_DONE0, 0, '1, AXI_RESP_OKAY, "RCF_DONE0");
  step_rd(ADDR_RCF_DONE1, 0, '1, AXI_RESP_OKAY, "RCF_DONE1");
  run_steps();

  area("reset values, event totals");
  for (int e = 1; e < EVT_CODES; e++) begin
    step_rd(REG_EVT_BASE + 16'(8 * e), 0, '1, AXI_RESP_OKAY, "EVT_TOTAL low");
    step_rd(REG_EVT_BASE + 16'(8 * e + 4), 0, '1, AXI_RESP_OKAY, "EVT_TOTAL high");
  end
  run_steps();

  area("reset values, port registers");
  for (int p = 0; p < RADIX; p++) begin
    step_rd(ut.port_reg(p, PREG_CFG), 0, '1, AXI_RESP_OKAY, "PORT_CFG");
    step_rd(ut.port_reg(p, PREG_RSV_VC), 32'hFFF, '1, AXI_RESP_OKAY, "PORT_RSV_VC");
    step_rd(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_3210, '1, AXI_RESP_OKAY, "PORT_VC_MAP0");
    step_rd(ut.port_reg(p, PREG_VC_MAP1), 32'h0000_BA98, '1, AXI_RESP_OKAY, "PORT_VC_MAP1");
    step_rd(ut.port_reg(p, PREG_STATUS), 0, STATUS_OWN_BITS, AXI_RESP_OKAY, "PORT_STATUS");
    step_rd(ut.port_reg(p, PREG_RCF), RCF_IDLE, '1, AXI_RESP_OKAY, "PORT_RCF");
    step_rd(ut.port_reg(p, PREG_DS_POOL), 32'h0FFF_0194, '1, AXI_RESP_OKAY, "PORT_DS_POOL");
    step_rd(ut.port_reg(p, PREG_RSV_VC) + 16'd2, 32'hFFF, '1, AXI_RESP_OKAY,
            "PORT_RSV_VC byte address");
  end
  run_steps();
  check_peer_vc_empty();

  area("reset values, port counters");
  for (int p = 0; p < RADIX; p++) begin
    for (int e = 1; e < EVT_CODES; e++) begin
      step_rd(cnt_addr(p, 8 * e), 0, '1, AXI_RESP_OKAY, "CNT_EVT low");
      step_rd(cnt_addr(p, 8 * e + 4), 0, '1, AXI_RESP_OKAY, "CNT_EVT high");
    end
    for (int c = OFS_PKT_IN; c <= OFS_FLIT_OUT; c += 8) begin
      step_rd(cnt_addr(p, c), 0, '1, AXI_RESP_OKAY, "packet and flit counter low");
      step_rd(cnt_addr(p, c + 4), 0, '1, AXI_RESP_OKAY, "packet and flit counter high");
    end
  end
  run_steps();
endtask

// holes, read-only registers and ports above RADIX
task automatic walk_refusals();
  logic [15:0] holes[$];
  area("holes answer DECERR");
  holes = '{16'h001C, 16'h004C, 16'h0068, 16'h007C, 16'h00A8, 16'h00FC, 16'h0100, 16'h0104,
            16'h0180, 16'h01FC, 16'h0200, 16'h0800, 16'h0FFC, 16'h1800, 16'h2000, 16'h3FFC,
            16'h8000, 16'hFFFC};
  for (int p = 0; p < RADIX; p++) begin
    holes.push_back(ut.port_reg(p, 5'h1C));
    holes.push_back(cnt_addr(p, 'h00));
    holes.push_back(cnt_addr(p, 'h04));
    holes.push_back(cnt_addr(p, 'hA0));
    holes.push_back(cnt_addr(p, 'hFC));
  end
  if (RADIX < 64) begin
    for (int o = 0; o < 'h20; o += 4) holes.push_back(ut.port_reg(RADIX, o[4:0]));
    holes.push_back(REG_PORT_BASE + 16'h07FC);
    holes.push_back(cnt_addr(RADIX, OFS_PKT_IN));
    holes.push_back(cnt_addr(RADIX, 8));
    holes.push_back(cnt_addr(63, OFS_FLIT_OUT));
  end
  foreach (holes[i]) begin
    step_rd(holes[i], 0, '1, AXI_RESP_DECERR);
    step_wr(holes[i], 32'hFFFF_FFFF, 4'hF, AXI_RESP_DECERR);
  end
  run_steps();

  area("read-only registers");
  step_wr(REG_ID, 32'h1234_5678, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_BUILD, 32'h0, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_ROUTE_VERSION, 32'h5, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_BANK_STATUS, 32'h0, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_ERR_CAPTURE, 32'h8000_0001, 4'hF, AXI_RESP_DECERR);
  step_wr(ADDR_RCF_STATUS, 32'h11, 4'hF, AXI_RESP_DECERR);
  step_wr(ADDR_RCF_DONE0, 32'h1, 4'hF, AXI_RESP_DECERR);
  step_wr(ADDR_RCF_DONE1, 32'h1, 4'hF, AXI_RESP_DECERR);
  // write-one-to-clear registers accept writes, also for ports that do not exist
  step_wr(REG_LINK_EVENT1, '1);
  step_wr(REG_CRD_EXCESS1, '1);
  step_wr(ADDR_EPOCH_SEEN, '1);
  step_wr(REG_IRQ_STATUS, '1);
  step_wr(REG_EVT_BASE + 16'h8, 32'h7, 4'hF, AXI_RESP_DECERR);
  step_wr(REG_EVT_BASE + 16'h7C, 32'h7, 4'hF, AXI_RESP_DECERR);
  for (int p = 0; p < RADIX; p += (RADIX > 4 ? 5 : 1)) begin
    step_wr(ut.port_reg(p, PREG_STATUS), 32'h7, 4'hF, AXI_RESP_DECERR);
    step_wr(cnt_addr(p, OFS_PKT_IN), 32'h7, 4'hF, AXI_RESP_DECERR);
    step_wr(cnt_addr(p, 8 * EVT_DROP_NOROUTE + 4), 32'h7, 4'hF, AXI_RESP_DECERR);
    step_rd(cnt_addr(p, OFS_PKT_IN), 0, '1, AXI_RESP_OKAY, "counter after a refused write");
  end
  step_rd(REG_ID, ID_VALUE, '1, AXI_RESP_OKAY, "ID after write");
  step_rd(REG_BUILD, 32'(RADIX) | (32'(BUF_FLITS) << 8) | (32'(VCS) << 20), '1, AXI_RESP_OKAY,
          "BUILD after write");
  step_rd(REG_ERR_CAPTURE, 0, '1, AXI_RESP_OKAY, "ERR_CAPTURE after write");
  step_rd(REG_EVT_BASE + 16'h8, 0, '1, AXI_RESP_OKAY, "EVT_TOTAL after write");
  run_steps();
endtask

// field widths, strobes and value refusals of the read-write registers
task automatic walk_fields();
  logic [31:0] ports0 = RADIX >= 32 ? '1 : (32'h1 << RADIX) - 1;
  logic [31:0] ports1 = RADIX >= 64 ? '1 : (RADIX > 32 ? (32'h1 << (RADIX - 32)) - 1 : 0);
  area("global field widths");
  step_wr(REG_OWN_ID, '1);
  step_rd(REG_OWN_ID, 32'h001F_03FF, '1, AXI_RESP_OKAY, "OWN_ID width");
  step_wr(REG_OWN_ID, 0);
  step_wr(REG_HOP_LIMIT, '1);
  step_rd(REG_HOP_LIMIT, 32'hF, '1, AXI_RESP_OKAY, "HOP_LIMIT width");
  step_wr(REG_HOP_LIMIT, HOP_LIMIT_RESET);
  step_wr(REG_QUIESCE_BOUND, '1);
  step_rd(REG_QUIESCE_BOUND, 32'h1FF, '1, AXI_RESP_OKAY, "QUIESCE_BOUND width");
  step_wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  step_wr(REG_CLASS_BIAS, '1);
  step_rd(REG_CLASS_BIAS, '1, '1, AXI_RESP_OKAY, "CLASS_BIAS width");
  step_wr(REG_CLASS_BIAS, 0);
  step_wr(REG_IRQ_ENABLE, '1);
  step_rd(REG_IRQ_ENABLE, 32'h1FF, '1, AXI_RESP_OKAY, "IRQ_ENABLE width");
  step_wr(REG_IRQ_ENABLE, 0);
  step_wr(REG_TBL_ADDR, '1);
  step_rd(REG_TBL_ADDR, 32'h0013_03FF, '1, AXI_RESP_OKAY, "TBL_ADDR width");
  step_wr(REG_TBL_ADDR, 0);
  step_wr(REG_TBL_DATA0, '1);
  step_rd(REG_TBL_DATA0, '1, '1, AXI_RESP_OKAY, "TBL_DATA0 width");
  step_wr(REG_TBL_DATA0, 0);
  step_wr(REG_TBL_DATA1, '1);
  step_rd(REG_TBL_DATA1, 32'hFFF, '1, AXI_RESP_OKAY, "TBL_DATA1 width");
  step_wr(REG_TBL_DATA1, 0);
  step_wr(REG_OWN_ID, '1, 4'b0100);
  step_rd(REG_OWN_ID, 32'h001F_0000, '1, AXI_RESP_OKAY, "OWN_ID byte 2");
  step_wr(REG_OWN_ID, '1, 4'b0011);
  step_rd(REG_OWN_ID, 32'h001F_03FF, '1, AXI_RESP_OKAY, "OWN_ID bytes 1 and 0");
  step_wr(REG_OWN_ID, 0);
  run_steps();

  area("CLASS_MODE refusal");
  step_wr(REG_CLASS_MODE, '1, 4'hF, AXI_RESP_SLVERR);
  step_rd(REG_CLASS_MODE, 0, '1, AXI_RESP_OKAY, "CLASS_MODE after refused write");
  step_wr(REG_CLASS_MODE, 32'hFC);
  step_rd(REG_CLASS_MODE, 32'hFC, '1, AXI_RESP_OKAY, "CLASS_MODE classes 1 to 3");
  step_wr(REG_CLASS_MODE, 32'h01, 4'hF, AXI_RESP_SLVERR);
  step_rd(REG_CLASS_MODE, 32'hFC, '1, AXI_RESP_OKAY, "CLASS_MODE after refused write");
  step_wr(REG_CLASS_MODE, 32'hFF02, 4'b0010);
  step_rd(REG_CLASS_MODE, 32'hFC, '1, AXI_RESP_OKAY, "CLASS_MODE byte 1 only");
  step_wr(REG_CLASS_MODE, 0);
  run_steps();

  area("adaptive range widths");
  step_wr(ADDR_HINT_CFG, '1);
  step_rd(ADDR_HINT_CFG, 32'h0001_0FFF, '1, AXI_RESP_OKAY, "HINT_CFG width");
  step_wr(ADDR_HINT_CFG, 32'h400);
  step_wr(ADDR_OCC_THRESH, '1);
  step_rd(ADDR_OCC_THRESH, 32'h3FFF_FFFF, '1, AXI_RESP_OKAY, "OCC_THRESH width");
  step_wr(ADDR_OCC_THRESH, occ_thresh_reset());
  run_steps();

  area("command registers");
  step_wr(REG_BANK_CMD, 32'h11, 4'b0001, AXI_RESP_SLVERR);
  step_wr(REG_BANK_CMD, 32'h0, 4'hF, AXI_RESP_SLVERR);
  step_wr(REG_TBL_CMD, 32'h1, 4'b1110, AXI_RESP_SLVERR);
  step_wr(REG_TBL_CMD, 32'h3, 4'hF, AXI_RESP_SLVERR);
  step_wr(REG_STATS_CTRL, 32'h1, 4'b0011, AXI_RESP_SLVERR);
  step_wr(REG_STATS_CTRL, 32'h0);
  step_wr(REG_STATS_CTRL, 32'h7);
  if (RADIX < 64) step_wr(REG_STATS_CTRL, 32'h4 | (32'(RADIX) << 16), 4'hF, AXI_RESP_SLVERR);
  step_wr(REG_STATS_CTRL, 32'h4 | (32'(RADIX - 1) << 16));
  step_rd(REG_BANK_STATUS, 32'h4, 32'hFF, AXI_RESP_OKAY, "BANK_STATUS after refused commands");
  run_steps();

  area("reconfiguration registers");
  step_wr(ADDR_RCF_PORTS0, '1);
  step_rd(ADDR_RCF_PORTS0, ports0, '1, AXI_RESP_OKAY, "RCF_PORTS0 width");
  step_wr(ADDR_RCF_PORTS1, '1);
  step_rd(ADDR_RCF_PORTS1, ports1, '1, AXI_RESP_OKAY, "RCF_PORTS1 width");
  step_wr(ADDR_RCF_CMD, 32'h0003_0001, 4'b0111, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h40, '1, AXI_RESP_OKAY, "RCF_STATUS after partial strobes");
  step_wr(ADDR_RCF_CMD, 32'h0003_0002, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h40, '1, AXI_RESP_OKAY, "RCF_STATUS after command 2");
  step_wr(ADDR_RCF_CMD, 32'h0003_0C01, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h40, '1, AXI_RESP_OKAY, "RCF_STATUS after entry 12");
  step_wr(ADDR_RCF_CMD, 32'h000C_0001, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h40, '1, AXI_RESP_OKAY, "RCF_STATUS after VC 12");
  // entry 0 is class 0 level 0, and VC 1 carries level 1
  step_wr(ADDR_RCF_CMD, 32'h0001_0001, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h50, '1, AXI_RESP_OKAY, "RCF_STATUS LEVEL at port 0");
  // VC 3 is level 0 too, but no link is up, so no peer has advertised it
  step_wr(ADDR_RCF_CMD, 32'h0003_0001, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h60, '1, AXI_RESP_OKAY, "RCF_STATUS PEER at port 0");
  step_wr(ADDR_RCF_PORTS0, 0);
  step_wr(ADDR_RCF_PORTS1, 0);
  step_wr(ADDR_RCF_CMD, 32'h0003_0001, 4'hF, AXI_RESP_SLVERR);
  step_rd(ADDR_RCF_STATUS, 32'h40, '1, AXI_RESP_OKAY, "RCF_STATUS after an empty list");
  step_wr(REG_QUIESCE_BOUND, 32'd511);
  step_rd(REG_QUIESCE_BOUND, 32'd511, '1, AXI_RESP_OKAY, "QUIESCE_BOUND 511 stored");
  step_wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  run_steps();

  area("port field widths and maps");
  for (int p = 0; p < RADIX; p += (RADIX > 4 ? RADIX / 4 - 1 : 1)) begin
    step_wr(ut.port_reg(p, PREG_CFG), 32'hFFFF_FFDF);
    step_rd(ut.port_reg(p, PREG_CFG), 32'h0000_0F13, '1, AXI_RESP_OKAY, "PORT_CFG width");
    step_wr(ut.port_reg(p, PREG_CFG), 0);
    step_wr(ut.port_reg(p, PREG_RSV_VC), '1);
    step_rd(ut.port_reg(p, PREG_RSV_VC), 32'hFFF, '1, AXI_RESP_OKAY, "PORT_RSV_VC width");
    step_wr(ut.port_reg(p, PREG_RSV_VC), 32'h0F0);
    step_rd(ut.port_reg(p, PREG_RSV_VC), 32'h0F0, '1, AXI_RESP_OKAY, "PORT_RSV_VC");
    step_wr(ut.port_reg(p, PREG_RSV_VC), 32'hFFF);
    step_wr(ut.port_reg(p, PREG_DS_POOL), '1);
    step_rd(ut.port_reg(p, PREG_DS_POOL), 32'h0FFF_03FF, '1, AXI_RESP_OKAY, "PORT_DS_POOL width");
    step_wr(ut.port_reg(p, PREG_DS_POOL), 32'h0FFF_0194);
    step_wr(ut.port_reg(p, PREG_RCF), '1, 4'hF, AXI_RESP_DECERR);
    step_rd(ut.port_reg(p, PREG_RCF), RCF_IDLE, '1, AXI_RESP_OKAY, "PORT_RCF after a refused write");
    // two classes of one level may share a VC, two levels may not
    step_wr(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_0210);
    step_rd(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_0210, '1, AXI_RESP_OKAY, "map with a shared VC");
    step_wr(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_3200, 4'hF, AXI_RESP_SLVERR);
    step_wr(ut.port_reg(p, PREG_VC_MAP1), 32'h0000_CA98, 4'hF, AXI_RESP_SLVERR);
    step_wr(ut.port_reg(p, PREG_VC_MAP1), 32'h0000_BA90, 4'hF, AXI_RESP_SLVERR);
    step_rd(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_0210, '1, AXI_RESP_OKAY, "map after refusals");
    step_wr(ut.port_reg(p, PREG_VC_MAP0), 32'h7654_3210);
    step_wr(ut.port_reg(p, PREG_VC_MAP1), 32'hFFFF_BA98);
    step_rd(ut.port_reg(p, PREG_VC_MAP1), 32'h0000_BA98, '1, AXI_RESP_OKAY, "PORT_VC_MAP1 unused bits");
  end
  run_steps();
endtask

// Status bits and interrupt lines for every source, with the links up.
task automatic walk_irq_sources();
  logic [31:0] data;
  logic [31:0] expect_mask;
  int q;
  int r;
  rvr_packet p;
  int status;
  int at;

  area("link change and LINK_EVENT");
  expect_mask = '0;
  foreach (active_ports[k]) if (active_ports[k] < 32) expect_mask[active_ports[k]] = 1;
  ut.rd_expect(REG_LINK_EVENT0, expect_mask, '1, "LINK_EVENT0 after bring-up");
  ut.rd_expect(REG_LINK_EVENT1, 0, RADIX > 32 ? 32'h0 : '1, "LINK_EVENT1 after bring-up");
  q = active_ports[0];
  ut.wr_strb(REG_LINK_EVENT0, 32'h1 << q, 4'b0000 | (4'hF & ~(4'h1 << (q / 8))), AXI_RESP_OKAY);
  ut.rd_expect(REG_LINK_EVENT0, expect_mask, '1, "LINK_EVENT0 clear without its strobe");
  ut.wr(REG_LINK_EVENT0, '1);
  ut.rd_expect(REG_LINK_EVENT0, 0, '1, "LINK_EVENT0 after clear");
  ut.wr(REG_IRQ_STATUS, 32'h3F);
  port_ctl(q).drop(20, 0);
  wait_link_state(q, 0);
  wait_link_state(q, 1);
  repeat (20) @(posedge clk);
  ut.rd_expect(REG_LINK_EVENT0, 32'h1 << q, '1, "LINK_EVENT0 after a flap");
  irq_source_check(IRQ_LINK_CHANGE, "link change");
  ut.wr(REG_LINK_EVENT0, '1);

  area("reconfiguration done");
  ut.bank_cmd(BANK_CMD_OPEN, 1 - model.active_bank);
  ut.bank_cmd(BANK_CMD_CLOSE, 1 - model.active_bank);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  irq_source_check(IRQ_RECONFIG_DONE, "commit");

  area("framing error and ERR_CAPTURE");
  ut.rd_expect(REG_ERR_CAPTURE, 0, '1, "ERR_CAPTURE before errors");
  // stray flits on every input in one cycle: the lowest port is captured
  @(negedge clk);
  foreach (active_ports[k]) begin
    p = sb.make(active_ports[k], 2, 0, 1, 20'h0, 32'h0);
    p.frame = FRAME_STRAY;
    p.stray_flits = 1;
    port_ctl(active_ports[k]).send(p);
  end
  wait_idle();
  // the framing events reach the control plane some cycles after the flits, and
  // ERR_CAPTURE loads in the cycle that sets the status bit
  begin
    logic [31:0] status;
    status = '0;
    for (int i = 0; i < 50 && !status[IRQ_ERR_FRAMING]; i++) begin
      repeat (4) @(posedge clk);
      ut.rd(REG_IRQ_STATUS, status);
    end
    if (!status[IRQ_ERR_FRAMING]) tb_error("IRQ_STATUS framing bit not set after stray flits");
  end
  ut.rd_expect(REG_ERR_CAPTURE, 32'h8000_0000 | (32'(EVT_FRAMING) << 8) | 32'(active_ports[0]),
               '1, "ERR_CAPTURE, stray flits on every port");
  irq_source_check(IRQ_ERR_FRAMING, "framing error");
  ut.rd_expect(REG_ERR_CAPTURE, 0, '1, "ERR_CAPTURE after clear");

  area("credit overflow");
  q = active_ports[active_ports.size()-1];
  relink(q, ut.port_reg(q, PREG_RSV_VC), 32'h7FF);
  model.rsv_vc[q] = 12'h7FF;
  ut.wr(REG_IRQ_STATUS, 32'h3F);
  p = gen_packet(q, -1, 4);
  p.vc = 11;
  p.force_pool = POOL_RESERVED;
  port_ctl(q).send(p);
  wait_idle();
  ut.rd_expect(REG_ERR_CAPTURE, 32'h8000_0000 | (32'(EVT_DROP_OVERFLOW) << 8) | 32'(q), '1,
               "ERR_CAPTURE, overflow");
  irq_source_check(IRQ_ERR_OVERFLOW, "credit overflow");
  relink(q, ut.port_reg(q, PREG_RSV_VC), 32'hFFF);
  model.rsv_vc[q] = 12'hFFF;

  area("credit excess");
  ut.wr(REG_IRQ_STATUS, 32'h3F);
  ut.wr(REG_LINK_EVENT0, '1);
  ut.wr(REG_LINK_EVENT1, '1);
  q = active_ports[1];
  r = active_ports[active_ports.size()-1];
  for (int i = 0; i < 2; i++) begin
    rvr_link_ctl c = port_ctl(i == 0 ? q : r);
    c.excess_pool = POOL_RESERVED;
    c.excess_vc = 4;
    c.excess_count = 1;
  end
  // both in one cycle: the lower port is captured
  @(negedge clk);
  port_ctl(q).excess_req = 1;
  port_ctl(r).excess_req = 1;
  repeat (40) @(posedge clk);
  if (port_ctl(q).excess_req || port_ctl(r).excess_req) tb_error("excess credits not sent");
  expect_mask = '0;
  if (q < 32) expect_mask[q] = 1;
  if (r < 32) expect_mask[r] = 1;
  ut.rd_expect(REG_CRD_EXCESS0, expect_mask, '1, "CRD_EXCESS0");
  ut.rd_expect(REG_ERR_CAPTURE, 32'h8000_0000 | (32'(EVT_CRD_EXCESS) << 8) | 32'(q), '1,
               "ERR_CAPTURE, excess on two ports");
  ut.wr(REG_CRD_EXCESS0, 32'h1 << q);
  expect_mask[q] = 0;
  ut.rd_expect(REG_CRD_EXCESS0, expect_mask, '1, "CRD_EXCESS0 after clearing one bit");
  irq_source_check(IRQ_CRD_EXCESS, "credit excess");
  ut.wr(REG_CRD_EXCESS0, '1);

  area("reconfiguration abort");
  begin
    // a bound of one cycle against a stream of 9-flit packets on the old VC
    int x = local_ports.size() > 0 ? local_ports[0] : active_ports[1];
    bit [63:0] ports = '0;
    int entry = 1 * LEVELS + 0;
    int tries = 0;
    ports[x] = 1;
    calm_links();
    ut.wr(REG_QUIESCE_BOUND, 1);
    ut.wr(REG_IRQ_STATUS, 32'h3F);
    traffic_on = 1;
    fork
      while (traffic_on) begin
        foreach (term_ports[k])
        if (port_ctl(term_ports[k]).queued() < 4)
          port_ctl(term_ports[k]).send(gen_packet(term_ports[k], x, MAX_PKT, 1));
        @(posedge clk);
      end
    join_none
    repeat (200) @(posedge clk);
    status = 0;
    while (status != 2 && tries < 12) begin
      int vc = model.vc_map[x][entry] == 3 ? 6 : 3;
      ut.remap(ports, entry, vc, status, at);
      tries++;
    end
    traffic_on = 0;
    ut.wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
    wait_idle();
    if (status != 2) tb_error($sformatf("no remap aborted in %0d tries with a bound of 1", tries));
    else irq_source_check(IRQ_RECONFIG_ABORT, "remap abort");
  end

  area("EPOCH_SEEN");
  ut.rd(ADDR_EPOCH_SEEN, data);
  if (data[model.active_bank] !== 1'b1)
    tb_error($sformatf("EPOCH_SEEN %h after traffic in epoch %0d", data, model.active_bank));
  ut.wr_strb(ADDR_EPOCH_SEEN, 32'h3, 4'b1110, AXI_RESP_OKAY);
  ut.rd_expect(ADDR_EPOCH_SEEN, data, '1, "EPOCH_SEEN clear without its strobe");
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  ut.rd_expect(ADDR_EPOCH_SEEN, 0, '1, "EPOCH_SEEN after clear");
  area("");
endtask

task automatic test_regmap();
  walk_reset_values();
  walk_refusals();
  walk_fields();
  area("");
  setup(0);
  calm_links();
  walk_irq_sources();
endtask

// ---------------------------------------------------------------- statistics

// Drops on every port in one cycle, for several reasons, then a drop in
// every cycle on every port.
task automatic test_stats_drops();
  rvr_packet p;
  int start;
  int x;
  calm_links();

  // one unroutable packet per input, all headers in one cycle
  start = all_head_cycles;
  @(negedge clk);
  foreach (active_ports[k]) port_ctl(active_ports[k]).send(unroutable_packet(active_ports[k]));
  wait_idle();

  // mixed reasons in one cycle
  @(negedge clk);
  foreach (active_ports[k]) begin
    int src = active_ports[k];
    case (role_of[src])
      ROLE_TERMINAL: p = unroutable_packet(src, 3);
      ROLE_LOCAL: begin
        p = gen_packet(src, -1, 2);
        p.flit[0][HDR_RW_LSB+RW_HOPS_LSB+:RW_HOPS_BITS] = model.hop_limit + 1;
      end
      default: begin
        p = gen_packet(src, pick(global_ports), 5);
        p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = make_rw(1, 0, 0, 0, model.active_bank, 1);
      end
    endcase
    port_ctl(src).send(p);
  end
  wait_idle();

  // bad CRC on every input in one cycle
  @(negedge clk);
  foreach (active_ports[k]) begin
    int bad_bit = TAIL_CRC_LSB + $urandom_range(31);
    p = gen_packet(active_ports[k], -1, MAX_PKT);
    p.flit[p.len-1][bad_bit] = ~p.flit[p.len-1][bad_bit];
    p.corrupt_crc = 1;
    port_ctl(active_ports[k]).send(p);
  end
  wait_idle();

  // the only route of every packet is a switched-off port
  x = term_ports[0];
  ut.set_enable(x, 0);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  @(negedge clk);
  foreach (active_ports[k]) port_ctl(active_ports[k]).send(gen_packet(active_ports[k], x, 2));
  wait_idle();
  ut.set_enable(x, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  if (all_head_cycles - start < 4)
    tb_error($sformatf("only %0d of 4 rounds had a header on every input in one cycle",
                       all_head_cycles - start));

  // a drop in every cycle on every port, spread over the VCs for credits
  start = all_head_cycles;
  @(negedge clk);
  foreach (active_ports[k])
    for (int i = 0; i < 60; i++) begin
      p = unroutable_packet(active_ports[k]);
      p.vc = i % VCS;
      port_ctl(active_ports[k]).send(p);
    end
  wait_idle();
  $display("stats_drops: %0d cycles with a header on every input, %0d ports", all_head_cycles - start,
           active_ports.size());
  if (all_head_cycles - start < 40)
    tb_error($sformatf("sustained round: only %0d cycles with a drop on every input", all_head_cycles -
                       start));
endtask

// Counters that move in every cycle, read by software in the meantime. The
// low-word read fixes the value, so its handshakes give the bounds.
task automatic read_watched(int offset, output longint unsigned value, output read_bound_t bound);
  logic [31:0] lo, hi;
  read_log.delete();
  ut.rd(cnt_addr(watch_port, offset), lo);
  // the monitor records the handshake at the same edge
  #0.01;
  if (read_log.size() == 0) tb_error("no read handshake recorded");
  else bound = read_log[$];
  ut.rd(cnt_addr(watch_port, offset + 4), hi);
  value = {hi, lo};
endtask

task automatic test_stats_atomic();
  int src = term_ports[0];
  int dst = active_ports[active_ports.size()-1] == src ? active_ports[0] :
      active_ports[active_ports.size()-1];
  int dropper = active_ports[1];
  int stream_ends[2] = '{src, dst};
  longint unsigned v;
  longint unsigned last_in = 0;
  longint unsigned last_drop = 0;
  read_bound_t bound;
  int moved = 0;
  calm_links();
  watch_port = src;
  watch_base_in = 0;

  // a full-rate stream into src and one unroutable packet per cycle at dropper
  traffic_on = 1;
  fork
    while (traffic_on) begin
      rvr_link_ctl c = port_ctl(src);
      rvr_link_ctl d = port_ctl(dropper);
      if (c.queued() < 12) c.send(gen_packet(src, dst, MAX_PKT));
      if (d.queued() < 24) begin
        rvr_packet p = unroutable_packet(dropper);
        p.vc = $urandom_range(VCS - 1);
        d.send(p);
      end
      @(posedge clk);
    end
  join_none
  repeat (200) @(posedge clk);

  for (int i = 0; i < 120; i++) begin
    read_watched(OFS_FLIT_IN, v, bound);
    if (v < bound.lower_in || v > bound.upper_in)
      tb_error($sformatf(
               "CNT_FLIT_IN reads %0d, the pins give %0d at 4 cycles before the address (cycle %0d) and %0d at the data (cycle %0d)",
               v,
               bound.lower_in,
               bound.ar,
               bound.upper_in,
               bound.r
               ));
    if (v < last_in) tb_error($sformatf("CNT_FLIT_IN went back from %0d to %0d", last_in, v));
    if (v > last_in + 8) moved++;
    last_in = v;
    ut.read_cnt(dropper, 8 * EVT_DROP_NOROUTE, v);
    if (v < last_drop) tb_error($sformatf("CNT_EVT[NOROUTE] went back from %0d to %0d", last_drop, v));
    if (v > pin_pkt_in[dropper])
      tb_error($sformatf("CNT_EVT[NOROUTE] %0d above the %0d headers in", v, pin_pkt_in[dropper]));
    last_drop = v;
  end
  if (moved < 100) tb_error($sformatf("CNT_FLIT_IN moved between only %0d of 120 reads", moved));

  // a clear of the port under traffic: counts restart between the address
  // handshake and the response
  ut.wr(REG_STATS_CTRL, 32'h4 | (32'(src) << 16));
  #0.01;
  watch_base_in = ring_in[aw_cycle%RING];
  begin
    longint unsigned after_b = ring_in[b_cycle%RING];
    for (int i = 0; i < 30; i++) begin
      read_watched(OFS_FLIT_IN, v, bound);
      if (v + watch_base_in > bound.upper_in || v + after_b < bound.lower_in)
        tb_error($sformatf(
                 "CNT_FLIT_IN after a clear reads %0d, pins give %0d to %0d since the clear",
                 v,
                 bound.lower_in - after_b,
                 bound.upper_in - watch_base_in
                 ));
    end
  end
  traffic_on = 0;
  wait_idle();

  // The clear under traffic leaves src's counters between two bounds, so
  // src is cleared again while idle and its tallies restart from zero. The
  // stream's packets left at dst, so dst is cleared with it, or the final
  // balance would see them leave without having come in. Every packet from
  // src has been delivered by now.
  foreach (sb.live[id])
    if (sb.live[id].src_port == src)
      tb_error($sformatf("packet %0d from port %0d not delivered", id, src));
  foreach (stream_ends[i]) begin
    int p = stream_ends[i];
    ut.wr(REG_STATS_CTRL, 32'h4 | (32'(p) << 16));
    pin_pkt_in[p] = 0;
    pin_flit_in[p] = 0;
    pin_pkt_out[p] = 0;
    pin_flit_out[p] = 0;
    sb.port_bad_headers[p] = 0;
    for (int e = 0; e < EVT_CODES; e++) sb.port_evt[p][e] = 0;
  end
  watch_port = -1;
  $display("stats_atomic: 150 reads of a counter that moves every cycle, 120 of a drop counter");
endtask

// ---------------------------------------------------------------- credit protocol errors

// one message more than the limit: discarded, counted against the port
task automatic test_crd_excess();
  int q = local_ports.size() > 0 ? local_ports[0] : active_ports[1];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(q);
  logic [31:0] status;
  longint unsigned v;
  calm_links();
  set_irq_enable(32'h20);
  ut.wr(REG_IRQ_STATUS, 32'h3F);

  // reserved: VC 3 holds 9, one more arrives
  c.excess_pool = POOL_RESERVED;
  c.excess_vc = 3;
  c.excess_count = 1;
  c.excess_req = 1;
  for (int i = 0; i < 200 && c.excess_req; i++) @(posedge clk);
  repeat (10) @(posedge clk);
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, v);
  if (v != 1) tb_error($sformatf("port %0d CNT_EVT[CRD_EXCESS] = %0d after one excess message", q, v));
  check_irq_lines("credit excess", status);
  if (!status[IRQ_CRD_EXCESS] || irq_error !== 1'b1) tb_error("credit excess: no error interrupt");
  ut.rd_expect(REG_ERR_CAPTURE, 32'h8000_0000 | (32'(EVT_CRD_EXCESS) << 8) | 32'(q), '1,
               "ERR_CAPTURE, credit excess");

  // The router must still hold 9, not 10: with the credits held, class 1
  // level 0 packets fill VC 3's nine reserved slots and then the shared pool.
  c.crd_hold = 1;
  for (int i = 0; i < 14; i++) port_ctl(src).send(gen_packet(src, q, 1, 1));
  repeat (300) @(posedge clk);
  c.crd_hold = 0;
  wait_idle();

  // shared: the peer's real shared size written first
  relink(q, ut.port_reg(q, PREG_DS_POOL), 32'h0FFF_0000 | 32'(BUF_FLITS - 108));
  c.excess_pool = POOL_SHARED;
  c.excess_count = 3;
  c.excess_req = 1;
  for (int i = 0; i < 200 && c.excess_req; i++) @(posedge clk);
  repeat (10) @(posedge clk);
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, v);
  if (v != 2) tb_error($sformatf("port %0d CNT_EVT[CRD_EXCESS] = %0d after a shared excess", q, v));
  c.crd_hold = 1;
  for (int i = 0; i < 3 * (BUF_FLITS - 108); i++) begin
    rvr_packet p = gen_packet(src, q, 1, 1);
    p.vc = LEVELS + 0;
    port_ctl(src).send(p);
  end
  repeat (400) @(posedge clk);
  c.crd_hold = 0;
  wait_idle();

  // a reserved message for a VC outside the peer's reserved set
  c.ds_rsv_set = 12'hFDF;
  relink(q, ut.port_reg(q, PREG_DS_POOL), 32'h0FDF_0000 | 32'(BUF_FLITS - 108 + MAX_PKT));
  c.excess_pool = POOL_RESERVED;
  c.excess_vc = 5;
  c.excess_count = 1;
  c.excess_req = 1;
  for (int i = 0; i < 200 && c.excess_req; i++) @(posedge clk);
  repeat (10) @(posedge clk);
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, v);
  if (v != 3) tb_error($sformatf("port %0d CNT_EVT[CRD_EXCESS] = %0d after a VC outside the set", q, v));
  ut.rd_expect(REG_CRD_EXCESS0, q < 32 ? 32'h1 << q : 0, '1, "CRD_EXCESS0");

  c.ds_rsv_set = 12'hFFF;
  relink(q, ut.port_reg(q, PREG_DS_POOL), 32'h0FFF_0194);
  ut.wr(REG_IRQ_STATUS, 32'h3F);
  set_irq_enable(0);
  inject_random(10);
endtask

// A credit message in the cycle in which the router first sees the link low
// is ignored, even one above the limit.
task automatic test_crd_linkdown();
  int q = local_ports.size() > 0 ? local_ports[0] : active_ports[1];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(q);
  longint unsigned v;
  calm_links();
  ut.wr(REG_IRQ_STATUS, 32'h3F);

  for (int round = 0; round < 4; round++) begin
    c.fall_crd_pool = round % 2 == 0 ? POOL_RESERVED : POOL_SHARED;
    c.fall_crd_vc = 3;
    c.fall_crd_count = round % 2 == 0 ? MAX_PKT : 5;
    c.fall_crd_req = 1;
    // rounds 2 and 3 fall while the output is sending
    if (round < 2) c.drop(30, 0);
    else begin
      for (int i = 0; i < 4; i++) port_ctl(src).send(gen_packet(src, q, MAX_PKT, 1));
      c.drop_after_flits = 3;
      c.drop(30, 3);
    end
    wait_link_state(q, 0);
    wait_link_state(q, 1);
    repeat (60) @(posedge clk);
    if (c.fall_crd_req) tb_error("credit message at the link fall not sent");

    // with the credits held the router may use only the advertisement
    c.crd_hold = 1;
    for (int i = 0; i < MAX_PKT + (BUF_FLITS - 108) + 8; i++) begin
      rvr_packet p = gen_packet(src, q, 1, 1);
      p.vc = LEVELS;
      port_ctl(src).send(p);
    end
    repeat (400) @(posedge clk);
    c.crd_hold = 0;
    wait_idle();
  end
  c.drop_after_flits = -1;
  ut.read_cnt(q, 8 * EVT_CRD_EXCESS, v);
  if (v != 0) tb_error($sformatf("port %0d counts %0d CRD_EXCESS for messages at a link fall", q, v));
  ut.rd_expect(REG_CRD_EXCESS0, 0, '1, "CRD_EXCESS0 after messages at a link fall");
endtask

// ---------------------------------------------------------------- corner cases

// Arrival times of the epoch_mid packets. They live outside the task, because a
// forked process that writes the task's own arrays does not build in Verilator.
longint unsigned epoch_head_at[int unsigned];
longint unsigned epoch_tail_at[int unsigned];
int unsigned epoch_current;

// Commits while 9-flit class 0 packets stream from one input to a router of
// our group, whose entry differs between the banks.
task automatic test_epoch_mid();
  int src = term_ports[0];
  int x = local_ports[0];
  int y = global_ports[0];
  int r = router_of_local(0);
  bit [19:0] dest = make_dest(OWN_GROUP, r, 2);
  int landed = 0;
  int ports_y[$];
  epoch_head_at.delete();
  epoch_tail_at.delete();
  calm_links();
  ports_y = '{y};

  // the standby bank sends the flow to y
  ut.bank_cmd(BANK_CMD_OPEN, 1 - model.active_bank);
  ut.tbl_write(TBL_ROUTER, 1 - model.active_bank, r, router_entry(ports_y));
  ut.bank_cmd(BANK_CMD_CLOSE, 1 - model.active_bank);

  // one VC only, so the flits of a packet are contiguous on the input
  traffic_on = 1;
  fork
    while (traffic_on) begin
      if (port_ctl(src).queued() < 4) port_ctl(src).send(sb.make(src, 0, 0, MAX_PKT, dest, 32'h0));
      @(posedge clk);
      if (in_flit_valid[src] && link_up[src]) begin
        if (in_flit_head[src]) begin
          epoch_current = in_flit_data[src*FLIT_BITS+64+:32];
          epoch_head_at[epoch_current] = cycle;
        end
        if (in_flit_tail[src]) epoch_tail_at[epoch_current] = cycle;
      end
    end
  join_none
  repeat (100) @(posedge clk);

  for (int i = 0; i < 6; i++) begin
    longint unsigned aw;
    longint unsigned b;
    bit inside_packet = 0;
    ut.bank_cmd(BANK_CMD_COMMIT, 0);
    #0.01;
    aw = aw_cycle;
    b  = b_cycle;
    repeat (12) @(posedge clk);
    foreach (epoch_head_at[id])
      if (epoch_head_at[id] < aw && epoch_tail_at.exists(id) && epoch_tail_at[id] > b) inside_packet = 1;
    if (inside_packet) landed++;
    repeat (200) @(posedge clk);
  end
  traffic_on = 0;
  $display("epoch_mid: %0d of 6 commits landed between a header and its tail on input %0d", landed,
           src);
  if (landed == 0) tb_error("no commit landed inside a packet");
endtask

// The output link falls once four flits of a 9-flit packet have left.
task automatic test_linkdrop_half();
  int x = local_ports.size() > 0 ? local_ports[0] : active_ports[1];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  rvr_packet p;
  rvr_packet after;
  longint unsigned v;
  calm_links();

  c.drop_after_flits = 4;
  c.drop(50, 3);
  p = gen_packet(src, x, MAX_PKT);
  port_ctl(src).send(p);
  wait_link_state(x, 0);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  if (!p.partial_seen) tb_error($sformatf("packet %0d was not cut at the output", p.id));
  ut.read_cnt(x, 8 * EVT_DROP_LINKDOWN, v);
  if (v != 1) tb_error($sformatf("port %0d CNT_EVT[LINKDOWN] = %0d after one cut packet", x, v));

  // the link is back: the next packet leaves after the advertisement
  after = gen_packet(src, x, MAX_PKT);
  port_ctl(src).send(after);
  wait_idle();
  if (!after.delivered) tb_error("packet after the link came back was not delivered");

  // the same with more packets for x queued in the router
  c.drop_after_flits = 5;
  c.drop(80, 3);
  for (int i = 0; i < 6; i++) port_ctl(src).send(gen_packet(src, x, MAX_PKT));
  wait_link_state(x, 0);
  wait_link_state(x, 1);
  wait_idle();
  c.drop_after_flits = -1;
endtask

// ---------------------------------------------------------------- VC remap

// A class 0 flow to x on VC a with x's credits held, so packets wait in the
// router, then entry 0 moves to VC b. VC a is kept from draining with the
// VC-empty bit, so every class 0 level 0 header on b must be fenced.
task automatic test_remap_buffered();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  bit [63:0] ports = '0;
  int status;
  int at;
  int fenced_before;
  int vc_a;
  int vc_b = 3;
  calm_links();
  ports[x] = 1;
  vc_a = model.vc_map[x][0];

  for (int i = 0; i < 3; i++) port_ctl(src).send(gen_packet(src, x, MAX_PKT, 0));
  wait_idle();
  c.vc_hold[vc_a] = 1;
  c.vc_hold[vc_b] = 1;
  c.crd_hold = 1;
  for (int i = 0; i < 8; i++) port_ctl(src).send(gen_packet(src, x, MAX_PKT, 0));
  repeat (300) @(posedge clk);

  // remap while the class has packets buffered
  fenced_before = c.fence_headers;
  ut.remap(ports, 0, vc_b, status, at);
  if (status != 1) tb_error($sformatf("remap with buffered packets ended with status %0d", status));
  c.crd_hold = 0;
  repeat (400) @(posedge clk);
  if (c.fence_headers == fenced_before)
    tb_error("no fenced header on the new VC while the old VC had not drained");
  if (c.fence_headers > fenced_before && c.fence_vc_last != vc_a)
    tb_error($sformatf("fence VC %0d, the level left VC %0d", c.fence_vc_last, vc_a));

  // remap back before the new VC has drained: fence VC becomes b
  c.crd_hold = 1;
  for (int i = 0; i < 6; i++) port_ctl(src).send(gen_packet(src, x, MAX_PKT, 0));
  repeat (300) @(posedge clk);
  fenced_before = c.fence_headers;
  ut.remap(ports, 0, vc_a, status, at);
  if (status != 1) tb_error($sformatf("remap back ended with status %0d", status));
  c.crd_hold = 0;
  repeat (400) @(posedge clk);
  if (c.fence_headers == fenced_before) tb_error("no fenced header after the remap back");
  else if (c.fence_vc_last != vc_b)
    tb_error($sformatf("fence VC %0d after the remap back, expected %0d", c.fence_vc_last, vc_b));

  // both old VCs drain: headers go out unfenced again
  c.vc_hold = '0;
  wait_idle();
  fenced_before = c.fence_headers;
  for (int i = 0; i < 4; i++) port_ctl(src).send(gen_packet(src, x, 2, 0));
  wait_idle();
  if (c.fence_headers != fenced_before)
    tb_error($sformatf("%0d fenced headers after every VC drained", c.fence_headers - fenced_before));

  // remap meeting a link drop, fence kept through it
  c.vc_hold[vc_a] = 1;
  traffic_on = 1;
  fork
    while (traffic_on) begin
      if (port_ctl(src).queued() < 3) port_ctl(src).send(gen_packet(src, x, MAX_PKT, 0));
      @(posedge clk);
    end
  join_none
  repeat (100) @(posedge clk);
  fork
    begin
      repeat (14) @(posedge clk);
      c.drop(60, 0);
    end
  join_none
  ut.remap(ports, 0, vc_b, status, at, 20000, 1);
  if (status != 1 && status != 6)
    tb_error($sformatf("remap meeting a link drop ended with status %0d", status));
  wait_link_state(x, 1);
  fenced_before = c.fence_headers;
  repeat (300) @(posedge clk);
  traffic_on = 0;
  if (status == 1 && c.fence_headers == fenced_before)
    tb_error("no fenced header after the link came back");
  c.vc_hold = '0;
  wait_idle();
  $display("remap_buffered: %0d fenced headers at port %0d, %0d remaps done", c.fence_headers, x,
           ut.remaps_done);
endtask

// ---------------------------------------------------------------- reset

// Reset in the middle of traffic, an access in the first cycle after it,
// then every reset value again and a second bring-up.
task automatic test_reset_regs();
  logic [31:0] data;
  int wait_cycles = 0;
  randomize_links(1);
  traffic_on = 1;
  fork
    background_traffic(90);
  join_none
  repeat (300) @(posedge clk);
  while (wait_cycles < 2000 && (sb.live.size() == 0 || !links_busy())) begin
    @(posedge clk);
    wait_cycles++;
  end
  traffic_on = 0;
  if (sb.live.size() == 0 || !links_busy()) tb_error("no traffic in flight at the reset");
  $display("reset_regs: reset with %0d packets in the router or on the links", sb.live.size());
  #0.4 rst_n = 0;
  repeat (4) @(posedge clk);
  for (int p = 0; p < RADIX; p++) port_ctl(p).clear_queues();
  repeat (4) @(posedge clk);
  sb.on_reset();
  model.reset();
  irq_enable_shadow = 0;
  for (int p = 0; p < RADIX; p++) port_ctl(p).excess_sent = 0;
  @(negedge clk);
  rst_n = 1;
  // the first access is a counter read
  ut.rd(cnt_addr(0, OFS_PKT_IN), data);
  if (data != 0) tb_error($sformatf("CNT_PKT_IN of port 0 reads %0d in the first access", data));
  walk_reset_values();
  area("");

  // again, with a write as the first access
  #0.4 rst_n = 0;
  repeat (6) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  ut.wr(REG_IRQ_ENABLE, 32'h3F);
  ut.rd_expect(REG_IRQ_ENABLE, 32'h3F, '1, "IRQ_ENABLE written in the first access");
  ut.wr(REG_IRQ_ENABLE, 0);

  setup(0);
  inject_random(20);
endtask

// ---------------------------------------------------------------- reconfiguration review cases


function automatic bit [63:0] port_bit(int p);
  bit [63:0] m = '0;
  m[p] = 1;
  return m;
endfunction

// class 0 packets of one flow to x, so the level under remap carries traffic
task automatic send_c0(int src, int x, int count, int len = MAX_PKT);
  for (int i = 0; i < count; i++) port_ctl(src).send(gen_packet(src, x, len, 0));
endtask

// C1: a level moves a to b and then, while a has not drained, to c
task automatic test_remap_chain();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  int a;
  int status;
  int at;
  logic [31:0] data;
  calm_links();
  a = model.vc_map[x][0];
  send_c0(src, x, 3);
  wait_idle();
  c.vc_hold[a] = 1;

  ut.remap(port_bit(x), 0, 3, status, at);
  if (status != 1) tb_error($sformatf("remap_chain: first remap status %0d", status));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[0] || data[7:4] != 4'(a))
    tb_error($sformatf("remap_chain: PORT_RCF %h, fence of level 0 on VC %0d expected", data, a));
  send_c0(src, x, 4);
  repeat (200) @(posedge clk);

  // level 0 to a third VC while its fence on a is set
  ut.remap(port_bit(x), 0, 6, status, at, 20000, 0, 7, x);
  // back onto the fence VC is allowed
  ut.remap(port_bit(x), 0, a, status, at, 20000, 0, 0);
  if (status != 1) tb_error($sformatf("remap_chain: remap back status %0d", status));
  send_c0(src, x, 4);
  repeat (200) @(posedge clk);
  c.vc_hold = '0;
  wait_idle();
endtask

// C2: another level onto a VC whose fence is pending
task automatic test_remap_reuse();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  int a;
  int status;
  int at;
  calm_links();
  a = model.vc_map[x][0];
  send_c0(src, x, 3);
  wait_idle();
  c.vc_hold[a] = 1;
  ut.remap(port_bit(x), 0, 3, status, at);
  if (status != 1) tb_error($sformatf("remap_reuse: first remap status %0d", status));

  // class 0 level 1 and class 1 level 1 onto a
  ut.remap(port_bit(x), 1, a, status, at, 20000, 0, 7, x);
  ut.remap(port_bit(x), 4, a, status, at, 20000, 0, 7, x);
  send_c0(src, x, 4);
  repeat (300) @(posedge clk);
  c.vc_hold = '0;
  wait_idle();

  // once a has drained the same command is accepted
  ut.remap(port_bit(x), 4, a, status, at, 20000, 0, 0);
  if (status != 1) tb_error($sformatf("remap_reuse: remap after the drain status %0d", status));
  inject_random(10);
endtask

// C4, C11: a walk over three ports, the last with a packet stuck in
// progress because its upstream stopped after three flits
task automatic test_remap_abort();
  int src = term_ports[0];
  int z = active_ports[active_ports.size()-1];
  int p1 = active_ports[1];
  int p2 = active_ports[2];
  bit [63:0] ports;
  int entry = 1 * LEVELS;
  int old_z;
  int new_vc;
  int walked[$];
  logic [31:0] rcf_before;
  longint unsigned sent;
  rvr_packet stuck;
  int status;
  int at;
  logic [31:0] data;
  calm_links();
  if (z == src || p1 == src || p2 == src) tb_error("remap_abort: port choice overlaps the source");
  ports = port_bit(p1) | port_bit(p2) | port_bit(z);
  old_z = model.vc_map[z][entry];
  ut.wr(REG_QUIESCE_BOUND, 64);
  ut.wr(REG_IRQ_STATUS, 32'h3F);

  sent = port_ctl(src).tx_flits;
  stuck = gen_packet(src, z, MAX_PKT, 1);
  port_ctl(src).send(stuck);
  while (port_ctl(src).tx_flits < sent + 3) @(posedge clk);
  port_ctl(src).tx_enable = 0;
  repeat (30) @(posedge clk);

  new_vc = old_z == 6 ? 3 : 6;
  walked = '{p1, p2, z};
  ut.rd(ut.port_reg(z, PREG_RCF), rcf_before);
  ut.remap(ports, entry, new_vc, status, at);
  if (status != 2 || at != z)
    tb_error($sformatf("remap_abort: status %0d at port %0d, ABORT at %0d expected", status, at, z));
  ut.rd_expect(ADDR_RCF_DONE0, 32'(ports[31:0] & ~port_bit(z)), '1, "RCF_DONE0 after an abort");
  if (model.vc_map[z][entry] != old_z) tb_error("remap_abort: the model moved the aborted port");
  begin
    logic [31:0] map0;
    ut.rd(ut.port_reg(z, PREG_VC_MAP0), map0);
    if (map0[4*entry+:4] != 4'(old_z))
      tb_error($sformatf("remap_abort: port %0d entry %0d reads VC %0d after the abort, was %0d", z,
                         entry, map0[4*entry+:4], old_z));
  end
  ut.rd_expect(ut.port_reg(z, PREG_RCF), rcf_before, 32'h0000_FFF7, "remap_abort: PORT_RCF of the aborted port");
  foreach (walked[i]) begin
    logic [31:0] map0;
    if (walked[i] == z) continue;
    ut.rd(ut.port_reg(walked[i], PREG_VC_MAP0), map0);
    if (map0[4*entry+:4] != 4'(new_vc))
      tb_error($sformatf("remap_abort: port %0d before the aborted one reads VC %0d, moved to %0d",
                         walked[i], map0[4*entry+:4], new_vc));
  end

  // the pin follows the abort bit alone
  set_irq_enable(32'h1 << IRQ_RECONFIG_ABORT);
  check_irq_lines("remap_abort", data);
  if (!data[IRQ_RECONFIG_ABORT] || irq_reconfig !== 1'b1)
    tb_error($sformatf("remap_abort: IRQ_STATUS %h, rvr_irq_reconfig %b", data, irq_reconfig));
  if (data[IRQ_RECONFIG_DONE]) tb_error("remap_abort: done bit set by an aborted walk");
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_RECONFIG_ABORT);
  check_irq_lines("remap_abort cleared", data);
  set_irq_enable(0);

  port_ctl(src).tx_enable = 1;
  ut.wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  wait_idle();
  if (!stuck.delivered) tb_error("remap_abort: the held packet was not delivered");
  inject_random(10);
  wait_idle();
  quiesce_withheld();
endtask

// C7, D6: a class 0 remap and the remap back on a link with the full 100 m
// credit delay under 0.8 load
task automatic test_remap_drain();
  int x = local_ports[0];
  int a;
  int status;
  int at;
  int fenced;
  randomize_links(0);
  port_ctl(x).crd_delay = 513;
  a = model.vc_map[x][0];
  traffic_on = 1;
  fork
    background_traffic(80);
  join_none
  repeat (1500) @(posedge clk);
  fenced = port_ctl(x).fence_headers;
  ut.remap(port_bit(x), 0, 3, status, at);
  if (status != 1) tb_error($sformatf("remap_drain: remap status %0d, DONE expected", status));
  repeat (1500) @(posedge clk);
  ut.remap(port_bit(x), 0, a, status, at, 20000, 0, 0);
  if (status != 1) tb_error($sformatf("remap_drain: remap back status %0d, DONE expected", status));
  repeat (1500) @(posedge clk);
  traffic_on = 0;
  $display("remap_drain: %0d fenced headers at port %0d with a 513-cycle credit delay",
           port_ctl(x).fence_headers - fenced, x);
endtask

// C8: a map write with link_en clear while the peer still holds the old VC
task automatic test_map_write_link_down();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  logic [31:0] map0;
  calm_links();
  send_c0(src, x, 2);
  wait_idle();
  ut.rd(ut.port_reg(x, PREG_VC_MAP0), map0);
  c.vc_hold[map0[3:0]] = 1;
  repeat (8) @(posedge clk);
  ut.set_link_en(x, 0);
  wait_link_state(x, 0);

  // class 0 level 0 from VC a to VC 3 while the peer shows a busy
  ut.wr(ut.port_reg(x, PREG_VC_MAP0), {map0[31:4], 4'd3}, AXI_RESP_SLVERR);
  ut.rd_expect(ut.port_reg(x, PREG_VC_MAP0), map0, '1, "map after a refused write");
  c.vc_hold = '0;
  repeat (8) @(posedge clk);
  ut.wr(ut.port_reg(x, PREG_VC_MAP0), {map0[31:4], 4'd3});
  model.remap_seen(x, map0[3:0], 3);
  model.vc_map[x][0] = 3;
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  send_c0(src, x, 4);
  wait_idle();
endtask

// C6: a class 0 packet held toward x, x changes role, a newer packet of the
// same flow must not pass it
task automatic test_role_change_c0();
  int x;
  int y;
  rvr_packet p;
  rvr_packet h;
  logic [31:0] before_version;
  logic [31:0] after_version;
  flow_stall(x, y, p);
  ut.rd(REG_ROUTE_VERSION, before_version);
  ut.port_cfg(x, model.role[x] == ROLE_LOCAL ? ROLE_GLOBAL : ROLE_LOCAL, 1, 1, model.slot[x]);
  ut.rd(REG_ROUTE_VERSION, after_version);
  if (after_version[7:0] != 8'(before_version + 1))
    tb_error($sformatf("role_change_c0: ROUTE_VERSION %0d after the role change, %0d before",
                       after_version, before_version));
  h = flow_packet(MAX_PKT);
  port_ctl(flow_src).send(h);
  repeat (FLOW_HOLD) @(posedge clk);
  if (h.delivered && !p.delivered)
    tb_error($sformatf("role_change_c0: packet %0d left before the held packet %0d", h.id, p.id));
  hold_credits(x, 0);
  check_flow_pair(p, h, x, y, "role_change_c0");
  ut.port_cfg(x, role_of[x], 1, 1, model.slot[x]);
endtask

// a destination whose only route is switched off, under traffic
task automatic test_disable_only_route();
  int x = term_ports[0];
  int t = local_ports[0];
  int r = router_of_local(1 % local_ports.size());
  int both[$];
  rvr_packet p;
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  longint unsigned noroute_before;
  longint unsigned noroute_after;
  calm_links();
  traffic_on = 1;
  fork
    background_traffic(50);
  join_none
  repeat (300) @(posedge clk);
  ut.set_enable(x, 0);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  foreach (active_ports[k]) port_ctl(active_ports[k]).send(gen_packet(active_ports[k], x, 3));
  repeat (300) @(posedge clk);
  ut.set_enable(x, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  foreach (active_ports[k]) port_ctl(active_ports[k]).send(gen_packet(active_ports[k], x, 3));
  repeat (300) @(posedge clk);
  traffic_on = 0;
  wait_idle();

  // An entry with a switched-off local port and a terminal port. Escalation
  // never allows the terminal hop toward another router, so only the local
  // port counts and the packet is dropped with DROP_DISABLED.
  both = '{t, x};
  ut.bank_cmd(BANK_CMD_OPEN, 1 - model.active_bank);
  ut.tbl_write(TBL_ROUTER, 1 - model.active_bank, r, router_entry(both));
  ut.bank_cmd(BANK_CMD_CLOSE, 1 - model.active_bank);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.set_enable(t, 0);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  ut.read_evt(EVT_DROP_DISABLED, disabled_before);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_before);
  p = sb.make(x, 3, 1, 2, make_dest(OWN_GROUP, r, 4), 32'h0);
  port_ctl(x).send(p);
  wait_idle();
  ut.read_evt(EVT_DROP_DISABLED, disabled_after);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_after);
  if (p.kind != EVT_DROP_DISABLED)
    tb_error($sformatf("disable_only_route: the model predicts code %0d beside a terminal port", p.kind));
  if (p.delivered || disabled_after - disabled_before != 1 || noroute_after != noroute_before)
    tb_error($sformatf("disable_only_route: beside a terminal port, DROP_DISABLED grew by %0d and DROP_NOROUTE by %0d, 1 and 0 expected",
                       disabled_after - disabled_before, noroute_after - noroute_before));
  ut.set_enable(t, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
endtask

// A router entry that holds local port l beside terminal port x. Toward
// another router escalation never allows the terminal hop, so l is the only
// counted candidate. The packets are dropped with DROP_DISABLED while l is
// switched off, whether they are routed for the first time or waited for l
// and are routed again, and with DROP_NOROUTE when l is only down or the
// local flag is set.
function automatic rvr_packet counted_packet(int src, int r, bit local_hop, int vc, int len);
  bit [31:0] rw = '0;
  if (role_of[src] != ROLE_TERMINAL || local_hop)
    rw = make_rw(PHASE_ONE_GLOBAL, local_hop, 1, OWN_GROUP, model.active_bank, 1 + local_hop);
  return sb.make(src, vc, vc / LEVELS, len, make_dest(OWN_GROUP, r, $urandom_range(TERMINALS - 1)),
                 rw);
endfunction

task automatic counted_round(string what, int r, int code, bit local_hop, int sources[$]);
  rvr_packet sent[$];
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  longint unsigned noroute_before;
  longint unsigned noroute_after;
  int expect_disabled = code == EVT_DROP_DISABLED ? 1 : 0;
  ut.read_evt(EVT_DROP_DISABLED, disabled_before);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_before);
  foreach (sources[k])
    for (int i = 0; i < 4; i++) begin
      sent.push_back(counted_packet(sources[k], r, local_hop, $urandom_range(VCS - 1), 1 + i * 2));
      port_ctl(sources[k]).send(sent[$]);
    end
  wait_idle();
  ut.read_evt(EVT_DROP_DISABLED, disabled_after);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_after);
  foreach (sent[i]) begin
    if (sent[i].kind != code)
      tb_error($sformatf("drop_disabled: %s, the model predicts code %0d for packet %0d, %0d expected",
                         what, sent[i].kind, sent[i].id, code));
    if (sent[i].delivered) tb_error($sformatf("drop_disabled: %s, packet %0d left", what, sent[i].id));
  end
  $display("drop_disabled: %s: %0d packets, DROP_DISABLED grew by %0d, DROP_NOROUTE by %0d", what,
           sent.size(), disabled_after - disabled_before, noroute_after - noroute_before);
  if (disabled_after - disabled_before != longint'(expect_disabled * sent.size()) ||
      noroute_after - noroute_before != longint'((1 - expect_disabled) * sent.size()))
    tb_error($sformatf("drop_disabled: %s, DROP_DISABLED grew by %0d and DROP_NOROUTE by %0d for %0d packets, code %0d expected",
                       what, disabled_after - disabled_before, noroute_after - noroute_before,
                       sent.size(), code));
endtask

task automatic test_drop_disabled();
  int l = local_ports[0];
  int x = term_ports[0];
  int r = router_of_local(0);
  int standby = 1 - model.active_bank;
  int both[$];
  int sources[$];
  int relayed[$];
  rvr_packet held[$];
  longint unsigned off_cycle;
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  longint unsigned noroute_before;
  longint unsigned noroute_after;
  longint unsigned reroute_before;
  longint unsigned reroute_after;
  int waiting = 0;
  int undelivered = 0;
  int routed_again = 0;
  int expect_disabled = 0;
  int expect_noroute = 0;
  calm_links();
  both = '{l, x};
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  ut.tbl_write(TBL_ROUTER, standby, r, router_entry(both));
  ut.bank_cmd(BANK_CMD_CLOSE, standby);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  foreach (active_ports[k]) if (active_ports[k] != l) sources.push_back(active_ports[k]);
  foreach (sources[k]) if (role_of[sources[k]] != ROLE_TERMINAL) relayed.push_back(sources[k]);
  repeat (MASK_SETTLE + 8) @(posedge clk);

  // first routing
  ut.set_enable(l, 0);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  counted_round("enable clear", r, EVT_DROP_DISABLED, 0, sources);
  counted_round("enable clear, local flag set", r, EVT_DROP_NOROUTE, 1, relayed);
  ut.set_enable(l, 1);
  ut.set_link_en(l, 0);
  wait_link_state(l, 0);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  counted_round("link down", r, EVT_DROP_NOROUTE, 0, sources);
  ut.set_link_en(l, 1);
  wait_link_state(l, 1);
  repeat (MASK_SETTLE + 40) @(posedge clk);

  // Routed again: l's credits held until packets for r wait at the inputs,
  // then l switched off and its credits let go. Packets in the switch leave
  // on l, and every packet that waited at an input must be counted.
  hold_credits(l, 1);
  foreach (sources[k])
    for (int i = 0; i < BUF_FLITS; i++) begin
      held.push_back(counted_packet(sources[k], r, 0, i % VCS, 1));
      port_ctl(sources[k]).send(held[$]);
    end
  repeat (800) @(posedge clk);
  foreach (held[i]) if (held[i].injected && !held[i].delivered) waiting++;
  ut.read_evt(EVT_DROP_DISABLED, disabled_before);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_before);
  ut.read_evt(EVT_REROUTE, reroute_before);
  off_cycle = cycle;
  ut.set_enable(l, 0);
  hold_credits(l, 0);

  // the pins were idle during the hold, so the credits must flow first
  repeat (200) @(posedge clk);
  wait_idle();
  ut.read_evt(EVT_DROP_DISABLED, disabled_after);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_after);
  ut.read_evt(EVT_REROUTE, reroute_after);
  foreach (held[i]) begin
    rvr_route_pred again;
    if (held[i].delivered) continue;
    undelivered++;
    if (held[i].inject_cycle < off_cycle) routed_again++;
    again = model.predict(held[i].flit[0], held[i].src_port, 0, -1, 1);
    if (again.kind == EVT_DROP_DISABLED) expect_disabled++;
    else if (again.kind == EVT_DROP_NOROUTE) expect_noroute++;
    else tb_error($sformatf("drop_disabled: packet %0d not delivered, the model predicts code %0d",
                            held[i].id, again.kind));
  end
  $display("drop_disabled: %0d packets for port %0d, %0d waiting when it was switched off, %0d of them not delivered, %0d sent later; DROP_DISABLED grew by %0d, DROP_NOROUTE by %0d, REROUTE by %0d",
           held.size(), l, waiting, routed_again, undelivered - routed_again,
           disabled_after - disabled_before, noroute_after - noroute_before,
           reroute_after - reroute_before);
  if (routed_again == 0)
    tb_error("drop_disabled: no packet that waited for the switched-off port was left to route again");
  if (reroute_after - reroute_before < longint'(routed_again))
    tb_error($sformatf("drop_disabled: REROUTE grew by %0d, %0d waiting packets were dropped",
                       reroute_after - reroute_before, routed_again));
  if (expect_noroute != 0)
    tb_error($sformatf("drop_disabled: the model predicts DROP_NOROUTE for %0d packets routed again",
                       expect_noroute));
  if (disabled_after - disabled_before != longint'(expect_disabled) ||
      noroute_after != noroute_before)
    tb_error($sformatf("drop_disabled: %0d packets not delivered, DROP_DISABLED grew by %0d and DROP_NOROUTE by %0d, %0d and 0 expected",
                       undelivered, disabled_after - disabled_before,
                       noroute_after - noroute_before, expect_disabled));
  ut.set_enable(l, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  inject_random(10);
endtask

// S4, C9: epoch flags follow the bank each header is routed with
task automatic test_epoch_seen();
  int src_t = term_ports[0];
  int src_n = local_ports[0];
  int standby = 1 - model.active_bank;
  rvr_packet p;
  logic [31:0] data;
  calm_links();
  wait_idle();
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  ut.rd_expect(ADDR_EPOCH_SEEN, 0, '1, "EPOCH_SEEN after clear while idle");

  // a terminal input stamps the active bank
  port_ctl(src_t).send(gen_packet(src_t, -1, 2));
  wait_idle();
  ut.rd_expect(ADDR_EPOCH_SEEN, 32'h1 << model.active_bank, '1, "EPOCH_SEEN after a terminal header");

  // a header from another router keeps a standby epoch
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  p = gen_packet(src_n, -1, 2);
  p.flit[0][HDR_RW_LSB+RW_EPOCH_BIT] = standby[0];
  port_ctl(src_n).send(p);
  wait_idle();
  ut.rd_expect(ADDR_EPOCH_SEEN, 32'h1 << standby, '1, "EPOCH_SEEN after a standby-epoch header");

  // a header naming an open bank is re-stamped, so the active bit is set
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  p = gen_packet(src_n, -1, 2);
  p.flit[0][HDR_RW_LSB+RW_EPOCH_BIT] = standby[0];
  port_ctl(src_n).send(p);
  wait_idle();
  ut.rd_expect(ADDR_EPOCH_SEEN, 32'h1 << model.active_bank, '1, "EPOCH_SEEN after a re-stamp");
  ut.bank_cmd(BANK_CMD_CLOSE, standby);

  // clears under traffic: the flag comes back while headers keep arriving
  traffic_on = 1;
  fork
    background_traffic(60);
  join_none
  repeat (200) @(posedge clk);
  for (int i = 0; i < 20; i++) begin
    ut.wr(ADDR_EPOCH_SEEN, 32'h1 << model.active_bank);
    repeat (60) @(posedge clk);
    ut.rd(ADDR_EPOCH_SEEN, data);
    if (!data[model.active_bank])
      tb_error($sformatf("EPOCH_SEEN %h, headers of epoch %0d kept arriving", data,
                         model.active_bank));
  end
  traffic_on = 0;
  restamp_exact = 0;
endtask

// D5, C3: fenced class 0 headers arriving at an input. Six class 0
// packets of VC a wait toward x, whose credits are held, and a header with
// the fence bit arrives on VC b for y. Variants: 0 plain, 1 an older packet
// with a bad CRC, 2 an older packet contained, 3 the fence bit on a class 1
// header, 4 a fence VC equal to the header's own VC, 5 a fence VC above 11,
// 6 the fenced packet itself contained, 7 an older header dropped for
// overflow, which the target must not count. In 3 to 6 nothing may hold it.
function automatic rvr_packet c0_from(int src, int vc, int out_port, bit fence = 0, int fence_vc = 0,
                                      int cls = 0);
  bit [31:0] rw = make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, 2);
  rvr_packet p;
  rw[RW_FENCE_BIT] = fence;
  rw[RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS] = fence_vc[RW_FENCE_VC_BITS-1:0];
  p = sb.make(src, vc, cls, MAX_PKT, direct_dest[out_port], rw);
  return p;
endfunction

function automatic void contain_packet(rvr_packet p);
  p.flit[0][HDR_GROUP_LSB+:HDR_GROUP_BITS] = (OWN_GROUP + 600) % GROUPS;
  p.seal();
endfunction

localparam integer FENCE_OLDER = 6;

task automatic fence_round(int variant);
  int src = local_ports[0];
  int x = term_ports[0];
  int y = term_ports.size() > 1 ? term_ports[1] : global_ports[0];
  int a = 0;
  int b = 3;
  int dropped = -1;
  int waiting = 0;
  int fences_at_y;
  rvr_link_ctl c = port_ctl(x);
  rvr_packet older[$];
  rvr_packet fenced;
  rvr_packet later;
  rvr_packet other;
  longint unsigned noroute_before;
  longint unsigned noroute_after;
  calm_links();
  fences_at_y = port_ctl(y).fence_headers;

  // class 0 packets of VC a that cannot all leave
  c.crd_hold = 1;
  for (int i = 0; i < FENCE_OLDER; i++) older.push_back(c0_from(src, a, x));
  if (variant == 1) begin
    int bad_bit = TAIL_CRC_LSB + 3;
    older[FENCE_OLDER-1].flit[MAX_PKT-1][bad_bit] = ~older[FENCE_OLDER-1].flit[MAX_PKT-1][bad_bit];
    older[FENCE_OLDER-1].corrupt_crc = 1;
    dropped = FENCE_OLDER - 1;
  end
  if (variant == 2) begin
    contain_packet(older[FENCE_OLDER-1]);
    dropped = FENCE_OLDER - 1;
  end
  if (variant == 7) begin
    relink(src, ut.port_reg(src, PREG_RSV_VC), 32'hFFE);
    model.rsv_vc[src] = 12'hFFE;
    older[2].force_pool = POOL_RESERVED;
    dropped = 2;
  end
  foreach (older[i]) port_ctl(src).send(older[i]);
  repeat (300) @(posedge clk);

  case (variant)
    3: fenced = c0_from(src, b, y, 1, a, 1);
    4: fenced = c0_from(src, b, y, 1, b);
    5: fenced = c0_from(src, b, y, 1, VCS);
    default: fenced = c0_from(src, b, y, 1, a);
  endcase
  if (variant == 6) contain_packet(fenced);
  ut.read_evt(EVT_DROP_NOROUTE, noroute_before);
  port_ctl(src).send(fenced);

  // The later packets go out only once the fenced header is on the pins,
  // because a later VC a header that arrived first would raise its target.
  for (int i = 0; i < 2000 && !fenced.injected; i++) @(posedge clk);
  later = c0_from(src, a, x);
  port_ctl(src).send(later);
  other = c0_from(src, 5, y);
  port_ctl(src).send(other);
  repeat (600) @(posedge clk);

  foreach (older[i]) if (i != dropped && !older[i].delivered) waiting++;
  if (waiting == 0)
    tb_error($sformatf("fence_input %0d: no older packet of VC %0d waited", variant, a));
  if (!other.delivered)
    tb_error($sformatf("fence_input %0d: class 0 packet %0d of VC 5 held by a fence on VC %0d",
                       variant, other.id, b));
  case (variant)
    0, 1, 2, 7:
    if (fenced.delivered)
      tb_error($sformatf("fence_input %0d: fenced packet %0d left while %0d older packets wait",
                         variant, fenced.id, waiting));
    3, 4, 5:
    if (!fenced.delivered)
      tb_error($sformatf("fence_input %0d: packet %0d held by a fence bit that must be ignored",
                         variant, fenced.id));
    default: begin
      ut.read_evt(EVT_DROP_NOROUTE, noroute_after);
      if (noroute_after != noroute_before + 1)
        tb_error($sformatf("fence_input %0d: contained fenced packet not dropped while older packets wait",
                           variant));
    end
  endcase

  // The router is idle until the released credits arrive, so the wait is
  // for the packets themselves before the idle check.
  c.crd_hold = 0;
  for (int i = 0; i < 4000; i++) begin
    bit all_out = variant == 6 || fenced.delivered;
    foreach (older[k]) if (k != dropped && !older[k].delivered) all_out = 0;
    if (all_out) break;
    @(posedge clk);
  end
  wait_idle();
  if (variant != 6 && !fenced.delivered)
    tb_error($sformatf("fence_input %0d: fenced packet never left", variant));
  if ((variant <= 2 || variant == 7) && fenced.delivered)
    foreach (older[i])
      if (older[i].delivered && exit_cycle[older[i].id] > exit_cycle[fenced.id])
        tb_error($sformatf("fence_input %0d: fenced packet left at %0d, before older packet %0d at %0d",
                           variant, exit_cycle[fenced.id], older[i].id, exit_cycle[older[i].id]));
  if (port_ctl(y).fence_headers != fences_at_y)
    tb_error($sformatf("fence_input %0d: fence bits forwarded on port %0d", variant, y));
  if (variant == 7) begin
    relink(src, ut.port_reg(src, PREG_RSV_VC), 32'hFFF);
    model.rsv_vc[src] = 12'hFFF;
  end
endtask

task automatic test_fence_input();
  for (int variant = 0; variant < 8; variant++) fence_round(variant);
endtask

// ---------------------------------------------------------------- input role and review cases C5 to C15

localparam integer RCF_ST_DONE = 1;
localparam integer RCF_ST_ABORT = 2;
localparam integer RCF_ST_PEER = 6;
// error and abort bits, none of which a dropped peer VC may set
localparam [31:0] IRQ_NOT_REPORTED = 32'h2B;

// An input whose role is disabled keeps receiving and routing while its
// link is up. Only its output leaves the usable set.
task automatic test_role_disabled_input();
  int q = local_ports[0];
  rvr_packet from_q[$];
  rvr_packet to_q[$];
  rvr_packet p;
  logic [31:0] version_before;
  logic [31:0] version_after;
  logic [31:0] data;
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  calm_links();
  ut.rd(REG_ROUTE_VERSION, version_before);
  ut.read_evt(EVT_DROP_DISABLED, disabled_before);
  ut.port_cfg(q, ROLE_DISABLED, 1, 1, model.slot[q]);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  ut.rd(REG_ROUTE_VERSION, version_after);
  if (version_after[7:0] != 8'(version_before + 1))
    tb_error($sformatf("role_disabled_input: ROUTE_VERSION %0d after the role change, %0d before",
                       version_after, version_before));
  ut.rd(ut.port_reg(q, PREG_STATUS), data);
  if (data[2:0] != 3'b101)
    tb_error($sformatf("role_disabled_input: PORT_STATUS %h, link up and not usable expected", data));

  // from q to every other output, and toward q from every other input
  foreach (active_ports[k]) begin
    int o = active_ports[k];
    if (o == q) continue;
    for (int i = 0; i < 4; i++) begin
      p = gen_packet(q, o);
      from_q.push_back(p);
      port_ctl(q).send(p);
    end
    p = gen_packet(o, q, 2);
    to_q.push_back(p);
    port_ctl(o).send(p);
  end
  wait_idle();
  foreach (from_q[i])
    if (!from_q[i].delivered)
      tb_error($sformatf("role_disabled_input: packet %0d from the disabled input not delivered",
                         from_q[i].id));
  foreach (to_q[i])
    if (to_q[i].delivered)
      tb_error($sformatf("role_disabled_input: packet %0d left on the disabled port", to_q[i].id));
  ut.read_evt(EVT_DROP_DISABLED, disabled_after);
  if (disabled_after - disabled_before != longint'(to_q.size()))
    tb_error($sformatf("role_disabled_input: %0d DROP_DISABLED for %0d packets toward the port",
                       disabled_after - disabled_before, to_q.size()));
  if (!port_ctl(q).up) tb_error("role_disabled_input: link went down with the role");

  ut.port_cfg(q, role_of[q], 1, 1, model.slot[q]);
  repeat (MASK_SETTLE + 8) @(posedge clk);
  inject_random(10);
  $display("role_disabled_input: port %0d, %0d packets routed from it, %0d toward it dropped",
           q, from_q.size(), to_q.size());
endtask

// Two minimal candidates for one destination router, written into the
// active bank through a commit, for the class 0 flow helpers
task automatic own_flow();
  int r = router_of_local(0);
  int standby = 1 - model.active_bank;
  flow_src = term_ports[0];
  flow_cand = '{local_ports[0], global_ports[0]};
  flow_dest = make_dest(OWN_GROUP, r, 1);
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  ut.tbl_write(TBL_ROUTER, standby, r, router_entry(flow_cand));
  ut.bank_cmd(BANK_CMD_CLOSE, standby);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
endtask

// a port outside the flow whose enable can be toggled to step the version
function automatic int spare_port();
  foreach (active_ports[k]) begin
    int p = active_ports[k];
    if (p != flow_src && !(p inside {flow_cand})) return p;
  end
  return -1;
endfunction

// C5: an older class 0 packet is held toward x while the route version
// moves through exactly 256 steps, so a newer packet of the flow carries
// the same 8-bit version. In round 1 more packets wait behind the held one.
// With 64-flit column pools three leave the source credits for c. With four,
// c waits for credits until the hold ends and no flit moves for longer than
// the checker's quiet spell, so that run declares its hold.
task automatic test_version_wrap(int queued, bit declared);
  int x;
  int y;
  int spare;
  rvr_packet a;
  rvr_packet c;
  rvr_packet behind[$];
  logic [31:0] version_start;
  logic [31:0] version_end;
  bit c_late;
  own_flow();
  spare = spare_port();
  for (int round = 0; round < 2; round++) begin
    behind.delete();
    flow_stall(x, y, a, declared);
    if (round == 1) begin
      for (int i = 0; i < queued; i++) begin
        behind.push_back(flow_packet(MAX_PKT));
        port_ctl(flow_src).send(behind[i]);
      end
      repeat (FLOW_SETTLE) @(posedge clk);
    end
    ut.rd(REG_ROUTE_VERSION, version_start);

    // one step for x, 255 for the spare port, which ends disabled
    ut.set_enable(x, 0);
    for (int i = 0; i < 255; i++) ut.set_enable(spare, i % 2);
    ut.rd(REG_ROUTE_VERSION, version_end);
    if (version_end != version_start || version_end != 32'(model.route_version))
      tb_error($sformatf("version_wrap: ROUTE_VERSION %0d after 256 steps from %0d, model %0d",
                         version_end, version_start, model.route_version));

    c = flow_packet(MAX_PKT);
    port_ctl(flow_src).send(c);
    repeat (FLOW_HOLD) @(posedge clk);
    if (c.delivered && !a.delivered)
      tb_error($sformatf("version_wrap %0d: packet %0d left before the held packet %0d", round,
                         c.id, a.id));
    $display("version_wrap: round %0d, %0d queued behind packet %0d, packet %0d %0s at the hold's end",
             round, behind.size(), a.id, c.id, c.injected ? "in" : "still at the source");
    c_late = !c.injected;
    hold_credits(x, 0);
    if (behind.size() == 0) check_flow_pair(a, c, x, y, "version_wrap");
    else begin
      check_flow_pair(a, behind[0], x, y, "version_wrap behind");
      for (int i = 1; i < behind.size(); i++)
        check_flow_pair(behind[i-1], behind[i], x, y, "version_wrap behind");
      check_flow_pair(behind[$], c, x, y, "version_wrap behind");
    end

    // c that went in only after the hold must still meet an older packet of
    // its version in the router, or the case is lost
    if (c_late && behind.size() > 0 && exit_cycle.exists(behind[$].id) &&
        c.inject_cycle >= exit_cycle[behind[$].id])
      tb_error($sformatf("version_wrap %0d: packet %0d went in at %0d, after packet %0d had left at %0d",
                         round, c.id, c.inject_cycle, behind[$].id, exit_cycle[behind[$].id]));
    wait_idle();
    ut.set_enable(spare, 1);
    ut.set_enable(x, 1);
    repeat (MASK_SETTLE + 8) @(posedge clk);
  end
endtask

// C9: a packet stamped before a commit is held in the neighbour past the
// software wait. The flag of its epoch stays clear, so software reopens the
// bank. The late header is then re-stamped while the bank is open and, once
// the bank is closed with new contents, routed by those contents.
task automatic test_epoch_late();
  int src = local_ports[0];
  int old_bank = model.active_bank;
  int t_old = term_ports[0];
  int t_new = term_ports[1];
  rvr_packet late[2];
  logic [31:0] data;
  longint unsigned restamps_before;
  longint unsigned restamps_after;
  int ports_new[$];
  int ports_old[$];
  calm_links();
  ports_new = '{t_new};
  ports_old = '{t_old};
  for (int i = 0; i < 2; i++) late[i] = gen_packet(src, t_old, 3, 1);

  // fabric-wide commit, flag cleared, the wait, flag still clear
  ut.bank_cmd(BANK_CMD_OPEN, 1 - old_bank);
  ut.bank_cmd(BANK_CMD_CLOSE, 1 - old_bank);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  repeat (2000) @(posedge clk);
  ut.rd(ADDR_EPOCH_SEEN, data);
  if (data[old_bank])
    tb_error($sformatf("epoch_late: EPOCH_SEEN %h with no header of epoch %0d sent", data, old_bank));

  // bank reopened: the first late header is re-stamped
  ut.read_evt(EVT_RESTAMP, restamps_before);
  ut.bank_cmd(BANK_CMD_OPEN, old_bank);
  ut.tbl_write(TBL_TERMINAL, old_bank, 0, router_entry(ports_new));
  port_ctl(src).send(late[0]);
  wait_idle();
  ut.read_evt(EVT_RESTAMP, restamps_after);
  if (!late[0].delivered) tb_error("epoch_late: re-stamped packet not delivered");
  if (restamps_after != restamps_before + 1)
    tb_error($sformatf("epoch_late: %0d RESTAMP for one header of an open bank",
                       restamps_after - restamps_before));
  ut.rd_expect(ADDR_EPOCH_SEEN, 32'h1 << model.active_bank, '1, "EPOCH_SEEN after a re-stamp");

  // bank closed with the new entry: the second late header follows it
  ut.bank_cmd(BANK_CMD_CLOSE, old_bank);
  ut.wr(ADDR_EPOCH_SEEN, 32'h3);
  port_ctl(src).send(late[1]);
  wait_idle();
  if (!late[1].delivered || !exit_port.exists(late[1].id) || exit_port[late[1].id] != t_new)
    tb_error($sformatf("epoch_late: late header of the standby bank not routed by its new entry (port %0d)",
                       t_new));
  ut.rd_expect(ADDR_EPOCH_SEEN, 32'h1 << old_bank, '1, "EPOCH_SEEN after a standby-epoch header");

  ut.bank_cmd(BANK_CMD_OPEN, old_bank);
  ut.tbl_write(TBL_TERMINAL, old_bank, 0, router_entry(ports_old));
  ut.bank_cmd(BANK_CMD_CLOSE, old_bank);
  restamp_exact = 1;
endtask

// C10: the next router's reserved space as the remap checks see it. A VC
// whose reserved flits are all held at a link up is not advertised, so a
// remap onto it is refused until a credit comes back. A VC that the peer
// drops from its reserved set at a later link up leaves an accepted map in
// place with no report, and its packets use the shared pool.
task automatic test_peer_rsv();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  int v = 3;
  int entry = 2 * LEVELS;
  int status;
  int at;
  logic [31:0] data;
  logic [31:0] rcf_status;
  rvr_packet p;
  calm_links();
  ut.wr(REG_IRQ_STATUS, 32'h3F);

  // VC v full at the peer through a link drop
  c.crd_hold = 1;
  p = gen_packet(src, x, MAX_PKT, 1);
  port_ctl(src).send(p);
  wait_delivered(p, 2000);
  c.drop(30, 0);
  wait_link_state(x, 0);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[16+:VCS] != (12'hFFF & ~(12'h1 << v)))
    tb_error($sformatf("peer_rsv: PORT_RCF %h, VC %0d full at the link up", data, v));
  ut.remap(port_bit(x), entry, v, status, at, 20000, 0, RCF_ST_PEER, x);
  c.crd_hold = 0;
  repeat (60) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[16+:VCS] != 12'hFFF)
    tb_error($sformatf("peer_rsv: PORT_RCF %h after the credits came back", data));
  ut.remap(port_bit(x), entry, v, status, at);
  if (status != RCF_ST_DONE) tb_error($sformatf("peer_rsv: remap after the retry status %0d", status));
  ut.rd(ADDR_RCF_STATUS, rcf_status);

  // the peer drops v from its reserved set
  c.ds_rsv_set = 12'hFFF & ~(12'h1 << v);
  relink(x, ut.port_reg(x, PREG_DS_POOL),
         {4'h0, c.ds_rsv_set, 16'h0} | 32'(BUF_FLITS - (VCS - 1) * MAX_PKT));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[16+:VCS] != c.ds_rsv_set)
    tb_error($sformatf("peer_rsv: PORT_RCF %h after the peer dropped VC %0d", data, v));
  ut.rd(ut.port_reg(x, PREG_VC_MAP0), data);
  if (data[4*entry+:4] != 4'(v) || data[4*LEVELS+:4] != 4'(v))
    tb_error($sformatf("peer_rsv: PORT_VC_MAP0 %h, entries %0d and %0d on VC %0d expected", data,
                       LEVELS, entry, v));
  ut.rd_expect(ADDR_RCF_STATUS, rcf_status, '1, "RCF_STATUS after the peer dropped a VC");
  ut.rd(REG_IRQ_STATUS, data);
  if ((data & IRQ_NOT_REPORTED) != 0)
    tb_error($sformatf("peer_rsv: IRQ_STATUS %h after the peer dropped VC %0d", data, v));
  for (int i = 0; i < 12; i++) port_ctl(src).send(gen_packet(src, x, 0, 1 + i % 2));
  wait_idle();

  c.ds_rsv_set = 12'hFFF;
  relink(x, ut.port_reg(x, PREG_DS_POOL), 32'h0FFF_0000 | 32'(BUF_FLITS - VCS * MAX_PKT));
  ut.remap(port_bit(x), entry, entry, status, at);
  if (status != RCF_ST_DONE) tb_error($sformatf("peer_rsv: remap back status %0d", status));
  ut.wr(REG_IRQ_STATUS, 32'h3F);
  inject_random(10);
endtask

// C13: a hundred or more one-flit packets wait toward x at 0.8 load when x is
// switched off, and every one of them is routed again to y. No input may
// wait longer than the stall limit. The load goes to the ports other than x
// and y, because y already has the whole backlog to carry, and load on top of
// it would offer y more than its line rate.
task automatic test_reroute_rate();
  int x = local_ports[0];
  int y = global_ports[0];
  int r = router_of_local(0);
  int both[$];
  int others[$];
  int load_ports[$];
  bit [19:0] dest;
  int waiting = 0;
  int worst = 0;
  int worst_port = 0;
  int standby = 1 - model.active_bank;
  longint unsigned reroutes_before;
  longint unsigned reroutes_after;
  rvr_packet held[$];
  calm_links();
  both = '{x, y};
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  ut.tbl_write(TBL_ROUTER, standby, r, router_entry(both));
  ut.bank_cmd(BANK_CMD_CLOSE, standby);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  foreach (active_ports[k]) if (active_ports[k] != x) others.push_back(active_ports[k]);
  foreach (others[k]) if (others[k] != y) load_ports.push_back(others[k]);

  // a terminal number whose hash slot picks x first
  dest = make_dest(OWN_GROUP, r, 0);
  for (int t = 0; t < TERMINALS; t++) begin
    dest[HDR_TERM_LSB+:HDR_TERM_BITS] = t;
    if (hash_slot(dest) == 0) break;
  end

  // x's credits held until the switch pools toward x are full and the rest
  // waits in the inputs, spread over the VCs of classes 1 to 3
  hold_credits(x, 1);
  foreach (others[k])
    for (int i = 0; i < BUF_FLITS + 64; i++) begin
      bit [31:0] rw = role_of[others[k]] == ROLE_TERMINAL ? 32'h0 :
          make_rw(PHASE_ONE_GLOBAL, 0, 1, OWN_GROUP, model.active_bank, 1);
      int vc = LEVELS + i % (VCS - LEVELS);
      rvr_packet p = sb.make(others[k], vc, vc / LEVELS, 1, dest, rw);
      held.push_back(p);
      port_ctl(others[k]).send(p);
    end
  repeat (800) @(posedge clk);
  foreach (held[i]) if (!held[i].delivered) waiting++;

  // 0.8 load of one-flit packets away from x, then x switched off
  traffic_on = 1;
  fork
    while (traffic_on) begin
      foreach (others[k]) begin
        rvr_link_ctl c = port_ctl(others[k]);
        if (c.up && c.queued() < 2 && $urandom_range(99) < 80)
          c.send(gen_packet(others[k], pick(load_ports), 1));
      end
      @(posedge clk);
    end
  join_none
  repeat (200) @(posedge clk);
  ut.read_evt(EVT_REROUTE, reroutes_before);
  foreach (others[k]) begin
    port_ctl(others[k]).stall = 0;
    port_ctl(others[k]).max_stall = 0;
  end
  stall_report_on = 1;
  ut.set_enable(x, 0);
  hold_credits(x, 0);
  repeat (3000) @(posedge clk);
  traffic_on = 0;
  wait_idle();
  ut.read_evt(EVT_REROUTE, reroutes_after);
  foreach (others[k])
    if (port_ctl(others[k]).max_stall > worst) begin
      worst = port_ctl(others[k]).max_stall;
      worst_port = others[k];
    end
  $display("reroute_rate: %0d one-flit packets waiting toward port %0d, %0d routed again, longest input stall %0d cycles at port %0d (limit %0d)",
           waiting, x, reroutes_after - reroutes_before, worst, worst_port, STALL_LIMIT);
  if (waiting < 60) tb_error($sformatf("reroute_rate: only %0d packets waited toward port %0d", waiting, x));
  if (reroutes_after == reroutes_before) tb_error("reroute_rate: no packet was routed again");
  if (worst > STALL_LIMIT)
    tb_error($sformatf("reroute_rate: input %0d stalled %0d cycles, limit %0d", worst_port, worst,
                       STALL_LIMIT));
  ut.set_enable(x, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
endtask

// The quiesce waits only for the tail of the packet in progress. With the
// next router keeping every credit and the old VC busy far past the bound,
// a class 0 remap still ends DONE, and the fence takes over the wait.
task automatic quiesce_withheld();
  int x = local_ports[0];
  int src = term_ports[0];
  rvr_link_ctl c = port_ctl(x);
  int a = model.vc_map[x][0];
  int status;
  int at;
  logic [31:0] data;
  ut.wr(REG_QUIESCE_BOUND, 16);
  c.crd_hold = 1;
  c.vc_hold[a] = 1;
  send_c0(src, x, 8);
  repeat (300) @(posedge clk);
  ut.remap(port_bit(x), 0, 3, status, at);
  if (status != RCF_ST_DONE)
    tb_error($sformatf("remap_abort: remap with credits and VC-empty withheld ended with status %0d", status));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (status == RCF_ST_DONE && (!data[0] || data[7:4] != 4'(a)))
    tb_error($sformatf("remap_abort: PORT_RCF %h after the remap, fence on VC %0d expected", data, a));
  c.crd_hold = 0;
  c.vc_hold = '0;
  ut.wr(REG_QUIESCE_BOUND, QUIESCE_RESET);
  repeat (600) @(posedge clk);
  wait_idle();
  ut.remap(port_bit(x), 0, a, status, at, 20000, 0, 0);
  wait_idle();
endtask

// C15: class 1 packets decided in Valiant mode wait toward g and l, then
// the mode goes back to deterministic and g is switched off, so the packets
// waiting for g are routed again under the new mode. A re-route reports no
// NONMIN, so the NONMIN count may exceed the packets that leave non-minimal
// by at most the number of re-routes, and never fall below it.
bit record_exit_rw;
bit [31:0] exit_rw[int unsigned];

always @(posedge clk)
  if (record_exit_rw)
    for (int p = 0; p < RADIX; p++)
    if (out_flit_valid[p] && out_flit_head[p] && link_up[p])
      exit_rw[out_flit_data[p*FLIT_BITS+FLOW_ID_LSB+:32]] = out_flit_data[p*FLIT_BITS+HDR_RW_LSB+:32];

task automatic test_mode_reroute();
  int g = global_ports[0];
  int l = local_ports[0];
  int src = term_ports[0];
  int dest_group = group_of_global(0);
  int via = (OWN_GROUP + 300) % GROUPS;
  int standby = 1 - model.active_bank;
  int both[$];
  int left_nonmin = 0;
  rvr_packet sent[$];
  longint unsigned nonmin_before;
  longint unsigned nonmin_after;
  longint unsigned reroute_before;
  longint unsigned reroute_after;
  calm_links();
  both = '{g, l};
  ut.bank_cmd(BANK_CMD_OPEN, standby);
  ut.tbl_write(TBL_GROUP, standby, dest_group, group_entry(both));
  for (int k = 0; k < 16; k++) ut.tbl_write(TBL_GROUP, standby, via + 37 * k, group_entry(both));
  ut.bank_cmd(BANK_CMD_CLOSE, standby);
  ut.bank_cmd(BANK_CMD_COMMIT, 0);
  ut.set_class_mode(1, MODE_VALIANT);

  // the prefetch entry is cleared by the commit and refills from a random
  // valid group in idle cycles
  repeat (300) @(posedge clk);
  record_exit_rw = 1;
  ut.read_evt(EVT_NONMIN, nonmin_before);
  ut.read_evt(EVT_REROUTE, reroute_before);

  hold_credits(g, 1);
  hold_credits(l, 1);
  for (int i = 0; i < 60; i++) begin
    bit [19:0] dest = make_dest(dest_group, $urandom_range(ROUTERS - 1), $urandom_range(TERMINALS - 1));
    rvr_packet p = sb.make(src, LEVELS, 1, 3, dest, 32'h0);
    sent.push_back(p);
    port_ctl(src).send(p);
    repeat (6) @(posedge clk);
  end
  repeat (400) @(posedge clk);

  ut.set_class_mode(1, MODE_DETERMINISTIC);
  ut.set_enable(g, 0);
  repeat (400) @(posedge clk);
  hold_credits(l, 0);
  hold_credits(g, 0);
  for (int i = 0; i < 4000; i++) begin
    bit all_out = 1;
    foreach (sent[k]) if (!sent[k].delivered) all_out = 0;
    if (all_out) break;
    @(posedge clk);
  end
  wait_idle();

  ut.read_evt(EVT_NONMIN, nonmin_after);
  ut.read_evt(EVT_REROUTE, reroute_after);
  foreach (sent[i])
    if (sent[i].delivered && exit_rw.exists(sent[i].id) && exit_rw[sent[i].id][RW_NONMIN_BIT])
      left_nonmin++;
  $display("mode_reroute: %0d packets, %0d left non-minimal, NONMIN %0d, REROUTE %0d",
           sent.size(), left_nonmin, nonmin_after - nonmin_before, reroute_after - reroute_before);
  if (nonmin_after - nonmin_before < longint'(left_nonmin) ||
      nonmin_after - nonmin_before > longint'(left_nonmin) + reroute_after - reroute_before)
    tb_error($sformatf("mode_reroute: NONMIN %0d, %0d packets left non-minimal after %0d re-routes",
                       nonmin_after - nonmin_before, left_nonmin, reroute_after - reroute_before));
  if (reroute_after == reroute_before) tb_error("mode_reroute: no packet was routed again");
  if (left_nonmin == 0) tb_error("mode_reroute: no packet left non-minimal");
  record_exit_rw = 0;
  ut.set_enable(g, 1);
  repeat (MASK_SETTLE + 8) @(posedge clk);
endtask

// ---------------------------------------------------------------- role change, presence, sessions, peer

localparam [15:0] ADDR_ROLE_STATUS = 16'h009C;
localparam [15:0] ADDR_ROLE_TIMEOUT = 16'h00A0;
localparam [15:0] ADDR_EPOCH_PRESENT = 16'h00A4;
localparam integer IRQ_ROLE_DONE_BIT = 6;
localparam integer IRQ_ROLE_ABORT_BIT = 7;
localparam integer IRQ_PEER_MISS_BIT = 8;
localparam integer STATUS_ROLE_PEND_BIT = 3;
localparam integer RCF_PEER_MISS_BIT = 28;
localparam integer RCF_PEER_NONE_BIT = 29;
localparam integer ROLE_CODE_DONE = 1;
localparam integer ROLE_CODE_BUSY = 3;
localparam integer PRESENT_RISE = 12;
localparam integer PRESENT_FALL = 8;
// Blocked phases stay well inside the 2,048 flit-idle cycles after which the
// router checker expects every output credit back.
localparam integer HOLD_READS = 6;
localparam integer SESSION_HOLD = 800;

function automatic logic [31:0] role_status_word(int p, int role, int code, bit busy);
  return (32'(role) << 16) | (32'(p) << 8) | (32'(code) << 4) | 32'(busy);
endfunction

// One role change of a usable port, checked at the registers. With probe set
// to another usable port, a second role change is asked for there while the
// first is pending and must be refused.
int roles_seen_pending;

task automatic role_step(int p, int role, int probe);
  logic [31:0] data;
  logic [31:0] cfg;
  logic [31:0] status;
  int old_role = model.role[p];
  int code;
  ut.wr(REG_IRQ_STATUS, (32'h1 << IRQ_ROLE_DONE_BIT) | (32'h1 << IRQ_ROLE_ABORT_BIT));
  ut.role_change(p, role, code, 0);

  // The change can be put in force 14 cycles after its write when little is
  // routed to the port, so only the probe is sure to meet it pending. The
  // port registers are judged by a ROLE_STATUS read that follows them.
  if (probe >= 0) begin
    int probe_role = model.role[probe] == ROLE_LOCAL ? ROLE_GLOBAL : ROLE_LOCAL;
    ut.port_cfg(probe, probe_role, 1, 1, model.slot[probe], 1);
  end
  ut.rd(ut.port_reg(p, PREG_CFG), cfg);
  ut.rd(ut.port_reg(p, PREG_STATUS), status);
  ut.rd(ADDR_ROLE_STATUS, data);
  if (data[0]) begin
    roles_seen_pending++;
    if (probe >= 0 && data != role_status_word(p, role, ROLE_CODE_BUSY, 1))
      tb_error($sformatf("role_change: ROLE_STATUS %h after a refused role write at port %0d, %h expected",
                         data, probe, role_status_word(p, role, ROLE_CODE_BUSY, 1)));
    if (int'(cfg[1:0]) != old_role)
      tb_error($sformatf("role_change: PORT_CFG of port %0d reads %h while the change is pending", p,
                         cfg));
    if (status[1] || !status[STATUS_ROLE_PEND_BIT])
      tb_error($sformatf("role_change: PORT_STATUS of port %0d reads %h while the change is pending",
                         p, status));
  end else if (data != role_status_word(p, role, ROLE_CODE_DONE, 0)) begin
    tb_error($sformatf("role_change: ROLE_STATUS %h once the change of port %0d has ended, %h expected",
                       data, p, role_status_word(p, role, ROLE_CODE_DONE, 0)));
  end
  if (probe >= 0) begin
    ut.rd(ut.port_reg(probe, PREG_CFG), cfg);
    if (int'(cfg[1:0]) != model.role[probe])
      tb_error($sformatf("role_change: refused write changed PORT_CFG of port %0d to %h", probe, cfg));
  end

  ut.role_wait();
  if (ut.role_last_code != ROLE_CODE_DONE) begin
    tb_error($sformatf("role_change: port %0d to role %0d ended with ROLE_STATUS %h", p, role,
                       ut.role_last_status));
    return;
  end
  ut.rd_expect(ADDR_ROLE_STATUS, role_status_word(p, role, ROLE_CODE_DONE, 0), 32'h3_3FF1,
               "ROLE_STATUS after the change");
  ut.rd_expect(ut.port_reg(p, PREG_CFG), 32'(role), 32'h3, "PORT_CFG role after the change");
  ut.rd(ut.port_reg(p, PREG_STATUS), data);
  if (data[1] != model.usable(p) || data[STATUS_ROLE_PEND_BIT])
    tb_error($sformatf("role_change: PORT_STATUS of port %0d reads %h after the change", p, data));
  ut.rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_ROLE_DONE_BIT] || data[IRQ_ROLE_ABORT_BIT])
    tb_error($sformatf("role_change: IRQ_STATUS %h after a role change was put in force", data));
  ut.rd_expect(REG_ROUTE_VERSION, 32'(model.route_version), '1, "ROUTE_VERSION after the change");
endtask

// Role changes at 0.8 offered load: a local port to global and back, each a
// hardware role change, and a terminal port to disabled and back, which act
// at once. Every packet leaves but those whose only route was switched off,
// each counted as DROP_DISABLED. The scoreboard holds every exit to the role
// its port had when the packet was routed, and every packet whose header
// arrived before a role write to leaving before that change is seen in force.
task automatic test_role_change_load();
  int l = local_ports[0];
  int g = global_ports[0];
  int t = term_ports[term_ports.size()-1];
  longint unsigned got[EVT_CODES];
  longint unsigned other;
  int undelivered;
  int worst = 0;
  int worst_port = 0;
  randomize_links(0);
  traffic_on = 1;
  fork
    background_traffic(80);
  join_none
  repeat (300) @(posedge clk);
  role_step(l, ROLE_GLOBAL, g);
  repeat (300) @(posedge clk);
  role_step(l, ROLE_LOCAL, -1);
  repeat (300) @(posedge clk);
  ut.port_cfg(t, ROLE_DISABLED, 1, 1, model.slot[t]);
  repeat (300) @(posedge clk);
  ut.port_cfg(t, ROLE_TERMINAL, 1, 1, model.slot[t]);
  repeat (300) @(posedge clk);
  traffic_on = 0;
  drain();

  undelivered = sb.live.size();
  ut.read_all_evt(got);
  foreach (active_ports[k])
    if (port_ctl(active_ports[k]).max_stall > worst) begin
      worst = port_ctl(active_ports[k]).max_stall;
      worst_port = active_ports[k];
    end
  $display(
      "role_change_load: %0d packets, %0d not delivered, DROP_DISABLED %0d, longest input stall %0d cycles at port %0d (limit %0d), %0d role changes in force, %0d aborted, %0d seen pending at the port registers",
      sb.injected, undelivered, got[EVT_DROP_DISABLED], worst, worst_port, STALL_LIMIT,
      ut.roles_done, ut.roles_aborted, roles_seen_pending);
  if (worst > STALL_LIMIT)
    tb_error($sformatf("role_change_load: input %0d stalled %0d cycles, limit %0d", worst_port, worst,
                       STALL_LIMIT));
  other = got[EVT_DROP_NOROUTE] + got[EVT_DROP_LINKDOWN] + got[EVT_DROP_MISROUTE] +
      got[EVT_DROP_HOPLIMIT] + got[EVT_DROP_CRC] + got[EVT_DROP_OVERFLOW];
  if (other != 0)
    tb_error($sformatf("role_change_load: %0d packets dropped for a reason other than a switched-off port",
                       other));
  if (got[EVT_DROP_DISABLED] != longint'(undelivered))
    tb_error($sformatf("role_change_load: %0d packets not delivered, %0d counted as DROP_DISABLED",
                       undelivered, got[EVT_DROP_DISABLED]));
  if (ut.roles_done != 2 || ut.roles_aborted != 0)
    tb_error($sformatf("role_change_load: %0d role changes in force and %0d aborted, 2 and 0 expected",
                       ut.roles_done, ut.roles_aborted));
endtask

// EPOCH_PRESENT against one expected value
task automatic present_expect(logic [31:0] bits, string what);
  ut.rd_expect(ADDR_EPOCH_PRESENT, bits, '1, {"EPOCH_PRESENT ", what});
endtask

// 9-flit class 1 packets from src to x, whose credits are held, until one
// stays in the router
task automatic hold_one(int src, int x, output rvr_packet stuck);
  stuck = null;
  for (int i = 0; i < 4 * BUF_FLITS / MAX_PKT && stuck == null; i++) begin
    rvr_packet p = gen_packet(src, x, MAX_PKT, 1);
    port_ctl(src).send(p);
    wait_delivered(p, FLOW_SETTLE);
    if (!p.delivered) stuck = p;
  end
  if (stuck == null) begin
    tb_error($sformatf("no packet stays toward port %0d with its credits held", x));
    stuck = gen_packet(src, x, 1, 1);
  end
endtask

// A packet routed with bank e keeps EPOCH_PRESENT bit e set while its header
// waits in the router, also after a commit has made e the standby bank and
// EPOCH_SEEN has been cleared. A packet of the new bank sets its own bit
// within 12 cycles of its header. The bits clear 8 cycles after the headers
// have left (round 0), or once the output link has gone down and the held
// packets are dropped (round 1).
task automatic test_epoch_present();
  int src = term_ports[0];
  int x = term_ports[term_ports.size()-1];
  rvr_packet p;
  rvr_packet stuck;
  logic [31:0] data;
  int bank;
  longint unsigned gone;
  calm_links();
  wait_idle();
  repeat (PRESENT_FALL) @(posedge clk);
  present_expect(0, "idle");

  for (int round = 0; round < 2; round++) begin
    bank = model.active_bank;
    hold_credits(x, 1);
    hold_one(src, x, stuck);
    present_expect(32'h1 << bank, "with a packet held");

    // the bank goes standby and the seen flags are cleared
    ut.bank_cmd(BANK_CMD_OPEN, 1 - bank);
    ut.bank_cmd(BANK_CMD_CLOSE, 1 - bank);
    ut.bank_cmd(BANK_CMD_COMMIT, 0);
    ut.wr(ADDR_EPOCH_SEEN, 32'h3);
    for (int i = 0; i < HOLD_READS; i++) begin
      repeat (200) @(posedge clk);
      present_expect(32'h1 << bank, "with a packet of the standby bank held");
    end
    ut.rd(ADDR_EPOCH_SEEN, data);
    if (data[bank])
      tb_error($sformatf("epoch_present: EPOCH_SEEN %h, no header of epoch %0d sent since the clear",
                         data, bank));

    // a packet of the new active bank behind it
    p = gen_packet(src, x, MAX_PKT, 1);
    port_ctl(src).send(p);
    for (int i = 0; i < 2000 && !p.injected; i++) @(posedge clk);
    while (cycle < p.inject_cycle + PRESENT_RISE) @(posedge clk);
    present_expect(32'h3, "12 cycles after a header of the new bank");
    if (stuck.delivered || p.delivered)
      tb_error($sformatf("epoch_present: packet %0d or %0d left with credits held", stuck.id, p.id));

    if (round == 0) begin
      hold_credits(x, 0);
      wait_delivered(p, 4000);
      if (!stuck.delivered || !p.delivered)
        tb_error($sformatf("epoch_present: packets %0d and %0d not delivered", stuck.id, p.id));
      else begin
        gone = exit_cycle[p.id] > exit_cycle[stuck.id] ? exit_cycle[p.id] : exit_cycle[stuck.id];
        while (cycle < gone + PRESENT_FALL) @(posedge clk);
        present_expect(0, "8 cycles after the last held header left");
      end
    end else begin
      // the output link goes down, so the held packets are dropped
      port_ctl(x).drop(400, 0);
      wait_link_state(x, 0);
      for (int i = 0; i < 200; i++) begin
        repeat (8) @(posedge clk);
        ut.rd(ADDR_EPOCH_PRESENT, data);
        if (data == 0) break;
      end
      if (data != 0)
        tb_error($sformatf("epoch_present: EPOCH_PRESENT %h 1,600 cycles after the output link of the held packets fell",
                           data));
      if (stuck.delivered || p.delivered)
        tb_error($sformatf("epoch_present: packet %0d or %0d left although its link fell", stuck.id,
                           p.id));
      hold_credits(x, 0);
      wait_link_state(x, 1);
      repeat (40) @(posedge clk);
    end
    wait_idle();
  end
  inject_random(10);
endtask

// sender credits of src not yet returned, the flits its input still holds
function automatic int input_backlog(int src);
  rvr_link_ctl c = port_ctl(src);
  int held = c.tx_shr;
  for (int v = 0; v < VCS; v++) held += c.tx_rsv[v];
  return BUF_FLITS - held;
endfunction

function automatic rvr_packet c0_to(int src, int vc, int out_port, int cls = 0);
  return sb.make(src, vc, cls, MAX_PKT, direct_dest[out_port], 32'h0);
endfunction

// the link of src goes down and comes up again: a new link session
task automatic new_session(int src);
  for (int i = 0; i < 4000 && (port_ctl(src).queued() > 0 || port_ctl(src).tx_active > 0); i++)
    @(posedge clk);
  port_ctl(src).drop(40, 0);
  wait_link_state(src, 0);
  wait_link_state(src, 1);
  repeat (40) @(posedge clk);
endtask

// every packet of the earlier list leaves before any packet of the later one
task automatic check_sessions(rvr_packet earlier[$], rvr_packet later[$], string what);
  longint unsigned last = 0;
  int last_id = 0;
  foreach (earlier[i]) begin
    if (!earlier[i].delivered) tb_error($sformatf("%s: packet %0d not delivered", what, earlier[i].id));
    else if (exit_cycle[earlier[i].id] > last) begin
      last = exit_cycle[earlier[i].id];
      last_id = earlier[i].id;
    end
  end
  foreach (later[i]) begin
    if (!later[i].delivered) tb_error($sformatf("%s: packet %0d not delivered", what, later[i].id));
    else if (exit_cycle[later[i].id] <= last)
      tb_error($sformatf("%s: packet %0d of the new session left at %0d, before packet %0d of the earlier one at %0d",
                         what, later[i].id, exit_cycle[later[i].id], last_id, last));
  end
endtask

// Class 0 order across link sessions. Input src holds class 0 packets of VC
// a toward x, whose credits are held, when its link goes down. It comes back
// as if the router upstream had been reset with another map, and sends class
// 0 on VC b to x and on VC c to the free port y, and class 1 to y. The class 0
// packets of the new session wait until every earlier one has gone, whatever
// their VC and output, and class 1 is not held. A third session on VC d
// waits for both. Then the router itself is reset while it holds class 0
// packets, and after the bring-up a new flow is held by nothing.
task automatic test_c0_session();
  int src = term_ports[0];
  int x = term_ports[term_ports.size()-1];
  int y = local_ports[0];
  rvr_packet first[$];
  rvr_packet second[$];
  rvr_packet third[$];
  rvr_packet free_c1;
  rvr_packet p;
  calm_links();

  // session 1: VC 0 until the input holds two whole packets
  hold_credits(x, 1);
  for (int i = 0; i < 8 * BUF_FLITS / MAX_PKT && input_backlog(src) < 2 * MAX_PKT; i++) begin
    p = c0_to(src, 0, x);
    first.push_back(p);
    port_ctl(src).send(p);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  // a packet the sender has no credits for would go out in the next session
  if (!first[$].injected) begin
    port_ctl(src).clear_queues();
    void'(first.pop_back());
  end
  if (input_backlog(src) < 2 * MAX_PKT)
    tb_error($sformatf("c0_session: input %0d holds only %0d flits", src, input_backlog(src)));
  $display("c0_session: %0d class 0 packets sent on VC 0, input %0d holds %0d flits", first.size(),
           src, input_backlog(src));

  // Session 2 on other VCs and another output, with class 1 beside it. Each packet to x
  // takes its own VC, because session 1 leaves too few shared credits for a second packet
  // on one VC, and an unsent packet would keep new_session waiting past the quiescence
  // window while x's credits are held.
  new_session(src);
  for (int i = 0; i < 3; i++) begin
    p = c0_to(src, 6 + 2 * i, x);
    second.push_back(p);
    port_ctl(src).send(p);
  end
  p = c0_to(src, 7, y);
  second.push_back(p);
  port_ctl(src).send(p);
  free_c1 = c0_to(src, 3, y, 1);
  port_ctl(src).send(free_c1);
  repeat (SESSION_HOLD) @(posedge clk);
  if (!free_c1.delivered)
    tb_error($sformatf("c0_session: class 1 packet %0d held with the class 0 packets", free_c1.id));
  foreach (second[i])
    if (second[i].delivered)
      tb_error($sformatf("c0_session: packet %0d of the new session left while earlier ones wait",
                         second[i].id));

  // session 3 while session 2 is still held
  new_session(src);
  for (int i = 0; i < 2; i++) begin
    p = c0_to(src, 9, y);
    third.push_back(p);
    port_ctl(src).send(p);
  end
  repeat (SESSION_HOLD / 2) @(posedge clk);
  foreach (third[i])
    if (third[i].delivered)
      tb_error($sformatf("c0_session: packet %0d of the third session left while earlier ones wait",
                         third[i].id));
  hold_credits(x, 0);
  foreach (third[i]) wait_delivered(third[i], 20000);
  wait_idle();
  check_sessions(first, second, "c0_session 1 to 2");
  check_sessions(second, third, "c0_session 2 to 3");

  // reset of this router with class 0 packets held: they are lost, and the
  // first session after the bring-up holds nothing
  first.delete();
  hold_credits(x, 1);
  for (int i = 0; i < 8 * BUF_FLITS / MAX_PKT && input_backlog(src) < MAX_PKT; i++) begin
    p = c0_to(src, 0, x);
    port_ctl(src).send(p);
    repeat (FLOW_SETTLE / 4) @(posedge clk);
  end
  #0.4 rst_n = 0;
  repeat (4) @(posedge clk);
  for (int q = 0; q < RADIX; q++) port_ctl(q).clear_queues();
  hold_credits(x, 0);
  repeat (4) @(posedge clk);
  sb.on_reset();
  model.reset();
  irq_enable_shadow = 0;
  for (int q = 0; q < RADIX; q++) port_ctl(q).excess_sent = 0;
  @(negedge clk);
  rst_n = 1;
  setup(0);
  for (int i = 0; i < 4; i++) begin
    p = c0_to(src, 6, x);
    first.push_back(p);
    port_ctl(src).send(p);
  end
  foreach (first[i]) begin
    wait_delivered(first[i], 400);
    if (!first[i].delivered)
      tb_error($sformatf("c0_session: packet %0d after the reset not delivered within 400 cycles",
                         first[i].id));
  end
endtask

// The checks on the next router's reserved set: the interrupt when PORT_RCF
// bit 28 sets, bit 29 for a peer that reserves nothing, and PORT_VC_MAP
// writes against the reserved set of PORT_DS_POOL.
task automatic test_peer_check();
  int x = local_ports[0];
  int v = 7;
  rvr_link_ctl c = port_ctl(x);
  logic [31:0] data;
  calm_links();
  wait_idle();
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  set_irq_enable(32'h1 << IRQ_PEER_MISS_BIT);

  // the peer leaves VC v, which entry v of the map uses, out of its reserved set
  c.ds_rsv_set = 12'hFFF & ~(12'h1 << v);
  relink(x, ut.port_reg(x, PREG_DS_POOL),
         {4'h0, c.ds_rsv_set, 16'h0} | 32'(BUF_FLITS - (VCS - 1) * MAX_PKT));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT] || data[16+:VCS] != c.ds_rsv_set)
    tb_error($sformatf("peer_check: PORT_RCF %h with VC %0d missing at the peer", data, v));
  ut.rd(REG_IRQ_STATUS, data);
  repeat (2) @(posedge clk);
  if (!data[IRQ_PEER_MISS_BIT] || !irq_link)
    tb_error($sformatf("peer_check: IRQ_STATUS %h, rvr_irq_link %b after PORT_RCF bit 28 set", data,
                       irq_link));
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PEER_MISS_BIT);
  repeat (2) @(posedge clk);
  ut.rd(REG_IRQ_STATUS, data);
  if (data[IRQ_PEER_MISS_BIT] || irq_link)
    tb_error($sformatf("peer_check: IRQ_STATUS %h, rvr_irq_link %b after the clear", data, irq_link));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[RCF_PEER_MISS_BIT])
    tb_error($sformatf("peer_check: PORT_RCF %h, bit 28 is live and not cleared by software", data));

  // a peer that reserves no VC at all
  c.ds_rsv_set = '0;
  relink(x, ut.port_reg(x, PREG_DS_POOL), 32'(BUF_FLITS));
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (!data[RCF_PEER_NONE_BIT] || data[RCF_PEER_MISS_BIT] || data[16+:VCS] != 0)
    tb_error($sformatf("peer_check: PORT_RCF %h with a peer that reserves nothing", data));
  ut.rd(REG_IRQ_STATUS, data);
  repeat (2) @(posedge clk);
  if (!data[IRQ_PEER_MISS_BIT] || !irq_link)
    tb_error($sformatf("peer_check: IRQ_STATUS %h, rvr_irq_link %b after PORT_RCF bit 29 set", data,
                       irq_link));
  for (int i = 0; i < 12; i++)
    port_ctl(term_ports[0]).send(gen_packet(term_ports[0], x, 0, 1 + i % 3));
  wait_idle();
  ut.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PEER_MISS_BIT);

  // map writes with link enable clear, against the reserved set of PORT_DS_POOL
  c.ds_rsv_set = 12'hFFF;
  ut.set_link_en(x, 0);
  wait_link_state(x, 0);
  ut.wr(ut.port_reg(x, PREG_DS_POOL), 32'h0FFF_0000 | 32'(BUF_FLITS - VCS * MAX_PKT));
  ut.wr(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA08);
  ut.wr(ut.port_reg(x, PREG_DS_POOL), 32'h0DFF_0000 | 32'(BUF_FLITS - (VCS - 1) * MAX_PKT));
  ut.wr(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA98, AXI_RESP_SLVERR);
  ut.rd_expect(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA08, '1, "PORT_VC_MAP1 after a refused write");
  ut.wr(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_B998, AXI_RESP_SLVERR);
  ut.rd_expect(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA08, '1, "PORT_VC_MAP1 after a refused write");
  ut.wr(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA38);
  ut.rd_expect(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA38, '1, "PORT_VC_MAP1 inside the reserved set");
  ut.wr(ut.port_reg(x, PREG_DS_POOL), 32'h0FFF_0000 | 32'(BUF_FLITS - VCS * MAX_PKT));
  ut.wr(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA98);
  ut.rd_expect(ut.port_reg(x, PREG_VC_MAP1), 32'h0000_BA98, '1, "PORT_VC_MAP1 restored");
  ut.set_link_en(x, 1);
  wait_link_state(x, 1);
  repeat (40) @(posedge clk);
  ut.rd(ut.port_reg(x, PREG_RCF), data);
  if (data[RCF_PEER_MISS_BIT] || data[RCF_PEER_NONE_BIT])
    tb_error($sformatf("peer_check: PORT_RCF %h with every VC reserved again", data));

  // the whole advertisement came within the grace, so bit 8 stayed clear
  ut.rd(REG_IRQ_STATUS, data);
  repeat (2) @(posedge clk);
  if (data[IRQ_PEER_MISS_BIT] || irq_link)
    tb_error($sformatf("peer_check: IRQ_STATUS %h, rvr_irq_link %b after a link up with every VC reserved",
                       data, irq_link));
  set_irq_enable(0);
  ut.wr(REG_IRQ_STATUS, 32'h1FF);
  inject_random(10);
endtask

// ---------------------------------------------------------------- dispatch

function automatic bit ctrl_test_known(string test);
  return test inside {"regmap", "stats_drops", "stats_atomic", "crd_excess", "crd_linkdown",
                      "epoch_mid", "linkdrop_half", "remap_buffered", "reset_regs", "remap_chain",
                      "remap_reuse", "remap_abort", "remap_drain", "map_write_link_down",
                      "role_change_c0", "disable_only_route", "epoch_seen", "fence_input",
                      "role_disabled_input", "version_wrap", "epoch_late", "peer_rsv",
                      "reroute_rate", "mode_reroute", "role_change_load", "epoch_present",
                      "c0_session", "peer_check", "fence_wrap", "session_flap", "role_commit",
                      "linkdown_pick", "peer_reset", "drop_disabled", "crc_cut", "remap_first_hold",
                      "version_wrap4", "linkdrop_window"} || role_test_known(test) ||
      reset_test_known(test) || switch_test_known(test) || iface_test_known(test) ||
      events_test_known(test) || order_test_known(test);
endfunction

// tests that bring the router up themselves
function automatic bit ctrl_no_setup(string test);
  return test == "regmap";
endfunction

// Each test body runs in its own process. Verilator inlines a test into the
// process that calls it, and one process holding every test compiles to a
// single C++ function too large to build in reasonable time.
function automatic int ctrl_test_id(string test);
  case (test)
    "regmap": return 1;
    "stats_drops": return 2;
    "stats_atomic": return 3;
    "crd_excess": return 4;
    "crd_linkdown": return 5;
    "epoch_mid": return 6;
    "linkdrop_half": return 7;
    "remap_buffered": return 8;
    "reset_regs": return 9;
    "remap_chain": return 10;
    "remap_reuse": return 11;
    "remap_abort": return 12;
    "remap_drain": return 13;
    "map_write_link_down": return 14;
    "role_change_c0": return 15;
    "disable_only_route": return 16;
    "epoch_seen": return 17;
    "fence_input": return 18;
    "role_disabled_input": return 19;
    "version_wrap": return 20;
    "epoch_late": return 21;
    "peer_rsv": return 22;
    "reroute_rate": return 23;
    "mode_reroute": return 24;
    "role_change_load": return 25;
    "epoch_present": return 26;
    "c0_session": return 27;
    "peer_check": return 28;
    "fence_wrap": return 29;
    "session_flap": return 30;
    "role_commit": return 31;
    "linkdown_pick": return 32;
    "peer_reset": return 33;
    "drop_disabled": return 34;
    "crc_cut": return 41;
    "remap_first_hold": return 42;
    "version_wrap4": return 43;
    "linkdrop_window": return 44;
    default:
    return reset_test_known(test) ? reset_test_id(test) :
        switch_test_known(test) ? switch_test_id(test) :
        iface_test_known(test) ? iface_test_id(test) :
        events_test_known(test) ? events_test_id(test) :
        order_test_known(test) ? order_test_id(test) : role_test_id(test);
  endcase
endfunction

// a number rather than a string, because a wait on a string compare does not
// build in Verilator
int ctrl_request;
int ctrl_finished;

task automatic ctrl_test(string test);
  int done = ctrl_finished;
  if (!ctrl_test_known(test)) begin
    tb_error($sformatf("unknown test %s", test));
    return;
  end
  $display("%s: started", test);
  ctrl_request = ctrl_test_id(test);
  wait (ctrl_finished != done);
  ctrl_request = 0;
endtask

initial begin
  wait (ctrl_request == 1);
  test_regmap();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 2);
  test_stats_drops();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 3);
  test_stats_atomic();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 4);
  test_crd_excess();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 5);
  test_crd_linkdown();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 6);
  test_epoch_mid();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 7);
  test_linkdrop_half();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 8);
  test_remap_buffered();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 9);
  test_reset_regs();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 10);
  test_remap_chain();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 11);
  test_remap_reuse();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 12);
  test_remap_abort();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 13);
  test_remap_drain();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 14);
  test_map_write_link_down();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 15);
  test_role_change_c0();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 16);
  test_disable_only_route();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 17);
  test_epoch_seen();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 18);
  test_fence_input();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 19);
  test_role_disabled_input();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 20);
  test_version_wrap(3, 0);
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 43);
  test_version_wrap(4, 1);
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 21);
  test_epoch_late();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 22);
  test_peer_rsv();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 23);
  test_reroute_rate();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 24);
  test_mode_reroute();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 25);
  test_role_change_load();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 26);
  test_epoch_present();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 27);
  test_c0_session();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 28);
  test_peer_check();
  ctrl_finished++;
end

initial begin
  wait (ctrl_request == 34);
  test_drop_disabled();
  ctrl_finished++;
end

// the end-of-test counter readback, also in a process of its own
bit counters_request;
bit counters_exact;
int counters_finished;

initial
  forever begin
    wait (counters_request);
    check_port_counters(counters_exact);
    counters_request = 0;
    counters_finished++;
  end

task automatic port_counter_check(bit exact_restamp);
  int done = counters_finished;
  counters_exact   = exact_restamp;
  counters_request = 1;
  wait (counters_finished != done);
endtask
