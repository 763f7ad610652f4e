// Register map, byte offsets on the AXI4-Lite port (sw/rvr_regs.h mirrors it)

localparam integer AXI_ADDR_BITS = 16;
localparam integer AXI_DATA_BITS = 32;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;

// global registers
localparam [15:0] REG_ID = 16'h0000;
localparam [15:0] REG_BUILD = 16'h0004;
localparam [15:0] REG_OWN_ID = 16'h0008;
localparam [15:0] REG_HOP_LIMIT = 16'h000C;
localparam [15:0] REG_QUIESCE_BOUND = 16'h0010;
localparam [15:0] REG_CLASS_MODE = 16'h0014;
localparam [15:0] REG_CLASS_BIAS = 16'h0018;
localparam [15:0] REG_IRQ_STATUS = 16'h0020;
localparam [15:0] REG_IRQ_ENABLE = 16'h0024;
localparam [15:0] REG_ROUTE_VERSION = 16'h0028;
localparam [15:0] REG_STATS_CTRL = 16'h002C;
localparam [15:0] REG_BANK_CMD = 16'h0030;
localparam [15:0] REG_BANK_STATUS = 16'h0034;
localparam [15:0] REG_TBL_ADDR = 16'h0038;
localparam [15:0] REG_TBL_DATA0 = 16'h003C;
localparam [15:0] REG_TBL_DATA1 = 16'h0040;
localparam [15:0] REG_TBL_CMD = 16'h0044;
localparam [15:0] REG_ERR_CAPTURE = 16'h0048;
localparam [15:0] REG_LINK_EVENT0 = 16'h0050;
localparam [15:0] REG_LINK_EVENT1 = 16'h0054;
localparam [15:0] REG_CRD_EXCESS0 = 16'h0058;
localparam [15:0] REG_CRD_EXCESS1 = 16'h005C;

// reconfiguration registers
localparam [15:0] REG_RCF_CMD = 16'h0080;
localparam [15:0] REG_RCF_PORTS0 = 16'h0084;
localparam [15:0] REG_RCF_PORTS1 = 16'h0088;
localparam [15:0] REG_RCF_STATUS = 16'h008C;
localparam [15:0] REG_EPOCH_SEEN = 16'h0090;
localparam [15:0] REG_RCF_DONE0 = 16'h0094;
localparam [15:0] REG_RCF_DONE1 = 16'h0098;
localparam [15:0] REG_ROLE_STATUS = 16'h009C;
localparam [15:0] REG_ROLE_TIMEOUT = 16'h00A0;
localparam [15:0] REG_EPOCH_PRESENT = 16'h00A4;
// adaptive selection
localparam [15:0] REG_HINT_CFG = 16'h0060;
localparam [15:0] REG_OCC_THRESH = 16'h0064;

// event totals, 64 bits each, low word first
localparam [15:0] REG_EVT_BASE = 16'h0100;
localparam integer REG_EVT_STRIDE = 8;

// per-port blocks
localparam [15:0] REG_PORT_BASE = 16'h1000;
localparam integer REG_PORT_STRIDE = 32;
localparam [4:0] PREG_CFG = 5'h00;
localparam [4:0] PREG_RSV_VC = 5'h04;
localparam [4:0] PREG_VC_MAP0 = 5'h08;
localparam [4:0] PREG_VC_MAP1 = 5'h0C;
localparam [4:0] PREG_STATUS = 5'h10;
localparam [4:0] PREG_RCF = 5'h14;
localparam [4:0] PREG_DS_POOL = 5'h18;

// per-port statistics blocks, one 64-bit counter every 8 bytes
localparam [15:0] REG_CNT_BASE = 16'h4000;
localparam integer REG_CNT_STRIDE = 256;
localparam integer CNT_PKT_IN = 'h80;
localparam integer CNT_FLIT_IN = 'h88;
localparam integer CNT_PKT_OUT = 'h90;
localparam integer CNT_FLIT_OUT = 'h98;

// register fields
localparam [31:0] ID_VALUE = 32'h5256_5231;
localparam integer OWN_GROUP_LSB = 0;
localparam integer OWN_ROUTER_LSB = 16;
localparam [3:0] HOP_LIMIT_RESET = 4'd5;
localparam integer QUIESCE_BITS = 9;
localparam [8:0] QUIESCE_RESET = 9'd256;
localparam integer CFG_ROLE_LSB = 0;
localparam integer CFG_ENABLE_BIT = 4;
localparam integer CFG_LINK_EN_BIT = 5;
localparam integer CFG_SLOT_LSB = 8;
localparam integer IRQ_ERR_OVERFLOW = 0;
localparam integer IRQ_ERR_FRAMING = 1;
localparam integer IRQ_LINK_CHANGE = 2;
localparam integer IRQ_RECONFIG_ABORT = 3;
localparam integer IRQ_RECONFIG_DONE = 4;
localparam integer IRQ_CRD_EXCESS = 5;
localparam integer IRQ_ROLE_DONE = 6;
localparam integer IRQ_ROLE_ABORT = 7;
localparam integer IRQ_PEER_MISS = 8;
localparam integer IRQ_BITS = 9;
localparam [1:0] BANK_CMD_OPEN = 2'd1;
localparam [1:0] BANK_CMD_CLOSE = 2'd2;
localparam [1:0] BANK_CMD_COMMIT = 2'd3;
localparam integer BANK_CMD_BANK_BIT = 4;
localparam [1:0] TBL_CMD_WRITE = 2'd1;
localparam [1:0] TBL_CMD_READ = 2'd2;
localparam integer TBL_ADDR_SEL_LSB = 16;
localparam integer TBL_ADDR_BANK_BIT = 20;
localparam integer BUILD_RADIX_LSB = 0;
localparam integer BUILD_BUF_LSB = 8;
localparam integer BUILD_VCS_LSB = 20;
localparam integer STATS_CLEAR_BIT = 0;
localparam integer STATS_CLEAR_ALL_BIT = 1;
localparam integer STATS_CLEAR_PORT_BIT = 2;
localparam integer STATS_PORT_LSB = 16;
localparam integer BANK_STATUS_ACTIVE_BIT = 4;
localparam integer BANK_STATUS_INIT_BIT = 8;
localparam integer ERR_PORT_LSB = 0;
localparam integer ERR_CODE_LSB = 8;
localparam integer ERR_VALID_BIT = 31;
localparam [11:0] RSV_VC_RESET = 12'hFFF;
localparam [47:0] VC_MAP_RESET = 48'hBA98_7654_3210;
localparam integer PSTATUS_LINK_UP_BIT = 0;
localparam integer PSTATUS_USABLE_BIT = 1;
localparam integer PSTATUS_LINK_EN_BIT = 2;
localparam integer PSTATUS_ROLE_PEND_BIT = 3;
localparam integer PSTATUS_EMPTY_LSB = 16;
localparam integer DS_SHARED_LSB = 0;
localparam integer DS_SHARED_BITS = 10;
localparam integer DS_RSV_LSB = 16;
localparam [9:0] DS_SHARED_RESET = 10'd404;

// reconfiguration fields and status codes
localparam [1:0] RCF_CMD_REMAP = 2'd1;
localparam integer RCF_CMD_ENTRY_LSB = 8;
localparam integer RCF_CMD_VC_LSB = 16;
localparam integer RCF_STATUS_BUSY_BIT = 0;
localparam integer RCF_STATUS_CODE_LSB = 4;
localparam integer RCF_STATUS_PORT_LSB = 8;
localparam integer RCF_CODE_BITS = 4;
localparam [3:0] RCF_CODE_NONE = 4'd0;
localparam [3:0] RCF_CODE_DONE = 4'd1;
localparam [3:0] RCF_CODE_ABORT = 4'd2;
localparam [3:0] RCF_CODE_BUSY = 4'd3;
localparam [3:0] RCF_CODE_BAD_ARG = 4'd4;
localparam [3:0] RCF_CODE_LEVEL = 4'd5;
localparam [3:0] RCF_CODE_PEER = 4'd6;
localparam [3:0] RCF_CODE_FENCE = 4'd7;
localparam integer PRCF_FENCE_LSB = 0;
localparam integer PRCF_IDLE_BIT = 3;
localparam integer PRCF_FENCE_VC_LSB = 4;
localparam integer PRCF_SEEN_LSB = 16;
localparam integer PRCF_PEER_MISS_BIT = 28;
localparam integer PRCF_PEER_NONE_BIT = 29;
localparam integer QUIESCE_MAX = 256;
localparam integer RCF_GAP = 16;

// role change
localparam integer ROLE_STATUS_BUSY_BIT = 0;
localparam integer ROLE_STATUS_CODE_LSB = 4;
localparam integer ROLE_STATUS_PORT_LSB = 8;
localparam integer ROLE_STATUS_ROLE_LSB = 16;
localparam [3:0] ROLE_CODE_NONE = 4'd0;
localparam [3:0] ROLE_CODE_DONE = 4'd1;
localparam [3:0] ROLE_CODE_ABORT = 4'd2;
localparam [3:0] ROLE_CODE_BUSY = 4'd3;
localparam integer ROLE_TIMEOUT_BITS = 24;
localparam [23:0] ROLE_TIMEOUT_RESET = 24'h01_0000;
localparam [23:0] ROLE_TIMEOUT_MIN = 24'd32;
localparam integer ROLE_SETTLE = 12;
localparam integer HINT_AGE_LSB = 0;
localparam integer HINT_SEND_BIT = 16;
localparam [11:0] HINT_AGE_RESET = 12'd1024;
localparam integer OCC_T1_LSB = 0;
localparam integer OCC_T2_LSB = 10;
localparam integer OCC_T3_LSB = 20;
