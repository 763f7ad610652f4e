// Unit testbench for rvr_ctrl, driven through the AXI4-Lite master model
module tb_ctrl #(
    parameter integer RADIX = 4,
    parameter integer BUF_FLITS = 128
);

  // Addresses, fields and reset values, typed from the interface specification rather
  // than taken from the RTL include files, so the test does not share a mistake.
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] BUILD = 16'h0004;
  localparam bit [15:0] OWN_ID = 16'h0008;
  localparam bit [15:0] HOP_LIMIT = 16'h000C;
  localparam bit [15:0] QUIESCE_BOUND = 16'h0010;
  localparam bit [15:0] CLASS_MODE = 16'h0014;
  localparam bit [15:0] CLASS_BIAS = 16'h0018;
  localparam bit [15:0] IRQ_STATUS = 16'h0020;
  localparam bit [15:0] IRQ_ENABLE = 16'h0024;
  localparam bit [15:0] ROUTE_VERSION = 16'h0028;
  localparam bit [15:0] STATS_CTRL = 16'h002C;
  localparam bit [15:0] BANK_CMD = 16'h0030;
  localparam bit [15:0] BANK_STATUS = 16'h0034;
  localparam bit [15:0] TBL_ADDR = 16'h0038;
  localparam bit [15:0] TBL_DATA0 = 16'h003C;
  localparam bit [15:0] TBL_DATA1 = 16'h0040;
  localparam bit [15:0] TBL_CMD = 16'h0044;
  localparam bit [15:0] ERR_CAPTURE = 16'h0048;
  localparam bit [15:0] EVT_BASE = 16'h0100;
  localparam bit [15:0] PORT_BASE = 16'h1000;
  localparam bit [15:0] PORT_CFG = 16'h00;
  localparam bit [15:0] PORT_RSV_VC = 16'h04;
  localparam bit [15:0] PORT_VC_MAP0 = 16'h08;
  localparam bit [15:0] PORT_VC_MAP1 = 16'h0C;
  localparam bit [15:0] PORT_STATUS = 16'h10;
  localparam bit [15:0] PORT_DS_POOL = 16'h18;
  localparam bit [15:0] LINK_EVENT0 = 16'h0050;
  localparam bit [15:0] LINK_EVENT1 = 16'h0054;
  localparam bit [15:0] CRD_EXCESS0 = 16'h0058;
  localparam bit [15:0] CRD_EXCESS1 = 16'h005C;
  localparam bit [15:0] CNT_BASE = 16'h4000;
  localparam bit [31:0] DS_POOL_RESET = 32'h0FFF_0194;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  localparam bit [31:0] ID_VALUE = 32'h5256_5231;
  localparam bit [31:0] MAP0_RESET = 32'h7654_3210;
  localparam bit [31:0] MAP1_RESET = 32'h0000_BA98;
  localparam bit [31:0] BANK_STATUS_RESET = 32'h0000_0004;
  localparam int INIT_BIT = 8;

  localparam int CMD_OPEN = 1;
  localparam int CMD_CLOSE = 2;
  localparam int CMD_COMMIT = 3;
  localparam int BANK_BIT = 4;
  localparam int TBL_WRITE = 1;
  localparam int TBL_READ = 2;

  localparam int IRQ_OVERFLOW = 0;
  localparam int IRQ_FRAMING = 1;
  localparam int IRQ_LINK = 2;
  localparam int IRQ_DONE = 4;
  localparam int IRQ_EXCESS = 5;
  localparam int IRQ_ROLE_DONE = 6;
  localparam int IRQ_ROLE_ABORT = 7;
  localparam int IRQ_PEER = 8;
  localparam bit [31:0] IRQ_ALL = 32'h1FF;

  localparam bit [3:0] EVT_DROP_OVERFLOW = 4'd2;
  localparam bit [3:0] EVT_FRAMING = 4'd10;
  localparam bit [3:0] EVT_CRD_EXCESS = 4'd14;
  localparam int CODES = 15;
  localparam int DRIVEN_CODES = 12;
  localparam int CNT_OFFSETS = 20;
  localparam int OFF_PKT_IN = 16;
  localparam int OFF_FLIT_IN = 17;
  localparam int OFF_PKT_OUT = 18;
  localparam int OFF_FLIT_OUT = 19;
  localparam int SOURCES = 4;
  localparam int EVENTS = SOURCES * RADIX;

  localparam int ROLE_LOCAL = 2;
  localparam int CFG_ENABLE = 32'h10;
  localparam int CFG_LINK_EN = 32'h20;

  localparam int INIT_CYCLES = 1024;
  localparam longint WATCHDOG_CYCLES = 64'd40_000_000;

  // design ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  wire awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  wire [15:0] awaddr, araddr;
  wire [2:0] awprot, arprot;
  wire [31:0] wdata, rdata;
  wire [3:0] wstrb;
  wire [1:0] bresp, rresp;
  wire irq_error, irq_link, irq_reconfig;
  logic [RADIX-1:0] link_up = '0;
  wire [RADIX-1:0] cfg_link_en_q;
  wire [9:0] cfg_own_group_q;
  wire [4:0] cfg_own_router_q;
  wire [RADIX*2-1:0] lnk_role_q;
  wire [3:0] cfg_hop_limit_q;
  wire [RADIX*12-1:0] cfg_rsv_vc_q;
  wire [RADIX*48-1:0] cfg_vc_map_q;
  wire [3:0] cfg_bank_state_q;
  wire [RADIX-1:0] lnk_usable_q;
  wire [RADIX-1:0] lnk_live_q;
  wire [7:0] lnk_version_q;
  wire [RADIX-1:0] lnk_off_q;
  wire [8:0] cfg_quiesce_q;
  wire [7:0] cfg_class_mode_q;
  wire [31:0] cfg_class_bias_q;
  wire [11:0] cfg_hint_age_q;
  wire cfg_hint_send_q;
  wire [29:0] cfg_occ_thresh_q;
  wire [RADIX*4-1:0] cfg_port_slot_q;
  wire [RADIX*10-1:0] cfg_ds_shared_q;
  wire [RADIX*12-1:0] cfg_ds_rsv_q;
  wire bus_wr_valid;
  wire [15:2] bus_wr_addr;
  wire [31:0] bus_wr_data;
  wire [3:0] bus_wr_strb;
  wire [15:2] bus_rd_addr;
  wire cfg_tbl_wr_valid;
  wire [1:0] cfg_tbl_wr_sel;
  wire cfg_tbl_wr_bank;
  wire [9:0] cfg_tbl_wr_index;
  wire [43:0] cfg_tbl_wr_data;
  wire cfg_tbl_rd_valid;
  wire [1:0] cfg_tbl_rd_sel;
  wire cfg_tbl_rd_bank;
  wire [9:0] cfg_tbl_rd_index;
  logic rte_tbl_rd_valid_q = 1'b0;
  logic rcf_role_done = 1'b0;
  logic rcf_role_abort = 1'b0;
  logic rcf_peer = 1'b0;

  // reconfiguration controller model for role changes: commit after a fixed drain
  localparam int ROLE_DRAIN = 14;
  logic role_busy = 1'b0;
  logic [RADIX-1:0] role_pend = '0;
  logic role_wr_valid = 1'b0;
  logic [$clog2(RADIX)-1:0] role_wr_port = '0;
  logic [1:0] role_wr_role = '0;
  wire cfg_role_start;
  wire [$clog2(RADIX)-1:0] cfg_role_port;
  wire [1:0] cfg_role_role;
  wire cfg_role_refused;
  int role_hold_drain = 0;
  int role_timer = 0;
  int role_starts = 0;
  int role_refusals = 0;
  logic [$clog2(RADIX)-1:0] role_port_held;
  logic [1:0] role_role_held;

  always @(posedge clk) begin
    role_wr_valid <= 1'b0;
    if (role_wr_valid) role_pend <= '0;
    if (cfg_role_refused) role_refusals++;
    if (cfg_role_start && !role_busy) begin
      role_starts++;
      role_busy <= 1'b1;
      role_pend <= RADIX'(1) << cfg_role_port;
      role_port_held <= cfg_role_port;
      role_role_held <= cfg_role_role;
      role_timer = 0;
    end else if (role_busy) begin
      role_timer++;
      if (role_timer >= ROLE_DRAIN && role_hold_drain == 0) begin
        role_busy <= 1'b0;
        role_wr_valid <= 1'b1;
        role_wr_port <= role_port_held;
        role_wr_role <= role_role_held;
      end
    end
  end
  logic [43:0] rte_tbl_rd_data_q = '0;
  logic rte_init_done_q = 1'b0;
  logic [RADIX-1:0] evt_valid[SOURCES];
  logic [RADIX*4-1:0] evt_code[SOURCES];
  logic [RADIX*12-1:0] vc_empty;
  logic [RADIX-1:0] in_flit_valid;
  logic [RADIX-1:0] in_flit_head;
  logic [RADIX-1:0] out_flit_valid;
  logic [RADIX-1:0] out_flit_head;
  logic [RADIX-1:0] crd_excess;

  // The reset falls before the first clock edge, so every flop sees it asynchronously.
  initial begin
    #1 rst_n = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  rvr_ctrl #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_axi_awvalid(awvalid),
      .rvr_axi_awready(awready),
      .rvr_axi_awaddr(awaddr),
      .rvr_axi_awprot(awprot),
      .rvr_axi_wvalid(wvalid),
      .rvr_axi_wready(wready),
      .rvr_axi_wdata(wdata),
      .rvr_axi_wstrb(wstrb),
      .rvr_axi_bvalid(bvalid),
      .rvr_axi_bready(bready),
      .rvr_axi_bresp(bresp),
      .rvr_axi_arvalid(arvalid),
      .rvr_axi_arready(arready),
      .rvr_axi_araddr(araddr),
      .rvr_axi_arprot(arprot),
      .rvr_axi_rvalid(rvalid),
      .rvr_axi_rready(rready),
      .rvr_axi_rdata(rdata),
      .rvr_axi_rresp(rresp),
      .rvr_irq_error(irq_error),
      .rvr_irq_link(irq_link),
      .rvr_irq_reconfig(irq_reconfig),
      .rvr_link_up(link_up),
      .cfg_link_en_q(cfg_link_en_q),
      .cfg_own_group_q(cfg_own_group_q),
      .cfg_own_router_q(cfg_own_router_q),
      .lnk_role_q(lnk_role_q),
      .cfg_hop_limit_q(cfg_hop_limit_q),
      .cfg_rsv_vc_q(cfg_rsv_vc_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .cfg_bank_state_q(cfg_bank_state_q),
      .lnk_usable_q(lnk_usable_q),
      .lnk_live_q(lnk_live_q),
      .lnk_off_q(lnk_off_q),
      .lnk_version_q(lnk_version_q),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_class_mode_q(cfg_class_mode_q),
      .cfg_class_bias_q(cfg_class_bias_q),
      .cfg_hint_age_q(cfg_hint_age_q),
      .cfg_hint_send_q(cfg_hint_send_q),
      .cfg_occ_thresh_q(cfg_occ_thresh_q),
      .cfg_port_slot_q(cfg_port_slot_q),
      .cfg_ds_shared_q(cfg_ds_shared_q),
      .cfg_ds_rsv_q(cfg_ds_rsv_q),
      .cfg_bus_wr_valid(bus_wr_valid),
      .cfg_bus_wr_addr(bus_wr_addr),
      .cfg_bus_wr_data(bus_wr_data),
      .cfg_bus_wr_strb(bus_wr_strb),
      .cfg_bus_rd_addr(bus_rd_addr),
      .rcf_wr_hit(1'b0),
      .rcf_wr_resp(2'b00),
      .rcf_rd_hit(1'b0),
      .rcf_rd_data(32'd0),
      .rcf_busy_q(1'b0),
      .rcf_map_wr_valid_q(1'b0),
      .rcf_map_wr_port_q('0),
      .rcf_map_wr_entry_q(4'd0),
      .rcf_map_wr_vc_q(4'd0),
      .rcf_irq_abort_q(1'b0),
      .rcf_irq_done_q(1'b0),
      .rcf_role_busy_q(role_busy),
      .rcf_role_pend_q(role_pend),
      .rcf_role_wr_valid_q(role_wr_valid),
      .rcf_role_wr_port_q(role_wr_port),
      .rcf_role_wr_role_q(role_wr_role),
      .cfg_role_start(cfg_role_start),
      .cfg_role_port(cfg_role_port),
      .cfg_role_role(cfg_role_role),
      .cfg_role_refused(cfg_role_refused),
      .rcf_irq_role_done_q(rcf_role_done),
      .rcf_irq_role_abort_q(rcf_role_abort),
      .rcf_irq_peer_q(rcf_peer),
      .cfg_tbl_wr_valid(cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel(cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank(cfg_tbl_wr_bank),
      .cfg_tbl_wr_index(cfg_tbl_wr_index),
      .cfg_tbl_wr_data(cfg_tbl_wr_data),
      .cfg_tbl_rd_valid(cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel(cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank(cfg_tbl_rd_bank),
      .cfg_tbl_rd_index(cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q(rte_tbl_rd_data_q),
      .rte_init_done_q(rte_init_done_q),
      .inp_ing_evt_valid_q(evt_valid[0]),
      .inp_ing_evt_code_q(evt_code[0]),
      .inp_rd_evt_valid_q(evt_valid[1]),
      .inp_rd_evt_code_q(evt_code[1]),
      .rte_evt_valid_q(evt_valid[2]),
      .rte_evt_code_q(evt_code[2]),
      .out_evt_valid_q(evt_valid[3]),
      .out_evt_code_q(evt_code[3]),
      .out_vc_empty_q(vc_empty),
      .rvr_in_flit_valid(in_flit_valid),
      .rvr_in_flit_head(in_flit_head),
      .rvr_out_flit_valid(out_flit_valid),
      .rvr_out_flit_head(out_flit_head),
      .out_crd_excess_q(crd_excess),
      .out_fence_q('0)
  );

  rvr_axil_master bfm (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr(awaddr),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .bvalid(bvalid),
      .bready(bready),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr(araddr),
      .arprot(arprot),
      .rvalid(rvalid),
      .rready(rready),
      .rdata(rdata),
      .rresp(rresp)
  );

  // bookkeeping
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_ctrl: cycle watchdog expired at %0d", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [%0d] %s", cycle, what);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit [15:0] port_addr(input int port, input bit [15:0] offset);
    return PORT_BASE + 16'(port * 32) + offset;
  endfunction

  function automatic bit [15:0] evt_addr(input int code, input bit high);
    return EVT_BASE + 16'(code * 8) + (high ? 16'd4 : 16'd0);
  endfunction

  // Every register access of the tests goes through one server process, so the master
  // model's tasks are expanded once rather than at each call site.
  typedef struct {
    bit is_write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
  } bus_request_t;

  bus_request_t bus_queue[$];
  event bus_kick;
  int bus_issued = 0;
  int bus_done = 0;
  logic [31:0] bus_rdata;
  logic [1:0] bus_resp;

  initial begin
    bus_request_t request;
    logic [31:0] data;
    logic [1:0] resp;
    forever begin
      if (bus_queue.size() == 0) @(bus_kick);
      request = bus_queue.pop_front();
      data = 32'd0;
      if (request.is_write) bfm.write(request.addr, request.data, request.strb, resp);
      else bfm.read(request.addr, data, resp);
      bus_rdata = data;
      bus_resp  = resp;
      bus_done++;
    end
  end

  task automatic bus(input bit is_write, input bit [15:0] addr, input bit [31:0] write_data,
                     input bit [3:0] strb, output logic [31:0] read_data, output logic [1:0] resp);
    int ticket;
    ticket = bus_issued;
    bus_issued = bus_issued + 1;
    bus_queue.push_back('{is_write, addr, write_data, strb});
    ->bus_kick;
    wait (bus_done > ticket);
    read_data = bus_rdata;
    resp = bus_resp;
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                    input bit [1:0] expect_resp, input string what);
    logic [31:0] unused_data;
    logic [ 1:0] resp;
    bus(1'b1, addr, data, strb, unused_data, resp);
    check(resp === expect_resp, $sformatf(
          "%s: write 0x%04h resp %b, expected %b", what, addr, resp, expect_resp));
  endtask

  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] expect_data,
                           input bit [1:0] expect_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    bus(1'b0, addr, 32'd0, 4'd0, data, resp);
    check(resp === expect_resp && data === expect_data, $sformatf(
          "%s: read 0x%04h gave %h/%b, expected %h/%b",
          what,
          addr,
          data,
          resp,
          expect_data,
          expect_resp
          ));
  endtask

  task automatic rd(input bit [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bus(1'b0, addr, 32'd0, 4'd0, data, resp);
    check(resp === OKAY, $sformatf("read 0x%04h resp %b", addr, resp));
  endtask

  // stand-in for port 0's route lookup: table store and read-back answer
  int route_latency = 3;
  int init_count = 0;
  logic [43:0] table_store[2][3][1024];
  int rd_countdown = 0;
  logic [43:0] rd_answer;
  longint last_answer_cycle = 0;
  int wr_pulses = 0;
  int rd_pulses = 0;
  logic [1:0] last_wr_sel;
  logic last_wr_bank;
  logic [9:0] last_wr_index;
  logic [43:0] last_wr_data;
  logic [1:0] last_rd_sel;
  logic last_rd_bank;
  logic [9:0] last_rd_index;
  bit wr_valid_twice = 1'b0;
  bit wr_valid_prev = 1'b0;
  logic [12:0] rd_request_log[$];

  // read requests in issue order, as {bank, sel, index}
  always @(posedge clk) begin
    if (rst_n && cfg_tbl_rd_valid)
      rd_request_log.push_back({cfg_tbl_rd_bank, cfg_tbl_rd_sel, cfg_tbl_rd_index});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= 0;
      rte_init_done_q <= 1'b0;
      rte_tbl_rd_valid_q <= 1'b0;
      rd_countdown <= 0;
    end else begin
      if (init_count < INIT_CYCLES) init_count <= init_count + 1;
      rte_init_done_q <= (init_count >= INIT_CYCLES - 1);
      rte_tbl_rd_valid_q <= 1'b0;
      if (cfg_tbl_wr_valid) begin
        table_store[cfg_tbl_wr_bank][cfg_tbl_wr_sel][cfg_tbl_wr_index] <= cfg_tbl_wr_data;
        wr_pulses <= wr_pulses + 1;
        last_wr_sel <= cfg_tbl_wr_sel;
        last_wr_bank <= cfg_tbl_wr_bank;
        last_wr_index <= cfg_tbl_wr_index;
        last_wr_data <= cfg_tbl_wr_data;
      end
      if (cfg_tbl_wr_valid && wr_valid_prev) wr_valid_twice <= 1'b1;
      wr_valid_prev <= cfg_tbl_wr_valid;
      if (cfg_tbl_rd_valid) begin
        rd_pulses <= rd_pulses + 1;
        last_rd_sel <= cfg_tbl_rd_sel;
        last_rd_bank <= cfg_tbl_rd_bank;
        last_rd_index <= cfg_tbl_rd_index;
        rd_answer <= table_store[cfg_tbl_rd_bank][cfg_tbl_rd_sel][cfg_tbl_rd_index];
        rd_countdown <= route_latency;
      end else if (rd_countdown > 1) begin
        rd_countdown <= rd_countdown - 1;
      end else if (rd_countdown == 1) begin
        rd_countdown <= 0;
        rte_tbl_rd_valid_q <= 1'b1;
        rte_tbl_rd_data_q <= rd_answer;
        last_answer_cycle <= cycle;
      end
    end
  end

  // event sources and their reference totals
  typedef enum int {
    EVT_IDLE,
    EVT_RANDOM,
    EVT_ALL_ONE_CODE,
    EVT_ERRORS
  } evt_mode_e;
  evt_mode_e evt_mode = EVT_IDLE;
  int evt_density = 90;
  int evt_random_codes = DRIVEN_CODES;
  int evt_fixed_code = 5;
  longint unsigned expected_total[CODES+1];
  longint unsigned expected_port[RADIX][CNT_OFFSETS];
  int err_port_a = 0;
  int err_port_b = 0;

  initial begin
    for (int s = 0; s < SOURCES; s++) begin
      evt_valid[s] = '0;
      evt_code[s]  = '0;
    end
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
    for (int p = 0; p < RADIX; p++) vc_empty[p*12+:12] = 12'(p * 37 + 5);
    for (int p = 0; p < RADIX; p++) for (int o = 0; o < CNT_OFFSETS; o++) expected_port[p][o] = 0;
  end

  // Events driven after one edge are sampled by the design at the next, so they
  // are counted as they are driven.
  longint driven_edges[$];

  always @(posedge clk) begin
    bit valid;
    bit [3:0] code;
    if (evt_mode == EVT_ALL_ONE_CODE) driven_edges.push_back(cycle);
    for (int s = 0; s < SOURCES; s++) begin
      for (int p = 0; p < RADIX; p++) begin
        valid = 1'b0;
        code  = 4'd0;
        case (evt_mode)
          EVT_RANDOM: begin
            valid = ($urandom_range(99) < evt_density);
            code  = 4'($urandom_range(evt_random_codes, 1));
          end
          EVT_ALL_ONE_CODE: begin
            valid = 1'b1;
            code  = 4'(evt_fixed_code);
          end
          EVT_ERRORS: begin
            valid = (s == 0) && (p == err_port_a || p == err_port_b);
            code  = (p == err_port_a) ? EVT_FRAMING : EVT_DROP_OVERFLOW;
          end
          default: ;
        endcase
        evt_valid[s][p] <= valid;
        evt_code[s][p*4+:4] <= code;
        if (valid) begin
          expected_total[code]++;
          count_port_event(p, int'(code), cycle + 1);
        end
      end
    end
  end

  // register model, written from the field lists
  function automatic bit [31:0] field_mask(input bit [15:0] addr);
    case (addr)
      OWN_ID: return 32'h001F_03FF;
      HOP_LIMIT: return 32'h0000_000F;
      QUIESCE_BOUND: return 32'h0000_01FF;
      CLASS_MODE: return 32'h0000_00FC;
      CLASS_BIAS: return 32'hFFFF_FFFF;
      IRQ_ENABLE: return 32'h0000_01FF;
      TBL_ADDR: return 32'h0013_03FF;
      TBL_DATA0: return 32'hFFFF_FFFF;
      TBL_DATA1: return 32'h0000_0FFF;
      default: begin
        case (addr[4:0])
          PORT_CFG[4:0]: return 32'h0000_0F33;
          PORT_RSV_VC[4:0]: return 32'h0000_0FFF;
          PORT_DS_POOL[4:0]: return 32'h0FFF_03FF;
          PORT_VC_MAP0[4:0]: return 32'hFFFF_FFFF;
          default: return 32'h0000_FFFF;
        endcase
      end
    endcase
  endfunction

  function automatic bit [31:0] merge(input bit [31:0] old_value, input bit [31:0] new_value,
                                      input bit [3:0] strb);
    bit [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
  endfunction

  // A map is legal when every entry names VC 0 to 11 and entries of two different
  // levels (entry = class*3 + level) never share a VC.
  function automatic bit map_legal(input bit [47:0] map);
    for (int i = 0; i < 12; i++) begin
      if (map[i*4+:4] > 4'd11) return 1'b0;
      for (int j = 0; j < 12; j++) begin
        if ((i % 3) != (j % 3) && map[i*4+:4] == map[j*4+:4]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // reset, released on a clock edge as the synchronizer does
  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // tests
  task automatic test_reset_values();
    $display("test: reset values");
    rd_expect(ID, ID_VALUE, OKAY, "ID");
    rd_expect(BUILD, 32'((RADIX & 8'hFF) | ((BUF_FLITS & 12'hFFF) << 8) | (12 << 20)), OKAY,
              "BUILD");
    rd_expect(OWN_ID, 0, OKAY, "OWN_ID");
    rd_expect(HOP_LIMIT, 5, OKAY, "HOP_LIMIT");
    rd_expect(QUIESCE_BOUND, 256, OKAY, "QUIESCE_BOUND");
    rd_expect(CLASS_MODE, 0, OKAY, "CLASS_MODE");
    rd_expect(CLASS_BIAS, 0, OKAY, "CLASS_BIAS");
    rd_expect(IRQ_STATUS, 0, OKAY, "IRQ_STATUS");
    rd_expect(IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE");
    rd_expect(ROUTE_VERSION, 0, OKAY, "ROUTE_VERSION");
    rd_expect(BANK_STATUS, BANK_STATUS_RESET | (1 << INIT_BIT), OKAY, "BANK_STATUS");
    rd_expect(TBL_ADDR, 0, OKAY, "TBL_ADDR");
    rd_expect(TBL_DATA0, 0, OKAY, "TBL_DATA0");
    rd_expect(TBL_DATA1, 0, OKAY, "TBL_DATA1");
    rd_expect(ERR_CAPTURE, 0, OKAY, "ERR_CAPTURE");
    for (int c = 1; c <= CODES; c++) begin
      rd_expect(evt_addr(c, 0), 0, OKAY, "EVT_TOTAL low");
      rd_expect(evt_addr(c, 1), 0, OKAY, "EVT_TOTAL high");
    end
    for (int p = 0; p < RADIX; p++) begin
      rd_expect(port_addr(p, PORT_CFG), 0, OKAY, "PORT_CFG");
      rd_expect(port_addr(p, PORT_RSV_VC), 32'hFFF, OKAY, "PORT_RSV_VC");
      rd_expect(port_addr(p, PORT_VC_MAP0), MAP0_RESET, OKAY, "PORT_VC_MAP0");
      rd_expect(port_addr(p, PORT_VC_MAP1), MAP1_RESET, OKAY, "PORT_VC_MAP1");
      rd_expect(port_addr(p, PORT_STATUS), {4'd0, vc_empty[p*12+:12], 16'd0}, OKAY, "PORT_STATUS");
    end
    check(cfg_link_en_q == '0, "link enables low after reset");
    check(!irq_error && !irq_link && !irq_reconfig, "interrupt lines low after reset");
  endtask

  task automatic test_before_init();
    $display("test: table commands before init_done");
    check(!rte_init_done_q, "stand-in still clearing");
    rd_expect(BANK_STATUS, BANK_STATUS_RESET, OKAY, "BANK_STATUS before init");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open bank 1 before init");
    wr(TBL_ADDR, 32'h0010_0000, 4'hF, OKAY, "TBL_ADDR bank 1");
    wr(TBL_CMD, TBL_WRITE, 4'hF, SLVERR, "table write before init");
    wr(TBL_CMD, TBL_READ, 4'hF, SLVERR, "table read before init");
    wr(port_addr(0, PORT_CFG), CFG_LINK_EN, 4'hF, OKAY, "link_en before init");
    wait_cycles(3);
    check(cfg_link_en_q[0] == 1'b0, "link enable held low before init");
    wait (rte_init_done_q);
    wait_cycles(3);
    check(cfg_link_en_q[0] == 1'b1, "link enable follows link_en after init");
    wr(port_addr(0, PORT_CFG), 0, 4'hF, OKAY, "link_en clear");
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, OKAY, "close bank 1");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "TBL_ADDR back");
    rd_expect(BANK_STATUS, BANK_STATUS_RESET | (1 << INIT_BIT), OKAY, "BANK_STATUS after init");
    check(wr_pulses == 0 && rd_pulses == 0, "no table traffic from refused commands");
  endtask

  task automatic test_rw_registers();
    bit [15:0] addrs[$];
    $display("test: read and write of every RW register");
    addrs = {
      OWN_ID,
      HOP_LIMIT,
      QUIESCE_BOUND,
      CLASS_MODE,
      CLASS_BIAS,
      IRQ_ENABLE,
      TBL_ADDR,
      TBL_DATA0,
      TBL_DATA1
    };
    for (int p = 0; p < RADIX; p++) begin
      addrs.push_back(port_addr(p, PORT_CFG));
      addrs.push_back(port_addr(p, PORT_RSV_VC));
    end
    foreach (addrs[i]) begin
      for (int k = 0; k < 3; k++) begin
        bit [31:0] value = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom;
        bit [31:0] mask = field_mask(addrs[i]);
        // keep link_en clear so the port stays writable
        if (addrs[i] >= PORT_BASE && addrs[i][4:0] == PORT_CFG[4:0]) begin
          value &= ~CFG_LINK_EN;
          mask &= ~CFG_LINK_EN;
        end
        // a write that would give class 0 a mode is refused
        if (addrs[i] == CLASS_MODE && value[1:0] != 2'd0) begin
          wr(addrs[i], value, 4'hF, SLVERR, "class 0 mode refused");
          value[1:0] = 2'd0;
        end
        wr(addrs[i], value, 4'hF, OKAY, "RW write");
        rd_expect(addrs[i], value & mask, OKAY, "RW read-back");
      end
    end
    // outputs follow the registers
    wr(OWN_ID, 32'h0015_0123, 4'hF, OKAY, "OWN_ID");
    wr(HOP_LIMIT, 32'h9, 4'hF, OKAY, "HOP_LIMIT");
    wait_cycles(1);
    check(cfg_own_group_q == 10'h123 && cfg_own_router_q == 5'h15, "own numbers output");
    check(cfg_hop_limit_q == 4'h9, "hop limit output");
    for (int p = 0; p < RADIX; p++) begin
      wr(port_addr(p, PORT_CFG), (p % 4) | 32'h300, 4'hF, OKAY, "PORT_CFG role");
      wr(port_addr(p, PORT_RSV_VC), 32'(p * 97 + 1) & 32'hFFF, 4'hF, OKAY, "PORT_RSV_VC");
    end
    wait_cycles(1);
    for (int p = 0; p < RADIX; p++) begin
      check(lnk_role_q[p*2+:2] == 2'(p % 4), $sformatf("role output of port %0d", p));
      check(cfg_rsv_vc_q[p*12+:12] == 12'(p * 97 + 1), $sformatf("rsv output of port %0d", p));
    end
    for (int p = 0; p < RADIX; p++) begin
      wr(port_addr(p, PORT_CFG), 0, 4'hF, OKAY, "PORT_CFG back to 0");
      wr(port_addr(p, PORT_RSV_VC), 32'hFFF, 4'hF, OKAY, "PORT_RSV_VC back");
    end
    wr(OWN_ID, 0, 4'hF, OKAY, "OWN_ID back");
    wr(HOP_LIMIT, 5, 4'hF, OKAY, "HOP_LIMIT back");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "TBL_ADDR back");
  endtask

  task automatic test_strobes();
    bit   [31:0] model [bit [15:0]];
    bit   [15:0] addrs [$];
    logic [31:0] value;
    logic [RADIX*12-1:0] saved_empty = vc_empty;
    $display("test: write strobes");
    // every VC empty at the next router, so class 0 entries may move
    vc_empty = '1;
    wait_cycles(1);
    addrs = {
      OWN_ID,
      QUIESCE_BOUND,
      CLASS_MODE,
      CLASS_BIAS,
      IRQ_ENABLE,
      TBL_ADDR,
      TBL_DATA0,
      TBL_DATA1,
      port_addr(RADIX - 1, PORT_RSV_VC),
      port_addr(0, PORT_VC_MAP0)
    };
    foreach (addrs[i]) begin
      rd(addrs[i], value);
      model[addrs[i]] = value;
    end
    for (int n = 0; n < 60; n++) begin
      bit [15:0] addr = addrs[$urandom_range(addrs.size()-1)];
      bit [31:0] data = $urandom;
      bit [ 3:0] strb = 4'($urandom);
      bit [31:0] next = merge(model[addr], data, strb) & field_mask(addr);
      bit [ 1:0] expect_resp = OKAY;
      if (addr == port_addr(0, PORT_VC_MAP0)) begin
        // build a legal map in the strobed bytes half of the time
        if (n % 2 == 0) begin
          data = 32'h7654_3210;
          next = merge(model[addr], data, strb);
        end
        if (!map_legal({16'h0000, MAP1_RESET[15:0], next})) expect_resp = SLVERR;
      end
      if (addr == CLASS_MODE && strb[0] && data[1:0] != 2'd0) expect_resp = SLVERR;
      wr(addr, data, strb, expect_resp, $sformatf("strobe %b", strb));
      if (expect_resp == OKAY) model[addr] = next;
      rd_expect(addr, model[addr], OKAY, $sformatf("strobe %b read-back", strb));
    end
    wr(port_addr(0, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map back");
    wr(port_addr(RADIX - 1, PORT_RSV_VC), 32'hFFF, 4'hF, OKAY, "rsv back");
    wr(IRQ_ENABLE, 0, 4'hF, OKAY, "irq enable back");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "tbl addr back");
    vc_empty = saved_empty;
  endtask

  task automatic test_illegal();
    bit [15:0] unmapped [$];
    bit [15:0] read_only[$];
    $display("test: illegal accesses");
    unmapped = {
      16'h001C,
      16'h004C,
      16'h004C,
      16'h0180,
      evt_addr(0, 0),
      evt_addr(0, 1),
      evt_addr(16, 0),
      evt_addr(31, 1),
      16'h0200,
      16'h0FFC,
      port_addr(0, 16'h14),
      port_addr(RADIX - 1, 16'h1C),
      port_addr(RADIX, PORT_CFG),
      16'h2000,
      16'hF000,
      16'hFFFC
    };
    foreach (unmapped[i]) begin
      rd_expect(unmapped[i], 0, DECERR, "unmapped read");
      wr(unmapped[i], 32'hFFFF_FFFF, 4'hF, DECERR, "unmapped write");
    end
    read_only = {
      ID,
      BUILD,
      ROUTE_VERSION,
      BANK_STATUS,
      ERR_CAPTURE,
      evt_addr(1, 0),
      evt_addr(CODES, 1),
      port_addr(0, PORT_STATUS),
      port_addr(RADIX - 1, PORT_STATUS)
    };
    foreach (read_only[i]) wr(read_only[i], 32'h5A5A_5A5A, 4'hF, DECERR, "read-only write");
    rd_expect(ID, ID_VALUE, OKAY, "ID unchanged");
    rd_expect(BANK_STATUS, BANK_STATUS_RESET | (1 << INIT_BIT), OKAY, "BANK_STATUS unchanged");
    rd_expect(ROUTE_VERSION, 0, OKAY, "ROUTE_VERSION unchanged");
    // command registers need every strobe
    for (int s = 0; s < 15; s++) begin
      wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'(s), SLVERR, "BANK_CMD partial strobes");
      wr(TBL_CMD, TBL_READ, 4'(s), SLVERR, "TBL_CMD partial strobes");
      wr(STATS_CTRL, 1, 4'(s), SLVERR, "STATS_CTRL partial strobes");
    end
    rd_expect(BANK_STATUS, BANK_STATUS_RESET | (1 << INIT_BIT), OKAY, "no partial command acted");
    // write-only registers read as zero
    rd_expect(STATS_CTRL, 0, OKAY, "STATS_CTRL read");
    rd_expect(BANK_CMD, 0, OKAY, "BANK_CMD read");
    rd_expect(TBL_CMD, 0, OKAY, "TBL_CMD read");
    // unaligned byte offsets name the same word
    wr(CLASS_BIAS + 16'd2, 32'h1122_3344, 4'hF, OKAY, "unaligned write");
    rd_expect(CLASS_BIAS + 16'd1, 32'h1122_3344, OKAY, "unaligned read");
    wr(CLASS_BIAS, 0, 4'hF, OKAY, "bias back");
  endtask

  task automatic bank_status_expect(input int state0, input int state1, input string what);
    int active = (state1 == 0) ? 1 : 0;
    rd_expect(BANK_STATUS, 32'(state0 | (state1 << 2) | (active << 4) | (1 << INIT_BIT)), OKAY,
              what);
    check(cfg_bank_state_q == 4'(state0 | (state1 << 2)), {what, ": broadcast bank state"});
  endtask

  task automatic test_banks();
    logic [31:0] version;
    $display("test: bank commands");
    rd(ROUTE_VERSION, version);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq");
    bank_status_expect(0, 1, "reset banks");
    wr(BANK_CMD, CMD_OPEN | (0 << BANK_BIT), 4'hF, SLVERR, "open active bank");
    wr(BANK_CMD, CMD_CLOSE | (0 << BANK_BIT), 4'hF, SLVERR, "close active bank");
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, SLVERR, "close standby bank");
    wr(BANK_CMD, 0, 4'hF, SLVERR, "command 0");
    bank_status_expect(0, 1, "refusals changed nothing");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open bank 1");
    bank_status_expect(0, 2, "bank 1 open");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, SLVERR, "open an open bank");
    wr(BANK_CMD, CMD_COMMIT, 4'hF, SLVERR, "commit with the other bank open");
    rd_expect(ROUTE_VERSION, version, OKAY, "refused commit leaves the version");
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, OKAY, "close bank 1");
    bank_status_expect(0, 1, "bank 1 standby");
    rd_expect(IRQ_STATUS, 0, OKAY, "no reconfiguration bit yet");
    wr(BANK_CMD, CMD_COMMIT, 4'hF, OKAY, "commit");
    bank_status_expect(1, 0, "bank 1 active");
    rd_expect(ROUTE_VERSION, (version + 1) & 32'hFF, OKAY, "commit grows the version");
    rd_expect(IRQ_STATUS, 1 << IRQ_DONE, OKAY, "commit sets reconfiguration done");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, SLVERR, "open the new active bank");
    wr(BANK_CMD, CMD_OPEN | (0 << BANK_BIT), 4'hF, OKAY, "open bank 0");
    bank_status_expect(2, 0, "bank 0 open");
    wr(BANK_CMD, CMD_CLOSE | (0 << BANK_BIT), 4'hF, OKAY, "close bank 0");
    wr(BANK_CMD, CMD_COMMIT | (1 << BANK_BIT), 4'hF, OKAY, "commit ignores the bank bit");
    bank_status_expect(0, 1, "back to bank 0 active");
    rd_expect(ROUTE_VERSION, (version + 2) & 32'hFF, OKAY, "second commit");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq");
  endtask

  task automatic table_cmd(input int bank, input int sel, input int index, input bit [43:0] data,
                           input int cmd, input bit [1:0] expect_resp, input string what);
    wr(TBL_ADDR, 32'(index | (sel << 16) | (bank << 20)), 4'hF, OKAY, {what, ": TBL_ADDR"});
    if (cmd == TBL_WRITE) begin
      wr(TBL_DATA0, data[31:0], 4'hF, OKAY, {what, ": TBL_DATA0"});
      wr(TBL_DATA1, 32'(data[43:32]), 4'hF, OKAY, {what, ": TBL_DATA1"});
    end
    wr(TBL_CMD, cmd, 4'hF, expect_resp, what);
  endtask

  task automatic test_tables();
    int pulses;
    bit [43:0] data;
    $display("test: table commands");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open bank 1");
    pulses = wr_pulses;
    table_cmd(0, 0, 5, 44'h123, TBL_WRITE, SLVERR, "write into the active bank");
    table_cmd(1, 3, 5, 44'h123, TBL_WRITE, SLVERR, "table field 3");
    table_cmd(1, 1, 32, 44'h123, TBL_WRITE, SLVERR, "router index 32");
    table_cmd(1, 2, 32, 44'h123, TBL_WRITE, SLVERR, "terminal index 32");
    table_cmd(1, 2, 1023, 44'h123, TBL_READ, SLVERR, "terminal read index 1023");
    table_cmd(0, 0, 5, 44'h123, TBL_READ, SLVERR, "read from the active bank");
    wr(TBL_CMD, 3, 4'hF, SLVERR, "table command 3");
    wr(TBL_CMD, 0, 4'hF, SLVERR, "table command 0");
    wait_cycles(2);
    check(wr_pulses == pulses, "refused table commands broadcast nothing");

    // writes: one registered pulse each, with the window's fields
    for (int n = 0; n < 12; n++) begin
      int sel = n % 3;
      int index = (sel == 0) ? ((n == 0) ? 1023 : $urandom_range(
          1023
      )) : ((n < 3) ? 31 : $urandom_range(
          31
      ));
      data   = {12'($urandom), 32'($urandom)};
      pulses = wr_pulses;
      table_cmd(1, sel, index, data, TBL_WRITE, OKAY, "table write");
      wait_cycles(1);
      check(wr_pulses == pulses + 1, "one broadcast per write");
      check(
          last_wr_sel == 2'(sel) && last_wr_bank == 1'b1 && last_wr_index == 10'(index) &&
            last_wr_data == data,
          $sformatf("broadcast fields of write %0d", n));
      // read it back through the stand-in
      wr(TBL_DATA0, 0, 4'hF, OKAY, "clear TBL_DATA0");
      wr(TBL_DATA1, 0, 4'hF, OKAY, "clear TBL_DATA1");
      route_latency = (n % 4 == 0) ? 25 : 3;
      wr(TBL_CMD, TBL_READ, 4'hF, OKAY, "table read");
      check(cycle >= last_answer_cycle + 2, "TBL_CMD read response after the answer");
      check(last_rd_sel == 2'(sel) && last_rd_bank == 1'b1 && last_rd_index == 10'(index),
            "read request fields");
      rd_expect(TBL_DATA0, data[31:0], OKAY, "TBL_DATA0 after read");
      rd_expect(TBL_DATA1, 32'(data[43:32]), OKAY, "TBL_DATA1 after read");
    end
    route_latency = 3;
    check(!wr_valid_twice, "write broadcast lasts one cycle");
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, OKAY, "close bank 1");
    table_cmd(1, 0, 7, 44'h0, TBL_READ, SLVERR, "read from a standby bank");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "TBL_ADDR back");
  endtask

  // Each TBL_CMD read follows its TBL_ADDR write in the next bus cycle, so the request
  // fields must be taken from the window in the same cycle as the command.
  task automatic test_table_reads_back_to_back();
    int index[4];
    int sel  [4];
    $display("test: back-to-back table reads");
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open bank 1");
    wr(TBL_ADDR, 32'd0, 4'hF, OKAY, "window at index 0");
    index = '{17, 3, 900, 29};
    sel   = '{0, 1, 0, 2};
    rd_request_log.delete();
    foreach (index[n]) begin
      bfm.batch_waddr.push_back(TBL_ADDR);
      bfm.batch_wdata.push_back(32'(index[n] | (sel[n] << 16) | (1 << 20)));
      bfm.batch_wstrb.push_back(4'hF);
      bfm.batch_waddr.push_back(TBL_CMD);
      bfm.batch_wdata.push_back(32'(TBL_READ));
      bfm.batch_wstrb.push_back(4'hF);
    end
    bfm.run_write_batch();
    check(!bfm.aborted && !bfm.timed_out, "back-to-back read batch completes");
    foreach (bfm.batch_bresp[i]) check(bfm.batch_bresp[i] == OKAY, "back-to-back read response");
    wait_cycles(2);
    check(rd_request_log.size() == 4, $sformatf(
          "one read request per command, %0d seen", rd_request_log.size()));
    foreach (rd_request_log[n]) begin
      logic [12:0] window;
      if (n >= 4) break;
      window = {1'b1, 2'(sel[n]), 10'(index[n])};
      check(rd_request_log[n] == window, $sformatf(
            "read request %0d fields %h, window %h", n, rd_request_log[n], window));
    end
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, OKAY, "close bank 1");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "TBL_ADDR back");
  endtask

  task automatic test_vc_map();
    logic [RADIX*12-1:0] saved_empty = vc_empty;
    $display("test: VC map legality");
    // a class 0 entry leaves its VC only when the next router holds nothing on it
    vc_empty[(1%RADIX)*12+:12] = 12'hFFE;
    wait_cycles(1);
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_3211, 4'hF, SLVERR,
       "class 0 level 0 leaves VC 0 with VC 0 not empty");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_0210, 4'hF, OKAY,
       "class 1 level 0 may move with VC 0 not empty");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back");
    vc_empty = '1;
    wait_cycles(1);
    // The link layer takes the link down at its own pace after link_en falls. While it
    // is up, a class 0 entry stays, even with every VC empty at the next router.
    link_up[1%RADIX] <= 1'b1;
    wait_cycles(2);
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_3213, 4'hF, SLVERR,
       "class 0 level 0 moves with the link up");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_0210, 4'hF, OKAY,
       "class 1 level 0 may move with the link up");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back, link up");
    link_up[1%RADIX] <= 1'b0;
    wait_cycles(2);
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_3213, 4'hF, OKAY,
       "class 0 level 0 moves with the link down");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back, link down");
    // all classes of one level on one VC is legal
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_0210, 4'hF, OKAY, "classes 0 and 1 share VC 0");
    rd_expect(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_0210, OKAY, "shared level 0 stored");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_3200, 4'hF, SLVERR,
       "levels 0 and 1 share VC 0");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_321C, 4'hF, SLVERR, "VC 12");
    wr(port_addr(1 % RADIX, PORT_VC_MAP1), 32'h0000_FA98, 4'hF, SLVERR, "VC 15 in map1");
    wr(port_addr(1 % RADIX, PORT_VC_MAP1), 32'h0000_BA91, 4'hF, SLVERR, "entry 8 on level-1 VC 1");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h0000_0000, 4'h2, SLVERR,
       "strobed byte makes levels meet");
    rd_expect(port_addr(1 % RADIX, PORT_VC_MAP0), 32'h7654_0210, OKAY, "refusals kept the map");
    wr(port_addr(1 % RADIX, PORT_VC_MAP1), 32'hFFFF_BA95, 4'hF, OKAY,
       "entry 8 joins level-2 VC 5, unused bits ignored");
    rd_expect(port_addr(1 % RADIX, PORT_VC_MAP1), 32'h0000_BA95, OKAY, "map1 stored");
    wait_cycles(1);
    check(cfg_vc_map_q[(1%RADIX)*48+:48] == 48'hBA95_7654_0210, "map output");
    // random maps against the reference rule
    for (int n = 0; n < 40; n++) begin
      logic [31:0] before0, before1;
      bit [31:0] data0 = $urandom;
      bit legal;
      rd(port_addr(2 % RADIX, PORT_VC_MAP0), before0);
      rd(port_addr(2 % RADIX, PORT_VC_MAP1), before1);
      for (int i = 0; i < 8; i++) begin
        if ($urandom_range(3) != 0) data0[i*4+:4] = 4'(i + 4 * $urandom_range(2)) % 12;
      end
      legal = map_legal({before1[15:0], data0});
      wr(port_addr(2 % RADIX, PORT_VC_MAP0), data0, 4'hF, legal ? OKAY : SLVERR, "random map");
      rd_expect(port_addr(2 % RADIX, PORT_VC_MAP0), legal ? data0 : before0, OKAY,
                "random map stored");
    end
    // a map may use only VCs that the next router reserves (PORT_DS_POOL)
    wr(port_addr(3 % RADIX, PORT_DS_POOL), 32'h0FDF_0194, 4'hF, OKAY, "next router drops VC 5");
    wr(port_addr(3 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, SLVERR, "map keeps VC 5");
    wr(port_addr(3 % RADIX, PORT_VC_MAP0), 32'h7624_3210, 4'hF, OKAY, "entry 5 onto VC 2");
    wr(port_addr(3 % RADIX, PORT_VC_MAP0), 32'h7654_3210, 4'hF, SLVERR, "entry 5 back onto VC 5");
    wr(port_addr(3 % RADIX, PORT_VC_MAP1), 32'h0000_BA95, 4'hF, SLVERR, "entry 8 onto VC 5");
    rd_expect(port_addr(3 % RADIX, PORT_VC_MAP0), 32'h7624_3210, OKAY, "map kept");
    wr(port_addr(3 % RADIX, PORT_DS_POOL), DS_POOL_RESET, 4'hF, OKAY, "pool back");
    wr(port_addr(3 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back at port 3");
    // refused while link_en is set
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back");
    wr(port_addr(1 % RADIX, PORT_VC_MAP1), MAP1_RESET, 4'hF, OKAY, "map1 back");
    wr(port_addr(2 % RADIX, PORT_VC_MAP1), MAP1_RESET, 4'hF, OKAY, "map1 back");
    wr(port_addr(2 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, OKAY, "map0 back");
    wr(port_addr(1 % RADIX, PORT_CFG), CFG_LINK_EN, 4'hF, OKAY, "link_en set");
    wr(port_addr(1 % RADIX, PORT_VC_MAP0), MAP0_RESET, 4'hF, SLVERR, "map0 with link_en");
    wr(port_addr(1 % RADIX, PORT_VC_MAP1), MAP1_RESET, 4'hF, SLVERR, "map1 with link_en");
    wr(port_addr(1 % RADIX, PORT_RSV_VC), 32'h00F, 4'hF, SLVERR, "rsv with link_en");
    rd_expect(port_addr(1 % RADIX, PORT_RSV_VC), 32'hFFF, OKAY, "rsv kept");
    wr(port_addr(1 % RADIX, PORT_CFG), 32'h0000_0312, 4'hF, OKAY, "PORT_CFG writable with link_en");
    wr(port_addr(1 % RADIX, PORT_CFG), 0, 4'hF, OKAY, "link_en clear");
    wr(port_addr(1 % RADIX, PORT_RSV_VC), 32'h00F, 4'hF, OKAY, "rsv without link_en");
    wr(port_addr(1 % RADIX, PORT_RSV_VC), 32'hFFF, 4'hF, OKAY, "rsv back");
    vc_empty = saved_empty;
  endtask

  task automatic read_total(input int code, output longint unsigned value);
    logic [31:0] low, high;
    rd(evt_addr(code, 0), low);
    rd(evt_addr(code, 1), high);
    value = {high, low};
  endtask

  task automatic test_totals();
    longint unsigned value;
    $display("test: event totals");
    wr(STATS_CTRL, 1, 4'hF, OKAY, "clear totals");
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
    evt_density = 95;
    evt_mode <= EVT_RANDOM;
    wait_cycles(3000);
    evt_mode <= EVT_ALL_ONE_CODE;
    evt_fixed_code <= 7;
    wait_cycles(500);
    evt_mode <= EVT_IDLE;
    wait_cycles(10);
    for (int c = 1; c <= CODES; c++) begin
      read_total(c, value);
      check(value == expected_total[c], $sformatf(
            "total of code %0d is %0d, expected %0d", c, value, expected_total[c]));
    end
    // clear with events stopped
    wr(STATS_CTRL, 32'h0000_0002, 4'hF, OKAY, "STATS_CTRL bit 0 clear does nothing");
    read_total(3, value);
    check(value == expected_total[3], "write of 0 to bit 0 keeps totals");
    wr(STATS_CTRL, 1, 4'hF, OKAY, "clear totals");
    for (int c = 1; c <= CODES; c++) begin
      read_total(c, value);
      check(value == 0, $sformatf("total of code %0d cleared", c));
    end
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;

    // A clear executes in the cycle after its write handshake. It loses the events of
    // that cycle and those still in the summing pipeline, and counts every later one.
    evt_fixed_code <= 4;
    evt_mode <= EVT_ALL_ONE_CODE;
    wait_cycles(20);
    begin
      longint handshake_edge;
      longint counted = 0;
      fork
        wr(STATS_CTRL, 1, 4'hF, OKAY, "clear under events");
        begin
          do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
          handshake_edge = cycle;
        end
      join
      wait_cycles(15);
      evt_mode <= EVT_IDLE;
      wait_cycles(10);
      foreach (driven_edges[i]) if (driven_edges[i] > handshake_edge) counted += EVENTS;
      read_total(4, value);
      check(value == counted, $sformatf(
            "total after a clear under events is %0d, expected %0d", value, counted));
      driven_edges.delete();
    end
    wr(STATS_CTRL, 1, 4'hF, OKAY, "clear totals");
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq after random events");
  endtask

  // Crosses the 32-bit carry of one total with every event port firing, reading pairs
  // on the way. The low word is preloaded just below the carry through a force, which
  // saves the 2^32 / (4 * RADIX) cycles it would take to get there. The preload steps
  // through eight phases so that some low-word read lands in the cycle that carries.
  task automatic test_total_carry();
    longint unsigned value;
    longint unsigned low_bound;
    longint unsigned high_bound;
    bit [31:0] preload;
    $display("test: 64-bit total across the 32-bit carry");
    for (int phase = 0; phase < 8; phase++) begin
      wr(STATS_CTRL, 1, 4'hF, OKAY, "clear totals");
      for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
      preload = 32'hFFFF_FFFF - 32'((12 + phase) * EVENTS);
      force dut.u_stats.g_code[9].sta_low_q = preload;
      wait_cycles(2);
      release dut.u_stats.g_code[9].sta_low_q;
      expected_total[9] = preload;
      evt_fixed_code <= 9;
      evt_mode <= EVT_ALL_ONE_CODE;
      for (int n = 0; n < 8; n++) begin
        low_bound = expected_total[9];
        read_total(9, value);
        high_bound = expected_total[9];
        check(value + 64'd8 * EVENTS >= low_bound && value <= high_bound, $sformatf(
              "pair read %0h outside [%0h, %0h]", value, low_bound, high_bound));
      end
      evt_mode <= EVT_IDLE;
      wait_cycles(10);
      read_total(9, value);
      check(value == expected_total[9] && value > 64'h1_0000_0000, $sformatf(
            "total %0h after the carry, expected %0h", value, expected_total[9]));
    end
    // a clear also zeroes the latched high word
    rd_expect(evt_addr(9, 1), 32'd1, OKAY, "high word latched by the last low read");
    wr(STATS_CTRL, 1, 4'hF, OKAY, "clear totals");
    rd_expect(evt_addr(9, 1), 32'd0, OKAY, "latched high word cleared");
    for (int c = 0; c <= CODES; c++) expected_total[c] = 0;
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    $display("test: interrupts, W1C and error capture");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
    rd_expect(IRQ_STATUS, 0, OKAY, "status clear");
    rd_expect(ERR_CAPTURE, 0, OKAY, "capture clear");
    // two errors in one cycle: the lower port is captured
    err_port_a <= RADIX - 1;
    err_port_b <= 1;
    evt_mode   <= EVT_ERRORS;
    @(posedge clk);
    evt_mode <= EVT_IDLE;
    wait_cycles(5);
    rd_expect(IRQ_STATUS, 32'h3, OKAY, "overflow and framing set");
    rd_expect(ERR_CAPTURE, 32'h8000_0000 | (2 << 8) | 1, OKAY, "lowest port captured");
    check(!irq_error, "error line masked");
    wr(IRQ_ENABLE, 32'h1, 4'hF, OKAY, "enable overflow");
    wait_cycles(2);
    check(irq_error && !irq_link && !irq_reconfig, "error line with overflow enabled");
    // a later error does not move the capture
    err_port_a <= 0;
    err_port_b <= 0;
    evt_mode   <= EVT_ERRORS;
    @(posedge clk);
    evt_mode <= EVT_IDLE;
    wait_cycles(5);
    rd_expect(ERR_CAPTURE, 32'h8000_0000 | (2 << 8) | 1, OKAY, "capture holds the first");
    wr(IRQ_STATUS, 32'h1, 4'h2, OKAY, "W1C without the strobe of byte 0");
    rd_expect(IRQ_STATUS, 32'h3, OKAY, "nothing cleared");
    wr(IRQ_STATUS, 32'h1, 4'hF, OKAY, "clear overflow");
    rd_expect(IRQ_STATUS, 32'h2, OKAY, "framing left");
    wait_cycles(2);
    check(!irq_error, "error line drops with overflow cleared");
    rd_expect(ERR_CAPTURE, 32'h8000_0000 | (2 << 8) | 1, OKAY, "capture held while framing set");
    wr(IRQ_STATUS, 32'h2, 4'hF, OKAY, "clear framing");
    rd_expect(ERR_CAPTURE, 0, OKAY, "capture cleared with both bits");
    // a framing error alone
    err_port_a <= RADIX - 1;
    err_port_b <= RADIX - 1;
    evt_mode   <= EVT_ERRORS;
    @(posedge clk);
    evt_mode <= EVT_IDLE;
    wait_cycles(5);
    rd_expect(ERR_CAPTURE, 32'h8000_0000 | (10 << 8) | (RADIX - 1), OKAY, "framing captured");
    wr(IRQ_STATUS, 32'h3, 4'hF, OKAY, "clear errors");

    // event wins against a clearing write: errors every cycle across the write
    err_port_a <= 0;
    err_port_b <= 0;
    evt_mode   <= EVT_ERRORS;
    wait_cycles(3);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear during events");
    evt_mode <= EVT_IDLE;
    wait_cycles(5);
    rd_expect(IRQ_STATUS, 32'h2, OKAY, "framing bit stays set");
    wr(IRQ_STATUS, 32'h2, 4'hF, OKAY, "clear after events");
    rd_expect(IRQ_STATUS, 32'h0, OKAY, "clear");

    // A write executes in the cycle after its address and data handshakes, so a link
    // change driven from that handshake edge meets the clearing write in one cycle.
    for (int offset = 0; offset < 4; offset++) begin
      fork
        wr(IRQ_STATUS, 1 << IRQ_LINK, 4'hF, OKAY, "clear link while it changes");
        begin
          do @(posedge clk); while (!(awvalid && awready));
          repeat (offset) @(posedge clk);
          link_up[RADIX-1] <= ~link_up[RADIX-1];
        end
      join
      wait_cycles(3);
      rd_expect(IRQ_STATUS, 1 << IRQ_LINK, OKAY, $sformatf(
                "link change %0d cycles after the write handshake", offset));
      wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
    end

    // link change, also on a disabled port, with the line enabled
    wr(IRQ_ENABLE, 32'h1F, 4'hF, OKAY, "enable all");
    link_up[RADIX-1] <= 1'b1;
    wait_cycles(3);
    rd_expect(IRQ_STATUS, 1 << IRQ_LINK, OKAY, "link change");
    check(irq_link && !irq_error && !irq_reconfig, "link line");
    wr(IRQ_STATUS, 1 << IRQ_LINK, 4'hF, OKAY, "clear link");
    wait_cycles(2);
    check(!irq_link, "link line drops");
    link_up[RADIX-1] <= 1'b0;
    wait_cycles(3);
    check(irq_link, "link down sets it again");
    wr(IRQ_ENABLE, 32'h0, 4'hF, OKAY, "disable all");
    wait_cycles(2);
    check(!irq_link, "line masked by enable");
    rd_expect(IRQ_STATUS, 1 << IRQ_LINK, OKAY, "status kept while masked");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
    // reconfiguration line on a commit
    wr(IRQ_ENABLE, 1 << IRQ_DONE, 4'hF, OKAY, "enable done");
    wr(BANK_CMD, CMD_COMMIT, 4'hF, OKAY, "commit");
    wait_cycles(2);
    check(irq_reconfig && !irq_link && !irq_error, "reconfiguration line");
    wr(IRQ_STATUS, 1 << IRQ_DONE, 4'hF, OKAY, "clear done");
    wr(BANK_CMD, CMD_COMMIT, 4'hF, OKAY, "commit back to bank 0");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
    // role change events go to the reconfiguration line, the peer miss to the link line
    wr(IRQ_ENABLE, (1 << IRQ_ROLE_DONE) | (1 << IRQ_ROLE_ABORT) | (1 << IRQ_PEER), 4'hF, OKAY,
       "enable role and peer bits");
    rcf_role_done <= 1'b1;
    @(posedge clk);
    rcf_role_done <= 1'b0;
    wait_cycles(2);
    check(irq_reconfig && !irq_link && !irq_error, "role done on the reconfiguration line");
    rd_expect(IRQ_STATUS, 1 << IRQ_ROLE_DONE, OKAY, "bit 6");
    wr(IRQ_STATUS, 1 << IRQ_ROLE_DONE, 4'hF, OKAY, "clear bit 6");
    rcf_role_abort <= 1'b1;
    @(posedge clk);
    rcf_role_abort <= 1'b0;
    wait_cycles(2);
    check(irq_reconfig && !irq_link, "role abort on the reconfiguration line");
    rd_expect(IRQ_STATUS, 1 << IRQ_ROLE_ABORT, OKAY, "bit 7");
    wr(IRQ_STATUS, 1 << IRQ_ROLE_ABORT, 4'hF, OKAY, "clear bit 7");
    rcf_peer <= 1'b1;
    @(posedge clk);
    rcf_peer <= 1'b0;
    wait_cycles(2);
    check(irq_link && !irq_reconfig && !irq_error, "peer miss on the link line");
    rd_expect(IRQ_STATUS, 1 << IRQ_PEER, OKAY, "bit 8");
    rd_expect(ERR_CAPTURE, 0, OKAY, "peer miss is not captured");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear");
    wait_cycles(2);
    check(!irq_link && !irq_reconfig, "lines drop after the clear");
    wr(IRQ_ENABLE, 0, 4'hF, OKAY, "disable");
    rd(IRQ_STATUS, value);
    check(value == 0, "status clear at the end");
  endtask

  // usable mask from the rule in the specification
  function automatic bit [RADIX-1:0] usable_model(
      input bit [RADIX-1:0] enable, input bit [RADIX*2-1:0] role, input bit [RADIX-1:0] up);
    bit [RADIX-1:0] mask;
    for (int p = 0; p < RADIX; p++) mask[p] = enable[p] && role[p*2+:2] != 2'd0 && up[p];
    return mask;
  endfunction

  task automatic test_role_change();
    logic [31:0] version0, value;
    int p = 2 % RADIX;
    int q = 3 % RADIX;
    $display("test: role change of a usable port");
    rd(ROUTE_VERSION, version0);
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "port p local");
    wr(port_addr(q, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "port q local");
    check(role_starts == 0, "no role change while the links are down");
    link_up <= link_up | (RADIX'(1) << p) | (RADIX'(1) << q);
    wait_cycles(3);
    check(lnk_usable_q[p] && lnk_live_q[p], "port p usable and live");
    rd(ROUTE_VERSION, version0);
    // local to global: handed over, the role field keeps local
    role_hold_drain = 1;
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN, 4'hF, OKAY, "port p to global");
    check(role_starts == 1, "one role change started");
    rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, OKAY,
              "role field keeps local while pending");
    wait_cycles(2);
    check(!lnk_usable_q[p] && lnk_live_q[p] && lnk_off_q[p], "pending port: no candidate, live, off");
    check(lnk_role_q[p*2+:2] == 2'(ROLE_LOCAL), "route lookups keep the old role");
    rd(port_addr(p, PORT_STATUS), value);
    check(value[3] && !value[1], "PORT_STATUS: pending, not usable");
    rd_expect(ROUTE_VERSION, (version0 + 1) & 32'hFF, OKAY, "version steps as the port leaves");
    // second role change and a role write to the pending port are refused
    wr(port_addr(q, PORT_CFG), CFG_ENABLE | 1 | CFG_LINK_EN, 4'hF, SLVERR, "second role change");
    rd_expect(port_addr(q, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, OKAY, "q unchanged");
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | CFG_LINK_EN, 4'hF, SLVERR, "pending port to disabled");
    check(role_refusals == 2, "two refusals reported");
    // other fields of the pending port act at once
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN | 32'h500, 4'hF, OKAY,
       "slot write to the pending port");
    rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN | 32'h500, OKAY,
              "slot written, role kept");
    // a role write to a port that is not usable acts at once
    wr(port_addr(q, PORT_CFG), ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "q enable clear");
    wr(port_addr(q, PORT_CFG), 1 | CFG_LINK_EN, 4'hF, OKAY, "q to terminal, not usable");
    rd_expect(port_addr(q, PORT_CFG), 1 | CFG_LINK_EN, OKAY, "q terminal at once");
    // commit
    role_hold_drain = 0;
    while (role_busy) @(posedge clk);
    wait_cycles(3);
    rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN | 32'h500, OKAY,
              "role global after the commit");
    check(lnk_usable_q[p] && lnk_role_q[p*2+:2] == 2'd3, "port p back with its new role");
    // one step each as p leaves, as q's enable clears and as p returns with its new role
    rd_expect(ROUTE_VERSION, (version0 + 3) & 32'hFF, OKAY, "version steps as the port returns");
    check(role_starts == 1, "one role change in all");
    // the same role, or a change to disabled, is no role change
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN, 4'hF, OKAY, "same role");
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | CFG_LINK_EN, 4'hF, OKAY, "disabled at once");
    rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | CFG_LINK_EN, OKAY, "disabled");
    check(role_starts == 1, "neither starts a role change");
    link_up <= '0;
    wr(port_addr(p, PORT_CFG), 0, 4'hF, OKAY, "p off");
    wr(port_addr(q, PORT_CFG), 0, 4'hF, OKAY, "q off");
    wait_cycles(3);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq");
  endtask

  // Cycles in which the register file takes a PORT_CFG write of role_write_port, and
  // the last commit cycle of the role change model.
  int role_write_port = -1;
  longint unsigned role_cycle = 0;
  longint unsigned role_taken_cycle = 0;
  longint unsigned role_commit_cycle = 0;

  always @(posedge clk) begin
    role_cycle <= role_cycle + 1;
    if (bus_wr_valid && role_write_port >= 0 &&
        bus_wr_addr == 14'(port_addr(role_write_port, PORT_CFG) >> 2))
      role_taken_cycle <= role_cycle;
    if (role_wr_valid) role_commit_cycle <= role_cycle;
  end

  // A PORT_CFG write to the port of a role change that keeps the old role in its role
  // field, swept over the commit cycle by releasing the model's drain 0 to 11 cycles
  // after the write is issued. Taken up to and including the commit cycle it
  // is no role write: its slot is written and the role field ends at the new role.
  // Taken later it is a role write back to local and starts a second change.
  task automatic test_role_commit_write();
    int p = 1 % RADIX;
    int in_commit = 0;
    int earlier = 0;
    int later = 0;
    logic [31:0] value;
    $display("test: PORT_CFG write to the port of a role change in its commit cycle");
    wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "port p local");
    link_up <= link_up | (RADIX'(1) << p);
    wait_cycles(3);
    role_write_port = p;
    for (int delay = 0; delay < 12; delay++) begin
      int starts;
      bit [31:0] slot = 32'((delay % 15) + 1) << 8;
      role_hold_drain = 1;
      wr(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN, 4'hF, OKAY, "port p to global");
      wait_cycles(ROLE_DRAIN + 4);
      starts = role_starts;
      fork
        begin
          wait_cycles(delay);
          role_hold_drain = 0;
        end
        begin
          wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN | slot, 4'hF, OKAY,
             "write keeping the old role field");
        end
      join
      wait_cycles(4);
      if (role_taken_cycle <= role_commit_cycle) begin
        if (role_taken_cycle == role_commit_cycle) in_commit++;
        else earlier++;
        check(role_starts == starts, $sformatf("delay %0d: write at or before the commit started a change", delay));
        rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN | slot, OKAY,
                  $sformatf("delay %0d: slot written, role field at the new role", delay));
        // back to local for the next trial
        wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "port p back to local");
      end else begin
        later++;
        check(role_starts == starts + 1, $sformatf("delay %0d: write after the commit started no change", delay));
        rd_expect(port_addr(p, PORT_CFG), CFG_ENABLE | 3 | CFG_LINK_EN | slot, OKAY,
                  $sformatf("delay %0d: slot written, role field kept during the second change", delay));
      end
      while (role_busy) @(posedge clk);
      wait_cycles(4);
      rd(port_addr(p, PORT_CFG), value);
      check(value[1:0] == 2'(ROLE_LOCAL), $sformatf("delay %0d: port p local again, PORT_CFG %h", delay, value));
    end
    $display("test_role_commit_write: %0d writes before the commit cycle, %0d in it, %0d after it", earlier,
             in_commit, later);
    check(in_commit > 0 && later > 0, "the sweep reaches the commit cycle and the cycles after it");
    role_write_port = -1;
    link_up <= '0;
    wr(port_addr(p, PORT_CFG), 0, 4'hF, OKAY, "p off");
    wait_cycles(3);
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq");
  endtask

  task automatic test_link_state();
    logic [31:0] version0, version1;
    bit [RADIX-1:0] enable = '0;
    bit [RADIX*2-1:0] role = '0;
    int changes;
    bit [RADIX-1:0] prev_mask;
    $display("test: link state and route version");
    rd(ROUTE_VERSION, version0);
    // enable and role on every other port
    for (int p = 0; p < RADIX; p += 2) begin
      wr(port_addr(p, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "enable port");
      enable[p] = 1'b1;
      role[p*2+:2] = 2'(ROLE_LOCAL);
    end
    wr(port_addr(1, PORT_CFG), ROLE_LOCAL, 4'hF, OKAY, "port 1 role without enable");
    role[1*2+:2] = 2'(ROLE_LOCAL);
    wait_cycles(2);
    for (int p = 0; p < RADIX; p++)
      check(cfg_link_en_q[p] == (p % 2 == 0), $sformatf("link enable of port %0d", p));
    rd_expect(ROUTE_VERSION, version0, OKAY, "no change without links");
    link_up <= '1;
    wait_cycles(3);
    check(lnk_usable_q == usable_model(enable, role, '1), "usable mask with links up");
    for (int p = 0; p < RADIX; p++) begin
      bit use_bit = enable[p] && role[p*2+:2] != 2'd0;
      rd_expect(port_addr(p, PORT_STATUS), {
                4'd0, vc_empty[p*12+:12], 13'd0, 1'(p % 2 == 0), use_bit, 1'b1}, OKAY,
                "PORT_STATUS");
    end
    rd_expect(ROUTE_VERSION, (version0 + 1) & 32'hFF, OKAY, "one mask change");
    check(lnk_version_q == 8'(version0 + 1), "route version output");
    // role disabled and enable clear take the port out at once
    wr(port_addr(0, PORT_CFG), CFG_ENABLE | CFG_LINK_EN, 4'hF, OKAY, "role disabled");
    wait_cycles(2);
    check(!lnk_usable_q[0], "disabled role not usable");
    wr(port_addr(0, PORT_CFG), CFG_ENABLE | ROLE_LOCAL | CFG_LINK_EN, 4'hF, OKAY, "role back");
    rd_expect(ROUTE_VERSION, (version0 + 3) & 32'hFF, OKAY, "two more changes");
    // link toggling every cycle across a commit: the commit lands on a change cycle
    rd(ROUTE_VERSION, version1);
    changes   = 0;
    prev_mask = usable_model(enable, role, link_up);
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          bit [RADIX-1:0] next_up = link_up;
          next_up[0] = ~next_up[0];
          link_up <= next_up;
          if (usable_model(enable, role, next_up) != prev_mask) changes++;
          prev_mask = usable_model(enable, role, next_up);
          @(posedge clk);
        end
      end
      begin
        wait_cycles(10);
        wr(BANK_CMD, CMD_COMMIT, 4'hF, OKAY, "commit during mask changes");
      end
    join
    wait_cycles(3);
    rd_expect(ROUTE_VERSION, (version1 + changes) & 32'hFF, OKAY,
              "commit in a change cycle counts once");
    wr(BANK_CMD, CMD_COMMIT, 4'hF, OKAY, "commit back");
    rd_expect(ROUTE_VERSION, (version1 + changes + 1) & 32'hFF, OKAY, "lone commit counts one");
    link_up <= '0;
    for (int p = 0; p < RADIX; p++) wr(port_addr(p, PORT_CFG), 0, 4'hF, OKAY, "port off");
    wr(IRQ_STATUS, IRQ_ALL, 4'hF, OKAY, "clear irq");
  endtask

  task automatic test_orders();
    longint start;
    bit [15:0] held_addrs[$];
    $display("test: handshake orders and back-to-back transfers");
    for (int order = 0; order < 3; order++) begin
      for (int gap = 0; gap < 4; gap += 3) begin
        bfm.order = bfm.order.first();
        repeat (order) bfm.order = bfm.order.next();
        bfm.channel_gap = gap;
        wr(CLASS_BIAS, 32'(order * 16 + gap + 1), 4'hF, OKAY, $sformatf(
           "order %0d gap %0d", order, gap));
        rd_expect(CLASS_BIAS, 32'(order * 16 + gap + 1), OKAY, "order read-back");
        wr(OWN_ID, 32'h0000_0FFF, 4'hF, OKAY, "order write");
        rd_expect(OWN_ID, 32'h0000_03FF, OKAY, "order read-back");
      end
    end
    bfm.order = bfm.order.first();
    bfm.channel_gap = 0;
    // response back-pressure
    bfm.bready_delay = 4;
    bfm.rready_delay = 3;
    wr(CLASS_BIAS, 32'hCAFE_F00D, 4'hF, OKAY, "slow bready");
    rd_expect(CLASS_BIAS, 32'hCAFE_F00D, OKAY, "slow rready");
    bfm.bready_delay = 0;
    bfm.rready_delay = 0;
    // back-to-back transfers while the responses are held, so every channel fills
    held_addrs = {
      OWN_ID, HOP_LIMIT, QUIESCE_BOUND, CLASS_MODE, CLASS_BIAS, TBL_DATA0, TBL_DATA1, IRQ_ENABLE
    };
    bfm.bready_delay = 6;
    foreach (held_addrs[i]) begin
      bfm.batch_waddr.push_back(held_addrs[i]);
      bfm.batch_wdata.push_back(32'hA5C3_9E71 + 32'(i * 32'h0101_0101));
      bfm.batch_wstrb.push_back(4'hF);
    end
    bfm.run_write_batch();
    bfm.bready_delay = 0;
    check(bfm.batch_bresp.size() == held_addrs.size(), "held batch write responses");
    foreach (bfm.batch_bresp[i]) check(bfm.batch_bresp[i] == OKAY, "held batch write response");
    bfm.rready_delay = 6;
    foreach (held_addrs[i]) bfm.batch_raddr.push_back(held_addrs[i]);
    bfm.run_read_batch();
    bfm.rready_delay = 0;
    foreach (held_addrs[i]) begin
      check(bfm.batch_rresp[i] == OKAY, "held batch read response");
      check(bfm.batch_rdata[i] == ((32'hA5C3_9E71 + 32'(i * 32'h0101_0101)) & field_mask(
            held_addrs[i])), "held batch read data");
    end
    wr(IRQ_ENABLE, 0, 4'hF, OKAY, "irq enable back");
    wr(OWN_ID, 0, 4'hF, OKAY, "own id back");
    wr(HOP_LIMIT, 5, 4'hF, OKAY, "hop limit back");
    wr(QUIESCE_BOUND, 256, 4'hF, OKAY, "quiesce back");
    wr(CLASS_MODE, 0, 4'hF, OKAY, "class mode back");

    // back-to-back writes to the bias register and the port registers
    for (int n = 0; n < 32; n++) begin
      bfm.batch_waddr.push_back((n % 2 == 0) ? CLASS_BIAS : port_addr(n % RADIX, PORT_RSV_VC));
      bfm.batch_wdata.push_back(32'(n));
      bfm.batch_wstrb.push_back(4'hF);
    end
    start = cycle;
    bfm.run_write_batch();
    check(cycle - start <= 32 + 6, $sformatf("32 writes took %0d cycles", cycle - start));
    foreach (bfm.batch_bresp[i]) check(bfm.batch_bresp[i] == OKAY, "batch write response");
    rd_expect(CLASS_BIAS, 30, OKAY, "last batch write to bias");
    for (int n = 0; n < 32; n++) bfm.batch_raddr.push_back((n % 3 == 0) ? 16'h001C : ID);
    start = cycle;
    bfm.run_read_batch();
    check(cycle - start <= 32 + 6, $sformatf("32 reads took %0d cycles", cycle - start));
    foreach (bfm.batch_rdata[i]) begin
      check(bfm.batch_rresp[i] == ((i % 3 == 0) ? DECERR : OKAY), "batch read response");
      check(bfm.batch_rdata[i] == ((i % 3 == 0) ? 32'd0 : ID_VALUE), "batch read data");
    end
    // a read and a write to one register together: the read sees the old value
    wr(CLASS_BIAS, 32'h1111_1111, 4'hF, OKAY, "bias before");
    bfm.batch_waddr.push_back(CLASS_BIAS);
    bfm.batch_wdata.push_back(32'h2222_2222);
    bfm.batch_wstrb.push_back(4'hF);
    bfm.batch_raddr.push_back(CLASS_BIAS);
    fork
      bfm.run_write_batch();
      bfm.run_read_batch();
    join
    // Both requests are accepted on the same edge and executed in the same cycle.
    check(bfm.batch_rdata[0] == 32'h1111_1111, "read against a write returns the old value");
    rd_expect(CLASS_BIAS, 32'h2222_2222, OKAY, "the write landed");
    for (int p = 0; p < RADIX; p++) wr(port_addr(p, PORT_RSV_VC), 32'hFFF, 4'hF, OKAY, "rsv back");
    wr(CLASS_BIAS, 0, 4'hF, OKAY, "bias back");
  endtask

  task automatic test_reset_mid_transfer();
    logic [1:0] resp;
    $display("test: reset in the middle of transfers and the first access after it");
    // response held by a slow bready when reset hits
    bfm.bready_delay = 20;
    fork
      bfm.write(CLASS_BIAS, 32'h0BAD_0BAD, 4'hF, resp);
      begin
        wait_cycles(6);
        rst_n <= 1'b0;
      end
    join
    check(bfm.aborted, "write cut by reset");
    bfm.bready_delay = 0;
    wait_cycles(2);
    // first access in the first cycle after release
    rst_n <= 1'b1;
    fork
      wr(CLASS_BIAS, 32'h1234_5678, 4'hF, OKAY, "write in the first cycle after reset");
      rd_expect(HOP_LIMIT, 5, OKAY, "read in the first cycle after reset");
    join
    rd_expect(CLASS_BIAS, 32'h1234_5678, OKAY, "first write landed");
    // address accepted, data never sent before reset
    bfm.order = bfm.order.next();
    bfm.channel_gap = 50;
    fork
      bfm.write(QUIESCE_BOUND, 32'h7, 4'hF, resp);
      begin
        wait_cycles(10);
        rst_n <= 1'b0;
      end
    join
    check(bfm.aborted, "AW-only write cut by reset");
    bfm.order = bfm.order.first();
    bfm.channel_gap = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);
    rd_expect(QUIESCE_BOUND, 256, OKAY, "half write lost in reset");
    rd_expect(CLASS_BIAS, 0, OKAY, "registers back to reset values");
    // table read waiting for its answer when reset hits
    wait (rte_init_done_q);
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open bank 1");
    wr(TBL_ADDR, 32'h0010_0004, 4'hF, OKAY, "TBL_ADDR");
    route_latency = 100;
    fork
      bfm.write(TBL_CMD, TBL_READ, 4'hF, resp);
      begin
        wait_cycles(30);
        rst_n <= 1'b0;
      end
    join
    check(bfm.aborted, "table read cut by reset");
    route_latency = 3;
    wait_cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
    bank_status_expect_init_pending();
    wait (rte_init_done_q);
    wait_cycles(2);
    wr(BANK_CMD, CMD_OPEN | (1 << BANK_BIT), 4'hF, OKAY, "open after reset");
    table_cmd(1, 1, 4, 44'hABC_DEF0_1234, TBL_WRITE, OKAY, "write after reset");
    wr(TBL_CMD, TBL_READ, 4'hF, OKAY, "read after reset");
    rd_expect(TBL_DATA0, 32'hDEF0_1234, OKAY, "read-back after reset");
    wr(BANK_CMD, CMD_CLOSE | (1 << BANK_BIT), 4'hF, OKAY, "close");
    wr(TBL_ADDR, 0, 4'hF, OKAY, "TBL_ADDR back");
  endtask

  task automatic bank_status_expect_init_pending();
    rd_expect(BANK_STATUS, BANK_STATUS_RESET, OKAY, "BANK_STATUS after reset");
  endtask

  // random traffic against the register model, every order mixed
  task automatic test_random();
    bit   [31:0] model [bit [15:0]];
    bit   [15:0] addrs [$];
    logic [31:0] value;
    logic [ 1:0] resp;
    $display("test: random register traffic");
    addrs = {OWN_ID, HOP_LIMIT, QUIESCE_BOUND, CLASS_MODE, CLASS_BIAS, TBL_DATA0, TBL_DATA1};
    for (int p = 0; p < RADIX; p++) addrs.push_back(port_addr(p, PORT_RSV_VC));
    foreach (addrs[i]) begin
      rd(addrs[i], value);
      model[addrs[i]] = value;
    end
    for (int n = 0; n < 400; n++) begin
      bit [15:0] addr = addrs[$urandom_range(addrs.size()-1)];
      bfm.order = bfm.order.first();
      repeat ($urandom_range(2)) bfm.order = bfm.order.next();
      bfm.channel_gap  = $urandom_range(2);
      bfm.bready_delay = $urandom_range(2);
      bfm.rready_delay = $urandom_range(2);
      if ($urandom_range(1) == 0) begin
        bit [31:0] data = $urandom;
        bit [ 3:0] strb = 4'($urandom);
        bit [31:0] merged = merge(model[addr], data, strb);
        // a CLASS_MODE write that would set class 0 is refused and changes nothing
        bit refused = (addr == CLASS_MODE) && (merged[1:0] != 2'd0);
        bfm.write(addr, data, strb, resp);
        check(resp == (refused ? SLVERR : OKAY), "random write response");
        if (!refused) model[addr] = merged & field_mask(addr);
      end else begin
        rd_expect(addr, model[addr], OKAY, "random read");
      end
    end
    bfm.order = bfm.order.first();
    bfm.channel_gap = 0;
    bfm.bready_delay = 0;
    bfm.rready_delay = 0;
  endtask

  `include "tb_ctrl_counters.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ctrl: RADIX %0d, seed %0d", RADIX, seed);

    // access in the first cycle after the first reset
    wait_cycles(3);
    rst_n <= 1'b1;
    rd_expect(ID, ID_VALUE, OKAY, "read in the first cycle after reset");
    test_before_init();
    test_reset_values();
    test_rw_registers();
    test_strobes();
    test_illegal();
    test_banks();
    test_tables();
    test_table_reads_back_to_back();
    test_vc_map();
    test_interrupts();
    test_link_state();
    test_role_change();
    test_role_commit_write();
    test_totals();
    test_orders();
    test_random();
    test_reset_mid_transfer();
    test_total_carry();
    test_counter_map();
    test_counters_random();
    test_counters_burst();
    test_counter_read_while_counting();
    test_counter_clear_meets_events();
    test_counter_carry();
    test_ds_pool();
    test_link_events();
    test_crd_excess_irq();
    test_counter_reset_first_access();
    test_link_reset_up();

    errors += bfm.error_count;
    if (errors != 0) $fatal(1, "tb_ctrl: FAIL, %0d of %0d checks failed", errors, checks);
    $display("tb_ctrl: PASS, %0d checks", checks);
    $finish;
  end

endmodule
