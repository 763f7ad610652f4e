// Unit testbench of the input port: a link sender, a stand-in tile that checks the
// row lane and returns row pool credits per VC and column, and an expected-value
// model per packet.


module tb_inport;
  import inport_tb_pkg::*;

  localparam int RADIX = 4;
  localparam int BUF_FLITS = 128;
  localparam int PORT_ID = 1;
  localparam int PORT_BITS = 2;
  localparam int TILE_BITS = 1;
  localparam int TILE_DIM = 2;
  localparam int DEP_BITS = PORT_BITS + 1;
  localparam int OWN_GROUP = 5;
  localparam int OWN_ROUTER = 3;
  localparam int HOP_LIMIT = 5;
  localparam int ROW_RSV = 5;
  localparam int ROW_SHARED = 4;
  localparam int WATCHDOG = 3000;

  bit clk = 0;
  always #1 clk = ~clk;
  logic rst_n;
  int   cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT ports
  logic link_up;
  logic in_valid;
  logic [511:0] in_data;
  logic [3:0] in_vc;
  logic in_head;
  logic in_tail;
  logic in_pool;
  logic in_stomp;
  wire crd_valid;
  wire [3:0] crd_vc;
  wire crd_pool;
  wire [9:0] crd_count;
  wire [VCS-1:0] vc_empty;
  wire ses_block;
  wire row_valid;
  wire [511:0] row_data;
  wire [TILE_BITS-1:0] row_col;
  wire [TILE_BITS-1:0] row_orow;
  wire [3:0] row_vc;
  wire [1:0] row_level;
  wire [1:0] row_class;
  wire row_head;
  wire row_tail;
  wire row_stomp;
  wire row_pool;
  logic [TILE_DIM-1:0] rcrd_valid;
  logic [TILE_DIM*4-1:0] rcrd_vc;
  logic [TILE_DIM-1:0] rcrd_pool;
  logic [VCS*DEP_BITS-1:0] dep_all;
  logic [VCS*DEP_BITS-1:0] dep_c0;
  logic [RADIX*2-1:0] port_role;
  logic [RADIX-1:0] usable;
  logic [7:0] version;
  logic [VCS-1:0] rsv_vc;
  logic tbl_wr_valid;
  logic [1:0] tbl_wr_sel;
  logic tbl_wr_bank;
  logic [9:0] tbl_wr_index;
  logic [43:0] tbl_wr_data;
  wire tbl_rd_valid_q;
  wire [43:0] tbl_rd_data_q;
  wire init_done;
  wire ing_evt_valid;
  wire [3:0] ing_evt_code;
  wire rd_evt_valid;
  wire [3:0] rd_evt_code;
  wire rte_evt_valid;
  wire [3:0] rte_evt_code;
  wire rn_add_valid;
  wire [PORT_BITS-1:0] rn_add_port;
  wire rn_add_epoch;
  wire rn_sub_valid;
  wire [PORT_BITS-1:0] rn_sub_port;
  wire rn_sub_epoch;
  wire rn_dis_valid;
  wire [PORT_BITS-1:0] rn_dis_port;
  wire rn_dis_epoch;

  // bank states as {bank 1, bank 0}: active 0, standby 1, open 2
  localparam bit [3:0] BANKS_RESET = 4'b0100;
  localparam bit [3:0] BANKS_OPEN1 = 4'b1000;
  localparam bit [3:0] BANKS_OPEN0 = 4'b0010;
  logic [3:0] bank_state = BANKS_RESET;
  logic [9:0] own_group = 10'(OWN_GROUP);
  logic [4:0] own_router = 5'(OWN_ROUTER);
  int rte_evt_count = 0;

  always @(posedge clk) if (rst_n && rte_evt_valid) rte_evt_count <= rte_evt_count + 1;

  rvr_inport #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_port_id        (PORT_ID[PORT_BITS-1:0]),
      .rvr_link_up        (link_up),
      .rvr_in_flit_valid  (in_valid),
      .rvr_in_flit_data   (in_data),
      .rvr_in_flit_vc     (in_vc),
      .rvr_in_flit_head   (in_head),
      .rvr_in_flit_tail   (in_tail),
      .rvr_in_flit_pool   (in_pool),
      .rvr_in_flit_stomp  (in_stomp),
      .inp_crd_valid_q    (crd_valid),
      .inp_crd_vc_q       (crd_vc),
      .inp_crd_pool_q     (crd_pool),
      .inp_crd_count_q    (crd_count),
      .inp_vc_empty_q     (vc_empty),
      .inp_ses_block_q    (ses_block),
      .inp_row_valid_s6   (row_valid),
      .inp_row_data_s6    (row_data),
      .inp_row_col_s6     (row_col),
      .inp_row_orow_s6    (row_orow),
      .inp_row_vc_s6      (row_vc),
      .inp_row_level_s6   (row_level),
      .inp_row_class_s6   (row_class),
      .inp_row_head_s6    (row_head),
      .inp_row_tail_s6    (row_tail),
      .inp_row_stomp_s6   (row_stomp),
      .inp_row_pool_s6    (row_pool),
      .til_rcrd_valid     (rcrd_valid),
      .til_rcrd_vc        (rcrd_vc),
      .til_rcrd_pool      (rcrd_pool),
      .dep_all            (dep_all),
      .dep_c0             (dep_c0),
      .cfg_own_group      (own_group),
      .cfg_own_router     (own_router),
      .cfg_port_role      (port_role),
      .lnk_usable         (usable),
      .lnk_live           (usable),
      .lnk_off            ({RADIX{1'b0}}),
      .lnk_version        (version),
      .cfg_hop_limit      (4'(HOP_LIMIT)),
      .cfg_rsv_vc         (rsv_vc),
      .cfg_bank_state     (bank_state),
      .cfg_tbl_wr_valid   (tbl_wr_valid),
      .cfg_tbl_wr_sel     (tbl_wr_sel),
      .cfg_tbl_wr_bank    (tbl_wr_bank),
      .cfg_tbl_wr_index   (tbl_wr_index),
      .cfg_tbl_wr_data    (tbl_wr_data),
      .cfg_tbl_rd_valid   (1'b0),
      .cfg_tbl_rd_sel     (2'd0),
      .cfg_tbl_rd_bank    (1'b0),
      .cfg_tbl_rd_index   (10'd0),
      .rte_tbl_rd_valid_q (tbl_rd_valid_q),
      .rte_tbl_rd_data_q  (tbl_rd_data_q),
      .rte_init_done_q    (init_done),
      .inp_ing_evt_valid_q(ing_evt_valid),
      .inp_ing_evt_code_q (ing_evt_code),
      .inp_rd_evt_valid_q (rd_evt_valid),
      .inp_rd_evt_code_q  (rd_evt_code),
      .rte_evt_valid_q    (rte_evt_valid),
      .rte_evt_code_q     (rte_evt_code),
      .cfg_class_mode     (8'd0),
      .cfg_class_bias     (32'd0),
      .cfg_hint_age       (12'd0),
      .rte_occ_bc_q       ('0),
      .rte_hint_bc_q      ('0),
      .inp_hint           (),
      .inp_rn_add_valid_q (rn_add_valid),
      .inp_rn_add_port_q  (rn_add_port),
      .inp_rn_add_epoch_q (rn_add_epoch),
      .inp_rn_sub_valid_q (rn_sub_valid),
      .inp_rn_sub_port_q  (rn_sub_port),
      .inp_rn_sub_epoch_q (rn_sub_epoch),
      .inp_rn_dis_valid_q (rn_dis_valid),
      .inp_rn_dis_port_q  (rn_dis_port),
      .inp_rn_dis_epoch_q (rn_dis_epoch)
  );

  // Route notices against the headers on the row lane. Per output and epoch, adds less
  // re-route and discard subtracts less headers sent must never go below zero, and
  // must be zero whenever the input has drained.
  int rn_count[RADIX][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < RADIX; p++) rn_count[p] = '{0, 0};
    end else begin
      if (rn_add_valid) rn_count[rn_add_port][rn_add_epoch]++;
      if (rn_sub_valid) rn_count[rn_sub_port][rn_sub_epoch]--;
      if (rn_dis_valid) rn_count[rn_dis_port][rn_dis_epoch]--;
      if (row_valid && row_head) rn_count[{row_orow, row_col}][row_data[32+14]]--;
      for (int p = 0; p < RADIX; p++) begin
        if (rn_count[p][0] < 0 || rn_count[p][1] < 0)
          $error("route count of output %0d below zero: %0d %0d", p, rn_count[p][0], rn_count[p][1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // failures

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // route tables as the testbench knows them

  bit [43:0] grp_tbl[2][1024];
  bit [43:0] rtr_tbl[2][32];
  bit [43:0] term_tbl[2][32];
  int role[RADIX];

  task automatic tbl_write_bank(int sel, int bank, int index, bit [43:0] data);
    @(posedge clk);
    tbl_wr_valid <= 1'b1;
    tbl_wr_sel   <= 2'(sel);
    tbl_wr_bank  <= 1'(bank);
    tbl_wr_index <= 10'(index);
    tbl_wr_data  <= data;
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
    if (sel == 0) grp_tbl[bank][index] = data;
    else if (sel == 1) rtr_tbl[bank][index] = data;
    else term_tbl[bank][index] = data;
  endtask

  task automatic tbl_write(int sel, int index, bit [43:0] data);
    for (int bank = 0; bank < 2; bank++) tbl_write_bank(sel, bank, index, data);
  endtask

  function automatic bit [43:0] gcand(int k, int port);
    bit [43:0] e = '0;
    e[11*k+:6]   = 6'(port);
    e[11*k+6+:4] = 4'(k);
    e[11*k+10]   = 1'b1;
    return e;
  endfunction

  function automatic bit [43:0] rcand(int k, int port);
    bit [43:0] e = '0;
    e[7*k+:6] = 6'(port);
    e[7*k+6]  = 1'b1;
    return e;
  endfunction

  // Group g: g%4 == 0 one global port, 1 a global and a local port, 2 empty,
  // 3 three local ports and one global port. Routers: odd one local port, even two.
  task automatic load_tables();
    for (int g = 0; g < 16; g++) begin
      case (g % 4)
        0: tbl_write(0, g, gcand(0, 2));
        1: tbl_write(0, g, gcand(0, 2) | gcand(1, 3));
        2: tbl_write(0, g, '0);
        default: tbl_write(0, g, gcand(0, 1) | gcand(1, 3) | gcand(2, 2) | gcand(3, 3));
      endcase
    end
    for (int r = 0; r < 32; r++) begin
      if (r % 2 == 1) tbl_write(1, r, rcand(0, 3));
      else tbl_write(1, r, rcand(0, 1) | rcand(2, 3));
    end
    for (int t = 0; t < 32; t++) tbl_write(2, t, 44'(7'h40 | 0));
  endtask

  // Bank that routes a header at this local input: its epoch, or the active bank when
  // the epoch's bank is open (re-stamp).
  function automatic int route_bank(bit [63:0] hdr, bit [3:0] banks);
    bit epoch = hdr[32+14];
    bit [1:0] state = epoch ? banks[3:2] : banks[1:0];
    if (state == 2'd2) return (banks[3:2] == 2'd0) ? 1 : 0;
    return epoch;
  endfunction

  // bank of each header, taken in its first route cycle, the cycle after the pins
  int hdr_bank[int];
  int hdr_s1_id = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_s1_id = -1;
    end else begin
      if (hdr_s1_id >= 0 && hdr_s1_id < pkts.size())
        hdr_bank[hdr_s1_id] = route_bank(pkts[hdr_s1_id].hdr, bank_state);
      hdr_s1_id = (in_valid && in_head) ? int'(in_data[95:64]) : -1;
    end
  end

  function automatic int bank_of(int id);
    return hdr_bank.exists(id) ? hdr_bank[id] : route_bank(pkts[id].hdr, bank_state);
  endfunction

  // legal outputs of a header under a usable mask; reason 0 when routable
  function automatic int legal_ports(bit [63:0] hdr, bit [RADIX-1:0] mask, output int reason,
                                     input int bank = -1);
    bit [31:0] rw = hdr[63:32];
    int phase = rw[1:0];
    bit local_flag = rw[2];
    bit nonmin = rw[3];
    int vgroup = rw[13:4];
    int hops = rw[18:15];
    int dgroup = hdr[19:10];
    int drouter = hdr[9:5];
    int dterm = hdr[4:0];
    int target = (nonmin && phase == 0) ? vgroup : dgroup;
    int b = (bank < 0) ? route_bank(hdr, bank_state) : bank;
    int legal = 0;
    int port;
    bit valid;
    bit [43:0] e;
    reason = 0;
    if (hops > HOP_LIMIT) begin
      reason = EVT_DROP_HOPLIMIT;
      return 0;
    end
    for (int k = 0; k < 4; k++) begin
      if (target != OWN_GROUP) begin
        e = grp_tbl[b][target];
        port = e[11*k+:6];
        valid = e[11*k+10];
      end else if (drouter != OWN_ROUTER) begin
        e = rtr_tbl[b][drouter];
        port = e[7*k+:6];
        valid = e[7*k+6];
      end else begin
        e = term_tbl[b][dterm];
        port = e[5:0];
        valid = (k == 0) && e[6];
      end
      if (valid && port < RADIX && mask[port]) begin
        case (role[port])
          ROLE_LOCAL: if (!local_flag) legal |= 1 << port;
          ROLE_GLOBAL: if (phase < (nonmin ? 2 : 1)) legal |= 1 << port;
          ROLE_TERMINAL: if (dgroup == OWN_GROUP && drouter == OWN_ROUTER) legal |= 1 << port;
          default: ;
        endcase
      end
    end
    if (legal == 0) reason = EVT_DROP_NOROUTE;
    return legal;
  endfunction

  // routing word after a hop through port
  function automatic bit [31:0] next_rw(bit [31:0] rw, int port);
    bit [31:0] n = '0;
    n[1:0] = rw[1:0];
    n[2] = rw[2];
    n[3] = rw[3];
    n[13:4] = rw[13:4];
    n[14] = rw[14];
    n[18:15] = rw[18:15];
    if (role[port] == ROLE_LOCAL) begin
      n[2] = 1'b1;
      n[18:15] = rw[18:15] + 1;
    end else if (role[port] == ROLE_GLOBAL) begin
      n[1:0] = rw[1:0] + 1;
      n[2] = 1'b0;
      n[18:15] = rw[18:15] + 1;
    end
    return n;
  endfunction

  // usable mask history, to accept a route decided a few cycles before a change
  bit [RADIX-1:0] usable_hist[16];
  always @(posedge clk) begin
    for (int i = 15; i > 0; i--) usable_hist[i] <= usable_hist[i-1];
    usable_hist[0] <= usable;
  end

  function automatic int legal_recent(bit [63:0] hdr, output int reason, input int bank);
    int any = 0;
    int r;
    for (int i = 0; i < 16; i++) begin
      any |= legal_ports(hdr, usable_hist[i], r, bank);
      if (i == 0) reason = r;
    end
    return any;
  endfunction

  // ---------------------------------------------------------------------------
  // packets

  pkt_t pkts[  $];
  int   vcq [VCS] [$];

  function automatic int new_packet(int vc, int len, int group, int router, int terminal, int cls,
                                    bit [31:0] rw, mode_e mode, int cut_after = 0);
    pkt_t p;
    p.id = pkts.size();
    p.vc = vc;
    p.len = len;
    p.hdr = make_hdr(group, router, terminal, cls, len, rw);
    p.crc = packet_crc(p.id, len, p.hdr);
    p.mode = mode;
    p.cut_after = cut_after;
    p.sent_len = (mode == MODE_CUT || mode == MODE_EARLY_TAIL) ? cut_after : len;
    p.pool = 0;
    p.inject_cycle = -1;
    p.delivered = 0;
    p.stomped = 0;
    p.delivered_port = -1;
    p.deliveries = 0;
    pkts.push_back(p);
    vcq[vc].push_back(p.id);
    return p.id;
  endfunction

  // random destination that routes: own terminals, other routers, groups 0, 1, 3 mod 4
  function automatic void random_dest(output int group, output int router, output int terminal);
    int kind = $urandom_range(0, 2);
    terminal = $urandom_range(0, 31);
    if (kind == 0) begin
      group  = OWN_GROUP;
      router = OWN_ROUTER;
    end else if (kind == 1) begin
      group = OWN_GROUP;
      do router = $urandom_range(0, 31); while (router == OWN_ROUTER);
    end else begin
      do group = $urandom_range(0, 15); while (group % 4 == 2 || group == OWN_GROUP);
      router = $urandom_range(0, 31);
    end
  endfunction

  function automatic int random_packet(int vc, int cls);
    int g, r, t;
    random_dest(g, r, t);
    return new_packet(vc, $urandom_range(1, MAX_PKT), g, r, t, cls, 32'd0, MODE_NORMAL);
  endfunction

  // ---------------------------------------------------------------------------
  // link sender with credit tracking

  int rsv_crd[VCS];
  int sh_crd;
  bit send_en = 1;
  int send_idle_pct = 0;
  int crd_delay = 2;
  bit cur_act[VCS];
  int cur_id[VCS];
  int cur_idx[VCS];
  int send_rr = 0;
  int last_progress = 0;
  bit force_valid = 0;
  bit [511:0] force_data;
  bit [3:0] force_vc;
  bit force_head, force_tail, force_pool, force_stomp;

  typedef struct {
    int due;
    int vc;
    bit pool;
    int count;
  } crd_msg_t;
  crd_msg_t crd_q[$];

  function automatic bit can_start(int v, output bit pool);
    pkt_t p = pkts[vcq[v][0]];
    pool = 0;
    // an overflow header is sent only where it cannot fit
    if (p.mode == MODE_OVERFLOW) begin
      pool = (rsv_crd[v] < p.len) ? 1'b0 : 1'b1;
      return rsv_crd[v] < p.len || sh_crd < p.len;
    end
    if (rsv_crd[v] >= p.len) begin
      pool = 0;
      return 1;
    end
    if (sh_crd >= p.len) begin
      pool = 1;
      return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    automatic bit sent = 0;
    in_valid <= 1'b0;
    if (rst_n && link_up && force_valid) begin
      in_valid <= 1'b1;
      in_data <= force_data;
      in_vc <= force_vc;
      in_head <= force_head;
      in_tail <= force_tail;
      in_pool <= force_pool;
      in_stomp <= force_stomp;
      force_valid = 0;
      sent = 1;
    end
    if (rst_n && link_up && send_en && !sent && $urandom_range(0, 99) >= send_idle_pct) begin
      for (int k = 0; k < VCS && !sent; k++) begin
        automatic int v = (send_rr + k) % VCS;
        automatic bit pool;
        if (!cur_act[v] && vcq[v].size() > 0 && can_start(v, pool)) begin
          automatic int id = vcq[v].pop_front();
          cur_act[v] = 1;
          cur_id[v] = id;
          cur_idx[v] = 0;
          pkts[id].pool = pool;
          pkts[id].inject_cycle = cyc;
          if (pkts[id].mode != MODE_OVERFLOW) begin
            if (pool == 0) rsv_crd[v] -= pkts[id].len;
            else sh_crd -= pkts[id].len;
          end
        end
        if (cur_act[v]) begin
          automatic pkt_t p = pkts[cur_id[v]];
          automatic int   idx = cur_idx[v];
          automatic bit   last = (idx == p.sent_len - 1);
          in_valid <= 1'b1;
          in_data <= link_flit(p, idx);
          in_vc <= 4'(v);
          in_head <= (idx == 0);
          in_tail <= last && p.mode != MODE_NOTAIL && p.mode != MODE_CUT;
          in_pool <= p.pool;
          in_stomp <= last && p.mode == MODE_STOMP;
          cur_idx[v] = idx + 1;
          last_progress = cyc;
          if (last) cur_act[v] = 0;
          sent = 1;
          send_rr = (v + 1) % VCS;
        end
      end
    end
  end

  // credits back from the input, after the link delay
  always @(posedge clk) begin
    if (!link_up || !rst_n) begin
      crd_q.delete();
      for (int v = 0; v < VCS; v++) rsv_crd[v] = 0;
      sh_crd = 0;
    end else begin
      if (crd_valid) begin
        automatic crd_msg_t m;
        m.due = cyc + crd_delay;
        m.vc = crd_vc;
        m.pool = crd_pool;
        m.count = crd_count;
        if (crd_count == 0) fail("credit message with count 0");
        crd_q.push_back(m);
        last_progress = cyc;
      end
      while (crd_q.size() > 0 && crd_q[0].due <= cyc) begin
        automatic crd_msg_t m = crd_q.pop_front();
        if (m.pool) sh_crd += m.count;
        else rsv_crd[m.vc] += m.count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // stand-in tile: row lane checks, row pool credits and departures

  int row_delay = 3;
  bit [TILE_DIM-1:0] tile_hold = '0;
  bit row_hold[TILE_DIM][VCS];
  int row_rsv_used[TILE_DIM][VCS];
  int row_sh_used[TILE_DIM];
  int dep_delay = 5;

  // Row pool queues per column and VC, as in a tile. Each column grants the oldest
  // flit at the heads of the queues that are not held, so with no queue held the
  // flits leave a column in the order they came.
  typedef struct {
    int due;
    int vc;
    bit pool;
    int seq;
  } row_crd_t;
  row_crd_t row_q[TILE_DIM][VCS][$];
  int row_seq = 0;

  // packet open in each row pool queue, keyed col * VCS + vc
  int queue_open[int];
  int queue_mixed = 0;

  typedef struct {
    int due;
    int vc;
    bit c0;
    int id;
  } dep_t;
  dep_t dep_q[$];

  // departure notices can be held, or let through a given number at a time
  bit dep_hold = 0;
  int dep_budget = -1;
  int dep_cycle[int];

  // packet open on each list key
  int open_id[int];
  int open_idx[int];
  int open_port[int];
  int open_level[int];
  int last_c0[int];
  int delivered_flits = 0;
  int row_flits = 0;
  int first_row_cycle[int];
  int last_row_cycle[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        row_sh_used[c] = 0;
        for (int v = 0; v < VCS; v++) begin
          row_q[c][v].delete();
          row_rsv_used[c][v] = 0;
        end
      end
      dep_q.delete();
      open_id.delete();
      queue_open.delete();
    end else if (row_valid) begin
      automatic int key = row_vc * 8 + (row_class == 0 ? 7 : row_col);
      automatic int queue_key = row_col * VCS + row_vc;
      automatic int port = {row_orow, row_col};
      automatic row_crd_t rc;
      int flit_id;
      last_progress = cyc;
      row_flits++;

      // row pool credit use
      if (row_pool == 0) begin
        row_rsv_used[row_col][row_vc]++;
        if (row_rsv_used[row_col][row_vc] > ROW_RSV) fail("row reserved credit overdrawn");
      end else begin
        row_sh_used[row_col]++;
        if (row_sh_used[row_col] > ROW_SHARED) fail("row shared credit overdrawn");
      end
      rc.due  = cyc + row_delay;
      rc.vc   = row_vc;
      rc.pool = row_pool;
      rc.seq  = row_seq++;
      row_q[row_col][row_vc].push_back(rc);

      // whole packets in each queue, at most one open behind them
      flit_id = row_head ? int'(row_data[95:64]) : open_id.exists(key) ? open_id[key] : -1;
      if (row_head ? queue_open.exists(queue_key) :
          !queue_open.exists(queue_key) || queue_open[queue_key] != flit_id) begin
        queue_mixed++;
        fail($sformatf(
             "row queue of VC %0d column %0d: flit %0d of packet %0d, open packet %0d",
             row_vc,
             row_col,
             row_head ? 0 : open_id.exists(key) ? open_idx[key] + 1 : -1,
             flit_id,
             queue_open.exists(queue_key) ? queue_open[queue_key] : -1
             ));
      end
      if (row_head && !queue_open.exists(queue_key)) queue_open[queue_key] = flit_id;
      if (row_tail && queue_open.exists(queue_key) && queue_open[queue_key] == flit_id)
        queue_open.delete(queue_key);

      if (row_head) begin
        automatic int id = row_data[95:64];
        int legal, reason;
        automatic bit [511:0] expect_flit;
        if (open_id.exists(key))
          fail($sformatf("header on list %0d inside packet %0d", key, open_id[key]));
        if (id < 0 || id >= pkts.size()) begin
          fail($sformatf("unknown packet id %0d on the row lane", id));
        end else begin
          automatic pkt_t p = pkts[id];
          legal = legal_recent(p.hdr, reason, bank_of(id));
          if (!legal[port])
            fail($sformatf("packet %0d left on port %0d, legal set %b", id, port, legal[RADIX-1:0]
                 ));
          if (row_class != p.hdr[21:20]) fail($sformatf("packet %0d class %0d", id, row_class));
          if (row_level != p.hdr[33:32]) fail($sformatf("packet %0d level %0d", id, row_level));
          expect_flit = link_flit(p, 0);
          expect_flit[63:32] = next_rw(p.hdr[63:32], port);
          expect_flit[32+14] = 1'(bank_of(id));
          if (row_data != expect_flit) fail($sformatf("packet %0d header data differs", id));
          if (p.hdr[21:20] == 0) begin
            automatic int okey = p.vc * 4096 + p.hdr[19:0];
            if (last_c0.exists(okey) && last_c0[okey] > id)
              fail($sformatf("class 0 packet %0d passed packet %0d", last_c0[okey], id));
            last_c0[okey] = id;
          end
          pkts[id].delivered_port = port;
          first_row_cycle[id] = cyc;
          open_id[key] = id;
          open_idx[key] = 0;
          open_port[key] = port;
          open_level[key] = row_level;
        end
      end else if (!open_id.exists(key)) begin
        fail($sformatf("flit without header on list %0d", key));
      end else begin
        automatic int id = open_id[key];
        automatic pkt_t p = pkts[id];
        automatic int idx = open_idx[key] + 1;
        automatic bit [511:0] expect_flit;
        automatic
        int
        real_flits = (p.mode == MODE_CUT || p.mode == MODE_EARLY_TAIL || p.mode == MODE_LINKCUT) ?
            p.sent_len : p.len;
        open_idx[key] = idx;
        if (port != open_port[key] || row_level != open_level[key])
          fail($sformatf("packet %0d changed output inside the packet", id));
        expect_flit = (idx < real_flits) ? link_flit(p, idx) : '0;
        if (row_data != expect_flit) fail($sformatf("packet %0d flit %0d data differs", id, idx));
      end

      if (open_id.exists(key)) begin
        automatic int   id = open_id[key];
        automatic pkt_t p = pkts[id];
        automatic bit   last = (open_idx[key] == p.len - 1);
        if (row_tail != last)
          fail($sformatf("packet %0d flit %0d tail bit %0d", id, open_idx[key], row_tail));
        if (row_stomp && !row_tail) fail("stomp on a flit that is not a tail");
        if (row_tail) begin
          automatic dep_t d;
          pkts[id].deliveries++;
          pkts[id].delivered = 1;
          last_row_cycle[id] = cyc;
          pkts[id].stomped   = row_stomp;
          open_id.delete(key);
          d.due = cyc + dep_delay;
          d.vc  = row_vc;
          d.c0  = (row_class == 0);
          d.id  = id;
          dep_q.push_back(d);
        end
      end
    end
  end

  // row credits and departures back to the input
  always @(posedge clk) begin
    rcrd_valid <= '0;
    dep_all <= '0;
    dep_c0 <= '0;
    if (rst_n) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        automatic int pick = -1;
        for (int v = 0; v < VCS; v++) begin
          if (!row_hold[c][v] && row_q[c][v].size() > 0 &&
              (pick < 0 || row_q[c][v][0].seq < row_q[c][pick][0].seq))
            pick = v;
        end
        if (!tile_hold[c] && pick >= 0 && row_q[c][pick][0].due <= cyc) begin
          automatic row_crd_t rc = row_q[c][pick].pop_front();
          rcrd_valid[c] <= 1'b1;
          rcrd_vc[c*4+:4] <= 4'(rc.vc);
          rcrd_pool[c] <= rc.pool;
          if (rc.pool == 0) row_rsv_used[c][rc.vc]--;
          else row_sh_used[c]--;
        end
      end
      begin
        automatic int all_n[VCS];
        int c0_n[VCS];
        for (int v = 0; v < VCS; v++) begin
          all_n[v] = 0;
          c0_n[v]  = 0;
        end
        while (dep_q.size() > 0 && dep_q[0].due <= cyc && !dep_hold && dep_budget != 0) begin
          automatic dep_t d = dep_q.pop_front();
          if (dep_budget > 0) dep_budget--;
          dep_cycle[d.id] = cyc;
          all_n[d.vc]++;
          if (d.c0) c0_n[d.vc]++;
        end
        for (int v = 0; v < VCS; v++) begin
          dep_all[v*DEP_BITS+:DEP_BITS] <= DEP_BITS'(all_n[v]);
          dep_c0[v*DEP_BITS+:DEP_BITS]  <= DEP_BITS'(c0_n[v]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // events

  int evt_ing[EVT_CODES];
  int evt_rd [EVT_CODES];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_evt_valid) evt_ing[ing_evt_code]++;
      if (rd_evt_valid) evt_rd[rd_evt_code]++;
    end
  end

  function automatic int evt_total(int code);
    return evt_ing[code] + evt_rd[code];
  endfunction

  // optional trace of list operations
  bit trace = 0;
  initial trace = $test$plusargs("TRACE");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (dut.u_lists.trk_ap_valid)
        $display(
            "%0d append list %0d slot %0d empty %0d",
            cyc,
            dut.u_lists.trk_ap_list,
            dut.u_lists.trk_ap_slot,
            dut.u_lists.ap_empty
        );
      if (dut.u_lists.adv_valid)
        $display(
            "%0d advance list %0d count %0d pending %0d third %0d read %0d",
            cyc,
            dut.u_lists.adv_list,
            dut.u_lists.lst_count_q[dut.u_lists.adv_list],
            dut.u_lists.adv_pending,
            dut.u_lists.adv_third,
            dut.u_lists.adv_read
        );
      if (dut.u_lists.ld_valid_q)
        $display("%0d load list %0d slot %0d", cyc, dut.u_lists.ld_list_q, dut.u_lists.ld_slot_q);
      if (dut.u_lists.gnt_any)
        $display(
            "%0d grant list %0d slot %0d last %0d fill %0d disc %0d",
            cyc,
            dut.u_lists.gnt_list,
            dut.u_lists.gnt_slot,
            dut.u_lists.gnt_last,
            dut.u_lists.gnt_fill,
            dut.u_lists.gnt_disc
        );
      if (dut.ing_hdr_accept)
        $display(
            "%0d accept vc %0d slot %0d id %0d",
            cyc,
            dut.ing_wr_vc,
            dut.buf_wr_slot,
            dut.u_ingress.ing_data_s1[95:64]
        );
    end
  end

  // bank conflict measurement: cycles with a list ready to read and no pick
  bit measure = 0;
  int read_cycles = 0;
  int lost_cycles = 0;
  int fill_max = 0;

  always @(posedge clk) begin
    if (rst_n && measure && BUF_FLITS - free_slots() >= BUF_FLITS * 8 / 10) begin
      if (|dut.u_lists.lst_cand) begin
        read_cycles++;
        if (!dut.u_lists.gnt_any) lost_cycles++;
      end
      if (BUF_FLITS - free_slots() > fill_max) fill_max = BUF_FLITS - free_slots();
    end
  end

  // forced bank: holds of the read register, blocked picks and kept-off picks
  int hold_cycles = 0;
  int hold_run = 0;
  int hold_longest = 0;
  int block_cycles = 0;
  int keep_off_cycles = 0;
  int stray_forced = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      hold_run = dut.lst_rd_hold ? hold_run + 1 : 0;
      if (hold_run > hold_longest) hold_longest = hold_run;
      if (dut.lst_rd_hold) hold_cycles++;
      if (dut.u_lists.rd_forced && !dut.lst_rd_hold) block_cycles++;
      if (|(dut.u_lists.lst_cand & ~dut.u_lists.lst_req) && |dut.buf_keep_off) keep_off_cycles++;
      if (dut.buf_force_valid && !dut.ing_wr_valid) stray_forced++;
    end
  end

  function automatic int free_slots();
    return dut.u_buf.fl_count_q[0] + dut.u_buf.fl_count_q[1] + dut.u_buf.fl_count_q[2] +
        dut.u_buf.fl_count_q[3];
  endfunction

  // ---------------------------------------------------------------------------
  // test steps

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_models();
    for (int v = 0; v < VCS; v++) begin
      cur_act[v] = 0;
      vcq[v].delete();
    end
    force_valid = 0;
  endtask

  task automatic start(bit [VCS-1:0] rsv = 12'hfff);
    rst_n = 1'b0;
    link_up = 1'b0;
    tbl_wr_valid = 1'b0;
    rsv_vc = rsv;
    usable = '1;
    version = 8'd0;
    port_role = {2'(ROLE_LOCAL), 2'(ROLE_GLOBAL), 2'(ROLE_LOCAL), 2'(ROLE_TERMINAL)};
    role[0] = ROLE_TERMINAL;
    role[1] = ROLE_LOCAL;
    role[2] = ROLE_GLOBAL;
    role[3] = ROLE_LOCAL;
    reset_models();
    wait_cycles(5);
    rst_n = 1'b1;
    $display("reset released at cycle %0d", cyc);
    $fflush();
    while (!init_done) wait_cycles(1);
    $display("route tables cleared at cycle %0d", cyc);
    load_tables();
    link_up = 1'b1;
    wait_cycles(20);
    last_progress = cyc;
  endtask

  function automatic bit quiet();
    if (force_valid) return 0;
    for (int v = 0; v < VCS; v++) if (cur_act[v] || vcq[v].size() > 0) return 0;
    for (int c = 0; c < TILE_DIM; c++)
      for (int v = 0; v < VCS; v++) if (row_q[c][v].size() > 0) return 0;
    if (dep_q.size() > 0 || crd_q.size() > 0) return 0;
    return dut.u_credit.crd_alloc_total == 0;
  endfunction

  task automatic drain(string what);
    int quiet_for = 0;
    last_progress = cyc;
    while (quiet_for < 30) begin
      @(posedge clk);
      quiet_for = quiet() ? quiet_for + 1 : 0;
      if (cyc - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog: nothing moved for %0d cycles during %s", WATCHDOG, what));
        dump_state();
        $fatal(1, "watchdog");
      end
    end
  endtask

  task automatic dump_state();
    for (int l = 0; l < VCS * (TILE_DIM + 1); l++) begin
      if (dut.u_lists.lst_valid[l])
        $display(
            "list %0d: ready %0d rr %0d ok %0d fill %0d started %0d disc %0d cand %0d req %0d slot %0d hd %0d tail %0d port %0d sent %0d len %0d",
            l,
            dut.u_lists.hd_ready_q[l],
            dut.u_lists.hd_rr_q[l],
            dut.u_lists.rd_ok_q[l],
            dut.u_lists.rd_fill_q[l],
            dut.u_lists.rd_started_q[l],
            dut.u_lists.lst_disc[l],
            dut.u_lists.lst_cand[l],
            dut.u_lists.lst_req[l],
            dut.u_lists.rd_slot_q[l],
            dut.u_lists.hd_slot_q[l],
            dut.u_lists.lst_tail_q[l],
            dut.u_lists.hd_port_q[l],
            dut.u_lists.rd_sent_q[l],
            dut.u_lists.hd_len_q[l]
        );
    end
    for (int v = 0; v < VCS; v++)
      $display(
          "vc %0d: sender act %0d queued %0d rsv %0d | dut alloc %0d active %0d",
          v,
          cur_act[v],
          vcq[v].size(),
          rsv_crd[v],
          dut.u_credit.crd_alloc_rsv_q[v],
          dut.u_ingress.pkt_active_q[v]
      );
    foreach (pkts[i])
      if (pkts[i].inject_cycle >= 0 && !pkts[i].delivered && pkts[i].mode != MODE_CORRUPT)
        $display(
            "undelivered packet %0d vc %0d len %0d class %0d mode %0d injected %0d",
            i,
            pkts[i].vc,
            pkts[i].len,
            pkts[i].hdr[21:20],
            pkts[i].mode,
            pkts[i].inject_cycle
        );
    $display("shared: sender %0d dut alloc %0d, free slots %0d, rr state %0d", sh_crd,
             dut.u_credit.crd_alloc_sh_q, free_slots(), dut.u_reroute.rr_state_q);
  endtask

  // cycle watchdog over the whole test
  always @(posedge clk) begin
    if (rst_n && link_up && cyc - last_progress > WATCHDOG && !quiet() && tile_hold == '0) begin
      fail($sformatf("watchdog: nothing moved for %0d cycles", WATCHDOG));
      dump_state();
      $fatal(1, "watchdog");
    end
    if (cyc > 400000) $fatal(1, "cycle limit reached");
  end

  // credits held by the sender plus space allocated equal every pool size
  task automatic check_conservation();
    int sh_size = dut.u_credit.crd_sh_size_q;
    for (int v = 0; v < VCS; v++) begin
      int size = dut.u_credit.crd_rsv_set_q[v] ? MAX_PKT : 0;
      int held = rsv_crd[v] + dut.u_credit.crd_alloc_rsv_q[v];
      if (held != size) fail($sformatf("VC %0d reserved credits %0d, pool %0d", v, held, size));
    end
    if (sh_crd + dut.u_credit.crd_alloc_sh_q != sh_size)
      fail($sformatf("shared credits %0d, pool %0d", sh_crd + dut.u_credit.crd_alloc_sh_q, sh_size
           ));
    if (vc_empty != '1) fail($sformatf("VC-empty vector %b after drain", vc_empty));
  endtask

  // outcome of every packet against its mode
  int expect_evt[EVT_CODES];

  task automatic check_packets();
    int crc_drop = 0, crc_stomp = 0;
    for (int i = 0; i < pkts.size(); i++) begin
      pkt_t p = pkts[i];
      int   reason;
      int   legal = legal_ports(p.hdr, '1, reason, bank_of(i));
      if (p.inject_cycle < 0) continue;
      if (p.deliveries > 1) fail($sformatf("packet %0d delivered %0d times", i, p.deliveries));
      case (p.mode)
        MODE_NORMAL, MODE_STOMP: begin
          if (reason != 0) begin
            if (p.delivered) fail($sformatf("packet %0d should have been contained", i));
          end else if (!p.delivered) fail($sformatf("packet %0d lost", i));
          else if (p.stomped != (p.mode == MODE_STOMP))
            fail($sformatf("packet %0d stomp %0d", i, p.stomped));
        end
        MODE_CORRUPT: begin
          if (p.delivered && !p.stomped)
            fail($sformatf("packet %0d with a bad CRC left unstomped", i));
          if (p.delivered) crc_stomp++;
          else crc_drop++;
        end
        MODE_CUT, MODE_EARLY_TAIL, MODE_NOTAIL, MODE_LINKCUT: begin
          if (reason != 0) begin
            if (p.delivered) fail($sformatf("cut packet %0d should have been contained", i));
          end else if (!p.delivered || !p.stomped)
            fail($sformatf("cut packet %0d not finished stomped", i));
        end
        MODE_OVERFLOW: if (p.delivered) fail($sformatf("overflow packet %0d delivered", i));
        default: ;
      endcase
    end
    if (evt_total(EVT_DROP_CRC) != crc_drop || evt_total(EVT_STOMP_CRC) != crc_stomp)
      fail($sformatf(
           "CRC events drop %0d stomp %0d, packets dropped %0d stomped %0d",
           evt_total(
               EVT_DROP_CRC
           ),
           evt_total(
               EVT_STOMP_CRC
           ),
           crc_drop,
           crc_stomp
           ));
    foreach (expect_evt[e]) begin
      if (e == EVT_DROP_CRC || e == EVT_STOMP_CRC || e == EVT_REROUTE || e == 0 || e == 11)
        continue;
      if (evt_total(e) != expect_evt[e])
        fail($sformatf("event %0d counted %0d, expected %0d", e, evt_total(e), expect_evt[e]));
    end
  endtask

  task automatic finish_test(string name);
    drain(name);
    wait_cycles(crd_delay + 10);
    for (int p = 0; p < RADIX; p++) begin
      if (rn_count[p][0] != 0 || rn_count[p][1] != 0)
        fail($sformatf("route count of output %0d is %0d %0d after the drain", p, rn_count[p][0],
                       rn_count[p][1]));
    end
    check_conservation();
    check_packets();
    if (errors == 0)
      $display(
          "PASS %s (%0d packets, %0d row flits, %0d cycles)", name, pkts.size(), row_flits, cyc
      );
    else $fatal(1, "FAIL %s: %0d errors", name, errors);
  endtask

  // expected events of the packets created for a test
  function automatic void expect_modes();
    foreach (pkts[i]) begin
      int reason;
      void'(legal_ports(pkts[i].hdr, '1, reason, bank_of(i)));
      case (pkts[i].mode)
        MODE_STOMP: expect_evt[EVT_STOMP_ARRIVED]++;
        MODE_CUT, MODE_EARLY_TAIL, MODE_NOTAIL: begin
          expect_evt[EVT_STOMP_FILL]++;
          expect_evt[EVT_FRAMING]++;
        end
        MODE_LINKCUT: expect_evt[EVT_STOMP_FILL]++;
        MODE_OVERFLOW: expect_evt[EVT_DROP_OVERFLOW]++;
        default: ;
      endcase
      if (pkts[i].mode != MODE_OVERFLOW && reason != 0) expect_evt[reason]++;
    end
  endfunction

  `include "inport_tests.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    $display("test %s", name);
    $fflush();
    case (name)
      "smoke": test_smoke();
      "random": test_random(1500);
      "bank": test_bank();
      "forced": test_forced();
      "early_hdr": test_early_hdr();
      "crc": test_crc();
      "overflow": test_overflow();
      "fill": test_fill();
      "link_flap": test_link_flap();
      "advert": test_advert();
      "localhop": test_localhop();
      "reroute": test_reroute();
      "rate": test_rate();
      "version_wrap": test_version_wrap();
      "remap_fence": test_remap_fence();
      "session": test_session();
      "session_full": test_session_full();
      "fence_wrap": test_fence_wrap();
      "reroute_rate": test_reroute_rate();
      "reset": test_reset();
      "reset_up": test_reset_up();
      "vc_mix": test_vc_mix();
      "c0_bank_step": test_c0_bank_step();
      "c0_bank_free": test_c0_bank_free();
      default: $fatal(1, "unknown test %s", name);
    endcase
    $finish;
  end

endmodule
