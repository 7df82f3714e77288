// address and geometry
localparam YL2_ADDR_W = 48;
localparam YL2_OFFSET_W = 6;
localparam YL2_LINE_W = 42;
localparam YL2_BANKS = 4;
localparam YL2_BANK_W = 2;
localparam YL2_WAYS = 16;
localparam YL2_WAY_W = 4;
localparam YL2_BEATS = 2;
localparam YL2_DATA_W = 256;
localparam YL2_STRB_W = 32;
localparam YL2_LINE_DATA_W = 512;
localparam YL2_LINE_STRB_W = 64;

// requesters
localparam YL2_CORES = 8;
localparam YL2_CORE_W = 3;
localparam YL2_SRCS = 9;
localparam YL2_SRC_W = 4;
localparam [3:0] YL2_SRC_IO = 4'd8;

// request opcodes
localparam YL2_OPC_W = 4;
localparam [3:0] YL2_OPC_READ_SHARED = 4'd0;
localparam [3:0] YL2_OPC_READ_UNIQUE = 4'd1;
localparam [3:0] YL2_OPC_UPGRADE = 4'd2;
localparam [3:0] YL2_OPC_EVICT_CLEAN = 4'd3;
localparam [3:0] YL2_OPC_EVICT_DIRTY = 4'd4;
localparam [3:0] YL2_OPC_READ_UNCACHED = 4'd5;
localparam [3:0] YL2_OPC_WRITE_UNCACHED = 4'd6;
localparam [3:0] YL2_OPC_ATOMIC = 4'd7;
localparam [3:0] YL2_OPC_PREFETCH = 4'd8;
localparam [3:0] YL2_OPC_MAINT = 4'd9;

// atomic operations
localparam YL2_AMO_W = 4;
localparam [3:0] YL2_AMO_SWAP = 4'd0;
localparam [3:0] YL2_AMO_ADD = 4'd1;
localparam [3:0] YL2_AMO_AND = 4'd2;
localparam [3:0] YL2_AMO_OR = 4'd3;
localparam [3:0] YL2_AMO_XOR = 4'd4;
localparam [3:0] YL2_AMO_MIN = 4'd5;
localparam [3:0] YL2_AMO_MAX = 4'd6;
localparam [3:0] YL2_AMO_MINU = 4'd7;
localparam [3:0] YL2_AMO_MAXU = 4'd8;

// snoops and states
localparam YL2_SNP_INVALIDATE = 1'b0;
localparam YL2_SNP_DOWNGRADE = 1'b1;
localparam YL2_STATE_W = 2;
localparam [1:0] YL2_STATE_I = 2'd0;
localparam [1:0] YL2_STATE_S = 2'd1;
localparam [1:0] YL2_STATE_E = 2'd2;
localparam YL2_RSP_I = 1'b0;
localparam YL2_RSP_S = 1'b1;

// buffers and credits
localparam YL2_REQ_SLOTS = 4;
localparam YL2_EVICT_SLOTS = 2;
localparam YL2_SNP_SLOTS = 2;
localparam YL2_GNTD_SLOTS = 2;
localparam YL2_IO_GNTD_SLOTS = 4;
localparam YL2_GNTN_SLOTS = 4;
localparam YL2_ACK_WINDOW = 8;
localparam YL2_MSHRS = 32;
localparam YL2_MSHR_ENTRIES = 33;
localparam YL2_MSHR_W = 6;
localparam [5:0] YL2_MSHR_MAINT = 6'd32;
localparam YL2_MERGE_MAX = 4;
localparam YL2_WB_ENTRIES = 32;
localparam YL2_WB_W = 5;
localparam YL2_WR_SLOTS = 16;
localparam YL2_WR_SLOT_W = 4;
localparam YL2_MEM_ID_W = 5;

// request lane header
localparam YL2_REQ_ADDR_LSB = 0;
localparam YL2_REQ_OPC_LSB = 48;
localparam YL2_REQ_AMO_LSB = 52;
localparam YL2_REQ_SIZE64_BIT = 56;
localparam YL2_REQ_TWO_BEATS_BIT = 57;
localparam YL2_REQ_SRC_LSB = 58;
localparam YL2_REQ_HDR_W = 62;

// snoop response lane header
localparam YL2_RSP_LINE_LSB = 0;
localparam YL2_RSP_STATE_BIT = 42;
localparam YL2_RSP_DATA_BIT = 43;
localparam YL2_RSP_SRC_LSB = 44;
localparam YL2_RSP_HDR_W = 47;

// snoop lane header, targets travel beside it
localparam YL2_SNP_LINE_LSB = 0;
localparam YL2_SNP_OPC_BIT = 42;
localparam YL2_SNP_HDR_W = 43;

// grant lane header
localparam YL2_GNT_LINE_LSB = 0;
localparam YL2_GNT_OPC_LSB = 42;
localparam YL2_GNT_STATE_LSB = 46;
localparam YL2_GNT_ERROR_BIT = 48;
localparam YL2_GNT_DEST_LSB = 49;
localparam YL2_GNT_HDR_W = 53;

// directory state word, one per way
localparam YL2_DIR_RRPV_LSB = 0;
localparam YL2_DIR_DIRTY_BIT = 2;
localparam YL2_DIR_SHARERS_LSB = 3;
localparam YL2_DIR_OWNER_LSB = 11;
localparam YL2_DIR_OWNER_VALID_BIT = 14;
localparam YL2_DIR_W = 15;
localparam YL2_DIR_CHECK_W = 6;
localparam YL2_RRPV_INSERT = 2'd2;
localparam YL2_RRPV_MAX = 2'd3;

// data array words
localparam YL2_WORD_W = 32;
localparam YL2_WORD_CHECK_W = 7;
localparam YL2_WORD_CODE_W = 39;
localparam YL2_WORDS_PER_BEAT = 8;
localparam YL2_SUBBANKS = 4;

// maintenance operations
localparam YL2_MOP_W = 3;
localparam [2:0] YL2_MOP_CLEAN = 3'd1;
localparam [2:0] YL2_MOP_INVALIDATE = 3'd2;
localparam [2:0] YL2_MOP_CLEAN_INVALIDATE = 3'd3;
localparam [2:0] YL2_MOP_SCRUB = 3'd4;

// bank events, one counter each per bank
localparam YL2_EVT_N = 15;
localparam YL2_EVT_INC_W = 3;
localparam YL2_EVT_READ_HIT = 0;
localparam YL2_EVT_MISS = 1;
localparam YL2_EVT_L1_EVICT = 2;
localparam YL2_EVT_WRITEBACK = 3;
localparam YL2_EVT_SNOOP = 4;
localparam YL2_EVT_BACK_INVAL = 5;
localparam YL2_EVT_PARK = 6;
localparam YL2_EVT_PREF_ISSUED = 7;
localparam YL2_EVT_PREF_DROPPED = 8;
localparam YL2_EVT_TAG_CORR = 9;
localparam YL2_EVT_TAG_UNCORR = 10;
localparam YL2_EVT_STATE_CORR = 11;
localparam YL2_EVT_STATE_UNCORR = 12;
localparam YL2_EVT_DATA_CORR = 13;
localparam YL2_EVT_DATA_UNCORR = 14;

// error event kinds on bk_err_kind
localparam YL2_ERR_KIND_W = 4;
localparam [3:0] YL2_ERR_DATA_CORR = 4'd0;
localparam [3:0] YL2_ERR_DATA_UNCORR = 4'd1;
localparam [3:0] YL2_ERR_DIR_CORR = 4'd2;
localparam [3:0] YL2_ERR_FATAL = 4'd3;
localparam [3:0] YL2_ERR_WRITE_RESP = 4'd4;
localparam [3:0] YL2_ERR_READ_RESP = 4'd5;

// prefetcher
localparam YL2_PF_ENTRIES = 8;
localparam YL2_PF_DEGREE_W = 4;
localparam YL2_PF_THRESHOLD_W = 6;
localparam YL2_PF_DEGREE_MAX = 8;
localparam YL2_PF_QUEUE = 4;
localparam YL2_FILL_LINES = 4;
