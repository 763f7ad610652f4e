// Link state of the control plane: link enables, the candidate, live and switched-off
// masks, the role vector seen by the route lookups and the route version. A port with
// a role change pending is live for the input lists but no candidate for new routes.
module rvr_ctrl_link #(
    parameter integer RADIX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [RADIX-1:0] rvr_link_up,
    input wire [RADIX*2-1:0] cfg_port_role_q,
    input wire [RADIX-1:0] cfg_port_enable_q,
    input wire [RADIX-1:0] cfg_port_link_en_q,
    input wire rte_init_done_q,
    input wire cfg_bank_commit,
    input wire [RADIX-1:0] rcf_role_pend_q,
    output reg [RADIX-1:0] cfg_link_en_q,
    output wire [RADIX-1:0] lnk_link_up,
    output reg [RADIX-1:0] lnk_link_up_q,
    output reg [RADIX-1:0] lnk_usable_q,
    output reg [RADIX-1:0] lnk_live_q,
    output reg [RADIX-1:0] lnk_off_q,
    output reg [RADIX*2-1:0] lnk_role_q,
    output reg [7:0] lnk_version_q,
    output wire lnk_change,
    output wire [RADIX-1:0] lnk_change_ports
);

  `include "rvr_defs.vh"

  // A port counts its link as down until the pin has been low once after reset, as the
  // input and output ports do. The link enable waits for it too, so that the link layer
  // ends a session left over from before reset before the port asks for a new one.
  reg [RADIX-1:0] lnk_down_seen_q;

  assign lnk_link_up = rvr_link_up & lnk_down_seen_q;

  reg [RADIX-1:0] usable_next;
  reg [RADIX-1:0] live_next;
  reg [RADIX-1:0] off_next;
  reg [RADIX-1:0] role_moved;
  integer p;

  always @(*) begin
    for (p = 0; p < RADIX; p = p + 1) begin
      live_next[p] = lnk_link_up[p] && cfg_port_enable_q[p] &&
          (cfg_port_role_q[p*ROLE_BITS+:ROLE_BITS] != ROLE_DISABLED);
      off_next[p] = !cfg_port_enable_q[p] || rcf_role_pend_q[p] ||
          (cfg_port_role_q[p*ROLE_BITS+:ROLE_BITS] == ROLE_DISABLED);
      usable_next[p] = lnk_link_up[p] && !off_next[p];
      role_moved[p] = usable_next[p] && lnk_usable_q[p] &&
          (cfg_port_role_q[p*ROLE_BITS+:ROLE_BITS] != lnk_role_q[p*ROLE_BITS+:ROLE_BITS]);
    end
  end

  // A commit, a mask change and a role change in one cycle still count once,
  // because the version names a route state and all of them land on the same edge.
  // The role vector is registered here with the mask so that no header pairs a new
  // role with the old version.
  wire version_step = cfg_bank_commit || (usable_next != lnk_usable_q) || (|role_moved);

  assign lnk_change_ports = lnk_link_up ^ lnk_link_up_q;
  assign lnk_change = |lnk_change_ports;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_link_en_q   <= {RADIX{1'b0}};
      lnk_down_seen_q <= {RADIX{1'b0}};
      lnk_link_up_q   <= {RADIX{1'b0}};
      lnk_usable_q    <= {RADIX{1'b0}};
      lnk_live_q      <= {RADIX{1'b0}};
      lnk_off_q       <= {RADIX{1'b1}};
      lnk_role_q      <= {RADIX{ROLE_DISABLED}};
      lnk_version_q   <= {VERSION_BITS{1'b0}};
    end else begin
      cfg_link_en_q   <= cfg_port_link_en_q & {RADIX{rte_init_done_q}} & lnk_down_seen_q;
      lnk_down_seen_q <= lnk_down_seen_q | ~rvr_link_up;
      lnk_link_up_q   <= lnk_link_up;
      lnk_usable_q    <= usable_next;
      lnk_live_q      <= live_next;
      lnk_off_q       <= off_next;
      lnk_role_q      <= cfg_port_role_q;
      if (version_step) lnk_version_q <= lnk_version_q + 8'd1;
    end
  end

endmodule
