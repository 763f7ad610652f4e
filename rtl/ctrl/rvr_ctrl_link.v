// Link state of the control plane: link enables, the usable mask and the route version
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
    output reg [RADIX-1:0] cfg_link_en_q,
    output reg [RADIX-1:0] lnk_link_up_q,
    output reg [RADIX-1:0] lnk_usable_q,
    output reg [7:0] lnk_version_q,
    output wire lnk_change,
    output wire [RADIX-1:0] lnk_change_ports
);

  `include "rvr_defs.vh"

  reg [RADIX-1:0] usable_next;
  integer p;

  always @(*) begin
    for (p = 0; p < RADIX; p = p + 1) begin
      usable_next[p] = cfg_port_enable_q[p] && rvr_link_up[p] &&
          (cfg_port_role_q[p*ROLE_BITS+:ROLE_BITS] != ROLE_DISABLED);
    end
  end

  // A commit and a mask change in one cycle still count once, because the version
  // names a route state and both land on the same edge.
  wire version_step = cfg_bank_commit || (usable_next != lnk_usable_q);

  assign lnk_change_ports = rvr_link_up ^ lnk_link_up_q;
  assign lnk_change = |lnk_change_ports;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_link_en_q <= {RADIX{1'b0}};
      lnk_link_up_q <= {RADIX{1'b0}};
      lnk_usable_q  <= {RADIX{1'b0}};
      lnk_version_q <= {VERSION_BITS{1'b0}};
    end else begin
      cfg_link_en_q <= cfg_port_link_en_q & {RADIX{rte_init_done_q}};
      lnk_link_up_q <= rvr_link_up;
      lnk_usable_q  <= usable_next;
      if (version_step) lnk_version_q <= lnk_version_q + 8'd1;
    end
  end

endmodule
