// AXI4-Lite register offsets and fields of Perseus-NPU.

localparam [11:0] PRS_REG_ID           = 12'h000;
localparam [11:0] PRS_REG_VERSION      = 12'h004;
localparam [11:0] PRS_REG_BUILD        = 12'h008;
localparam [11:0] PRS_REG_CTRL         = 12'h010;
localparam [11:0] PRS_REG_STATUS       = 12'h014;
localparam [11:0] PRS_REG_RING_BASE_LO = 12'h020;
localparam [11:0] PRS_REG_RING_BASE_HI = 12'h024;
localparam [11:0] PRS_REG_RING_SIZE    = 12'h028;
localparam [11:0] PRS_REG_RING_HEAD    = 12'h02C;
localparam [11:0] PRS_REG_RING_TAIL    = 12'h030;
localparam [11:0] PRS_REG_RING_DONE    = 12'h034;
localparam [11:0] PRS_REG_IRQ_STATUS   = 12'h040;
localparam [11:0] PRS_REG_IRQ_ENABLE   = 12'h044;
localparam [11:0] PRS_REG_ERR_CODE     = 12'h050;
localparam [11:0] PRS_REG_ERR_LOC_LO   = 12'h054;
localparam [11:0] PRS_REG_ERR_LOC_HI   = 12'h058;
localparam [11:0] PRS_REG_ERR_JOB      = 12'h05C;

localparam [31:0] PRS_ID_VALUE      = 32'h5052_5331;  // "PRS1"
localparam [31:0] PRS_VERSION_VALUE = 32'h0001_0000;

localparam integer PRS_CTRL_ENABLE  = 0;
localparam integer PRS_CTRL_RESUME  = 1;
localparam integer PRS_STATUS_BUSY  = 0;
localparam integer PRS_STATUS_HALTED = 1;
localparam integer PRS_IRQ_DONE     = 0;
localparam integer PRS_IRQ_ERROR    = 1;
