// Packet descriptor of the input port: header word, route result, pool and the
// class 0 order fields

localparam integer DESC_HDR_LSB = 0;
localparam integer DESC_HDR_BITS = 64;
localparam integer DESC_PORT_LSB = 64;
localparam integer DESC_LEVEL_LSB = 70;
localparam integer DESC_LEVEL_BITS = 2;
localparam integer DESC_RW_LSB = 72;
localparam integer DESC_TAG_LSB = 104;
localparam integer DESC_DROP_BIT = 116;
localparam integer DESC_REASON_LSB = 117;
localparam integer DESC_POOL_BIT = 121;
localparam integer DESC_FENCE_BIT = 122;
localparam integer DESC_TARGET_LSB = 123;
localparam integer DESC_SESSION_BIT = 187;
localparam integer DESC_SESSION_LSB = 188;
localparam integer DESC_BITS = 191;

// Class 0 segment tag, and the arrival and leave counts of the remap fence. The
// counts are 64 bits so that the fence compare cannot wrap while a packet waits.
localparam integer SEG_BITS = 12;
localparam integer FENCE_CNT_BITS = 64;

// link sessions of the class 0 session fence: pending targets and session numbers
localparam integer SESSIONS = 4;
localparam integer SESSION_BITS = 3;
localparam integer SESSION_CNT_BITS = 14;

// event counts per code in one cycle
localparam integer EVT_INC_BITS = 4;
