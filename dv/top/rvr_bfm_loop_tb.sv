// Link model self-test: two link models wired back to back
`timescale 1ns / 1ps
module rvr_bfm_loop_tb;
  import rvr_tb_pkg::*;

  localparam integer BUF_FLITS = 128;
  localparam integer SHARED = BUF_FLITS - MAX_PKT * VCS;

  // the receiving model checks the remap fence fields, which a router writes only
  // with the fence bit, so random routing words leave them clear
  localparam bit [31:0] FENCE_FIELDS =
      ((32'd1 << (RW_FENCE_VC_BITS + 1)) - 32'd1) << RW_FENCE_BIT;

  logic clk = 0;
  always #1.111 clk = ~clk;
  always @(negedge clk) cycle++;

  // a to b
  wire ab_valid, ab_head, ab_tail, ab_pool, ab_stomp;
  wire [FLIT_BITS-1:0] ab_data;
  wire [  VC_BITS-1:0] ab_vc;
  wire ab_crd_valid, ab_crd_pool;
  wire [       VC_BITS-1:0] ab_crd_vc;
  wire [CRD_COUNT_BITS-1:0] ab_crd_count;
  wire [           VCS-1:0] ab_vc_empty;
  // b to a
  wire ba_valid, ba_head, ba_tail, ba_pool, ba_stomp;
  wire [FLIT_BITS-1:0] ba_data;
  wire [  VC_BITS-1:0] ba_vc;
  wire ba_crd_valid, ba_crd_pool;
  wire [       VC_BITS-1:0] ba_crd_vc;
  wire [CRD_COUNT_BITS-1:0] ba_crd_count;
  wire [           VCS-1:0] ba_vc_empty;
  wire a_up, b_up;
  logic link_en = 0;

  rvr_link_bfm #(
      .PORT(0),
      .BUF_FLITS(BUF_FLITS)
  ) u_a (
      .clk(clk),
      .in_flit_valid(ab_valid),
      .in_flit_data(ab_data),
      .in_flit_vc(ab_vc),
      .in_flit_head(ab_head),
      .in_flit_tail(ab_tail),
      .in_flit_pool(ab_pool),
      .in_flit_stomp(ab_stomp),
      .in_crd_valid(ab_crd_valid),
      .in_crd_vc(ab_crd_vc),
      .in_crd_pool(ab_crd_pool),
      .in_crd_count(ab_crd_count),
      .in_vc_empty(ab_vc_empty),
      .out_flit_valid(ba_valid),
      .out_flit_data(ba_data),
      .out_flit_vc(ba_vc),
      .out_flit_head(ba_head),
      .out_flit_tail(ba_tail),
      .out_flit_pool(ba_pool),
      .out_flit_stomp(ba_stomp),
      .out_crd_valid(ba_crd_valid),
      .out_crd_vc(ba_crd_vc),
      .out_crd_pool(ba_crd_pool),
      .out_crd_count(ba_crd_count),
      .out_vc_empty(ba_vc_empty),
      .link_en(link_en),
      .link_up(a_up)
  );

  rvr_link_bfm #(
      .PORT(1),
      .BUF_FLITS(BUF_FLITS)
  ) u_b (
      .clk(clk),
      .in_flit_valid(ba_valid),
      .in_flit_data(ba_data),
      .in_flit_vc(ba_vc),
      .in_flit_head(ba_head),
      .in_flit_tail(ba_tail),
      .in_flit_pool(ba_pool),
      .in_flit_stomp(ba_stomp),
      .in_crd_valid(ba_crd_valid),
      .in_crd_vc(ba_crd_vc),
      .in_crd_pool(ba_crd_pool),
      .in_crd_count(ba_crd_count),
      .in_vc_empty(ba_vc_empty),
      .out_flit_valid(ab_valid),
      .out_flit_data(ab_data),
      .out_flit_vc(ab_vc),
      .out_flit_head(ab_head),
      .out_flit_tail(ab_tail),
      .out_flit_pool(ab_pool),
      .out_flit_stomp(ab_stomp),
      .out_crd_valid(ab_crd_valid),
      .out_crd_vc(ab_crd_vc),
      .out_crd_pool(ab_crd_pool),
      .out_crd_count(ab_crd_count),
      .out_vc_empty(ab_vc_empty),
      .link_en(link_en),
      .link_up(b_up)
  );

  // credit timing probe on the a to b direction
  longint unsigned last_flit_edge;
  longint unsigned last_crd_edge;
  always @(posedge clk) begin
    if (ab_valid) last_flit_edge = cycle;
    if (ab_crd_valid) last_crd_edge = cycle;
  end

  rvr_link_ctl a, b;

  task automatic traffic(int n, int gap, bit interleave, int delay);
    rvr_packet p;
    a.gap_pct = gap;
    b.gap_pct = gap;
    a.interleave = interleave;
    b.interleave = interleave;
    a.crd_delay = delay;
    b.crd_delay = delay;
    for (int i = 0; i < n; i++) begin
      p = sb.make(
          0,
          $urandom_range(
              VCS - 1
          ),
          $urandom_range(
              3
          ),
          $urandom_range(
              1, MAX_PKT
          ),
          20'($urandom),
          32'($urandom) & ~FENCE_FIELDS
      );
      if ($urandom_range(9) == 0) p.stomp_in = 1;
      a.send(p);
      p = sb.make(
          1,
          $urandom_range(
              VCS - 1
          ),
          $urandom_range(
              3
          ),
          $urandom_range(
              1, MAX_PKT
          ),
          20'($urandom),
          32'($urandom) & ~FENCE_FIELDS
      );
      b.send(p);
    end
  endtask

  task automatic drain(int limit);
    int idle = 0;
    repeat (limit) begin
      @(posedge clk);
      if (a.queued() + b.queued() + a.tx_active + b.tx_active + a.rx_active + b.rx_active +
          a.rx_outstanding + b.rx_outstanding == 0)
        idle++;
      else idle = 0;
      if (idle > 8) return;
    end
    tb_error("loopback did not drain");
  endtask

  task automatic check_credits(string when);
    rvr_link_ctl side[2] = '{a, b};
    foreach (side[s]) begin
      if (side[s].tx_shr != SHARED)
        tb_error(
            $sformatf(
            "%s: side %0d holds %0d shared credits, expected %0d", when, s, side[s].tx_shr, SHARED
            ));
      for (int v = 0; v < VCS; v++)
      if (side[s].tx_rsv[v] != MAX_PKT)
        tb_error($sformatf(
                 "%s: side %0d VC %0d holds %0d reserved credits", when, s, v, side[s].tx_rsv[v]));
    end
  endtask

  // Link a falls while b sends it a packet, and b's link falls two edges
  // later, so b's flits reach a in the first and second cycle of its loss
  // window. A 9-flit packet must end cut and a 2-flit packet whose tail is
  // in the second cycle lost whole on the wire, with every credit home after.
  // Both links come back in one cycle, as a link layer brings up both ends.
  // Requests are made at the falling edge, so each takes effect at the next
  // rising one: the header is on the wire lead + 1 cycles before a's fall.
  task automatic window_case(int len, int lead);
    rvr_packet p = sb.make(1, 5, 1, len, 20'h0, 32'h0);
    int first = a.loss_flits[0];
    int second = a.loss_flits[1];
    @(negedge clk);
    b.send(p);
    repeat (lead) @(negedge clk);
    a.drop(30, 0);
    repeat (2) @(negedge clk);
    b.drop(28, 0);
    drain(2000);
    for (int i = 0; i < 200 && !(a.up && b.up); i++) @(posedge clk);
    repeat (40) @(posedge clk);
    if (a.loss_flits[0] != first + 1 || a.loss_flits[1] != second + 1)
      tb_error($sformatf("%0d-flit packet: %0d and %0d flits in the first and second cycle after the fall, 1 and 1 expected",
                         len, a.loss_flits[0] - first, a.loss_flits[1] - second));
    if (len == 2 && !p.wire_lost) tb_error("2-flit packet with its tail in the window not lost whole");
    if (len > 2 && (!p.partial_seen || p.partial_port != 0))
      tb_error($sformatf("%0d-flit packet not taken as cut at side 0", len));
    sb.live.delete(p.id);
    $display("loopback: %0d-flit packet across a fall, one flit in each cycle of the loss window, %0s",
             len, p.wire_lost ? "lost whole on the wire" : "cut");
  endtask

  initial begin
    int seen;
    if (!crc_self_test()) tb_error("CRC-32 check value");
    model = new(2, BUF_FLITS);
    sb = new(2);
    sb.check_route = 0;
    a = port_ctl(0);
    b = port_ctl(1);
    a.ds_buf_flits = BUF_FLITS;
    b.ds_buf_flits = BUF_FLITS;
    repeat (5) @(posedge clk);
    link_en = 1;
    repeat (40) @(posedge clk);
    check_credits("after advertisement");

    // exact credit delay: one flit, credit seen delay + 1 edges later
    foreach (seen_delay[i]) begin
      b.crd_delay = seen_delay[i];
      a.send(sb.make(0, 3, 0, 1, 20'h0, 32'h0));
      b.send(sb.make(1, 3, 0, 1, 20'h0, 32'h0));
      drain(2000);
      seen = int'(last_crd_edge - last_flit_edge);
      if (seen != seen_delay[i] + 1)
        tb_error($sformatf("credit delay %0d: credit %0d edges after the flit", seen_delay[i], seen
                 ));
    end

    traffic(400, 0, 1, 0);
    drain(20000);
    check_credits("interleaved, delay 0");
    traffic(300, 30, 0, 17);
    drain(20000);
    check_credits("one packet at a time, delay 17");
    traffic(300, 0, 1, 513);
    drain(40000);
    check_credits("interleaved, delay 513");

    b.crd_delay = 0;
    window_case(MAX_PKT, 3);
    check_credits("after a fall with a cut packet");
    window_case(2, 0);
    check_credits("after a fall with a packet lost on the wire");

    if (sb.live.size() != 0) tb_error($sformatf("%0d packets not delivered", sb.live.size()));
    $display("loopback: %0d packets, %0d delivered, %0d stomped, %0d errors", sb.injected,
             sb.delivered, sb.stomped, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  int seen_delay[3] = '{0, 5, 513};

  initial begin
    #10ms;
    $fatal(1, "loopback timed out");
  end

endmodule
