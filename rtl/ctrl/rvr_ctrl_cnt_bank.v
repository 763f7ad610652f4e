// One bank of per-port 64-bit counters, for BANK_PORTS ports.
// Every counter has a narrow pre-counter in flops that takes its increments each
// cycle. One read-modify-write per cycle drains a pre-counter into the 64-bit word in
// RAM, visiting the counters round robin, and a software read takes the slot instead
// and returns the drained value. The add is split into a low half, a registered
// carry and a high half, and results still in the pipeline are forwarded to a
// following access of the same word.
module rvr_ctrl_cnt_bank #(
    parameter integer BANK_PORTS = 4,
    parameter integer SLOTS = 19,
    parameter integer SLOT_BITS = 5,
    parameter integer PRE_BITS = 9,
    parameter integer INC_BITS = 3
) (
    input wire clk,
    input wire rst_n,

    // increments and clears
    input wire [BANK_PORTS*SLOTS*INC_BITS-1:0] cnt_inc,
    input wire [BANK_PORTS-1:0] cnt_clear,

    // software read
    input wire cnt_rd_req,
    input wire [$clog2(BANK_PORTS)-1:0] cnt_rd_port,
    input wire [SLOT_BITS-1:0] cnt_rd_slot,
    output reg cnt_rd_valid_q,
    output reg [63:0] cnt_rd_data_q
);

  localparam integer PORT_SEL_BITS = $clog2(BANK_PORTS);
  localparam integer ADDR_BITS = PORT_SEL_BITS + SLOT_BITS;
  localparam integer WORDS = 1 << ADDR_BITS;
  localparam integer HALF_BITS = 32;
  localparam integer WORD_BITS = 2 * HALF_BITS;
  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam integer LAST_PORT_INDEX = BANK_PORTS - 1;
  localparam [SLOT_BITS-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_BITS-1:0];
  localparam [PORT_SEL_BITS-1:0] LAST_PORT = LAST_PORT_INDEX[PORT_SEL_BITS-1:0];

  // sweep pointer, held while a software read takes the slot
  reg [PORT_SEL_BITS-1:0] cnt_swp_port_q;
  reg [SLOT_BITS-1:0] cnt_swp_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_swp_port_q <= {PORT_SEL_BITS{1'b0}};
      cnt_swp_slot_q <= {SLOT_BITS{1'b0}};
    end else if (!cnt_rd_req) begin
      if (cnt_swp_slot_q == LAST_SLOT) begin
        cnt_swp_slot_q <= {SLOT_BITS{1'b0}};
        cnt_swp_port_q <= (cnt_swp_port_q == LAST_PORT) ? {PORT_SEL_BITS{1'b0}} :
            cnt_swp_port_q + 1'b1;
      end else begin
        cnt_swp_slot_q <= cnt_swp_slot_q + 1'b1;
      end
    end
  end

  // word selected this cycle
  wire [PORT_SEL_BITS-1:0] sel_port = cnt_rd_req ? cnt_rd_port : cnt_swp_port_q;
  wire [SLOT_BITS-1:0] sel_slot = cnt_rd_req ? cnt_rd_slot : cnt_swp_slot_q;
  wire [ADDR_BITS-1:0] sel_addr = {sel_port, sel_slot};

  // pre-counters and stale flags, by word address
  wire [WORDS*PRE_BITS-1:0] pre_words;
  wire [WORDS-1:0] stale_words;

  genvar p;
  genvar s;

  generate
    for (p = 0; p < BANK_PORTS; p = p + 1) begin : g_port
      for (s = 0; s < (1 << SLOT_BITS); s = s + 1) begin : g_slot
        localparam integer WORD = p * (1 << SLOT_BITS) + s;

        if (s < SLOTS) begin : g_used
          localparam [ADDR_BITS-1:0] ADDR = WORD[ADDR_BITS-1:0];

          reg [PRE_BITS-1:0] cnt_pre_q;
          reg cnt_stale_q;

          wire [INC_BITS-1:0] inc = cnt_inc[(p*SLOTS+s)*INC_BITS+:INC_BITS];
          wire [PRE_BITS-1:0] inc_wide = {{(PRE_BITS - INC_BITS) {1'b0}}, inc};
          wire drained = (sel_addr == ADDR);

          // The drain takes the whole pre-counter, so it restarts with this
          // cycle's increment. A clear wins over both and drops that increment.
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cnt_pre_q   <= {PRE_BITS{1'b0}};
              cnt_stale_q <= 1'b1;
            end else if (cnt_clear[p]) begin
              cnt_pre_q   <= {PRE_BITS{1'b0}};
              cnt_stale_q <= 1'b1;
            end else if (drained) begin
              cnt_pre_q   <= inc_wide;
              cnt_stale_q <= 1'b0;
            end else begin
              cnt_pre_q <= cnt_pre_q + inc_wide;
            end
          end

          assign pre_words[WORD*PRE_BITS+:PRE_BITS] = cnt_pre_q;
          assign stale_words[WORD] = cnt_stale_q;
        end else begin : g_unused
          assign pre_words[WORD*PRE_BITS+:PRE_BITS] = {PRE_BITS{1'b0}};
          assign stale_words[WORD] = 1'b1;
        end
      end
    end
  endgenerate

  // stage 1: RAM read issued, delta captured
  reg cnt_valid_s1;
  reg cnt_read_s1;
  reg [ADDR_BITS-1:0] cnt_addr_s1;
  reg [PRE_BITS-1:0] cnt_delta_s1;
  reg cnt_stale_s1;

  // stage 2: low half added, high half pending
  reg cnt_valid_s2;
  reg cnt_read_s2;
  reg [ADDR_BITS-1:0] cnt_addr_s2;
  reg [HALF_BITS-1:0] cnt_low_s2;
  reg cnt_carry_s2;
  reg [HALF_BITS-1:0] cnt_high_base_s2;
  reg cnt_high_fwd_s2;

  // stage 3: word written last cycle
  reg cnt_valid_s3;
  reg [ADDR_BITS-1:0] cnt_addr_s3;
  reg [HALF_BITS-1:0] cnt_low_s3;
  reg [HALF_BITS-1:0] cnt_high_s3;

  wire [WORD_BITS-1:0] ram_rdata;
  wire [HALF_BITS-1:0] high_s2 = (cnt_high_fwd_s2 ? cnt_high_s3 : cnt_high_base_s2) +
      {{(HALF_BITS - 1) {1'b0}}, cnt_carry_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s1 <= 1'b0;
      cnt_read_s1  <= 1'b0;
      cnt_addr_s1  <= {ADDR_BITS{1'b0}};
      cnt_delta_s1 <= {PRE_BITS{1'b0}};
      cnt_stale_s1 <= 1'b1;
    end else begin
      cnt_valid_s1 <= 1'b1;
      cnt_read_s1  <= cnt_rd_req;
      cnt_addr_s1  <= sel_addr;
      cnt_delta_s1 <= pre_words[sel_addr*PRE_BITS+:PRE_BITS];
      cnt_stale_s1 <= stale_words[sel_addr];
    end
  end

  // Forwarding: the word one access ahead is in stage 2 with its low half ready and
  // its high half one cycle later in stage 3; the word two ahead was written in the
  // cycle our read was issued, which returns the old word, so it comes from stage 3.
  // A stale word starts from zero and ignores both.
  wire fwd_s2 = cnt_valid_s2 && (cnt_addr_s2 == cnt_addr_s1);
  wire fwd_s3 = cnt_valid_s3 && (cnt_addr_s3 == cnt_addr_s1);
  reg [HALF_BITS-1:0] low_base;
  reg [HALF_BITS-1:0] high_base;

  always @(*) begin
    if (cnt_stale_s1) begin
      low_base  = {HALF_BITS{1'b0}};
      high_base = {HALF_BITS{1'b0}};
    end else if (fwd_s2) begin
      low_base  = cnt_low_s2;
      high_base = {HALF_BITS{1'b0}};
    end else if (fwd_s3) begin
      low_base  = cnt_low_s3;
      high_base = cnt_high_s3;
    end else begin
      low_base  = ram_rdata[HALF_BITS-1:0];
      high_base = ram_rdata[WORD_BITS-1:HALF_BITS];
    end
  end

  wire [HALF_BITS:0] low_sum = {1'b0, low_base} +
      {{(HALF_BITS + 1 - PRE_BITS) {1'b0}}, cnt_delta_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s2 <= 1'b0;
      cnt_read_s2 <= 1'b0;
      cnt_addr_s2 <= {ADDR_BITS{1'b0}};
      cnt_low_s2 <= {HALF_BITS{1'b0}};
      cnt_carry_s2 <= 1'b0;
      cnt_high_base_s2 <= {HALF_BITS{1'b0}};
      cnt_high_fwd_s2 <= 1'b0;
    end else begin
      cnt_valid_s2 <= cnt_valid_s1;
      cnt_read_s2 <= cnt_read_s1;
      cnt_addr_s2 <= cnt_addr_s1;
      cnt_low_s2 <= low_sum[HALF_BITS-1:0];
      cnt_carry_s2 <= low_sum[HALF_BITS];
      cnt_high_base_s2 <= high_base;
      cnt_high_fwd_s2 <= !cnt_stale_s1 && fwd_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s3 <= 1'b0;
      cnt_addr_s3 <= {ADDR_BITS{1'b0}};
      cnt_low_s3 <= {HALF_BITS{1'b0}};
      cnt_high_s3 <= {HALF_BITS{1'b0}};
      cnt_rd_valid_q <= 1'b0;
      cnt_rd_data_q <= {WORD_BITS{1'b0}};
    end else begin
      cnt_valid_s3 <= cnt_valid_s2;
      cnt_addr_s3 <= cnt_addr_s2;
      cnt_low_s3 <= cnt_low_s2;
      cnt_high_s3 <= high_s2;
      cnt_rd_valid_q <= cnt_read_s2;
      if (cnt_read_s2) cnt_rd_data_q <= {high_s2, cnt_low_s2};
    end
  end

  // counter words
  rvr_rf_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_BITS)
  ) u_ram (
      .clk(clk),
      .we(cnt_valid_s2),
      .waddr(cnt_addr_s2),
      .wdata({high_s2, cnt_low_s2}),
      .re(1'b1),
      .raddr(sel_addr),
      .rdata(ram_rdata)
  );

endmodule
