// =============================================================================
// nas_dc_params.vh : L1 data cache sizes, encodings and bounds
// =============================================================================

// -----------------------------------------------------------------------------
// Addresses
// -----------------------------------------------------------------------------
localparam DC_PA_W            = 56;
localparam DC_LINE_W          = 50;
localparam DC_TAG_W           = 44;
localparam DC_SET_W           = 6;
localparam DC_SETS            = 64;
localparam DC_LINE_LSB        = 6;
localparam DC_TAG_LSB         = 12;

// -----------------------------------------------------------------------------
// Ways, threads, ports
// -----------------------------------------------------------------------------
localparam DC_WAYS            = 8;
localparam DC_WAY_W           = 3;
localparam DC_PLRU_W          = 7;
localparam DC_THREADS         = 2;
localparam DC_TID_W           = 1;
localparam DC_LD_PORTS        = 2;

// -----------------------------------------------------------------------------
// Data path and banks
// -----------------------------------------------------------------------------
localparam DC_WORD_W          = 64;
localparam DC_MASK_W          = 8;
localparam DC_BANKS           = 4;
localparam DC_BANK_W          = 2;
localparam DC_ROWS            = 256;
localparam DC_ROW_W           = 8;
localparam DC_ROW_BITS        = 256;
localparam DC_ROW_BYTES       = 32;
localparam DC_ROW_WORDS       = 4;
localparam DC_WORD_SEL_W      = 2;
localparam DC_LINE_BITS       = 512;

// -----------------------------------------------------------------------------
// Tag arrays: two macros per copy, four 64-bit way slots a row
// -----------------------------------------------------------------------------
localparam DC_TAG_COPIES      = 3;
localparam DC_TAG_RAMS        = 2;
localparam DC_TAG_RAM_ROWS    = 64;
localparam DC_TAG_RAM_BITS    = 256;
localparam DC_TAG_SLOT_W      = 64;
localparam DC_WAYS_PER_RAM    = 4;

// -----------------------------------------------------------------------------
// Queues and buffers
// -----------------------------------------------------------------------------
localparam DC_MSHRS           = 8;
localparam DC_MSHR_W          = 3;
localparam DC_MSHR_PORT_W     = 4;
localparam DC_WB_ENTRIES      = 2;
localparam DC_WB_W            = 1;
localparam DC_WQ_ENTRIES      = 4;
localparam DC_WQ_CNT_W        = 3;
localparam DC_PRBQ_ENTRIES    = 2;
localparam DC_SINK_W          = 4;
localparam DC_BEAT_BITS       = 256;

// -----------------------------------------------------------------------------
// Core-side encodings (the LSU's interface)
// -----------------------------------------------------------------------------
localparam       DC_STATUS_W     = 2;
localparam [1:0] DC_ST_HIT       = 2'd0;
localparam [1:0] DC_ST_MISS      = 2'd1;
localparam [1:0] DC_ST_REPLAY    = 2'd2;
localparam       DC_KIND_W       = 2;
localparam [1:0] DC_KIND_STORE   = 2'd0;
localparam [1:0] DC_KIND_SC      = 2'd1;
localparam [1:0] DC_KIND_UNLOCK  = 2'd2;

// -----------------------------------------------------------------------------
// Link encodings
// -----------------------------------------------------------------------------
localparam       DC_GROW_W       = 2;
localparam [1:0] DC_GROW_NTOS    = 2'd0;
localparam [1:0] DC_GROW_NTOU    = 2'd1;
localparam [1:0] DC_GROW_STOU    = 2'd2;
localparam       DC_CAP_TOS      = 1'b0;
localparam       DC_CAP_TON      = 1'b1;
localparam       DC_C_PROBEACK   = 1'b0;
localparam       DC_C_RELEASE    = 1'b1;
localparam       DC_D_GRANT      = 1'b0;
localparam       DC_D_RELEASEACK = 1'b1;
localparam       DC_PERM_W       = 2;
localparam [1:0] DC_PERM_N       = 2'd0;
localparam [1:0] DC_PERM_S       = 2'd1;
localparam [1:0] DC_PERM_U       = 2'd2;

// -----------------------------------------------------------------------------
// Fixed bounds
// -----------------------------------------------------------------------------
// Cycles a write-queue head waits before it takes its bank ahead of loads
localparam DC_WQ_WAIT_MAX     = 8;
// Bank refusals in a row of one load port before the write queue yields
localparam DC_LD_BANK_MAX     = 4;
// Cycles that probes of a line wait after a fill for a store, SC or lock
localparam DC_PROBE_HOLD      = 32;
localparam DC_HOLD_CNT_W      = 6;

// -----------------------------------------------------------------------------
// Replay and retry causes (observation nets)
// -----------------------------------------------------------------------------
localparam       DC_CAUSE_W         = 4;
localparam [3:0] DC_CAUSE_NONE      = 4'd0;
localparam [3:0] DC_CAUSE_TAG_WRITE = 4'd1;
localparam [3:0] DC_CAUSE_BANK      = 4'd2;
localparam [3:0] DC_CAUSE_WQ_ROW    = 4'd3;
localparam [3:0] DC_CAUSE_MSHR_FULL = 4'd4;
localparam [3:0] DC_CAUSE_NO_VICTIM = 4'd5;
localparam [3:0] DC_CAUSE_WB_FULL   = 4'd6;
localparam [3:0] DC_CAUSE_WB_LINE   = 4'd7;
localparam [3:0] DC_CAUSE_ALLOC     = 4'd8;
localparam [3:0] DC_CAUSE_LEAVING   = 4'd9;
localparam [3:0] DC_CAUSE_LOCK_HIT  = 4'd10;
localparam [3:0] DC_CAUSE_LOCK_BUSY = 4'd11;
localparam [3:0] DC_CAUSE_WINDOW    = 4'd12;
