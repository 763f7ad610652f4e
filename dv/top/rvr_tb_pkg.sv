// Top-level testbench: packets, reference model, scoreboard and link controls
package rvr_tb_pkg;

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  localparam integer MAX_PORTS = 64;
  localparam integer MASK_SETTLE = 32;

  // Occupancy window of an adaptive decision around the header's first cycle
  // on the wire. The router's levels are three cycles old at the decision.
  // Its credit counters take a credit message up to CRD_LAG cycles after the
  // pins show it and a packet's credits up to HDR_LEAD cycles before its
  // header shows, so at any one cycle they can miss recent credits and lack
  // the next packet at once. HDR_LEAD covers an allocated packet that waits
  // behind a whole packet of another VC on the link.
  localparam integer OCC_HIST = 64;
  localparam integer OCC_BEFORE = 8;
  localparam integer OCC_AFTER = 3;
  localparam integer CRD_LAG = 4;
  localparam integer HDR_LEAD = MAX_PKT + 3;
  localparam integer HINT_LOG = 32;
  localparam integer OCC_TRACE = 20;

  // The interface does not say from which cycle's counters an output takes
  // the hint it writes into a header. We accept the counters of any cycle
  // from HINT_BEFORE cycles before the header shows on the output pins up to
  // that cycle, each bounded from the pins as for a decision.
  localparam integer HINT_BEFORE = 8;

  // A role change ends no later than this many cycles after the last header
  // routed to the port under the old role has left, and no earlier than
  // ROLE_MIN_CYCLES after its write. One cycle is added for the sampling of
  // the pins.
  localparam integer ROLE_AFTER_HEAD = 8 + 1;
  localparam integer ROLE_MIN_CYCLES = 14;

  // event codes that have a total register, 1 up to EVT_TOTALS - 1
  localparam integer EVT_TOTALS = 16;

  // adaptive selection registers
  localparam [15:0] HINT_CFG_ADDR = REG_HINT_CFG;
  localparam [15:0] OCC_THRESH_ADDR = REG_OCC_THRESH;

  typedef bit [FLIT_BITS-1:0] flit_t;

  // framing faults a link model can put on the wire
  typedef enum int {
    FRAME_NONE,
    FRAME_EARLY_TAIL,
    FRAME_MISSING_TAIL,
    FRAME_HEADER_EARLY,
    FRAME_STRAY,
    FRAME_BAD_LENGTH
  } frame_kind_t;

  // shared state of the testbench
  longint unsigned cycle;
  int errors;
  int error_limit = 20;
  bit quiet;

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors >= error_limit) begin
      $display("ERROR: %0d errors, stopping", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void tb_note(string msg);
    if (!quiet) $display("[%0d] %s", cycle, msg);
  endfunction

  // CRC-32 of IEEE 802.3, reflected, table driven
  bit [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_init();
    bit [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = i;
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      crc_table[i] = c;
    end
    crc_table_ready = 1;
  endfunction

  function automatic bit [31:0] crc_byte(bit [31:0] crc, bit [7:0] data);
    return crc_table[(crc[7:0]^data)] ^ (crc >> 8);
  endfunction

  // check value of the common CRC-32
  function automatic bit crc_self_test();
    string s = "123456789";
    bit [31:0] c = 32'hFFFF_FFFF;
    if (!crc_table_ready) crc_init();
    for (int i = 0; i < s.len(); i++) c = crc_byte(c, s[i]);
    return (~c) == 32'hCBF4_3926;
  endfunction

  // header field access
  function automatic int hdr_len(flit_t h);
    return int'(h[HDR_LEN_LSB+:LEN_BITS]);
  endfunction

  function automatic int hdr_class(flit_t h);
    return int'(h[HDR_CLASS_LSB+:HDR_CLASS_BITS]);
  endfunction

  function automatic bit [HDR_DEST_BITS-1:0] hdr_dest(flit_t h);
    return h[HDR_DEST_LSB+:HDR_DEST_BITS];
  endfunction

  function automatic bit [31:0] hdr_rw(flit_t h);
    return h[HDR_RW_LSB+:HDR_RW_BITS];
  endfunction

  function automatic bit [31:0] make_rw(int phase, bit local_hop, bit nonmin, int vgroup, bit epoch,
                                        int hops);
    bit [31:0] rw = '0;
    rw[RW_PHASE_LSB+:RW_PHASE_BITS] = phase[RW_PHASE_BITS-1:0];
    rw[RW_LOCAL_BIT] = local_hop;
    rw[RW_NONMIN_BIT] = nonmin;
    rw[RW_VGROUP_LSB+:RW_VGROUP_BITS] = vgroup[RW_VGROUP_BITS-1:0];
    rw[RW_EPOCH_BIT] = epoch;
    rw[RW_HOPS_LSB+:RW_HOPS_BITS] = hops[RW_HOPS_BITS-1:0];
    return rw;
  endfunction

  function automatic bit [19:0] make_dest(int group, int router, int terminal);
    bit [19:0] d;
    d[HDR_GROUP_LSB+:HDR_GROUP_BITS] = group[HDR_GROUP_BITS-1:0];
    d[HDR_ROUTER_LSB+:HDR_ROUTER_BITS] = router[HDR_ROUTER_BITS-1:0];
    d[HDR_TERM_LSB+:HDR_TERM_BITS] = terminal[HDR_TERM_BITS-1:0];
    return d;
  endfunction

  typedef class rvr_route_pred;

  // One packet as injected: flit contents are exactly what goes on the wire.
  class rvr_packet;
    int unsigned id;
    longint unsigned seq;
    int src_port;
    int vc;
    int len;
    flit_t flit[MAX_PKT];

    // faults
    bit corrupt_crc;
    bit stomp_in;
    frame_kind_t frame;
    int frame_at;
    int force_pool;
    int stray_flits;

    // filled in by the link model and scoreboard
    bit pool;
    int sent;
    int cut_at;
    bit injected;
    longint unsigned inject_cycle;
    int mask_gen;
    int table_gen;
    bit strict;
    int kind;
    int bank;
    bit restamp;
    int cand_n;
    int cand_port[CANDIDATES];
    int cand_vc[CANDIDATES];
    bit [31:0] cand_rw[CANDIDATES];
    rvr_route_pred pred;
    bit relaxed_route;
    bit head_seen;
    bit partial_seen;
    int partial_port;
    bit wire_lost;
    bit delivered;
    bit stomp_out;
    longint unsigned head_out_cycle;

    function new();
      frame = FRAME_NONE;
      force_pool = -1;
      cut_at = -1;
    endfunction

    function int cls();
      return hdr_class(flit[0]);
    endfunction

    function bit [19:0] dest();
      return hdr_dest(flit[0]);
    endfunction

    function bit [31:0] crc();
      bit [31:0] c = 32'hFFFF_FFFF;
      int last;
      if (!crc_table_ready) crc_init();
      for (int f = 0; f < len; f++) begin
        last = (f == len - 1) ? 60 : 64;
        for (int b = 0; b < last; b++) begin
          if (f == 0 && b >= 4 && b < 8) c = crc_byte(c, 8'h00);
          else c = crc_byte(c, flit[f][8*b+:8]);
        end
      end
      return ~c;
    endfunction

    function void seal();
      flit[len-1][TAIL_CRC_LSB+:CRC_BITS] = crc();
    endfunction
  endclass

  // Expected route of a packet in one router. The legal list holds one entry
  // per port. The choice fields say which of them the routing mode may take.
  class rvr_route_pred;
    int kind;
    int bank;
    bit restamp;
    int n;
    int port[CANDIDATES];
    int vc[CANDIDATES];
    bit [31:0] rw[CANDIDATES];

    // choice among the legal candidates
    int mode;
    int cls;
    int hash;
    bit source;
    bit from_group;
    bit legal[CANDIDATES];
    int cand_port[CANDIDATES];
    int cand_slot[CANDIDATES];
    bit [MAX_PORTS-1:0] win;
    bit costed;
    int m_lo;
    int m_hi;
    bit either;
    bit rescue;
    string occ_note;

    // source decision: Valiant summary for every group the prefetch can hold
    int v_lo[int];
    int v_hi[int];
    bit [MAX_PORTS-1:0] v_win[int];

    function new();
      m_lo = -1;
      m_hi = -1;
    endfunction

    function int find(int p);
      for (int k = 0; k < n; k++) if (port[k] == p) return k;
      return -1;
    endfunction
  endclass

  typedef struct {
    longint unsigned t;
    int value;
  } hint_event_t;

  // hint fields of a header sent by a local output in cycle t
  typedef struct {
    int port;
    int slot;
    int value;
    longint unsigned t;
  } hint_sent_t;

  // A role change of a usable port, as software saw it. The new role came
  // into force (or the change ended with ABORT) after end_lo and by end_hi.
  typedef struct {
    int port;
    int old_role;
    int new_role;
    longint unsigned write_cycle;
    longint unsigned end_lo;
    longint unsigned end_hi;
    bit ended;
    bit aborted;
    bit old_seen;
    longint unsigned last_old_head;
  } role_change_t;

  // A PORT_CFG write that changed a role at once, for example to disabled.
  // Packets already routed to the port still leave with the old role's word.
  typedef struct {
    int port;
    int old_role;
    longint unsigned cycle;
  } role_write_t;

  // XOR of the ten 2-bit slices of the destination
  function automatic int hash_slot(bit [19:0] d);
    bit [1:0] x = '0;
    for (int i = 0; i < 10; i++) x ^= d[2*i+:2];
    return int'(x);
  endfunction

  // Ports that a least-cost choice may take when each cost is only known to
  // lie in [lo, hi]. With ordered set, ties go to the first candidate in
  // circular order from start, otherwise any tied candidate may win.
  function automatic bit [MAX_PORTS-1:0] least_cost(bit legal[CANDIDATES], int port[CANDIDATES],
                                                    int lo[CANDIDATES], int hi[CANDIDATES],
                                                    int start, bit ordered);
    bit [MAX_PORTS-1:0] win = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      bit ok = legal[k];
      int pk = (k - start + CANDIDATES) % CANDIDATES;
      for (int j = 0; j < CANDIDATES && ok; j++) begin
        int pj = (j - start + CANDIDATES) % CANDIDATES;
        if (j == k || !legal[j]) continue;
        if (ordered && pj < pk) ok = lo[k] < hi[j];
        else ok = lo[k] <= hi[j];
      end
      if (ok) win[port[k]] = 1;
    end
    return win;
  endfunction

  function automatic int popcount64(bit [MAX_PORTS-1:0] m);
    int c = 0;
    for (int i = 0; i < MAX_PORTS; i++) c += m[i];
    return c;
  endfunction

  // Transaction-level model of the routing decision, mirroring what software
  // has programmed through the registers.
  class rvr_ref_model;
    int radix;
    int buf_flits;
    int own_group;
    int own_router;
    int hop_limit;
    int role[MAX_PORTS];
    bit enable[MAX_PORTS];
    bit link_en[MAX_PORTS];
    int slot[MAX_PORTS];
    bit link_up[MAX_PORTS];
    bit [3:0] vc_map[MAX_PORTS][VCS];
    bit role_pend[MAX_PORTS];
    int role_busy_port;
    role_change_t role_log[$];
    role_write_t role_writes[$];
    bit [11:0] rsv_vc[MAX_PORTS];
    int class_mode[CLASSES];
    int bank_state[BANKS];
    int active_bank;
    bit [GROUP_ENTRY_BITS-1:0] group_tbl[BANKS][GROUPS];
    bit [ROUTER_ENTRY_BITS-1:0] router_tbl[BANKS][ROUTERS];
    bit [TERM_ENTRY_BITS-1:0] term_tbl[BANKS][TERMINALS];
    int mask_gen;
    int table_gen;
    longint unsigned mask_change_cycle;
    longint unsigned table_change_cycle;
    int route_version;

    // adaptive selection
    int class_bias[CLASSES];
    bit nonmin_modes_used;
    int occ_thresh[3];
    int hint_age;
    bit hint_send;
    longint unsigned commit_cycle;
    int held_hist[MAX_PORTS][CLASSES][OCC_HIST];
    longint credit_hist[MAX_PORTS][CLASSES][OCC_HIST];
    hint_event_t hint_log[MAX_PORTS][GLOBAL_SLOTS][$];
    int hint_next_slot[MAX_PORTS];
    int group_list[BANKS][$];
    int group_list_gen[BANKS];

    function new(int radix_in, int buf_in);
      radix = radix_in;
      buf_flits = buf_in;
      reset();
    endfunction

    // register and table state after reset
    function void reset();
      own_group  = 0;
      own_router = 0;
      hop_limit  = HOP_LIMIT_RESET;
      for (int p = 0; p < MAX_PORTS; p++) begin
        role[p] = ROLE_DISABLED;
        enable[p] = 0;
        link_en[p] = 0;
        slot[p] = 0;
        link_up[p] = 0;
        rsv_vc[p] = 12'hFFF;
        role_pend[p] = 0;
        for (int v = 0; v < VCS; v++) vc_map[p][v] = v[3:0];
        for (int s = 0; s < GLOBAL_SLOTS; s++) hint_log[p][s].delete();
        hint_next_slot[p] = 0;
      end
      for (int c = 0; c < CLASSES; c++) begin
        class_mode[c] = MODE_DETERMINISTIC;
        class_bias[c] = 0;
      end
      nonmin_modes_used = 0;
      for (int k = 0; k < 3; k++) occ_thresh[k] = (k + 1) * (buf_flits - 81) / 4;
      hint_age  = HINT_AGE_RESET;
      hint_send = 0;
      bank_state[0] = BANK_ACTIVE;
      bank_state[1] = BANK_STANDBY;
      active_bank   = 0;
      for (int b = 0; b < BANKS; b++) begin
        for (int g = 0; g < GROUPS; g++) group_tbl[b][g] = '0;
        for (int r = 0; r < ROUTERS; r++) router_tbl[b][r] = '0;
        for (int t = 0; t < TERMINALS; t++) term_tbl[b][t] = '0;
        group_list_gen[b] = -1;
      end
      route_version = 0;
      role_busy_port = -1;
      role_log.delete();
      role_writes.delete();
      commit_cycle = cycle;
      mask_changed();
      table_changed();
    endfunction

    function void mask_changed();
      mask_gen++;
      mask_change_cycle = cycle;
    endfunction

    function void table_changed();
      table_gen++;
      table_change_cycle = cycle;
    endfunction

    // VC remaps: a remapped level may leave on its old or its new VC while
    // the walk runs, so the pair is accepted for the rest of the test
    bit [VCS-1:0] vc_alias[MAX_PORTS][VCS];

    function bit vc_ok(int p, int predicted, int got);
      if (predicted == got) return 1;
      if (predicted >= VCS || got >= VCS) return 0;
      return vc_alias[p][predicted][got];
    endfunction

    function void remap_seen(int p, int from_vc, int to_vc);
      vc_alias[p][from_vc][to_vc] = 1;
      vc_alias[p][to_vc][from_vc] = 1;
    endfunction

    function bit port_remapped(int p);
      for (int v = 0; v < VCS; v++) if (vc_alias[p][v] != '0) return 1;
      return 0;
    endfunction

    // ---- role change of a usable port

    // the write of the new role was answered: the port leaves the candidate sets
    function void role_change_start(int p, int new_role);
      role_log.push_back('{p, role[p], new_role, cycle, 0, 0, 0, 0, 0, 0});
      role_pend[p] = 1;
      role_busy_port = p;
      mask_changed();
      route_version = (route_version + 1) % 256;
    endfunction

    // software saw the change end: the new role (or the old one after an
    // abort) is in force and the port rejoins the candidate sets
    function void role_change_end(bit aborted, longint unsigned end_lo, longint unsigned end_hi);
      int p = role_log[$].port;
      longint unsigned bound = role_log[$].write_cycle + ROLE_MIN_CYCLES;
      if (role_log[$].old_seen && role_log[$].last_old_head + ROLE_AFTER_HEAD > bound)
        bound = role_log[$].last_old_head + ROLE_AFTER_HEAD;
      if (!aborted && end_lo > bound)
        tb_error($sformatf(
                 "role change of port %0d written at %0d still pending at %0d, the last header routed to it under the old role left at %0d",
                 p,
                 role_log[$].write_cycle,
                 end_lo,
                 role_log[$].last_old_head
                 ));
      role_log[$].ended = 1;
      role_log[$].aborted = aborted;
      role_log[$].end_lo = end_lo;
      role_log[$].end_hi = end_hi;
      if (!aborted) role[p] = role_log[$].new_role;
      role_pend[p] = 0;
      role_busy_port = -1;
      if (usable(p)) begin
        mask_changed();
        route_version = (route_version + 1) % 256;
      end
    endfunction

    function bit role_changed(int p);
      foreach (role_log[i]) if (role_log[i].port == p) return 1;
      return 0;
    endfunction

    // The hop fields (phase, local flag, hop count) that a header leaves with
    // through port p match what p would write with the given role
    function bit role_fits_rw(flit_t h, int p, int with_role, bit [31:0] rw);
      int saved = role[p];
      int nphase;
      bit nlocal;
      int nhops;
      role[p] = with_role;
      void'(hop_ok(p, hdr_rw(h), h[HDR_GROUP_LSB+:HDR_GROUP_BITS], h[HDR_ROUTER_LSB+:HDR_ROUTER_BITS],
                   nphase, nlocal, nhops));
      role[p] = saved;
      if (nhops > 15) nhops = 15;
      return rw[RW_PHASE_LSB+:RW_PHASE_BITS] == nphase[RW_PHASE_BITS-1:0] &&
          rw[RW_LOCAL_BIT] == nlocal && rw[RW_HOPS_LSB+:RW_HOPS_BITS] == nhops[RW_HOPS_BITS-1:0];
    endfunction

    // Whether port p could take a decision made between cycles first and last
    // with the given role. The port has its first role up to the first write,
    // and after each change ends the role that change left in force, until the
    // next write. A pending change keeps the port out of every candidate set.
    function bit role_span_ok(int p, int with_role, longint unsigned first, longint unsigned last);
      int in_force = -1;
      longint unsigned from = 0;
      foreach (role_log[i]) begin
        role_change_t r = role_log[i];
        if (r.port != p) continue;
        if (in_force < 0) in_force = r.old_role;
        if (in_force == with_role && from <= last && r.write_cycle >= first) return 1;
        if (!r.ended) return 0;
        in_force = r.aborted ? r.old_role : r.new_role;
        from = r.end_lo + 1;
      end
      if (in_force < 0) in_force = role[p];
      return in_force == with_role && from <= last;
    endfunction

    // usable means in the candidate sets, which a pending role change leaves
    function bit usable(int p);
      return p < radix && enable[p] && role[p] != ROLE_DISABLED && link_up[p] && !role_pend[p];
    endfunction

    function bit switched_off(int p);
      return p < radix && (role[p] == ROLE_DISABLED || !enable[p] || role_pend[p]);
    endfunction

    // a port that can be usable at some time in this test
    function bit may_be_usable(int p);
      return p < radix && role[p] != ROLE_DISABLED;
    endfunction

    function void set_link_up(int p, bit up);
      if (link_up[p] != up) begin
        link_up[p] = up;
        if (!up) hint_clear(p);
        if (enable[p] && role[p] != ROLE_DISABLED && !role_pend[p]) begin
          mask_changed();
          route_version = (route_version + 1) % 256;
        end
      end
    endfunction

    // ---- occupancy and hints, as the pins show them

    function int occ_level(int held);
      return int'(held < occ_thresh[0]) + int'(held < occ_thresh[1]) + int'(held < occ_thresh[2]);
    endfunction

    // credits output p holds this cycle, shared and reserved per VC, and the
    // credits sent to it so far
    function void sample_held(int p, int shared, int rsv[VCS], longint sum_shared,
                              longint sum_rsv[VCS]);
      for (int c = 0; c < CLASSES; c++) begin
        int held = shared;
        longint sent = sum_shared;
        for (int l = 0; l < LEVELS; l++) begin
          held += rsv[vc_map[p][c*LEVELS+l]];
          sent += sum_rsv[vc_map[p][c*LEVELS+l]];
        end
        held_hist[p][c][cycle%OCC_HIST] = held;
        credit_hist[p][c][cycle%OCC_HIST] = sent;
      end
    endfunction

    // Bounds of output p's counter for class c in cycle u. The router's
    // counter never exceeds what the pins show, and it is at least the pins'
    // count HDR_LEAD cycles later less every credit that arrived from CRD_LAG
    // cycles before u up to then.
    function void held_bounds(int p, int c, longint unsigned u, output int most, output int least);
      longint unsigned v = u + HDR_LEAD < cycle ? u + HDR_LEAD : cycle - 1;
      longint later = held_hist[p][c][v%OCC_HIST];
      longint arrived = credit_hist[p][c][v%OCC_HIST] - credit_hist[p][c][(u-CRD_LAG)%OCC_HIST];
      most  = held_hist[p][c][u%OCC_HIST];
      least = later - arrived < 0 ? 0 : int'(later - arrived);
    endfunction

    // occupancy level range of output p for class c over the decision window of t
    function void level_range(int p, int c, longint unsigned t, output int lo, output int hi);
      int most = 0;
      int least = 1 << 30;
      for (longint unsigned u = t - OCC_BEFORE; u <= t + OCC_AFTER; u++) begin
        int held_most;
        int held_least;
        held_bounds(p, c, u, held_most, held_least);
        if (held_most > most) most = held_most;
        if (held_least < least) least = held_least;
      end
      lo = occ_level(most);
      hi = occ_level(least);
    endfunction

    // Range of the hint of global slot s over the counters of cycles a to b.
    // In each cycle the hint is the highest level over the classes of the
    // global ports with slot s, so the bounds are taken per cycle first.
    function void slot_hint_range(int s, longint unsigned a, longint unsigned b, output int lo,
                                  output int hi);
      lo = 3;
      hi = 0;
      for (longint unsigned u = a; u <= b; u++) begin
        int cycle_lo = 0;
        int cycle_hi = 0;
        for (int p = 0; p < radix; p++) begin
          if (role[p] != ROLE_GLOBAL || slot[p] != s) continue;
          for (int c = 0; c < CLASSES; c++) begin
            int held_most;
            int held_least;
            held_bounds(p, c, u, held_most, held_least);
            if (occ_level(held_most) > cycle_lo) cycle_lo = occ_level(held_most);
            if (occ_level(held_least) > cycle_hi) cycle_hi = occ_level(held_least);
          end
        end
        if (cycle_lo < lo) lo = cycle_lo;
        if (cycle_hi > hi) hi = cycle_hi;
      end
    endfunction

    // Last cycle in which anything that the hints depend on changed in the
    // model: a port's role, slot or map, a pending role change, the
    // thresholds or the send bit
    longint hint_inputs_sum;
    longint unsigned hint_inputs_cycle;

    function void hint_watch();
      longint sum = longint'(hint_send);
      for (int k = 0; k < 3; k++) sum = sum * 1031 + occ_thresh[k];
      for (int p = 0; p < radix; p++) begin
        sum = sum * 31 + role[p] * 64 + slot[p] * 2 + role_pend[p];
        for (int e = 0; e < CLASSES * LEVELS; e++) sum = sum * 13 + vc_map[p][e];
      end
      if (sum != hint_inputs_sum) begin
        hint_inputs_sum   = sum;
        hint_inputs_cycle = cycle;
      end
    endfunction

    // credits held at the pins over the cycles before and in the window, for reports
    function string held_trace(int p, int c, longint unsigned t);
      string text = $sformatf("port %0d held", p);
      for (longint unsigned u = t - OCC_TRACE; u <= t + OCC_AFTER + HDR_LEAD && u < cycle; u++)
      text = {text, $sformatf(" %0d", held_hist[p][c][u%OCC_HIST])};
      return text;
    endfunction

    function void hint_store(int p, int s, int value);
      hint_log[p][s].push_back('{cycle, value});
      if (hint_log[p][s].size() > HINT_LOG) void'(hint_log[p][s].pop_front());
    endfunction

    function void hint_clear(int p);
      for (int s = 0; s < GLOBAL_SLOTS; s++) hint_store(p, s, 0);
    endfunction

    function int hint_at(int p, int s, longint unsigned u);
      int value = 0;
      if (hint_age == 0) return 0;
      foreach (hint_log[p][s][i])
      if (hint_log[p][s][i].t <= u)
        value = (u - hint_log[p][s][i].t < hint_age) ? hint_log[p][s][i].value : 0;
      return value;
    endfunction

    // stored hint range over the decision window of t, stores and expiries included
    function void hint_range(int p, int s, longint unsigned t, output int lo, output int hi);
      longint unsigned a = t - OCC_BEFORE;
      longint unsigned b = t + OCC_AFTER;
      int x = hint_at(p, s, a);
      lo = x;
      hi = x;
      foreach (hint_log[p][s][i]) begin
        longint unsigned stored = hint_log[p][s][i].t;
        longint unsigned expires = stored + longint'(hint_age);
        if (stored > a && stored <= b) begin
          x  = hint_at(p, s, stored);
          lo = x < lo ? x : lo;
          hi = x > hi ? x : hi;
        end
        if (expires > a && expires <= b) begin
          x  = hint_at(p, s, expires);
          lo = x < lo ? x : lo;
          hi = x > hi ? x : hi;
        end
      end
    endfunction

    // cost range of one candidate; hints count for local ports from the group table
    function void cost_range(int p, int s, bit from_group, int c, longint unsigned t, output int lo,
                             output int hi);
      int hlo = 0;
      int hhi = 0;
      level_range(p, c, t, lo, hi);
      if (role[p] == ROLE_LOCAL && from_group) begin
        hint_range(p, s, t, hlo, hhi);
        lo += hlo;
        hi += hhi;
      end
    endfunction

    // ---- candidates

    // escalation rule of one hop and the routing word it leaves with
    function bit hop_ok(int p, bit [31:0] rw, int dgroup, int drouter, output int nphase,
                        output bit nlocal, output int nhops);
      int phase = rw[RW_PHASE_LSB+:RW_PHASE_BITS];
      bit local_hop = rw[RW_LOCAL_BIT];
      bit nonmin = rw[RW_NONMIN_BIT];
      int hops = rw[RW_HOPS_LSB+:RW_HOPS_BITS];
      nphase = phase;
      nlocal = local_hop;
      nhops  = hops;
      case (role[p])
        ROLE_LOCAL: begin
          nlocal = 1;
          nhops  = hops + 1;
          return !local_hop;
        end
        ROLE_GLOBAL: begin
          nphase = phase + 1;
          nlocal = 0;
          nhops  = hops + 1;
          return phase < (nonmin ? 2 : 1);
        end
        ROLE_TERMINAL: return (dgroup == own_group) && (drouter == own_router);
        default: return 0;
      endcase
    endfunction

    // groups whose entry in the bank has a valid candidate, our own excluded
    function void prefetch_groups(int bank, ref int list[$]);
      if (group_list_gen[bank] != table_gen) begin
        group_list[bank].delete();
        for (int g = 0; g < GROUPS; g++) begin
          bit any = 0;
          for (int k = 0; k < CANDIDATES; k++)
          any |= group_tbl[bank][g][GCAND_BITS*k+GCAND_VALID_BIT];
          if (any && g != own_group) group_list[bank].push_back(g);
        end
        group_list_gen[bank] = table_gen;
      end
      list = group_list[bank];
    endfunction

    // Valiant candidates of intermediate group v for a packet at its source decision
    function int valiant_cands(flit_t h, int bank, int v, bit relax, ref bit legal[CANDIDATES],
                               ref int cport[CANDIDATES], ref int cslot[CANDIDATES]);
      bit [31:0] rw = hdr_rw(h);
      int dgroup = h[HDR_GROUP_LSB+:HDR_GROUP_BITS];
      int drouter = h[HDR_ROUTER_LSB+:HDR_ROUTER_BITS];
      bit [31:0] vrw = rw;
      int n = 0;
      vrw[RW_NONMIN_BIT] = 1;
      for (int k = 0; k < CANDIDATES; k++) begin
        bit [GCAND_BITS-1:0] c = group_tbl[bank][v][GCAND_BITS*k+:GCAND_BITS];
        int nphase;
        bit nlocal;
        int nhops;
        cport[k] = c[GCAND_PORT_LSB+:PORT_ID_BITS];
        cslot[k] = c[GCAND_SLOT_LSB+:SLOT_BITS];
        legal[k] = c[GCAND_VALID_BIT] && cport[k] < radix &&
            (relax ? may_be_usable(cport[k]) : usable(cport[k])) &&
            hop_ok(cport[k], vrw, dgroup, drouter, nphase, nlocal, nhops);
        if (v == own_group || v == dgroup) legal[k] = 0;
        n += legal[k];
      end
      return n;
    endfunction

    // routing word and VC of a packet sent non-minimal through port p
    function void valiant_exit(flit_t h, int bank, int v, int p, output bit [31:0] nrw,
                               output int vc);
      bit [31:0] vrw = hdr_rw(h);
      int nphase;
      bit nlocal;
      int nhops;
      vrw[RW_NONMIN_BIT] = 1;
      void'(hop_ok(p, vrw, h[HDR_GROUP_LSB+:HDR_GROUP_BITS], h[HDR_ROUTER_LSB+:HDR_ROUTER_BITS],
                   nphase, nlocal, nhops));
      nrw = make_rw(nphase, nlocal, 1, v, bank[0], nhops > 15 ? 15 : nhops);
      vc = vc_map[p][hdr_class(h)*LEVELS+vrw[RW_PHASE_LSB+:RW_PHASE_BITS]];
    endfunction

    // bank use of a header arriving on in_port
    function int route_bank(flit_t h, int in_port, output bit restamp);
      bit [31:0] rw = hdr_rw(h);
      int epoch = rw[RW_EPOCH_BIT];
      restamp = 0;
      if (role[in_port] == ROLE_TERMINAL) return active_bank;
      if (bank_state[epoch] == BANK_OPEN) begin
        restamp = 1;
        return active_bank;
      end
      return epoch;
    endfunction

    // A candidate counts toward DROP_DISABLED when escalation allows a hop to
    // the role of its port, whatever its link. A disabled role always counts.
    function bit counted(int p, bit [31:0] rw, int dgroup, int drouter);
      int nphase;
      bit nlocal;
      int nhops;
      if (p >= radix) return 0;
      if (role[p] == ROLE_DISABLED) return 1;
      return hop_ok(p, rw, dgroup, drouter, nphase, nlocal, nhops);
    endfunction

    // Legal candidates of one header. relax ignores link state and enables,
    // use_bank forces the table bank (-1 follows the epoch rules), and again
    // routes a waiting packet anew, without the hop-limit and misroute checks.
    function rvr_route_pred predict(flit_t h, int in_port, bit relax, int use_bank, bit again = 0);
      rvr_route_pred pr = new();
      bit [31:0] rw = hdr_rw(h);
      int phase = rw[RW_PHASE_LSB+:RW_PHASE_BITS];
      bit nonmin = rw[RW_NONMIN_BIT];
      int vgroup = rw[RW_VGROUP_LSB+:RW_VGROUP_BITS];
      int hops = rw[RW_HOPS_LSB+:RW_HOPS_BITS];
      int dgroup = h[HDR_GROUP_LSB+:HDR_GROUP_BITS];
      int drouter = h[HDR_ROUTER_LSB+:HDR_ROUTER_BITS];
      int dterm = h[HDR_TERM_LSB+:HDR_TERM_BITS];
      int cls = hdr_class(h);
      int target;
      int bank;
      bit cand_valid[CANDIDATES];
      int ncand;
      bit restamp;
      pr.kind = EVT_NONE;
      pr.n = 0;
      pr.cls = cls;
      pr.hash = hash_slot(hdr_dest(h));
      pr.mode = cls == 0 ? MODE_DETERMINISTIC : class_mode[cls];

      // containment checks, hop limit first
      if (!again && hops > hop_limit) begin
        pr.kind = EVT_DROP_HOPLIMIT;
        return pr;
      end
      if (!again && role[in_port] == ROLE_GLOBAL && dgroup != own_group &&
          !(nonmin && phase == PHASE_ONE_GLOBAL && vgroup == own_group)) begin
        pr.kind = EVT_DROP_MISROUTE;
        return pr;
      end

      // table bank
      bank = route_bank(h, in_port, restamp);
      if (use_bank >= 0) bank = use_bank;
      pr.bank = bank;
      pr.restamp = restamp;
      pr.source = role[in_port] == ROLE_TERMINAL && phase == 0 && !nonmin &&
          dgroup != own_group && (pr.mode == MODE_UGAL || pr.mode == MODE_VALIANT);

      // candidates from one table
      target = (nonmin && phase == PHASE_SOURCE) ? vgroup : dgroup;
      pr.from_group = target != own_group;
      for (int k = 0; k < CANDIDATES; k++) begin
        cand_valid[k] = 0;
        pr.cand_port[k] = 0;
        pr.cand_slot[k] = 0;
      end
      if (target != own_group) begin
        for (int k = 0; k < CANDIDATES; k++) begin
          bit [GCAND_BITS-1:0] c = group_tbl[bank][target][GCAND_BITS*k+:GCAND_BITS];
          pr.cand_port[k] = c[GCAND_PORT_LSB+:PORT_ID_BITS];
          pr.cand_slot[k] = c[GCAND_SLOT_LSB+:SLOT_BITS];
          cand_valid[k] = c[GCAND_VALID_BIT];
        end
        ncand = CANDIDATES;
      end else if (drouter != own_router) begin
        for (int k = 0; k < CANDIDATES; k++) begin
          bit [RCAND_BITS-1:0] c = router_tbl[bank][drouter][RCAND_BITS*k+:RCAND_BITS];
          pr.cand_port[k] = c[PORT_ID_BITS-1:0];
          cand_valid[k] = c[RCAND_VALID_BIT];
        end
        ncand = CANDIDATES;
      end else begin
        pr.cand_port[0] = term_tbl[bank][dterm][PORT_ID_BITS-1:0];
        cand_valid[0] = term_tbl[bank][dterm][RCAND_VALID_BIT];
        ncand = 1;
      end

      // legality filter
      for (int k = 0; k < CANDIDATES; k++) begin
        int p = pr.cand_port[k];
        int nphase;
        bit nlocal;
        int nhops;
        pr.legal[k] = k < ncand && cand_valid[k] && p < radix &&
            (relax ? may_be_usable(p) : usable(p)) && hop_ok(p, rw, dgroup, drouter, nphase, nlocal,
                                                             nhops);
        if (!pr.legal[k] || pr.find(p) >= 0) continue;
        pr.port[pr.n] = p;
        pr.vc[pr.n] = vc_map[p][cls*LEVELS+phase];
        pr.rw[pr.n] = make_rw(nphase, nlocal, nonmin, vgroup, bank[0], nhops > 15 ? 15 : nhops);
        pr.n++;
      end

      // deterministic mode: every cost is zero, so the choice is known now
      if (pr.mode == MODE_DETERMINISTIC) begin
        int zero[CANDIDATES] = '{default: 0};
        pr.win = least_cost(pr.legal, pr.cand_port, zero, zero, pr.hash, 1);
        pr.costed = 1;
      end

      // No legal candidate. Only the minimal entry decides the code, also at
      // a source decision, whose Valiant set may still take the packet.
      if (pr.n == 0) begin
        bit any_counted = 0;
        bit all_off = 1;
        for (int k = 0; k < ncand; k++)
        if (cand_valid[k] && counted(pr.cand_port[k], rw, dgroup, drouter)) begin
          any_counted = 1;
          if (!switched_off(pr.cand_port[k])) all_off = 0;
        end
        pr.kind = (any_counted && all_off) ? EVT_DROP_DISABLED : EVT_DROP_NOROUTE;
        if (pr.source) pr.rescue = any_valiant(h, bank, relax);
      end
      return pr;
    endfunction

    // some group the prefetch can hold offers a legal Valiant candidate
    function bit any_valiant(flit_t h, int bank, bit relax);
      int groups[$];
      bit legal[CANDIDATES];
      int cport[CANDIDATES];
      int cslot[CANDIDATES];
      prefetch_groups(bank, groups);
      foreach (groups[i]) if (valiant_cands(h, bank, groups[i], relax, legal, cport, cslot) > 0) return 1;
      return 0;
    endfunction

    // Costs of an adaptive decision, once the occupancy of its window is known
    function void cost(rvr_route_pred pr, flit_t h, longint unsigned t);
      int lo[CANDIDATES];
      int hi[CANDIDATES];
      int groups[$];
      bit [MAX_PORTS-1:0] valiant_ports = '0;
      for (int k = 0; k < CANDIDATES; k++) begin
        lo[k] = 0;
        hi[k] = 0;
        if (pr.legal[k]) begin
          cost_range(pr.cand_port[k], pr.cand_slot[k], pr.from_group, pr.cls, t, lo[k], hi[k]);
          pr.occ_note = {pr.occ_note, $sformatf("cost %0d..%0d, ", lo[k], hi[k]),
                         held_trace(pr.cand_port[k], pr.cls, t), "; "};
        end
        if (pr.legal[k] && (pr.m_lo < 0 || lo[k] < pr.m_lo)) pr.m_lo = lo[k];
        if (pr.legal[k] && (pr.m_hi < 0 || hi[k] < pr.m_hi)) pr.m_hi = hi[k];
      end
      pr.win = least_cost(pr.legal, pr.cand_port, lo, hi, pr.hash, 1);
      if (popcount64(pr.win) > 1) pr.either = 1;
      pr.costed = 1;
      if (!pr.source) return;

      prefetch_groups(pr.bank, groups);
      foreach (groups[i]) begin
        int v = groups[i];
        bit legal[CANDIDATES];
        int cport[CANDIDATES];
        int cslot[CANDIDATES];
        int vlo = -1;
        int vhi = -1;
        if (valiant_cands(h, pr.bank, v, 0, legal, cport, cslot) == 0) continue;
        for (int k = 0; k < CANDIDATES; k++) begin
          lo[k] = 0;
          hi[k] = 0;
          if (!legal[k]) continue;
          cost_range(cport[k], cslot[k], 1, pr.cls, t, lo[k], hi[k]);
          if (vlo < 0 || lo[k] < vlo) vlo = lo[k];
          if (vhi < 0 || hi[k] < vhi) vhi = hi[k];
        end
        for (int k = 0; k < CANDIDATES; k++) if (legal[k]) valiant_ports[cport[k]] = 1;
        pr.v_lo[v]  = vlo;
        pr.v_hi[v]  = vhi;
        pr.v_win[v] = least_cost(legal, cport, lo, hi, 0, 0);
      end
      for (int p = 0; p < radix; p++)
      if (valiant_ports[p]) pr.occ_note = {pr.occ_note, "Valiant ", held_trace(p, pr.cls, t), "; "};
    endfunction

    // UGAL rule for one held entry: 1 non-minimal only, 0 minimal only, 2 either
    function int ugal_outcome(rvr_route_pred pr, int v);
      int bias = class_bias[pr.cls];
      bit may_nonmin;
      bit may_min;
      if (pr.mode == MODE_VALIANT) return 1;
      if (pr.m_lo < 0) return 1;
      may_nonmin = pr.m_hi > 2 * pr.v_lo[v] + bias;
      may_min = pr.m_lo <= 2 * pr.v_hi[v] + bias;
      return may_nonmin && may_min ? 2 : (may_nonmin ? 1 : 0);
    endfunction
  endclass

  rvr_ref_model model;

  // one flit as the link model put it on the wire, due at the router pins one cycle later
  typedef struct {
    longint unsigned due;
    int vc;
    bit head;
    bit tail;
    flit_t data;
  } wire_flit_t;

  // Link model controls and observations, one per port
  class rvr_link_ctl;
    int port;
    rvr_packet txq[VCS][$];
    int gap_pct;
    bit interleave;
    int crd_delay;
    int crd_period;
    int in_crd_delay;
    int up_delay;
    bit crd_hold;
    bit [VCS-1:0] crd_hold_vc;
    bit [VCS-1:0] vc_hold;
    int ds_buf_flits;
    bit [VCS-1:0] ds_rsv_set;
    bit tx_enable;

    // protocol faults toward the router output: one extra credit message
    // when every credit of the pool is home, and a message in the cycle of a
    // link fall
    bit excess_req;
    bit excess_pool;
    int excess_vc;
    int excess_count;
    int excess_sent;
    bit fall_crd_req;
    bit fall_crd_pool;
    int fall_crd_vc;
    int fall_crd_count;
    int fall_crd_sent;

    // drop while receiving, once the packet has this many flits out (mode 3)
    int drop_after_flits;

    // fence bits seen on output headers (class 0 only, routing word bits 29:25)
    int fence_headers;
    int fence_vc_last;

    // link drop requests: mode 0 at once, 1 while sending a packet, 2 while receiving one
    int drop_cycles;
    int drop_mode;
    bit drop_pending;

    // observations
    bit up;
    int tx_rsv[VCS];
    int tx_shr;
    int tx_active;
    int rx_active;
    int rx_outstanding;
    longint unsigned tx_flits;
    longint unsigned rx_flits;
    longint unsigned tx_packets;
    longint unsigned rx_packets;
    int up_events;
    int down_events;
    // output flits seen in the first and the second cycle after a link fall
    int loss_flits[2];
    int stall;
    int max_stall;
    bit [VCS-1:0] router_vc_empty;

    // credits the router output holds, as seen on the pins since the last link-up,
    // and every credit sent to it since the start
    int out_crd_rsv[VCS];
    int out_crd_shr;
    longint unsigned out_crd_msgs;
    longint out_crd_sum_rsv[VCS];
    longint out_crd_sum_shr;

    function new(int p);
      port = p;
      drop_after_flits = -1;
      excess_vc = 0;
      gap_pct = 0;
      interleave = 1;
      crd_delay = 0;
      crd_period = 0;
      in_crd_delay = 0;
      up_delay = 4;
      ds_rsv_set = 12'hFFF;
      ds_buf_flits = 512;
      tx_enable = 1;
    endfunction

    // flits sent toward the router, kept while a delivery order checker is bound
    bit wire_check;
    wire_flit_t wire_log[$];

    function void put_on_wire(int vc, bit head, bit tail, flit_t data);
      if (wire_check) wire_log.push_back('{cycle + 1, vc, head, tail, data});
    endfunction

    function void send(rvr_packet p);
      txq[p.vc].push_back(p);
    endfunction

    function int queued();
      int n = 0;
      for (int v = 0; v < VCS; v++) n += txq[v].size();
      return n;
    endfunction

    function void drop(int cycles, int mode);
      drop_cycles = cycles;
      drop_mode = mode;
      drop_pending = 1;
    endfunction

    function void clear_queues();
      for (int v = 0; v < VCS; v++) txq[v].delete();
    endfunction
  endclass

  rvr_link_ctl link_ctl[MAX_PORTS];

  // Ports whose downstream credits a test holds on purpose. While a bit is set,
  // rvr_router_chk does not count the port's missing output credits as lost.
  bit [MAX_PORTS-1:0] credit_hold_declared;

  function automatic rvr_link_ctl port_ctl(int p);
    if (link_ctl[p] == null) link_ctl[p] = new(p);
    return link_ctl[p];
  endfunction

  // Scoreboard: every packet leaves once on a legal port, or is counted
  class rvr_scoreboard;
    int radix;
    rvr_packet live[int unsigned];
    int unsigned next_id;
    longint unsigned next_seq;
    longint unsigned last_seq[longint unsigned];
    bit check_order;
    bit check_route;

    // expectations since the last reset of the totals
    int exp_evt[EVT_CODES];
    int flex_drops;
    int framing_flits;
    int overflow_pkts;
    int reset_losses;

    // tallies
    longint unsigned injected;
    longint unsigned delivered;
    longint unsigned wire_lost;
    longint unsigned stomped;
    longint unsigned delivered_flits;
    longint unsigned lat_sum;
    longint unsigned lat_min;
    longint unsigned lat_max;
    longint unsigned lat_n;
    bit measure_latency;

    // adaptive decisions, counted at the exit
    rvr_packet to_cost[$];
    longint unsigned adaptive_exits;
    longint unsigned adaptive_either;
    longint unsigned source_exits;
    longint unsigned source_nonmin;
    longint unsigned source_either;
    longint unsigned source_min_unseen;
    longint unsigned hint_headers;
    longint unsigned nonmin_exits;

    // hint values of local outputs: headers checked, those whose counters
    // allowed one value only, and those left out next to a change
    hint_sent_t hint_sent[$];
    longint unsigned hint_checked;
    longint unsigned hint_exact[4];
    longint unsigned hint_global[4];
    longint unsigned hint_skipped;
    int port_nonmin[MAX_PORTS];

    function new(int radix_in);
      radix = radix_in;
      check_order = 1;
      check_route = 1;
      lat_min = '1;
      next_id = 1;
    endfunction

    // a new packet with a unique id in header payload bits 127:64
    function rvr_packet make(int src, int vc, int cls, int len, bit [19:0] dest, bit [31:0] rw);
      rvr_packet p = new();
      p.id = next_id++;
      p.src_port = src;
      p.vc = vc;
      p.len = len;
      for (int f = 0; f < len; f++)
      for (int w = 0; w < FLIT_BITS / 32; w++) p.flit[f][32*w+:32] = $urandom;
      p.flit[0][31:0] = '0;
      p.flit[0][HDR_DEST_LSB+:HDR_DEST_BITS] = dest;
      p.flit[0][HDR_CLASS_LSB+:HDR_CLASS_BITS] = cls[1:0];
      p.flit[0][HDR_LEN_LSB+:LEN_BITS] = len[LEN_BITS-1:0];
      p.flit[0][HDR_RW_LSB+:HDR_RW_BITS] = rw;
      p.flit[0][95:64] = p.id;
      p.flit[0][127:96] = ~p.id;
      p.seal();
      return p;
    endfunction

    // header on the input wire
    function void on_inject(rvr_packet p);
      rvr_route_pred pr;
      p.injected = 1;
      p.seq = next_seq++;
      p.inject_cycle = cycle;
      p.mask_gen = model.mask_gen;
      p.table_gen = model.table_gen;
      p.strict = (cycle - model.mask_change_cycle > MASK_SETTLE) &&
          (cycle - model.table_change_cycle > MASK_SETTLE);
      pr = model.predict(p.flit[0], p.src_port, 0, -1);
      p.pred = pr;
      if (!pr.costed && pr.kind == EVT_NONE || pr.rescue) to_cost.push_back(p);
      if (model.role[p.src_port] == ROLE_LOCAL && model.link_up[p.src_port]) begin
        bit [31:0] rw = hdr_rw(p.flit[0]);
        model.hint_store(p.src_port, rw[RW_HINT_SLOT_LSB+:RW_HINT_SLOT_BITS],
                         rw[RW_HINT_LSB+:RW_HINT_BITS]);
      end
      p.kind = pr.kind;
      p.bank = pr.bank;
      p.restamp = pr.restamp;
      p.cand_n = pr.n;
      for (int k = 0; k < pr.n; k++) begin
        p.cand_port[k] = pr.port[k];
        p.cand_vc[k]   = pr.vc[k];
        p.cand_rw[k]   = pr.rw[k];
      end
      live[p.id] = p;
      injected++;
    endfunction

    // costs of adaptive decisions and hint values whose counter window has passed
    function void cost_pending();
      while (to_cost.size() > 0 && to_cost[0].inject_cycle + OCC_AFTER + HDR_LEAD < cycle) begin
        rvr_packet p = to_cost.pop_front();
        if (!p.pred.costed) model.cost(p.pred, p.flit[0], p.inject_cycle);
      end
      model.hint_watch();
      while (hint_sent.size() > 0 && hint_sent[0].t + HDR_LEAD < cycle) begin
        hint_check(hint_sent.pop_front());
      end
    endfunction

    // A hint is left out while a role change is pending, and for a while
    // after its inputs or a remap changed, because the router applies such a
    // change at a cycle that the pins do not show.
    function void hint_check(hint_sent_t h);
      int lo;
      int hi;
      bit any_global = 0;
      if (model.role_busy_port >= 0 ||
          h.t <= model.hint_inputs_cycle + MASK_SETTLE + HINT_BEFORE ||
          h.t <= model.table_change_cycle + MASK_SETTLE + HINT_BEFORE) begin
        hint_skipped++;
        return;
      end
      model.slot_hint_range(h.slot, h.t - HINT_BEFORE, h.t, lo, hi);
      hint_checked++;
      for (int p = 0; p < radix; p++)
      if (model.role[p] == ROLE_GLOBAL && model.slot[p] == h.slot) any_global = 1;
      if (any_global) hint_global[h.value]++;
      if (any_global && lo == hi) hint_exact[h.value]++;
      if (h.value < lo || h.value > hi) begin
        string trace = "";
        for (int p = 0; p < radix; p++)
        if (model.role[p] == ROLE_GLOBAL && model.slot[p] == h.slot)
          for (int c = 0; c < CLASSES; c++)
          trace = {trace, $sformatf(" class %0d ", c), model.held_trace(p, c, h.t), ";"};
        tb_error($sformatf(
                 "port %0d: header out at %0d carries hint %0d for slot %0d, the occupancy of the slot's global ports allows %0d to %0d;%s",
                 h.port,
                 h.t,
                 h.value,
                 h.slot,
                 lo,
                 hi,
                 trace
                 ));
      end
    endfunction

    // the link model cut the packet after `sent` flits (link drop or framing)
    function void on_cut(rvr_packet p, int kept);
      p.cut_at = kept;
    endfunction

    function rvr_packet lookup(int port, flit_t h, string what);
      int unsigned id = h[95:64];
      if (h[127:96] != ~h[95:64] || !live.exists(id)) begin
        tb_error($sformatf(
                 "port %0d: %s of an unknown or already delivered packet, header %h",
                 port,
                 what,
                 h[127:0]
                 ));
        return null;
      end
      return live[id];
    endfunction

    function bit stable(rvr_packet p);
      return p.strict && p.mask_gen == model.mask_gen && p.table_gen == model.table_gen;
    endfunction

    // header seen on an output: class 0 order and latency
    function void on_head(int port, flit_t h, longint unsigned when);
      rvr_packet p = lookup(port, h, "header");
      longint unsigned key;
      if (p == null) return;
      if (p.head_seen) begin
        tb_error($sformatf("port %0d: packet %0d leaves a second time", port, p.id));
        return;
      end
      p.head_seen = 1;
      p.head_out_cycle = when;
      role_head(p, port, when);
      if (model.hint_send && model.role[port] == ROLE_LOCAL) begin
        bit [31:0] rw = hdr_rw(h);
        int s = rw[RW_HINT_SLOT_LSB+:RW_HINT_SLOT_BITS];
        if (s != model.hint_next_slot[port])
          tb_error($sformatf(
                   "port %0d: header carries hint slot %0d, slot %0d expected", port, s,
                   model.hint_next_slot[port]));
        model.hint_next_slot[port] = (s + 1) % GLOBAL_SLOTS;
        hint_headers++;
        hint_sent.push_back('{port, s, int'(rw[RW_HINT_LSB+:RW_HINT_BITS]), when});
      end
      if (measure_latency) begin
        // the header is driven at inject_cycle and sampled one cycle after it leaves
        longint unsigned lat = when - p.inject_cycle - 1;
        lat_sum += lat;
        lat_n++;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
      end
      if (check_order && p.cls() == 0) begin
        key = {p.src_port[7:0], p.vc[7:0], 12'b0, p.dest()};
        if (last_seq.exists(key) && last_seq[key] > p.seq)
          tb_error($sformatf(
                   "class 0 order: packet %0d (input %0d VC %0d dest %h) leaves after a younger one",
                   p.id,
                   p.src_port,
                   p.vc,
                   p.dest()
                   ));
        else last_seq[key] = p.seq;
      end
    endfunction

    // minimal exit of an adaptive decision: tallies only, the choice is already checked
    function void count_minimal(rvr_route_pred pr);
      bit forced;
      bit either;
      if (pr.mode == MODE_DETERMINISTIC) return;
      adaptive_exits++;
      if (pr.either) adaptive_either++;
      if (!pr.source) return;
      source_exits++;

      // A minimal exit is legal whenever the prefetch holds the destination
      // group or nothing, and the pins cannot show which group it holds.
      forced = pr.v_lo.size() > 0;
      either = pr.either;
      foreach (pr.v_lo[v]) begin
        int outcome = model.ugal_outcome(pr, v);
        if (outcome != 1) forced = 0;
        if (outcome == 2) either = 1;
      end
      if (forced) source_min_unseen++;
      else if (either) source_either++;
    endfunction

    // exit that set the nonmin flag: a source decision through its Valiant group
    function bit valiant_ok(rvr_packet p, int port, int vc, bit [31:0] rw, output string why);
      rvr_route_pred pr = p.pred;
      int v = rw[RW_VGROUP_LSB+:RW_VGROUP_BITS];
      bit [31:0] nrw;
      int nvc;
      int outcome;
      why = "";
      if (!pr.source) begin
        why = $sformatf("nonmin set although mode %0d makes no source decision here; ", pr.mode);
        return 0;
      end
      if (!pr.costed) begin
        why = "decision not costed; ";
        return 0;
      end
      if (!pr.v_win.exists(v)) begin
        why = $sformatf("Valiant group %0d offers no legal candidate; ", v);
        return 0;
      end
      if (!pr.v_win[v][port]) begin
        why = $sformatf(
            "port %0d is not a least-cost Valiant candidate of group %0d (costs %0d..%0d); ",
            port,
            v,
            pr.v_lo[v],
            pr.v_hi[v]
        );
        return 0;
      end
      model.valiant_exit(p.flit[0], pr.bank, v, port, nrw, nvc);
      if (nrw != rw || nvc != vc) begin
        why = $sformatf("Valiant exit expects VC %0d rw %h; ", nvc, nrw);
        return 0;
      end
      outcome = model.ugal_outcome(pr, v);
      if (outcome == 0) begin
        why = $sformatf(
            "UGAL keeps it minimal: M %0d..%0d, V %0d..%0d, bias %0d, header in at %0d, %s",
            pr.m_lo,
            pr.m_hi,
            pr.v_lo[v],
            pr.v_hi[v],
            model.class_bias[pr.cls],
            p.inject_cycle,
            pr.occ_note
        );
        return 0;
      end
      adaptive_exits++;
      source_exits++;
      source_nonmin++;
      if (outcome == 2 || popcount64(pr.v_win[v]) > 1) begin
        adaptive_either++;
        source_either++;
      end
      return 1;
    endfunction

    // the exit is legal in either bank with link state and enables relaxed
    function bit relaxed_fit(rvr_packet p, int port, int vc, bit [31:0] rw, bit went_nonmin);
      for (int b = 0; b < BANKS; b++) begin
        rvr_route_pred rp = model.predict(p.flit[0], p.src_port, 1, b);
        int k = rp.find(port);
        if (!went_nonmin && k >= 0 && rp.vc[k] == vc && rp.rw[k] == rw) begin
          p.relaxed_route = 1;
          return 1;
        end
        if (went_nonmin && rp.source) begin
          int v = rw[RW_VGROUP_LSB+:RW_VGROUP_BITS];
          bit legal[CANDIDATES];
          int cport[CANDIDATES];
          int cslot[CANDIDATES];
          bit [31:0] nrw;
          int nvc;
          void'(model.valiant_cands(p.flit[0], b, v, 1, legal, cport, cslot));
          model.valiant_exit(p.flit[0], b, v, port, nrw, nvc);
          for (int j = 0; j < CANDIDATES; j++)
          if (legal[j] && cport[j] == port && nrw == rw && nvc == vc) begin
            p.relaxed_route = 1;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    // route check against the prediction, relaxed while the usable set or banks moved
    function bit route_ok(rvr_packet p, int port, int vc, bit [31:0] rw, output string why);
      int k;
      rvr_route_pred pr = p.pred;
      bit [31:0] in_rw = hdr_rw(p.flit[0]);
      bit went_nonmin = rw[RW_NONMIN_BIT] && !in_rw[RW_NONMIN_BIT];
      string note = "";

      // outputs on local ports fill in the hint fields while sending is on
      if (model.hint_send && model.role[port] == ROLE_LOCAL) begin
        rw[RW_HINT_LSB+:RW_HINT_BITS] = '0;
        rw[RW_HINT_SLOT_LSB+:RW_HINT_SLOT_BITS] = '0;
      end

      // A packet can leave before its window has passed. The cycles still to
      // come lie beyond any lead the router can have on its decision.
      if (pr != null && !pr.costed && (pr.kind == EVT_NONE || pr.rescue))
        model.cost(pr, p.flit[0], p.inject_cycle);

      if (pr != null && went_nonmin) begin
        if (valiant_ok(p, port, vc, rw, note)) return 1;
      end else if (pr != null) begin
        for (k = 0; k < p.cand_n; k++)
        if (p.cand_port[k] == port && model.vc_ok(port, p.cand_vc[k], vc) && p.cand_rw[k] == rw) begin
          if (!pr.costed) note = "decision not costed; ";
          else if (!pr.win[port])
            note = $sformatf(
                "port %0d is legal but mode %0d takes one of ports %h, header in at %0d, %s",
                port,
                pr.mode,
                pr.win,
                p.inject_cycle,
                pr.occ_note
            );
          else begin
            count_minimal(pr);
            return 1;
          end
        end
      end

      if (!stable(p) && relaxed_fit(p, port, vc, rw, went_nonmin)) return 1;

      // the exit port's role was written at once after the packet came in
      foreach (model.role_writes[i]) begin
        int saved_role = model.role[port];
        bit fits;
        if (model.role_writes[i].port != port || model.role_writes[i].cycle < p.inject_cycle + 1)
          continue;
        model.role[port] = model.role_writes[i].old_role;
        fits = relaxed_fit(p, port, vc, rw, went_nonmin);
        model.role[port] = saved_role;
        if (fits) return 1;
      end

      // the exit port changed its role while the packet was in the router
      if (model.role_changed(port) && !went_nonmin && p.head_seen) begin
        for (int r = ROLE_TERMINAL; r <= ROLE_GLOBAL; r++) begin
          int saved_role = model.role[port];
          bit saved_pend = model.role_pend[port];
          if (!model.role_span_ok(port, r, p.inject_cycle + 1, p.head_out_cycle)) continue;
          for (int b = 0; b < BANKS; b++) begin
            rvr_route_pred rp;
            model.role[port] = r;
            model.role_pend[port] = 0;
            rp = model.predict(p.flit[0], p.src_port, 1, b);
            model.role[port] = saved_role;
            model.role_pend[port] = saved_pend;
            k = rp.find(port);
            if (k >= 0 && model.vc_ok(port, rp.vc[k], vc) && rp.rw[k] == rw) begin
              p.relaxed_route = 1;
              return 1;
            end
          end
        end
      end
      why = $sformatf("%skind %0d, %0d legal:", note, p.kind, p.cand_n);
      for (k = 0; k < p.cand_n; k++)
      why = {why, $sformatf(" port %0d vc %0d rw %h;", p.cand_port[k], p.cand_vc[k], p.cand_rw[k])};
      return 0;
    endfunction

    // Whole packet out of an output. A packet that left in the loss window
    // after a link fall (lost set) is checked like any other exit, then
    // counted neither as delivered nor as dropped.
    function void on_exit(int port, int vc, flit_t f[MAX_PKT], int n, bit stomp, bit lost = 0);
      rvr_packet p = lookup(port, f[0], "exit");
      string why;
      bit may_stomp;
      if (p == null) return;
      if (p.delivered || p.wire_lost) begin
        tb_error($sformatf("packet %0d leaves twice", p.id));
        return;
      end
      p.stomp_out = stomp;
      if (lost) begin
        p.wire_lost = 1;
        wire_lost++;
      end else begin
        p.delivered = 1;
        delivered++;
        delivered_flits += n;
        if (stomp) stomped++;
      end

      if (!check_route) begin
        if (hdr_rw(f[0]) != hdr_rw(p.flit[0]) || vc != p.vc)
          tb_error($sformatf(
                   "packet %0d: VC %0d rw %h, sent on VC %0d rw %h",
                   p.id,
                   vc,
                   hdr_rw(
                       f[0]
                   ),
                   p.vc,
                   hdr_rw(
                       p.flit[0]
                   )
                   ));
      end else if (!route_ok(p, port, vc, hdr_rw(f[0]), why))
        tb_error($sformatf(
                 "packet %0d from port %0d left on port %0d VC %0d rw %h, expected %s",
                 p.id,
                 p.src_port,
                 port,
                 vc,
                 hdr_rw(
                     f[0]
                 ),
                 why
                 ));
      if (n != p.len) tb_error($sformatf("packet %0d: %0d flits out, %0d in", p.id, n, p.len));
      role_checks(p, port, hdr_rw(f[0]));
      if (hdr_rw(f[0]) [RW_NONMIN_BIT] && !hdr_rw(p.flit[0]) [RW_NONMIN_BIT]) begin
        nonmin_exits++;
        port_nonmin[p.src_port]++;
      end

      // contents: fillers after the cut, everything else unchanged but the routing word
      for (int i = 0; i < n && i < p.len; i++) begin
        flit_t expect_flit = p.flit[i];
        flit_t got = f[i];
        if (p.cut_at >= 0 && i >= p.cut_at) expect_flit = '0;
        if (i == 0) begin
          expect_flit[HDR_RW_LSB+:HDR_RW_BITS] = '0;
          got[HDR_RW_LSB+:HDR_RW_BITS] = '0;
        end
        if (got != expect_flit) begin
          tb_error($sformatf("packet %0d flit %0d data differs (cut at %0d)", p.id, i, p.cut_at));
          break;
        end
      end

      may_stomp = p.corrupt_crc || p.stomp_in || p.cut_at >= 0 || p.frame == FRAME_MISSING_TAIL;
      if (stomp && !may_stomp) tb_error($sformatf("packet %0d leaves stomped", p.id));
      if (!stomp && (p.stomp_in || p.cut_at >= 0 || p.frame == FRAME_MISSING_TAIL))
        tb_error($sformatf("packet %0d should leave stomped", p.id));
      if (!stomp && p.corrupt_crc)
        tb_error($sformatf("packet %0d with a bad CRC leaves unstomped", p.id));
      if (check_route && !stomp && p.kind != EVT_NONE && stable(p) && !p.pred.rescue)
        tb_error($sformatf("packet %0d leaves, expected drop code %0d", p.id, p.kind));

      count_events(p, exp_evt);
      if (p.corrupt_crc && p.cut_at < 0) exp_evt[EVT_STOMP_CRC]++;
      port_count(p);
      live.delete(p.id);
    endfunction

    // A port carries the routing word of the role it had when the packet was
    // routed to it, and a packet routed to it before a role change has its
    // header out before the new role comes into force.
    function void role_checks(rvr_packet p, int port, bit [31:0] rw);
      bit fits = 0;
      if (!model.role_changed(port)) return;
      for (int r = ROLE_TERMINAL; r <= ROLE_GLOBAL; r++)
      if (model.role_fits_rw(p.flit[0], port, r, rw) &&
          model.role_span_ok(port, r, p.inject_cycle + 1, p.head_out_cycle))
        fits = 1;
      if (!fits)
        tb_error($sformatf(
                 "packet %0d, header in at %0d, out at %0d on port %0d with rw %h, which no role that the port had in that time writes",
                 p.id,
                 p.inject_cycle,
                 p.head_out_cycle,
                 port,
                 rw
                 ));
      foreach (model.role_log[i]) begin
        role_change_t r = model.role_log[i];
        if (r.port != port || !r.ended || r.aborted || p.inject_cycle + 1 > r.write_cycle) continue;
        if (model.role_fits_rw(p.flit[0], port, r.old_role, rw) &&
            !model.role_fits_rw(p.flit[0], port, r.new_role, rw) && p.head_out_cycle > r.end_hi)
          tb_error($sformatf(
                   "packet %0d, routed to port %0d as role %0d before the role change written at %0d, has its header out at %0d after the new role was seen in force at %0d",
                   p.id,
                   port,
                   r.old_role,
                   r.write_cycle,
                   p.head_out_cycle,
                   r.end_hi
                   ));
      end
    endfunction

    // header out on a port with a role change pending
    function void role_head(rvr_packet p, int port, longint unsigned when);
      int i;
      if (model.role_log.size() == 0) return;
      i = model.role_log.size() - 1;
      if (model.role_log[i].port != port || model.role_log[i].ended ||
          p.inject_cycle + 1 > model.role_log[i].write_cycle)
        return;
      model.role_log[i].old_seen = 1;
      if (when > model.role_log[i].last_old_head) model.role_log[i].last_old_head = when;
    endfunction

    // events that a packet causes whatever its fate
    function void count_events(rvr_packet p, ref int counts[EVT_CODES]);
      if (p.restamp) counts[EVT_RESTAMP]++;
      if (p.stomp_in && p.cut_at < 0) counts[EVT_STOMP_ARRIVED]++;
      if (p.cut_at >= 0 || p.frame == FRAME_MISSING_TAIL) counts[EVT_STOMP_FILL]++;
      if (p.frame != FRAME_NONE && p.frame != FRAME_STRAY && p.frame != FRAME_BAD_LENGTH)
        counts[EVT_FRAMING]++;
    endfunction

    // The output link fell while this packet was leaving, and its tail had
    // not left by the end of the loss window, so the router cut it
    function void on_partial(int port, flit_t h);
      rvr_packet p = lookup(port, h, "partial packet");
      if (p == null) return;
      p.partial_seen = 1;
      p.partial_port = port;
    endfunction

    // Per-port expectations for the statistics counters, kept beside the
    // totals. Events of delivered packets count against their input port.
    int port_evt[MAX_PORTS][EVT_CODES];
    longint unsigned port_bad_headers[MAX_PORTS];

    function void port_count(rvr_packet p);
      int counts[EVT_CODES];
      for (int e = 0; e < EVT_CODES; e++) counts[e] = 0;
      count_events(p, counts);
      if (p.corrupt_crc && p.cut_at < 0) counts[EVT_STOMP_CRC]++;
      for (int e = 0; e < EVT_CODES; e++) port_evt[p.src_port][e] += counts[e];
    endfunction

    function void on_stray_port(int port, int flits, bit header);
      port_evt[port][EVT_FRAMING] += flits;
      if (header) port_bad_headers[port]++;
    endfunction

    function void port_reset();
      for (int q = 0; q < MAX_PORTS; q++) begin
        port_bad_headers[q] = 0;
        port_nonmin[q] = 0;
        for (int e = 0; e < EVT_CODES; e++) port_evt[q][e] = 0;
      end
    endfunction

    // a router reset loses every packet inside and clears the totals
    function void on_reset();
      port_reset();
      reset_losses += live.size();
      live.delete();
      hint_sent.delete();
      last_seq.delete();
      for (int e = 0; e < EVT_CODES; e++) exp_evt[e] = 0;
      flex_drops = 0;
    endfunction

    // non-packet framing faults
    function void on_stray(int flits);
      exp_evt[EVT_FRAMING] += flits;
    endfunction

    // Expected totals at quiescence: fixed counts per code, plus a flexible
    // number that may land in DROP_NOROUTE, DROP_LINKDOWN or DROP_DISABLED.
    function void tally(output int expect_fixed[EVT_CODES], output int flex, output int lost);
      for (int e = 0; e < EVT_CODES; e++) expect_fixed[e] = exp_evt[e];
      flex = 0;
      lost = 0;
      foreach (live[id]) begin
        rvr_packet p = live[id];
        count_events(p, expect_fixed);

        // A packet cut at an output had its header read toward the switch,
        // so a bad CRC stomps its tail at the input instead of dropping it
        if (p.partial_seen) begin
          expect_fixed[EVT_DROP_LINKDOWN]++;
          if (p.corrupt_crc && p.cut_at < 0) expect_fixed[EVT_STOMP_CRC]++;
          continue;
        end
        if (p.corrupt_crc && p.cut_at < 0) begin
          expect_fixed[EVT_DROP_CRC]++;
          continue;
        end
        if (p.force_pool >= 0) begin
          expect_fixed[EVT_DROP_OVERFLOW]++;
          continue;
        end
        case (p.kind)
          EVT_DROP_HOPLIMIT, EVT_DROP_MISROUTE: expect_fixed[p.kind]++;
          EVT_DROP_NOROUTE, EVT_DROP_DISABLED: begin
            if (stable(p)) expect_fixed[p.kind]++;
            else flex++;
          end
          default: begin
            if (stable(p)) begin
              lost++;
              tb_error($sformatf(
                       "packet %0d from port %0d (dest %h) was lost", p.id, p.src_port, p.dest()));
            end else flex++;
          end
        endcase
      end
    endfunction

    // packets that must still leave
    function int outstanding();
      int n = 0;
      foreach (live[id]) begin
        rvr_packet p = live[id];
        if (p.kind == EVT_NONE && !p.partial_seen && !p.corrupt_crc && p.force_pool < 0 && stable(
                p
            ))
          n++;
      end
      return n;
    endfunction
  endclass

  rvr_scoreboard sb;

endpackage
