// Single-port RAM with one access per cycle and read data registered in the RAM.
// Simulation and small arrays use a flop array. The ASAP7 build (RVR_ASAP7) tiles
// arrays over FLOP_MAX_BITS from fakeram macros in rows and columns: the high address
// bits enable one row, and the row of the last read steers the output mux. Read data
// is good only in the cycle after a read, because the macros do not hold it.
module rvr_sram_sp #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 512
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_BITS = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
`ifdef RVR_ASAP7
  localparam integer MACRO_BUILD = 1;
`else
  localparam integer MACRO_BUILD = 0;
`endif
  localparam integer USE_MACROS = (MACRO_BUILD != 0 && DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;

  generate
    if (USE_MACROS != 0) begin : g_macro

      // macro geometry: fakeram_32x46, fakeram7_128x64 or fakeram_256x64
      localparam integer MACRO_WORDS = (DEPTH <= 32) ? 32 : (DEPTH <= 128) ? 128 : 256;
      localparam integer MACRO_BITS = (DEPTH <= 32) ? 46 : 64;
      localparam integer MACRO_ADDR_BITS = $clog2(MACRO_WORDS);
      localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam integer ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_BITS = COLS * MACRO_BITS - WIDTH;

      wire [MACRO_ADDR_BITS-1:0] macro_addr;
      wire [       ROW_BITS-1:0] row;
      wire [COLS*MACRO_BITS-1:0] macro_wdata;
      wire [          WIDTH-1:0] row_rdata   [0:ROWS-1];

      // address split
      if (ROWS > 1) begin : g_rows
        reg [ROW_BITS-1:0] read_row_q;

        assign macro_addr = addr[MACRO_ADDR_BITS-1:0];
        assign row = addr[ADDR_BITS-1:MACRO_ADDR_BITS];

        // The row register has no reset, because the macros hold no valid read data
        // before the first read either.
        always @(posedge clk) begin
          if (ce && !we) read_row_q <= row;
        end

        assign rdata = row_rdata[read_row_q];
      end else begin : g_one_row
        if (ADDR_BITS < MACRO_ADDR_BITS) begin : g_extend
          assign macro_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, addr};
        end else begin : g_exact
          assign macro_addr = addr;
        end
        assign row   = 1'b0;
        assign rdata = row_rdata[0];
      end

      // unused top bits of the last column are written as zero
      assign macro_wdata[WIDTH-1:0] = wdata;
      if (PAD_BITS > 0) begin : g_pad
        assign macro_wdata[COLS*MACRO_BITS-1:WIDTH] = {PAD_BITS{1'b0}};
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW_INDEX = r;
        wire                       row_ce;
        wire [COLS*MACRO_BITS-1:0] macro_rdata;

        assign row_ce = ce && (row == ROW_INDEX);
        assign row_rdata[r] = macro_rdata[WIDTH-1:0];

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_WORDS == 32) begin : g_32x46
            fakeram_32x46 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .rd_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end else if (MACRO_WORDS == 128) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .rd_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end else begin : g_256x64
            fakeram_256x64 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .rd_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end
        end
      end

    end else begin : g_flop

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wdata;
      end

      // X after writes and idle cycles, where the macros give an old word or none, so
      // that tests show any use of stale read data
      always @(posedge clk) begin
        if (ce && !we) rdata_q <= mem[addr];
        else rdata_q <= {WIDTH{1'bx}};
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
