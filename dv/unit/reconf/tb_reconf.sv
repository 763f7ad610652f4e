// Unit testbench for rvr_reconf with a model of the outputs and the port registers
module tb_reconf;

  localparam int RADIX = 4;
  localparam int VCS = 12;
  localparam int ENTRIES = 12;
  localparam int LEVELS = 3;

  localparam bit [15:0] RCF_CMD = 16'h0080;
  localparam bit [15:0] RCF_PORTS0 = 16'h0084;
  localparam bit [15:0] RCF_PORTS1 = 16'h0088;
  localparam bit [15:0] RCF_STATUS = 16'h008C;
  localparam bit [15:0] EPOCH_SEEN = 16'h0090;
  localparam bit [15:0] RCF_DONE0 = 16'h0094;
  localparam bit [15:0] RCF_DONE1 = 16'h0098;
  localparam bit [15:0] ROLE_STATUS = 16'h009C;
  localparam bit [15:0] ROLE_TIMEOUT = 16'h00A0;
  localparam bit [15:0] EPOCH_PRESENT = 16'h00A4;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  localparam int NONE = 0;
  localparam int DONE = 1;
  localparam int ABORT = 2;
  localparam int BUSY = 3;
  localparam int BAD_ARG = 4;
  localparam int LEVEL = 5;
  localparam int PEER = 6;
  localparam int FENCE = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic bus_wr_valid = 1'b0;
  logic [15:2] bus_wr_addr = '0;
  logic [31:0] bus_wr_data = '0;
  logic [3:0] bus_wr_strb = '0;
  logic [15:2] bus_rd_addr = '0;
  wire rcf_wr_hit;
  wire [1:0] rcf_wr_resp;
  wire rcf_rd_hit;
  wire [31:0] rcf_rd_data;

  logic [8:0] quiesce = 9'd256;
  logic [RADIX*48-1:0] vc_map;
  logic [RADIX*12-1:0] ql_active = '0;
  logic [RADIX*12-1:0] rsv_seen = '1;
  logic [RADIX*3-1:0] fence = '0;
  logic [RADIX*12-1:0] fence_vc = '0;
  logic [RADIX-1:0] idle = '0;
  logic [RADIX-1:0] row_valid = '0;
  logic [RADIX-1:0] row_head = '0;
  logic [RADIX-1:0] row_epoch = '0;
  logic [RADIX-1:0] link_up = '0;
  logic [RADIX-1:0] crd_valid = '0;
  logic role_start = 1'b0;
  logic [1:0] role_port = '0;
  logic [1:0] role_role = '0;
  logic role_refused = 1'b0;
  logic [RADIX-1:0] port_busy = '0;
  logic [1:0] epoch_busy = '0;

  wire rcf_busy_q;
  wire [RADIX-1:0] rcf_hold_q;
  wire [3:0] rcf_entry_q;
  wire [RADIX-1:0] rcf_fence_set_q;
  wire [3:0] rcf_fence_vc_q;
  wire rcf_map_wr_valid_q;
  wire [1:0] rcf_map_wr_port_q;
  wire [3:0] rcf_map_wr_vc_q;
  wire rcf_irq_abort_q;
  wire rcf_irq_done_q;
  wire rcf_irq_peer_q;
  wire rcf_role_busy_q;
  wire [RADIX-1:0] rcf_role_pend_q;
  wire rcf_role_wr_valid_q;
  wire [1:0] rcf_role_wr_port_q;
  wire [1:0] rcf_role_wr_role_q;
  wire rcf_irq_role_done_q;
  wire rcf_irq_role_abort_q;

  int errors;
  int cycle;

  always #1 clk = ~clk;

  rvr_reconf #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(bus_wr_valid),
      .cfg_bus_wr_addr(bus_wr_addr),
      .cfg_bus_wr_data(bus_wr_data),
      .cfg_bus_wr_strb(bus_wr_strb),
      .cfg_bus_rd_addr(bus_rd_addr),
      .rcf_wr_hit(rcf_wr_hit),
      .rcf_wr_resp(rcf_wr_resp),
      .rcf_rd_hit(rcf_rd_hit),
      .rcf_rd_data(rcf_rd_data),
      .cfg_quiesce_q(quiesce),
      .cfg_vc_map_q(vc_map),
      .out_ql_active(ql_active),
      .out_rsv_seen_q(rsv_seen),
      .out_fence_q(fence),
      .out_fence_vc_q(fence_vc),
      .out_idle_q(idle),
      .cfg_role_start(role_start),
      .cfg_role_port(role_port),
      .cfg_role_role(role_role),
      .cfg_role_refused(role_refused),
      .cnt_port_busy_q(port_busy),
      .cnt_epoch_busy_q(epoch_busy),
      .rvr_link_up(link_up),
      .rvr_out_crd_valid(crd_valid),
      .inp_row_valid_s6(row_valid),
      .inp_row_head_s6(row_head),
      .inp_row_epoch_s6(row_epoch),
      .rcf_busy_q(rcf_busy_q),
      .rcf_hold_q(rcf_hold_q),
      .rcf_entry_q(rcf_entry_q),
      .rcf_fence_set_q(rcf_fence_set_q),
      .rcf_fence_vc_q(rcf_fence_vc_q),
      .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
      .rcf_map_wr_port_q(rcf_map_wr_port_q),
      .rcf_map_wr_vc_q(rcf_map_wr_vc_q),
      .rcf_role_busy_q(rcf_role_busy_q),
      .rcf_role_pend_q(rcf_role_pend_q),
      .rcf_role_wr_valid_q(rcf_role_wr_valid_q),
      .rcf_role_wr_port_q(rcf_role_wr_port_q),
      .rcf_role_wr_role_q(rcf_role_wr_role_q),
      .rcf_irq_abort_q(rcf_irq_abort_q),
      .rcf_irq_done_q(rcf_irq_done_q),
      .rcf_irq_role_done_q(rcf_irq_role_done_q),
      .rcf_irq_role_abort_q(rcf_irq_role_abort_q),
      .rcf_irq_peer_q(rcf_irq_peer_q)
  );

  // output and register model: the map swap, the fence start and the trace of holds
  int hold_start[RADIX];
  int hold_cycles[RADIX];
  int hold_end[RADIX];
  int swaps[$];
  int aborts;
  int dones;
  int peer_irqs;
  int role_writes;
  int role_dones;
  int role_aborts;
  int role_commit_cycle;
  int role_pend_cycles;
  int role_busy_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        if (rcf_hold_q[p]) begin
          if (hold_cycles[p] == 0) hold_start[p] = cycle;
          hold_cycles[p]++;
          hold_end[p] = cycle;
        end
      end
      if (rcf_map_wr_valid_q) begin
        vc_map[rcf_map_wr_port_q*48+rcf_entry_q*4+:4] <= rcf_map_wr_vc_q;
        swaps.push_back(int'(rcf_map_wr_port_q));
      end
      for (int p = 0; p < RADIX; p++) begin
        if (rcf_fence_set_q[p]) begin
          fence[p*3+rcf_entry_q] <= 1'b1;
          fence_vc[(p*3+rcf_entry_q)*4+:4] <= rcf_fence_vc_q;
        end
      end
      if (rcf_irq_abort_q) aborts++;
      if (rcf_irq_done_q) dones++;
      if (rcf_irq_peer_q) peer_irqs++;
      if (rcf_role_wr_valid_q) begin
        role_writes++;
        role_commit_cycle = cycle;
      end
      if (rcf_irq_role_done_q) role_dones++;
      if (rcf_irq_role_abort_q) role_aborts++;
      if (rcf_role_pend_q != 0) role_pend_cycles++;
      if (rcf_role_busy_q) role_busy_cycles++;
    end
  end

  // The output registers the hold, so it holds a level one cycle longer than the
  // controller raises it.
  function automatic int held_time(int p);
    return hold_cycles[p] + 1;
  endfunction

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  // one register write on the bus, answered in the same cycle
  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] expect_resp,
                    string what);
    bus_wr_valid = 1'b1;
    bus_wr_addr  = addr[15:2];
    bus_wr_data  = data;
    bus_wr_strb  = strb;
    #0.1;
    check(rcf_wr_hit, $sformatf("%s: write hit", what));
    check(rcf_wr_resp == expect_resp, $sformatf("%s: response %0d, expected %0d", what,
                                                rcf_wr_resp, expect_resp));
    @(posedge clk);
    #0.1;
    bus_wr_valid = 1'b0;
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, output bit hit);
    bus_rd_addr = addr[15:2];
    #0.1;
    data = rcf_rd_data;
    hit  = rcf_rd_hit;
  endtask

  task automatic rd_expect(bit [15:0] addr, bit [31:0] expect_data, string what);
    bit [31:0] data;
    bit hit;
    rd(addr, data, hit);
    check(hit, $sformatf("%s: read hit", what));
    check(data == expect_data, $sformatf("%s: read %h, expected %h", what, data, expect_data));
  endtask

  function automatic bit [31:0] status(bit busy, int code, int port);
    return 32'(busy) | 32'(code << 4) | 32'(port << 8);
  endfunction

  function automatic bit [31:0] remap(int entry, int vc);
    return 32'h1 | 32'(entry << 8) | 32'(vc << 16);
  endfunction

  task automatic wait_idle(int limit = 4000);
    int n = 0;
    while (rcf_busy_q && n < limit) begin
      tick();
      n++;
    end
    check(!rcf_busy_q, "walk ends");
    tick(2);
  endtask

  task automatic clear_trace();
    for (int p = 0; p < RADIX; p++) begin
      hold_cycles[p] = 0;
      hold_start[p]  = 0;
      hold_end[p]    = 0;
    end
    swaps.delete();
    aborts = 0;
    dones  = 0;
    peer_irqs = 0;
    role_writes = 0;
    role_dones = 0;
    role_aborts = 0;
    role_pend_cycles = 0;
    role_busy_cycles = 0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int p = 0; p < RADIX; p++) vc_map[p*48+:48] = 48'hBA98_7654_3210;
    fence = '0;
    fence_vc = '0;
    ql_active = '0;
    rsv_seen = '1;
    quiesce = 9'd256;
    link_up = '0;
    crd_valid = '0;
    role_start = 1'b0;
    role_refused = 1'b0;
    port_busy = '0;
    epoch_busy = '0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
    clear_trace();
  endtask

  task automatic test_reset_values();
    $display("test: reset values and decode");
    rd_expect(RCF_CMD, 0, "RCF_CMD reads zero");
    rd_expect(RCF_PORTS0, 0, "RCF_PORTS0");
    rd_expect(RCF_PORTS1, 0, "RCF_PORTS1");
    rd_expect(RCF_STATUS, 0, "RCF_STATUS");
    rd_expect(EPOCH_SEEN, 0, "EPOCH_SEEN");
    rd_expect(RCF_DONE0, 0, "RCF_DONE0");
    rd_expect(ROLE_STATUS, 0, "ROLE_STATUS");
    rd_expect(ROLE_TIMEOUT, 32'h0001_0000, "ROLE_TIMEOUT");
    rd_expect(EPOCH_PRESENT, 0, "EPOCH_PRESENT");
    wr(ROLE_STATUS, 1, 4'hF, DECERR, "ROLE_STATUS is read-only");
    wr(EPOCH_PRESENT, 1, 4'hF, DECERR, "EPOCH_PRESENT is read-only");
    wr(ROLE_TIMEOUT, 32'hFFFF_FFFF, 4'hF, OKAY, "ROLE_TIMEOUT, all bits");
    rd_expect(ROLE_TIMEOUT, 32'h00FF_FFFF, "24 bits");
    wr(ROLE_TIMEOUT, 32'h0000_0000, 4'h2, OKAY, "ROLE_TIMEOUT, byte 1 only");
    rd_expect(ROLE_TIMEOUT, 32'h00FF_00FF, "byte 1 written");
    wr(ROLE_TIMEOUT, 32'h0001_0000, 4'hF, OKAY, "ROLE_TIMEOUT back");
    wr(RCF_PORTS0, 32'hFFFF_FFFF, 4'hF, OKAY, "ports, all bits");
    rd_expect(RCF_PORTS0, 32'h0000_000F, "only ports below RADIX");
    wr(RCF_PORTS0, 32'h0000_0000, 4'h2, OKAY, "ports, byte 1 only");
    rd_expect(RCF_PORTS0, 32'h0000_000F, "byte 0 kept");
    wr(RCF_PORTS0, 0, 4'hF, OKAY, "ports clear");
    wr(RCF_STATUS, 1, 4'hF, DECERR, "status is read-only");
    wr(16'h1000 + 16'h14, 1, 4'hF, DECERR, "PORT_RCF is read-only");
    wr(RCF_DONE1, 1, 4'hF, DECERR, "done is read-only");
    begin
      bit [31:0] data;
      bit hit;
      rd(16'h00A8, data, hit);
      check(!hit, "0x00A8 holds no register");
      rd(16'h1000 + 16'h20 * RADIX + 16'h14, data, hit);
      check(!hit, "no PORT_RCF above RADIX");
    end
  endtask

  task automatic test_refusals();
    $display("test: command refusals");
    wr(RCF_CMD, remap(0, 3), 4'hF, SLVERR, "empty port list");
    rd_expect(RCF_STATUS, status(0, BAD_ARG, 0), "BAD_ARG, empty list");
    wr(RCF_PORTS0, 32'h6, 4'hF, OKAY, "ports 1 and 2");
    wr(RCF_CMD, remap(12, 3), 4'hF, SLVERR, "entry 12");
    rd_expect(RCF_STATUS, status(0, BAD_ARG, 0), "BAD_ARG, entry");
    wr(RCF_CMD, remap(0, 12), 4'hF, SLVERR, "VC 12");
    wr(RCF_CMD, remap(0, 3), 4'h7, SLVERR, "partial strobes");
    wr(RCF_CMD, remap(0, 3) | 32'h2, 4'hF, SLVERR, "command 3");
    rd_expect(RCF_STATUS, status(0, BAD_ARG, 0), "BAD_ARG, command");
    // level 0 onto VC 1, which carries level 1
    wr(RCF_CMD, remap(0, 1), 4'hF, SLVERR, "two levels on VC 1");
    rd_expect(RCF_STATUS, status(0, LEVEL, 1), "LEVEL names the lowest port");
    vc_map[1*48+4*4+:4] = 4'd10;
    wr(RCF_CMD, remap(3, 4), 4'hF, SLVERR, "entry 3 onto VC 4 at port 2");
    rd_expect(RCF_STATUS, status(0, LEVEL, 2), "LEVEL at port 2 only");
    vc_map[1*48+:48] = 48'hBA98_7654_3210;
    rsv_seen[2*12+3] = 1'b0;
    wr(RCF_CMD, remap(0, 3), 4'hF, SLVERR, "no reserved space for VC 3 at port 2");
    rd_expect(RCF_STATUS, status(0, PEER, 2), "PEER names port 2");
    rsv_seen = '1;
    // the next router of port 1 dropped VC 7, which entry 7 still uses
    rsv_seen[1*12+7] = 1'b0;
    wr(RCF_CMD, remap(0, 3), 4'hF, SLVERR, "map of port 1 keeps VC 7");
    rd_expect(RCF_STATUS, status(0, PEER, 1), "PEER names port 1");
    // the link is down here, so bit 28 stays clear while the remap check refuses
    rd_expect(16'h1000 + 16'h20 + 16'h14, 32'h0F7F_0000, "PORT_RCF of port 1, link down");
    rd_expect(16'h1000 + 16'h40 + 16'h14, 32'h0FFF_0000, "PORT_RCF of port 2");
    check(!rcf_busy_q && rcf_hold_q == 0 && swaps.size() == 0, "refusals start nothing");
    // moving entry 7 off VC 7 is accepted and clears the flag
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "port 1");
    wr(RCF_CMD, remap(7, 10), 4'hF, OKAY, "entry 7 onto VC 10 at port 1");
    wait_idle();
    check(vc_map[1*48+7*4+:4] == 4'd10, "entry 7 of port 1 on VC 10");
    rd_expect(16'h1000 + 16'h20 + 16'h14, 32'h0F7F_0000, "flag clear");
    rsv_seen = '1;
    vc_map[1*48+:48] = 48'hBA98_7654_3210;
    tick(20);
  endtask

  task automatic test_walk();
    $display("test: walk over three ports");
    clear_trace();
    wr(RCF_PORTS0, 32'hD, 4'hF, OKAY, "ports 0, 2 and 3");
    ql_active[2*12+0] = 1'b1;
    wr(RCF_CMD, remap(0, 3), 4'hF, OKAY, "remap class 0 level 0 to VC 3");
    rd_expect(RCF_STATUS, status(1, DONE, 1), "busy, old code kept");
    wr(RCF_CMD, remap(1, 4), 4'hF, SLVERR, "second command while busy");
    rd_expect(RCF_STATUS, status(1, BUSY, 0), "BUSY written, busy bit stays");
    // port 2 has a packet in progress for 30 cycles after its hold starts
    while (!rcf_hold_q[2]) tick();
    tick(30);
    ql_active[2*12+0] = 1'b0;
    wait_idle();
    tick(2);
    check(swaps.size() == 3 && swaps[0] == 0 && swaps[1] == 2 && swaps[2] == 3,
          "ports swapped in ascending order");
    for (int p = 0; p < RADIX; p++) begin
      bit listed = (p != 1);
      check(listed ? vc_map[p*48+:4] == 4'd3 : vc_map[p*48+:4] == 4'd0,
            $sformatf("map entry 0 of port %0d", p));
      check(listed ? fence[p*3] && fence_vc[p*12+:4] == 4'd0 : !fence[p*3],
            $sformatf("fence of port %0d", p));
    end
    check(held_time(0) == 4 && held_time(3) == 4, $sformatf(
          "idle ports held %0d and %0d cycles, four expected", held_time(0), held_time(3)));
    check(held_time(2) == 33, $sformatf("busy port held %0d cycles, 33 expected", held_time(2)));
    check(hold_start[2] - hold_end[0] > 16 && hold_start[3] - hold_end[2] > 16,
          "gap between the holds");
    check(hold_cycles[1] == 0, "unlisted port never held");
    check(dones == 1 && aborts == 0, "one done event");
    rd_expect(RCF_STATUS, status(0, DONE, 3), "DONE names the last port");
    rd_expect(RCF_DONE0, 32'hD, "done mask");
  endtask

  task automatic test_fence_rules();
    $display("test: remaps of fenced levels");
    // fences from the walk: level 0 of ports 0, 2 and 3 on fence VC 0
    wr(RCF_PORTS0, 32'h1, 4'hF, OKAY, "port 0");
    wr(RCF_CMD, remap(0, 6), 4'hF, SLVERR, "fenced level to a third VC");
    rd_expect(RCF_STATUS, status(0, FENCE, 0), "FENCE");
    wr(RCF_CMD, remap(4, 0), 4'hF, SLVERR, "another level onto the fence VC");
    rd_expect(RCF_STATUS, status(0, FENCE, 0), "FENCE, other level");
    wr(RCF_CMD, remap(9, 0), 4'hF, OKAY, "same level of class 3 onto the fence VC");
    wait_idle();
    check(vc_map[9*4+:4] == 4'd0 && fence[0], "class 3 level 0 moved, fence kept");
    wr(RCF_CMD, remap(9, 9), 4'hF, OKAY, "class 3 back");
    wait_idle();
    clear_trace();
    wr(RCF_CMD, remap(0, 0), 4'hF, OKAY, "fenced level back onto its fence VC");
    wait_idle();
    tick(2);
    check(vc_map[0+:4] == 4'd0 && fence[0] && fence_vc[0+:4] == 4'd3,
          "back on VC 0, fenced against VC 3");
    // drain of every fence
    fence = '0;
    wr(RCF_PORTS0, 32'hC, 4'hF, OKAY, "ports 2 and 3");
    wr(RCF_CMD, remap(0, 0), 4'hF, OKAY, "ports 2 and 3 back");
    wait_idle();
    tick(2);
    fence = '0;
    wr(RCF_PORTS0, 32'h1, 4'hF, OKAY, "port 0");
    clear_trace();
    wr(RCF_CMD, remap(3, 3), 4'hF, OKAY, "class 1 onto its own VC");
    wait_idle();
    tick(2);
    check(swaps.size() == 1 && fence == 0, "no fence for class 1 or an unchanged VC");
  endtask

  task automatic test_abort(int bound, int expect_cycles);
    $display("test: abort at bound %0d", bound);
    clear_trace();
    quiesce = 9'(bound);
    wr(RCF_PORTS0, 32'hF, 4'hF, OKAY, "every port");
    ql_active[1*12+5] = 1'b1;
    wr(RCF_CMD, remap(5, 5), 4'hF, OKAY, "class 1 level 2 on every port");
    wait_idle();
    tick(2);
    check(held_time(1) == expect_cycles, $sformatf(
          "held %0d cycles, expected %0d", held_time(1), expect_cycles));
    check(swaps.size() == 1 && swaps[0] == 0, "only port 0 swapped");
    check(hold_cycles[2] == 0 && hold_cycles[3] == 0, "later ports not visited");
    check(aborts == 1 && dones == 0, "one abort event");
    rd_expect(RCF_STATUS, status(0, ABORT, 1), "ABORT names port 1");
    rd_expect(RCF_DONE0, 32'h1, "done mask after abort");
    ql_active = '0;
    quiesce = 9'd256;
  endtask

  // The output registers the hold, so a header of the held queue can still be granted
  // in the first held cycle, and its queue shows active from the second. The swap must
  // wait for it.
  task automatic test_late_busy();
    int swap_cycle;
    int busy_end;
    $display("test: grant in the first held cycle");
    clear_trace();
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "port 1");
    wr(RCF_CMD, remap(5, 5), 4'hF, OKAY, "class 1 level 2 at port 1");
    while (!rcf_hold_q[1]) tick();
    tick();
    ql_active[1*12+5] = 1'b1;
    tick(3);
    ql_active[1*12+5] = 1'b0;
    busy_end = cycle;
    swap_cycle = -1;
    while (rcf_busy_q) begin
      if (rcf_map_wr_valid_q && swap_cycle < 0) swap_cycle = cycle;
      tick();
    end
    tick(2);
    check(swaps.size() == 1 && swap_cycle > busy_end, $sformatf(
          "swap after the late busy: swap in cycle %0d, busy until %0d", swap_cycle, busy_end));
    check(held_time(1) == 7, $sformatf("held %0d cycles, expected 7", held_time(1)));
    check(dones == 1 && aborts == 0, "done after the late busy");
  endtask

  // A packet granted in the first held cycle stays active for active_cycles from the
  // second. The swap needs the wait plus two within the bound, and an abort comes at
  // the bound less one, so the output's held time never passes the bound.
  task automatic test_bound_edge(int bound, int active_cycles, bit expect_done, int expect_held);
    $display("test: bound %0d, level active for %0d cycles from the second held cycle", bound,
             active_cycles);
    clear_trace();
    quiesce = 9'(bound);
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "port 1");
    wr(RCF_CMD, remap(5, 5), 4'hF, OKAY, "class 1 level 2 at port 1");
    while (!rcf_hold_q[1]) tick();
    tick();
    ql_active[1*12+5] = 1'b1;
    tick(active_cycles);
    ql_active[1*12+5] = 1'b0;
    wait_idle();
    tick(2);
    check(held_time(1) == expect_held, $sformatf(
          "bound %0d: held %0d cycles, expected %0d", bound, held_time(1), expect_held));
    check(expect_done ? (dones == 1 && aborts == 0 && swaps.size() == 1) :
              (dones == 0 && aborts == 1 && swaps.size() == 0), $sformatf(
          "bound %0d: %0d done, %0d aborted, %0d swaps", bound, dones, aborts, swaps.size()));
    quiesce = 9'd256;
  endtask

  // A bound written below the wait so far ends the hold in the first cycle in which the
  // new bound is seen, so the port is held for that wait plus one.
  task automatic test_bound_lowered();
    $display("test: bound lowered below the wait");
    clear_trace();
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "port 1");
    ql_active[1*12+5] = 1'b1;
    wr(RCF_CMD, remap(5, 5), 4'hF, OKAY, "class 1 level 2 at port 1");
    while (!rcf_hold_q[1]) tick();
    tick(19);
    quiesce = 9'd10;
    wait_idle();
    tick(2);
    check(held_time(1) == 21, $sformatf("held %0d cycles, expected 21", held_time(1)));
    check(aborts == 1 && dones == 0 && swaps.size() == 0, "aborted when the bound fell");
    rd_expect(RCF_STATUS, status(0, ABORT, 1), "ABORT names port 1");
    ql_active = '0;
    quiesce = 9'd256;
  endtask

  task automatic test_epoch_seen();
    $display("test: epoch-seen flags");
    row_valid = 4'b0100;
    row_head = 4'b0100;
    row_epoch = 4'b0100;
    tick();
    row_valid = '0;
    tick(2);
    rd_expect(EPOCH_SEEN, 2, "epoch 1 seen");
    row_valid = 4'b1000;
    row_head = 4'b0000;
    row_epoch = 4'b0000;
    tick(3);
    row_valid = '0;
    rd_expect(EPOCH_SEEN, 2, "a body flit sets nothing");
    wr(EPOCH_SEEN, 32'h2, 4'hE, OKAY, "clear without byte 0");
    rd_expect(EPOCH_SEEN, 2, "kept");
    wr(EPOCH_SEEN, 32'h2, 4'h1, OKAY, "clear epoch 1");
    rd_expect(EPOCH_SEEN, 0, "cleared");
    // a header two cycles before the clear takes effect keeps the flag set
    row_valid = 4'b0001;
    row_head = 4'b0001;
    tick();
    row_valid = '0;
    wr(EPOCH_SEEN, 32'h3, 4'hF, OKAY, "clear as the header lands");
    tick(2);
    rd_expect(EPOCH_SEEN, 1, "epoch 0 set by the header");
    wr(EPOCH_SEEN, 32'h3, 4'hF, OKAY, "clear both");
    rd_expect(EPOCH_SEEN, 0, "both clear");
  endtask

  task automatic test_port_status();
    $display("test: PORT_RCF");
    fence = 12'b000_000_101_000;
    fence_vc = '0;
    fence_vc[(1*3+2)*4+:4] = 4'd9;
    idle = 4'b0010;
    rsv_seen = '0;
    rsv_seen[1*12+:12] = 12'hA5A;
    // the map uses VCs outside 27:16, but with the link down bit 28 reads 0
    rd_expect(16'h1000 + 16'h20 + 16'h14, 32'h0A5A_9000 | 32'h5 | 32'h8, "PORT_RCF of port 1");
    rd_expect(16'h1000 + 16'h14, 32'h0, "PORT_RCF of port 0");
    fence = '0;
    idle = '0;
    rsv_seen = '1;
  endtask

  // one credit message on the pins of port p, in the current cycle
  task automatic credit(int p);
    crd_valid[p] = 1'b1;
    tick();
    crd_valid[p] = 1'b0;
  endtask

  // PORT_RCF bits 29:28 of port p as read in the current cycle
  task automatic peer_read(int p, output bit [1:0] bits);
    bit [31:0] data;
    bit hit;
    rd(16'h1000 + 16'(p) * 16'h20 + 16'h14, data, hit);
    bits = data[29:28];
  endtask

  // Called in cycle t + 1 after the first message in cycle t: bits 29:28 of port p read 0
  // up to t + 17 and expect_bits in t + 18, which is the current cycle on return.
  task automatic peer_grace(int p, bit [1:0] expect_bits, string what);
    bit [1:0] bits;
    for (int k = 1; k <= 17; k++) begin
      peer_read(p, bits);
      check(bits == 2'b00, $sformatf("%s: bits 29:28 read %b in cycle t + %0d", what, bits, k));
      tick();
    end
    peer_read(p, bits);
    check(bits == expect_bits, $sformatf("%s: bits 29:28 read %b in cycle t + 18, expected %b",
                                         what, bits, expect_bits));
  endtask

  // An advertisement of this router's input: reserved messages for the VCs of rsv_set in
  // consecutive cycles from cycle t, then the shared one. out_rsv_seen_q shows each
  // reserved message two cycles after it is on the pins. Returns two cycles after the
  // last message.
  task automatic advertise(int p, bit [11:0] rsv_set);
    bit [11:0] shown = '0;
    bit [11:0] pending[$];
    for (int v = 0; v <= VCS; v++) begin
      bit [11:0] now_msg = '0;
      if (v < VCS && !rsv_set[v]) continue;
      if (v < VCS) now_msg[v] = 1'b1;
      crd_valid[p] = 1'b1;
      pending.push_back(now_msg);
      if (pending.size() > 2) shown |= pending.pop_front();
      rsv_seen[p*12+:12] = shown;
      tick();
    end
    crd_valid[p] = 1'b0;
    while (pending.size() > 0) begin
      shown |= pending.pop_front();
      rsv_seen[p*12+:12] = shown;
      if (pending.size() > 0) tick();
    end
  endtask

  task automatic test_peer_bits();
    bit [1:0] bits;
    $display("test: peer reserved space, bits 28 and 29, the grace and the interrupt");
    clear_trace();
    rsv_seen = '0;
    link_up[1] = 1'b1;
    tick(30);
    peer_read(1, bits);
    check(bits == 2'b00 && peer_irqs == 0, "link up, no message yet, no grace");

    // a peer that reserves nothing sends only a shared message
    credit(1);
    peer_grace(1, 2'b10, "shared message alone");
    tick(2);
    check(peer_irqs == 1, $sformatf("one interrupt for bit 29, saw %0d", peer_irqs));
    tick(10);
    check(peer_irqs == 1, "no second interrupt while the bit stays");

    // A reserved message for a VC that the map uses alone. Bit 29 falls and bit 28 rises
    // in the same cycle, and the rise of bit 28 alone raises the interrupt.
    rsv_seen[1*12+:12] = 12'h001;
    peer_read(1, bits);
    check(bits == 2'b01, $sformatf("bit 28 with one VC advertised, read %b", bits));
    tick(2);
    check(peer_irqs == 2, $sformatf("interrupt for bit 28, saw %0d", peer_irqs));

    // The link falls in cycle f with the miss live. The bits still read 1 in f and 0 from
    // f + 1, and a message in f starts no grace.
    link_up[1] = 1'b0;
    crd_valid[1] = 1'b1;
    peer_read(1, bits);
    check(bits == 2'b01, "bit 28 still reads 1 in the first cycle of the fall");
    tick();
    crd_valid[1] = 1'b0;
    peer_read(1, bits);
    check(bits == 2'b00, "bits clear in the cycle after the fall");
    tick();
    rsv_seen = '0;
    tick(2);
    link_up[1] = 1'b1;
    tick(30);
    peer_read(1, bits);
    check(bits == 2'b00, "message in the fall cycle ignored");
    check(peer_irqs == 2, $sformatf("no interrupt from it, saw %0d", peer_irqs));
    link_up[1] = 1'b0;
    tick(3);

    // a whole advertisement of this router's input raises nothing
    link_up[3] = 1'b1;
    tick(5);
    advertise(3, 12'hFFF);
    for (int k = 0; k < 40; k++) begin
      peer_read(3, bits);
      check(bits == 2'b00, $sformatf("whole advertisement: bits read %b", bits));
      tick();
    end
    check(peer_irqs == 2, $sformatf("no interrupt for a whole advertisement, saw %0d", peer_irqs));
    link_up[3] = 1'b0;
    tick(2);
    rsv_seen[3*12+:12] = '0;
    tick(2);

    // Without VC 7, bit 28 rises in cycle t + 18 exactly. The 12 messages end in t + 11.
    link_up[2] = 1'b1;
    tick();
    advertise(2, 12'hF7F);
    for (int k = 13; k <= 17; k++) begin
      peer_read(2, bits);
      check(bits == 2'b00, $sformatf("VC 7 missing: bits read %b in cycle t + %0d", bits, k));
      tick();
    end
    peer_read(2, bits);
    check(bits == 2'b01, $sformatf("VC 7 missing: bits read %b in cycle t + 18", bits));
    tick(2);
    check(peer_irqs == 3, $sformatf("one interrupt for the miss, saw %0d", peer_irqs));
    link_up[2] = 1'b0;
    tick(2);
    rsv_seen[2*12+:12] = '0;
    tick(2);

    // a link that falls within the grace sets neither bit in that session
    link_up[1] = 1'b1;
    tick();
    credit(1);
    rsv_seen[1*12+:12] = 12'h001;
    tick(8);
    link_up[1] = 1'b0;
    tick(2);
    rsv_seen[1*12+:12] = '0;
    tick(3);
    link_up[1] = 1'b1;
    for (int k = 0; k < 30; k++) begin
      peer_read(1, bits);
      check(bits == 2'b00, $sformatf("fall within the grace: bits read %b", bits));
      tick();
    end
    check(peer_irqs == 3, $sformatf("no interrupt from the short session, saw %0d", peer_irqs));
    link_up = '0;
    rsv_seen = '1;
    tick(4);
  endtask

  function automatic bit [31:0] role_status(bit busy, int code, int port, int role);
    return 32'(busy) | 32'(code << 4) | 32'(port << 8) | 32'(role << 16);
  endfunction

  // one accepted role write as the port registers hand it over
  task automatic role_request(int port, int role);
    role_port  = 2'(port);
    role_role  = 2'(role);
    role_start = 1'b1;
    tick();
    role_start = 1'b0;
  endtask

  task automatic test_role_change();
    int start;
    $display("test: role change, drain, commit and refusal");
    clear_trace();
    port_busy[2] = 1'b1;
    start = cycle;
    role_request(2, 3);
    check(rcf_role_pend_q == 4'b0100 && rcf_role_busy_q, "port 2 pending from the next edge");
    rd_expect(ROLE_STATUS, role_status(1, 0, 2, 3), "busy with port and role, code kept");
    // a second request is refused by the port registers; the controller writes BUSY
    role_refused = 1'b1;
    tick();
    role_refused = 1'b0;
    rd_expect(ROLE_STATUS, role_status(1, 3, 2, 3), "BUSY, the pending change kept");
    tick(60);
    check(role_writes == 0 && rcf_role_busy_q, "no commit while the port count is busy");
    // the count clears in this cycle, the end cycle, and a refusal meets it
    port_busy[2] = 1'b0;
    role_refused = 1'b1;
    tick();
    role_refused = 1'b0;
    check(rcf_role_wr_valid_q && !rcf_role_busy_q, "commit cycle follows the end cycle");
    rd_expect(ROLE_STATUS, role_status(0, 1, 2, 3), "refusal in the end cycle keeps DONE");
    tick(3);
    check(role_writes == 1, "one role commit");
    check(rcf_role_wr_port_q == 2 && rcf_role_wr_role_q == 3, "commit names port 2, role 3");
    check(rcf_role_pend_q == 0 && !rcf_role_busy_q, "pending cleared");
    check(role_dones == 1 && role_aborts == 0, "one done event");
    rd_expect(ROLE_STATUS, role_status(0, 1, 2, 3), "DONE");

    // an idle port ends 13 cycles after the write, so the commit cycle is w + 14
    clear_trace();
    start = cycle;
    role_request(1, 2);
    tick(30);
    check(role_writes == 1, "idle port commits");
    check(role_busy_cycles == 13 && role_pend_cycles == 14, $sformatf(
          "busy %0d and pending %0d cycles for an idle port, 13 and 14 expected", role_busy_cycles,
          role_pend_cycles));
    rd_expect(ROLE_STATUS, role_status(0, 1, 1, 2), "DONE for port 1");

    // a refusal in the commit cycle after the end cycle keeps DONE
    clear_trace();
    port_busy[1] = 1'b1;
    role_request(1, 3);
    tick(20);
    port_busy[1] = 1'b0;
    tick();
    check(rcf_role_wr_valid_q, "commit cycle");
    role_refused = 1'b1;
    tick();
    role_refused = 1'b0;
    rd_expect(ROLE_STATUS, role_status(0, 1, 1, 3), "refusal in the commit cycle keeps DONE");
    check(role_writes == 1 && role_dones == 1, "the change was put in force");
    tick(3);
  endtask

  task automatic test_role_abort();
    int start;
    $display("test: role change time-out");
    clear_trace();
    wr(ROLE_TIMEOUT, 40, 4'hF, OKAY, "time-out 40");
    port_busy[3] = 1'b1;
    start = cycle;
    role_request(3, 1);
    // the end cycle is w + 40, and a refusal in it keeps ABORT
    tick(39);
    check(rcf_role_busy_q, "busy in cycle w + 40");
    role_refused = 1'b1;
    tick();
    role_refused = 1'b0;
    check(!rcf_role_busy_q, "busy clear in cycle w + 41");
    rd_expect(ROLE_STATUS, role_status(0, 2, 3, 1), "refusal in the end cycle keeps ABORT");
    tick(20);
    check(role_aborts == 1 && role_writes == 0 && role_dones == 0, "aborted without a commit");
    check(role_busy_cycles == 40 && role_pend_cycles == 40, $sformatf(
          "busy %0d and pending %0d cycles against a time-out of 40", role_busy_cycles,
          role_pend_cycles));
    rd_expect(ROLE_STATUS, role_status(0, 2, 3, 1), "ABORT");
    // a value below 32 acts as 32
    clear_trace();
    wr(ROLE_TIMEOUT, 5, 4'hF, OKAY, "time-out 5");
    role_request(3, 1);
    tick(50);
    check(role_aborts == 1 && role_busy_cycles == 32, $sformatf(
          "time-out 5 acts as 32, busy %0d cycles", role_busy_cycles));
    // a write while a change is pending applies from the next cycle
    clear_trace();
    wr(ROLE_TIMEOUT, 40, 4'hF, OKAY, "time-out 40");
    role_request(3, 1);
    tick(9);
    wr(ROLE_TIMEOUT, 60, 4'hF, OKAY, "time-out raised to 60 in cycle w + 10");
    tick(70);
    check(role_aborts == 1 && role_busy_cycles == 60, $sformatf(
          "raised time-out: busy %0d cycles, 60 expected", role_busy_cycles));
    clear_trace();
    wr(ROLE_TIMEOUT, 32'h0001_0000, 4'hF, OKAY, "time-out 65536");
    role_request(3, 1);
    tick(49);
    wr(ROLE_TIMEOUT, 40, 4'hF, OKAY, "time-out lowered to 40 in cycle w + 50");
    tick(10);
    check(role_aborts == 1 && role_busy_cycles == 51, $sformatf(
          "lowered time-out: busy %0d cycles, 51 expected (end in the cycle after the write)",
          role_busy_cycles));
    // the drain ends in the cycle of the time-out: the commit wins
    clear_trace();
    wr(ROLE_TIMEOUT, 40, 4'hF, OKAY, "time-out 40");
    role_request(3, 1);
    while (!(dut.role_timer_q == 24'd39)) tick();
    port_busy[3] = 1'b0;
    tick(4);
    check(role_writes == 1 && role_dones == 1 && role_aborts == 0, "commit wins over the time-out");
    wr(ROLE_TIMEOUT, 32'h0001_0000, 4'hF, OKAY, "ROLE_TIMEOUT back");
  endtask

  task automatic test_epoch_present();
    $display("test: EPOCH_PRESENT follows the route counts");
    epoch_busy = 2'b10;
    tick();
    rd_expect(EPOCH_PRESENT, 32'h2, "bank 1 present");
    epoch_busy = 2'b01;
    tick();
    rd_expect(EPOCH_PRESENT, 32'h1, "bank 0 present");
    epoch_busy = 2'b00;
    tick();
    rd_expect(EPOCH_PRESENT, 32'h0, "none present");
  endtask

  task automatic test_reset_in_walk();
    $display("test: reset during a hold");
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "port 1");
    ql_active[1*12+2] = 1'b1;
    wr(RCF_CMD, remap(2, 2), 4'hF, OKAY, "class 0 level 2 on port 1");
    while (!rcf_hold_q[1]) tick();
    tick(5);
    rst_n = 1'b0;
    #0.1;
    check(rcf_hold_q == 0 && !rcf_busy_q, "reset drops the hold at once");
    tick(2);
    rst_n = 1'b1;
    ql_active = '0;
    tick();
    rd_expect(RCF_STATUS, 0, "status after reset");
    rd_expect(RCF_PORTS0, 0, "ports after reset");
    wr(RCF_PORTS0, 32'h2, 4'hF, OKAY, "first write after reset");
    rd_expect(RCF_PORTS0, 32'h2, "written");
  endtask

  // A link that is still up as reset ends belongs to a session from before the reset.
  // Its credit messages start no grace and raise nothing. Once the link has fallen and
  // risen, the first message of the new session starts the grace as usual.
  task automatic test_peer_at_reset();
    bit [1:0] bits;
    $display("test: peer reserved miss and a link that stays up through reset");
    rst_n = 1'b0;
    rsv_seen = '1;
    rsv_seen[1*12+:12] = 12'h001;
    link_up = '0;
    link_up[1] = 1'b1;
    tick(3);
    clear_trace();
    rst_n = 1'b1;
    for (int k = 0; k < 10; k++) begin
      peer_read(1, bits);
      check(bits == 2'b00, $sformatf("after reset, no message: bits read %b", bits));
      tick();
    end
    credit(1);
    for (int k = 0; k < 30; k++) begin
      peer_read(1, bits);
      check(bits == 2'b00, $sformatf("old session message: bits read %b", bits));
      tick();
    end
    check(peer_irqs == 0, $sformatf("no interrupt on the old session, saw %0d", peer_irqs));

    link_up[1] = 1'b0;
    tick(4);
    link_up[1] = 1'b1;
    tick(2);
    credit(1);
    peer_grace(1, 2'b01, "first message after the link came back");
    tick(2);
    check(peer_irqs == 1, $sformatf("one interrupt after the grace, saw %0d", peer_irqs));
    link_up = '0;
    rsv_seen = '1;
    tick(4);
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    reset_all();
    test_reset_values();
    test_refusals();
    test_walk();
    test_fence_rules();
    test_abort(40, 40);
    test_abort(300, 256);
    test_abort(0, 4);
    test_late_busy();
    test_bound_edge(5, 1, 1, 5);
    test_bound_edge(6, 1, 1, 5);
    test_bound_edge(5, 2, 0, 5);
    test_bound_edge(6, 2, 1, 6);
    test_bound_edge(4, 1, 0, 4);
    test_bound_lowered();
    test_epoch_seen();
    test_port_status();
    test_peer_bits();
    test_role_change();
    test_role_abort();
    test_epoch_present();
    test_reset_in_walk();
    test_peer_at_reset();
    if (errors == 0) $display("PASS reconf");
    else $display("FAIL reconf: %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (40000) @(posedge clk);
    $display("ERROR: watchdog, no end after 40000 cycles");
    $display("FAIL reconf: watchdog");
    $finish;
  end

endmodule
