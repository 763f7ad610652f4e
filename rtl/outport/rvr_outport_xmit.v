// Output column arbitration and link transmit.
// Every cycle the column arbiter picks one flit among the VCs whose granted packet
// has its next flit at the head of its column pool queue, and pops it. The popped
// flit goes to the output register the cycle after, unless its packet is being
// dropped for a link-down, and its column credit, departure notice and drop event
// are registered with it.
module rvr_outport_xmit #(
    parameter integer TILE_DIM  = 8,
    parameter integer PORT_BITS = 6
) (
    clk,
    rst_n,
    rvr_link_up,
    out_link_up_q,
    out_vc_ready,
    out_vc_row,
    out_vc_ql,
    out_vc_pool,
    out_vc_drop,
    out_vc_fence,
    out_vc_fence_vc,
    out_pick_gnt,
    out_pop_valid,
    out_pop_ql,
    out_pool_valid,
    out_pool_data,
    out_pool_head,
    out_pool_tail,
    out_pool_stomp,
    out_pool_cpool,
    out_pool_inport,
    out_pool_invc,
    out_ccrd_valid_q,
    out_ccrd_ql_q,
    out_ccrd_pool_q,
    rvr_out_flit_valid,
    rvr_out_flit_data,
    rvr_out_flit_vc,
    rvr_out_flit_head,
    rvr_out_flit_tail,
    rvr_out_flit_pool,
    rvr_out_flit_stomp,
    out_dep_valid_q,
    out_dep_inport_q,
    out_dep_invc_q,
    out_dep_class0_q,
    out_hdr_pick_q,
    out_hdr_epoch_q,
    out_evt_valid_q,
    out_evt_code_q,
    out_hint_insert,
    out_hint_field,
    out_hdr_send
);

  `include "rvr_defs.vh"

  localparam integer TILE_BITS = (TILE_DIM > 1) ? $clog2(TILE_DIM) : 1;
  localparam integer QL_BITS = 4;
  localparam [QL_BITS-1:0] CLASS0_QUEUES = LEVELS[QL_BITS-1:0];
  localparam integer HINT_FIELD_BITS = RW_HINT_BITS + RW_HINT_SLOT_BITS;
  localparam integer HINT_FIELD_LSB = HDR_RW_LSB + RW_HINT_LSB;

  input wire clk;
  input wire rst_n;
  input wire rvr_link_up;
  input wire out_link_up_q;

  // VC ownership with the pending grant merged in
  input wire [VCS-1:0] out_vc_ready;
  input wire [VCS*TILE_BITS-1:0] out_vc_row;
  input wire [VCS*QL_BITS-1:0] out_vc_ql;
  input wire [VCS-1:0] out_vc_pool;
  input wire [VCS-1:0] out_vc_drop;
  input wire [VCS-1:0] out_vc_fence;
  input wire [VCS*VC_BITS-1:0] out_vc_fence_vc;

  // congestion hint for headers
  input wire out_hint_insert;
  input wire [HINT_FIELD_BITS-1:0] out_hint_field;
  output wire out_hdr_send;

  // pick and pop
  output wire [VCS-1:0] out_pick_gnt;
  output reg [TILE_DIM-1:0] out_pop_valid;
  output reg [TILE_DIM*QL_BITS-1:0] out_pop_ql;

  // popped flits, the cycle after the pop
  input wire [TILE_DIM-1:0] out_pool_valid;
  input wire [TILE_DIM*FLIT_BITS-1:0] out_pool_data;
  input wire [TILE_DIM-1:0] out_pool_head;
  input wire [TILE_DIM-1:0] out_pool_tail;
  input wire [TILE_DIM-1:0] out_pool_stomp;
  input wire [TILE_DIM-1:0] out_pool_cpool;
  input wire [TILE_DIM*PORT_BITS-1:0] out_pool_inport;
  input wire [TILE_DIM*VC_BITS-1:0] out_pool_invc;

  // column credits
  output reg [TILE_DIM-1:0] out_ccrd_valid_q;
  output reg [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q;
  output reg [TILE_DIM-1:0] out_ccrd_pool_q;

  // transmit flit channel
  output reg rvr_out_flit_valid;
  output reg [FLIT_BITS-1:0] rvr_out_flit_data;
  output reg [VC_BITS-1:0] rvr_out_flit_vc;
  output reg rvr_out_flit_head;
  output reg rvr_out_flit_tail;
  output reg rvr_out_flit_pool;
  output reg rvr_out_flit_stomp;

  // departure notice and event
  output reg out_dep_valid_q;
  output reg [PORT_BITS-1:0] out_dep_inport_q;
  output reg [VC_BITS-1:0] out_dep_invc_q;
  output reg out_dep_class0_q;
  output reg out_hdr_pick_q;
  output reg out_hdr_epoch_q;
  output reg out_evt_valid_q;
  output reg [EVT_BITS-1:0] out_evt_code_q;

  // column arbitration
  wire pick_any;

  rvr_arb #(
      .N(VCS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(out_vc_ready),
      .accept(pick_any),
      .gnt(out_pick_gnt),
      .gnt_any(pick_any)
  );

  // picked VC fields
  reg [VC_BITS-1:0] pick_vc;
  reg [TILE_BITS-1:0] pick_row;
  reg [QL_BITS-1:0] pick_ql;
  reg pick_pool;
  reg pick_drop;
  reg pick_fence;
  reg [VC_BITS-1:0] pick_fence_vc;

  always @(*) begin : b_pick_fields
    integer v;

    pick_vc = {VC_BITS{1'b0}};
    pick_row = {TILE_BITS{1'b0}};
    pick_ql = {QL_BITS{1'b0}};
    pick_pool = 1'b0;
    pick_drop = !out_link_up_q;
    pick_fence = 1'b0;
    pick_fence_vc = {VC_BITS{1'b0}};
    for (v = 0; v < VCS; v = v + 1) begin
      if (out_pick_gnt[v]) begin
        pick_vc = pick_vc | v[VC_BITS-1:0];
        pick_row = pick_row | out_vc_row[v*TILE_BITS+:TILE_BITS];
        pick_ql = pick_ql | out_vc_ql[v*QL_BITS+:QL_BITS];
        pick_pool = pick_pool | out_vc_pool[v];
        pick_drop = pick_drop | out_vc_drop[v];
        pick_fence = pick_fence | out_vc_fence[v];
        pick_fence_vc = pick_fence_vc | out_vc_fence_vc[v*VC_BITS+:VC_BITS];
      end
    end
  end

  // pop
  always @(*) begin : b_pop
    integer r;

    for (r = 0; r < TILE_DIM; r = r + 1) begin
      out_pop_valid[r] = pick_any && (pick_row == r[TILE_BITS-1:0]);
      out_pop_ql[r*QL_BITS+:QL_BITS] = pick_ql;
    end
  end

  // pick register, alongside the pool read
  reg                 pick_valid_s10;
  reg                 pick_send_s10;
  reg [  VC_BITS-1:0] pick_vc_s10;
  reg [TILE_BITS-1:0] pick_row_s10;
  reg [  QL_BITS-1:0] pick_ql_s10;
  reg                 pick_pool_s10;
  reg                 pick_fence_s10;
  reg [  VC_BITS-1:0] pick_fence_vc_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s10 <= 1'b0;
      pick_send_s10  <= 1'b0;
      pick_vc_s10    <= {VC_BITS{1'b0}};
      pick_row_s10   <= {TILE_BITS{1'b0}};
      pick_ql_s10    <= {QL_BITS{1'b0}};
      pick_pool_s10  <= POOL_RESERVED;
      pick_fence_s10 <= 1'b0;
      pick_fence_vc_s10 <= {VC_BITS{1'b0}};
    end else begin
      pick_valid_s10 <= pick_any;
      if (pick_any) begin
        pick_send_s10 <= !pick_drop;
        pick_vc_s10 <= pick_vc;
        pick_row_s10 <= pick_row;
        pick_ql_s10 <= pick_ql;
        pick_pool_s10 <= pick_pool;
        pick_fence_s10 <= pick_fence;
        pick_fence_vc_s10 <= pick_fence_vc;
      end
    end
  end

  // popped flit of the picked pool
  reg [FLIT_BITS-1:0] sel_data;
  reg sel_head;
  reg sel_tail;
  reg sel_stomp;
  reg [PORT_BITS-1:0] sel_inport;
  reg [VC_BITS-1:0] sel_invc;

  always @(*) begin : b_select
    integer r;

    sel_data   = {FLIT_BITS{1'b0}};
    sel_head   = 1'b0;
    sel_tail   = 1'b0;
    sel_stomp  = 1'b0;
    sel_inport = {PORT_BITS{1'b0}};
    sel_invc   = {VC_BITS{1'b0}};
    for (r = 0; r < TILE_DIM; r = r + 1) begin
      if (pick_row_s10 == r[TILE_BITS-1:0]) begin
        sel_data   = out_pool_data[r*FLIT_BITS+:FLIT_BITS];
        sel_head   = out_pool_head[r];
        sel_tail   = out_pool_tail[r];
        sel_stomp  = out_pool_stomp[r];
        sel_inport = out_pool_inport[r*PORT_BITS+:PORT_BITS];
        sel_invc   = out_pool_invc[r*VC_BITS+:VC_BITS];
      end
    end
  end

  // A flit enters the output register only if the link has stayed up since it was
  // picked. Otherwise a flit picked before a short down and up of the link could
  // reach the next router after the link came back, ahead of the new credits. The
  // pin needs no reset flag here, because out_link_up_q is high only once the link
  // has been seen down after reset.
  wire flit_send;
  assign flit_send = pick_valid_s10 && pick_send_s10 && out_link_up_q && rvr_link_up;

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvr_out_flit_valid <= 1'b0;
      rvr_out_flit_vc    <= {VC_BITS{1'b0}};
      rvr_out_flit_head  <= 1'b0;
      rvr_out_flit_tail  <= 1'b0;
      rvr_out_flit_pool  <= POOL_RESERVED;
      rvr_out_flit_stomp <= 1'b0;
    end else begin
      rvr_out_flit_valid <= flit_send;
      if (flit_send) begin
        rvr_out_flit_vc    <= pick_vc_s10;
        rvr_out_flit_head  <= sel_head;
        rvr_out_flit_tail  <= sel_tail;
        rvr_out_flit_pool  <= pick_pool_s10;
        rvr_out_flit_stomp <= sel_tail && sel_stomp;
      end
    end
  end

  // remap fence in the routing word of a marked header
  reg [FLIT_BITS-1:0] send_data;

  always @(*) begin
    send_data = sel_data;
    if (sel_head && pick_fence_s10) begin
      send_data[HDR_RW_LSB+RW_FENCE_BIT] = 1'b1;
      send_data[HDR_RW_LSB+RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS] = pick_fence_vc_s10;
    end
  end

  // Flit data is not reset, because the valid bit qualifies it.
  always @(posedge clk) begin
    if (flit_send) begin
      rvr_out_flit_data <= send_data;
      if (sel_head && out_hint_insert) begin
        rvr_out_flit_data[HINT_FIELD_LSB+:HINT_FIELD_BITS] <= out_hint_field;
      end
    end
  end

  assign out_hdr_send = flit_send && sel_head;

  // column credit back to the tile row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ccrd_valid_q <= {TILE_DIM{1'b0}};
      out_ccrd_ql_q    <= {(TILE_DIM * QL_BITS) {1'b0}};
      out_ccrd_pool_q  <= {TILE_DIM{POOL_RESERVED}};
    end else begin
      out_ccrd_valid_q <= out_pool_valid;
      out_ccrd_ql_q    <= {TILE_DIM{pick_ql_s10}};
      out_ccrd_pool_q  <= out_pool_cpool;
    end
  end

  // departure notice and link-down drop count, both at the tail
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dep_valid_q  <= 1'b0;
      out_dep_inport_q <= {PORT_BITS{1'b0}};
      out_dep_invc_q   <= {VC_BITS{1'b0}};
      out_dep_class0_q <= 1'b0;
      out_hdr_pick_q   <= 1'b0;
      out_hdr_epoch_q  <= 1'b0;
      out_evt_valid_q  <= 1'b0;
      out_evt_code_q   <= EVT_NONE;
    end else begin
      out_dep_valid_q  <= pick_valid_s10 && sel_tail;
      out_dep_inport_q <= sel_inport;
      out_dep_invc_q   <= sel_invc;
      out_dep_class0_q <= (pick_ql_s10 < CLASS0_QUEUES);
      out_hdr_pick_q   <= pick_valid_s10 && sel_head;
      out_hdr_epoch_q  <= sel_data[HDR_RW_LSB+RW_EPOCH_BIT];
      out_evt_valid_q  <= pick_valid_s10 && sel_tail && !flit_send;
      out_evt_code_q   <= (pick_valid_s10 && sel_tail && !flit_send) ? EVT_DROP_LINKDOWN : EVT_NONE;
    end
  end

endmodule
