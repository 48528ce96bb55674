// datapath geometry
localparam integer AZD_WORD_W = 64;
localparam integer AZD_BEAT_WORDS = 4;
localparam integer AZD_BEAT_W = AZD_WORD_W * AZD_BEAT_WORDS;
localparam integer AZD_POS_W = 2;
localparam integer AZD_BLOCK_W = 67;
localparam integer AZD_LANES_D2D = 16;
localparam integer AZD_LANES_C2C = 8;
localparam integer AZD_LANES_MAX = 16;
localparam integer AZD_LANE_ID_W = 4;

// build selector
localparam integer AZD_BUILD_D2D = 0;
localparam integer AZD_BUILD_C2C = 1;

// channels
localparam integer AZD_PKT_CHANNELS = 64;
localparam integer AZD_SLICES = 2;
localparam integer AZD_SLICE_CHANNELS = 32;
localparam integer AZD_TDEST_W = 5;
localparam integer AZD_CH_W = 7;
localparam integer AZD_CH_AXI_REQ = 64;
localparam integer AZD_CH_AXI_RSP = 65;
localparam integer AZD_CH_MSG = 66;
localparam integer AZD_CHANNELS = 67;

// stream ports
localparam integer AZD_AXIS_DATA_W = 1024;
localparam integer AZD_AXIS_KEEP_W = 128;

// axi4 tunnel
localparam integer AZD_AXI_ID_W = 6;
localparam integer AZD_AXI_ADDR_W = 48;
localparam integer AZD_AXI_DATA_W = 512;
localparam integer AZD_AXI_STRB_W = 64;
localparam integer AZD_AXI_LEN_W = 8;
localparam integer AZD_AXI_MAX_OUTSTANDING = 32;

// doorbell
localparam integer AZD_DB_W = 64;
localparam integer AZD_MSG_DEPTH = 512;
// headroom of 12 + 12 + 255 + 20 beats holds for every unacknowledged limit, one message a beat
localparam integer AZD_MSG_HEADROOM = 299;
localparam integer AZD_MSG_XOFF = AZD_MSG_DEPTH - AZD_MSG_HEADROOM - 1;
localparam integer AZD_MSG_XON = 160;

// apb
localparam integer AZD_APB_ADDR_W = 12;
localparam integer AZD_APB_DATA_W = 32;

// retry
localparam integer AZD_SEQ_W = 4;
localparam integer AZD_REPLAY_DEPTH = 16;
localparam integer AZD_UNACK_LIMIT_DEFAULT = 184;
localparam integer AZD_RETRY_ATTEMPTS_MAX = 8;

// memories
localparam integer AZD_TXQ_CH_ROWS = 16;
localparam integer AZD_POOL_ROWS = 8;
localparam integer AZD_POOL_ROW_W = 3;
localparam integer AZD_DESKEW_DEPTH = 64;
localparam integer AZD_DESKEW_MAX_SKEW = 32;

// flow control
localparam integer AZD_CAL_ENTRIES = 80;
localparam integer AZD_CAL_PER_WORD = 16;
localparam integer AZD_CAL_WORDS = 5;
localparam integer AZD_OOB_CAL_ENTRIES = 64;
