// Register file with one write and one read port and read data registered in the RAM.
// Simulation and small arrays use a flop array. The ASAP7 build (RVR_ASAP7) tiles
// arrays over FLOP_MAX_BITS from fakeregfile macros in rows and columns, with the
// write row and the read row decoded separately from the high address bits. Read data
// is good only in the cycle after a read, and a read of the word written at the same
// edge returns no defined data, because the macro views promise neither.
module rvr_rf_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 512
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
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

      // macro geometry: fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64
      localparam integer MACRO_WORDS = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam integer MACRO_BITS = (DEPTH <= 32) ? 46 : 64;
      localparam integer MACRO_ADDR_BITS = $clog2(MACRO_WORDS);
      localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam integer ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_BITS = COLS * MACRO_BITS - WIDTH;

      wire [MACRO_ADDR_BITS-1:0] macro_waddr;
      wire [MACRO_ADDR_BITS-1:0] macro_raddr;
      wire [       ROW_BITS-1:0] write_row;
      wire [       ROW_BITS-1:0] read_row;
      wire [COLS*MACRO_BITS-1:0] macro_wdata;
      wire [COLS*MACRO_BITS-1:0] macro_wmask;
      wire [          WIDTH-1:0] row_rdata   [0:ROWS-1];

      // address split
      if (ROWS > 1) begin : g_rows
        reg [ROW_BITS-1:0] read_row_q;

        assign macro_waddr = waddr[MACRO_ADDR_BITS-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_BITS-1:0];
        assign write_row = waddr[ADDR_BITS-1:MACRO_ADDR_BITS];
        assign read_row = raddr[ADDR_BITS-1:MACRO_ADDR_BITS];

        // The row register has no reset, because the macros hold no valid read data
        // before the first read either.
        always @(posedge clk) begin
          if (re) read_row_q <= read_row;
        end

        assign rdata = row_rdata[read_row_q];
      end else begin : g_one_row
        if (ADDR_BITS < MACRO_ADDR_BITS) begin : g_extend
          assign macro_waddr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, waddr};
          assign macro_raddr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, raddr};
        end else begin : g_exact
          assign macro_waddr = waddr;
          assign macro_raddr = raddr;
        end
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
        assign rdata     = row_rdata[0];
      end

      // whole words only, unused top bits of the last column written as zero
      assign macro_wmask = {(COLS * MACRO_BITS) {1'b1}};
      assign macro_wdata[WIDTH-1:0] = wdata;
      if (PAD_BITS > 0) begin : g_pad
        assign macro_wdata[COLS*MACRO_BITS-1:WIDTH] = {PAD_BITS{1'b0}};
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW_INDEX = r;
        wire                       row_we;
        wire                       row_re;
        wire [COLS*MACRO_BITS-1:0] macro_rdata;

        assign row_we = we && (write_row == ROW_INDEX);
        assign row_re = re && (read_row == ROW_INDEX);
        assign row_rdata[r] = macro_rdata[WIDTH-1:0];

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_WORDS == 32) begin : g_32x46
            fakeregfile_32x46 u_rf (
                .wclk(clk),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .wmask_in(macro_wmask[c*MACRO_BITS+:MACRO_BITS]),
                .rclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end else if (MACRO_WORDS == 64) begin : g_64x64
            fakeregfile_64x64 u_rf (
                .wclk(clk),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .wmask_in(macro_wmask[c*MACRO_BITS+:MACRO_BITS]),
                .rclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_rf (
                .wclk(clk),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(macro_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .wmask_in(macro_wmask[c*MACRO_BITS+:MACRO_BITS]),
                .rclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[c*MACRO_BITS+:MACRO_BITS])
            );
          end
        end
      end

    end else begin : g_flop

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
      end

      // X where the macros give no defined data, so that tests show any use of it
      always @(posedge clk) begin
        if (re && !(we && waddr == raddr)) rdata_q <= mem[raddr];
        else rdata_q <= {WIDTH{1'bx}};
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
