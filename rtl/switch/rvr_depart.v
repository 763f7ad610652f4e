// Departure notice network.
// Every output reports at most one departed packet per cycle, and the network counts
// the notices per input and input VC two clock edges later. The first stage counts,
// for every tile column of outputs, the notices of that column per input and VC, and
// the second stage adds the column counts, so any number of notices can meet on one
// input VC in one cycle and all are counted.
module rvr_depart #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    out_dep_valid_q,
    out_dep_inport_q,
    out_dep_invc_q,
    out_dep_class0_q,
    dep_all_q,
    dep_c0_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer COUNTERS = RADIX * VCS;

  input wire clk;
  input wire rst_n;
  input wire [RADIX-1:0] out_dep_valid_q;
  input wire [RADIX*PORT_BITS-1:0] out_dep_inport_q;
  input wire [RADIX*VC_BITS-1:0] out_dep_invc_q;
  input wire [RADIX-1:0] out_dep_class0_q;
  output wire [COUNTERS*DEP_BITS-1:0] dep_all_q;
  output wire [COUNTERS*DEP_BITS-1:0] dep_c0_q;

  // Every notice is decoded once here to one bit per input and one per VC, and each
  // input counts its own bits in an rvr_depart_port, so that synthesis with the
  // hierarchy kept maps one input's counters at a time.
  wire [RADIX-1:0] port_hit[0:RADIX-1];
  wire [RADIX*VCS-1:0] vc_hit;

  genvar g, h, p;
  generate
    for (g = 0; g < RADIX; g = g + 1) begin : g_decode
      for (h = 0; h < RADIX; h = h + 1) begin : g_port
        localparam [PORT_BITS-1:0] INPORT = h;
        assign port_hit[h][g] = out_dep_valid_q[g] && (out_dep_inport_q[g*PORT_BITS+:PORT_BITS] == INPORT);
      end
      for (h = 0; h < VCS; h = h + 1) begin : g_vc
        localparam [VC_BITS-1:0] INVC = h;
        assign vc_hit[g*VCS+h] = (out_dep_invc_q[g*VC_BITS+:VC_BITS] == INVC);
      end
    end

    for (p = 0; p < RADIX; p = p + 1) begin : g_inport
      rvr_depart_port #(
          .RADIX(RADIX)
      ) u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .dep_hit   (port_hit[p]),
          .dep_vc_hit(vc_hit),
          .dep_class0(out_dep_class0_q),
          .dep_all_q (dep_all_q[p*VCS*DEP_BITS+:VCS*DEP_BITS]),
          .dep_c0_q  (dep_c0_q[p*VCS*DEP_BITS+:VCS*DEP_BITS])
      );
    end
  endgenerate

endmodule
