// Upper tester: software sequences on the AXI4-Lite port, mirrored into the model
module rvr_upper_tester
  import rvr_tb_pkg::*;
#(
    parameter integer RADIX = 16,
    parameter integer BUF_FLITS = 128
) (
    input wire clk,
    input wire rst_n,

    output logic        awvalid,
    input  wire         awready,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  wire         wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  wire         bvalid,
    output logic        bready,
    input  wire  [ 1:0] bresp,
    output logic        arvalid,
    input  wire         arready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    input  wire         rvalid,
    output logic        rready,
    input  wire  [31:0] rdata,
    input  wire  [ 1:0] rresp
);

  rvr_axil_master #(
      .ADDR_BITS(AXI_ADDR_BITS),
      .DATA_BITS(AXI_DATA_BITS)
  ) u_master (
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

  int accesses;

  int roles_failed;

  function automatic string resp_name(logic [1:0] r);
    case (r)
      AXI_RESP_OKAY: return "OKAY";
      AXI_RESP_SLVERR: return "SLVERR";
      AXI_RESP_DECERR: return "DECERR";
      default: return $sformatf("%b", r);
    endcase
  endfunction

  // One process owns the master. Callers queue a request and wait for its
  // ticket, which keeps the inlined code of every call site small.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } request_t;

  request_t requests[$];
  int issued;
  int served;
  logic [31:0] answer_data[int];
  logic [1:0] answer_resp[int];
  bit answer_lost[int];

  initial begin
    request_t r;
    logic [31:0] data;
    logic [1:0] resp;
    forever begin
      wait (requests.size() > 0);
      r = requests.pop_front();
      data = '0;
      if (r.write) u_master.write(r.addr, r.data, r.strb, resp);
      else u_master.read(r.addr, data, resp);
      if (u_master.timed_out) tb_error($sformatf("AXI access to %h timed out", r.addr));
      answer_data[served] = data;
      answer_resp[served] = resp;
      answer_lost[served] = u_master.aborted || u_master.timed_out;
      served++;
    end
  end

  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output logic [1:0] resp, output bit lost);
    int ticket = issued++;
    requests.push_back('{write, addr, data, strb});
    wait (served > ticket);
    rdata = answer_data[ticket];
    resp  = answer_resp[ticket];
    lost  = answer_lost[ticket];
    answer_data.delete(ticket);
    answer_resp.delete(ticket);
    answer_lost.delete(ticket);
    accesses++;
  endtask

  task automatic wr_strb(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         input logic [1:0] expect_resp);
    logic [31:0] unused;
    logic [1:0] resp;
    bit lost;
    transfer(1, addr, data, strb, unused, resp, lost);
    if (!lost && resp !== expect_resp)
      tb_error($sformatf(
               "AXI write %h data %h strb %b: %s, expected %s",
               addr,
               data,
               strb,
               resp_name(
                   resp
               ),
               resp_name(
                   expect_resp
               )
               ));
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] expect_resp = AXI_RESP_OKAY);
    wr_strb(addr, data, 4'hF, expect_resp);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    bit lost;
    transfer(0, addr, '0, '0, data, resp, lost);
    if (!lost && resp !== expect_resp)
      tb_error($sformatf(
               "AXI read %h: %s, expected %s", addr, resp_name(resp), resp_name(expect_resp)));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expect_data,
                           input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    logic [1:0] resp;
    bit lost;
    transfer(0, addr, '0, '0, data, resp, lost);
    if (lost) return;
    if (resp !== AXI_RESP_OKAY) tb_error($sformatf("%s read %h: %s", what, addr, resp_name(resp)));
    else if ((data & mask) !== (expect_data & mask))
      tb_error($sformatf(
               "%s read %h = %h, expected %h (mask %h)", what, addr, data, expect_data, mask));
  endtask

  function automatic logic [15:0] port_reg(int p, logic [4:0] offset);
    return REG_PORT_BASE + 16'(p * REG_PORT_STRIDE) + 16'(offset);
  endfunction

  // wait for the group table clear after reset
  task automatic wait_init_done(int limit = 4000);
    logic [31:0] data;
    for (int i = 0; i < limit; i += 16) begin
      rd(REG_BANK_STATUS, data);
      if (data[8]) return;
      repeat (16) @(posedge clk);
    end
    tb_error("BANK_STATUS.init_done never set");
  endtask

  task automatic set_own(int group, int router);
    wr(REG_OWN_ID, (32'(group) << OWN_GROUP_LSB) | (32'(router) << OWN_ROUTER_LSB));
    model.own_group  = group;
    model.own_router = router;
  endtask

  task automatic set_hop_limit(int limit);
    wr(REG_HOP_LIMIT, 32'(limit));
    model.hop_limit = limit;
  endtask

  // Port configuration as software writes it. A write that a pending role
  // change would refuse waits for its end first, unless expect_busy asks for
  // the refusal.
  task automatic port_cfg(int p, int role, bit enable, bit link_en, int slot,
                          bit expect_busy = 0);
    bit was;
    int old_role;
    bit now;
    bit starts;
    logic [31:0] value = (32'(role) << CFG_ROLE_LSB) | (32'(enable) << CFG_ENABLE_BIT) |
        (32'(link_en) << CFG_LINK_EN_BIT) | (32'(slot) << CFG_SLOT_LSB);
    if (expect_busy) begin
      if (!refused_by_role_change(p, role, enable))
        tb_error($sformatf("PORT_CFG %0d: no pending role change refuses this write", p));
      wr(port_reg(p, PREG_CFG), value, AXI_RESP_SLVERR);
      return;
    end
    if (refused_by_role_change(p, role, enable)) role_wait();
    starts = starts_role_change(p, role, enable);
    was = model.usable(p);
    old_role = model.role[p];
    wr(port_reg(p, PREG_CFG), value);
    if (starts) begin
      model.enable[p] = enable;
      model.link_en[p] = link_en;
      model.slot[p] = slot;
      model.role_change_start(p, role);
      role_watch_on = 1;
      return;
    end
    if (role != old_role) model.role_writes.push_back('{p, old_role, cycle});
    model.role[p] = role;
    model.enable[p] = enable;
    model.link_en[p] = link_en;
    model.slot[p] = slot;
    now = model.usable(p);
    if (was != now || (was && now && role != old_role)) begin
      model.mask_changed();
      model.route_version = (model.route_version + 1) % 256;
    end
  endtask

  task automatic set_enable(int p, bit enable);
    port_cfg(p, model.role[p], enable, model.link_en[p], model.slot[p]);
  endtask

  task automatic set_link_en(int p, bit link_en);
    port_cfg(p, model.role[p], model.enable[p], link_en, model.slot[p]);
  endtask

  task automatic set_rsv_vc(int p, bit [11:0] set);
    logic [1:0] expect_resp = model.link_en[p] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    wr(port_reg(p, PREG_RSV_VC), 32'(set), expect_resp);
    if (expect_resp == AXI_RESP_OKAY) model.rsv_vc[p] = set;
  endtask

  // bank commands, with the refusals the model predicts
  task automatic bank_cmd(int cmd, int bank);
    logic [1:0] expect_resp = AXI_RESP_OKAY;
    int other = 1 - model.active_bank;
    case (cmd)
      BANK_CMD_OPEN: if (model.bank_state[bank] != BANK_STANDBY) expect_resp = AXI_RESP_SLVERR;
      BANK_CMD_CLOSE: if (model.bank_state[bank] != BANK_OPEN) expect_resp = AXI_RESP_SLVERR;
      default: if (model.bank_state[other] != BANK_STANDBY) expect_resp = AXI_RESP_SLVERR;
    endcase
    wr(REG_BANK_CMD, 32'(cmd) | (32'(bank) << BANK_CMD_BANK_BIT), expect_resp);
    if (expect_resp != AXI_RESP_OKAY) return;
    case (cmd)
      BANK_CMD_OPEN:  model.bank_state[bank] = BANK_OPEN;
      BANK_CMD_CLOSE: model.bank_state[bank] = BANK_STANDBY;
      default: begin
        model.bank_state[other] = BANK_ACTIVE;
        model.bank_state[model.active_bank] = BANK_STANDBY;
        model.active_bank = other;
        model.route_version = (model.route_version + 1) % 256;
      end
    endcase
    model.table_changed();
  endtask

  task automatic check_bank_status();
    logic [31:0] expect_data;
    expect_data = 32'(model.bank_state[0]) | (32'(model.bank_state[1]) << 2) |
        (32'(model.active_bank) << 4) | 32'h100;
    rd_expect(REG_BANK_STATUS, expect_data, 32'h1FF, "BANK_STATUS");
  endtask

  // one table entry through the indirect window
  task automatic tbl_write(int table_sel, int bank, int index, logic [TBL_DATA_BITS-1:0] entry);
    logic [1:0] expect_resp = AXI_RESP_OKAY;
    int limit = (table_sel == TBL_GROUP) ? GROUPS : ROUTERS;
    if (model.bank_state[bank] != BANK_OPEN || table_sel > TBL_TERMINAL || index >= limit)
      expect_resp = AXI_RESP_SLVERR;
    wr(REG_TBL_ADDR,
       32'(index) | (32'(table_sel) << TBL_ADDR_SEL_LSB) | (32'(bank) << TBL_ADDR_BANK_BIT));
    wr(REG_TBL_DATA0, entry[31:0]);
    wr(REG_TBL_DATA1, 32'(entry[TBL_DATA_BITS-1:32]));
    wr(REG_TBL_CMD, 32'(TBL_CMD_WRITE), expect_resp);
    if (expect_resp != AXI_RESP_OKAY) return;
    case (table_sel)
      TBL_GROUP: model.group_tbl[bank][index] = entry;
      TBL_ROUTER: model.router_tbl[bank][index] = entry[ROUTER_ENTRY_BITS-1:0];
      default: model.term_tbl[bank][index] = entry[TERM_ENTRY_BITS-1:0];
    endcase
  endtask

  task automatic tbl_read(int table_sel, int bank, int index,
                          output logic [TBL_DATA_BITS-1:0] entry);
    logic [31:0] lo, hi;
    wr(REG_TBL_ADDR,
       32'(index) | (32'(table_sel) << TBL_ADDR_SEL_LSB) | (32'(bank) << TBL_ADDR_BANK_BIT));
    wr(REG_TBL_CMD, 32'(TBL_CMD_READ));
    rd(REG_TBL_DATA0, lo);
    rd(REG_TBL_DATA1, hi);
    entry = {hi[TBL_DATA_BITS-33:0], lo};
  endtask

  // event totals
  task automatic read_evt(int code, output longint unsigned total);
    logic [31:0] lo, hi;
    logic [15:0] addr = REG_EVT_BASE + 16'(code * REG_EVT_STRIDE);
    rd(addr, lo);
    rd(addr + 16'd4, hi);
    total = {hi, lo};
  endtask

  task automatic read_all_evt(output longint unsigned totals[EVT_CODES]);
    for (int e = 0; e < EVT_CODES; e++) totals[e] = 0;
    for (int e = 1; e < EVT_TOTALS; e++) read_evt(e, totals[e]);
  endtask

  // adaptive selection registers
  task automatic set_class_mode(int cls, int mode);
    logic [31:0] modes;
    rd(REG_CLASS_MODE, modes);
    modes[2*cls+:2] = mode[1:0];
    wr(REG_CLASS_MODE, modes);
    if (cls != 0) model.class_mode[cls] = mode;
    if (cls != 0 && mode > MODE_MIN_ADAPTIVE) model.nonmin_modes_used = 1;
    model.table_changed();
  endtask

  task automatic set_class_bias(int cls, int bias);
    logic [31:0] value;
    rd(REG_CLASS_BIAS, value);
    value[8*cls+:8] = bias[7:0];
    wr(REG_CLASS_BIAS, value);
    model.class_bias[cls] = bias & 8'hFF;
    model.table_changed();
  endtask

  task automatic set_occ_thresh(int t1, int t2, int t3);
    wr(OCC_THRESH_ADDR, 32'(t1) | (32'(t2) << 10) | (32'(t3) << 20));
    model.occ_thresh[0] = t1;
    model.occ_thresh[1] = t2;
    model.occ_thresh[2] = t3;
    model.table_changed();
  endtask

  task automatic set_hint_cfg(int age, bit send);
    wr(HINT_CFG_ADDR, 32'(age) | (32'(send) << HINT_SEND_BIT));
    model.hint_age  = age;
    model.hint_send = send;
    model.table_changed();
  endtask

  // per-port statistics counters, low word first
  localparam [15:0] CNT_BLOCK_BASE = 16'h4000;
  localparam integer CNT_BLOCK_STRIDE = 256;

  function automatic logic [15:0] cnt_reg(int p, int offset);
    return CNT_BLOCK_BASE + 16'(p * CNT_BLOCK_STRIDE) + 16'(offset);
  endfunction

  task automatic read_cnt(int p, int offset, output longint unsigned value);
    logic [31:0] lo, hi;
    rd(cnt_reg(p, offset), lo);
    rd(cnt_reg(p, offset) + 16'd4, hi);
    value = {hi, lo};
  endtask

  // VC remap through the reconfiguration registers
  localparam [15:0] RCF_CMD_ADDR = 16'h0080;
  localparam [15:0] RCF_PORTS0_ADDR = 16'h0084;
  localparam [15:0] RCF_PORTS1_ADDR = 16'h0088;
  localparam [15:0] RCF_STATUS_ADDR = 16'h008C;
  localparam integer RCF_DONE = 1;
  localparam integer RCF_ABORT = 2;
  localparam integer RCF_BUSY = 3;
  localparam integer RCF_BAD_ARG = 4;
  localparam integer RCF_LEVEL = 5;
  localparam integer RCF_PEER = 6;
  localparam integer RCF_FENCE = 7;

  int remaps_done;
  int remaps_aborted;
  int remaps_refused;
  int remap_timeouts;

  // the check a remap command must fail first, from the model (0 none)
  function automatic int remap_refusal(bit [63:0] ports, int entry, int vc, output int port);
    port = 0;
    if (ports == '0 || entry >= VCS || vc >= VCS) return RCF_BAD_ARG;
    for (int p = 0; p < RADIX; p++) begin
      if (!ports[p]) continue;
      for (int e = 0; e < VCS; e++)
        if (e % LEVELS != entry % LEVELS && model.vc_map[p][e] == vc) begin
          port = p;
          return RCF_LEVEL;
        end
    end
    for (int p = 0; p < RADIX; p++) begin
      if (!ports[p]) continue;
      if (!model.link_up[p]) begin
        port = p;
        return RCF_PEER;
      end
      for (int e = 0; e < VCS; e++)
        if (!port_ctl(p).ds_rsv_set[e == entry ? vc : model.vc_map[p][e]]) begin
          port = p;
          return RCF_PEER;
        end
    end
    return 0;
  endfunction

  // Writes the port list and the command, waits for the walk to end and
  // updates the model's maps for the ports that swapped.
  // With meet_drop set, a link may fall around the command, so either a
  // PEER refusal or an accepted walk is allowed.
  // expect_code overrides the model's refusal (0 accepted), for the fence
  // rules, whose state the model does not follow.
  task automatic remap(bit [63:0] ports, int entry, int vc, output int status, output int port,
                       input int limit = 20000, input bit meet_drop = 0, input int expect_code = -1,
                       input int expect_port = 0);
    logic [31:0] data;
    logic [1:0] resp;
    bit lost;
    for (int p = RADIX; p < 64; p++) ports[p] = 0;
    if (expect_code < 0) expect_code = remap_refusal(ports, entry, vc, expect_port);
    wr(RCF_PORTS0_ADDR, ports[31:0]);
    wr(RCF_PORTS1_ADDR, ports[63:32]);
    // packets may take the new VC as soon as the command is in
    if (expect_code == 0) begin
      for (int p = 0; p < RADIX; p++) if (ports[p]) model.remap_seen(p, model.vc_map[p][entry], vc);
      model.table_changed();
    end
    transfer(1, RCF_CMD_ADDR, 32'h1 | (32'(entry) << 8) | (32'(vc) << 16), 4'hF, data, resp, lost);
    if (meet_drop && resp == AXI_RESP_SLVERR) expect_code = RCF_PEER;
    else if (resp !== (expect_code == 0 ? AXI_RESP_OKAY : AXI_RESP_SLVERR))
      tb_error($sformatf("RCF_CMD entry %0d VC %0d: %s, model expects %s", entry, vc,
                         resp_name(resp), expect_code == 0 ? "OKAY" : "SLVERR"));
    if (expect_code != 0) begin
      rd(RCF_STATUS_ADDR, data);
      status = int'(data[7:4]);
      port = int'(data[13:8]);
      remaps_refused++;
      if (status != expect_code || (port != expect_port && !meet_drop))
        tb_error($sformatf("remap entry %0d to VC %0d refused with status %0d port %0d, expected %0d port %0d",
                           entry, vc, status, port, expect_code, expect_port));
      return;
    end
    // The router swaps each port's map before the model learns of it here, and
    // the occupancy of a class counts the VCs of the map in force. Decisions
    // are therefore not costed strictly while the walk runs and for the
    // settle time after the model's maps change.
    data = 32'h1;
    for (int i = 0; i < limit && data[0]; i += 8) begin
      repeat (8) @(posedge clk);
      rd(RCF_STATUS_ADDR, data);
      model.table_changed();
    end
    status = int'(data[7:4]);
    port = int'(data[13:8]);
    if (data[0]) begin
      remap_timeouts++;
      tb_error($sformatf("remap entry %0d to VC %0d still busy after %0d cycles", entry, vc, limit));
      return;
    end
    if (status != RCF_DONE && status != RCF_ABORT)
      tb_error($sformatf("remap entry %0d to VC %0d ended with status %0d", entry, vc, status));
    if (status == RCF_DONE) remaps_done++;
    else remaps_aborted++;
    for (int p = 0; p < RADIX; p++) begin
      int from;
      if (!ports[p]) continue;
      if (status == RCF_ABORT && p >= port) break;
      from = model.vc_map[p][entry];
      model.vc_map[p][entry] = vc[3:0];
      model.remap_seen(p, from, vc);
    end
    model.table_changed();
  endtask

  // Role change of a usable port. The port leaves the candidate sets with the
  // write's response and rejoins them when the new role comes into force,
  // which software learns from ROLE_STATUS. A watcher polls it while a change
  // is pending, so the model follows the change without the caller waiting.
  localparam [15:0] ROLE_STATUS_ADDR = 16'h009C;
  localparam [15:0] ROLE_TIMEOUT_ADDR = 16'h00A0;
  localparam integer ROLE_POLL = 8;
  localparam integer ROLE_NONE = 0;
  localparam integer ROLE_DONE = 1;
  localparam integer ROLE_ABORT = 2;
  localparam integer ROLE_BUSY = 3;

  int roles_done;
  int roles_aborted;
  int role_last_code;
  logic [31:0] role_last_status;
  bit role_watch_on;

  // a PORT_CFG write that starts a role change
  function automatic bit starts_role_change(int p, int role, bit enable);
    return model.usable(p) && role != ROLE_DISABLED && role != model.role[p] && enable;
  endfunction

  // a PORT_CFG write that a pending role change refuses
  function automatic bit refused_by_role_change(int p, int role, bit enable);
    if (model.role_busy_port < 0) return 0;
    if (p == model.role_busy_port) return role != model.role[p];
    return starts_role_change(p, role, enable);
  endfunction

  initial begin
    logic [31:0] data;
    longint unsigned asked;
    longint unsigned last_busy;
    forever begin
      wait (role_watch_on);
      last_busy = model.role_log[$].write_cycle;
      data = 32'h1;
      while (data[0]) begin
        repeat (ROLE_POLL) @(posedge clk);
        asked = cycle;
        rd(ROLE_STATUS_ADDR, data);
        if (data[0]) last_busy = asked;
        if (!rst_n) break;
      end
      if (rst_n) role_seen_end(data, last_busy);
      role_watch_on = 0;
    end
  end

  function automatic void role_seen_end(logic [31:0] data, longint unsigned last_busy);
    role_change_t r = model.role_log[$];
    int code = int'(data[7:4]);
    role_last_status = data;
    role_last_code = code;
    if (code != ROLE_DONE && code != ROLE_ABORT)
      tb_error($sformatf("role change of port %0d to role %0d ended with ROLE_STATUS %h", r.port,
                         r.new_role, data));
    else if (int'(data[13:8]) != r.port || int'(data[17:16]) != r.new_role)
      tb_error($sformatf("role change of port %0d to role %0d: ROLE_STATUS %h names another", r.port,
                         r.new_role, data));
    if (code == ROLE_ABORT) roles_aborted++;
    else roles_done++;
    model.role_change_end(code == ROLE_ABORT, last_busy, cycle);
    tb_note($sformatf("role change of port %0d to role %0d %s, seen at %0d", r.port, r.new_role,
                      code == ROLE_ABORT ? "aborted" : "in force", cycle));
  endfunction

  // wait until no role change is pending
  task automatic role_wait(input int limit = 400000);
    for (int i = 0; i < limit && role_watch_on; i++) @(posedge clk);
    if (role_watch_on) tb_error($sformatf("role change still pending after %0d cycles", limit));
  endtask

  // Writes a new role for a usable port. With wait_end set the task returns
  // once the change has ended, with its ROLE_STATUS code.
  task automatic role_change(input int p, input int role, output int code, input bit wait_end = 1);
    code = ROLE_NONE;
    if (!starts_role_change(p, role, model.enable[p])) begin
      tb_error($sformatf("role change of port %0d to role %0d: the port is not usable or the role is not new",
                         p, role));
      return;
    end
    port_cfg(p, role, model.enable[p], model.link_en[p], model.slot[p]);
    if (!wait_end) return;
    role_wait();
    code = role_last_code;
  endtask

  // Reconfiguration scripts: one command per line, '#' starts a comment.
  function automatic int role_code(string name);
    case (name)
      "terminal": return ROLE_TERMINAL;
      "local": return ROLE_LOCAL;
      "global": return ROLE_GLOBAL;
      "disabled": return ROLE_DISABLED;
      default: return -1;
    endcase
  endfunction

  // one candidate word "port:slot", "port" or "-"
  function automatic bit parse_cand(string word, output int port, output int slot);
    int colon = -1;
    port = 0;
    slot = 0;
    if (word == "-") return 0;
    for (int i = 0; i < word.len(); i++) if (word[i] == ":") colon = i;
    if (colon < 0) port = word.atoi();
    else begin
      port = word.substr(0, colon - 1).atoi();
      slot = word.substr(colon + 1, word.len() - 1).atoi();
    end
    return 1;
  endfunction

  function automatic void split(string line, ref string words[$]);
    string w = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        if (w.len() > 0) words.push_back(w);
        w = "";
      end else w = {w, string'(line[i])};
    end
    if (w.len() > 0) words.push_back(w);
  endfunction

  task automatic run_line(string line, int line_no, string path);
    string words[$];
    string cmd;
    int n;
    int p;
    int slot;
    logic [TBL_DATA_BITS-1:0] entry;
    split(line, words);
    if (words.size() == 0) return;
    cmd = words[0];
    n   = words.size();
    case (cmd)
      "wait": repeat (words[1].atoi()) @(posedge clk);
      "own": set_own(words[1].atoi(), words[2].atoi());
      "hop_limit": set_hop_limit(words[1].atoi());
      "port": begin
        int role = role_code(words[2]);
        bit en = model.enable[words[1].atoi()];
        bit le = model.link_en[words[1].atoi()];
        int sl = model.slot[words[1].atoi()];
        if (role < 0) tb_error($sformatf("%s:%0d: unknown role %s", path, line_no, words[2]));
        for (int i = 3; i + 1 < n; i += 2)
        case (words[i])
          "enable": en = words[i+1].atoi();
          "link_en": le = words[i+1].atoi();
          "slot": sl = words[i+1].atoi();
          default: tb_error($sformatf("%s:%0d: unknown port field %s", path, line_no, words[i]));
        endcase
        port_cfg(words[1].atoi(), role, en, le, sl);
      end
      "enable": set_enable(words[1].atoi(), words[2].atoi());
      "disable": set_enable(words[1].atoi(), 0);
      "link_en": set_link_en(words[1].atoi(), words[2].atoi());
      "open": bank_cmd(BANK_CMD_OPEN, words[1].atoi());
      "close": bank_cmd(BANK_CMD_CLOSE, words[1].atoi());
      "commit": bank_cmd(BANK_CMD_COMMIT, 0);
      "group": begin
        entry = '0;
        for (int k = 0; k < CANDIDATES && k + 3 < n; k++)
        if (parse_cand(words[k+3], p, slot)) begin
          entry[GCAND_BITS*k+GCAND_PORT_LSB+:PORT_ID_BITS] = p[PORT_ID_BITS-1:0];
          entry[GCAND_BITS*k+GCAND_SLOT_LSB+:SLOT_BITS] = slot[SLOT_BITS-1:0];
          entry[GCAND_BITS*k+GCAND_VALID_BIT] = 1;
        end
        tbl_write(TBL_GROUP, words[1].atoi(), words[2].atoi(), entry);
      end
      "router": begin
        entry = '0;
        for (int k = 0; k < CANDIDATES && k + 3 < n; k++)
        if (parse_cand(words[k+3], p, slot)) begin
          entry[RCAND_BITS*k+:PORT_ID_BITS]   = p[PORT_ID_BITS-1:0];
          entry[RCAND_BITS*k+RCAND_VALID_BIT] = 1;
        end
        tbl_write(TBL_ROUTER, words[1].atoi(), words[2].atoi(), entry);
      end
      "terminal": begin
        entry = '0;
        if (n > 3 && parse_cand(words[3], p, slot)) begin
          entry[PORT_ID_BITS-1:0] = p[PORT_ID_BITS-1:0];
          entry[RCAND_VALID_BIT]  = 1;
        end
        tbl_write(TBL_TERMINAL, words[1].atoi(), words[2].atoi(), entry);
      end
      "linkdrop": begin
        p = words[1].atoi();
        if (p < RADIX) port_ctl(p).drop(words[2].atoi(), 0);
      end
      "class_mode": set_class_mode(words[1].atoi(), words[2].atoi());
      "class_bias": set_class_bias(words[1].atoi(), words[2].atoi());
      "quiesce_bound": wr(REG_QUIESCE_BOUND, words[1].atoi());
      "vc_remap": begin
        int status;
        int at;
        bit [63:0] ports = '0;
        ports[words[1].atoi()] = 1'b1;
        remap(ports, words[2].atoi(), words[3].atoi(), status, at);
        tb_note($sformatf("script: remap port %s entry %s to VC %s, status %0d", words[1], words[2],
                          words[3], status));
      end
      "rsv_vc": set_rsv_vc(words[1].atoi(), words[2].atohex());
      "role": begin
        int code;
        int role = role_code(words[2]);
        if (role < 0) tb_error($sformatf("%s:%0d: unknown role %s", path, line_no, words[2]));
        else begin
          role_change(words[1].atoi(), role, code);
          tb_note($sformatf("script: role of port %s to %s, ROLE_STATUS code %0d", words[1],
                            words[2], code));
          if (code != ROLE_DONE) roles_failed++;
        end
      end
      default: tb_error($sformatf("%s:%0d: unknown command %s", path, line_no, cmd));
    endcase
  endtask

  task automatic run_script(string path);
    int fd;
    string line;
    int line_no = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open script %s", path));
      return;
    end
    tb_note($sformatf("script %s", path));
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_no++;
      run_line(line, line_no, path);
    end
    $fclose(fd);
  endtask

endmodule
