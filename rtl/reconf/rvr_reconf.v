// Reconfiguration controller: VC remaps under traffic, walked one port at a time, role
// changes, and the epoch flags. An accepted remap holds one (class, level) queue at the
// current output until that queue has no packet in progress, then swaps the map entry,
// starts the class 0 fence and moves on after a short gap. A wait that would keep the
// output held past the quiesce bound drops the hold with the port unchanged and aborts
// the walk. A role change keeps the port out of the candidate sets until its route
// count has drained.
module rvr_reconf #(
    parameter integer RADIX = 64
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input wire cfg_bus_wr_valid,
    input wire [15:2] cfg_bus_wr_addr,
    input wire [31:0] cfg_bus_wr_data,
    input wire [3:0] cfg_bus_wr_strb,
    input wire [15:2] cfg_bus_rd_addr,
    output wire rcf_wr_hit,
    output wire [1:0] rcf_wr_resp,
    output wire rcf_rd_hit,
    output reg [31:0] rcf_rd_data,

    // configuration
    input wire [8:0] cfg_quiesce_q,
    input wire [RADIX*48-1:0] cfg_vc_map_q,

    // output port state
    input wire [RADIX*12-1:0] out_ql_active,
    input wire [RADIX*12-1:0] out_rsv_seen_q,
    input wire [RADIX*3-1:0] out_fence_q,
    input wire [RADIX*12-1:0] out_fence_vc_q,
    input wire [RADIX-1:0] out_idle_q,

    // role change requests and route counts
    input wire cfg_role_start,
    input wire [$clog2(RADIX)-1:0] cfg_role_port,
    input wire [1:0] cfg_role_role,
    input wire cfg_role_refused,
    input wire [RADIX-1:0] cnt_port_busy_q,
    input wire [1:0] cnt_epoch_busy_q,

    // credit pins, for the advertisement grace of the peer checks
    input wire [RADIX-1:0] rvr_link_up,
    input wire [RADIX-1:0] rvr_out_crd_valid,

    // headers entering the switch
    input wire [RADIX-1:0] inp_row_valid_s6,
    input wire [RADIX-1:0] inp_row_head_s6,
    input wire [RADIX-1:0] inp_row_epoch_s6,

    // hold, swap and fence
    output reg rcf_busy_q,
    output reg [RADIX-1:0] rcf_hold_q,
    output reg [3:0] rcf_entry_q,
    output reg [RADIX-1:0] rcf_fence_set_q,
    output reg [3:0] rcf_fence_vc_q,
    output reg rcf_map_wr_valid_q,
    output reg [$clog2(RADIX)-1:0] rcf_map_wr_port_q,
    output reg [3:0] rcf_map_wr_vc_q,

    // role change
    output reg rcf_role_busy_q,
    output reg [RADIX-1:0] rcf_role_pend_q,
    output reg rcf_role_wr_valid_q,
    output reg [$clog2(RADIX)-1:0] rcf_role_wr_port_q,
    output reg [1:0] rcf_role_wr_role_q,

    // interrupt events
    output reg rcf_irq_abort_q,
    output reg rcf_irq_done_q,
    output reg rcf_irq_role_done_q,
    output reg rcf_irq_role_abort_q,
    output reg rcf_irq_peer_q
);

  `include "rvr_defs.vh"
  localparam integer PORT_BITS = $clog2(RADIX);
  `include "rvr_regs.vh"

  localparam integer MAP_ENTRIES = CLASSES * LEVELS;
  localparam integer MAP_BITS = MAP_ENTRIES * VC_BITS;
  localparam integer FENCES = LEVELS;
  localparam integer MASK_BITS = 64;
  localparam integer WAIT_BITS = 9;
  localparam integer GAP_BITS = 5;
  localparam [WAIT_BITS-1:0] WAIT_MAX = QUIESCE_MAX[WAIT_BITS-1:0];
  localparam [WAIT_BITS-1:0] WAIT_START = 9'd2;
  localparam [WAIT_BITS-1:0] WAIT_MIN = 9'd4;
  localparam [WAIT_BITS-1:0] WAIT_SWAP_LEAD = 9'd2;
  localparam [WAIT_BITS-1:0] WAIT_ABORT_LEAD = 9'd1;
  localparam [GAP_BITS-1:0] GAP_CYCLES = RCF_GAP[GAP_BITS-1:0];
  localparam [VC_BITS-1:0] VC_LIMIT = VCS[VC_BITS-1:0];
  localparam [VCS-1:0] VC_ONE = 1;
  localparam [3:0] ENTRY_LIMIT = MAP_ENTRIES[3:0];
  localparam [3:0] PORT_REGION = REG_PORT_BASE[15:12];
  localparam [3:0] ALL_STROBES = 4'hF;
  localparam integer INDEX_BITS = 7;
  localparam [INDEX_BITS:0] RADIX_LIMIT = RADIX[INDEX_BITS:0];

  // walk states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_HOLD = 2'd1;
  localparam [1:0] ST_QUIESCE = 2'd2;
  localparam [1:0] ST_GAP = 2'd3;

  reg [1:0] rcf_state_q;
  reg [RADIX-1:0] rcf_ports_q;
  reg [RADIX-1:0] rcf_todo_q;
  reg [RADIX-1:0] rcf_done_q;
  reg [PORT_BITS-1:0] rcf_port_q;
  reg [VC_BITS-1:0] rcf_vc_q;
  reg [WAIT_BITS-1:0] rcf_wait_q;
  reg rcf_swapped_q;
  reg [GAP_BITS-1:0] rcf_gap_q;
  reg [RCF_CODE_BITS-1:0] rcf_code_q;
  reg [PORT_BITS-1:0] rcf_code_port_q;
  reg [1:0] rcf_seen_q;
  reg [1:0] rcf_seen_hit_q;

  // Index of the lowest set bit, from a prefix OR in log2(RADIX) levels and one OR
  // tree per index bit. A loop in which the last match wins maps to a chain of RADIX
  // selects.
  function automatic [PORT_BITS-1:0] lowest_port;
    input [RADIX-1:0] bits;
    reg [RADIX-1:0] below;
    reg [RADIX-1:0] first;
    reg [RADIX-1:0] bit_set;
    integer s;
    integer b;
    integer p;
    begin
      below = bits << 1;
      for (s = 1; s < RADIX; s = s * 2) below = below | (below << s);
      first = bits & ~below;
      for (b = 0; b < PORT_BITS; b = b + 1) begin
        for (p = 0; p < RADIX; p = p + 1) bit_set[p] = p[b];
        lowest_port[b] = |(first & bit_set);
      end
    end
  endfunction

  // register images as read
  reg [MASK_BITS-1:0] ports_wide;
  reg [MASK_BITS-1:0] done_wide;
  reg [31:0] status_image;

  always @(*) begin : b_wide
    integer i;

    ports_wide = {MASK_BITS{1'b0}};
    done_wide  = {MASK_BITS{1'b0}};
    for (i = 0; i < RADIX; i = i + 1) begin
      ports_wide[i] = rcf_ports_q[i];
      done_wide[i]  = rcf_done_q[i];
    end
  end

  always @(*) begin
    status_image = 32'd0;
    status_image[RCF_STATUS_BUSY_BIT] = rcf_busy_q;
    status_image[RCF_STATUS_CODE_LSB+:RCF_CODE_BITS] = rcf_code_q;
    status_image[RCF_STATUS_PORT_LSB+:PORT_BITS] = rcf_code_port_q;
  end

  // write decode
  wire [INDEX_BITS-1:0] wr_port = cfg_bus_wr_addr[11:5];
  wire wr_cmd = (cfg_bus_wr_addr == REG_RCF_CMD[15:2]);
  wire wr_ports0 = (cfg_bus_wr_addr == REG_RCF_PORTS0[15:2]);
  wire wr_ports1 = (cfg_bus_wr_addr == REG_RCF_PORTS1[15:2]);
  wire wr_status = (cfg_bus_wr_addr == REG_RCF_STATUS[15:2]) ||
      (cfg_bus_wr_addr == REG_RCF_DONE0[15:2]) || (cfg_bus_wr_addr == REG_RCF_DONE1[15:2]);
  wire wr_seen = (cfg_bus_wr_addr == REG_EPOCH_SEEN[15:2]);
  wire wr_timeout = (cfg_bus_wr_addr == REG_ROLE_TIMEOUT[15:2]);
  wire wr_role_ro = (cfg_bus_wr_addr == REG_ROLE_STATUS[15:2]) ||
      (cfg_bus_wr_addr == REG_EPOCH_PRESENT[15:2]);
  wire wr_port_rcf = (cfg_bus_wr_addr[15:12] == PORT_REGION) &&
      ({1'b0, wr_port} < RADIX_LIMIT) && (cfg_bus_wr_addr[4:2] == PREG_RCF[4:2]);
  wire wr_read_only = wr_status || wr_port_rcf || wr_role_ro;


  // command fields
  wire [1:0] cmd_op = cfg_bus_wr_data[1:0];
  wire [3:0] cmd_entry = cfg_bus_wr_data[RCF_CMD_ENTRY_LSB+:4];
  wire [VC_BITS-1:0] cmd_vc = cfg_bus_wr_data[RCF_CMD_VC_LSB+:VC_BITS];
  wire cmd_arg_ok = (cfg_bus_wr_strb == ALL_STROBES) && (cmd_op == RCF_CMD_REMAP) &&
      (cmd_entry < ENTRY_LIMIT) && (cmd_vc < VC_LIMIT) && (|rcf_ports_q);
  wire cmd_idle = (rcf_state_q == ST_IDLE);

  // entries of the other levels, entry = class*3 + level
  reg [MAP_ENTRIES-1:0] other_level;

  always @(*) begin : b_other_level
    integer e;

    for (e = 0; e < MAP_ENTRIES; e = e + 1) begin
      other_level[e] = ((e % LEVELS) != ({28'd0, cmd_entry} % LEVELS));
    end
  end

  // Only the changed entry needs the level check, because the old map already gives
  // each VC one level. A VC whose class 0 fence is still set keeps its old level until
  // it has drained, and a fenced level may only move back onto its fence VC, because
  // the header can name one fence VC only. The peer check covers every VC of the new
  // map, because the next router can drop a VC from its reserved set at any link up.
  reg [RADIX-1:0] level_fail;
  reg [RADIX-1:0] fence_fail;
  reg [RADIX-1:0] peer_fail;
  reg [RADIX-1:0] peer_miss;

  always @(*) begin : b_checks
    integer p;
    integer e;
    integer l;
    reg [VC_BITS-1:0] fence_vc;
    reg [VC_BITS-1:0] map_vc;
    reg [VCS-1:0] used_all;
    reg [VCS-1:0] used_after;

    for (p = 0; p < RADIX; p = p + 1) begin
      level_fail[p] = 1'b0;
      fence_fail[p] = 1'b0;
      peer_fail[p] = 1'b0;
      used_all = {VCS{1'b0}};
      used_after = VC_ONE << cmd_vc;
      for (e = 0; e < MAP_ENTRIES; e = e + 1) begin
        map_vc = cfg_vc_map_q[p*MAP_BITS+e*VC_BITS+:VC_BITS];
        if (other_level[e] && (cfg_vc_map_q[p*MAP_BITS+e*VC_BITS+:VC_BITS] == cmd_vc))
          level_fail[p] = 1'b1;
        used_all = used_all | (VC_ONE << map_vc);
        if (cmd_entry != e[3:0]) used_after = used_after | (VC_ONE << map_vc);
      end
      peer_miss[p] = |(used_all & ~out_rsv_seen_q[p*VCS+:VCS]);
      if (|(used_after & ~out_rsv_seen_q[p*VCS+:VCS])) peer_fail[p] = 1'b1;
      for (l = 0; l < FENCES; l = l + 1) begin
        fence_vc = out_fence_vc_q[(p*FENCES+l)*VC_BITS+:VC_BITS];
        if (out_fence_q[p*FENCES+l]) begin
          if ((cmd_entry == l[3:0]) && (cmd_vc != fence_vc)) fence_fail[p] = 1'b1;
          if (other_level[l] && (cmd_vc == fence_vc)) fence_fail[p] = 1'b1;
        end
      end
      level_fail[p] = level_fail[p] && rcf_ports_q[p];
      fence_fail[p] = fence_fail[p] && rcf_ports_q[p];
      peer_fail[p]  = peer_fail[p] && rcf_ports_q[p];
    end
  end

  // lowest failing port
  wire [PORT_BITS-1:0] level_port = lowest_port(level_fail);
  wire [PORT_BITS-1:0] fence_port = lowest_port(fence_fail);
  wire [PORT_BITS-1:0] peer_port = lowest_port(peer_fail);

  // command outcome, first failing check wins
  reg [RCF_CODE_BITS-1:0] cmd_code;
  reg [PORT_BITS-1:0] cmd_port;

  always @(*) begin
    cmd_port = {PORT_BITS{1'b0}};
    if (!cmd_arg_ok) cmd_code = RCF_CODE_BAD_ARG;
    else if (!cmd_idle) cmd_code = RCF_CODE_BUSY;
    else if (|level_fail) begin
      cmd_code = RCF_CODE_LEVEL;
      cmd_port = level_port;
    end else if (|fence_fail) begin
      cmd_code = RCF_CODE_FENCE;
      cmd_port = fence_port;
    end else if (|peer_fail) begin
      cmd_code = RCF_CODE_PEER;
      cmd_port = peer_port;
    end else cmd_code = RCF_CODE_NONE;
  end

  wire cmd_write = cfg_bus_wr_valid && wr_cmd;
  wire cmd_refused = (cmd_code != RCF_CODE_NONE);
  wire cmd_start = cmd_write && !cmd_refused;

  assign rcf_wr_hit = wr_cmd | wr_ports0 | wr_ports1 | wr_seen | wr_timeout | wr_read_only;
  assign rcf_wr_resp = wr_read_only ? AXI_RESP_DECERR :
      (wr_cmd && cmd_refused) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // port list, written byte by byte
  always @(posedge clk or negedge rst_n) begin : b_ports
    integer i;

    if (!rst_n) begin
      rcf_ports_q <= {RADIX{1'b0}};
    end else if (cfg_bus_wr_valid) begin
      for (i = 0; i < RADIX; i = i + 1) begin
        if (((i < 32) ? wr_ports0 : wr_ports1) && cfg_bus_wr_strb[(i%32)/8])
          rcf_ports_q[i] <= cfg_bus_wr_data[i%32];
      end
    end
  end

  // next port of the walk, lowest first
  wire [PORT_BITS-1:0] next_port = lowest_port(rcf_todo_q);

  // quiesce
  wire [WAIT_BITS-1:0] bound_raw = (cfg_quiesce_q > WAIT_MAX) ? WAIT_MAX : cfg_quiesce_q;
  wire [WAIT_BITS-1:0] bound = (bound_raw < WAIT_MIN) ? WAIT_MIN : bound_raw;
  // The held queue's busy bit is an AND-OR over one-hot port and entry selects, so it
  // is a tree and not a chain of RADIX*12 priority muxes.
  wire [MAP_ENTRIES-1:0] entry_onehot = {{(MAP_ENTRIES - 1) {1'b0}}, 1'b1} << rcf_entry_q;
  wire [RADIX-1:0] port_onehot = {{(RADIX - 1) {1'b0}}, 1'b1} << rcf_port_q;
  reg [RADIX-1:0] port_queue_busy;

  always @(*) begin : b_queue_busy
    integer p;

    for (p = 0; p < RADIX; p = p + 1) begin
      port_queue_busy[p] = |(out_ql_active[p*MAP_ENTRIES+:MAP_ENTRIES] & entry_onehot);
    end
  end

  wire queue_busy = |(port_queue_busy & port_onehot);

  // The output registers the hold, so it can still grant the held queue in the first
  // held cycle, and that grant shows in its live active flag from the second held
  // cycle, the first one checked. The output keeps the level held for two cycles after
  // a swap and for one after an abort, and both limits keep that within the bound.
  wire checking = (rcf_state_q == ST_QUIESCE) && !rcf_swapped_q;
  wire swap = checking && !queue_busy && (rcf_wait_q + WAIT_SWAP_LEAD <= bound);
  wire abort = checking && (rcf_wait_q + WAIT_ABORT_LEAD >= bound);
  wire release_hold = abort || rcf_swapped_q;
  wire [RADIX-1:0] port_bit = {{(RADIX - 1) {1'b0}}, 1'b1} << rcf_port_q;
  wire [RADIX-1:0] todo_left = rcf_todo_q & ~port_bit;
  wire [VC_BITS-1:0] old_vc = cfg_vc_map_q[rcf_port_q*MAP_BITS+rcf_entry_q*VC_BITS+:VC_BITS];
  wire class0_entry = (rcf_entry_q < LEVELS[3:0]);

  // walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcf_state_q <= ST_IDLE;
      rcf_busy_q <= 1'b0;
      rcf_todo_q <= {RADIX{1'b0}};
      rcf_done_q <= {RADIX{1'b0}};
      rcf_port_q <= {PORT_BITS{1'b0}};
      rcf_entry_q <= 4'd0;
      rcf_vc_q <= {VC_BITS{1'b0}};
      rcf_wait_q <= {WAIT_BITS{1'b0}};
      rcf_swapped_q <= 1'b0;
      rcf_gap_q <= {GAP_BITS{1'b0}};
      rcf_hold_q <= {RADIX{1'b0}};
    end else begin
      case (rcf_state_q)
        ST_IDLE: begin
          if (cmd_start) begin
            rcf_state_q <= ST_GAP;
            rcf_busy_q <= 1'b1;
            rcf_todo_q <= rcf_ports_q;
            rcf_done_q <= {RADIX{1'b0}};
            rcf_entry_q <= cmd_entry;
            rcf_vc_q <= cmd_vc;
            rcf_gap_q <= {GAP_BITS{1'b0}};
          end
        end
        ST_GAP: begin
          if (rcf_gap_q == {GAP_BITS{1'b0}}) begin
            rcf_state_q <= ST_HOLD;
            rcf_port_q  <= next_port;
            rcf_hold_q  <= {{(RADIX - 1) {1'b0}}, 1'b1} << next_port;
          end else begin
            rcf_gap_q <= rcf_gap_q - 1'b1;
          end
        end
        ST_HOLD: begin
          rcf_state_q <= ST_QUIESCE;
          rcf_wait_q  <= WAIT_START;
        end
        default: begin
          if (release_hold) begin
            rcf_hold_q <= {RADIX{1'b0}};
            rcf_swapped_q <= 1'b0;
            rcf_todo_q <= todo_left;
            if (rcf_swapped_q) rcf_done_q <= rcf_done_q | port_bit;
            rcf_gap_q <= GAP_CYCLES - 1'b1;
            if (abort || todo_left == {RADIX{1'b0}}) begin
              rcf_state_q <= ST_IDLE;
              rcf_busy_q  <= 1'b0;
            end else begin
              rcf_state_q <= ST_GAP;
            end
          end else if (swap) begin
            rcf_swapped_q <= 1'b1;
          end else begin
            rcf_wait_q <= rcf_wait_q + 1'b1;
          end
        end
      endcase
    end
  end

  // swap: map entry and fence start on one edge, the end of the hold on the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcf_map_wr_valid_q <= 1'b0;
      rcf_map_wr_port_q <= {PORT_BITS{1'b0}};
      rcf_map_wr_vc_q <= {VC_BITS{1'b0}};
      rcf_fence_set_q <= {RADIX{1'b0}};
      rcf_fence_vc_q <= {VC_BITS{1'b0}};
    end else begin
      rcf_map_wr_valid_q <= swap;
      rcf_fence_set_q <= (swap && class0_entry && (old_vc != rcf_vc_q)) ? port_bit : {RADIX{1'b0}};
      if (swap) begin
        rcf_map_wr_port_q <= rcf_port_q;
        rcf_map_wr_vc_q <= rcf_vc_q;
        rcf_fence_vc_q <= old_vc;
      end
    end
  end

  // status and interrupts
  wire walk_done = rcf_swapped_q && (todo_left == {RADIX{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcf_code_q <= RCF_CODE_NONE;
      rcf_code_port_q <= {PORT_BITS{1'b0}};
      rcf_irq_abort_q <= 1'b0;
      rcf_irq_done_q <= 1'b0;
    end else begin
      rcf_irq_abort_q <= abort;
      rcf_irq_done_q  <= walk_done;
      if (cmd_write && cmd_refused) begin
        rcf_code_q <= cmd_code;
        rcf_code_port_q <= cmd_port;
      end else if (abort) begin
        rcf_code_q <= RCF_CODE_ABORT;
        rcf_code_port_q <= rcf_port_q;
      end else if (walk_done) begin
        rcf_code_q <= RCF_CODE_DONE;
        rcf_code_port_q <= rcf_port_q;
      end
    end
  end

  // epoch-seen flags; a header and a clearing write in one cycle leave the flag set
  reg [RADIX-1:0] header_epoch0;
  reg [RADIX-1:0] header_epoch1;

  always @(*) begin : b_epoch
    integer p;

    for (p = 0; p < RADIX; p = p + 1) begin
      header_epoch0[p] = inp_row_valid_s6[p] && inp_row_head_s6[p] && !inp_row_epoch_s6[p];
      header_epoch1[p] = inp_row_valid_s6[p] && inp_row_head_s6[p] && inp_row_epoch_s6[p];
    end
  end

  wire [1:0] seen_clear = (cfg_bus_wr_valid && wr_seen && cfg_bus_wr_strb[0]) ?
      cfg_bus_wr_data[1:0] : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcf_seen_hit_q <= 2'd0;
      rcf_seen_q <= 2'd0;
    end else begin
      rcf_seen_hit_q <= {|header_epoch1, |header_epoch0};
      rcf_seen_q <= (rcf_seen_q & ~seen_clear) | rcf_seen_hit_q;
    end
  end

  // Role change. The port left the candidate sets with the request, and after the
  // settle time every packet routed to it is in its route count, so the change commits
  // once that count is zero. The drain wins over the time-out in the same cycle.
  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_SETTLE = 2'd1;
  localparam [1:0] R_DRAIN = 2'd2;
  localparam integer SETTLE_BITS = 4;
  localparam integer SETTLE_CYCLES = ROLE_SETTLE - 1;
  localparam [SETTLE_BITS-1:0] SETTLE_LAST = SETTLE_CYCLES[SETTLE_BITS-1:0];
  localparam [ROLE_TIMEOUT_BITS-1:0] TIMER_ONE = 1;

  reg [1:0] role_state_q;
  reg [SETTLE_BITS-1:0] role_settle_q;
  reg [ROLE_TIMEOUT_BITS-1:0] role_timer_q;
  reg [ROLE_TIMEOUT_BITS-1:0] role_timeout_q;
  reg [PORT_BITS-1:0] role_port_q;
  reg [1:0] role_new_q;
  reg [3:0] role_code_q;

  wire [ROLE_TIMEOUT_BITS-1:0] role_limit = (role_timeout_q < ROLE_TIMEOUT_MIN) ?
      ROLE_TIMEOUT_MIN : role_timeout_q;
  wire role_drained = (role_state_q == R_DRAIN) && !(|(cnt_port_busy_q & rcf_role_pend_q));
  wire role_expired = (role_state_q != R_IDLE) && !role_drained && (role_timer_q >= role_limit);
  wire role_stays = (role_state_q != R_IDLE) && !role_drained && !role_expired;

  always @(posedge clk or negedge rst_n) begin : b_timeout
    integer b;

    if (!rst_n) begin
      role_timeout_q <= ROLE_TIMEOUT_RESET;
    end else if (cfg_bus_wr_valid && wr_timeout) begin
      for (b = 0; b < 3; b = b + 1) begin
        if (cfg_bus_wr_strb[b]) role_timeout_q[8*b+:8] <= cfg_bus_wr_data[8*b+:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_state_q <= R_IDLE;
      role_settle_q <= {SETTLE_BITS{1'b0}};
      role_timer_q <= {ROLE_TIMEOUT_BITS{1'b0}};
      role_port_q <= {PORT_BITS{1'b0}};
      role_new_q <= ROLE_DISABLED;
      role_code_q <= ROLE_CODE_NONE;
      rcf_role_busy_q <= 1'b0;
      rcf_role_pend_q <= {RADIX{1'b0}};
      rcf_role_wr_valid_q <= 1'b0;
      rcf_role_wr_port_q <= {PORT_BITS{1'b0}};
      rcf_role_wr_role_q <= ROLE_DISABLED;
      rcf_irq_role_done_q <= 1'b0;
      rcf_irq_role_abort_q <= 1'b0;
    end else begin
      // The pending bit clears on the edge on which the port registers take the new role,
      // so the port never rejoins the candidate sets with its old role.
      rcf_role_wr_valid_q <= role_drained;
      if (rcf_role_wr_valid_q) rcf_role_pend_q <= {RADIX{1'b0}};
      rcf_irq_role_done_q  <= role_drained;
      rcf_irq_role_abort_q <= role_expired;
      if (role_drained) begin
        rcf_role_wr_port_q <= role_port_q;
        rcf_role_wr_role_q <= role_new_q;
      end
      case (role_state_q)
        R_IDLE: begin
          if (cfg_role_start) begin
            role_state_q <= R_SETTLE;
            role_settle_q <= SETTLE_LAST;
            role_timer_q <= TIMER_ONE;
            role_port_q <= cfg_role_port;
            role_new_q <= cfg_role_role;
            rcf_role_busy_q <= 1'b1;
            rcf_role_pend_q <= {{(RADIX - 1) {1'b0}}, 1'b1} << cfg_role_port;
          end
        end
        default: begin
          role_timer_q <= role_timer_q + TIMER_ONE;
          if (role_state_q == R_SETTLE) begin
            role_settle_q <= role_settle_q - 1'b1;
            if (role_settle_q == {SETTLE_BITS{1'b0}}) role_state_q <= R_DRAIN;
          end
          if (role_drained || role_expired) begin
            role_state_q <= R_IDLE;
            role_code_q <= role_drained ? ROLE_CODE_DONE : ROLE_CODE_ABORT;
            rcf_role_busy_q <= 1'b0;
            if (role_expired) rcf_role_pend_q <= {RADIX{1'b0}};
          end
        end
      endcase
      // A refusal in the end cycle, or in the commit cycle after it, must not hide the
      // outcome, so only a refusal that meets a change still pending writes BUSY.
      if (cfg_role_refused && role_stays) role_code_q <= ROLE_CODE_BUSY;
    end
  end

  reg [31:0] role_image;

  always @(*) begin
    role_image = 32'd0;
    role_image[ROLE_STATUS_BUSY_BIT] = rcf_role_busy_q;
    role_image[ROLE_STATUS_CODE_LSB+:4] = role_code_q;
    role_image[ROLE_STATUS_PORT_LSB+:PORT_BITS] = role_port_q;
    role_image[ROLE_STATUS_ROLE_LSB+:2] = role_new_q;
  end

  // Peer reserved space. Bit 28 compares the map with the reserved VCs advertised since
  // link up and cannot see a peer that advertises none, which bit 29 shows. Neither is
  // shown until 16 cycles after the first credit message of the session, of either
  // pool, so that the whole advertisement is in out_rsv_seen_q first. A message in the
  // cycle of a link fall is ignored, as at the output, because the flag takes the link
  // registered in the same cycle as the message. Like every unit that reads the pin, we
  // count the link as down until it has been low once after reset.
  localparam integer WAIT_AGE_BITS = 5;
  localparam [WAIT_AGE_BITS-1:0] WAIT_AGE_ONE = 1;
  localparam [WAIT_AGE_BITS-1:0] WAIT_AGE_LIMIT = 5'd16;
  reg [RADIX-1:0] peer_down_seen_q;
  reg [RADIX-1:0] peer_link_q;
  reg [RADIX-1:0] peer_crd_q;
  reg [RADIX-1:0] peer_crd_seen_q;
  reg [RADIX*WAIT_AGE_BITS-1:0] peer_age_q;
  reg [RADIX-1:0] peer_miss_q;
  reg [RADIX-1:0] peer_none_q;
  reg [RADIX-1:0] peer_graced;
  reg [RADIX-1:0] peer_miss_shown;
  reg [RADIX-1:0] peer_none_shown;

  // The count reaches its limit only while the flag is set, so the flag needs no term of
  // its own here.
  always @(*) begin : b_peer_shown
    integer p;

    for (p = 0; p < RADIX; p = p + 1) begin
      peer_graced[p] = peer_link_q[p] &&
          (peer_age_q[p*WAIT_AGE_BITS+:WAIT_AGE_BITS] == WAIT_AGE_LIMIT);
      peer_miss_shown[p] = peer_graced[p] && peer_miss[p] && (|out_rsv_seen_q[p*VCS+:VCS]);
      peer_none_shown[p] = peer_graced[p] && !(|out_rsv_seen_q[p*VCS+:VCS]);
    end
  end

  // grace count, and the interrupt on a rise of either bit
  always @(posedge clk or negedge rst_n) begin : b_peer
    integer p;

    if (!rst_n) begin
      peer_down_seen_q <= {RADIX{1'b0}};
      peer_link_q <= {RADIX{1'b0}};
      peer_crd_q <= {RADIX{1'b0}};
      peer_crd_seen_q <= {RADIX{1'b0}};
      peer_age_q <= {(RADIX * WAIT_AGE_BITS) {1'b0}};
      peer_miss_q <= {RADIX{1'b0}};
      peer_none_q <= {RADIX{1'b0}};
      rcf_irq_peer_q <= 1'b0;
    end else begin
      peer_down_seen_q <= peer_down_seen_q | ~rvr_link_up;
      peer_link_q <= rvr_link_up & peer_down_seen_q;
      peer_crd_q <= rvr_out_crd_valid;
      peer_crd_seen_q <= (peer_crd_seen_q | peer_crd_q) & peer_link_q;
      for (p = 0; p < RADIX; p = p + 1) begin
        if (!peer_crd_seen_q[p] || !peer_link_q[p])
          peer_age_q[p*WAIT_AGE_BITS+:WAIT_AGE_BITS] <= {WAIT_AGE_BITS{1'b0}};
        else if (peer_age_q[p*WAIT_AGE_BITS+:WAIT_AGE_BITS] != WAIT_AGE_LIMIT)
          peer_age_q[p*WAIT_AGE_BITS+:WAIT_AGE_BITS] <= peer_age_q[p*WAIT_AGE_BITS+:WAIT_AGE_BITS] + WAIT_AGE_ONE;
      end
      peer_miss_q <= peer_miss_shown;
      peer_none_q <= peer_none_shown;
      rcf_irq_peer_q <= |((peer_miss_shown & ~peer_miss_q) | (peer_none_shown & ~peer_none_q));
    end
  end

  // read mux
  wire [INDEX_BITS-1:0] rd_port = cfg_bus_rd_addr[11:5];
  wire [PORT_BITS-1:0] rd_index = rd_port[PORT_BITS-1:0];
  wire rd_port_rcf = (cfg_bus_rd_addr[15:12] == PORT_REGION) &&
      ({1'b0, rd_port} < RADIX_LIMIT) && (cfg_bus_rd_addr[4:2] == PREG_RCF[4:2]);
  reg rd_hit;

  always @(*) begin
    rd_hit = 1'b1;
    rcf_rd_data = 32'd0;
    if (rd_port_rcf) begin
      rcf_rd_data[PRCF_FENCE_LSB+:FENCES] = out_fence_q[rd_index*FENCES+:FENCES];
      rcf_rd_data[PRCF_IDLE_BIT] = out_idle_q[rd_index];
      rcf_rd_data[PRCF_FENCE_VC_LSB+:FENCES*VC_BITS] =
          out_fence_vc_q[rd_index*FENCES*VC_BITS+:FENCES*VC_BITS];
      rcf_rd_data[PRCF_SEEN_LSB+:VCS] = out_rsv_seen_q[rd_index*VCS+:VCS];
      rcf_rd_data[PRCF_PEER_MISS_BIT] = peer_miss_shown[rd_index];
      rcf_rd_data[PRCF_PEER_NONE_BIT] = peer_none_shown[rd_index];
    end else begin
      case (cfg_bus_rd_addr)
        REG_RCF_CMD[15:2]: rcf_rd_data = 32'd0;
        REG_RCF_PORTS0[15:2]: rcf_rd_data = ports_wide[31:0];
        REG_RCF_PORTS1[15:2]: rcf_rd_data = ports_wide[63:32];
        REG_RCF_STATUS[15:2]: rcf_rd_data = status_image;
        REG_RCF_DONE0[15:2]: rcf_rd_data = done_wide[31:0];
        REG_RCF_DONE1[15:2]: rcf_rd_data = done_wide[63:32];
        REG_EPOCH_SEEN[15:2]: rcf_rd_data[1:0] = rcf_seen_q;
        REG_ROLE_STATUS[15:2]: rcf_rd_data = role_image;
        REG_ROLE_TIMEOUT[15:2]: rcf_rd_data[ROLE_TIMEOUT_BITS-1:0] = role_timeout_q;
        REG_EPOCH_PRESENT[15:2]: rcf_rd_data[1:0] = cnt_epoch_busy_q;
        default: rd_hit = 1'b0;
      endcase
    end
  end

  assign rcf_rd_hit = rd_hit;

endmodule
