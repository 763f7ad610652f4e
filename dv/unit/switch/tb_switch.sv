// Switch unit testbench: TILE_DIM x TILE_DIM tiles between lane drivers and column sinks
`timescale 1ns / 1ps

module tb_switch;

  parameter integer RADIX = 16;

  `include "rvr_defs.vh"

  localparam integer PORT_BITS = $clog2(RADIX);
  localparam integer TILE_BITS = PORT_BITS / 2;
  localparam integer TILE_DIM = 1 << TILE_BITS;
  localparam integer TILES = TILE_DIM * TILE_DIM;
  localparam integer LANES = TILES * TILE_DIM;
  localparam integer QL_BITS = 4;
  localparam integer SHARED = POOL_FLITS - VCS * POOL_RSV;
  localparam integer ROW_SHARED = POOL_FLITS - VCS * ROW_POOL_RSV;
  localparam integer RSV_BITS = $clog2(POOL_RSV + 1);
  localparam integer SHARED_BITS = $clog2(SHARED + 1);
  localparam integer WATCHDOG = 3000;
  localparam integer ARB_T3 = 16;

  // A row credit on the wires in cycle n is counted by the input at the end of n, and
  // the flit it allows is granted in n+1 and is on the row bus in n+3. The lane
  // drivers hold every credit back that long, so the row credit loop is the input's.
  localparam integer INPUT_CREDIT_LAG = 3;

  // The output writes a flit in the cycle it is on the column channel, pops it one
  // cycle later at the earliest, and its credit reaches the tile two cycles after that.
  localparam integer OUTPUT_CREDIT_LAG = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer                       errors = 0;
  integer                       cycle = 0;
  integer                       seed;

  // row lanes, per input port
  reg     [          RADIX-1:0] row_valid;
  reg     [RADIX*FLIT_BITS-1:0] row_data;
  reg     [RADIX*TILE_BITS-1:0] row_col;
  reg     [RADIX*TILE_BITS-1:0] row_orow;
  reg     [  RADIX*VC_BITS-1:0] row_vc;
  reg     [        RADIX*2-1:0] row_level;
  reg     [        RADIX*2-1:0] row_class;
  reg     [          RADIX-1:0] row_head;
  reg     [          RADIX-1:0] row_tail;
  reg     [          RADIX-1:0] row_stomp;
  reg     [          RADIX-1:0] row_pool;

  // tile outputs and column credits, tile-major
  wire    [          LANES-1:0] rcrd_valid;
  wire    [  LANES*VC_BITS-1:0] rcrd_vc;
  wire    [          LANES-1:0] rcrd_pool;
  wire    [          LANES-1:0] col_valid;
  wire    [LANES*FLIT_BITS-1:0] col_data;
  wire    [          LANES-1:0] col_head;
  wire    [          LANES-1:0] col_tail;
  wire    [          LANES-1:0] col_stomp;
  wire    [  LANES*QL_BITS-1:0] col_ql;
  wire    [          LANES-1:0] col_pool;
  wire    [LANES*PORT_BITS-1:0] col_inport;
  wire    [  LANES*VC_BITS-1:0] col_invc;
  reg     [          LANES-1:0] ccrd_valid;
  reg     [  LANES*QL_BITS-1:0] ccrd_ql;
  reg     [          LANES-1:0] ccrd_pool;

  genvar t;
  generate
    for (t = 0; t < TILES; t = t + 1) begin : g_tile
      localparam integer ROW = t >> TILE_BITS;
      localparam integer COL = t & (TILE_DIM - 1);
      localparam integer FIRST = ROW * TILE_DIM;

      localparam [TILE_BITS-1:0] TILE_ROW = ROW[TILE_BITS-1:0];
      localparam [TILE_BITS-1:0] TILE_COL = COL[TILE_BITS-1:0];

      rvr_tile #(
          .RADIX(RADIX)
      ) u_tile (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_tile_row(TILE_ROW),
          .cfg_tile_col(TILE_COL),
          .inp_row_valid_s6(row_valid[FIRST+:TILE_DIM]),
          .inp_row_data_s6(row_data[FIRST*FLIT_BITS+:TILE_DIM*FLIT_BITS]),
          .inp_row_col_s6(row_col[FIRST*TILE_BITS+:TILE_DIM*TILE_BITS]),
          .inp_row_orow_s6(row_orow[FIRST*TILE_BITS+:TILE_DIM*TILE_BITS]),
          .inp_row_vc_s6(row_vc[FIRST*VC_BITS+:TILE_DIM*VC_BITS]),
          .inp_row_level_s6(row_level[FIRST*2+:TILE_DIM*2]),
          .inp_row_class_s6(row_class[FIRST*2+:TILE_DIM*2]),
          .inp_row_head_s6(row_head[FIRST+:TILE_DIM]),
          .inp_row_tail_s6(row_tail[FIRST+:TILE_DIM]),
          .inp_row_stomp_s6(row_stomp[FIRST+:TILE_DIM]),
          .inp_row_pool_s6(row_pool[FIRST+:TILE_DIM]),
          .til_rcrd_valid_q(rcrd_valid[t*TILE_DIM+:TILE_DIM]),
          .til_rcrd_vc_q(rcrd_vc[t*TILE_DIM*VC_BITS+:TILE_DIM*VC_BITS]),
          .til_rcrd_pool_q(rcrd_pool[t*TILE_DIM+:TILE_DIM]),
          .til_col_valid_s8(col_valid[t*TILE_DIM+:TILE_DIM]),
          .til_col_data_s8(col_data[t*TILE_DIM*FLIT_BITS+:TILE_DIM*FLIT_BITS]),
          .til_col_head_s8(col_head[t*TILE_DIM+:TILE_DIM]),
          .til_col_tail_s8(col_tail[t*TILE_DIM+:TILE_DIM]),
          .til_col_stomp_s8(col_stomp[t*TILE_DIM+:TILE_DIM]),
          .til_col_ql_s8(col_ql[t*TILE_DIM*QL_BITS+:TILE_DIM*QL_BITS]),
          .til_col_pool_s8(col_pool[t*TILE_DIM+:TILE_DIM]),
          .til_col_inport_s8(col_inport[t*TILE_DIM*PORT_BITS+:TILE_DIM*PORT_BITS]),
          .til_col_invc_s8(col_invc[t*TILE_DIM*VC_BITS+:TILE_DIM*VC_BITS]),
          .out_ccrd_valid_q(ccrd_valid[t*TILE_DIM+:TILE_DIM]),
          .out_ccrd_ql_q(ccrd_ql[t*TILE_DIM*QL_BITS+:TILE_DIM*QL_BITS]),
          .out_ccrd_pool_q(ccrd_pool[t*TILE_DIM+:TILE_DIM])
      );
    end
  endgenerate

  // ------------------------------------------------------------------
  // models

  typedef struct {
    logic [FLIT_BITS-1:0] data;
    bit head;
    bit tail;
    bit stomp;
    int out;
    int cls;
    int level;
    int sent;
  } flit_t;

  typedef struct {
    int ql;
    bit pool;
    int due;
  } ret_t;

  typedef struct {
    int p;
    int c;
    int v;
    bit pool;
    int due;
  } row_ret_t;

  // lane drivers: packets waiting per (input, VC, tile column), row pool credits
  flit_t pending[RADIX][VCS][TILE_DIM][$];
  int rsv_credit[RADIX][TILE_DIM][VCS];
  int shared_credit[RADIX][TILE_DIM];
  int pending_flits[RADIX];
  int seq[RADIX][VCS];
  row_ret_t row_returns[$];

  // scoreboard: flits expected per (input, VC, output), in lane order
  flit_t expected[RADIX][VCS][RADIX][$];
  int outstanding;

  // column sinks per (output, tile row)
  ret_t returns[RADIX][TILE_DIM][$];
  int sink_rsv_used[RADIX][TILE_DIM][VCS];
  int sink_shared_used[RADIX][TILE_DIM];
  bit lane_owned[RADIX][TILE_DIM][VCS];
  int lane_owner[RADIX][TILE_DIM][VCS];
  int sink_delay[RADIX];
  int sink_jitter;
  bit [VCS-1:0] sink_stall[RADIX];

  // traffic knobs
  int gen_load;  // percent of cycles an input makes a new packet
  int gen_pattern;
  int gen_limit;
  bit gen_on;
  int send_percent;

  localparam integer PATTERN_UNIFORM = 0;
  localparam integer PATTERN_HOT_COLUMN = 1;
  localparam integer PATTERN_STREAM = 2;

  // measurement
  int delivered;
  int last_progress;
  int max_latency;
  int min_latency;
  int stream_count;
  int launch_cycles;
  int multi_launch_cycles;

  function automatic int orow_of(int out);
    return out >> TILE_BITS;
  endfunction

  function automatic int col_of(int out);
    return out & (TILE_DIM - 1);
  endfunction

  // one packet from input p on VC v to output out
  task automatic make_packet(int p, int v, int out, int cls, int level, int len);
    flit_t f;
    for (int k = 0; k < len; k++) begin
      f.data = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        8'(p),
        4'(v),
        8'(out),
        12'(seq[p][v]),
        16'(k)
      };
      f.head = (k == 0);
      f.tail = (k == len - 1);
      f.stomp = f.tail && (($urandom % 50) == 0);
      f.out = out;
      f.cls = cls;
      f.level = level;
      f.sent = 0;
      pending[p][v][col_of(out)].push_back(f);
    end
    pending_flits[p] += len;
    seq[p][v]++;
  endtask

  task automatic reset_models();
    for (int p = 0; p < RADIX; p++) begin
      pending_flits[p] = 0;
      sink_delay[p] = 0;
      sink_stall[p] = '0;
      for (int v = 0; v < VCS; v++) begin
        seq[p][v] = 0;
        for (int c = 0; c < TILE_DIM; c++) begin
          pending[p][v][c].delete();
          rsv_credit[p][c][v] = ROW_POOL_RSV;
        end
        for (int o = 0; o < RADIX; o++) expected[p][v][o].delete();
      end
      for (int c = 0; c < TILE_DIM; c++) shared_credit[p][c] = ROW_SHARED;
      for (int r = 0; r < TILE_DIM; r++) begin
        returns[p][r].delete();
        sink_shared_used[p][r] = 0;
        for (int q = 0; q < VCS; q++) begin
          sink_rsv_used[p][r][q] = 0;
          lane_owned[p][r][q] = 0;
        end
      end
    end
    row_returns.delete();
    outstanding = 0;
    sink_jitter = 0;
    gen_on = 0;
    send_percent = 100;
  endtask

  task automatic fail(string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // ------------------------------------------------------------------
  // per-cycle engine, at the falling edge so the tiles see stable inputs

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      observe_credits();
      observe_columns();
      drive_sinks();
      generate_traffic();
      drive_lanes();
      if (outstanding > 0 && cycle - last_progress > WATCHDOG) begin
        fail("watchdog: no flit delivered");
        $display("FAIL tb_switch: %0d errors", errors);
        $finish;
      end
      if (outstanding == 0) last_progress = cycle;
    end else begin
      row_valid  = '0;
      ccrd_valid = '0;
    end
  end

  task automatic observe_credits();
    for (int tile = 0; tile < TILES; tile++) begin
      for (int i = 0; i < TILE_DIM; i++) begin
        int lane = tile * TILE_DIM + i;
        if (rcrd_valid[lane]) begin
          row_ret_t ret;
          ret.p = (tile >> TILE_BITS) * TILE_DIM + i;
          ret.c = tile & (TILE_DIM - 1);
          ret.v = rcrd_vc[lane*VC_BITS+:VC_BITS];
          ret.pool = rcrd_pool[lane];
          ret.due = cycle + INPUT_CREDIT_LAG;
          row_returns.push_back(ret);
        end
      end
    end

    // credits that have reached the input's counters
    while (row_returns.size() != 0 && row_returns[0].due <= cycle) begin
      row_ret_t ret = row_returns.pop_front();
      if (ret.pool == POOL_RESERVED) begin
        rsv_credit[ret.p][ret.c][ret.v]++;
        if (rsv_credit[ret.p][ret.c][ret.v] > ROW_POOL_RSV)
          fail($sformatf("row credit overflow p%0d c%0d v%0d", ret.p, ret.c, ret.v));
      end else begin
        shared_credit[ret.p][ret.c]++;
        if (shared_credit[ret.p][ret.c] > ROW_SHARED)
          fail($sformatf("row shared credit overflow p%0d c%0d", ret.p, ret.c));
      end
    end
  endtask

  task automatic observe_columns();
    int launched;
    for (int tile = 0; tile < TILES; tile++) begin
      int r = tile >> TILE_BITS;
      int c = tile & (TILE_DIM - 1);
      launched = 0;
      for (int j = 0; j < TILE_DIM; j++) begin
        int lane = tile * TILE_DIM + j;
        if (col_valid[lane]) begin
          int o = j * TILE_DIM + c;
          int p = col_inport[lane*PORT_BITS+:PORT_BITS];
          int v = col_invc[lane*VC_BITS+:VC_BITS];
          int ql = col_ql[lane*QL_BITS+:QL_BITS];
          flit_t f;
          launched++;
          if ((p >> TILE_BITS) != r) fail($sformatf("inport %0d on tile row %0d", p, r));
          if (expected[p][v][o].size() == 0) begin
            fail($sformatf("unexpected flit at output %0d from p%0d v%0d", o, p, v));
            continue;
          end
          f = expected[p][v][o].pop_front();
          outstanding--;
          delivered++;
          last_progress = cycle;
          if (f.data !== col_data[lane*FLIT_BITS+:FLIT_BITS] || f.head != col_head[lane] ||
              f.tail != col_tail[lane] || f.stomp != col_stomp[lane] || ql != f.cls * 3 + f.level)
            fail($sformatf("flit mismatch at output %0d from p%0d v%0d", o, p, v));
          if (f.head) begin
            int latency = cycle - f.sent;
            if (latency > max_latency) max_latency = latency;
            if (latency < min_latency) min_latency = latency;
          end
          if (v == 0 && o == 0) stream_count++;

          // lane ownership at the sink
          if (ql < VCS) begin
            if (f.head) begin
              if (lane_owned[o][r][ql])
                fail($sformatf("header on owned lane o%0d r%0d ql%0d", o, r, ql));
              lane_owned[o][r][ql] = !f.tail;
              lane_owner[o][r][ql] = p * VCS + v;
            end else begin
              if (!lane_owned[o][r][ql] || lane_owner[o][r][ql] != p * VCS + v)
                fail($sformatf("interleaved packets on lane o%0d r%0d ql%0d", o, r, ql));
              if (f.tail) lane_owned[o][r][ql] = 0;
            end
          end

          // column pool occupancy against the credits
          if (col_pool[lane] == POOL_RESERVED) begin
            sink_rsv_used[o][r][ql]++;
            if (sink_rsv_used[o][r][ql] > POOL_RSV)
              fail($sformatf("column reserved overdrawn o%0d r%0d", o, r));
          end else begin
            sink_shared_used[o][r]++;
            if (sink_shared_used[o][r] > SHARED)
              fail($sformatf("column shared overdrawn o%0d r%0d", o, r));
          end
          begin
            ret_t ret;
            ret.ql = ql;
            ret.pool = col_pool[lane];
            ret.due = cycle + sink_delay[o] + ((sink_jitter > 0) ? ($urandom % (sink_jitter + 1)) : 0);
            returns[o][r].push_back(ret);
          end
        end
      end
      if (launched > 0) launch_cycles++;
      if (launched > 1) multi_launch_cycles++;
    end
  endtask

  // column credits back to the tiles, at most one per (output, tile row) per cycle
  task automatic drive_sinks();
    ccrd_valid = '0;
    for (int o = 0; o < RADIX; o++) begin
      for (int r = 0; r < TILE_DIM; r++) begin
        int lane = (r * TILE_DIM + col_of(o)) * TILE_DIM + orow_of(o);
        for (int k = 0; k < returns[o][r].size(); k++) begin
          ret_t ret = returns[o][r][k];
          if (ret.due <= cycle && !sink_stall[o][ret.ql]) begin
            ccrd_valid[lane] = 1'b1;
            ccrd_ql[lane*QL_BITS+:QL_BITS] = ret.ql;
            ccrd_pool[lane] = ret.pool;
            if (ret.pool == POOL_RESERVED) sink_rsv_used[o][r][ret.ql]--;
            else sink_shared_used[o][r]--;
            returns[o][r].delete(k);
            break;
          end
        end
      end
    end
  endtask

  task automatic generate_traffic();
    if (!gen_on) return;
    for (int p = 0; p < RADIX; p++) begin
      if (pending_flits[p] < gen_limit && ($urandom % 100) < gen_load) begin
        int v = $urandom % VCS;
        int out;
        int len = 1 + ($urandom % MAX_PKT);
        case (gen_pattern)
          PATTERN_HOT_COLUMN: out = ($urandom % TILE_DIM) * TILE_DIM;
          default: out = $urandom % RADIX;
        endcase
        make_packet(p, v, out, v / LEVELS, $urandom % LEVELS, len);
      end
    end
  endtask

  // one flit per input per cycle, from any (VC, column) that holds a row pool credit
  task automatic drive_lanes();
    row_valid = '0;
    for (int p = 0; p < RADIX; p++) begin
      int choices[$];
      if (($urandom % 100) >= send_percent) continue;
      for (int v = 0; v < VCS; v++) begin
        for (int c = 0; c < TILE_DIM; c++) begin
          if (pending[p][v][c].size() != 0 && (rsv_credit[p][c][v] > 0 || shared_credit[p][c] > 0))
            choices.push_back(v * TILE_DIM + c);
        end
      end
      if (choices.size() != 0) begin
        int pick = choices[$urandom%choices.size()];
        int v = pick / TILE_DIM;
        int c = pick % TILE_DIM;
        flit_t f = pending[p][v][c].pop_front();
        bit pool = (rsv_credit[p][c][v] > 0) ? POOL_RESERVED : POOL_SHARED;
        if (pool == POOL_RESERVED) rsv_credit[p][c][v]--;
        else shared_credit[p][c]--;
        pending_flits[p]--;
        f.sent = cycle;
        expected[p][v][f.out].push_back(f);
        outstanding++;
        row_valid[p] = 1'b1;
        row_data[p*FLIT_BITS+:FLIT_BITS] = f.data;
        row_col[p*TILE_BITS+:TILE_BITS] = TILE_BITS'(c);
        row_orow[p*TILE_BITS+:TILE_BITS] = TILE_BITS'(orow_of(f.out));
        row_vc[p*VC_BITS+:VC_BITS] = VC_BITS'(v);
        row_level[p*2+:2] = 2'(f.level);
        row_class[p*2+:2] = 2'(f.cls);
        row_head[p] = f.head;
        row_tail[p] = f.tail;
        row_stomp[p] = f.stomp;
        row_pool[p] = pool;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // checks at the end of a case

  bit [TILES-1:0] tile_full_bits;

  generate
    for (t = 0; t < TILES; t = t + 1) begin : g_probe
      always @(*) begin
        tile_full_bits[t] = (g_tile[t].u_tile.u_alloc.rsv_credit_q ==
                             {(TILE_DIM * VCS) {RSV_BITS'(POOL_RSV)}})
            && (g_tile[t].u_tile.u_alloc.shared_credit_q == {TILE_DIM{SHARED_BITS'(SHARED)}});
      end
    end
  endgenerate

  task automatic drain(string name);
    int start = cycle;
    gen_on = 0;
    for (int o = 0; o < RADIX; o++) sink_stall[o] = '0;
    while ((outstanding > 0 || busy_models()) && cycle - start < 20000) @(negedge clk);
    repeat (10) @(negedge clk);
    if (outstanding > 0 || busy_models()) fail($sformatf("%s: traffic did not drain", name));
    check_credits(name);
  endtask

  function automatic bit busy_models();
    if (row_returns.size() != 0) return 1;
    for (int p = 0; p < RADIX; p++) begin
      if (pending_flits[p] != 0) return 1;
      for (int r = 0; r < TILE_DIM; r++) if (returns[p][r].size() != 0) return 1;
    end
    return 0;
  endfunction

  task automatic check_credits(string name);
    int bad = 0;
    for (int p = 0; p < RADIX; p++) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        if (shared_credit[p][c] != ROW_SHARED) bad++;
        for (int v = 0; v < VCS; v++) if (rsv_credit[p][c][v] != ROW_POOL_RSV) bad++;
      end
      for (int r = 0; r < TILE_DIM; r++) begin
        if (sink_shared_used[p][r] != 0) bad++;
        for (int q = 0; q < VCS; q++) if (sink_rsv_used[p][r][q] != 0 || lane_owned[p][r][q]) bad++;
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d row credit or column pool counts not back", name, bad));
    if (tile_full_bits != '1)
      fail($sformatf("%s: tile column credits not back (%b)", name, tile_full_bits));
    $display("%s: credits conserved check done, %0d flits delivered", name, delivered);
  endtask

  // ------------------------------------------------------------------
  // cases

  task automatic do_reset();
    rst_n = 1'b0;
    reset_models();
    row_valid  = '0;
    ccrd_valid = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic case_zero_load();
    delivered   = 0;
    max_latency = 0;
    min_latency = 1 << 30;
    for (int k = 0; k < 20; k++) begin
      int p = $urandom % RADIX;
      int out = $urandom % RADIX;
      make_packet(p, $urandom % VCS, out, $urandom % CLASSES, $urandom % LEVELS,
                  1 + ($urandom % MAX_PKT));
      repeat (30) @(negedge clk);
    end
    drain("zero_load");
    $display("zero_load: header latency lane to column channel %0d..%0d edges (budget 3)",
             min_latency, max_latency);
    if (max_latency != 3 || min_latency != 3) fail("zero-load latency is not 3 edges");
  endtask

  task automatic case_random(string name, int load, int delay, int jitter, int send, int cycles);
    gen_pattern = PATTERN_UNIFORM;
    gen_load = load;
    gen_limit = 40;
    gen_on = 1;
    send_percent = send;
    sink_jitter = jitter;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = delay;
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      // stall one output now and then to back the tiles up
      if (k % 500 == 250) sink_stall[$urandom%RADIX] = '1;
      if (k % 500 == 400) for (int o = 0; o < RADIX; o++) sink_stall[o] = '0;
    end
    drain(name);
  endtask

  // all inputs and VCs of every row aim at one tile column
  task automatic case_hot_column();
    int start_count = delivered;
    gen_pattern = PATTERN_HOT_COLUMN;
    gen_load = 60;
    gen_limit = 60;
    gen_on = 1;
    sink_jitter = 0;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = 0;
    launch_cycles = 0;
    multi_launch_cycles = 0;
    repeat (6000) @(negedge clk);
    drain("hot_column");
    $display(
        "hot_column: %0d flits, tile cycles with launches %0d, with several column channels %0d",
        delivered - start_count, launch_cycles, multi_launch_cycles);
    report_waits("hot_column");
  endtask

  // VC 0 of input 0 streams to output 0 while other VCs hold the shared space of
  // both its row pool and its column pool
  task automatic case_stream();
    int  window = 2000;
    int  blocked_out = TILE_DIM;  // same tile column as output 0, tile row 1
    int  count;
    real rate;
    gen_on = 0;
    sink_jitter = 0;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = 0;
    sink_stall[blocked_out] = '1;
    sink_stall[0] = '1;
    sink_stall[0][0] = 1'b0;
    for (int k = 0; k < 30; k++) begin
      for (int v = 1; v < VCS; v++) make_packet(0, v, blocked_out, v / LEVELS, v % LEVELS, MAX_PKT);
      for (int v = 3; v < VCS; v++) make_packet(1, v, 0, v / LEVELS, v % LEVELS, MAX_PKT);
    end
    repeat (300) @(negedge clk);
    for (int k = 0; k < 400; k++) make_packet(0, 0, 0, 0, 0, MAX_PKT);
    repeat (200) @(negedge clk);
    count = stream_count;
    repeat (window) @(negedge clk);
    rate = real'(stream_count - count) / real'(window);
    $display(
        "stream: VC 0 rate %0.3f flits/cycle with shared space held (row shared %0d, column shared used %0d)",
        rate, shared_credit[0][0], sink_shared_used[0][0]);
    if (shared_credit[0][0] != 0) fail("stream: row pool shared space was not held by blocked VCs");
    if (rate < 0.99) fail("stream: VC 0 did not stream at full rate");
    drop_stream_rest();
    drain("stream");
  endtask

  // drop the stream's packets not yet started, so the drain is short
  task automatic drop_stream_rest();
    int keep = 0;
    while (pending[0][0][0].size() != 0 && !pending[0][0][0][$].head) @(negedge clk);
    while (keep < pending[0][0][0].size() && !pending[0][0][0][keep].head) keep++;
    pending_flits[0] -= pending[0][0][0].size() - keep;
    while (pending[0][0][0].size() > keep) void'(pending[0][0][0].pop_back());
  endtask

  // VC 0 of input 0 streams to output 0 on its reserved column credits alone, with
  // credits returned as late as the output returns them. Input 1 fills the shared
  // space of the same column pool with packets of stalled queues, and the row pool
  // keeps its shared space.
  task automatic case_column_stream();
    int  window = 2000;
    int  count;
    real rate;
    gen_on = 0;
    sink_jitter = 0;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = 0;
    sink_delay[0] = OUTPUT_CREDIT_LAG;
    sink_stall[0] = '1;
    sink_stall[0][0] = 1'b0;
    for (int k = 0; k < 30; k++)
      for (int v = 3; v < VCS; v++) make_packet(1, v, 0, v / LEVELS, v % LEVELS, MAX_PKT);
    repeat (300) @(negedge clk);
    for (int k = 0; k < 400; k++) make_packet(0, 0, 0, 0, 0, MAX_PKT);
    repeat (200) @(negedge clk);
    count = stream_count;
    repeat (window) @(negedge clk);
    rate = real'(stream_count - count) / real'(window);
    $display("column_stream: VC 0 rate %0.3f flits/cycle with the column shared space held (%0d used)",
             rate, sink_shared_used[0][0]);
    if (sink_shared_used[0][0] != SHARED)
      fail("column_stream: column pool shared space was not held by stalled queues");
    if (rate < 0.99) fail("column_stream: VC 0 did not stream at full rate on reserved column credits");
    drop_stream_rest();
    drain("column_stream");
  endtask

  // Input 0 streams back-to-back packets on VC 0 to output 0 while input 1 of the
  // same tile row sends packets of the same class and level to output 0 from VC 3.
  // The lane must change hands at the tails, so that input 1 gets through between
  // the stream's packets and does not wait for the stream to end.
  task automatic case_lane_share();
    int streamed;
    int left;
    int since = 0;
    int worst_run = 0;
    gen_on = 0;
    sink_jitter = 0;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = 0;
    for (int k = 0; k < 200; k++) make_packet(0, 0, 0, 0, 0, MAX_PKT);
    repeat (40) @(negedge clk);
    for (int k = 0; k < 20; k++) make_packet(1, 3, 0, 0, 0, MAX_PKT);
    streamed = stream_count;
    left = expected_or_pending(1, 3);
    while (left > 0 && pending[0][0][0].size() > 0) begin
      @(negedge clk);
      if (expected_or_pending(1, 3) < left) since = 0;
      else since += stream_count - streamed;
      if (since > worst_run) worst_run = since;
      streamed = stream_count;
      left = expected_or_pending(1, 3);
    end
    $display("lane_share: input 1 %0s during the stream, at most %0d stream flits between two of its flits",
             left == 0 ? "finished" : "did not finish", worst_run);
    if (left > 0) fail("lane_share: input 1 waited for the stream on input 0 to end");
    if (worst_run > 2 * MAX_PKT)
      fail($sformatf("lane_share: %0d stream flits between two of input 1's flits", worst_run));
    drain("lane_share");
  endtask

  // flits of input p on VC v not yet delivered
  function automatic int expected_or_pending(int p, int v);
    int n = 0;
    for (int c = 0; c < TILE_DIM; c++) n += pending[p][v][c].size();
    for (int o = 0; o < RADIX; o++) n += expected[p][v][o].size();
    return n;
  endfunction

  // One queue alone fills a stalled column pool. A queue head stays eligible on
  // shared credits once its reserved ones are gone, so the pool must hold the
  // queue's reserved flits and the whole shared space before the lane stops.
  task automatic case_column_fill();
    gen_on = 0;
    sink_jitter = 0;
    for (int o = 0; o < RADIX; o++) sink_delay[o] = 0;
    sink_stall[0][0] = 1'b1;
    for (int k = 0; k < 2 * (POOL_RSV + SHARED) / MAX_PKT + 1; k++)
      make_packet(0, 0, 0, 0, 0, MAX_PKT);
    repeat (300) @(negedge clk);
    $display("column_fill: column pool holds %0d reserved and %0d shared flits of one queue",
             sink_rsv_used[0][0][0], sink_shared_used[0][0]);
    if (sink_rsv_used[0][0][0] != POOL_RSV || sink_shared_used[0][0] != SHARED)
      fail("column_fill: one queue did not fill its reserved and the shared column space");
    drain("column_fill");
  endtask

  // reset in mid-traffic, then a flit in the first cycle after release
  task automatic case_reset_mid_traffic();
    gen_pattern = PATTERN_UNIFORM;
    gen_load = 40;
    gen_limit = 40;
    gen_on = 1;
    sink_jitter = 3;
    repeat (700) @(negedge clk);
    do_reset();
    make_packet(0, 0, RADIX - 1, 0, 0, 3);
    @(negedge clk);
    drain("reset_mid_traffic");
  endtask

  task automatic report_waits(string name);
    int worst = 0;
    for (int k = 0; k < TILES; k++) if (tile_worst_wait[k] > worst) worst = tile_worst_wait[k];
    $display("%s: longest row pool head wait %0d cycles ready to go, bound %0d", name, worst,
             g_tile[0].u_tile.u_alloc.u_rvr_tile_alloc_chk.HEAD_BOUND);
    $display(
        "%s: arbiter bounds asserted throughout, %0d grants for queue picks, %0d for column picks",
        name, ARB_T3 + VCS - 1, ARB_T3 + TILE_DIM - 1);
  endtask

  int tile_worst_wait[TILES];
  generate
    for (t = 0; t < TILES; t = t + 1) begin : g_wait
      always @(*) tile_worst_wait[t] = g_tile[t].u_tile.u_alloc.u_rvr_tile_alloc_chk.worst_wait;
    end
  endgenerate

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    row_valid = '0;
    row_data = '0;
    row_col = '0;
    row_orow = '0;
    row_vc = '0;
    row_level = '0;
    row_class = '0;
    row_head = '0;
    row_tail = '0;
    row_stomp = '0;
    row_pool = '0;
    ccrd_valid = '0;
    ccrd_ql = '0;
    ccrd_pool = '0;
    delivered = 0;
    stream_count = 0;
    last_progress = 0;
    gen_limit = 40;
    gen_load = 0;
    gen_pattern = PATTERN_UNIFORM;
    do_reset();

    case_zero_load();
    case_random("random_light", 10, 0, 0, 100, 3000);
    case_random("random_backpressure", 30, 8, 24, 90, 6000);
    case_random("random_full", 60, 2, 4, 100, 6000);
    case_hot_column();
    case_stream();
    case_column_stream();
    case_lane_share();
    case_column_fill();
    case_reset_mid_traffic();

    if (errors == 0) $display("PASS tb_switch RADIX=%0d seed=%0d", RADIX, seed);
    else $display("FAIL tb_switch RADIX=%0d seed=%0d: %0d errors", RADIX, seed, errors);
    $finish;
  end

endmodule
