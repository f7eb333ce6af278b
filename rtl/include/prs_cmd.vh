// Field positions of the sequencer's job record and tile command.

// JOB RECORD (one per job slot, stable while the slot is busy)
localparam integer PRS_JI_BATCH    = 0;    // 4 bits, 1..8
localparam integer PRS_JI_N        = 4;    // 17 bits, 1..65536
localparam integer PRS_JI_K        = 21;   // 16 bits, 128..32768
localparam integer PRS_JI_PACK     = 37;   // 2 bits
localparam integer PRS_JI_SMODE    = 39;   // 2 bits
localparam integer PRS_JI_FLAGS    = 41;   // 4 bits
localparam integer PRS_JI_W_ADDR   = 45;   // 40 bits
localparam integer PRS_JI_W_LEN    = 85;   // 32 bits
localparam integer PRS_JI_X_ADDR   = 117;  // 40 bits
localparam integer PRS_JI_X_STRIDE = 157;  // 32 bits
localparam integer PRS_JI_Y_ADDR   = 189;  // 40 bits
localparam integer PRS_JI_Y_STRIDE = 229;  // 32 bits
localparam integer PRS_JI_TAG      = 261;  // 32 bits
localparam integer PRS_JI_INDEX    = 293;  // 16 bits, ring index
localparam integer PRS_JI_W        = 309;

// TILE COMMAND (one per row block and K slice)
localparam integer PRS_TC_SLOT      = 0;   // 1 bit, job slot
localparam integer PRS_TC_RB        = 1;   // 8 bits, row block
localparam integer PRS_TC_ROWS      = 9;   // 9 bits, 1..256
localparam integer PRS_TC_SLICE     = 18;  // 7 bits, slice index
localparam integer PRS_TC_K0        = 25;  // 15 bits, 384 * slice
localparam integer PRS_TC_KW        = 40;  // 9 bits, 1..384
localparam integer PRS_TC_GROUPS    = 49;  // 7 bits, ceil(kw / 4)
localparam integer PRS_TC_PACKED    = 56;  // 1 bit, groups <= 32
localparam integer PRS_TC_LROWS     = 57;  // 9 bits, lane rows
localparam integer PRS_TC_PACK      = 66;  // 2 bits, packing
localparam integer PRS_TC_SMODE     = 68;  // 2 bits
localparam integer PRS_TC_BATCH     = 70;  // 4 bits
localparam integer PRS_TC_RB_FIRST  = 74;  // first slice of the row block
localparam integer PRS_TC_RB_LAST   = 75;  // last slice of the row block
localparam integer PRS_TC_JOB_FIRST = 76;  // first tile of the job
localparam integer PRS_TC_JOB_LAST  = 77;  // last tile of the job
localparam integer PRS_TC_MS_BEATS  = 78;  // 5 bits, scale beats
localparam integer PRS_TC_MO_BEATS  = 83;  // 4 bits, offset beats
localparam integer PRS_TC_MR_BEATS  = 87;  // 6 bits, residual beats
localparam integer PRS_TC_WT_BEATS  = 93;  // 9 bits, weight beats
localparam integer PRS_TC_W         = 102;
