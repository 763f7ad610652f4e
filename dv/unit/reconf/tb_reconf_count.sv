// Unit testbench for rvr_reconf_count: random route notices and header picks against a
// model of the count of every output and epoch
module tb_reconf_count;

  localparam int RADIX = 4;
  localparam int PORT_BITS = 2;
  localparam int CNT_BITS = 16;
  localparam int CYCLES = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [RADIX-1:0] add_valid = '0;
  logic [RADIX*PORT_BITS-1:0] add_port = '0;
  logic [RADIX-1:0] add_epoch = '0;
  logic [RADIX-1:0] sub_valid = '0;
  logic [RADIX*PORT_BITS-1:0] sub_port = '0;
  logic [RADIX-1:0] sub_epoch = '0;
  logic [RADIX-1:0] dis_valid = '0;
  logic [RADIX*PORT_BITS-1:0] dis_port = '0;
  logic [RADIX-1:0] dis_epoch = '0;
  logic [RADIX-1:0] pick = '0;
  logic [RADIX-1:0] pick_epoch = '0;
  wire [RADIX-1:0] port_busy;
  wire [1:0] epoch_busy;

  rvr_reconf_count #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .inp_rn_add_valid_q(add_valid),
      .inp_rn_add_port_q(add_port),
      .inp_rn_add_epoch_q(add_epoch),
      .inp_rn_sub_valid_q(sub_valid),
      .inp_rn_sub_port_q(sub_port),
      .inp_rn_sub_epoch_q(sub_epoch),
      .inp_rn_dis_valid_q(dis_valid),
      .inp_rn_dis_port_q(dis_port),
      .inp_rn_dis_epoch_q(dis_epoch),
      .out_hdr_pick_q(pick),
      .out_hdr_epoch_q(pick_epoch),
      .cnt_port_busy_q(port_busy),
      .cnt_epoch_busy_q(epoch_busy)
  );

  typedef struct {
    int port;
    int epoch;
    int ready;
  } pkt_t;

  pkt_t held[RADIX][$];
  int model[RADIX][2];
  int pending[RADIX][2];
  int errors;
  int cycle;
  bit traffic;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Notices of one cycle reach the count one edge after the picks of the same cycle,
  // so the model applies the notices it drove in the cycle before.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        for (int e = 0; e < 2; e++) begin
          model[p][e] += pending[p][e];
          pending[p][e] = 0;
        end
        if (pick[p]) model[p][pick_epoch[p]]--;
      end
      for (int i = 0; i < RADIX; i++) begin
        if (add_valid[i]) pending[add_port[i*PORT_BITS+:PORT_BITS]][add_epoch[i]]++;
        if (sub_valid[i]) pending[sub_port[i*PORT_BITS+:PORT_BITS]][sub_epoch[i]]--;
        if (dis_valid[i]) pending[dis_port[i*PORT_BITS+:PORT_BITS]][dis_epoch[i]]--;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        check(dut.cnt_e0_q[p*CNT_BITS+:CNT_BITS] == CNT_BITS'(model[p][0]), $sformatf(
              "output %0d epoch 0 count %0d, model %0d", p, dut.cnt_e0_q[p*CNT_BITS+:CNT_BITS],
              model[p][0]));
        check(dut.cnt_e1_q[p*CNT_BITS+:CNT_BITS] == CNT_BITS'(model[p][1]), $sformatf(
              "output %0d epoch 1 count %0d, model %0d", p, dut.cnt_e1_q[p*CNT_BITS+:CNT_BITS],
              model[p][1]));
      end
    end
  end

  // Random traffic. A packet is held by its input until it is routed again, discarded
  // or picked at its output, which takes at least 8 cycles after its route result.
  task automatic drive();
    add_valid = '0;
    sub_valid = '0;
    dis_valid = '0;
    pick = '0;
    for (int i = 0; i < RADIX; i++) begin
      int n = held[i].size();
      int r = $urandom_range(99);
      if (traffic && r < 30) begin
        pkt_t k;
        k.port = $urandom_range(RADIX - 1);
        k.epoch = $urandom_range(1);
        k.ready = cycle + 8;
        add_valid[i] = 1'b1;
        add_port[i*PORT_BITS+:PORT_BITS] = PORT_BITS'(k.port);
        add_epoch[i] = 1'(k.epoch);
        held[i].push_back(k);
      end else if (traffic && r < 36 && n > 0) begin
        int j = $urandom_range(n - 1);
        pkt_t k = held[i][j];
        sub_valid[i] = 1'b1;
        sub_port[i*PORT_BITS+:PORT_BITS] = PORT_BITS'(k.port);
        sub_epoch[i] = 1'(k.epoch);
        held[i].delete(j);
        if ($urandom_range(3) != 0) begin
          k.port = $urandom_range(RADIX - 1);
          k.epoch = $urandom_range(1);
          k.ready = cycle + 8;
          add_valid[i] = 1'b1;
          add_port[i*PORT_BITS+:PORT_BITS] = PORT_BITS'(k.port);
          add_epoch[i] = 1'(k.epoch);
          held[i].push_back(k);
        end
      end
      n = held[i].size();
      if ($urandom_range(99) < 5 && n > 0) begin
        int j = $urandom_range(n - 1);
        if (held[i][j].ready <= cycle) begin
          dis_valid[i] = 1'b1;
          dis_port[i*PORT_BITS+:PORT_BITS] = PORT_BITS'(held[i][j].port);
          dis_epoch[i] = 1'(held[i][j].epoch);
          held[i].delete(j);
        end
      end
    end
    // every output picks at most one ready header of any input
    for (int p = 0; p < RADIX; p++) begin
      if ($urandom_range(99) < 60) begin
        for (int i = 0; i < RADIX && !pick[p]; i++) begin
          for (int j = 0; j < held[i].size(); j++) begin
            if (held[i][j].port == p && held[i][j].ready <= cycle) begin
              pick[p] = 1'b1;
              pick_epoch[p] = 1'(held[i][j].epoch);
              held[i].delete(j);
              break;
            end
          end
        end
      end
    end
  endtask

  int busy_seen;

  initial begin
    errors = 0;
    cycle = 0;
    traffic = 1'b1;
    busy_seen = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    $display("test: random notices and picks");
    for (int n = 0; n < CYCLES; n++) begin
      #0.5 drive();
      @(posedge clk);
      if (|port_busy) busy_seen++;
    end
    $display("test: drain");
    traffic = 1'b0;
    for (int n = 0; n < 400; n++) begin
      #0.5 drive();
      @(posedge clk);
    end
    #0.5 add_valid = '0;
    sub_valid = '0;
    dis_valid = '0;
    pick = '0;
    repeat (6) @(posedge clk);
    #0.1;
    check(port_busy == '0 && epoch_busy == 2'b00, "every busy bit clear once drained");
    check(busy_seen > CYCLES / 2, "counts were busy under traffic");
    $display("test: reset with counts held");
    traffic = 1'b1;
    for (int n = 0; n < 50; n++) begin
      #0.5 drive();
      @(posedge clk);
    end
    #0.5 add_valid = '0;
    pick = '0;
    sub_valid = '0;
    dis_valid = '0;
    rst_n = 1'b0;
    for (int i = 0; i < RADIX; i++) held[i].delete();
    for (int p = 0; p < RADIX; p++) begin
      model[p] = '{0, 0};
      pending[p] = '{0, 0};
    end
    @(posedge clk);
    #0.1;
    check(port_busy == '0 && epoch_busy == 2'b00, "busy bits clear in reset");
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    if (errors == 0) $display("PASS reconf_count");
    else $display("FAIL reconf_count: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (CYCLES + 2000) @(posedge clk);
    $display("FAIL reconf_count: watchdog");
    $finish;
  end

endmodule
