// Output port downstream credits.
// We keep one reserved counter per VC and one shared counter for the next router's
// input, fed by its credit messages and drained by the take of the pending grant, which
// the allocator decodes from its winner register. The credits held in a cycle are the
// counter less that take, clamped at the limit, and the allocator reads them as fit
// vectors built from flags registered one cycle ahead, so no grant waits on an adder. A
// message that takes a pool above its limit is reported one cycle after it is added.
module rvr_outport_credit (
    clk,
    rst_n,
    rvr_link_up,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    out_take_rsv_vc,
    out_take_shr,
    out_take_len,
    out_win_shr_shift_q,
    cfg_ds_shared,
    cfg_ds_rsv,
    out_crd_excess_q,
    out_link_up_q,
    out_rsv_crd,
    out_shr_crd,
    out_rsv_fit,
    out_rsv_fit_one,
    out_shr_fit,
    out_vc_empty_q
);

  `include "rvr_defs.vh"

  localparam integer POOLS = VCS + 1;
  localparam integer SHARED = VCS;
  localparam integer NEXT_BITS = CRD_COUNT_BITS + 1;

  input wire clk;
  input wire rst_n;

  // credit channel and link state (pins)
  input wire rvr_link_up;
  input wire rvr_out_crd_valid;
  input wire [VC_BITS-1:0] rvr_out_crd_vc;
  input wire rvr_out_crd_pool;
  input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [VCS-1:0] rvr_out_vc_empty;

  // take of the pending grant, and its shared take as a one-hot shift
  input wire [VCS-1:0] out_take_rsv_vc;
  input wire out_take_shr;
  input wire [LEN_BITS-1:0] out_take_len;
  input wire [MAX_PKT:0] out_win_shr_shift_q;

  // limits of the next router's input
  input wire [CRD_COUNT_BITS-1:0] cfg_ds_shared;
  input wire [VCS-1:0] cfg_ds_rsv;

  output reg out_crd_excess_q;

  output reg out_link_up_q;
  output wire [VCS*CRD_COUNT_BITS-1:0] out_rsv_crd;
  output wire [CRD_COUNT_BITS-1:0] out_shr_crd;
  output wire [VCS*MAX_PKT-1:0] out_rsv_fit;
  output wire [VCS*MAX_PKT-1:0] out_rsv_fit_one;
  output wire [MAX_PKT-1:0] out_shr_fit;
  output reg [VCS-1:0] out_vc_empty_q;

  localparam [CRD_COUNT_BITS-1:0] CRD_ZERO = {CRD_COUNT_BITS{1'b0}};
  localparam [NEXT_BITS-1:0] NEXT_ZERO = {NEXT_BITS{1'b0}};
  localparam [CRD_COUNT_BITS-1:0] RSV_LIMIT = MAX_PKT[CRD_COUNT_BITS-1:0];

  // The link counts as down until the pin has been low once after reset, as at the
  // input, so that nothing is sent or counted on a link still up from before reset.
  reg out_down_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_down_seen_q <= 1'b0;
    else out_down_seen_q <= out_down_seen_q || !rvr_link_up;
  end

  // input register
  reg                      out_crd_valid_q;
  reg [       VC_BITS-1:0] out_crd_vc_q;
  reg                      out_crd_pool_q;
  reg [CRD_COUNT_BITS-1:0] out_crd_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_link_up_q   <= 1'b0;
      out_crd_valid_q <= 1'b0;
      out_crd_vc_q    <= {VC_BITS{1'b0}};
      out_crd_pool_q  <= POOL_RESERVED;
      out_crd_count_q <= CRD_ZERO;
      out_vc_empty_q  <= {VCS{1'b0}};
    end else begin
      out_link_up_q   <= rvr_link_up && out_down_seen_q;
      out_crd_valid_q <= rvr_out_crd_valid;
      out_crd_vc_q    <= rvr_out_crd_vc;
      out_crd_pool_q  <= rvr_out_crd_pool;
      out_crd_count_q <= rvr_out_crd_count;
      out_vc_empty_q  <= rvr_out_vc_empty;
    end
  end

  // The limits change only while the link is disabled, so a registered copy keeps
  // the configuration inputs off the counter path.
  reg [CRD_COUNT_BITS-1:0] ds_shared_q;
  reg [VCS-1:0] ds_rsv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_shared_q <= CRD_ZERO;
      ds_rsv_q    <= {VCS{1'b0}};
    end else begin
      ds_shared_q <= cfg_ds_shared;
      ds_rsv_q    <= cfg_ds_rsv;
    end
  end

  wire [POOLS-1:0] excess;

  // one message per cycle, so at most one pool can report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_crd_excess_q <= 1'b0;
    else out_crd_excess_q <= |excess;
  end

  // Each pool keeps count_q = held credits at the last update plus the message added
  // then. The held credits of this cycle are count_q less the pending take, clamped at
  // the limit, and the clamp is where an excess is seen.
  genvar p;
  generate
    for (p = 0; p < POOLS; p = p + 1) begin : g_pool
      // The shared pool shifts its flags by up to 9 flits, a reserved pool by 1 at most.
      localparam integer POOL_FLAGS = (p == SHARED) ? 2 * MAX_PKT : MAX_PKT + 1;

      reg [NEXT_BITS-1:0] count_q;
      reg [POOL_FLAGS-1:0] ge_q;
      reg added_q;
      wire [CRD_COUNT_BITS-1:0] limit;
      wire take_here;
      wire [LEN_BITS-1:0] take_len;
      wire [NEXT_BITS-1:0] held_raw;
      wire over;
      wire [CRD_COUNT_BITS-1:0] held;
      wire add_here;
      wire [NEXT_BITS-1:0] count_next;

      if (p == SHARED) begin : g_shared_match
        assign limit = ds_shared_q;
        assign take_here = out_take_shr;
        assign add_here = out_crd_valid_q && (out_crd_pool_q == POOL_SHARED);
      end else begin : g_rsv_match
        assign limit = ds_rsv_q[p] ? RSV_LIMIT : CRD_ZERO;
        assign take_here = out_take_rsv_vc[p];
        assign add_here = out_crd_valid_q && (out_crd_pool_q == POOL_RESERVED) &&
            (out_crd_vc_q == p[VC_BITS-1:0]);
      end

      // held credits
      assign take_len = take_here ? out_take_len : {LEN_BITS{1'b0}};
      assign held_raw = count_q - {{(NEXT_BITS - LEN_BITS) {1'b0}}, take_len};
      assign over = (held_raw > {1'b0, limit});
      assign held = over ? limit : held_raw[CRD_COUNT_BITS-1:0];
      assign excess[p] = added_q && over;

      // next count, cleared while the link is down
      assign count_next = {1'b0, held} +
          {1'b0, (add_here && out_link_up_q) ? out_crd_count_q : CRD_ZERO};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= NEXT_ZERO;
          added_q <= 1'b0;
        end else if (!out_link_up_q) begin
          count_q <= NEXT_ZERO;
          added_q <= 1'b0;
        end else begin
          count_q <= count_next;
          added_q <= add_here;
        end
      end

      // flag k-1 is set when the next count holds at least k credits
      always @(posedge clk or negedge rst_n) begin : b_flags
        integer k;

        if (!rst_n) begin
          ge_q <= {POOL_FLAGS{1'b0}};
        end else begin
          for (k = 1; k <= POOL_FLAGS; k = k + 1) begin
            ge_q[k-1] <= out_link_up_q && (count_next >= k[NEXT_BITS-1:0]);
          end
        end
      end

      // Fit vectors within the limit. The shared pool shifts its flags past the pending
      // shared take, an AND-OR over the registered one-hot. A reserved pool offers its
      // flags as they are and shifted by one, for a pending 1-flit take.
      if (p == SHARED) begin : g_shared_fit
        reg [MAX_PKT-1:0] fit;

        always @(*) begin : b_fit
          integer k;
          integer j;
          reg shifted;

          for (k = 1; k <= MAX_PKT; k = k + 1) begin
            shifted = 1'b0;
            for (j = 0; j <= MAX_PKT; j = j + 1) begin
              shifted = shifted | (out_win_shr_shift_q[j] & ge_q[k-1+j]);
            end
            fit[k-1] = shifted && (limit >= k[CRD_COUNT_BITS-1:0]);
          end
        end

        assign out_shr_crd = held;
        assign out_shr_fit = fit;
      end else begin : g_rsv_fit
        reg [MAX_PKT-1:0] fit;
        reg [MAX_PKT-1:0] fit_one;

        always @(*) begin : b_fit
          integer k;

          for (k = 1; k <= MAX_PKT; k = k + 1) begin
            fit[k-1] = ge_q[k-1] && (limit >= k[CRD_COUNT_BITS-1:0]);
            fit_one[k-1] = ge_q[k] && (limit >= k[CRD_COUNT_BITS-1:0]);
          end
        end

        assign out_rsv_crd[p*CRD_COUNT_BITS+:CRD_COUNT_BITS] = held;
        assign out_rsv_fit[p*MAX_PKT+:MAX_PKT] = fit;
        assign out_rsv_fit_one[p*MAX_PKT+:MAX_PKT] = fit_one;
      end
    end
  endgenerate

endmodule
