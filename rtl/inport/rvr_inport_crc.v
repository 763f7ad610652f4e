// CRC-32 steps over one flit: all 64 bytes, or the 60 bytes in front of a tail's CRC.
module rvr_inport_crc (
    crc_state,
    crc_data,
    crc_next_64,
    crc_next_60
);

  `include "rvr_defs.vh"
  `include "rvr_crc32_tab.vh"

  localparam integer TAIL_DATA_BITS = TAIL_CRC_LSB;

  input wire [CRC_BITS-1:0] crc_state;
  input wire [FLIT_BITS-1:0] crc_data;
  output wire [CRC_BITS-1:0] crc_next_64;
  output wire [CRC_BITS-1:0] crc_next_60;

  genvar i;
  generate
    for (i = 0; i < CRC_BITS; i = i + 1) begin : g_bit
      assign crc_next_64[i] = ^(crc_state & CRC_STATE_64[i*CRC_BITS+:CRC_BITS]) ^
          ^(crc_data & CRC_DATA_64[i*FLIT_BITS+:FLIT_BITS]);
      assign crc_next_60[i] = ^(crc_state & CRC_STATE_60[i*CRC_BITS+:CRC_BITS]) ^
          ^(crc_data[TAIL_DATA_BITS-1:0] & CRC_DATA_60[i*TAIL_DATA_BITS+:TAIL_DATA_BITS]);
    end
  endgenerate

endmodule
