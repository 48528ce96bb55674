// block framing, bit 66 first on the wire
localparam integer AZD_FRM_INV_BIT = 66;
localparam integer AZD_FRM_HI = 65;
localparam integer AZD_FRM_LO = 64;
localparam [1:0] AZD_FRM_DATA = 2'b01;
localparam [1:0] AZD_FRM_CTRL = 2'b10;

// framing control words, bit 63 clear, type in [63:58]
localparam integer AZD_FTYPE_HI = 63;
localparam integer AZD_FTYPE_LO = 58;
localparam [5:0] AZD_FTYPE_SYNC = 6'b011110;
localparam [5:0] AZD_FTYPE_SCRAM = 6'b001010;
localparam [5:0] AZD_FTYPE_SKIP = 6'b000111;
localparam [5:0] AZD_FTYPE_DIAG = 6'b011001;
localparam [57:0] AZD_SYNC_BODY = 58'h2F6_A35C_D4E1_9B07;
localparam [57:0] AZD_SKIP_BODY = 58'h21E_1E1E_1E1E_1E1E;
localparam [63:0] AZD_SYNC_WORD = {AZD_FTYPE_SYNC, AZD_SYNC_BODY};
localparam [63:0] AZD_SKIP_WORD = {AZD_FTYPE_SKIP, AZD_SKIP_BODY};

// metaframe
localparam integer AZD_MF_LEN_W = 14;
localparam integer AZD_MF_LEN_DEFAULT = 2048;
localparam integer AZD_MF_LEN_MIN = 64;
localparam integer AZD_MF_LEN_MAX = 8192;
localparam integer AZD_MF_POS_SYNC = 0;
localparam integer AZD_MF_POS_SCRAM = 1;
localparam integer AZD_MF_POS_SKIP = 2;
localparam integer AZD_MF_FRAMING_WORDS = 4;

// scrambler x^58 + x^39 + 1, seed per lane is base ^ (lane << 50)
localparam integer AZD_SCR_W = 58;
localparam [57:0] AZD_SCR_SEED_BASE = 58'h0DE_AD5E_ED12_3457;
localparam integer AZD_SCR_SEED_LANE_SHIFT = 50;

// disparity
localparam integer AZD_DISP_BOUND = 96;
localparam integer AZD_DISP_W = 9;

// block lock and metaframe lock
localparam integer AZD_BLK_LOCK_GOOD = 64;
localparam integer AZD_BLK_UNLOCK_WINDOW = 64;
localparam integer AZD_BLK_UNLOCK_BAD = 16;
localparam integer AZD_MF_LOCK_SYNCS = 4;
localparam integer AZD_MF_UNLOCK_MISSES = 4;
localparam integer AZD_SCR_BAD_METAFRAMES = 3;

// diagnostic word body [57:32], crc32 in [31:0]
localparam integer AZD_DIAG_HEALTH_HI = 57;
localparam integer AZD_DIAG_HEALTH_LO = 42;
localparam integer AZD_DIAG_STATE_HI = 41;
localparam integer AZD_DIAG_STATE_LO = 40;
localparam integer AZD_DIAG_MAP_REQ = 39;
localparam integer AZD_DIAG_MAP_ECHO = 38;
localparam integer AZD_DIAG_EPOCH_HI = 37;
localparam integer AZD_DIAG_EPOCH_LO = 35;
localparam integer AZD_DIAG_PEER_EPOCH_HI = 34;
localparam integer AZD_DIAG_PEER_EPOCH_LO = 32;
localparam integer AZD_DIAG_FIELDS_W = 26;
localparam integer AZD_EPOCH_W = 3;
localparam [1:0] AZD_LSTATE_DOWN = 2'd0;
localparam [1:0] AZD_LSTATE_ALIGNED = 2'd1;
localparam [1:0] AZD_LSTATE_UP = 2'd2;
localparam [1:0] AZD_LSTATE_RETRAIN = 2'd3;

// crc32c over each metaframe on a lane
localparam [31:0] AZD_CRC32_POLY = 32'h1EDC_6F41;
localparam [31:0] AZD_CRC32_INIT = 32'hFFFF_FFFF;

// crc24 over burst and idle control words and the data before them
localparam [23:0] AZD_CRC24_POLY = 24'h328B63;
localparam [23:0] AZD_CRC24_INIT = 24'hFFFFFF;

// house control words, bit 63 set
localparam integer AZD_CW_KIND_HI = 63;
localparam integer AZD_CW_KIND_LO = 61;
localparam [2:0] AZD_CW_BURST = 3'b110;
localparam [2:0] AZD_CW_BURST_SOP = 3'b111;
localparam [2:0] AZD_CW_IDLE = 3'b100;
localparam [2:0] AZD_CW_LINK = 3'b101;
localparam integer AZD_CW_SOP = 61;
localparam integer AZD_CW_EOPF_HI = 60;
localparam integer AZD_CW_EOPF_LO = 57;
localparam integer AZD_CW_RSTCAL = 56;
localparam integer AZD_CW_CAL_HI = 55;
localparam integer AZD_CW_CAL_LO = 40;
localparam integer AZD_CW_CHAN_HI = 39;
localparam integer AZD_CW_CHAN_LO = 32;
localparam integer AZD_CW_SEQ_HI = 39;
localparam integer AZD_CW_SEQ_LO = 32;
localparam integer AZD_CW_ACK_HI = 31;
localparam integer AZD_CW_ACK_LO = 24;
localparam integer AZD_CW_REQID_HI = 31;
localparam integer AZD_CW_REQID_LO = 24;
localparam integer AZD_CW_CRC_HI = 23;
localparam integer AZD_CW_CRC_LO = 0;
localparam integer AZD_CW_LTYPE_HI = 60;
localparam integer AZD_CW_LTYPE_LO = 57;

// eop_format
localparam [3:0] AZD_EOPF_NONE = 4'b0000;
localparam [3:0] AZD_EOPF_ERR = 4'b0001;
localparam integer AZD_EOPF_EOP = 3;

// link control types
localparam [3:0] AZD_LTYPE_IDLE = 4'h1;
localparam [3:0] AZD_LTYPE_RETRY_REQ = 4'h2;
localparam [3:0] AZD_LTYPE_REPLAY_START = 4'h3;
localparam [3:0] AZD_LTYPE_SEQ_SYNC = 4'h4;

// burst parameters in 8-byte words
localparam integer AZD_BURST_FIELD_W = 6;
localparam integer AZD_BURST_MAX_DEFAULT = 32;
localparam integer AZD_BURST_SHORT_DEFAULT = 8;
localparam integer AZD_BURST_MIN_DEFAULT = 8;
