// =============================================================================
// tb_nas_amo_resv.sv : reservation set and clear rules
// =============================================================================

module tb_nas_amo_resv;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer CYCLES    = 20000;
  localparam integer RESET_LEN = 3;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                               clk;
  logic                               rst_n;
  logic [NAS_THREADS-1:0]             set_valid;
  logic [NAS_THREADS*WORD_ADDR_W-1:0] set_addr;
  logic [NAS_THREADS-1:0]             sc_clear;
  logic                               inv_valid;
  logic [LINE_ADDR_W-1:0]             inv_line;
  logic                               drain_valid;
  logic [TID_W-1:0]                   drain_thread;
  logic [WORD_ADDR_W-1:0]             drain_addr;
  wire  [NAS_THREADS-1:0]             resv_valid;
  wire  [NAS_THREADS*WORD_ADDR_W-1:0] resv_addr;

  nas_amo_resv dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .set_valid   (set_valid),
      .set_addr    (set_addr),
      .sc_clear    (sc_clear),
      .inv_valid   (inv_valid),
      .inv_line    (inv_line),
      .drain_valid (drain_valid),
      .drain_thread(drain_thread),
      .drain_addr  (drain_addr),
      .resv_valid  (resv_valid),
      .resv_addr   (resv_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference
  // ===========================================================================
  // A few granules in two lines, so that clears often hit
  bit                   ref_valid [NAS_THREADS];
  bit [WORD_ADDR_W-1:0] ref_addr  [NAS_THREADS];
  int                   errors;
  int                   cnt_set, cnt_clear_beats_set, cnt_inv, cnt_drain, cnt_own_drain;
  int                   cnt_sc, cnt_kept;

  function automatic bit [WORD_ADDR_W-1:0] granule(input int n);
    return WORD_ADDR_W'(53'h12_3456_7800) + WORD_ADDR_W'(n);
  endfunction

  task automatic step_reference();
    for (int t = 0; t < NAS_THREADS; t++) begin
      bit [WORD_ADDR_W-1:0] next_addr;
      bit                   clear;
      bit                   inv_hit;
      bit                   drain_hit;
      next_addr = set_valid[t] ? set_addr[t*WORD_ADDR_W+:WORD_ADDR_W] : ref_addr[t];
      inv_hit   = inv_valid && (next_addr[WORD_ADDR_W-1:3] == inv_line);
      drain_hit = drain_valid && drain_thread != TID_W'(t) && drain_addr == next_addr;
      clear     = sc_clear[t] || inv_hit || drain_hit;
      if (set_valid[t]) cnt_set++;
      if (set_valid[t] && clear) cnt_clear_beats_set++;
      if (inv_hit && (ref_valid[t] || set_valid[t])) cnt_inv++;
      if (drain_hit && (ref_valid[t] || set_valid[t])) cnt_drain++;
      if (drain_valid && drain_thread == TID_W'(t) && drain_addr == next_addr && ref_valid[t])
        cnt_own_drain++;
      if (sc_clear[t] && ref_valid[t]) cnt_sc++;
      if (ref_valid[t] && !set_valid[t] && !clear) cnt_kept++;
      ref_valid[t] = (ref_valid[t] || set_valid[t]) && !clear;
      ref_addr[t]  = next_addr;
    end
  endtask

  task automatic drive_random();
    for (int t = 0; t < NAS_THREADS; t++) begin
      set_valid[t] = ($urandom_range(99) < 12);
      set_addr[t*WORD_ADDR_W+:WORD_ADDR_W] = granule($urandom_range(15));
      sc_clear[t]  = ($urandom_range(99) < 4);
    end
    inv_valid    = ($urandom_range(99) < 8);
    inv_line     = granule($urandom_range(15)) >> 3;
    drain_valid  = ($urandom_range(99) < 30);
    drain_thread = TID_W'($urandom);
    drain_addr   = granule($urandom_range(15));
  endtask

  task automatic idle_inputs();
    set_valid   = '0;
    sc_clear    = '0;
    inv_valid   = 1'b0;
    drain_valid = 1'b0;
  endtask

  task automatic check_state(input string where);
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (resv_valid[t] !== ref_valid[t] ||
          (ref_valid[t] && resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W] !== ref_addr[t])) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR %s thread %0d: valid %0b addr %h, expected %0b %h", where, t,
                   resv_valid[t], resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W], ref_valid[t], ref_addr[t]);
        end
      end
    end
  endtask

  // one cycle with the inputs as driven, then the check
  task automatic cycle(input string where);
    step_reference();
    @(posedge clk);
    #1;
    check_state(where);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic directed();
    // set, then keep
    idle_inputs();
    set_valid[0] = 1'b1;
    set_addr[0+:WORD_ADDR_W] = granule(0);
    cycle("set");
    idle_inputs();
    cycle("keep");
    if (!resv_valid[0]) begin errors++; $display("ERROR set lost"); end

    // an invalidation of the line being set beats the set
    set_valid[1] = 1'b1;
    set_addr[WORD_ADDR_W+:WORD_ADDR_W] = granule(2);
    inv_valid = 1'b1;
    inv_line  = granule(2) >> 3;
    cycle("set with invalidation");
    if (resv_valid[1]) begin errors++; $display("ERROR invalidation did not beat the set"); end
    // thread 0's granule shares the line, so it is cleared too
    if (resv_valid[0]) begin errors++; $display("ERROR invalidation missed thread 0"); end

    // the other thread's drain to the granule beats the set
    idle_inputs();
    set_valid[0] = 1'b1;
    set_addr[0+:WORD_ADDR_W] = granule(4);
    drain_valid  = 1'b1;
    drain_thread = 1;
    drain_addr   = granule(4);
    cycle("set with other drain");
    if (resv_valid[0]) begin errors++; $display("ERROR other drain did not beat the set"); end

    // the thread's own drain, and another granule of the line, do not clear
    idle_inputs();
    set_valid[0] = 1'b1;
    set_addr[0+:WORD_ADDR_W] = granule(4);
    drain_valid  = 1'b1;
    drain_thread = 0;
    drain_addr   = granule(4);
    cycle("set with own drain");
    idle_inputs();
    drain_valid  = 1'b1;
    drain_thread = 1;
    drain_addr   = granule(5);
    cycle("other granule of the line");
    if (!resv_valid[0]) begin errors++; $display("ERROR cleared by another granule"); end

    // a set to a new line while the old line is invalidated survives
    idle_inputs();
    set_valid[0] = 1'b1;
    set_addr[0+:WORD_ADDR_W] = granule(12);
    inv_valid = 1'b1;
    inv_line  = granule(4) >> 3;
    cycle("move away from an invalidated line");
    if (!resv_valid[0]) begin errors++; $display("ERROR new granule lost"); end

    // an SC clears, and beats a set in the same cycle
    idle_inputs();
    sc_clear[0]  = 1'b1;
    set_valid[0] = 1'b1;
    set_addr[0+:WORD_ADDR_W] = granule(12);
    cycle("set with SC");
    if (resv_valid[0]) begin errors++; $display("ERROR SC did not beat the set"); end
    idle_inputs();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    errors = 0;
    cnt_set = 0; cnt_clear_beats_set = 0; cnt_inv = 0; cnt_drain = 0; cnt_own_drain = 0;
    cnt_sc = 0; cnt_kept = 0;
    rst_n = 1'b0;
    set_addr = '0;
    inv_line = '0;
    drain_thread = '0;
    drain_addr = '0;
    idle_inputs();
    for (int t = 0; t < NAS_THREADS; t++) begin
      ref_valid[t] = 1'b0;
      ref_addr[t]  = '0;
    end
    repeat (RESET_LEN) @(posedge clk);
    #1 rst_n = 1'b1;
    check_state("after reset");

    directed();
    for (int n = 0; n < CYCLES; n++) begin
      drive_random();
      cycle("random");
    end

    $display("sets %0d, clear beats set %0d, invalidation clears %0d, other-thread drain clears %0d",
             cnt_set, cnt_clear_beats_set, cnt_inv, cnt_drain);
    $display("own drains kept %0d, SC clears %0d, cycles kept %0d", cnt_own_drain, cnt_sc, cnt_kept);
    if (cnt_clear_beats_set == 0 || cnt_inv == 0 || cnt_drain == 0 || cnt_own_drain == 0 ||
        cnt_sc == 0) begin
      errors++;
      $display("ERROR a rule was not reached");
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
