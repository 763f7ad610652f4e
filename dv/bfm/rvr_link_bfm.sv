// Link layer and neighbour router model for one router port
module rvr_link_bfm
  import rvr_tb_pkg::*;
#(
    parameter integer PORT = 0,
    parameter integer BUF_FLITS = 128
) (
    input wire clk,

    // toward the router input
    output logic                      in_flit_valid,
    output logic [     FLIT_BITS-1:0] in_flit_data,
    output logic [       VC_BITS-1:0] in_flit_vc,
    output logic                      in_flit_head,
    output logic                      in_flit_tail,
    output logic                      in_flit_pool,
    output logic                      in_flit_stomp,
    input  wire                       in_crd_valid,
    input  wire  [       VC_BITS-1:0] in_crd_vc,
    input  wire                       in_crd_pool,
    input  wire  [CRD_COUNT_BITS-1:0] in_crd_count,
    input  wire  [           VCS-1:0] in_vc_empty,

    // from the router output
    input  wire                       out_flit_valid,
    input  wire  [     FLIT_BITS-1:0] out_flit_data,
    input  wire  [       VC_BITS-1:0] out_flit_vc,
    input  wire                       out_flit_head,
    input  wire                       out_flit_tail,
    input  wire                       out_flit_pool,
    input  wire                       out_flit_stomp,
    output logic                      out_crd_valid,
    output logic [       VC_BITS-1:0] out_crd_vc,
    output logic                      out_crd_pool,
    output logic [CRD_COUNT_BITS-1:0] out_crd_count,
    output logic [           VCS-1:0] out_vc_empty,

    input  wire  link_en,
    output logic link_up
);

  // A flit that the router sends in the first or second cycle after a link
  // fall is on the wire, and the link layer loses it
  localparam integer LOSS_CYCLES = 2;

  rvr_link_ctl ctl;

  // credit messages on a delay line
  typedef struct {
    longint unsigned due;
    int link_gen;
    int vc;
    bit pool;
    int count;
  } crd_msg_t;

  // frees of the downstream buffer model
  typedef struct {
    longint unsigned due;
    int vc;
    bit pool;
  } free_t;

  int trace_port = -1;

  // link state
  int up_count;
  int down_hold;
  int link_gen;
  bit up_next;

  // transmit side
  rvr_packet tx_pkt[VCS];
  int tx_next[VCS];
  int tx_rsv[VCS];
  int tx_shr;
  crd_msg_t in_crd_line[$];
  int tx_rr;

  // receive side: buffer model of the next router's input
  bit rx_busy[VCS];
  int rx_len[VCS];
  int rx_count[VCS];
  bit rx_pool[VCS];
  flit_t rx_flit[VCS][MAX_PKT];
  int held_rsv[VCS];
  int held_shr;
  int pend_rsv[VCS];
  int pend_shr;
  int pend_shr_vc[VCS];
  int vc_out[VCS];
  free_t free_line[$];
  longint unsigned next_free;
  crd_msg_t adv_queue[$];
  int rx_rr;

  // loss window after a fall
  int loss_left;
  bit rx_lost[VCS];

  function automatic int popcount(bit [VCS-1:0] m);
    int n = 0;
    for (int v = 0; v < VCS; v++) n += m[v];
    return n;
  endfunction

  function automatic int ds_shared();
    return ctl.ds_buf_flits - MAX_PKT * popcount(ctl.ds_rsv_set);
  endfunction

  function automatic int rx_rsv_cap(int v);
    return ctl.ds_rsv_set[v] ? MAX_PKT : 0;
  endfunction

  initial begin
    ctl = port_ctl(PORT);
    in_flit_valid = 0;
    in_flit_data = '0;
    in_flit_vc = '0;
    in_flit_head = 0;
    in_flit_tail = 0;
    in_flit_pool = 0;
    in_flit_stomp = 0;
    out_crd_valid = 0;
    out_crd_vc = '0;
    out_crd_pool = 0;
    out_crd_count = '0;
    out_vc_empty = '1;
    link_up = 0;
    link_gen = 0;
    for (int v = 0; v < VCS; v++) begin
      tx_pkt[v] = null;
      tx_rsv[v] = 0;
      held_rsv[v] = 0;
      pend_rsv[v] = 0;
      pend_shr_vc[v] = 0;
      vc_out[v] = 0;
      rx_busy[v] = 0;
      rx_lost[v] = 0;
    end
    tx_shr    = 0;
    held_shr  = 0;
    pend_shr  = 0;
    loss_left = 0;
  end

  // Link state: link_up follows link_en after up_delay cycles, and a drop
  // request holds it low for drop_cycles.
  task automatic link_step();
    bit tx_mid = 0;
    bit rx_mid = 0;
    bit rx_at = 0;
    for (int v = 0; v < VCS; v++) begin
      if (tx_pkt[v] != null && tx_next[v] > 0) tx_mid = 1;
      if (rx_busy[v]) rx_mid = 1;
      if (rx_busy[v] && rx_count[v] == ctl.drop_after_flits) rx_at = 1;
    end
    up_next = link_up;
    if (!link_en) begin
      up_next  = 0;
      up_count = 0;
    end else if (down_hold > 0) begin
      down_hold--;
      up_next  = 0;
      up_count = 0;
    end else if (link_up && ctl.drop_pending &&
                 (ctl.drop_mode == 0 || (ctl.drop_mode == 1 && tx_mid) ||
                  (ctl.drop_mode == 2 && rx_mid) || (ctl.drop_mode == 3 && rx_at))) begin
      ctl.drop_pending = 0;
      down_hold = ctl.drop_cycles;
      up_next = 0;
      up_count = 0;
      tb_note($sformatf("port %0d: link dropped for %0d cycles", PORT, ctl.drop_cycles));
    end else if (!link_up) begin
      if (up_count >= ctl.up_delay) up_next = 1;
      else up_count++;
    end
  endtask

  // Link falls: both directions lose their state. The next router finishes
  // a packet it was receiving with fillers, so its whole space frees. What
  // the router sends of it from now on is lost on the wire.
  task automatic link_fall();
    ctl.down_events++;
    link_gen++;
    for (int v = 0; v < VCS; v++) begin
      tx_rsv[v] = 0;
      if (tx_pkt[v] != null) begin
        if (tx_next[v] == 0) ctl.txq[v].push_front(tx_pkt[v]);
        else if (tx_next[v] < tx_pkt[v].len) sb.on_cut(tx_pkt[v], tx_next[v]);
        tx_pkt[v] = null;
      end
      if (rx_busy[v]) begin
        for (int i = rx_count[v]; i < rx_len[v]; i++)
        free_line.push_back('{cycle + ctl.crd_delay, v, rx_pool[v]});
        rx_lost[v] = 1;
      end
      vc_out[v] -= pend_rsv[v] + pend_shr_vc[v];
      pend_rsv[v] = 0;
      pend_shr_vc[v] = 0;
    end
    tx_shr   = 0;
    pend_shr = 0;
    adv_queue.delete();
    ctl.out_crd_shr = 0;
    for (int v = 0; v < VCS; v++) ctl.out_crd_rsv[v] = 0;
    loss_left = LOSS_CYCLES;
  endtask

  // End of the loss window. A packet whose tail did not leave by now was cut
  // by the router and must be counted as dropped.
  task automatic loss_end();
    loss_left = 0;
    for (int v = 0; v < VCS; v++) begin
      if (rx_busy[v]) sb.on_partial(PORT, rx_flit[v][0]);
      rx_busy[v] = 0;
      rx_lost[v] = 0;
    end
  endtask

  // link rises: advertise the free space of the buffer model
  task automatic link_rise();
    int free;
    if (loss_left > 0) loss_end();
    ctl.up_events++;
    link_gen++;
    for (int v = 0; v < VCS; v++) begin
      free = rx_rsv_cap(v) - held_rsv[v];
      if (free > 0) adv_queue.push_back('{0, link_gen, v, POOL_RESERVED, free});
    end
    free = ds_shared() - held_shr;
    if (free > 0) adv_queue.push_back('{0, link_gen, 0, POOL_SHARED, free});
  endtask

  // credits from the router input, after the wire delay
  task automatic tx_credit_step();
    if (in_crd_valid)
      in_crd_line.push_back('{cycle + ctl.in_crd_delay, link_gen, int'(in_crd_vc), in_crd_pool,
                            int'(in_crd_count)});
    while (in_crd_line.size() > 0 && in_crd_line[0].due <= cycle) begin
      crd_msg_t m = in_crd_line.pop_front();
      if (!link_up || m.link_gen != link_gen) continue;
      if (m.count == 0) tb_error($sformatf("port %0d: credit message with count 0", PORT));
      if (m.pool == POOL_SHARED) begin
        tx_shr += m.count;
        if (tx_shr > BUF_FLITS)
          tb_error(
              $sformatf(
              "port %0d: router returned %0d shared credits, buffer is %0d", PORT, tx_shr, BUF_FLITS
              ));
      end else if (m.vc >= VCS) begin
        tb_error($sformatf("port %0d: credit for VC %0d", PORT, m.vc));
      end else begin
        tx_rsv[m.vc] += m.count;
        if (tx_rsv[m.vc] > MAX_PKT)
          tb_error($sformatf("port %0d: VC %0d holds %0d reserved credits", PORT, m.vc, tx_rsv[m.vc]
                   ));
      end
    end
  endtask

  // allocate a whole packet at its header: reserved credits if they cover it
  function automatic int tx_alloc(rvr_packet p);
    int need = (p.frame == FRAME_STRAY || p.frame == FRAME_BAD_LENGTH) ? 1 : p.len;
    if (p.force_pool >= 0) return p.force_pool;
    if (tx_rsv[p.vc] >= need) begin
      tx_rsv[p.vc] -= need;
      return POOL_RESERVED;
    end
    if (tx_shr >= need) begin
      tx_shr -= need;
      return POOL_SHARED;
    end
    return -1;
  endfunction

  function automatic int tx_flits(rvr_packet p);
    case (p.frame)
      FRAME_EARLY_TAIL: return p.frame_at + 1;
      FRAME_HEADER_EARLY: return p.frame_at;
      FRAME_STRAY, FRAME_BAD_LENGTH: return p.stray_flits;
      default: return p.len;
    endcase
  endfunction

  // one flit toward the router, packets of different VCs interleaved
  task automatic tx_step();
    int choice[$];
    int v;
    int pool;
    rvr_packet p;
    flit_t data;
    bit head;
    bit tail;
    int idx;

    in_flit_valid <= 0;
    if (!up_next || !link_up || !ctl.tx_enable) begin
      ctl.stall = 0;
      return;
    end
    if (ctl.queued() > 0) begin
      ctl.stall++;
      if (ctl.stall > ctl.max_stall) ctl.max_stall = ctl.stall;
    end else ctl.stall = 0;

    for (int k = 0; k < VCS; k++) begin
      v = (tx_rr + k) % VCS;
      if (tx_pkt[v] != null) choice.push_back(v);
    end
    if (!ctl.interleave && choice.size() > 1) choice = choice[0:0];
    if (choice.size() == 0 || ctl.interleave) begin
      if (ctl.gap_pct == 0 || $urandom_range(99) >= ctl.gap_pct) begin
        for (int k = 0; k < VCS; k++) begin
          v = (tx_rr + k) % VCS;
          if (tx_pkt[v] == null && ctl.txq[v].size() > 0) begin
            p = ctl.txq[v][0];
            pool = tx_alloc(p);
            if (pool < 0) continue;
            void'(ctl.txq[v].pop_front());
            p.pool = pool[0];
            tx_pkt[v] = p;
            tx_next[v] = 0;
            choice.push_back(v);
            if (!ctl.interleave) break;
          end
        end
      end
    end
    if (choice.size() == 0) return;

    v = choice[$urandom_range(choice.size()-1)];
    tx_rr = (v + 1) % VCS;
    p = tx_pkt[v];
    idx = tx_next[v];
    data = p.flit[idx];
    head = (idx == 0);
    tail = (idx == p.len - 1);
    case (p.frame)
      FRAME_EARLY_TAIL: tail = (idx == p.frame_at);
      FRAME_MISSING_TAIL: if (idx == p.len - 1) tail = 0;
      FRAME_STRAY: begin
        head = 0;
        tail = 0;
      end
      FRAME_BAD_LENGTH: begin
        head = (idx == 0);
        tail = 0;
        if (idx > 0) begin
          // each later stray flit needs a credit of its own
          pool = tx_alloc(p);
          if (pool < 0) return;
          p.pool = pool[0];
        end
      end
      default: ;
    endcase
    if (p.frame == FRAME_STRAY && idx > 0) begin
      pool = tx_alloc(p);
      if (pool < 0) return;
      p.pool = pool[0];
    end

    ctl.stall = 0;
    in_flit_valid <= 1;
    in_flit_data <= data;
    in_flit_vc <= v[VC_BITS-1:0];
    in_flit_head <= head;
    in_flit_tail <= tail;
    in_flit_pool <= p.pool;
    in_flit_stomp <= tail && p.stomp_in;
    ctl.put_on_wire(v, head, tail, data);
    ctl.tx_flits++;
    if (idx == 0 && p.frame != FRAME_STRAY && p.frame != FRAME_BAD_LENGTH) sb.on_inject(p);

    tx_next[v] = idx + 1;
    if (tx_next[v] >= tx_flits(p)) begin
      if (p.frame == FRAME_EARLY_TAIL) sb.on_cut(p, p.frame_at + 1);
      if (p.frame == FRAME_HEADER_EARLY) sb.on_cut(p, p.frame_at);
      if (p.frame == FRAME_STRAY || p.frame == FRAME_BAD_LENGTH) begin
        sb.on_stray(p.stray_flits);
        sb.on_stray_port(PORT, p.stray_flits, p.frame == FRAME_BAD_LENGTH);
      end
      tx_pkt[v] = null;
      ctl.tx_packets++;
    end
  endtask

  // Fence bits of an output header: class 0 only, on a port that has had a
  // remap, naming another VC below 12. They are checked here and cleared
  // before the scoreboard compares the routing word.
  task automatic fence_check(int v);
    bit [31:0] rw = hdr_rw(out_flit_data);
    int fence_vc = int'(rw[RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS]);
    if (!rw[RW_FENCE_BIT]) begin
      if (fence_vc != 0)
        tb_error($sformatf("port %0d VC %0d: fence VC %0d without the fence bit", PORT, v, fence_vc));
      return;
    end
    ctl.fence_headers++;
    ctl.fence_vc_last = fence_vc;
    if (hdr_class(out_flit_data) != 0)
      tb_error($sformatf("port %0d VC %0d: fence bit on a class %0d header", PORT, v,
                         hdr_class(out_flit_data)));
    if (fence_vc == v || fence_vc >= VCS)
      tb_error($sformatf("port %0d VC %0d: fence VC %0d", PORT, v, fence_vc));
    if (!model.port_remapped(PORT))
      tb_error($sformatf("port %0d VC %0d: fence bit on a port that had no remap", PORT, v));
  endtask

  // One flit from the router output, checked against the downstream buffer.
  // In the loss window the flit is checked the same way but never reaches
  // the buffer.
  task automatic rx_step();
    int v;
    int len;
    bit [31:0] crc;
    bit lost = !link_up;
    rvr_packet tmp;
    if (!out_flit_valid) return;
    v = int'(out_flit_vc);
    if (!lost) ctl.rx_flits++;
    else begin
      ctl.loss_flits[LOSS_CYCLES-loss_left]++;
      tb_note($sformatf("port %0d VC %0d: flit %0s in cycle %0d after the link fell, lost", PORT, v,
                        out_flit_head ? "head" : (out_flit_tail ? "tail" : "body"),
                        LOSS_CYCLES - loss_left + 1));
    end
    if (v >= VCS) begin
      tb_error($sformatf("port %0d: output flit on VC %0d", PORT, v));
      return;
    end
    if (out_flit_head) begin
      if (rx_busy[v]) tb_error($sformatf("port %0d VC %0d: header inside a packet", PORT, v));
      len = hdr_len(out_flit_data);
      if (len < 1 || len > MAX_PKT) begin
        tb_error($sformatf("port %0d VC %0d: header length %0d", PORT, v, len));
        return;
      end
      // whole-packet allocation in the pool the router chose
      if (!lost) begin
        if (out_flit_pool == POOL_RESERVED) begin
          if (held_rsv[v] + pend_rsv[v] + len > rx_rsv_cap(v))
            tb_error($sformatf(
                     "port %0d VC %0d: %0d-flit packet overflows the reserved pool (%0d held)",
                     PORT,
                     v,
                     len,
                     held_rsv[v] + pend_rsv[v]
                     ));
          held_rsv[v] += len;
          ctl.out_crd_rsv[v] -= len;
        end else begin
          if (held_shr + pend_shr + len > ds_shared())
            tb_error($sformatf(
                     "port %0d VC %0d: %0d-flit packet overflows the shared pool (%0d held)",
                     PORT,
                     v,
                     len,
                     held_shr + pend_shr
                     ));
          held_shr += len;
          ctl.out_crd_shr -= len;
        end
        vc_out[v] += len;
      end
      fence_check(v);
      rx_busy[v]  = 1;
      rx_len[v]   = len;
      rx_count[v] = 0;
      rx_pool[v]  = out_flit_pool;
      rx_lost[v]  = lost;
      sb.on_head(PORT, out_flit_data, cycle);
    end else if (!rx_busy[v]) begin
      tb_error($sformatf("port %0d VC %0d: flit outside a packet", PORT, v));
      return;
    end
    if (out_flit_pool != rx_pool[v])
      tb_error($sformatf("port %0d VC %0d: pool bit changes inside a packet", PORT, v));
    rx_flit[v][rx_count[v]] = out_flit_data;
    if (out_flit_head) begin
      rx_flit[v][0][HDR_RW_LSB+RW_FENCE_BIT] = 1'b0;
      rx_flit[v][0][HDR_RW_LSB+RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS] = '0;
    end
    rx_count[v]++;
    if (!rx_lost[v]) free_line.push_back('{cycle + ctl.crd_delay, v, rx_pool[v]});
    if (rx_count[v] < rx_len[v] && out_flit_tail)
      tb_error($sformatf("port %0d VC %0d: tail at flit %0d of %0d", PORT, v, rx_count[v], rx_len[v]
               ));
    if (rx_count[v] == rx_len[v]) begin
      if (!out_flit_tail)
        tb_error($sformatf("port %0d VC %0d: no tail bit at the packet length", PORT, v));
      if (!out_flit_stomp) begin
        tmp = new();
        tmp.len = rx_len[v];
        for (int i = 0; i < rx_len[v]; i++) tmp.flit[i] = rx_flit[v][i];
        if (tmp.crc() != out_flit_data[TAIL_CRC_LSB+:CRC_BITS])
          tb_error($sformatf("port %0d VC %0d: CRC fails on an unstomped packet", PORT, v));
      end
      if (rx_lost[v])
        tb_note($sformatf(
                "port %0d VC %0d: %0d-flit packet left whole after the link fell, lost",
                PORT,
                v,
                rx_len[v]
                ));
      sb.on_exit(PORT, v, rx_flit[v], rx_len[v], out_flit_stomp, rx_lost[v]);
      if (!rx_lost[v]) ctl.rx_packets++;
      rx_busy[v] = 0;
      rx_lost[v] = 0;
    end
  endtask

  // Frees of the buffer model. They run before the link events of the same
  // edge, so a free either joins the pending credits or the next advertisement.
  // Frees of a VC in crd_hold_vc stay in the line, and the others pass them.
  task automatic free_step();
    int k = 0;
    while (!ctl.crd_hold && k < free_line.size() && free_line[k].due <= cycle &&
           cycle >= next_free) begin
      free_t f = free_line[k];
      if (ctl.crd_hold_vc[f.vc]) begin
        k++;
        continue;
      end
      free_line.delete(k);
      if (ctl.crd_period > 1) next_free = cycle + longint'(ctl.crd_period);
      if (trace_port == PORT)
        $display(
            "[%0d] port %0d free vc %0d pool %0d held %0d up %0d",
            cycle,
            PORT,
            f.vc,
            f.pool,
            f.pool ? held_shr : held_rsv[f.vc],
            link_up
        );
      if (f.pool == POOL_RESERVED) begin
        held_rsv[f.vc]--;
        if (link_up) pend_rsv[f.vc]++;
        else vc_out[f.vc]--;
      end else begin
        held_shr--;
        if (link_up) begin
          pend_shr++;
          pend_shr_vc[f.vc]++;
        end else vc_out[f.vc]--;
      end
    end

  endtask

  function automatic void grant(int vc, bit pool, int count);
    if (pool == POOL_RESERVED) begin
      ctl.out_crd_rsv[vc] += count;
      ctl.out_crd_sum_rsv[vc] += count;
    end else begin
      ctl.out_crd_shr += count;
      ctl.out_crd_sum_shr += count;
    end
    ctl.out_crd_msgs++;
  endfunction

  // credit returns after the programmed delay, merged per pool
  task automatic rx_credit_step();
    int k;
    bit sent = 0;
    out_crd_valid <= 0;

    // a message in the very cycle in which the router first sees the link low
    if (link_up && !up_next && ctl.fall_crd_req) begin
      ctl.fall_crd_req  = 0;
      ctl.fall_crd_sent++;
      out_crd_valid <= 1;
      out_crd_vc <= ctl.fall_crd_vc[VC_BITS-1:0];
      out_crd_pool <= ctl.fall_crd_pool;
      out_crd_count <= ctl.fall_crd_count[CRD_COUNT_BITS-1:0];
      return;
    end
    if (!link_up || !up_next) return;

    // one message too many, sent once the router holds every credit of the pool
    if (ctl.excess_req && adv_queue.size() == 0 &&
        (ctl.excess_pool == POOL_SHARED ? (held_shr == 0 && pend_shr == 0) :
         (held_rsv[ctl.excess_vc] == 0 && pend_rsv[ctl.excess_vc] == 0 && !rx_busy[ctl.excess_vc]))) begin
      ctl.excess_req  = 0;
      ctl.excess_sent++;
      out_crd_valid <= 1;
      out_crd_vc <= ctl.excess_vc[VC_BITS-1:0];
      out_crd_pool <= ctl.excess_pool;
      out_crd_count <= ctl.excess_count[CRD_COUNT_BITS-1:0];
      return;
    end
    if (adv_queue.size() > 0) begin
      crd_msg_t m = adv_queue.pop_front();
      grant(m.vc, m.pool, m.count);
      out_crd_valid <= 1;
      out_crd_vc <= m.vc[VC_BITS-1:0];
      out_crd_pool <= m.pool;
      out_crd_count <= m.count[CRD_COUNT_BITS-1:0];
      return;
    end
    for (int i = 0; i <= VCS && !sent; i++) begin
      k = (rx_rr + i) % (VCS + 1);
      if (k < VCS && pend_rsv[k] > 0) begin
        grant(k, POOL_RESERVED, pend_rsv[k]);
        out_crd_valid <= 1;
        out_crd_vc <= k[VC_BITS-1:0];
        out_crd_pool <= POOL_RESERVED;
        out_crd_count <= pend_rsv[k][CRD_COUNT_BITS-1:0];
        vc_out[k] -= pend_rsv[k];
        pend_rsv[k] = 0;
        sent = 1;
      end else if (k == VCS && pend_shr > 0) begin
        grant(0, POOL_SHARED, pend_shr);
        out_crd_valid <= 1;
        out_crd_vc <= '0;
        out_crd_pool <= POOL_SHARED;
        out_crd_count <= pend_shr[CRD_COUNT_BITS-1:0];
        pend_shr = 0;
        for (int w = 0; w < VCS; w++) begin
          vc_out[w] -= pend_shr_vc[w];
          pend_shr_vc[w] = 0;
        end
        sent = 1;
      end
      if (sent) rx_rr = (k + 1) % (VCS + 1);
    end
  endtask

  // optional pin trace of one port
  initial void'($value$plusargs("TRACE_PORT=%d", trace_port));
  always @(posedge clk) begin
    if (trace_port == PORT) begin
      if (in_flit_valid)
        $display(
            "[%0d] port %0d in  vc %0d head %0d tail %0d pool %0d len %0d",
            cycle,
            PORT,
            in_flit_vc,
            in_flit_head,
            in_flit_tail,
            in_flit_pool,
            hdr_len(
                in_flit_data
            )
        );
      if (in_crd_valid)
        $display(
            "[%0d] port %0d crd vc %0d pool %0d count %0d",
            cycle,
            PORT,
            in_crd_vc,
            in_crd_pool,
            in_crd_count
        );
      if (out_flit_valid)
        $display(
            "[%0d] port %0d out vc %0d head %0d tail %0d pool %0d len %0d stomp %0d",
            cycle,
            PORT,
            out_flit_vc,
            out_flit_head,
            out_flit_tail,
            out_flit_pool,
            hdr_len(
                out_flit_data
            ),
            out_flit_stomp
        );
      if (out_crd_valid)
        $display(
            "[%0d] port %0d ocrd vc %0d pool %0d count %0d",
            cycle,
            PORT,
            out_crd_vc,
            out_crd_pool,
            out_crd_count
        );
    end
  end

  always @(posedge clk) begin
    link_step();
    if (link_up || loss_left > 0) rx_step();
    else if (out_flit_valid && ctl.down_events > 0)
      tb_error($sformatf("port %0d: flit after the second cycle of a link fall", PORT));
    if (!link_up && loss_left > 0) begin
      loss_left--;
      if (loss_left == 0) loss_end();
    end
    tx_credit_step();
    free_step();
    if (link_up && !up_next) link_fall();
    if (!link_up && up_next) link_rise();
    tx_step();
    rx_credit_step();
    for (int v = 0; v < VCS; v++)
    out_vc_empty[v] <= (vc_out[v] == 0) && !(rx_busy[v] && !rx_lost[v]) && !ctl.vc_hold[v];
    link_up <= up_next;

    // observations for the tests
    ctl.up = up_next;
    ctl.tx_shr = tx_shr;
    ctl.tx_active = 0;
    ctl.rx_active = 0;
    for (int v = 0; v < VCS; v++) begin
      ctl.tx_rsv[v] = tx_rsv[v];
      if (tx_pkt[v] != null) ctl.tx_active++;
      if (rx_busy[v]) ctl.rx_active++;
    end
    ctl.rx_outstanding  = free_line.size() + adv_queue.size();
    ctl.router_vc_empty = in_vc_empty;
  end

endmodule
