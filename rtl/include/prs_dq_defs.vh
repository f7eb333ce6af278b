// Widths and latencies shared by the dequantize units.

// INTERNAL FLOAT
localparam integer PRS_DQ_SIG_W = 24;  // significand with its leading one
localparam integer PRS_DQ_EXP_W = 12;
localparam integer PRS_DQ_FP_W  = 1 + PRS_DQ_EXP_W + PRS_DQ_SIG_W;  // 37

// GROUP SUM
// Same sign and exponent as the internal float, with a wider significand.
localparam integer PRS_DQ_SUM_SIG_W = 61;
localparam integer PRS_DQ_SUM_W     = 1 + PRS_DQ_EXP_W + PRS_DQ_SUM_SIG_W;  // 74

// PAIR STORE
localparam integer PRS_DQ_PAIR_W      = PRS_DQ_SUM_W;  // one row's group sum
localparam integer PRS_DQ_PAIR_ROWS   = 8;
localparam integer PRS_DQ_PAIR_WORD_W = PRS_DQ_PAIR_ROWS * PRS_DQ_PAIR_W;  // 592

// OUTPUT BUFFER
localparam integer PRS_DQ_BF16_W    = 16;
localparam integer PRS_DQ_OBUF_ROWS = 16;
localparam integer PRS_DQ_OBUF_W    = PRS_DQ_OBUF_ROWS * PRS_DQ_BF16_W;  // half a beat

// LATENCIES
// A returning span meets its row's sum only if the step latency the issue
// stage waits equals the chain's, so both are derived from these.
localparam integer PRS_DQ_IMUL_LAT = 4;
localparam integer PRS_DQ_WADD_LAT = 8;
localparam integer PRS_DQ_STEP_LAT = PRS_DQ_WADD_LAT;
