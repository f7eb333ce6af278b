// Shared widths, codes and field positions of Perseus-NPU.

// GEOMETRY
localparam integer PRS_BEAT_W       = 512;  // AXI data width
localparam integer PRS_BEAT_BYTES   = 64;
localparam integer PRS_TILE_ROWS    = 256;  // rows per row block
localparam integer PRS_SLICE_K      = 384;  // elements per K slice
localparam integer PRS_SLICE_GROUPS = 96;   // groups of four per slice
localparam integer PRS_THIRD_GROUPS = 32;   // groups per lane third
localparam integer PRS_GROUP_W      = 8;    // four trits, two bits each
localparam integer PRS_LROW_W       = PRS_SLICE_GROUPS * PRS_GROUP_W;  // 768
localparam integer PRS_MAX_BATCH    = 8;
localparam integer PRS_SPAD_BYTES   = 65536;

// TRIT ENCODING INSIDE THE ENGINE
localparam [1:0] PRS_TRIT_ZERO = 2'b00;
localparam [1:0] PRS_TRIT_POS  = 2'b01;
localparam [1:0] PRS_TRIT_NEG  = 2'b11;

// TABLES
localparam integer PRS_TBL_ENTRIES = 41;   // entry 0 is the constant zero
localparam integer PRS_TBL_VAL_W   = 10;   // |entry| <= 4 * 127
localparam integer PRS_TBL_DATA_W  = 40 * PRS_TBL_VAL_W;  // entries 1..40
localparam integer PRS_THIRD_SUM_W = 15;   // 32 lookups
localparam integer PRS_ROW_SUM_W   = 23;   // K = 32,768

// ACCUMULATORS
localparam integer PRS_ACC_W_D     = 32;   // build D integer
localparam integer PRS_ACC_W_R     = 40;   // build R, 9 fraction bits
localparam integer PRS_ACC_FRAC_R  = 9;

// CORRECTION (BUILD R)
localparam integer PRS_OFS_FRAC      = 6;    // offset fraction bits
localparam integer PRS_RES_ENTRIES   = 4;    // residuals per row and slice
localparam integer PRS_RES_INDEX_W   = 9;
localparam integer PRS_QS_CHUNK_W    = 256;  // q values of 32 elements
localparam integer PRS_QS_CHUNKS     = 12;   // chunks of a 384-element slice

// PACKINGS
localparam [1:0] PRS_PACK_2BIT = 2'd0;
localparam [1:0] PRS_PACK_5T   = 2'd1;
localparam [1:0] PRS_PACK_3OF4 = 2'd2;
localparam integer PRS_GPB_2BIT = 64;      // groups per beat
localparam integer PRS_GPB_5T   = 80;
localparam integer PRS_GPB_3OF4 = 96;

// SCALE GRANULARITY
localparam [1:0] PRS_SCALE_TENSOR = 2'd0;
localparam [1:0] PRS_SCALE_ROW    = 2'd1;
localparam [1:0] PRS_SCALE_GROUP  = 2'd2;

// DESCRIPTOR FLAGS
localparam integer PRS_FLAG_IRQ       = 0;
localparam integer PRS_FLAG_FENCE     = 1;
localparam integer PRS_FLAG_AFFINE    = 2;
localparam integer PRS_FLAG_RESIDUALS = 3;

// DESCRIPTOR BYTE OFFSETS
localparam [5:0] PRS_DESC_BATCH    = 6'h00;
localparam [5:0] PRS_DESC_PACKING  = 6'h01;
localparam [5:0] PRS_DESC_SCALE    = 6'h02;
localparam [5:0] PRS_DESC_FLAGS    = 6'h03;
localparam [5:0] PRS_DESC_N        = 6'h04;
localparam [5:0] PRS_DESC_K        = 6'h08;
localparam [5:0] PRS_DESC_TAG      = 6'h0C;
localparam [5:0] PRS_DESC_W_ADDR   = 6'h10;
localparam [5:0] PRS_DESC_W_LEN    = 6'h18;
localparam [5:0] PRS_DESC_RSVD0    = 6'h1C;
localparam [5:0] PRS_DESC_X_ADDR   = 6'h20;
localparam [5:0] PRS_DESC_X_STRIDE = 6'h28;
localparam [5:0] PRS_DESC_Y_STRIDE = 6'h2C;
localparam [5:0] PRS_DESC_Y_ADDR   = 6'h30;
localparam [5:0] PRS_DESC_RSVD1    = 6'h38;

// ERROR CODES
localparam [7:0] PRS_ERR_NONE         = 8'h00;
localparam [7:0] PRS_ERR_DESC_READ    = 8'h01;
localparam [7:0] PRS_ERR_BATCH        = 8'h02;
localparam [7:0] PRS_ERR_N            = 8'h03;
localparam [7:0] PRS_ERR_K            = 8'h04;
localparam [7:0] PRS_ERR_BK           = 8'h05;
localparam [7:0] PRS_ERR_PACKING      = 8'h06;
localparam [7:0] PRS_ERR_SCALE        = 8'h07;
localparam [7:0] PRS_ERR_FLAGS        = 8'h08;
localparam [7:0] PRS_ERR_W_ADDR       = 8'h09;
localparam [7:0] PRS_ERR_W_LEN        = 8'h0A;
localparam [7:0] PRS_ERR_X_ADDR       = 8'h0B;
localparam [7:0] PRS_ERR_X_STRIDE     = 8'h0C;
localparam [7:0] PRS_ERR_Y_ADDR       = 8'h0D;
localparam [7:0] PRS_ERR_Y_STRIDE     = 8'h0E;
localparam [7:0] PRS_ERR_RESERVED     = 8'h0F;
localparam [7:0] PRS_ERR_X_READ       = 8'h10;
localparam [7:0] PRS_ERR_X_NONFINITE  = 8'h11;
localparam [7:0] PRS_ERR_W_READ       = 8'h20;
localparam [7:0] PRS_ERR_W_CODE       = 8'h21;
localparam [7:0] PRS_ERR_W_SHORT      = 8'h22;
localparam [7:0] PRS_ERR_W_LONG       = 8'h23;
localparam [7:0] PRS_ERR_W_SCALE      = 8'h24;
localparam [7:0] PRS_ERR_W_RES_INDEX  = 8'h25;
localparam [7:0] PRS_ERR_W_RES_NAN    = 8'h26;
localparam [7:0] PRS_ERR_Y_WRITE      = 8'h30;
localparam [7:0] PRS_ERR_REC_WRITE    = 8'h31;

// AXI
localparam [1:0] PRS_RESP_OKAY   = 2'b00;
localparam [1:0] PRS_RESP_SLVERR = 2'b10;
localparam [1:0] PRS_RESP_DECERR = 2'b11;
localparam [1:0] PRS_BURST_INCR  = 2'b01;
localparam [2:0] PRS_SIZE_64B    = 3'd6;
localparam integer PRS_WF_BURST_BEATS = 16;  // 1 KiB
localparam integer PRS_WF_FLIGHT      = 16;  // bursts in flight
localparam integer PRS_WF_SLOTS       = 32;  // reorder slots of one burst each
localparam integer PRS_WF_IDS         = 4;
localparam [0:0] PRS_DID_SEQ = 1'b0;         // m_axi_d ID of descriptors and records
localparam [0:0] PRS_DID_ACT = 1'b1;         // m_axi_d read ID of activations
localparam [0:0] PRS_DID_DQ  = 1'b1;         // m_axi_d write ID of outputs

// INTERNAL FLOW CONTROL
localparam integer PRS_DQ_CREDITS   = 16;    // span bundles in flight to dequantize
localparam integer PRS_TC_FIFO      = 8;     // tile commands queued per consumer
