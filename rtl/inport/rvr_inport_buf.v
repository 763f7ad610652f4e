// Input buffer: four single-port SRAM banks with a free list each, and the per-slot
// sideband that chains the flits of a packet. A write goes to the emptiest bank that
// the read register is not reading this cycle. Only when three banks are full must
// the write take the last one, and the read side then keeps off that bank or holds
// its read. The buffer also keeps a copy of one header flit, which lets a header at
// an idle input skip the SRAM read. The sideband has two lookup ports, one for the
// list that was granted and one for a list that has just taken a new head.
module rvr_inport_buf #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    ing_valid_s1,
    ing_wr_valid,
    ing_wr_data,
    ing_wr_tail,
    ing_wr_stomp,
    ing_wr_crcbad,
    ing_wr_cut,
    ing_wr_link,
    ing_wr_link_sb,
    ing_wr_prev,
    buf_wr_slot,
    buf_force_valid,
    buf_force_bank,
    buf_keep_off,
    lst_rd_valid,
    lst_rd_slot,
    lst_rd_hold,
    buf_rd_data,
    buf_copy_hit,
    buf_copy_data,
    lst_free_valid,
    lst_free_slot,
    ing_cut_sb,
    ing_cut_slot,
    lst_lk_slot,
    buf_lk_next,
    buf_lk_nextv,
    buf_lk_tail,
    buf_lk_stomp,
    buf_lk_crcbad,
    buf_lk_cut,
    lst_lk_head_slot,
    buf_lk_head_next,
    buf_lk_head_nextv,
    buf_lk_head_tail,
    buf_lk_head_stomp,
    buf_lk_head_crcbad,
    buf_lk_head_cut
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"

  localparam integer BANK_DEPTH = BUF_FLITS / BUF_BANKS;
  localparam integer BANK_BITS = 2;
  localparam integer BANK_CNT_BITS = BANK_ADDR_BITS + 1;
  localparam [BANK_CNT_BITS-1:0] BANK_FULL_FREE = BANK_DEPTH[BANK_CNT_BITS-1:0];

  input wire clk;
  input wire rst_n;

  // write side
  input wire ing_valid_s1;
  input wire ing_wr_valid;
  input wire [FLIT_BITS-1:0] ing_wr_data;
  input wire ing_wr_tail;
  input wire ing_wr_stomp;
  input wire ing_wr_crcbad;
  input wire ing_wr_cut;
  input wire ing_wr_link;
  input wire ing_wr_link_sb;
  input wire [BUF_ADDR_BITS-1:0] ing_wr_prev;
  output wire [BUF_ADDR_BITS-1:0] buf_wr_slot;
  output wire buf_force_valid;
  output wire [BANK_BITS-1:0] buf_force_bank;
  output wire [BUF_BANKS-1:0] buf_keep_off;

  // read side
  input wire lst_rd_valid;
  input wire [BUF_ADDR_BITS-1:0] lst_rd_slot;
  input wire lst_rd_hold;
  output wire [FLIT_BITS-1:0] buf_rd_data;
  output wire buf_copy_hit;
  output wire [FLIT_BITS-1:0] buf_copy_data;
  input wire lst_free_valid;
  input wire [BUF_ADDR_BITS-1:0] lst_free_slot;

  // cut marks
  input wire [VCS-1:0] ing_cut_sb;
  input wire [VCS*BUF_ADDR_BITS-1:0] ing_cut_slot;

  // sideband lookup
  input wire [BUF_ADDR_BITS-1:0] lst_lk_slot;
  output wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  output wire buf_lk_nextv;
  output wire buf_lk_tail;
  output wire buf_lk_stomp;
  output wire buf_lk_crcbad;
  output wire buf_lk_cut;
  input wire [BUF_ADDR_BITS-1:0] lst_lk_head_slot;
  output wire [BUF_ADDR_BITS-1:0] buf_lk_head_next;
  output wire buf_lk_head_nextv;
  output wire buf_lk_head_tail;
  output wire buf_lk_head_stomp;
  output wire buf_lk_head_crcbad;
  output wire buf_lk_head_cut;

  // free lists, one ring per bank holding the free slot indexes

  reg [BANK_ADDR_BITS-1:0] fl_ring_q[0:BUF_BANKS-1][0:BANK_DEPTH-1];
  reg [BANK_ADDR_BITS-1:0] fl_head_q[0:BUF_BANKS-1];
  reg [BANK_ADDR_BITS-1:0] fl_tail_q[0:BUF_BANKS-1];
  reg [BANK_CNT_BITS-1:0] fl_count_q[0:BUF_BANKS-1];
  reg [BUF_BANKS-1:0] fl_open_q;
  reg [BUF_BANKS-1:0] fl_low_q;
  reg wr_seen_q;

  // bank choice
  reg [BUF_BANKS-1:0] buf_nonfull;
  reg [2:0] buf_nonfull_count;
  reg [BANK_BITS-1:0] buf_last_nonfull;
  reg [BANK_BITS-1:0] buf_best_all;
  reg [BANK_BITS-1:0] buf_best_excl[0:BUF_BANKS-1];
  integer b;
  integer b_1;
  integer b_2;
  integer r;

  always @(*) begin
    buf_nonfull_count = 3'd0;
    buf_last_nonfull  = {BANK_BITS{1'b0}};
    for (b = 0; b < BUF_BANKS; b = b + 1) begin
      buf_nonfull[b] = fl_open_q[b];
      buf_nonfull_count = buf_nonfull_count + {2'b00, buf_nonfull[b]};
      if (buf_nonfull[b]) buf_last_nonfull = b[BANK_BITS-1:0];
    end
  end

  // emptiest bank, lowest index on a tie
  always @(*) begin
    buf_best_all = {BANK_BITS{1'b0}};
    for (b_1 = 1; b_1 < BUF_BANKS; b_1 = b_1 + 1) begin
      if (fl_count_q[b_1] > fl_count_q[buf_best_all]) buf_best_all = b_1[BANK_BITS-1:0];
    end
    for (r = 0; r < BUF_BANKS; r = r + 1) begin
      buf_best_excl[r] = (r == 0) ? 2'd1 : 2'd0;
      for (b_1 = 0; b_1 < BUF_BANKS; b_1 = b_1 + 1) begin
        if (b_1 != r && fl_count_q[b_1] > fl_count_q[buf_best_excl[r]]) begin
          buf_best_excl[r] = b_1[BANK_BITS-1:0];
        end
      end
    end
  end

  wire buf_forced = (buf_nonfull_count == 3'd1);
  wire [BANK_BITS-1:0] buf_rd_bank = lst_rd_slot[BUF_ADDR_BITS-1-:BANK_BITS];
  wire [BANK_BITS-1:0] buf_wr_bank = buf_forced ? buf_last_nonfull :
      lst_rd_valid ? buf_best_excl[buf_rd_bank] : buf_best_all;

  // Each bank's next free index is read from its ring ahead of the bank choice, which
  // then only selects among four, and the sideband write enables are decoded per bank
  // for the same reason.
  reg [BANK_ADDR_BITS-1:0] fl_next_index[0:BUF_BANKS-1];
  reg [BUF_FLITS-1:0] sb_wr_hit;
  integer n;
  integer h;

  always @(*) begin
    for (n = 0; n < BUF_BANKS; n = n + 1) fl_next_index[n] = fl_ring_q[n][fl_head_q[n]];
    for (h = 0; h < BUF_FLITS; h = h + 1) begin
      sb_wr_hit[h] = ing_wr_valid && buf_wr_bank == h[BUF_ADDR_BITS-1-:BANK_BITS] &&
          fl_next_index[h[BUF_ADDR_BITS-1-:BANK_BITS]] == h[BANK_ADDR_BITS-1:0];
    end
  end

  wire [BANK_ADDR_BITS-1:0] buf_wr_index = fl_next_index[buf_wr_bank];

  assign buf_force_valid = ing_valid_s1 && buf_forced;
  assign buf_force_bank = buf_last_nonfull;
  assign buf_wr_slot = {buf_wr_bank, buf_wr_index};

  // free list update, not while the read register holds its flit
  wire buf_free = lst_free_valid && !lst_rd_hold;
  wire [BANK_BITS-1:0] buf_free_bank = lst_free_slot[BUF_ADDR_BITS-1-:BANK_BITS];
  wire [BANK_ADDR_BITS-1:0] buf_free_index = lst_free_slot[BANK_ADDR_BITS-1:0];
  integer i;

  // A bank's open flag is registered from its count and this cycle's write and free,
  // so the forced bank that list requests keep off starts from flops. The count can
  // reach zero only from one, by a write without a free.
  reg [BUF_BANKS-1:0] fl_open_next;
  reg [BUF_BANKS-1:0] fl_take;
  reg [BUF_BANKS-1:0] fl_give;
  reg [BANK_CNT_BITS-1:0] fl_count_next[0:BUF_BANKS-1];
  integer o;

  always @(*) begin
    for (o = 0; o < BUF_BANKS; o = o + 1) begin
      fl_take[o] = ing_wr_valid && buf_wr_bank == o[BANK_BITS-1:0];
      fl_give[o] = buf_free && buf_free_bank == o[BANK_BITS-1:0];
      fl_count_next[o] = fl_count_q[o] + {{BANK_ADDR_BITS{1'b0}}, fl_give[o]} -
          {{BANK_ADDR_BITS{1'b0}}, fl_take[o]};
      if (fl_count_q[o] == {BANK_CNT_BITS{1'b0}}) begin
        fl_open_next[o] = fl_give[o];
      end else if (fl_count_q[o] == {{(BANK_CNT_BITS - 1) {1'b0}}, 1'b1}) begin
        fl_open_next[o] = !fl_take[o] || fl_give[o];
      end else begin
        fl_open_next[o] = 1'b1;
      end
    end
  end

  // Keep-off of a bank for the lists, from flops. A write landed last cycle and the
  // other three banks have at most one free slot each, so the bank may be the only
  // open one when the read of a flit picked now is issued. With any other bank at two
  // free slots or more that cannot happen, because one write takes one slot a cycle.
  integer o_1;
  genvar k;
  generate
    for (k = 0; k < BUF_BANKS; k = k + 1) begin : g_keep
      localparam [BUF_BANKS-1:0] SELF = 1 << k;
      assign buf_keep_off[k] = wr_seen_q && &(fl_low_q | SELF);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_low_q  <= {BUF_BANKS{1'b0}};
      wr_seen_q <= 1'b0;
    end else begin
      wr_seen_q <= ing_wr_valid;
      for (o_1 = 0; o_1 < BUF_BANKS; o_1 = o_1 + 1) begin
        fl_low_q[o_1] <= (fl_count_next[o_1] <= {{(BANK_CNT_BITS - 1) {1'b0}}, 1'b1});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b_2 = 0; b_2 < BUF_BANKS; b_2 = b_2 + 1) begin
        fl_head_q[b_2]  <= {BANK_ADDR_BITS{1'b0}};
        fl_tail_q[b_2]  <= {BANK_ADDR_BITS{1'b0}};
        fl_count_q[b_2] <= BANK_FULL_FREE;
        fl_open_q[b_2]  <= 1'b1;
        for (i = 0; i < BANK_DEPTH; i = i + 1) begin
          fl_ring_q[b_2][i] <= i[BANK_ADDR_BITS-1:0];
        end
      end
    end else begin
      fl_open_q <= fl_open_next;
      for (b_2 = 0; b_2 < BUF_BANKS; b_2 = b_2 + 1) begin
        if (ing_wr_valid && buf_wr_bank == b_2[BANK_BITS-1:0]) begin
          fl_head_q[b_2] <= fl_head_q[b_2] + 1'b1;
        end
        if (fl_give[b_2]) begin
          fl_tail_q[b_2] <= fl_tail_q[b_2] + 1'b1;
          fl_ring_q[b_2][fl_tail_q[b_2]] <= buf_free_index;
        end
        fl_count_q[b_2] <= fl_count_next[b_2];
      end
    end
  end

  // SRAM banks
  // The address selects with the bank's read flag, which comes from the read register
  // and the hold, so neither the arbiter nor the write's bank choice reaches it. A bank
  // that is read is never written in the same cycle.

  wire [FLIT_BITS-1:0] buf_bank_rdata[0:BUF_BANKS-1];
  reg  [BANK_BITS-1:0] buf_rd_bank_q;

  genvar g;
  generate
    for (g = 0; g < BUF_BANKS; g = g + 1) begin : g_bank
      wire bank_write = ing_wr_valid && (buf_wr_bank == g);
      wire bank_read = lst_rd_valid && (buf_rd_bank == g);

      rvr_sram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(FLIT_BITS)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_read ? lst_rd_slot[BANK_ADDR_BITS-1:0] : fl_next_index[g]),
          .wdata(ing_wr_data),
          .rdata(buf_bank_rdata[g])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_bank_q <= {BANK_BITS{1'b0}};
    end else if (lst_rd_valid) begin
      buf_rd_bank_q <= buf_rd_bank;
    end
  end

  assign buf_rd_data = buf_bank_rdata[buf_rd_bank_q];

  // header copy
  // The copy is taken only while it is empty and dropped when its slot is freed, so
  // while it is valid its slot holds exactly this header.
  reg hdr_copy_valid_q;
  reg [BUF_ADDR_BITS-1:0] hdr_copy_slot_q;
  reg [FLIT_BITS-1:0] hdr_copy_data_q;

  wire copy_free = buf_free && lst_free_slot == hdr_copy_slot_q;
  wire copy_load = ing_wr_valid && !ing_wr_link && (!hdr_copy_valid_q || copy_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_copy_valid_q <= 1'b0;
    end else if (copy_load) begin
      hdr_copy_valid_q <= 1'b1;
    end else if (copy_free) begin
      hdr_copy_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (copy_load) begin
      hdr_copy_slot_q <= buf_wr_slot;
      hdr_copy_data_q <= ing_wr_data;
    end
  end

  assign buf_copy_hit  = hdr_copy_valid_q && hdr_copy_slot_q == lst_rd_slot;
  assign buf_copy_data = hdr_copy_data_q;

  // Slot sideband is written when the slot is written and read only for written
  // slots, so it has no reset. The next pointers are one flat vector so that
  // synthesis keeps them in flops instead of inferring a memory over its limit.
  reg [BUF_FLITS*BUF_ADDR_BITS-1:0] sb_next_q;
  reg [BUF_FLITS-1:0] sb_nextv_q;
  reg [BUF_FLITS-1:0] sb_tail_q;
  reg [BUF_FLITS-1:0] sb_stomp_q;
  reg [BUF_FLITS-1:0] sb_crcbad_q;
  reg [BUF_FLITS-1:0] sb_cut_q;
  integer v;

  integer w;

  always @(posedge clk) begin
    for (w = 0; w < BUF_FLITS; w = w + 1) begin
      if (sb_wr_hit[w]) begin
        sb_nextv_q[w]  <= 1'b0;
        sb_tail_q[w]   <= ing_wr_tail;
        sb_stomp_q[w]  <= ing_wr_stomp;
        sb_crcbad_q[w] <= ing_wr_crcbad;
        sb_cut_q[w]    <= ing_wr_cut;
      end
    end
    if (ing_wr_valid && ing_wr_link_sb) begin
      sb_next_q[ing_wr_prev*BUF_ADDR_BITS+:BUF_ADDR_BITS] <= buf_wr_slot;
      sb_nextv_q[ing_wr_prev] <= 1'b1;
    end
    for (v = 0; v < VCS; v = v + 1) begin
      if (ing_cut_sb[v]) sb_cut_q[ing_cut_slot[v*BUF_ADDR_BITS+:BUF_ADDR_BITS]] <= 1'b1;
    end
  end

  assign buf_lk_next = sb_next_q[lst_lk_slot*BUF_ADDR_BITS+:BUF_ADDR_BITS];
  assign buf_lk_nextv = sb_nextv_q[lst_lk_slot];
  assign buf_lk_tail = sb_tail_q[lst_lk_slot];
  assign buf_lk_stomp = sb_stomp_q[lst_lk_slot];
  assign buf_lk_crcbad = sb_crcbad_q[lst_lk_slot];
  assign buf_lk_cut = sb_cut_q[lst_lk_slot];

  assign buf_lk_head_next = sb_next_q[lst_lk_head_slot*BUF_ADDR_BITS+:BUF_ADDR_BITS];
  assign buf_lk_head_nextv = sb_nextv_q[lst_lk_head_slot];
  assign buf_lk_head_tail = sb_tail_q[lst_lk_head_slot];
  assign buf_lk_head_stomp = sb_stomp_q[lst_lk_head_slot];
  assign buf_lk_head_crcbad = sb_crcbad_q[lst_lk_head_slot];
  assign buf_lk_head_cut = sb_cut_q[lst_lk_head_slot];

endmodule
