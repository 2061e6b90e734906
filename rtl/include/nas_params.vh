// =============================================================================
// nas_params.vh : sizes and widths shared by every unit
// =============================================================================

// -----------------------------------------------------------------------------
// Threads
// -----------------------------------------------------------------------------
localparam NAS_THREADS      = 2;
localparam TID_W            = 1;

// -----------------------------------------------------------------------------
// Load queue
// -----------------------------------------------------------------------------
localparam LQ_ENTRIES       = 64;
localparam LQ_IDX_W         = 6;
localparam LQ_MIN           = 16;
localparam LQ_POOL          = 32;
localparam LQ_CNT_W         = 7;

// -----------------------------------------------------------------------------
// Store queue
// -----------------------------------------------------------------------------
localparam SQ_ENTRIES       = 48;
localparam SQ_IDX_W         = 6;
localparam SQ_MIN           = 12;
localparam SQ_POOL          = 24;
localparam SQ_CNT_W         = 6;

// -----------------------------------------------------------------------------
// Contention for the shared pools
// -----------------------------------------------------------------------------
localparam CONTEND_CYCLES   = 128;
localparam CONTEND_W        = 7;

// -----------------------------------------------------------------------------
// Per-thread age tags (index and wrap bit)
// -----------------------------------------------------------------------------
localparam TAG_IDX_W        = 6;
localparam TAG_W            = 7;
localparam TAG_SPAN         = 64;

// -----------------------------------------------------------------------------
// Predictor
// -----------------------------------------------------------------------------
localparam VEC_W            = 36;
localparam DIST_W           = 6;
localparam PRED_ENTRIES     = 1024;
localparam PRED_IDX_W       = 10;
localparam PRED_WORD_W      = 37;
localparam PRED_RAM_DEPTH   = 2048;
localparam PRED_RAM_ADDR_W  = 11;
localparam PRED_RAM_W       = 39;

// -----------------------------------------------------------------------------
// Addresses and data
// -----------------------------------------------------------------------------
localparam PC_W             = 64;
localparam VA_W             = 64;
localparam IMM_W            = 12;
localparam PA_W             = 56;
localparam WORD_OFS_W       = 3;
localparam WORD_ADDR_W      = 53;
localparam LINE_OFS_W       = 6;
localparam LINE_ADDR_W      = 50;
localparam DATA_W           = 64;
localparam MASK_W           = 8;
localparam MSHR_W           = 4;

// -----------------------------------------------------------------------------
// Core interfaces
// -----------------------------------------------------------------------------
localparam ROB_TAG_W        = 8;
localparam DISP_SLOTS       = 2;
localparam LD_PIPES         = 2;
localparam KIND_W           = 3;
localparam SIZE_W           = 2;
localparam CAUSE_W          = 4;
localparam AMO_OP_W         = 4;
localparam FENCE_W          = 4;
localparam L1_STATUS_W      = 2;
localparam DRAIN_KIND_W     = 2;
localparam RES_KIND_W       = 3;
localparam EPOCH_CNT_W      = 32;
localparam REG_ADDR_W       = 8;
localparam REG_DATA_W       = 64;

// -----------------------------------------------------------------------------
// Ordering checker and filter
// -----------------------------------------------------------------------------
localparam SEARCH_AHEAD     = 12;
localparam PSEARCH_DONE_LAT = 5;
localparam FILTER_BUCKETS   = 128;
localparam FILTER_IDX_W     = 7;
localparam FILTER_CNT_W     = 6;
localparam FILTER_DEC_W     = 4;
localparam REPLAY_DELAY     = 3;
localparam REPLAY_CNT_W     = 2;

// -----------------------------------------------------------------------------
// Store index table
// -----------------------------------------------------------------------------
localparam SIT_BUCKETS      = 32;
localparam SIT_IDX_W        = 5;
localparam SIT_WAYS         = 4;

// partial word tag, a fold of the word address from bit SIT_PTAG_LSB up
localparam SIT_PTAG_W       = 16;
localparam SIT_PTAG_LSB     = 5;

// -----------------------------------------------------------------------------
// Atomics and fences
// -----------------------------------------------------------------------------
localparam FENCE_TRACKERS   = 2;
localparam HOLD_SEQ_W       = 7;
localparam EXEC_STATE_W     = 4;
