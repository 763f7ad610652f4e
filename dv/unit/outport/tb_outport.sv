// Output port unit testbench
module tb_outport;

  parameter integer RADIX = 16;

  `include "rvr_defs.vh"

  localparam integer PORT_BITS = $clog2(RADIX);
  localparam integer TILE_BITS = PORT_BITS >> 1;
  localparam integer TILE_DIM = 1 << TILE_BITS;
  localparam integer QUEUES = CLASSES * LEVELS;
  localparam integer QL_BITS = 4;
  localparam integer POOL_SHR = POOL_FLITS - QUEUES * POOL_RSV;
  localparam integer WATCHDOG_CYCLES = 4000;
  localparam integer PIPE_EDGES = 3;
  localparam integer ID_LSB = 96;
  localparam integer INDEX_LSB = 128;

  // clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT ports
  logic [TILE_DIM-1:0] til_col_valid_s8 = '0;
  logic [TILE_DIM*FLIT_BITS-1:0] til_col_data_s8;
  logic [TILE_DIM-1:0] til_col_head_s8;
  logic [TILE_DIM-1:0] til_col_tail_s8;
  logic [TILE_DIM-1:0] til_col_stomp_s8;
  logic [TILE_DIM*QL_BITS-1:0] til_col_ql_s8;
  logic [TILE_DIM-1:0] til_col_pool_s8;
  logic [TILE_DIM*PORT_BITS-1:0] til_col_inport_s8;
  logic [TILE_DIM*VC_BITS-1:0] til_col_invc_s8;
  wire [TILE_DIM-1:0] out_ccrd_valid_q;
  wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q;
  wire [TILE_DIM-1:0] out_ccrd_pool_q;
  wire rvr_out_flit_valid;
  wire [FLIT_BITS-1:0] rvr_out_flit_data;
  wire [VC_BITS-1:0] rvr_out_flit_vc;
  wire rvr_out_flit_head;
  wire rvr_out_flit_tail;
  wire rvr_out_flit_pool;
  wire rvr_out_flit_stomp;
  logic rvr_out_crd_valid = 1'b0;
  logic [VC_BITS-1:0] rvr_out_crd_vc;
  logic rvr_out_crd_pool;
  logic [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  logic [VCS-1:0] rvr_out_vc_empty;
  logic rvr_link_up = 1'b0;
  logic [QUEUES*VC_BITS-1:0] cfg_vc_map;
  logic rcf_hold = 1'b0;
  logic [QL_BITS-1:0] rcf_entry = '0;
  wire [QUEUES-1:0] out_ql_active;
  wire out_crd_excess_q;
  wire out_dep_valid_q;
  wire [PORT_BITS-1:0] out_dep_inport_q;
  wire [VC_BITS-1:0] out_dep_invc_q;
  wire out_dep_class0_q;
  wire out_evt_valid_q;
  wire [EVT_BITS-1:0] out_evt_code_q;
  wire [VCS-1:0] out_vc_empty_q;

  rvr_outport #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .til_col_valid_s8(til_col_valid_s8),
      .til_col_data_s8(til_col_data_s8),
      .til_col_head_s8(til_col_head_s8),
      .til_col_tail_s8(til_col_tail_s8),
      .til_col_stomp_s8(til_col_stomp_s8),
      .til_col_ql_s8(til_col_ql_s8),
      .til_col_pool_s8(til_col_pool_s8),
      .til_col_inport_s8(til_col_inport_s8),
      .til_col_invc_s8(til_col_invc_s8),
      .out_ccrd_valid_q(out_ccrd_valid_q),
      .out_ccrd_ql_q(out_ccrd_ql_q),
      .out_ccrd_pool_q(out_ccrd_pool_q),
      .rvr_out_flit_valid(rvr_out_flit_valid),
      .rvr_out_flit_data(rvr_out_flit_data),
      .rvr_out_flit_vc(rvr_out_flit_vc),
      .rvr_out_flit_head(rvr_out_flit_head),
      .rvr_out_flit_tail(rvr_out_flit_tail),
      .rvr_out_flit_pool(rvr_out_flit_pool),
      .rvr_out_flit_stomp(rvr_out_flit_stomp),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .rvr_out_crd_vc(rvr_out_crd_vc),
      .rvr_out_crd_pool(rvr_out_crd_pool),
      .rvr_out_crd_count(rvr_out_crd_count),
      .rvr_out_vc_empty(rvr_out_vc_empty),
      .rvr_link_up(rvr_link_up),
      .cfg_vc_map(cfg_vc_map),
      .cfg_ds_shared(10'h3FF),
      .cfg_ds_rsv(12'hFFF),
      .out_crd_excess_q(out_crd_excess_q),
      .rcf_hold(rcf_hold),
      .rcf_entry(rcf_entry),
      .rcf_fence_set(1'b0),
      .rcf_fence_vc(4'd0),
      .out_ql_active(out_ql_active),
      .out_rsv_seen_q(),
      .out_fence_q(),
      .out_fence_vc_q(),
      .out_idle_q(),
      .out_dep_valid_q(out_dep_valid_q),
      .out_dep_inport_q(out_dep_inport_q),
      .out_dep_invc_q(out_dep_invc_q),
      .out_dep_class0_q(out_dep_class0_q),
      .out_evt_valid_q(out_evt_valid_q),
      .out_evt_code_q(out_evt_code_q),
      .out_vc_empty_q(out_vc_empty_q),
      .cfg_own_role(2'd1),
      .cfg_hint_send(1'b0),
      .cfg_occ_thresh(30'd0),
      .rte_slot_hint_q(32'd0),
      .out_occ_q()
  );

  // ---------------------------------------------------------------------------
  // packets

  typedef struct {
    int row;
    int ql;
    int len;
    int inport;
    int invc;
    bit stomp;
    int pause_at;
    int seen;
    int last_seen;
    bit pool;
    int head_edge;
  } pkt_t;

  pkt_t pkts[$];
  int lane_q[TILE_DIM][QUEUES][$];
  int errors = 0;
  int released = 0;

  function automatic int map_vc(int ql);
    return int'(cfg_vc_map[ql*VC_BITS+:VC_BITS]);
  endfunction

  function automatic logic [FLIT_BITS-1:0] flit_data(int id, int index);
    logic [FLIT_BITS-1:0] d;
    logic [31:0] word;
    word = 32'h9e37_79b9 * (id + 1) ^ (index * 32'h85eb_ca6b);
    for (int k = 0; k < FLIT_BITS / 32; k++) begin
      d[k*32+:32] = word ^ (k * 32'h0101_0101);
    end
    if (index == 0) begin
      d[HDR_CLASS_LSB+:HDR_CLASS_BITS] = 2'(pkts[id].ql / LEVELS);
      d[HDR_LEN_LSB+:LEN_BITS] = 4'(pkts[id].len);
    end
    d[ID_LSB+:32] = id;
    d[INDEX_LSB+:32] = index;
    return d;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int add_packet(int row, int ql, int len, bit stomp = 0, int pause_at = 99);
    pkt_t p;
    p.row = row;
    p.ql = ql;
    p.len = len;
    p.inport = $urandom % RADIX;
    p.invc = $urandom % VCS;
    p.stomp = stomp;
    p.pause_at = pause_at;
    p.seen = 0;
    p.last_seen = 0;
    p.pool = 0;
    p.head_edge = -1;
    pkts.push_back(p);
    lane_q[row][ql].push_back(pkts.size() - 1);
    return pkts.size() - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // column channel drivers, one per tile row, with the tile's column credits

  int send_pct = 100;
  int cur_id[TILE_DIM][QUEUES];
  int cur_index[TILE_DIM][QUEUES];
  int ccrd_rsv[TILE_DIM][QUEUES];
  int ccrd_shr[TILE_DIM];

  task automatic drivers_reset();
    for (int r = 0; r < TILE_DIM; r++) begin
      ccrd_shr[r] = POOL_SHR;
      for (int q = 0; q < QUEUES; q++) begin
        cur_id[r][q] = -1;
        cur_index[r][q] = 0;
        ccrd_rsv[r][q] = POOL_RSV;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // column credits back
      for (int r = 0; r < TILE_DIM; r++) begin
        if (out_ccrd_valid_q[r]) begin
          int q;
          q = int'(out_ccrd_ql_q[r*QL_BITS+:QL_BITS]);
          if (out_ccrd_pool_q[r] == POOL_RESERVED) ccrd_rsv[r][q]++;
          else ccrd_shr[r]++;
          if (ccrd_rsv[r][q] > POOL_RSV || ccrd_shr[r] > POOL_SHR)
            fail($sformatf("column credit overflow row %0d ql %0d", r, q));
        end
      end

      for (int r = 0; r < TILE_DIM; r++) begin
        int cand[$];
        cand.delete();
        til_col_valid_s8[r] <= 1'b0;
        for (int q = 0; q < QUEUES; q++) begin
          bit has_flit;
          has_flit = (cur_id[r][q] >= 0) ?
              (cur_index[r][q] < pkts[cur_id[r][q]].pause_at || released > cur_id[r][q])
              : (lane_q[r][q].size() > 0);
          if (has_flit && (ccrd_rsv[r][q] > 0 || ccrd_shr[r] > 0)) cand.push_back(q);
        end
        if (cand.size() > 0 && ($urandom % 100) < send_pct) begin
          int q, id, index;
          bit pool;
          q = cand[$urandom%cand.size()];
          if (cur_id[r][q] < 0) begin
            cur_id[r][q] = lane_q[r][q].pop_front();
            cur_index[r][q] = 0;
          end
          id = cur_id[r][q];
          index = cur_index[r][q];
          pool = (ccrd_rsv[r][q] > 0) ? POOL_RESERVED : POOL_SHARED;
          if (pool == POOL_RESERVED) ccrd_rsv[r][q]--;
          else ccrd_shr[r]--;
          til_col_valid_s8[r] <= 1'b1;
          til_col_data_s8[r*FLIT_BITS+:FLIT_BITS] <= flit_data(id, index);
          til_col_head_s8[r] <= (index == 0);
          til_col_tail_s8[r] <= (index == pkts[id].len - 1);
          til_col_stomp_s8[r] <= (index == pkts[id].len - 1) && pkts[id].stomp;
          til_col_ql_s8[r*QL_BITS+:QL_BITS] <= QL_BITS'(q);
          til_col_pool_s8[r] <= pool;
          til_col_inport_s8[r*PORT_BITS+:PORT_BITS] <= PORT_BITS'(pkts[id].inport);
          til_col_invc_s8[r*VC_BITS+:VC_BITS] <= VC_BITS'(pkts[id].invc);
          if (index == 0) pkts[id].head_edge = cyc;
          if (index == pkts[id].len - 1) cur_id[r][q] = -1;
          else cur_index[r][q] = index + 1;
        end
      end
    end else begin
      til_col_valid_s8 <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // downstream link model: credit returns with an exact delay, advertisement on
  // link up, and a mirror of the credits the sender may hold

  typedef struct {
    int due;
    int vc;
    bit pool;
    int count;
  } crd_t;

  int crd_delay = 0;
  bit crd_hold = 0;
  int adv_rsv = MAX_PKT;
  int adv_shr = 20;
  crd_t ret_q[$];
  crd_t adv_q[$];
  int mirror_rsv[VCS];
  int mirror_shr;
  bit link_hist[$];

  // link changes are applied by the model at a clock edge, with an optional credit
  // message in the same cycle
  int link_cmd = -1;
  bit fall_credit = 0;
  crd_t fall_msg;

  task automatic link_set(bit up);
    link_cmd = up;
    while (link_cmd >= 0) @(posedge clk);
  endtask

  int inj_cycle = -1;
  crd_t inj_msg;
  int excess_seen = 0;

  always @(posedge clk) begin
    if (rst_n && out_crd_excess_q) excess_seen++;
  end

  always @(posedge clk) begin
    link_hist.push_back(rvr_link_up);
    rvr_out_vc_empty  <= VCS'($urandom);
    rvr_out_crd_valid <= 1'b0;
    if (rst_n) begin
      crd_t c;
      bit   send;
      bit   up_next;
      send = 0;
      up_next = rvr_link_up;
      if (rvr_out_flit_valid && rvr_link_up) begin
        c.due = cyc + crd_delay;
        c.vc = int'(rvr_out_flit_vc);
        c.pool = rvr_out_flit_pool;
        c.count = 1;
        ret_q.push_back(c);
      end
      if (link_cmd >= 0) begin
        rvr_link_up <= link_cmd[0];
        up_next = link_cmd[0];
        ret_q.delete();
        adv_q.delete();
        for (int v = 0; v < VCS; v++) mirror_rsv[v] = 0;
        mirror_shr = 0;
        if (link_cmd == 1) begin
          for (int v = 0; v < VCS; v++) begin
            c.vc = v;
            c.pool = POOL_RESERVED;
            c.count = adv_rsv;
            if (adv_rsv > 0) adv_q.push_back(c);
          end
          c.vc = 0;
          c.pool = POOL_SHARED;
          c.count = adv_shr;
          if (adv_shr > 0) adv_q.push_back(c);
        end else if (fall_credit) begin
          c = fall_msg;
          send = 1;
          fall_credit = 0;
        end
        link_cmd = -1;
      end else if (cyc == inj_cycle && rvr_link_up) begin
        c = inj_msg;
        send = 1;
      end else if (adv_q.size() > 0 && rvr_link_up) begin
        c = adv_q.pop_front();
        send = 1;
      end else if (ret_q.size() > 0 && !crd_hold && ret_q[0].due <= cyc && rvr_link_up) begin
        c = ret_q.pop_front();
        send = 1;
      end
      if (send) begin
        rvr_out_crd_valid <= 1'b1;
        rvr_out_crd_vc <= VC_BITS'(c.vc);
        rvr_out_crd_pool <= c.pool;
        rvr_out_crd_count <= CRD_COUNT_BITS'(c.count);
        // the mirror counts what the sender may accept, so nothing while the link is down
        if (up_next) begin
          if (c.pool == POOL_RESERVED) mirror_rsv[c.vc] += c.count;
          else mirror_shr += c.count;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // link monitor and scoreboard

  int vc_cur[VCS];
  int vc_cur_last[VCS];
  int flits_out = 0;
  int drops_seen = 0;
  int notices_seen = 0;
  int notice_count[int];
  int last_activity = 0;
  logic [VCS-1:0] vc_empty_prev;
  int reset_end = 0;

  function automatic bit link_was_down(int first, int last);
    for (int k = (first < 0 ? 0 : first); k <= last && k < link_hist.size(); k++) begin
      if (!link_hist[k]) return 1;
    end
    return 0;
  endfunction

  function automatic int notice_key(int inport, int invc, bit class0);
    return (inport << 8) | (invc << 1) | class0;
  endfunction

  always @(posedge clk) begin
    vc_empty_prev <= rvr_out_vc_empty;
    if (rst_n) begin
      if (cyc > reset_end + 1 && out_vc_empty_q !== vc_empty_prev)
        fail("out_vc_empty_q is not last cycle's vector");

      if (out_ccrd_valid_q != 0 || rvr_out_flit_valid || out_dep_valid_q) last_activity = cyc;

      if (out_dep_valid_q) begin
        int key;
        key = notice_key(int'(out_dep_inport_q), int'(out_dep_invc_q), out_dep_class0_q);
        notices_seen++;
        if (notice_count.exists(key)) notice_count[key]++;
        else notice_count[key] = 1;
      end

      if (out_evt_valid_q) begin
        if (out_evt_code_q != EVT_DROP_LINKDOWN) fail($sformatf("event code %0d", out_evt_code_q));
        drops_seen++;
      end

      if (rvr_out_flit_valid) begin
        int id, index, v;
        flits_out++;
        id = int'(rvr_out_flit_data[ID_LSB+:32]);
        index = int'(rvr_out_flit_data[INDEX_LSB+:32]);
        v = int'(rvr_out_flit_vc);
        if (id < base_id || id >= pkts.size()) begin
          fail($sformatf("unknown packet id %0d", id));
        end else begin
          // the link was up from the pick of this flit to the output register
          if (link_was_down(cyc - PIPE_EDGES, cyc - 1))
            fail($sformatf("packet %0d flit sent after link down", id));
          if (index != pkts[id].seen)
            fail($sformatf("packet %0d flit %0d, expected %0d", id, index, pkts[id].seen));
          if (rvr_out_flit_data !== flit_data(id, index))
            fail($sformatf("packet %0d flit %0d data", id, index));
          if (rvr_out_flit_head != (index == 0))
            fail($sformatf("packet %0d flit %0d head bit", id, index));
          if (rvr_out_flit_tail != (index == pkts[id].len - 1))
            fail($sformatf("packet %0d flit %0d tail bit", id, index));
          if (rvr_out_flit_stomp != (rvr_out_flit_tail && pkts[id].stomp))
            fail($sformatf("packet %0d stomp", id));
          if (v != map_vc(pkts[id].ql))
            fail($sformatf("packet %0d on VC %0d, map gives %0d", id, v, map_vc(pkts[id].ql)));
          if (index == 0) begin
            pkts[id].pool = rvr_out_flit_pool;
            if (vc_cur[v] >= 0 && !link_was_down(vc_cur_last[v] - PIPE_EDGES, cyc - 1))
              fail($sformatf("packet %0d interleaves packet %0d on VC %0d", id, vc_cur[v], v));
            // downstream allocates the whole packet from the named pool
            if (rvr_link_up) begin
              if (rvr_out_flit_pool == POOL_RESERVED) begin
                if (mirror_rsv[v] < pkts[id].len)
                  fail($sformatf("packet %0d overspends reserved credits of VC %0d", id, v));
                mirror_rsv[v] -= pkts[id].len;
              end else begin
                if (mirror_shr < pkts[id].len)
                  fail($sformatf("packet %0d overspends shared credits", id));
                mirror_shr -= pkts[id].len;
              end
            end
          end else begin
            if (rvr_out_flit_pool != pkts[id].pool)
              fail($sformatf("packet %0d pool bit changed", id));
            if (vc_cur[v] != id)
              fail($sformatf("packet %0d flit %0d without its header on VC %0d", id, index, v));
            if (link_was_down(pkts[id].last_seen - PIPE_EDGES, cyc - 1))
              fail($sformatf("packet %0d resumed after link down", id));
          end
          pkts[id].seen++;
          pkts[id].last_seen = cyc;
          vc_cur[v] = rvr_out_flit_tail ? -1 : id;
          vc_cur_last[v] = cyc;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pkts.size() - base_id > notices_seen && cyc - last_activity > WATCHDOG_CYCLES && !crd_hold)
      $fatal(
          1,
          "watchdog: no progress for %0d cycles, %0d packets, %0d notices",
          WATCHDOG_CYCLES,
          pkts.size(),
          notices_seen
      );
  end

  // ---------------------------------------------------------------------------
  // test steps

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done(int limit = 200000);
    int start;
    start = cyc;
    while (notices_seen < pkts.size() - base_id && cyc - start < limit) @(posedge clk);
    wait_cycles(10);
  endtask

  function automatic int delivered();
    int n = 0;
    for (int i = base_id; i < pkts.size(); i++) if (pkts[i].seen == pkts[i].len) n++;
    return n;
  endfunction

  task automatic final_checks();
    int expect_count[int];
    int dropped;
    wait_done();
    dropped = 0;
    for (int i = base_id; i < pkts.size(); i++) begin
      int key;
      key = notice_key(pkts[i].inport, pkts[i].invc, pkts[i].ql < LEVELS);
      if (expect_count.exists(key)) expect_count[key]++;
      else expect_count[key] = 1;
      if (pkts[i].seen != pkts[i].len) dropped++;
    end
    if (notices_seen != pkts.size() - base_id)
      fail($sformatf("%0d notices for %0d packets", notices_seen, pkts.size() - base_id));
    foreach (expect_count[k]) begin
      if (!notice_count.exists(k) || notice_count[k] != expect_count[k])
        fail($sformatf("notices for input %0d VC %0d class0 %0d", k >> 8, (k >> 1) & 15, k & 1));
    end
    if (drops_seen != dropped)
      fail($sformatf("%0d link-down drops counted, %0d packets not sent whole", drops_seen, dropped
           ));
    for (int r = 0; r < TILE_DIM; r++) begin
      if (ccrd_shr[r] != POOL_SHR)
        fail($sformatf("row %0d shared column credits %0d", r, ccrd_shr[r]));
      for (int q = 0; q < QUEUES; q++)
      if (ccrd_rsv[r][q] != POOL_RSV)
        fail($sformatf("row %0d ql %0d column credits %0d", r, q, ccrd_rsv[r][q]));
    end
    $display("packets %0d, delivered %0d, dropped %0d, flits %0d", pkts.size() - base_id,
             delivered(), dropped, flits_out);
  endtask

  // zero-load latency, from the column channel register to the output register
  task automatic test_latency();
    int id;
    link_set(1);
    wait_cycles(20);
    for (int r = 0; r < TILE_DIM; r++) begin
      for (int len = 1; len <= MAX_PKT; len += 4) begin
        id = add_packet(r, (r * 5 + len) % QUEUES, len);
        while (pkts[id].seen < pkts[id].len) @(posedge clk);
        if (pkts[id].last_seen - 1 - pkts[id].head_edge != PIPE_EDGES + len - 1)
          fail($sformatf(
               "latency: tail %0d edges after the header entered, expected %0d",
               pkts[id].last_seen - 1 - pkts[id].head_edge,
               PIPE_EDGES + len - 1
               ));
        wait_cycles(5);
      end
    end
    begin
      int head_seen;
      id = add_packet(0, 0, 1);
      while (pkts[id].seen == 0) @(posedge clk);
      head_seen = pkts[id].last_seen;
      $display("zero-load latency %0d edges (column channel register to output register)",
               head_seen - 1 - pkts[id].head_edge);
    end
    final_checks();
  endtask

  // one VC, fixed-length packets, no credit return: exactly the advertisement goes out
  function automatic int expected_packets(int len, int rsv, int shr);
    return rsv / len + shr / len;
  endfunction

  task automatic hold_and_count(int ql, int len, int count, int expect_sent);
    int first, sent;
    first = pkts.size();
    crd_hold = 1;
    for (int k = 0; k < count; k++) void'(add_packet(0, ql, len));
    wait_cycles(400);
    sent = 0;
    for (int k = first; k < pkts.size(); k++) if (pkts[k].seen > 0) sent++;
    if (sent != expect_sent)
      fail($sformatf(
           "%0d packets of %0d flits sent on advertised credits, expected %0d",
           sent,
           len,
           expect_sent
           ));
    else $display("%0d packets of %0d flits sent on the advertised credits", sent, len);
  endtask

  // credit in the cycle of the fall, link up again, advertisement
  task automatic test_crdfall();
    adv_shr = 22;
    link_set(1);
    hold_and_count(0, 3, 20, expected_packets(3, adv_rsv, adv_shr));
    // the fall and a shared credit message in the same cycle
    fall_msg.vc = 0;
    fall_msg.pool = POOL_SHARED;
    fall_msg.count = 5;
    fall_credit = 1;
    link_set(0);
    crd_hold = 0;
    wait_cycles(300);
    link_set(1);
    wait_cycles(2);
    hold_and_count(0, 3, 20, expected_packets(3, adv_rsv, adv_shr));
    crd_hold = 0;
    final_checks();
  endtask

  // reserved credits when they cover the packet, else shared
  task automatic test_shared();
    int lens[7] = '{5, 5, 4, 5, 5, 5, 3};
    int first, rsv, shr;
    bit expect_pool[7];
    bit expect_sent[7];
    adv_shr = 20;
    link_set(1);
    wait_cycles(20);
    crd_hold = 1;
    rsv = adv_rsv;
    shr = adv_shr;
    foreach (lens[k]) begin
      expect_sent[k] = 1;
      if (rsv >= lens[k]) begin
        expect_pool[k] = POOL_RESERVED;
        rsv -= lens[k];
      end else if (shr >= lens[k]) begin
        expect_pool[k] = POOL_SHARED;
        shr -= lens[k];
      end else begin
        expect_sent[k] = 0;
      end
    end
    first = pkts.size();
    foreach (lens[k]) void'(add_packet(0, 0, lens[k]));
    wait_cycles(300);
    foreach (lens[k]) begin
      if ((pkts[first+k].seen > 0) != expect_sent[k])
        fail($sformatf("shared test packet %0d sent %0d", k, pkts[first+k].seen > 0));
      else if (expect_sent[k] && pkts[first+k].pool != expect_pool[k])
        fail($sformatf("shared test packet %0d pool %0d", k, pkts[first+k].pool));
    end
    crd_hold = 0;
    final_checks();
  endtask

  // two headers for one VC in one cycle
  task automatic test_tie();
    int a, b, c;
    cfg_vc_map[3*VC_BITS+:VC_BITS] = 0;
    link_set(1);
    wait_cycles(20);
    a = add_packet(0, 0, 4);
    b = add_packet(TILE_DIM - 1, 0, 6);
    while (pkts[a].head_edge < 0 || pkts[b].head_edge < 0) @(posedge clk);
    // a third header of another class on the same VC while both are in flight
    c = add_packet(0, 3, 3);
    wait_done();
    if (pkts[a].head_edge != pkts[b].head_edge) fail("tie headers not in one cycle");
    final_checks();
  endtask

  // link down with half a packet sent
  task automatic test_linkdown();
    int a, b;
    link_set(1);
    crd_delay = 10;
    wait_cycles(20);
    a = add_packet(0, 0, MAX_PKT, 0, 4);
    while (pkts[a].seen < 4) @(posedge clk);
    wait_cycles(3);
    link_set(0);
    wait_cycles(10);
    released = a + 1;
    wait_cycles(30);
    if (pkts[a].seen != 4) fail($sformatf("half packet: %0d flits on the link", pkts[a].seen));
    if (drops_seen != 1) fail($sformatf("half packet: %0d drops counted", drops_seen));
    if (notices_seen != 1) fail($sformatf("half packet: %0d notices", notices_seen));
    // a packet that arrives while the link is down is dropped whole
    b = add_packet(1 % TILE_DIM, 0, 3);
    wait_cycles(30);
    if (pkts[b].seen != 0 || drops_seen != 2) fail("packet arriving while down not dropped once");
    link_set(1);
    for (int k = 0; k < 6; k++) void'(add_packet(k % TILE_DIM, 0, 1 + k));
    final_checks();
  endtask

  // random traffic on a fixed seed
  task automatic test_random(int count, bit flaps);
    int vc_span;
    vc_span = ($urandom % 3 == 0) ? 2 : VCS;
    for (int q = 0; q < QUEUES; q++) cfg_vc_map[q*VC_BITS+:VC_BITS] = VC_BITS'($urandom % vc_span);
    send_pct  = 30 + $urandom % 71;
    crd_delay = ($urandom % 4 == 0) ? 600 : $urandom % 64;
    adv_shr   = ($urandom % 2) ? 20 : 404;
    $display("random: map %h, send %0d%%, credit delay %0d, shared %0d, flaps %0d", cfg_vc_map,
             send_pct, crd_delay, adv_shr, flaps);
    link_set(1);
    for (int k = 0; k < count; k++) begin
      void'(add_packet(
          $urandom % TILE_DIM, $urandom % QUEUES, 1 + $urandom % MAX_PKT, ($urandom % 8) == 0
      ));
      if ($urandom % 4 == 0) wait_cycles(1 + $urandom % 3);
      if (flaps && $urandom % 150 == 0) begin
        link_set(0);
        wait_cycles($urandom % 40);
        link_set(1);
      end
    end
    final_checks();
  endtask

  // link rate on one VC: packets from two tile rows take turns without a gap, and
  // back-to-back packets of one queue follow each other without a gap at every length
  task automatic stream_rate(int rows, int len, int count, output real rate);
    int first, start_cycle, end_cycle;
    first = pkts.size();
    for (int k = 0; k < count; k++) void'(add_packet(k % rows, 0, len));
    while (pkts[first].seen == 0) @(posedge clk);
    start_cycle = cyc;
    while (pkts[pkts.size()-1].seen < len) @(posedge clk);
    end_cycle = cyc;
    rate = real'(count * len - 1) / real'(end_cycle - start_cycle);
  endtask

  task automatic test_stream();
    real two_rows, one_queue;
    adv_shr   = 404;
    crd_delay = 0;
    link_set(1);
    wait_cycles(20);
    stream_rate(2, 3, 200, two_rows);
    wait_done();
    $display("one VC, 3-flit packets from two rows: %0.3f flits per cycle", two_rows);
    if (two_rows < 0.999)
      fail($sformatf("one VC from two rows runs at %0.3f flits per cycle", two_rows));
    for (int len = 1; len <= 9; len++) begin
      stream_rate(1, len, 120, one_queue);
      wait_done();
      $display("one VC, %0d-flit packets from one queue: %0.3f flits per cycle", len, one_queue);
      if (one_queue < 0.999)
        fail($sformatf("one queue of %0d-flit packets runs at %0.3f flits per cycle", len,
                       one_queue));
    end
    final_checks();
  endtask

  // Every queue maps to one of two VCs, so both VCs are mostly busy with their tails
  // at the queue heads while other headers wait for them. A grant to a VC whose tail
  // is not picked in the same cycle must not stand.
  task automatic test_contend();
    for (int q = 0; q < QUEUES; q++) cfg_vc_map[q*VC_BITS+:VC_BITS] = VC_BITS'(q % 2);
    adv_shr   = 404;
    crd_delay = 0;
    link_set(1);
    wait_cycles(20);
    for (int k = 0; k < 1200; k++)
      void'(add_packet($urandom % TILE_DIM, $urandom % QUEUES, 1 + $urandom % 3));
    final_checks();
  endtask

  // reset in mid-traffic, then a header in the first cycle after reset
  int base_id = 0;

  task automatic test_reset();
    int id;
    adv_shr   = 20;
    crd_delay = 30;
    link_set(1);
    for (int k = 0; k < 300; k++) begin
      void'(add_packet($urandom % TILE_DIM, $urandom % QUEUES, 1 + $urandom % MAX_PKT));
      if ($urandom % 3 == 0) wait_cycles(1);
    end
    wait_cycles(50);
    link_set(0);
    rst_n <= 1'b0;
    wait_cycles(1);
    // everything in flight is lost with the reset
    base_id = pkts.size();
    for (int r = 0; r < TILE_DIM; r++) for (int q = 0; q < QUEUES; q++) lane_q[r][q].delete();
    drivers_reset();
    for (int v = 0; v < VCS; v++) vc_cur[v] = -1;
    notices_seen = 0;
    drops_seen   = 0;
    notice_count.delete();
    wait_cycles(3);
    rst_n <= 1'b1;
    reset_end = cyc;
    id = add_packet(0, 0, 2);
    link_set(1);
    if (pkts[id].head_edge != reset_end + 1)
      fail($sformatf(
           "first header after reset sent at edge %0d, reset ended at %0d",
           pkts[id].head_edge,
           reset_end
           ));
    for (int k = 0; k < 300; k++) begin
      void'(add_packet($urandom % TILE_DIM, $urandom % QUEUES, 1 + $urandom % MAX_PKT));
      if ($urandom % 3 == 0) wait_cycles(1);
    end
    final_checks();
  endtask


  // One queue, 1-flit packets, reserved credits only and none returned: a grant in
  // every cycle while the credits fall from 9 through 0, then nothing.
  task automatic test_crdstep();
    int first, sent, prev_cycle;
    adv_shr = 0;
    link_set(1);
    wait_cycles(20);
    crd_hold = 1;
    first = pkts.size();
    for (int k = 0; k < 12; k++) void'(add_packet(0, 0, 1));
    wait_cycles(100);
    sent = 0;
    prev_cycle = -1;
    for (int k = first; k < pkts.size(); k++) begin
      if (pkts[k].seen > 0) begin
        sent++;
        if (pkts[k].pool != POOL_RESERVED) fail($sformatf("crdstep packet %0d not reserved", k));
        if (prev_cycle >= 0 && pkts[k].last_seen != prev_cycle + 1)
          fail($sformatf("crdstep packet %0d left %0d cycles after the one before", k,
                         pkts[k].last_seen - prev_cycle));
        prev_cycle = pkts[k].last_seen;
      end
    end
    if (sent != MAX_PKT) fail($sformatf("crdstep: %0d packets sent on 9 credits", sent));
    // mixed lengths on 9 credits: 1, 1, 1, 5 fit, then 1 fits and 1 does not
    crd_hold = 0;
    wait_done();
    crd_hold = 1;
    link_set(0);
    wait_cycles(5);
    link_set(1);
    wait_cycles(20);
    first = pkts.size();
    foreach (mixed_lens[k]) void'(add_packet(1 % TILE_DIM, 0, mixed_lens[k]));
    wait_cycles(100);
    foreach (mixed_lens[k]) begin
      if ((pkts[first+k].seen > 0) != (k < 5))
        fail($sformatf("crdstep mixed packet %0d of %0d flits sent %0d", k, mixed_lens[k],
                       pkts[first+k].seen > 0));
    end
    crd_hold = 0;
    final_checks();
  endtask

  int mixed_lens[6] = '{1, 1, 1, 5, 1, 1};


  // One queue streams 9-flit packets on a VC while a header of another tile row
  // waits for the same VC. The follow-on and the waiting header meet in one
  // arbiter, so the header leaves well before the stream ends.
  task automatic test_followfair();
    int first, b, start, waited;
    adv_shr = 404;
    crd_delay = 0;
    link_set(1);
    wait_cycles(20);
    first = pkts.size();
    for (int k = 0; k < 80; k++) void'(add_packet(0, 3, MAX_PKT));
    wait_cycles(60);
    b = add_packet(1 % TILE_DIM, 3, 2);
    while (pkts[b].head_edge < 0) @(posedge clk);
    while (pkts[b].seen == 0) @(posedge clk);
    waited = cyc - pkts[b].head_edge;
    $display("followfair: the other row's header waited %0d cycles", waited);
    if (waited > 300) fail($sformatf("followfair: header waited %0d cycles", waited));
    if (pkts[pkts.size()-2].seen == MAX_PKT) fail("followfair: the stream ended first");
    final_checks();
  endtask

  // Credit returns that land in grant cycles, at every delay of the return loop, and
  // link falls with a credit message in the cycle of the fall.
  task automatic test_crdmeet();
    adv_shr = 0;
    link_set(1);
    for (int delay = 0; delay < 14; delay++) begin
      crd_delay = delay;
      wait_cycles(20);
      for (int k = 0; k < 40; k++) void'(add_packet(k % TILE_DIM, (k % 2) * 3, 1 + (k % 3)));
      wait_done();
    end
    // A reserved message of 3 for a VC that holds 9, added one cycle after, in and
    // one cycle before the cycle in which a 5-flit header takes 5 of them. At zero
    // load the header is granted in its column channel cycle, and a message is
    // added in the cycle after it is on the pins. Only the message added before the
    // grant lifts the VC above 9.
    for (int d = 1; d <= 3; d++) begin
      int c0, id, excess_before;
      link_set(0);
      wait_cycles(5);
      crd_hold = 1;
      link_set(1);
      wait_cycles(30);
      excess_before = excess_seen;
      inj_msg.vc = 3;
      inj_msg.pool = POOL_RESERVED;
      inj_msg.count = 3;
      c0 = cyc;
      inj_cycle = c0 + 2;
      wait_cycles(1 + d);
      id = add_packet(0, 3, 5);
      wait_cycles(20);
      if (pkts[id].seen != 5) fail($sformatf("crdmeet offset %0d: packet not sent", d));
      if (excess_seen - excess_before != (d == 3 ? 1 : 0))
        fail($sformatf("crdmeet offset %0d: %0d excess reports", d, excess_seen - excess_before));
      inj_cycle = -1;
      crd_hold = 0;
      wait_done();
    end
    adv_shr = 12;
    for (int round = 0; round < 8; round++) begin
      crd_delay = round;
      for (int k = 0; k < 30; k++) void'(add_packet(k % TILE_DIM, k % QUEUES, 1 + (k % MAX_PKT)));
      wait_cycles(10 + round * 3);
      fall_msg.vc = round % VCS;
      fall_msg.pool = round[0] ? POOL_SHARED : POOL_RESERVED;
      fall_msg.count = 1 + round;
      fall_credit = 1;
      link_set(0);
      wait_cycles(20);
      link_set(1);
      wait_done();
    end
    final_checks();
  endtask

  // A follow-on grant that takes exactly the last credits of the VC, from the
  // reserved pool and then from the shared pool.
  task automatic test_followlast();
    int a, b, c;
    for (int pass = 0; pass < 2; pass++) begin
      adv_rsv = pass == 0 ? MAX_PKT : 0;
      adv_shr = pass == 0 ? 0 : MAX_PKT;
      link_set(0);
      wait_cycles(5);
      link_set(1);
      wait_cycles(20);
      crd_hold = 1;
      a = add_packet(0, 0, 4);
      b = add_packet(0, 0, 5);
      c = add_packet(0, 0, 1);
      wait_cycles(60);
      if (pkts[b].seen != 5) fail($sformatf("followlast pass %0d: second packet not sent", pass));
      else if (pkts[b].last_seen - pkts[a].last_seen != 5)
        fail($sformatf("followlast pass %0d: gap of %0d cycles before the second packet", pass,
                       pkts[b].last_seen - pkts[a].last_seen - 5));
      if (pkts[b].pool != (pass == 0 ? POOL_RESERVED : POOL_SHARED))
        fail($sformatf("followlast pass %0d: pool %0d", pass, pkts[b].pool));
      if (pkts[c].seen != 0) fail($sformatf("followlast pass %0d: third packet sent", pass));
      crd_hold = 0;
      wait_done();
    end
    adv_rsv = MAX_PKT;
    final_checks();
  endtask

  // A remap hold that rises at every offset against arriving and waiting headers of
  // its queue. Once the queue has no packet in progress, no header of it may leave
  // until the hold drops. The entry is moved to another VC while held, as the
  // controller does, and released. The output registers the hold, so the queue can
  // still be granted in the first held cycle and shows busy two edges later, which is
  // when the controller first reads it. That no grant is made once the allocator's copy
  // of the hold is up is asserted in the bound checker.
  bit hold_quiet = 0;
  int hold_entry = 0;

  always @(posedge clk) begin
    if (rst_n && rvr_out_flit_valid && rvr_out_flit_head && hold_quiet) begin
      int id;
      id = int'(rvr_out_flit_data[ID_LSB+:32]);
      if (id >= 0 && id < pkts.size() && pkts[id].ql == hold_entry)
        fail($sformatf("header of held queue %0d sent after its queue was idle", hold_entry));
    end
  end

  task automatic test_holdrise();
    adv_shr = 404;
    crd_delay = 4;
    link_set(1);
    wait_cycles(20);
    for (int round = 0; round < 24; round++) begin
      int entry, new_vc;
      int lone, released_at;
      entry = round % QUEUES;
      for (int k = 0; k < 16; k++)
        void'(add_packet($urandom % TILE_DIM,
                         (k % 3 == 0 && round % 2 == 0) ? entry :
                         (entry + 1 + $urandom % (QUEUES - 1)) % QUEUES, 1 + $urandom % MAX_PKT));
      wait_cycles(round % 7);
      if (round % 2 == 1) wait_done();
      hold_entry = entry;
      rcf_entry <= QL_BITS'(entry);
      rcf_hold <= 1'b1;
      wait_cycles(3);
      while (out_ql_active[entry]) @(posedge clk);
      wait_cycles(3);
      hold_quiet = 1;
      wait_cycles(4);
      new_vc = (map_vc(entry) + 1 + $urandom % (VCS - 1)) % VCS;
      if (round % 2 == 0) begin
        cfg_vc_map[entry*VC_BITS+:VC_BITS] <= VC_BITS'(new_vc);
        wait_cycles(3 + $urandom % 5);
        hold_quiet = 0;
        rcf_hold <= 1'b0;
        wait_cycles(1);
      end else begin
        // With the output otherwise idle, a header of the held queue that waits
        // is granted in the first cycle that the new map entry is in the allocator's
        // input copy, which is also the first cycle without the hold there, one
        // edge after both change at the port.
        lone = add_packet(round % TILE_DIM, entry, 1);
        while (pkts[lone].head_edge < 0) @(posedge clk);
        wait_cycles(4);
        hold_quiet = 0;
        cfg_vc_map[entry*VC_BITS+:VC_BITS] <= VC_BITS'(new_vc);
        rcf_hold <= 1'b0;
        released_at = cyc;
        while (pkts[lone].seen == 0) @(posedge clk);
        if (pkts[lone].last_seen != released_at + 2 + PIPE_EDGES)
          fail($sformatf("holdrise: header left %0d edges after the release, expected %0d",
                         pkts[lone].last_seen - released_at, 2 + PIPE_EDGES));
        wait_cycles(1);
      end
    end
    final_checks();
  endtask

  // Two tile rows take turns on one VC with 1-flit and 2-flit packets, so each handoff
  // is granted against a VC that is still pending.
  task automatic test_turns();
    real rate;
    adv_shr   = 404;
    crd_delay = 0;
    link_set(1);
    wait_cycles(20);
    for (int len = 1; len <= 2; len++) begin
      stream_rate(2, len, 200, rate);
      wait_done();
      $display("turns: %0d-flit packets from two rows: %0.3f flits per cycle", len, rate);
      if (rate < 0.999) fail($sformatf("turns: %0d-flit packets at %0.3f flits per cycle", len, rate));
    end
    final_checks();
  endtask

  // Two queues of different tile rows race for the last reserved credits of one VC,
  // with no shared credits and no credit returned. With one credit only the first
  // header leaves, and the second leaves once a credit comes back. With two credits
  // both leave on reserved credits, the second one or two cycles after the first. The
  // second cycle is the first owner's follow-on request with nothing behind it, which
  // can win the handoff arbiter once.
  task automatic test_lastrace();
    for (int credits = 1; credits <= 2; credits++) begin
      int a, b, first, second;
      adv_rsv = credits;
      adv_shr = 0;
      crd_delay = 30;
      link_set(0);
      wait_cycles(5);
      link_set(1);
      wait_cycles(20);
      crd_hold = 1;
      a = add_packet(0, 4, 1);
      b = add_packet(TILE_DIM - 1, 4, 1);
      wait_cycles(40);
      if ((pkts[a].seen > 0) == (pkts[b].seen > 0) && credits == 1)
        fail($sformatf("lastrace: %0d and %0d flits sent on one credit", pkts[a].seen, pkts[b].seen));
      if (credits == 2) begin
        if (pkts[a].seen == 0 || pkts[b].seen == 0) fail("lastrace: two credits, not both sent");
        else if (pkts[a].last_seen == pkts[b].last_seen ||
                 pkts[a].last_seen - pkts[b].last_seen > 2 ||
                 pkts[b].last_seen - pkts[a].last_seen > 2)
          fail($sformatf("lastrace: headers %0d cycles apart", pkts[b].last_seen - pkts[a].last_seen));
      end
      first  = (pkts[a].seen > 0) ? a : b;
      second = (first == a) ? b : a;
      if (pkts[first].seen > 0 && pkts[first].pool != POOL_RESERVED)
        fail("lastrace: first packet not on reserved credits");
      crd_hold = 0;
      while (pkts[second].seen == 0) @(posedge clk);
      if (pkts[second].pool != POOL_RESERVED) fail("lastrace: second packet not on reserved credits");
      $display("lastrace: %0d reserved credits, second header %0d cycles after the first", credits,
               pkts[second].last_seen - pkts[first].last_seen);
      wait_done();
    end
    adv_rsv = MAX_PKT;
    final_checks();
  endtask

  // Grants of two VCs on the shared pool in consecutive cycles, with no reserved
  // credits. With exactly the shared credits for both packets both leave; with one
  // credit short only one leaves until credits come back. Then one arrival on a VC
  // with 5 reserved and 100 shared credits.
  task automatic test_sharedrace();
    for (int short_by = 0; short_by <= 1; short_by++) begin
      int a, b;
      adv_rsv = 0;
      adv_shr = 9 - short_by;
      crd_delay = 20;
      link_set(0);
      wait_cycles(5);
      link_set(1);
      wait_cycles(20);
      crd_hold = 1;
      a = add_packet(0, 1, 4);
      b = add_packet(TILE_DIM - 1, 2, 5);
      wait_cycles(40);
      if (short_by == 0) begin
        if (pkts[a].seen != 4 || pkts[b].seen != 5) fail("sharedrace: both fit, not both sent");
        else if (pkts[a].pool != POOL_SHARED || pkts[b].pool != POOL_SHARED)
          fail("sharedrace: a packet not on shared credits");
      end else if ((pkts[a].seen > 0) == (pkts[b].seen > 0)) begin
        fail($sformatf("sharedrace: one credit short, %0d and %0d flits sent", pkts[a].seen,
                       pkts[b].seen));
      end
      $display("sharedrace: %0d shared credits, %0d and %0d flits sent", adv_shr, pkts[a].seen,
               pkts[b].seen);
      crd_hold = 0;
      wait_done();
    end
    // An arrival covered at the maximum length by the shared pool still takes the
    // reserved credits that cover its own length.
    begin
      int c;
      adv_rsv = 5;
      adv_shr = 100;
      link_set(0);
      wait_cycles(5);
      link_set(1);
      wait_cycles(20);
      crd_hold = 1;
      c = add_packet(0, 5, 3);
      wait_cycles(20);
      if (pkts[c].seen != 3 || pkts[c].pool != POOL_RESERVED)
        fail("sharedrace: 3-flit arrival with 5 reserved credits not sent on reserved credits");
      crd_hold = 0;
      wait_done();
    end
    adv_rsv = MAX_PKT;
    adv_shr = 20;
    final_checks();
  endtask

  // Headers reach an empty pool from 3 cycles before the link fall to 8 cycles after it,
  // through the low period and the rise. The link stays low for 4 cycles, the least the
  // interface allows, so the header that arrives with the rise is granted in the last
  // low cycle with the rise in its write cycle. Every header granted with the link low
  // in its grant or write cycle is dropped whole, and after each rise the advertisement
  // must be usable whole. Offsets count edges in the drivers' numbering, in which the
  // link model changes rvr_link_up at edge fall_edge.
  int fall_edge = -1;
  int rise_edge = -1;

  task automatic test_grantfall();
    adv_rsv = MAX_PKT;
    adv_shr = 20;
    crd_delay = 8;
    link_set(1);
    wait_cycles(20);
    for (int offset = -3; offset <= 8; offset++) begin
      int q, id;
      q  = 9 + (offset & 1);
      id = -1;
      if (offset <= 0) begin
        id = add_packet(offset & 1, q, 4);
        wait_cycles(-offset);
      end
      link_set(0);
      fall_edge = cyc - 1;
      for (int k = 1; k <= 8; k++) begin
        if (k == offset) id = add_packet(offset & 1, q, 4);
        if (k == 4) begin
          link_set(1);
          rise_edge = cyc - 1;
        end else begin
          wait_cycles(1);
        end
      end
      while (pkts[id].head_edge < 0) @(posedge clk);
      $display("grantfall: header %0d edges after the fall, rise %0d edges after it",
               pkts[id].head_edge - fall_edge, rise_edge - fall_edge);
      if (pkts[id].head_edge - fall_edge != offset || rise_edge - fall_edge != 4)
        fail("grantfall: header or rise not at the planned edge");
      wait_cycles(30);
      if (offset >= -2 && offset <= 4 && pkts[id].seen != 0)
        fail($sformatf("grantfall: header %0d edges after the fall sent %0d flits", offset,
                       pkts[id].seen));
      if (offset >= 5 && pkts[id].seen != 4)
        fail($sformatf("grantfall: header %0d edges after the fall not sent whole", offset));
      crd_hold = 0;
      wait_done();
      hold_and_count(q, 3, 12, expected_packets(3, adv_rsv, adv_shr));
      crd_hold = 0;
      wait_done();
      link_set(0);
      wait_cycles(5);
      link_set(1);
      wait_cycles(20);
    end
    final_checks();
  endtask

  // A map entry moves to another VC while the link is down and the entry's queue owns
  // its old VC (allowed with the link disabled). Entry 3 of row 0 owns VC 3 with packet
  // X and has header Y behind it. Entry 6 of row 1 owns VC 6 with packet Z still
  // arriving. Entry 3 then moves to VC 6. When X's tail is picked, Y must wait for VC
  // 6 rather than follow X on VC 3, and every queue must end up idle.
  task automatic test_mapmove();
    int x, y, z, start;
    link_set(1);
    wait_cycles(20);
    link_set(0);
    wait_cycles(5);
    x = add_packet(0, 3, MAX_PKT, 0, 4);
    y = add_packet(0, 3, 2);
    z = add_packet(1 % TILE_DIM, 6, MAX_PKT, 0, 4);
    start = cyc;
    while (!(out_ql_active[3] && out_ql_active[6]) && cyc - start < 100) @(posedge clk);
    if (!(out_ql_active[3] && out_ql_active[6])) fail("mapmove: X and Z not both in progress");
    cfg_vc_map[3*VC_BITS+:VC_BITS] <= VC_BITS'(6);
    wait_cycles(5);
    released = x + 1;
    wait_cycles(30);
    released = z + 1;
    start = cyc;
    while (out_ql_active != 0 && cyc - start < 200) @(posedge clk);
    if (out_ql_active != 0) fail($sformatf("mapmove: queues %h still busy", out_ql_active));
    wait_done();
    if (drops_seen != 3) fail($sformatf("mapmove: %0d drops for 3 packets", drops_seen));
    link_set(1);
    wait_cycles(20);
    for (int k = 0; k < 8; k++) void'(add_packet(k % TILE_DIM, (k % 2) ? 3 : 6, 1 + k));
    final_checks();
    if (out_ql_active != 0) fail($sformatf("mapmove: queues %h busy at the end", out_ql_active));
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int v = 0; v < VCS; v++) begin
      vc_cur[v] = -1;
      vc_cur_last[v] = 0;
    end
    for (int q = 0; q < QUEUES; q++) cfg_vc_map[q*VC_BITS+:VC_BITS] = VC_BITS'(q);
    drivers_reset();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    reset_end = cyc;
    wait_cycles(5);
    $display("tb_outport RADIX %0d test %s seed %0d", RADIX, name, seed);
    case (name)
      "latency": test_latency();
      "crdfall": test_crdfall();
      "shared": test_shared();
      "tie": test_tie();
      "linkdown": test_linkdown();
      "random": test_random(1500, 0);
      "flaps": test_random(1500, 1);
      "stream": test_stream();
      "contend": test_contend();
      "reset": test_reset();
      "crdstep": test_crdstep();
      "crdmeet": test_crdmeet();
      "followlast": test_followlast();
      "holdrise": test_holdrise();
      "followfair": test_followfair();
      "turns": test_turns();
      "lastrace": test_lastrace();
      "sharedrace": test_sharedrace();
      "grantfall": test_grantfall();
      "mapmove": test_mapmove();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", name, errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule
