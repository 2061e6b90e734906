// =============================================================================
// nas_defs.vh : encodings shared by every unit
// =============================================================================

// -----------------------------------------------------------------------------
// Op kinds at dispatch
// -----------------------------------------------------------------------------
localparam [2:0] KIND_LOAD      = 3'd0;
localparam [2:0] KIND_STORE     = 3'd1;
localparam [2:0] KIND_LR        = 3'd2;
localparam [2:0] KIND_SC        = 3'd3;
localparam [2:0] KIND_AMO       = 3'd4;
localparam [2:0] KIND_FENCE     = 3'd5;

// -----------------------------------------------------------------------------
// Access size (log2 of bytes)
// -----------------------------------------------------------------------------
localparam [1:0] SIZE_BYTE      = 2'd0;
localparam [1:0] SIZE_HALF      = 2'd1;
localparam [1:0] SIZE_WORD      = 2'd2;
localparam [1:0] SIZE_DOUBLE    = 2'd3;

// -----------------------------------------------------------------------------
// Dispatch room per thread and queue
// -----------------------------------------------------------------------------
localparam       ROOM_W         = 2;
localparam [1:0] ROOM_NONE      = 2'd0;
localparam [1:0] ROOM_ONE       = 2'd1;
localparam [1:0] ROOM_TWO       = 2'd2;

// -----------------------------------------------------------------------------
// Trap causes (RISC-V exception codes)
// -----------------------------------------------------------------------------
localparam [3:0] CAUSE_ILLEGAL      = 4'd2;
localparam [3:0] CAUSE_LD_MISALIGN  = 4'd4;
localparam [3:0] CAUSE_LD_FAULT     = 4'd5;
localparam [3:0] CAUSE_ST_MISALIGN  = 4'd6;
localparam [3:0] CAUSE_ST_FAULT     = 4'd7;

// -----------------------------------------------------------------------------
// L1 load response
// -----------------------------------------------------------------------------
localparam [1:0] LD_RESP_HIT    = 2'd0;
localparam [1:0] LD_RESP_MISS   = 2'd1;
localparam [1:0] LD_RESP_REPLAY = 2'd2;

// -----------------------------------------------------------------------------
// L1 drain request kind and response
// -----------------------------------------------------------------------------
localparam [1:0] DRAIN_STORE    = 2'd0;
localparam [1:0] DRAIN_SC       = 2'd1;
localparam [1:0] DRAIN_UNLOCK   = 2'd2;
localparam [1:0] DR_RESP_ACK    = 2'd0;
localparam [1:0] DR_RESP_MISS   = 2'd1;
localparam [1:0] DR_RESP_RETRY  = 2'd2;

// -----------------------------------------------------------------------------
// AMO operations
// -----------------------------------------------------------------------------
localparam [3:0] AMO_SWAP       = 4'd0;
localparam [3:0] AMO_ADD        = 4'd1;
localparam [3:0] AMO_AND        = 4'd2;
localparam [3:0] AMO_OR         = 4'd3;
localparam [3:0] AMO_XOR        = 4'd4;
localparam [3:0] AMO_MIN        = 4'd5;
localparam [3:0] AMO_MAX        = 4'd6;
localparam [3:0] AMO_MINU       = 4'd7;
localparam [3:0] AMO_MAXU       = 4'd8;

// -----------------------------------------------------------------------------
// FENCE set bits
// -----------------------------------------------------------------------------
localparam FENCE_BIT_W          = 0;
localparam FENCE_BIT_R          = 1;
localparam FENCE_BIT_O          = 2;
localparam FENCE_BIT_I          = 3;

// -----------------------------------------------------------------------------
// Register map (byte offsets, 8-byte registers)
// -----------------------------------------------------------------------------
localparam [7:0] REG_CONTROL        = 8'h00;
localparam [7:0] REG_EPOCH_INTERVAL = 8'h08;
localparam [7:0] REG_EPOCH_COUNT    = 8'h10;
localparam [7:0] REG_CNT_FORWARD    = 8'h18;
localparam [7:0] REG_CNT_ORD_FLUSH  = 8'h20;
localparam [7:0] REG_CNT_COH_REPLAY = 8'h28;
localparam [7:0] REG_CNT_SQ_CMP0    = 8'h30;
localparam [7:0] REG_CNT_SQ_CMP1    = 8'h38;
localparam [7:0] REG_CNT_TRAIN      = 8'h40;
localparam [7:0] REG_CNT_TRAIN_DROP = 8'h48;

// -----------------------------------------------------------------------------
// Load pipe outcome reported to the load queue at c3
// -----------------------------------------------------------------------------
localparam [2:0] RES_BOUND      = 3'd0;
localparam [2:0] RES_MISS       = 3'd1;
localparam [2:0] RES_REPLAY     = 3'd2;
localparam [2:0] RES_WAIT_STORE = 3'd3;
localparam [2:0] RES_WAIT_DRAIN = 3'd4;
localparam [2:0] RES_TRAP       = 3'd5;

// -----------------------------------------------------------------------------
// SC and AMO sequencer states
// -----------------------------------------------------------------------------
localparam [3:0] EXEC_IDLE       = 4'd0;
localparam [3:0] EXEC_SC_SEND    = 4'd1;
localparam [3:0] EXEC_SC_WAIT    = 4'd2;
localparam [3:0] EXEC_SC_FILL    = 4'd3;
localparam [3:0] EXEC_AMO_QUIET  = 4'd4;
localparam [3:0] EXEC_AMO_REQ    = 4'd5;
localparam [3:0] EXEC_AMO_WAIT   = 4'd6;
localparam [3:0] EXEC_AMO_RESP   = 4'd7;
localparam [3:0] EXEC_AMO_FILL   = 4'd8;
localparam [3:0] EXEC_AMO_REPLAY = 4'd9;
localparam [3:0] EXEC_AMO_ALU    = 4'd10;
localparam [3:0] EXEC_AMO_UNLOCK = 4'd11;
localparam [3:0] EXEC_AMO_ACK    = 4'd12;
localparam [3:0] EXEC_REPORT     = 4'd13;
