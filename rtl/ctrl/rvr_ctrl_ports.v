// Per-port registers of the control plane: PORT_CFG, PORT_RSV_VC, the VC map,
// PORT_STATUS and PORT_DS_POOL for every port below RADIX. A map write is merged with the current
// map under its strobes and refused when the result gives one VC to two levels or
// names VC 12 to 15 or a VC outside the next router's reserved set. Reserved-set, map and downstream pool writes are refused while
// link_en is set, and map and reserved-set writes also while a remap runs. A remap
// swaps one map entry through its own write port. A class 0 map change through the
// register is refused while the link is up, while the next router still holds packets
// of the old VC or while a remap fence of the port is set, because it has no fence of
// its own. A role write
// that changes a usable port from one used role to another is handed to the
// reconfiguration controller, which writes the new role once the port has drained.
module rvr_ctrl_ports #(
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
    output wire cfg_port_wr_hit,
    output wire [1:0] cfg_port_wr_resp,
    output wire cfg_port_rd_hit,
    output reg [31:0] cfg_port_rd_data,

    // status
    input wire [RADIX-1:0] lnk_link_up_q,
    input wire [RADIX-1:0] lnk_usable_q,
    input wire [RADIX-1:0] cfg_link_en_q,
    input wire [RADIX*12-1:0] out_vc_empty_q,
    input wire [RADIX*3-1:0] out_fence_q,

    // remap swap
    input wire rcf_busy_q,
    input wire rcf_map_wr_valid_q,
    input wire [$clog2(RADIX)-1:0] rcf_map_wr_port_q,
    input wire [3:0] rcf_map_wr_entry_q,
    input wire [3:0] rcf_map_wr_vc_q,

    // role change
    input wire rcf_role_busy_q,
    input wire [RADIX-1:0] rcf_role_pend_q,
    input wire rcf_role_wr_valid_q,
    input wire [$clog2(RADIX)-1:0] rcf_role_wr_port_q,
    input wire [1:0] rcf_role_wr_role_q,
    output wire cfg_role_start,
    output wire [$clog2(RADIX)-1:0] cfg_role_port,
    output wire [1:0] cfg_role_role,
    output wire cfg_role_refused,

    // configuration
    output reg [RADIX*2-1:0] cfg_port_role_q,
    output reg [RADIX-1:0] cfg_port_enable_q,
    output reg [RADIX-1:0] cfg_port_link_en_q,
    output reg [RADIX*12-1:0] cfg_rsv_vc_q,
    output reg [RADIX*48-1:0] cfg_vc_map_q,
    output reg [RADIX*10-1:0] cfg_ds_shared_q,
    output reg [RADIX*12-1:0] cfg_ds_rsv_q,
    output reg [RADIX*4-1:0] cfg_port_slot_q
);

  `include "rvr_defs.vh"
  localparam integer PORT_BITS = $clog2(RADIX);
  `include "rvr_regs.vh"

  localparam integer MAP_ENTRIES = CLASSES * LEVELS;
  localparam integer MAP_BITS = MAP_ENTRIES * VC_BITS;
  localparam integer MAP0_ENTRIES = 8;
  localparam integer MAP0_BITS = MAP0_ENTRIES * VC_BITS;
  localparam integer MAP1_BITS = MAP_BITS - MAP0_BITS;
  localparam integer INDEX_BITS = 7;
  localparam [INDEX_BITS:0] RADIX_LIMIT = RADIX[INDEX_BITS:0];
  localparam [VC_BITS-1:0] VC_LIMIT = VCS[VC_BITS-1:0];
  localparam [3:0] PORT_REGION = REG_PORT_BASE[15:12];
  localparam [SLOT_BITS-1:0] SLOT_RESET = {SLOT_BITS{1'b0}};

  // a map is legal when every entry is a real VC and no VC carries two levels
  function automatic map_legal;
    input [MAP_BITS-1:0] map;
    integer c1, l1, c2, l2;
    begin
      map_legal = 1'b1;
      for (c1 = 0; c1 < CLASSES; c1 = c1 + 1) begin
        for (l1 = 0; l1 < LEVELS; l1 = l1 + 1) begin
          if (map[(c1*LEVELS+l1)*VC_BITS+:VC_BITS] > VC_LIMIT - 1'b1) map_legal = 1'b0;
          for (c2 = 0; c2 < CLASSES; c2 = c2 + 1) begin
            for (l2 = 0; l2 < LEVELS; l2 = l2 + 1) begin
              if (l1 != l2 && map[(c1*LEVELS+l1)*VC_BITS+:VC_BITS] ==
                  map[(c2*LEVELS+l2)*VC_BITS+:VC_BITS])
                map_legal = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  // byte-wise write merge
  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer b;
    begin
      merge = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        if (strb[b]) merge[8*b+:8] = new_value[8*b+:8];
      end
    end
  endfunction


  // write decode
  wire [INDEX_BITS-1:0] wr_port = cfg_bus_wr_addr[11:5];
  wire [4:2] wr_offset = cfg_bus_wr_addr[4:2];
  wire wr_region = (cfg_bus_wr_addr[15:12] == PORT_REGION) && ({1'b0, wr_port} < RADIX_LIMIT);
  wire wr_cfg = wr_region && (wr_offset == PREG_CFG[4:2]);
  wire wr_rsv = wr_region && (wr_offset == PREG_RSV_VC[4:2]);
  wire wr_map0 = wr_region && (wr_offset == PREG_VC_MAP0[4:2]);
  wire wr_map1 = wr_region && (wr_offset == PREG_VC_MAP1[4:2]);
  wire wr_status = wr_region && (wr_offset == PREG_STATUS[4:2]);
  wire wr_ds_pool = wr_region && (wr_offset == PREG_DS_POOL[4:2]);

  // current values of the addressed port
  wire [PORT_BITS-1:0] wr_index = wr_port[PORT_BITS-1:0];
  wire [ROLE_BITS-1:0] old_role = cfg_port_role_q[wr_index*ROLE_BITS+:ROLE_BITS];
  wire old_enable = cfg_port_enable_q[wr_index];
  wire old_link_en = cfg_port_link_en_q[wr_index];
  wire [SLOT_BITS-1:0] old_slot = cfg_port_slot_q[wr_index*SLOT_BITS+:SLOT_BITS];
  wire [VCS-1:0] old_rsv = cfg_rsv_vc_q[wr_index*VCS+:VCS];
  wire [MAP_BITS-1:0] old_map = cfg_vc_map_q[wr_index*MAP_BITS+:MAP_BITS];
  wire [DS_SHARED_BITS-1:0] old_ds_shared = cfg_ds_shared_q[wr_index*DS_SHARED_BITS+:DS_SHARED_BITS];
  wire [VCS-1:0] old_ds_rsv = cfg_ds_rsv_q[wr_index*VCS+:VCS];

  wire [31:0] cfg_image = {20'd0, old_slot, 2'd0, old_link_en, old_enable, 2'd0, old_role};
  reg [31:0] wr_image;

  always @(*) begin
    case (wr_offset)
      PREG_CFG[4:2]: wr_image = cfg_image;
      PREG_RSV_VC[4:2]: wr_image = {{(32 - VCS) {1'b0}}, old_rsv};
      PREG_VC_MAP0[4:2]: wr_image = old_map[MAP0_BITS-1:0];
      PREG_DS_POOL[4:2]:
      wr_image = {
        {(32 - DS_RSV_LSB - VCS) {1'b0}},
        old_ds_rsv,
        {(DS_RSV_LSB - DS_SHARED_BITS) {1'b0}},
        old_ds_shared
      };
      default: wr_image = {{(32 - MAP1_BITS) {1'b0}}, old_map[MAP_BITS-1:MAP0_BITS]};
    endcase
  end

  wire [31:0] wr_merged = merge(wr_image, cfg_bus_wr_data, cfg_bus_wr_strb);
  wire [MAP_BITS-1:0] map_next = wr_map0 ? {old_map[MAP_BITS-1:MAP0_BITS], wr_merged} :
      {wr_merged[MAP1_BITS-1:0], old_map[MAP0_BITS-1:0]};

  // Class 0 entries that a map write moves while the link is up or off a VC still busy
  // at the next router. With the link up, a packet sent on the old VC since the last
  // VC-empty vector is not in it, and nothing would order the new VC behind it.
  wire [VCS-1:0] old_empty = out_vc_empty_q[wr_index*VCS+:VCS];
  wire old_link_up = lnk_link_up_q[wr_index];
  reg class0_unsafe;

  always @(*) begin : b_class0_unsafe
    integer l;
    integer v;

    class0_unsafe = |out_fence_q[wr_index*LEVELS+:LEVELS];
    for (l = 0; l < LEVELS; l = l + 1) begin
      if ((map_next[l*VC_BITS+:VC_BITS] != old_map[l*VC_BITS+:VC_BITS]) && old_link_up)
        class0_unsafe = 1'b1;
      for (v = 0; v < VCS; v = v + 1) begin
        if ((map_next[l*VC_BITS+:VC_BITS] != old_map[l*VC_BITS+:VC_BITS]) &&
            (old_map[l*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]) && !old_empty[v])
          class0_unsafe = 1'b1;
      end
    end
  end

  // VCs of the new map that the next router does not reserve
  reg map_unreserved;

  always @(*) begin : b_map_unreserved
    integer e;
    integer v;

    map_unreserved = 1'b0;
    for (e = 0; e < MAP_ENTRIES; e = e + 1) begin
      for (v = 0; v < VCS; v = v + 1) begin
        if ((map_next[e*VC_BITS+:VC_BITS] == v[VC_BITS-1:0]) && !old_ds_rsv[v])
          map_unreserved = 1'b1;
      end
    end
  end

  // refusals
  wire map_refused = (wr_map0 || wr_map1) &&
      (old_link_en || rcf_busy_q || rcf_map_wr_valid_q || class0_unsafe || map_unreserved ||
      !map_legal(
      map_next
  ));
  wire rsv_refused = wr_rsv && (old_link_en || rcf_busy_q || rcf_map_wr_valid_q);
  wire ds_refused = wr_ds_pool && old_link_en;

  // Role change of a usable port. The role commit of the previous change counts as
  // pending in its own cycle, so a write never merges with a role about to change.
  wire [ROLE_BITS-1:0] new_role = wr_merged[CFG_ROLE_LSB+:ROLE_BITS];
  wire role_moves = (new_role != old_role);
  wire role_op = wr_cfg && role_moves && (old_role != ROLE_DISABLED) &&
      (new_role != ROLE_DISABLED) && old_enable && wr_merged[CFG_ENABLE_BIT] &&
      lnk_link_up_q[wr_index];
  wire role_blocked = rcf_role_busy_q || rcf_role_wr_valid_q;
  wire role_pending_here = rcf_role_pend_q[wr_index] ||
      (rcf_role_wr_valid_q && (rcf_role_wr_port_q == wr_index));
  wire role_refused = wr_cfg && role_blocked && (role_op || (role_pending_here && role_moves));
  wire wr_refused = map_refused || rsv_refused || ds_refused || role_refused;

  assign cfg_role_start = cfg_bus_wr_valid && role_op && !role_refused;
  assign cfg_role_port = wr_index;
  assign cfg_role_role = new_role;
  assign cfg_role_refused = cfg_bus_wr_valid && role_refused;
  wire wr_accept = cfg_bus_wr_valid && !wr_refused;

  assign cfg_port_wr_hit = wr_cfg | wr_rsv | wr_map0 | wr_map1 | wr_status | wr_ds_pool;
  assign cfg_port_wr_resp = wr_status ? AXI_RESP_DECERR :
      wr_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // per-port registers
  genvar g;

  generate
    for (g = 0; g < RADIX; g = g + 1) begin : g_port
      wire selected = wr_accept && (wr_index == g);
      wire swap_here = rcf_map_wr_valid_q && (rcf_map_wr_port_q == g);
      integer e;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_port_role_q[g*ROLE_BITS+:ROLE_BITS] <= ROLE_DISABLED;
          cfg_port_enable_q[g] <= 1'b0;
          cfg_port_link_en_q[g] <= 1'b0;
          cfg_port_slot_q[g*SLOT_BITS+:SLOT_BITS] <= SLOT_RESET;
          cfg_rsv_vc_q[g*VCS+:VCS] <= RSV_VC_RESET;
          cfg_vc_map_q[g*MAP_BITS+:MAP_BITS] <= VC_MAP_RESET;
          cfg_ds_shared_q[g*DS_SHARED_BITS+:DS_SHARED_BITS] <= DS_SHARED_RESET;
          cfg_ds_rsv_q[g*VCS+:VCS] <= RSV_VC_RESET;
        end else begin
          if (selected && wr_cfg) begin
            if (!role_op) cfg_port_role_q[g*ROLE_BITS+:ROLE_BITS] <= new_role;
            cfg_port_enable_q[g] <= wr_merged[CFG_ENABLE_BIT];
            cfg_port_link_en_q[g] <= wr_merged[CFG_LINK_EN_BIT];
            cfg_port_slot_q[g*SLOT_BITS+:SLOT_BITS] <= wr_merged[CFG_SLOT_LSB+:SLOT_BITS];
          end
          if (selected && wr_rsv) cfg_rsv_vc_q[g*VCS+:VCS] <= wr_merged[VCS-1:0];
          if (selected && (wr_map0 || wr_map1)) cfg_vc_map_q[g*MAP_BITS+:MAP_BITS] <= map_next;
          if (selected && wr_ds_pool) begin
            cfg_ds_shared_q[g*DS_SHARED_BITS+:DS_SHARED_BITS] <= wr_merged[DS_SHARED_BITS-1:0];
            cfg_ds_rsv_q[g*VCS+:VCS] <= wr_merged[DS_RSV_LSB+:VCS];
          end

          // Role commit of a role change. It comes after the register write, so a write to
          // the port in the commit cycle keeps its other fields and takes the new role.
          if (rcf_role_wr_valid_q && (rcf_role_wr_port_q == g))
            cfg_port_role_q[g*ROLE_BITS+:ROLE_BITS] <= rcf_role_wr_role_q;

          // remap swap of one entry; map writes are refused in that cycle
          if (swap_here) begin
            for (e = 0; e < MAP_ENTRIES; e = e + 1) begin
              if (rcf_map_wr_entry_q == e[3:0])
                cfg_vc_map_q[g*MAP_BITS+e*VC_BITS+:VC_BITS] <= rcf_map_wr_vc_q;
            end
          end
        end
      end
    end
  endgenerate

  // read decode
  wire [INDEX_BITS-1:0] rd_port = cfg_bus_rd_addr[11:5];
  wire [4:2] rd_offset = cfg_bus_rd_addr[4:2];
  wire rd_region = (cfg_bus_rd_addr[15:12] == PORT_REGION) && ({1'b0, rd_port} < RADIX_LIMIT);
  wire [PORT_BITS-1:0] rd_index = rd_port[PORT_BITS-1:0];
  reg rd_hit;

  always @(*) begin
    rd_hit = rd_region;
    cfg_port_rd_data = 32'd0;
    case (rd_offset)
      PREG_CFG[4:2]: begin
        cfg_port_rd_data[CFG_ROLE_LSB+:ROLE_BITS] = cfg_port_role_q[rd_index*ROLE_BITS+:ROLE_BITS];
        cfg_port_rd_data[CFG_ENABLE_BIT] = cfg_port_enable_q[rd_index];
        cfg_port_rd_data[CFG_LINK_EN_BIT] = cfg_port_link_en_q[rd_index];
        cfg_port_rd_data[CFG_SLOT_LSB+:SLOT_BITS] = cfg_port_slot_q[rd_index*SLOT_BITS+:SLOT_BITS];
      end
      PREG_RSV_VC[4:2]: cfg_port_rd_data[VCS-1:0] = cfg_rsv_vc_q[rd_index*VCS+:VCS];
      PREG_VC_MAP0[4:2]: cfg_port_rd_data = cfg_vc_map_q[rd_index*MAP_BITS+:MAP0_BITS];
      PREG_VC_MAP1[4:2]:
      cfg_port_rd_data[MAP1_BITS-1:0] = cfg_vc_map_q[rd_index*MAP_BITS+MAP0_BITS+:MAP1_BITS];
      PREG_STATUS[4:2]: begin
        cfg_port_rd_data[PSTATUS_LINK_UP_BIT] = lnk_link_up_q[rd_index];
        cfg_port_rd_data[PSTATUS_USABLE_BIT] = lnk_usable_q[rd_index];
        cfg_port_rd_data[PSTATUS_LINK_EN_BIT] = cfg_link_en_q[rd_index];
        cfg_port_rd_data[PSTATUS_ROLE_PEND_BIT] = rcf_role_pend_q[rd_index];
        cfg_port_rd_data[PSTATUS_EMPTY_LSB+:VCS] = out_vc_empty_q[rd_index*VCS+:VCS];
      end
      PREG_DS_POOL[4:2]: begin
        cfg_port_rd_data[DS_SHARED_BITS-1:0] =
            cfg_ds_shared_q[rd_index*DS_SHARED_BITS+:DS_SHARED_BITS];
        cfg_port_rd_data[DS_RSV_LSB+:VCS] = cfg_ds_rsv_q[rd_index*VCS+:VCS];
      end
      default: rd_hit = 1'b0;
    endcase
    if (!rd_hit) cfg_port_rd_data = 32'd0;
  end

  assign cfg_port_rd_hit = rd_hit;

endmodule
