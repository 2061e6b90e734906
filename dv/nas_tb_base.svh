// =============================================================================
// nas_tb_base.svh : testbench sizes, ops, knobs and error reporting
// =============================================================================

  // ===========================================================================
  // Sizes and encodings
  // ===========================================================================
  localparam int THREADS       = 2;
  localparam int SLOTS         = 2;
  localparam int PIPES         = 2;
  localparam int LQ_ENTRIES    = 64;
  localparam int SQ_ENTRIES    = 48;
  localparam int LQ_MIN        = 16;
  localparam int SQ_MIN        = 12;
  localparam int LQ_THREAD_MAX = 48;
  localparam int SQ_THREAD_MAX = 36;
  localparam int MSHRS         = 16;
  localparam int TAG_WINDOW    = 120;

  localparam bit [2:0] KIND_LOAD  = 3'd0;
  localparam bit [2:0] KIND_STORE = 3'd1;
  localparam bit [2:0] KIND_LR    = 3'd2;
  localparam bit [2:0] KIND_SC    = 3'd3;
  localparam bit [2:0] KIND_AMO   = 3'd4;
  localparam bit [2:0] KIND_FENCE = 3'd5;

  localparam bit [1:0] ST_HIT    = 2'd0;
  localparam bit [1:0] ST_MISS   = 2'd1;
  localparam bit [1:0] ST_REPLAY = 2'd2;
  localparam bit [1:0] ST_ACK    = 2'd0;
  localparam bit [1:0] ST_RETRY  = 2'd2;

  localparam bit [3:0] CAUSE_ILLEGAL     = 4'd2;
  localparam bit [3:0] CAUSE_LD_MISALIGN = 4'd4;
  localparam bit [3:0] CAUSE_LD_FAULT    = 4'd5;
  localparam bit [3:0] CAUSE_ST_MISALIGN = 4'd6;
  localparam bit [3:0] CAUSE_ST_FAULT    = 4'd7;

  localparam bit [7:0] REG_CONTROL        = 8'h00;
  localparam bit [7:0] REG_EPOCH_INTERVAL = 8'h08;
  localparam bit [7:0] REG_EPOCH_COUNT    = 8'h10;
  localparam bit [7:0] REG_CNT_FORWARD    = 8'h18;
  localparam bit [7:0] REG_CNT_ORD_FLUSH  = 8'h20;
  localparam bit [7:0] REG_CNT_COH_REPLAY = 8'h28;
  localparam bit [7:0] REG_CNT_SQ_CMP0    = 8'h30;
  localparam bit [7:0] REG_CNT_SQ_CMP1    = 8'h38;
  localparam bit [7:0] REG_CNT_TRAIN      = 8'h40;
  localparam bit [7:0] REG_CNT_TRAIN_DROP = 8'h48;

  localparam longint NEVER = 64'sh7fff_ffff_ffff;

  // ===========================================================================
  // Run state and error reporting
  // ===========================================================================
  longint cycle;
  bit     trace;
  bit     keep_going;
  bit     failed;
  string  first_error;
  int     error_count;

  function automatic void fail(string msg);
    error_count++;
    if (!failed) begin
      failed      = 1'b1;
      first_error = msg;
    end
    if (error_count <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void log(string msg);
    if (trace) $display("TRACE %0d: %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("NOTE  cycle %0d: %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Tag a is older than tag b of one thread.
  function automatic bit tag_older(bit [7:0] a, bit [7:0] b);
    bit [7:0] diff;
    diff = a - b;
    return diff >= 8'd128;
  endfunction

  function automatic bit tag_younger_eq(bit [7:0] a, bit [7:0] b);
    return !tag_older(a, b);
  endfunction

  function automatic bit pct(int chance);
    return $urandom_range(99, 0) < chance;
  endfunction

  function automatic bit permille(int chance);
    return $urandom_range(999, 0) < chance;
  endfunction

  function automatic int draw(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic bit [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Memory that was never written reads as a hash of its address.
  function automatic bit [7:0] init_byte(bit [55:0] addr);
    bit [63:0] h;
    h = {8'h0, addr} * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    h = h * 64'hbf58_476d_1ce4_e5b9;
    return h[39:32] ^ h[7:0];
  endfunction

  function automatic bit [63:0] extend_value(bit [63:0] raw, bit [1:0] size, bit sign);
    case (size)
      2'd0:    return sign ? {{56{raw[7]}}, raw[7:0]} : {56'h0, raw[7:0]};
      2'd1:    return sign ? {{48{raw[15]}}, raw[15:0]} : {48'h0, raw[15:0]};
      2'd2:    return sign ? {{32{raw[31]}}, raw[31:0]} : {32'h0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  function automatic string kind_name(bit [2:0] kind);
    case (kind)
      KIND_LOAD:  return "load";
      KIND_STORE: return "store";
      KIND_LR:    return "lr";
      KIND_SC:    return "sc";
      KIND_AMO:   return "amo";
      KIND_FENCE: return "fence";
      default:    return "kind?";
    endcase
  endfunction

  typedef class nas_inst;

  // ===========================================================================
  // Program op
  // ===========================================================================
  class nas_op;
    int        thread;
    int        index;
    bit [2:0]  kind;
    bit [1:0]  size;
    bit        sign;
    bit [63:0] pc;
    bit [7:0]  tag;
    bit [63:0] base;
    bit [11:0] imm;
    bit [63:0] data;
    bit [63:0] addr;
    bit        trap;
    bit [3:0]  cause;
    int        op_delay;
    int        data_delay;
    bit        skipped;
    bit        probe;
    // replay of a reference trace
    bit        has_exp;
    bit [63:0] exp_value;
    int        writer;
    bit        warm;
    longint    first_sel;
    bit        first_shared;
    int        named;
    nas_inst   last_inst;

    function new();
      op_delay   = -1;
      data_delay = -1;
      writer     = -1;
      first_sel  = -1;
    endfunction

    function bit is_mem();
      return kind == KIND_LOAD || kind == KIND_STORE;
    endfunction

    function int bytes();
      return 1 << size;
    endfunction

    // Address, base and immediate are kept consistent here.
    function void set_addr(bit [63:0] a);
      bit [63:0] simm;
      addr = a;
      imm  = 12'($urandom());
      simm = {{52{imm[11]}}, imm};
      base = a - simm;
      trap = 1'b0;
      if (kind == KIND_LOAD || kind == KIND_STORE) begin
        // misaligned wins over out of range
        if ((a & ((64'd1 << size) - 64'd1)) != 64'd0) begin
          trap  = 1'b1;
          cause = (kind == KIND_LOAD) ? CAUSE_LD_MISALIGN : CAUSE_ST_MISALIGN;
        end else if (a[63:56] != 8'h0) begin
          trap  = 1'b1;
          cause = (kind == KIND_LOAD) ? CAUSE_LD_FAULT : CAUSE_ST_FAULT;
        end
      end else begin
        trap  = 1'b1;
        cause = CAUSE_ILLEGAL;
      end
    endfunction

    function bit [7:0] store_byte(bit [55:0] a);
      bit [2:0] k;
      k = 3'(a - addr[55:0]);
      return data[8*k+:8];
    endfunction

    function bit covers(bit [55:0] a);
      return a >= addr[55:0] && a < addr[55:0] + 56'(bytes());
    endfunction

    function string describe();
      return $sformatf("t%0d #%0d tag %0d %s size %0d addr %h pc %h", thread, index, tag,
                       kind_name(kind), bytes(), addr, pc);
    endfunction
  endclass

  // ===========================================================================
  // L1 load request as the L1 model answered it
  // ===========================================================================
  class nas_l1_req;
    longint    at;
    int        pipe;
    bit        thread;
    bit [55:0] word;
    bit [1:0]  status;
    bit [63:0] data;
    int        stamp[8];
    bit [3:0]  mshr;
    bit        matched;
  endclass

  // ===========================================================================
  // One dispatch of a program op
  // ===========================================================================
  class nas_inst;
    nas_op     op;
    int        serial;
    longint    acc_cycle;
    bit        has_idx;
    int        idx;
    longint    resp_cycle;
    bit        op_pending;
    longint    op_due;
    bit        op_sent;
    longint    op_cycle;
    bit        data_pending;
    longint    data_due;
    bit        data_sent;
    longint    data_cycle;
    bit        flushed;
    longint    flush_cycle;
    bit        committed;
    longint    commit_cycle;
    bit        wb_done;
    longint    wb_cycle;
    int        wb_pipe;
    bit [63:0] wb_data;
    bit        wb_trap;
    bit [3:0]  wb_cause;
    nas_l1_req wb_req;
    bit        cmpl_done;
    longint    cmpl_cycle;
    bit        cmpl_trap;
    bit [3:0]  cmpl_cause;
    bit        drain_seen;
    longint    first_drain_cycle;
    bit        acked;
    longint    ack_cycle;
    int        write_stamp;
    bit        wrote;
    longint    write_cycle;
    bit        forwarded;
    bit        ordf_covered;

    function new(nas_op o, int s);
      op     = o;
      serial = s;
    endfunction

    function bit is_load();
      return op.kind == KIND_LOAD;
    endfunction

    function bit is_store();
      return op.kind == KIND_STORE;
    endfunction

    function bit trapped();
      return (wb_done && wb_trap) || (cmpl_done && cmpl_trap);
    endfunction

    // Entry still held at cycle c, as the specification frees it.
    function bit holds_entry(longint c);
      if (flushed && flush_cycle + 2 <= c) return 1'b0;
      if (is_load() && committed && commit_cycle <= c) return 1'b0;
      if (is_store() && acked && ack_cycle <= c) return 1'b0;
      return 1'b1;
    endfunction

    function string describe();
      return $sformatf("%s (dispatch %0d)", op.describe(), serial);
    endfunction
  endclass

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  class nas_knobs;
    // program
    int ops[THREADS];
    int pct_load;
    int pct_store;
    int pct_other;
    int pct_trap;
    int pct_alias;
    int pct_shared;
    int lines_shared;
    int lines_private;
    int body_min;
    int body_max;
    int repeat_min;
    int repeat_max;
    int gap_max;
    bit same_pcs;
    // dispatch and operands
    int pct_disp;
    int ld_delay_max;
    int st_addr_delay_max;
    int st_data_delay_max;
    int pct_late;
    int late_max;
    int pct_stale;
    // ROB
    int pct_commit;
    int permille_flush;
    int pct_ordf_ready;
    int answer_delay_max;
    int pct_answer_older;
    // L1
    int pct_present;
    int pct_ld_replay;
    int pct_bank_replay;
    int fill_delay_min;
    int fill_delay_max;
    int permille_inv;
    int pct_inv_drain;
    int pct_remote;
    int pct_dr_ready;
    int pct_dr_retry;
    // registers
    bit poll_sq_cmp;

    function new();
      ops[0]            = 400;
      ops[1]            = 400;
      pct_load          = 55;
      pct_store         = 45;
      pct_other         = 0;
      pct_trap          = 0;
      pct_alias         = 40;
      pct_shared        = 30;
      lines_shared      = 6;
      lines_private     = 6;
      body_min          = 3;
      body_max          = 10;
      repeat_min        = 1;
      repeat_max        = 6;
      gap_max           = 2;
      same_pcs          = 1'b0;
      pct_disp          = 80;
      ld_delay_max      = 6;
      st_addr_delay_max = 10;
      st_data_delay_max = 10;
      pct_late          = 5;
      late_max          = 40;
      pct_stale         = 50;
      pct_commit        = 80;
      permille_flush    = 0;
      pct_ordf_ready    = 70;
      answer_delay_max  = 3;
      pct_answer_older  = 20;
      pct_present       = 70;
      pct_ld_replay     = 5;
      pct_bank_replay   = 50;
      fill_delay_min    = 0;
      fill_delay_max    = 20;
      permille_inv      = 0;
      pct_inv_drain     = 0;
      pct_remote        = 0;
      pct_dr_ready      = 90;
      pct_dr_retry      = 5;
      poll_sq_cmp       = 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Event counters
  // ===========================================================================
  class nas_stats;
    longint unsigned count[string];

    function void bump(string name, longint unsigned by = 1);
      if (count.exists(name)) count[name] += by;
      else count[name] = by;
    endfunction

    function longint unsigned get(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction

    function void print();
      foreach (count[name]) $display("STAT  %s %0d", name, count[name]);
    endfunction
  endclass
