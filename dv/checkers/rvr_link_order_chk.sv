// Delivery order of one link toward the router input, across all VCs
module rvr_link_order_chk
  import rvr_tb_pkg::*;
#(
    parameter integer PORT = 0
) (
    input wire                 clk,
    input wire                 flit_valid,
    input wire [  VC_BITS-1:0] flit_vc,
    input wire                 flit_head,
    input wire                 flit_tail,
    input wire [FLIT_BITS-1:0] flit_data
);

  rvr_link_ctl ctl;
  longint unsigned delivered;
  int last_tail_vc;
  longint unsigned last_tail_cycle;

  initial begin
    ctl = port_ctl(PORT);
    ctl.wire_check = 1;
    last_tail_vc = -1;
  end

  function automatic string describe(int vc, bit head, bit tail, flit_t data);
    return $sformatf("VC %0d head %0d tail %0d packet %0d", vc, head, tail, data[95:64]);
  endfunction

  // Every flit the link model sent must reach the pins in the cycle after, in the
  // order sent. A header on one VC sent after a tail on another therefore arrives
  // after that tail, which the remap fence of the next router relies on.
  always @(posedge clk) begin
    wire_flit_t sent;
    while (ctl.wire_log.size() > 0 && ctl.wire_log[0].due < cycle) begin
      sent = ctl.wire_log.pop_front();
      tb_error($sformatf("link %0d: flit sent for cycle %0d never delivered (%s)", PORT, sent.due,
                         describe(sent.vc, sent.head, sent.tail, sent.data)));
    end
    if (flit_valid) begin
      if (ctl.wire_log.size() == 0 || ctl.wire_log[0].due != cycle)
        tb_error($sformatf("link %0d: flit delivered that was not sent (%s)", PORT,
                           describe(int'(flit_vc), flit_head, flit_tail, flit_data)));
      else begin
        sent = ctl.wire_log.pop_front();
        if (sent.vc != int'(flit_vc) || sent.head != flit_head || sent.tail != flit_tail ||
            sent.data != flit_data)
          tb_error($sformatf(
                   "link %0d: delivered %s, sent next was %s (last tail on VC %0d at %0d)",
                   PORT,
                   describe(int'(flit_vc), flit_head, flit_tail, flit_data),
                   describe(sent.vc, sent.head, sent.tail, sent.data),
                   last_tail_vc,
                   last_tail_cycle
                   ));
        delivered++;
        if (flit_tail) begin
          last_tail_vc = int'(flit_vc);
          last_tail_cycle = cycle;
        end
      end
    end
  end

endmodule
