// Packet descriptor of the input port: header word, route result and pool

localparam integer DESC_HDR_LSB = 0;
localparam integer DESC_HDR_BITS = 64;
localparam integer DESC_PORT_LSB = 64;
localparam integer DESC_LEVEL_LSB = 70;
localparam integer DESC_LEVEL_BITS = 2;
localparam integer DESC_RW_LSB = 72;
localparam integer DESC_VERSION_LSB = 104;
localparam integer DESC_DROP_BIT = 112;
localparam integer DESC_REASON_LSB = 113;
localparam integer DESC_POOL_BIT = 117;
localparam integer DESC_BITS = 118;

// event counts per code in one cycle
localparam integer EVT_INC_BITS = 4;
