// Property wrapper for rvr_inport_credit: buffer credit conservation per pool
module rvr_fv_inport_credit #(
    parameter integer RADIX = 4,
    parameter integer BUF_FLITS = 128
) (
    clk,
    rst_n,
    ing_link_s1,
    ing_link_rise,
    cfg_rsv_vc,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_vc,
    ing_alloc_len,
    lst_ret_valid_q,
    lst_ret_pool_q,
    lst_ret_vc_q,
    ing_stray_valid,
    ing_stray_pool,
    ing_stray_vc,
    ing_hdr_accept,
    lst_drop_valid_q,
    lst_drop_vc_q,
    dep_all
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"

  localparam integer POOLS = VCS + 1;
  localparam integer SHARED_INDEX = VCS;
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer GHOST_BITS = CRD_COUNT_BITS + 2;
  localparam [GHOST_BITS-1:0] RSV_SIZE = MAX_PKT;
  localparam [GHOST_BITS-1:0] BUF_SIZE = BUF_FLITS;

  input wire clk;
  input wire rst_n;
  input wire ing_link_s1;
  input wire ing_link_rise;
  input wire [VCS-1:0] cfg_rsv_vc;
  input wire ing_alloc_valid;
  input wire ing_alloc_pool;
  input wire [VC_BITS-1:0] ing_alloc_vc;
  input wire [LEN_BITS-1:0] ing_alloc_len;
  input wire lst_ret_valid_q;
  input wire lst_ret_pool_q;
  input wire [VC_BITS-1:0] lst_ret_vc_q;
  input wire ing_stray_valid;
  input wire ing_stray_pool;
  input wire [VC_BITS-1:0] ing_stray_vc;
  input wire ing_hdr_accept;
  input wire lst_drop_valid_q;
  input wire [VC_BITS-1:0] lst_drop_vc_q;
  input wire [VCS*DEP_BITS-1:0] dep_all;

  wire [VCS*LEN_BITS-1:0] crd_rsv_free;
  wire [BUF_CNT_BITS-1:0] crd_sh_free;
  wire inp_crd_valid_q;
  wire [VC_BITS-1:0] inp_crd_vc_q;
  wire inp_crd_pool_q;
  wire [CRD_COUNT_BITS-1:0] inp_crd_count_q;

  rvr_inport_credit #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_link_s1(ing_link_s1),
      .ing_link_rise(ing_link_rise),
      .cfg_rsv_vc(cfg_rsv_vc),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_pool(ing_alloc_pool),
      .ing_alloc_vc(ing_alloc_vc),
      .ing_alloc_len(ing_alloc_len),
      .lst_ret_valid_q(lst_ret_valid_q),
      .lst_ret_pool_q(lst_ret_pool_q),
      .lst_ret_vc_q(lst_ret_vc_q),
      .ing_stray_valid(ing_stray_valid),
      .ing_stray_pool(ing_stray_pool),
      .ing_stray_vc(ing_stray_vc),
      .crd_rsv_free(crd_rsv_free),
      .crd_sh_free(crd_sh_free),
      .inp_crd_valid_q(inp_crd_valid_q),
      .inp_crd_vc_q(inp_crd_vc_q),
      .inp_crd_pool_q(inp_crd_pool_q),
      .inp_crd_count_q(inp_crd_count_q),
      .ing_hdr_accept(ing_hdr_accept),
      .lst_drop_valid_q(lst_drop_valid_q),
      .lst_drop_vc_q(lst_drop_vc_q),
      .dep_all(dep_all),
      .inp_vc_empty_q()
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // pool of each event
  reg [POOLS-1:0] alloc_hit;
  reg [POOLS-1:0] ret_hit;
  reg [POOLS-1:0] stray_hit;
  reg [POOLS-1:0] crd_hit;
  integer p;

  always @(*) begin
    for (p = 0; p < POOLS; p = p + 1) begin
      if (p == SHARED_INDEX) begin
        alloc_hit[p] = ing_alloc_valid && ing_alloc_pool == POOL_SHARED;
        ret_hit[p]   = lst_ret_valid_q && lst_ret_pool_q == POOL_SHARED;
        stray_hit[p] = ing_stray_valid && ing_stray_pool == POOL_SHARED;
        crd_hit[p]   = inp_crd_valid_q && inp_crd_pool_q == POOL_SHARED;
      end else begin
        alloc_hit[p] = ing_alloc_valid && ing_alloc_pool == POOL_RESERVED && ing_alloc_vc == p;
        ret_hit[p]   = lst_ret_valid_q && lst_ret_pool_q == POOL_RESERVED && lst_ret_vc_q == p;
        stray_hit[p] = ing_stray_valid && ing_stray_pool == POOL_RESERVED && ing_stray_vc == p;
        crd_hit[p]   = inp_crd_valid_q && inp_crd_pool_q == POOL_RESERVED && inp_crd_vc_q == p;
      end
    end
  end

  // Ghosts per pool: credits the sender holds, flits allocated in the buffer and the
  // pool size taken at the last rising link_up. The sender loses its credits while
  // the link is down.
  reg link_q;
  reg signed [GHOST_BITS-1:0] sender_q[0:POOLS-1];
  reg signed [GHOST_BITS-1:0] alloc_q[0:POOLS-1];
  reg [GHOST_BITS-1:0] size_q[0:POOLS-1];
  reg [GHOST_BITS-1:0] alloc_total;
  reg [GHOST_BITS-1:0] set_flits;
  reg [GHOST_BITS-1:0] size_now[0:POOLS-1];
  wire [GHOST_BITS-1:0] alloc_len = ing_alloc_len;

  always @(*) begin
    alloc_total = {GHOST_BITS{1'b0}};
    set_flits   = {GHOST_BITS{1'b0}};
    for (p = 0; p < POOLS; p = p + 1) alloc_total = alloc_total + alloc_q[p];
    for (p = 0; p < VCS; p = p + 1) set_flits = set_flits + (cfg_rsv_vc[p] ? RSV_SIZE : 0);
    for (p = 0; p < POOLS; p = p + 1) begin
      if (ing_link_rise && alloc_total == 0) begin
        size_now[p] = (p == SHARED_INDEX) ? BUF_SIZE - set_flits : (cfg_rsv_vc[p] ? RSV_SIZE : 0);
      end else begin
        size_now[p] = size_q[p];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
      for (p = 0; p < POOLS; p = p + 1) begin
        sender_q[p] <= {GHOST_BITS{1'b0}};
        alloc_q[p]  <= {GHOST_BITS{1'b0}};
        size_q[p]   <= (p == SHARED_INDEX) ? BUF_SIZE - VCS * RSV_SIZE : RSV_SIZE;
      end
    end else begin
      link_q <= ing_link_s1;
      for (p = 0; p < POOLS; p = p + 1) begin
        size_q[p]  <= size_now[p];
        alloc_q[p] <= alloc_q[p] + (alloc_hit[p] ? $signed(alloc_len) : 0) - (ret_hit[p] ? 1 : 0);
        if (!ing_link_s1) begin
          sender_q[p] <= {GHOST_BITS{1'b0}};
        end else begin
          sender_q[p] <= sender_q[p] + (crd_hit[p] ? $signed({2'b00, inp_crd_count_q}) : 0) -
              (alloc_hit[p] ? $signed(alloc_len) : 0) - (stray_hit[p] ? 1 : 0);
        end
      end
    end
  end

  // Input contract: the link state comes from one register, flits arrive only while
  // the link is up, a sender spends only credits it holds, and the reader frees only
  // allocated flits.
  always @(*) begin
    if (rst_n) begin
      assume (ing_link_rise == (ing_link_s1 && !link_q));
      assume (!ing_alloc_valid || ing_link_s1);
      assume (!ing_stray_valid || ing_link_s1);
      assume (!(ing_alloc_valid && ing_stray_valid));
      assume (!ing_alloc_valid || (ing_alloc_len >= 1 && ing_alloc_len <= MAX_PKT));
      for (p = 0; p < POOLS; p = p + 1) begin
        if (alloc_hit[p]) assume (sender_q[p] >= $signed(alloc_len));
        if (stray_hit[p]) assume (sender_q[p] >= 1);
        if (ret_hit[p]) assume (alloc_q[p] >= 1);
      end
    end
  end

  // free space and pending returns seen by the unit
  reg [GHOST_BITS-1:0] unit_free[0:POOLS-1];
  reg [GHOST_BITS-1:0] unit_pend[0:POOLS-1];
  reg [GHOST_BITS-1:0] in_flight[0:POOLS-1];

  always @(*) begin
    for (p = 0; p < POOLS; p = p + 1) begin
      unit_free[p] = (p == SHARED_INDEX) ? crd_sh_free : crd_rsv_free[p*LEN_BITS+:LEN_BITS];
      unit_pend[p] = dut.crd_pend_q[p];
      in_flight[p] = crd_hit[p] ? inp_crd_count_q : 0;
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      for (p = 0; p < POOLS; p = p + 1) begin
        assert (alloc_q[p] >= 0);
        assert (sender_q[p] >= 0);
        assert ($signed(size_q[p]) >= alloc_q[p]);
        assert (unit_free[p] == size_q[p] - alloc_q[p]);
        if (link_q && ing_link_s1) begin
          assert (sender_q[p] + alloc_q[p] + unit_pend[p] + in_flight[p] == size_q[p]);
        end
        if (!link_q) assert (sender_q[p] == 0);
      end
    end
  end

  // reachability: a rising link_up with flits still allocated, and both pools used
  always @(*) begin
    if (rst_n) begin
      cover (ing_link_rise && alloc_q[0] != 0 && alloc_q[SHARED_INDEX] != 0);
      cover (ing_stray_valid && lst_ret_valid_q && inp_crd_valid_q);
    end
  end

  // helper invariants for induction
  reg [GHOST_BITS-1:0] size_sum;

  always @(*) begin
    size_sum = {GHOST_BITS{1'b0}};
    for (p = 0; p < VCS; p = p + 1) size_sum = size_sum + size_q[p];
  end

  always @(*) begin
    if (rst_n) begin
      for (p = 0; p < VCS; p = p + 1) begin
        assert (dut.crd_alloc_rsv_q[p] == alloc_q[p]);
        assert (dut.crd_rsv_set_q[p] == (size_q[p] != 0));
        assert (size_q[p] == 0 || size_q[p] == RSV_SIZE);
      end
      assert (dut.crd_alloc_sh_q == alloc_q[SHARED_INDEX]);
      assert (dut.crd_sh_size_q == size_q[SHARED_INDEX]);
      assert (size_q[SHARED_INDEX] == BUF_SIZE - size_sum);
      if (!link_q) begin
        assert (!inp_crd_valid_q);
        for (p = 0; p < POOLS; p = p + 1) assert (dut.crd_pend_q[p] == 0);
      end
    end
  end

endmodule
