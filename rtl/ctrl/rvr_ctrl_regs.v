// Global registers, interrupt status, per-port link and credit-excess events and
// error capture of the control plane. Error events from every port are registered
// first, then ORed into the status bits and priority-encoded (lowest port first)
// into ERR_CAPTURE. A status bit that is set by an event in the same cycle as a
// clearing write stays set.
module rvr_ctrl_regs #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input wire cfg_bus_wr_valid,
    input wire [15:2] cfg_bus_wr_addr,
    input wire [31:0] cfg_bus_wr_data,
    input wire [3:0] cfg_bus_wr_strb,
    input wire [15:2] cfg_bus_rd_addr,
    output wire cfg_glb_wr_hit,
    output wire [1:0] cfg_glb_wr_resp,
    output wire cfg_glb_rd_hit,
    output reg [31:0] cfg_glb_rd_data,

    // interrupt sources
    input wire [RADIX-1:0] inp_ing_evt_valid_q,
    input wire [RADIX*4-1:0] inp_ing_evt_code_q,
    input wire lnk_change,
    input wire [RADIX-1:0] lnk_change_ports,
    input wire [RADIX-1:0] out_crd_excess_q,
    input wire cfg_bank_commit,
    input wire [7:0] lnk_version_q,
    input wire rcf_irq_abort,
    input wire rcf_irq_done,
    input wire rcf_irq_role_done,
    input wire rcf_irq_role_abort,
    input wire rcf_irq_peer,

    // configuration
    output reg [9:0] cfg_own_group_q,
    output reg [4:0] cfg_own_router_q,
    output reg [3:0] cfg_hop_limit_q,
    output wire [8:0] cfg_quiesce_q,
    output reg [7:2] cfg_class_mode_q,
    output reg [31:0] cfg_class_bias_q,
    output reg [11:0] cfg_hint_age_q,
    output reg cfg_hint_send_q,
    output reg [29:0] cfg_occ_thresh_q,
    output reg rvr_irq_error,
    output reg rvr_irq_link,
    output reg rvr_irq_reconfig
);

  `include "rvr_defs.vh"
  `include "rvr_regs.vh"

  localparam [31:0] BUILD_VALUE = (RADIX << BUILD_RADIX_LSB) | (BUF_FLITS << BUILD_BUF_LSB) |
      (VCS << BUILD_VCS_LSB);
  localparam integer MODE_FIELD_BITS = CLASSES * MODE_BITS;
  localparam integer MASK_BITS = 64;
  localparam integer HELD_MAX = BUF_FLITS - MAX_PKT * VCS + MAX_PKT * LEVELS;
  localparam integer OCC_T1_RESET = HELD_MAX / 4;
  localparam integer OCC_T2_RESET = HELD_MAX / 2;
  localparam integer OCC_T3_RESET = 3 * HELD_MAX / 4;
  localparam [29:0] OCC_THRESH_RESET = {OCC_T3_RESET[9:0], OCC_T2_RESET[9:0], OCC_T1_RESET[9:0]};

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

  reg [QUIESCE_BITS-1:0] cfg_quiesce_bound_q;
  reg [IRQ_BITS-1:0] cfg_irq_status_q;
  reg [IRQ_BITS-1:0] cfg_irq_enable_q;
  reg [RADIX-1:0] cfg_err_overflow_q;
  reg [RADIX-1:0] cfg_err_framing_q;
  reg [RADIX-1:0] cfg_err_excess_q;
  reg [RADIX-1:0] cfg_link_event_q;
  reg [RADIX-1:0] cfg_crd_excess_q;
  reg cfg_err_valid_q;
  reg [5:0] cfg_err_port_q;
  reg [EVT_BITS-1:0] cfg_err_code_q;

  // register images as read
  wire [31:0] own_id_image = {11'd0, cfg_own_router_q, 6'd0, cfg_own_group_q};
  wire [31:0] hop_limit_image = {28'd0, cfg_hop_limit_q};
  wire [31:0] quiesce_image = {{(32 - QUIESCE_BITS) {1'b0}}, cfg_quiesce_bound_q};
  wire [31:0] class_mode_image = {24'd0, cfg_class_mode_q, {MODE_BITS{1'b0}}};
  wire [31:0] hint_cfg_image = {15'd0, cfg_hint_send_q, 4'd0, cfg_hint_age_q};
  wire [31:0] occ_thresh_image = {2'd0, cfg_occ_thresh_q};

  assign cfg_quiesce_q = cfg_quiesce_bound_q;
  wire [31:0] irq_status_image = {{(32 - IRQ_BITS) {1'b0}}, cfg_irq_status_q};
  wire [31:0] irq_enable_image = {{(32 - IRQ_BITS) {1'b0}}, cfg_irq_enable_q};
  wire [31:0] version_image = {{(32 - VERSION_BITS) {1'b0}}, lnk_version_q};
  reg [31:0] err_image;
  reg [MASK_BITS-1:0] link_event_image;
  reg [MASK_BITS-1:0] crd_excess_image;

  always @(*) begin
    link_event_image = {MASK_BITS{1'b0}};
    crd_excess_image = {MASK_BITS{1'b0}};
    link_event_image[RADIX-1:0] = cfg_link_event_q;
    crd_excess_image[RADIX-1:0] = cfg_crd_excess_q;
  end

  always @(*) begin
    err_image = 32'd0;
    err_image[ERR_PORT_LSB+:6] = cfg_err_port_q;
    err_image[ERR_CODE_LSB+:EVT_BITS] = cfg_err_code_q;
    err_image[ERR_VALID_BIT] = cfg_err_valid_q;
  end

  // write decode
  wire wr_own_id = (cfg_bus_wr_addr == REG_OWN_ID[15:2]);
  wire wr_hop_limit = (cfg_bus_wr_addr == REG_HOP_LIMIT[15:2]);
  wire wr_quiesce = (cfg_bus_wr_addr == REG_QUIESCE_BOUND[15:2]);
  wire wr_class_mode = (cfg_bus_wr_addr == REG_CLASS_MODE[15:2]);
  wire wr_class_bias = (cfg_bus_wr_addr == REG_CLASS_BIAS[15:2]);
  wire wr_irq_status = (cfg_bus_wr_addr == REG_IRQ_STATUS[15:2]);
  wire wr_hint_cfg = (cfg_bus_wr_addr == REG_HINT_CFG[15:2]);
  wire wr_occ_thresh = (cfg_bus_wr_addr == REG_OCC_THRESH[15:2]);
  wire wr_irq_enable = (cfg_bus_wr_addr == REG_IRQ_ENABLE[15:2]);
  wire wr_link_event0 = (cfg_bus_wr_addr == REG_LINK_EVENT0[15:2]);
  wire wr_link_event1 = (cfg_bus_wr_addr == REG_LINK_EVENT1[15:2]);
  wire wr_crd_excess0 = (cfg_bus_wr_addr == REG_CRD_EXCESS0[15:2]);
  wire wr_crd_excess1 = (cfg_bus_wr_addr == REG_CRD_EXCESS1[15:2]);
  wire wr_read_only = (cfg_bus_wr_addr == REG_ID[15:2]) ||
      (cfg_bus_wr_addr == REG_BUILD[15:2]) ||
      (cfg_bus_wr_addr == REG_ROUTE_VERSION[15:2]) ||
      (cfg_bus_wr_addr == REG_ERR_CAPTURE[15:2]);
  wire wr_writable = wr_own_id | wr_hop_limit | wr_quiesce | wr_class_mode | wr_class_bias |
      wr_irq_status | wr_irq_enable | wr_link_event0 | wr_link_event1 | wr_crd_excess0 |
      wr_crd_excess1 | wr_hint_cfg | wr_occ_thresh;

  reg [31:0] wr_image;
  wire [31:0] wr_merged;

  // class 0 is always deterministic, so a write that would change it is refused
  wire mode_refused = wr_class_mode && (wr_merged[MODE_BITS-1:0] != MODE_DETERMINISTIC);

  assign cfg_glb_wr_hit = wr_writable | wr_read_only;
  assign cfg_glb_wr_resp = wr_read_only ? AXI_RESP_DECERR :
      mode_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // W1C merges into zero, so bytes without a strobe clear nothing
  always @(*) begin
    case (cfg_bus_wr_addr)
      REG_OWN_ID[15:2]: wr_image = own_id_image;
      REG_HOP_LIMIT[15:2]: wr_image = hop_limit_image;
      REG_QUIESCE_BOUND[15:2]: wr_image = quiesce_image;
      REG_CLASS_MODE[15:2]: wr_image = class_mode_image;
      REG_CLASS_BIAS[15:2]: wr_image = cfg_class_bias_q;
      REG_IRQ_ENABLE[15:2]: wr_image = irq_enable_image;
      REG_HINT_CFG[15:2]: wr_image = hint_cfg_image;
      REG_OCC_THRESH[15:2]: wr_image = occ_thresh_image;
      default: wr_image = 32'd0;
    endcase
  end

  assign wr_merged = merge(wr_image, cfg_bus_wr_data, cfg_bus_wr_strb);

  // plain registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_own_group_q <= 10'd0;
      cfg_own_router_q <= 5'd0;
      cfg_hop_limit_q <= HOP_LIMIT_RESET;
      cfg_quiesce_bound_q <= QUIESCE_RESET;
      cfg_class_mode_q <= {(MODE_FIELD_BITS - MODE_BITS) {1'b0}};
      cfg_class_bias_q <= 32'd0;
      cfg_irq_enable_q <= {IRQ_BITS{1'b0}};
      cfg_hint_age_q <= HINT_AGE_RESET;
      cfg_hint_send_q <= 1'b0;
      cfg_occ_thresh_q <= OCC_THRESH_RESET;
    end else if (cfg_bus_wr_valid) begin
      if (wr_own_id) begin
        cfg_own_group_q  <= wr_merged[OWN_GROUP_LSB+:10];
        cfg_own_router_q <= wr_merged[OWN_ROUTER_LSB+:5];
      end
      if (wr_hop_limit) cfg_hop_limit_q <= wr_merged[3:0];
      if (wr_quiesce) cfg_quiesce_bound_q <= wr_merged[QUIESCE_BITS-1:0];
      if (wr_class_mode && !mode_refused)
        cfg_class_mode_q <= wr_merged[MODE_FIELD_BITS-1:MODE_BITS];
      if (wr_class_bias) cfg_class_bias_q <= wr_merged;
      if (wr_irq_enable) cfg_irq_enable_q <= wr_merged[IRQ_BITS-1:0];
      if (wr_hint_cfg) begin
        cfg_hint_age_q  <= wr_merged[HINT_AGE_LSB+:12];
        cfg_hint_send_q <= wr_merged[HINT_SEND_BIT];
      end
      if (wr_occ_thresh) cfg_occ_thresh_q <= wr_merged[29:0];
    end
  end

  // error events, registered per port
  genvar g;

  generate
    for (g = 0; g < RADIX; g = g + 1) begin : g_err
      wire [EVT_BITS-1:0] code = inp_ing_evt_code_q[g*EVT_BITS+:EVT_BITS];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_err_overflow_q[g] <= 1'b0;
          cfg_err_framing_q[g]  <= 1'b0;
          cfg_err_excess_q[g]   <= 1'b0;
        end else begin
          cfg_err_overflow_q[g] <= inp_ing_evt_valid_q[g] && (code == EVT_DROP_OVERFLOW);
          cfg_err_framing_q[g]  <= inp_ing_evt_valid_q[g] && (code == EVT_FRAMING);
          cfg_err_excess_q[g]   <= out_crd_excess_q[g];
        end
      end
    end
  endgenerate

  // lowest port with an error, input errors ahead of excess at one port
  wire [RADIX-1:0] err_any = cfg_err_overflow_q | cfg_err_framing_q | cfg_err_excess_q;
  reg [5:0] err_first_port;
  reg [EVT_BITS-1:0] err_first_code;
  integer e;

  always @(*) begin
    err_first_port = 6'd0;
    err_first_code = EVT_NONE;
    for (e = RADIX - 1; e >= 0; e = e - 1) begin
      if (err_any[e]) begin
        err_first_port = e[5:0];
        err_first_code = cfg_err_overflow_q[e] ? EVT_DROP_OVERFLOW :
            cfg_err_framing_q[e] ? EVT_FRAMING : EVT_CRD_EXCESS;
      end
    end
  end

  // per-port link and excess events
  wire [MASK_BITS-1:0] mask_clear = {wr_merged, wr_merged};
  wire [MASK_BITS-1:0] link_clear_word = {
    {32{cfg_bus_wr_valid && wr_link_event1}}, {32{cfg_bus_wr_valid && wr_link_event0}}
  };
  wire [MASK_BITS-1:0] excess_clear_word = {
    {32{cfg_bus_wr_valid && wr_crd_excess1}}, {32{cfg_bus_wr_valid && wr_crd_excess0}}
  };
  wire [MASK_BITS-1:0] link_clear = mask_clear & link_clear_word;
  wire [MASK_BITS-1:0] excess_clear = mask_clear & excess_clear_word;
  wire unused_mask_clear = ^{link_clear, excess_clear};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_link_event_q <= {RADIX{1'b0}};
      cfg_crd_excess_q <= {RADIX{1'b0}};
    end else begin
      cfg_link_event_q <= (cfg_link_event_q & ~link_clear[RADIX-1:0]) | lnk_change_ports;
      cfg_crd_excess_q <= (cfg_crd_excess_q & ~excess_clear[RADIX-1:0]) | cfg_err_excess_q;
    end
  end

  // interrupt status
  wire [IRQ_BITS-1:0] irq_set;
  wire [IRQ_BITS-1:0] irq_clear = (cfg_bus_wr_valid && wr_irq_status) ?
      wr_merged[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};
  wire [IRQ_BITS-1:0] irq_status_next = (cfg_irq_status_q & ~irq_clear) | irq_set;
  wire [IRQ_BITS-1:0] irq_enable_eff = (cfg_bus_wr_valid && wr_irq_enable) ?
      wr_merged[IRQ_BITS-1:0] : cfg_irq_enable_q;
  wire [IRQ_BITS-1:0] irq_pending = irq_status_next & irq_enable_eff;

  assign irq_set[IRQ_ERR_OVERFLOW] = |cfg_err_overflow_q;
  assign irq_set[IRQ_ERR_FRAMING] = |cfg_err_framing_q;
  assign irq_set[IRQ_LINK_CHANGE] = lnk_change;
  assign irq_set[IRQ_RECONFIG_ABORT] = rcf_irq_abort;
  assign irq_set[IRQ_RECONFIG_DONE] = cfg_bank_commit | rcf_irq_done;
  assign irq_set[IRQ_CRD_EXCESS] = |cfg_err_excess_q;
  assign irq_set[IRQ_ROLE_DONE] = rcf_irq_role_done;
  assign irq_set[IRQ_ROLE_ABORT] = rcf_irq_role_abort;
  assign irq_set[IRQ_PEER_MISS] = rcf_irq_peer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_irq_status_q <= {IRQ_BITS{1'b0}};
      rvr_irq_error <= 1'b0;
      rvr_irq_link <= 1'b0;
      rvr_irq_reconfig <= 1'b0;
    end else begin
      cfg_irq_status_q <= irq_status_next;
      rvr_irq_error <= irq_pending[IRQ_ERR_OVERFLOW] | irq_pending[IRQ_ERR_FRAMING] |
          irq_pending[IRQ_CRD_EXCESS];
      rvr_irq_link <= irq_pending[IRQ_LINK_CHANGE] | irq_pending[IRQ_PEER_MISS];
      rvr_irq_reconfig <= irq_pending[IRQ_RECONFIG_ABORT] | irq_pending[IRQ_RECONFIG_DONE] |
          irq_pending[IRQ_ROLE_DONE] | irq_pending[IRQ_ROLE_ABORT];
    end
  end

  // error capture, held while either error bit is set
  wire err_bits_set = irq_status_next[IRQ_ERR_OVERFLOW] | irq_status_next[IRQ_ERR_FRAMING] |
      irq_status_next[IRQ_CRD_EXCESS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_valid_q <= 1'b0;
      cfg_err_port_q  <= 6'd0;
      cfg_err_code_q  <= EVT_NONE;
    end else if (!err_bits_set) begin
      cfg_err_valid_q <= 1'b0;
      cfg_err_port_q  <= 6'd0;
      cfg_err_code_q  <= EVT_NONE;
    end else if (!cfg_err_valid_q && (|err_any)) begin
      cfg_err_valid_q <= 1'b1;
      cfg_err_port_q  <= err_first_port;
      cfg_err_code_q  <= err_first_code;
    end
  end

  // read mux
  reg rd_hit;

  always @(*) begin
    rd_hit = 1'b1;
    case (cfg_bus_rd_addr)
      REG_ID[15:2]: cfg_glb_rd_data = ID_VALUE;
      REG_BUILD[15:2]: cfg_glb_rd_data = BUILD_VALUE;
      REG_OWN_ID[15:2]: cfg_glb_rd_data = own_id_image;
      REG_HOP_LIMIT[15:2]: cfg_glb_rd_data = hop_limit_image;
      REG_QUIESCE_BOUND[15:2]: cfg_glb_rd_data = quiesce_image;
      REG_CLASS_MODE[15:2]: cfg_glb_rd_data = class_mode_image;
      REG_CLASS_BIAS[15:2]: cfg_glb_rd_data = cfg_class_bias_q;
      REG_HINT_CFG[15:2]: cfg_glb_rd_data = hint_cfg_image;
      REG_OCC_THRESH[15:2]: cfg_glb_rd_data = occ_thresh_image;
      REG_IRQ_STATUS[15:2]: cfg_glb_rd_data = irq_status_image;
      REG_IRQ_ENABLE[15:2]: cfg_glb_rd_data = irq_enable_image;
      REG_ROUTE_VERSION[15:2]: cfg_glb_rd_data = version_image;
      REG_ERR_CAPTURE[15:2]: cfg_glb_rd_data = err_image;
      REG_LINK_EVENT0[15:2]: cfg_glb_rd_data = link_event_image[31:0];
      REG_LINK_EVENT1[15:2]: cfg_glb_rd_data = link_event_image[63:32];
      REG_CRD_EXCESS0[15:2]: cfg_glb_rd_data = crd_excess_image[31:0];
      REG_CRD_EXCESS1[15:2]: cfg_glb_rd_data = crd_excess_image[63:32];
      default: begin
        rd_hit = 1'b0;
        cfg_glb_rd_data = 32'd0;
      end
    endcase
  end

  assign cfg_glb_rd_hit = rd_hit;

endmodule
