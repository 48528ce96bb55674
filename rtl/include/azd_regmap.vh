// identification
localparam [11:0] AZD_REG_ID = 12'h000;
localparam [11:0] AZD_REG_BUILD = 12'h004;
localparam [31:0] AZD_ID_VALUE = 32'h415A_4432;

// control and configuration
localparam [11:0] AZD_REG_CTRL = 12'h008;
localparam [11:0] AZD_REG_BURST = 12'h00C;
localparam [11:0] AZD_REG_METAFRAME = 12'h010;
localparam [11:0] AZD_REG_RETRY = 12'h014;
localparam [11:0] AZD_REG_RETRY_TIMEOUT = 12'h018;
localparam [11:0] AZD_REG_ACK_TIMEOUT = 12'h01C;
localparam [11:0] AZD_REG_POOL_THRESH = 12'h020;
localparam [11:0] AZD_REG_SHARE_LIMIT = 12'h024;
localparam [11:0] AZD_REG_PROTO_THRESH = 12'h028;
localparam [11:0] AZD_REG_CAL_TIMEOUT = 12'h02C;

// status and interrupt
localparam [11:0] AZD_REG_LINK_STATUS = 12'h040;
localparam [11:0] AZD_REG_LANE_STATUS = 12'h044;
localparam [11:0] AZD_REG_LANE_LOCK = 12'h048;
localparam [11:0] AZD_REG_POOL_STATUS = 12'h04C;
localparam [11:0] AZD_REG_XON_STATUS0 = 12'h050;
localparam [11:0] AZD_REG_XON_STATUS1 = 12'h054;
localparam [11:0] AZD_REG_XON_STATUS2 = 12'h058;
localparam [11:0] AZD_REG_INT_STATUS = 12'h060;
localparam [11:0] AZD_REG_INT_ENABLE = 12'h064;

// counters, 32-bit saturating, a write of any value clears one
localparam [11:0] AZD_REG_CNT_BASE = 12'h100;
localparam integer AZD_CNT_CRC24 = 0;
localparam integer AZD_CNT_FRAMING = 1;
localparam integer AZD_CNT_UNKNOWN = 2;
localparam integer AZD_CNT_SEQ_GAP = 3;
localparam integer AZD_CNT_REPLAY = 4;
localparam integer AZD_CNT_ACK_TIMEOUT = 5;
localparam integer AZD_CNT_RETRAIN = 6;
localparam integer AZD_CNT_POOL_GUARD = 7;
localparam integer AZD_CNT_BLOCK_LOCK_LOSS = 8;
localparam integer AZD_CNT_MF_LOCK_LOSS = 9;
localparam integer AZD_CNT_SCRAM_BAD = 10;
localparam integer AZD_CNT_CRC32 = 11;
localparam integer AZD_CNT_ALIGN_LOSS = 12;
localparam integer AZD_CNT_PHY_LOCK_LOSS = 13;
localparam integer AZD_CNT_CAL_TIMEOUT = 14;
localparam integer AZD_CNT_PEER_RESET = 15;
localparam integer AZD_CNT_DEGRADE = 16;
localparam integer AZD_CNT_OOB_CRC4 = 17;
localparam integer AZD_CNT_SKIP_DROP = 18;
localparam integer AZD_CNT_RX_PKTS = 19;
localparam integer AZD_CNT_TX_PKTS = 20;
localparam integer AZD_CNT_ERR_PKTS = 21;
localparam integer AZD_COUNTERS = 22;

// increment width of every counter, so that FRAMING can add one block per lane in a cycle
localparam integer AZD_CNT_INC_W = 5;

// channel quantum table, one word per channel, 0x400 + 4 * channel
localparam [11:0] AZD_REG_QUANTUM_BASE = 12'h400;

// ctrl fields
localparam integer AZD_CTRL_LINK_EN = 0;
localparam integer AZD_CTRL_RETRAIN = 1;
localparam integer AZD_CTRL_BURST_MIN_EN = 2;

// burst fields, in 8-byte words
localparam integer AZD_BURST_MAX_LO = 0;
localparam integer AZD_BURST_SHORT_LO = 8;
localparam integer AZD_BURST_MIN_LO = 16;

// interrupt sources
localparam integer AZD_INT_LINK_DOWN = 0;
localparam integer AZD_INT_LINK_UP = 1;
localparam integer AZD_INT_DEGRADE = 2;
localparam integer AZD_INT_RETRAIN = 3;
localparam integer AZD_INT_PEER_RESET = 4;
localparam integer AZD_INT_LINK_FAIL = 5;
localparam integer AZD_INT_COUNTER = 6;
localparam integer AZD_INT_SOURCES = 7;

// build fields
localparam integer AZD_BUILD_C2C_BIT = 0;
localparam integer AZD_BUILD_LANES_LO = 8;

// threshold fields
localparam integer AZD_POOL_XOFF_LO = 0;
localparam integer AZD_POOL_XON_LO = 16;
localparam integer AZD_PROTO_XOFF_LO = 0;
localparam integer AZD_PROTO_XON_LO = 16;

// reset values per build
localparam integer AZD_POOL_XOFF_D2D = 284;
localparam integer AZD_POOL_XON_D2D = 256;
localparam integer AZD_POOL_XOFF_C2C = 315;
localparam integer AZD_POOL_XON_C2C = 256;
localparam integer AZD_PROTO_XOFF_D2D = 4064;
localparam integer AZD_PROTO_XON_D2D = 3584;
localparam integer AZD_CAL_TIMEOUT_D2D = 64;
localparam integer AZD_CAL_TIMEOUT_C2C = 288;
localparam integer AZD_RETRY_TIMEOUT_DEFAULT = 512;
localparam integer AZD_ACK_TIMEOUT_DEFAULT = 1024;
localparam integer AZD_SHARE_LIMIT_DEFAULT = 24;
localparam integer AZD_MF_LEN_REG_MIN = 72;
localparam integer AZD_QUANTUM_DEFAULT = 256;

// link status fields
localparam integer AZD_LS_STATE_LO = 0;
localparam integer AZD_LS_PEER_STATE_LO = 2;
localparam integer AZD_LS_TX_MAP8 = 4;
localparam integer AZD_LS_RX_MAP8 = 5;
localparam integer AZD_LS_LINK_FAIL = 6;
localparam integer AZD_LS_EPOCH_LO = 8;
localparam integer AZD_LS_PEER_EPOCH_LO = 12;
localparam integer AZD_LS_ATTEMPTS_LO = 16;

// lane status and lock fields
localparam integer AZD_LANE_HEALTH_LO = 0;
localparam integer AZD_LANE_PEER_HEALTH_LO = 16;
localparam integer AZD_LANE_BLOCK_LO = 0;
localparam integer AZD_LANE_MF_LO = 16;

// pool status fields
localparam integer AZD_POOL0_LO = 0;
localparam integer AZD_POOL1_LO = 16;
