// Rovuma-RTR shared constants, included inside module bodies

// flit and packet
localparam integer FLIT_BITS = 512;
localparam integer VCS = 12;
localparam integer VC_BITS = 4;
localparam integer CLASSES = 4;
localparam integer LEVELS = 3;
localparam integer MAX_PKT = 9;
localparam integer LEN_BITS = 4;
localparam integer PORT_ID_BITS = 6;
localparam integer CRD_COUNT_BITS = 10;
localparam integer CRC_BITS = 32;

// header, invariant part (covered by the CRC)
localparam integer HDR_TERM_LSB = 0;
localparam integer HDR_TERM_BITS = 5;
localparam integer HDR_ROUTER_LSB = 5;
localparam integer HDR_ROUTER_BITS = 5;
localparam integer HDR_GROUP_LSB = 10;
localparam integer HDR_GROUP_BITS = 10;
localparam integer HDR_DEST_LSB = 0;
localparam integer HDR_DEST_BITS = 20;
localparam integer HDR_CLASS_LSB = 20;
localparam integer HDR_CLASS_BITS = 2;
localparam integer HDR_LEN_LSB = 22;
localparam integer HDR_INV_BITS = 32;

// header, routing word (rewritten by routers, skipped by the CRC)
localparam integer HDR_RW_LSB = 32;
localparam integer HDR_RW_BITS = 32;
localparam integer RW_PHASE_LSB = 0;
localparam integer RW_PHASE_BITS = 2;
localparam integer RW_LOCAL_BIT = 2;
localparam integer RW_NONMIN_BIT = 3;
localparam integer RW_VGROUP_LSB = 4;
localparam integer RW_VGROUP_BITS = 10;
localparam integer RW_EPOCH_BIT = 14;
localparam integer RW_HOPS_LSB = 15;
localparam integer RW_HOPS_BITS = 4;
localparam integer RW_HINT_LSB = 19;
localparam integer RW_HINT_BITS = 2;
localparam integer RW_HINT_SLOT_LSB = 21;
localparam integer RW_HINT_SLOT_BITS = 4;
localparam integer RW_FENCE_BIT = 25;
localparam integer RW_FENCE_VC_LSB = 26;
localparam integer RW_FENCE_VC_BITS = 4;

// tail flit CRC field
localparam integer TAIL_CRC_LSB = 480;

// hop phases
localparam [1:0] PHASE_SOURCE = 2'd0;
localparam [1:0] PHASE_ONE_GLOBAL = 2'd1;
localparam [1:0] PHASE_TWO_GLOBAL = 2'd2;

// pool bit on flits and credits
localparam POOL_RESERVED = 1'b0;
localparam POOL_SHARED = 1'b1;

// port roles
localparam integer ROLE_BITS = 2;
localparam [1:0] ROLE_DISABLED = 2'd0;
localparam [1:0] ROLE_TERMINAL = 2'd1;
localparam [1:0] ROLE_LOCAL = 2'd2;
localparam [1:0] ROLE_GLOBAL = 2'd3;

// class routing modes
localparam integer MODE_BITS = 2;
localparam [1:0] MODE_DETERMINISTIC = 2'd0;
localparam [1:0] MODE_MIN_ADAPTIVE = 2'd1;
localparam [1:0] MODE_UGAL = 2'd2;
localparam [1:0] MODE_VALIANT = 2'd3;

// route table banks
localparam integer BANKS = 2;
localparam integer BANK_STATE_BITS = 2;
localparam [1:0] BANK_ACTIVE = 2'd0;
localparam [1:0] BANK_STANDBY = 2'd1;
localparam [1:0] BANK_OPEN = 2'd2;

// route tables
localparam integer TBL_SEL_BITS = 2;
localparam [1:0] TBL_GROUP = 2'd0;
localparam [1:0] TBL_ROUTER = 2'd1;
localparam [1:0] TBL_TERMINAL = 2'd2;
localparam integer GROUPS = 1024;
localparam integer GROUP_IDX_BITS = 10;
localparam integer ROUTERS = 32;
localparam integer TERMINALS = 32;
localparam integer LOCAL_IDX_BITS = 5;
localparam integer CANDIDATES = 4;
localparam integer SLOT_BITS = 4;
localparam integer GLOBAL_SLOTS = 16;
localparam integer GCAND_BITS = 11;
localparam integer GCAND_PORT_LSB = 0;
localparam integer GCAND_SLOT_LSB = 6;
localparam integer GCAND_VALID_BIT = 10;
localparam integer GROUP_ENTRY_BITS = 44;
localparam integer RCAND_BITS = 7;
localparam integer RCAND_VALID_BIT = 6;
localparam integer ROUTER_ENTRY_BITS = 28;
localparam integer TERM_ENTRY_BITS = 7;
localparam integer TBL_DATA_BITS = 44;

// adaptive selection
localparam integer OCC_BITS = 2;
localparam integer OCC_VEC_BITS = CLASSES * OCC_BITS;
localparam integer COST_BITS = 3;
localparam integer BIAS_BITS = 8;
localparam integer THRESH_BITS = 9;
localparam integer OCC_LIMIT_BITS = 10;
localparam integer HINT_VEC_BITS = GLOBAL_SLOTS * RW_HINT_BITS;
localparam integer HINT_AGE_BITS = 12;
localparam integer LFSR_BITS = 11;

// events reported to statistics
localparam integer EVT_BITS = 4;
localparam [3:0] EVT_NONE = 4'd0;
localparam [3:0] EVT_DROP_CRC = 4'd1;
localparam [3:0] EVT_DROP_OVERFLOW = 4'd2;
localparam [3:0] EVT_DROP_NOROUTE = 4'd3;
localparam [3:0] EVT_DROP_MISROUTE = 4'd4;
localparam [3:0] EVT_DROP_HOPLIMIT = 4'd5;
localparam [3:0] EVT_DROP_LINKDOWN = 4'd6;
localparam [3:0] EVT_STOMP_CRC = 4'd7;
localparam [3:0] EVT_STOMP_ARRIVED = 4'd8;
localparam [3:0] EVT_STOMP_FILL = 4'd9;
localparam [3:0] EVT_FRAMING = 4'd10;
localparam [3:0] EVT_RESTAMP = 4'd11;
localparam [3:0] EVT_REROUTE = 4'd12;
localparam [3:0] EVT_DROP_DISABLED = 4'd13;
localparam [3:0] EVT_CRD_EXCESS = 4'd14;
localparam [3:0] EVT_NONMIN = 4'd15;
localparam integer EVT_CODES = 16;

// switch pools, reserved flits per column pool queue and per row pool VC
// Both credit loops are five cycles: the row loop through the input's scheduler and
// the two-cycle row allocator, and the column loop through the output port, whose
// returning credit the tile counts in the cycle it arrives.
localparam integer POOL_FLITS = 64;
localparam integer POOL_RSV = 5;
localparam integer ROW_POOL_RSV = 5;
localparam integer POOL_ADDR_BITS = 6;
localparam integer POOL_CNT_BITS = 7;

// class 0 route version
localparam integer VERSION_BITS = 8;

// allocator age classes
localparam integer AGE_BITS = 2;
