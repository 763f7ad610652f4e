// Sizes derived from the RADIX and BUF_FLITS parameters of the including module

`include "rvr_radix.vh"

localparam integer BUF_ADDR_BITS = $clog2(BUF_FLITS);
localparam integer BUF_BANKS = 4;
localparam integer BANK_ADDR_BITS = BUF_ADDR_BITS - 2;
localparam integer BUF_CNT_BITS = BUF_ADDR_BITS + 1;
