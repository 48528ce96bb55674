// tunnel packet header fields, word 0 of every channel 64 and 65 packet
localparam integer AZD_HDR_WRITE = 63;
localparam integer AZD_HDR_ID_LO = 56;
localparam integer AZD_HDR_LEN_LO = 48;
localparam integer AZD_HDR_SIZE_LO = 45;
localparam integer AZD_HDR_BURST_LO = 43;
localparam integer AZD_HDR_LOCK = 42;
localparam integer AZD_HDR_CACHE_LO = 38;
localparam integer AZD_HDR_PROT_LO = 35;
localparam integer AZD_HDR_QOS_LO = 31;
localparam integer AZD_HDR_EPOCH_LO = 28;
localparam integer AZD_HDR_TAG_LO = 22;
localparam integer AZD_HDR_OFFSET_LO = 14;
localparam integer AZD_HDR_END = 2;
localparam integer AZD_HDR_RESP_LO = 0;

// read response word of a beat
localparam integer AZD_RSP_END = 2;
localparam integer AZD_RSP_RESP_LO = 0;

// field widths
localparam integer AZD_HDR_EPOCH_W = 3;
localparam integer AZD_HDR_GEN_W = 3;
localparam integer AZD_HDR_TAG_W = 6;
localparam integer AZD_HDR_OFFSET_W = 8;

// packet sizes in words
localparam integer AZD_PKT_REQ_WORDS = 2;
localparam integer AZD_PKT_BEAT_WORDS = 9;
localparam integer AZD_PKT_DATA_WORDS = 8;

// axi responses and burst types
localparam [1:0] AZD_RESP_OKAY = 2'b00;
localparam [1:0] AZD_RESP_EXOKAY = 2'b01;
localparam [1:0] AZD_RESP_SLVERR = 2'b10;
