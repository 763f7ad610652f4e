// Pin-level invariants of rvr_router: credits, output framing, reset
module rvr_router_chk #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512,
    parameter integer IDLE_CYCLES = 2048
) (
    input wire clk,
    input wire rst_n,

    input wire [    RADIX-1:0] rvr_in_flit_valid,
    input wire [RADIX*512-1:0] rvr_in_flit_data,
    input wire [  RADIX*4-1:0] rvr_in_flit_vc,
    input wire [    RADIX-1:0] rvr_in_flit_head,
    input wire [    RADIX-1:0] rvr_in_flit_tail,
    input wire [    RADIX-1:0] rvr_in_flit_pool,
    input wire [    RADIX-1:0] rvr_in_flit_stomp,
    input wire [    RADIX-1:0] rvr_in_crd_valid,
    input wire [  RADIX*4-1:0] rvr_in_crd_vc,
    input wire [    RADIX-1:0] rvr_in_crd_pool,
    input wire [ RADIX*10-1:0] rvr_in_crd_count,
    input wire [ RADIX*12-1:0] rvr_in_vc_empty,
    input wire [    RADIX-1:0] rvr_out_flit_valid,
    input wire [RADIX*512-1:0] rvr_out_flit_data,
    input wire [  RADIX*4-1:0] rvr_out_flit_vc,
    input wire [    RADIX-1:0] rvr_out_flit_head,
    input wire [    RADIX-1:0] rvr_out_flit_tail,
    input wire [    RADIX-1:0] rvr_out_flit_pool,
    input wire [    RADIX-1:0] rvr_out_flit_stomp,
    input wire [    RADIX-1:0] rvr_out_crd_valid,
    input wire [  RADIX*4-1:0] rvr_out_crd_vc,
    input wire [    RADIX-1:0] rvr_out_crd_pool,
    input wire [ RADIX*10-1:0] rvr_out_crd_count,
    input wire [ RADIX*12-1:0] rvr_out_vc_empty,
    input wire [    RADIX-1:0] rvr_link_up,
    input wire [    RADIX-1:0] rvr_link_en,
    input wire                 rvr_axi_awready,
    input wire                 rvr_axi_wready,
    input wire                 rvr_axi_arready,
    input wire                 rvr_axi_bvalid,
    input wire                 rvr_axi_rvalid,

    // downstream credits that the test holds on purpose, per port
    input wire [RADIX-1:0] tb_credit_hold
);

  `include "rvr_defs.vh"

  localparam integer CNT_BITS = 16;
  localparam integer LOSS_CYCLES = 2;

  // reset: two cycles of quiet after release
  logic [1:0] since_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // The rules start at the first clock edge inside reset. Before it, flops
  // that start from random state and see no reset edge of their own still
  // hold their initial values.
  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire quiet_window = reset_seen && (!rst_n || since_reset < 2'd2);

  a_link_en_reset :
  assert property (@(posedge clk) quiet_window |-> rvr_link_en == '0)
  else $error("link_en high during reset");

  a_axi_ready_reset :
  assert property (@(posedge clk)
      quiet_window |-> !rvr_axi_awready && !rvr_axi_wready && !rvr_axi_arready)
  else $error("AXI ready high during reset");

  a_axi_resp_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !rvr_axi_bvalid && !rvr_axi_rvalid)
  else $error("AXI response during reset");

  a_no_credit_reset :
  assert property (@(posedge clk) quiet_window |-> rvr_in_crd_valid == '0)
  else $error("credit sent during reset");

  // quiescence: no flit anywhere for IDLE_CYCLES
  logic [CNT_BITS-1:0] idle_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_count <= '0;
    else if (rvr_in_flit_valid != '0 || rvr_out_flit_valid != '0) idle_count <= '0;
    else if (idle_count != {CNT_BITS{1'b1}}) idle_count <= idle_count + 1'b1;
  end
  wire quiescent = idle_count == CNT_BITS'(IDLE_CYCLES);
  wire any_hold = tb_credit_hold != '0;

  genvar p, v;
  generate
    for (p = 0; p < RADIX; p++) begin : g_port
      wire up = rvr_link_up[p];
      logic up_q;
      logic [CNT_BITS-1:0] up_cycles;
      logic [CNT_BITS-1:0] down_cycles;

      // A link that is up when reset ends belongs to a session from before the reset.
      // The port opens no session on it, so the credit and flit counts below start
      // at the first rise after the pin has been low.
      logic down_seen;
      logic session_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) down_seen <= 1'b0;
        else if (!up) down_seen <= 1'b1;
      end
      wire session = up && down_seen;

      always @(posedge clk) begin
        up_q <= up;
        session_q <= session;
        if (!session) up_cycles <= '0;
        else if (up_cycles != {CNT_BITS{1'b1}}) up_cycles <= up_cycles + 1'b1;
        if (up) down_cycles <= '0;
        else if (down_cycles != {CNT_BITS{1'b1}}) down_cycles <= down_cycles + 1'b1;
      end

      // The router may still send in the first two cycles in which the pin
      // reads low, and never from the third on.
      wire settled_down = !up && down_cycles >= CNT_BITS'(LOSS_CYCLES);

      wire [3:0] in_vc = rvr_in_flit_vc[4*p+:4];
      wire [3:0] in_len = rvr_in_flit_data[512*p+HDR_LEN_LSB+:LEN_BITS];
      wire in_len_ok = in_len >= 4'd1 && in_len <= 4'(MAX_PKT);
      wire [3:0] crd_vc = rvr_in_crd_vc[4*p+:4];
      wire [9:0] crd_count = rvr_in_crd_count[10*p+:10];
      wire [3:0] out_vc = rvr_out_flit_vc[4*p+:4];
      wire [3:0] out_len = rvr_out_flit_data[512*p+HDR_LEN_LSB+:LEN_BITS];
      wire [3:0] ocrd_vc = rvr_out_crd_vc[4*p+:4];
      wire [9:0] ocrd_count = rvr_out_crd_count[10*p+:10];

      // Input side: credits the sender holds, from the pins. Credits count
      // from the advertisement, and a header consumes its whole length.
      integer rsv_held[VCS];
      integer shr_held;
      logic [3:0] in_left[VCS];
      logic overflow;
      integer held_total;
      always @(posedge clk) begin
        if (!session) begin
          for (int i = 0; i < VCS; i++) begin
            rsv_held[i] = 0;
            in_left[i]  = '0;
          end
          shr_held = 0;
          overflow = 0;
        end else begin
          if (rvr_in_crd_valid[p]) begin
            if (rvr_in_crd_pool[p]) shr_held = shr_held + crd_count;
            else if (crd_vc < VCS) rsv_held[crd_vc] = rsv_held[crd_vc] + crd_count;
          end
          if (rvr_in_flit_valid[p] && in_vc < VCS) begin
            integer need;
            need = 0;
            if (rvr_in_flit_head[p]) begin
              need = in_len_ok ? int'(in_len) : 1;
              in_left[in_vc] = (in_len_ok && !rvr_in_flit_tail[p]) ? in_len - 4'd1 : 4'd0;
            end else if (in_left[in_vc] != 0) begin
              in_left[in_vc] = rvr_in_flit_tail[p] ? 4'd0 : in_left[in_vc] - 4'd1;
            end else need = 1;
            if (rvr_in_flit_pool[p]) shr_held = shr_held - need;
            else rsv_held[in_vc] = rsv_held[in_vc] - need;
            if (shr_held < 0 || rsv_held[in_vc] < 0) overflow = 1;
          end
        end
        held_total = shr_held;
        for (int i = 0; i < VCS; i++) held_total = held_total + rsv_held[i];
      end

      // never more credits than the buffer
      a_rsv_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          session_q && !overflow |-> rsv_held[0] <= MAX_PKT && rsv_held[1] <= MAX_PKT &&
          rsv_held[2] <= MAX_PKT && rsv_held[3] <= MAX_PKT && rsv_held[4] <= MAX_PKT &&
          rsv_held[5] <= MAX_PKT && rsv_held[6] <= MAX_PKT && rsv_held[7] <= MAX_PKT &&
          rsv_held[8] <= MAX_PKT && rsv_held[9] <= MAX_PKT && rsv_held[10] <= MAX_PKT &&
          rsv_held[11] <= MAX_PKT)
      else $error("port %0d: more than %0d reserved credits returned on one VC", p, MAX_PKT);

      a_total_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          session_q && !overflow |-> held_total <= BUF_FLITS)
      else
        $error("port %0d: %0d credits held by the sender, buffer is %0d", p, held_total, BUF_FLITS);

      // At quiescence every credit is back. While a test holds credits
      // downstream, packets for that port may wait at any input, so an input
      // that shows a packet of its own still inside is excused then.
      wire in_waiting = any_hold && rvr_in_vc_empty[VCS*p+:VCS] != {VCS{1'b1}};

      a_credits_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          quiescent && session_q && up_cycles > CNT_BITS'(IDLE_CYCLES) && !overflow && !in_waiting |->
          held_total == BUF_FLITS)
      else
        $error("port %0d: %0d credits back at quiescence, buffer is %0d", p, held_total, BUF_FLITS);

      a_crd_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          rvr_in_crd_valid[p] |-> crd_count != '0 && (rvr_in_crd_pool[p] || crd_vc < VCS))
      else $error("port %0d: malformed credit message", p);

      a_crd_link_down :
      assert property (@(posedge clk) disable iff (!rst_n) settled_down |-> !rvr_in_crd_valid[p])
      else $error("port %0d: credit returned while the link is down", p);

      // Output side: the router spends only credits it was given, and a
      // packet never shares its VC with another one.
      integer out_rsv[VCS];
      integer out_shr;
      integer out_total;
      integer out_peak;
      logic out_busy[VCS];
      logic [3:0] out_left[VCS];
      logic out_err;
      always @(posedge clk) begin
        out_err = 0;
        if (!session) begin
          for (int i = 0; i < VCS; i++) begin
            out_rsv[i]  = 0;
            out_busy[i] = 0;
            out_left[i] = '0;
          end
          out_shr  = 0;
          out_peak = 0;
        end else begin
          if (rvr_out_crd_valid[p]) begin
            if (rvr_out_crd_pool[p]) out_shr = out_shr + ocrd_count;
            else if (ocrd_vc < VCS) out_rsv[ocrd_vc] = out_rsv[ocrd_vc] + ocrd_count;
          end
          // an excess is discarded by the router, so the count stops at the limit
          for (int i = 0; i < VCS; i++) if (out_rsv[i] > MAX_PKT) out_rsv[i] = MAX_PKT;
          if (rvr_out_flit_valid[p] && out_vc < VCS) begin
            if (rvr_out_flit_head[p]) begin
              if (out_busy[out_vc]) out_err = 1;
              out_busy[out_vc] = !rvr_out_flit_tail[p];
              out_left[out_vc] = out_len - 4'd1;
              if (rvr_out_flit_pool[p]) out_shr = out_shr - out_len;
              else out_rsv[out_vc] = out_rsv[out_vc] - out_len;
            end else begin
              if (!out_busy[out_vc]) out_err = 1;
              out_left[out_vc] = out_left[out_vc] - 4'd1;
              if (rvr_out_flit_tail[p]) out_busy[out_vc] = 0;
            end
          end
        end
        out_total = out_shr;
        for (int i = 0; i < VCS; i++) out_total = out_total + out_rsv[i];
        if (out_total > out_peak) out_peak = out_total;
      end

      a_out_vc_range :
      assert property (@(posedge clk) disable iff (!rst_n) rvr_out_flit_valid[p] |-> out_vc < VCS)
      else $error("port %0d: output flit on VC %0d", p, out_vc);

      a_out_no_interleave :
      assert property (@(posedge clk) disable iff (!rst_n) !out_err)
      else $error("port %0d: packets interleaved on one output VC or flit outside a packet", p);

      a_out_header_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          rvr_out_flit_valid[p] && rvr_out_flit_head[p] |->
          out_len >= 4'd1 && out_len <= 4'(MAX_PKT) && (rvr_out_flit_tail[p] == (out_len == 4'd1)))
      else $error("port %0d: output header length %0d or tail bit wrong", p, out_len);

      a_out_tail_at_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          session_q && rvr_out_flit_valid[p] && !rvr_out_flit_head[p] && out_vc < VCS |->
          rvr_out_flit_tail[p] == (out_left[out_vc] == 4'd1))
      else $error("port %0d: output tail not at the packet length", p);

      a_out_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          session_q |-> out_shr >= 0 && out_rsv[0] >= 0 && out_rsv[1] >= 0 && out_rsv[2] >= 0 &&
          out_rsv[3] >= 0 && out_rsv[4] >= 0 && out_rsv[5] >= 0 && out_rsv[6] >= 0 &&
          out_rsv[7] >= 0 && out_rsv[8] >= 0 && out_rsv[9] >= 0 && out_rsv[10] >= 0 &&
          out_rsv[11] >= 0)
      else $error("port %0d: output sent a packet without credits", p);

      a_out_credits_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          quiescent && session_q && up_cycles > CNT_BITS'(IDLE_CYCLES) && !tb_credit_hold[p] |->
          out_total >= out_peak)
      else
        $error(
            "port %0d: output holds %0d credits at quiescence, %0d before", p, out_total, out_peak
        );

      a_out_link_down :
      assert property (@(posedge clk) disable iff (!rst_n) settled_down |-> !rvr_out_flit_valid[p])
      else $error("port %0d: flit sent while the link is down", p);

      // no credit and no flit on a link left over from before reset
      a_no_credit_before_down :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_seen && !down_seen |-> !rvr_in_crd_valid[p])
      else $error("port %0d: credit message before the link was seen down after reset", p);

      a_no_flit_before_down :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_seen && !down_seen |-> !rvr_out_flit_valid[p])
      else $error("port %0d: flit sent before the link was seen down after reset", p);

      a_link_up_needs_en :
      assert property (@(posedge clk) disable iff (!rst_n) !rvr_link_en[p] && !up_q |-> !up)
      else $error("port %0d: link came up without link_en", p);
    end
  endgenerate

endmodule
