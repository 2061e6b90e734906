// =============================================================================
// tb_nas_csr.sv : register block unit smoke test
// =============================================================================

module tb_nas_csr;

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam RANDOM_CYCLES = 20000;
  localparam CNT_NUM       = 7;

  localparam WATCHDOG_CYCLES = 200000;
  int cycles_run = 0;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  // The bound checker reads the reset in disable iff, which lint takes for a
  // synchronous use next to the asynchronous one.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                     reg_req_valid;
  logic                     reg_req_ready;
  logic                     reg_req_write;
  logic [REG_ADDR_W-1:0]    reg_req_addr;
  logic [REG_DATA_W-1:0]    reg_req_wdata;
  logic                     reg_resp_valid;
  logic [REG_DATA_W-1:0]    reg_resp_rdata;
  logic [EPOCH_CNT_W-1:0]   pred_epoch_count;
  logic [LD_PIPES-1:0]      ldp_fwd_event;
  logic [LD_PIPES-1:0]      ldp_sq_cmp_event;
  logic [NAS_THREADS-1:0]   lq_ordf_event;
  logic                     lq_coh_replay_event;
  logic                     pred_train_event;
  logic                     pred_train_drop_event;
  logic [EPOCH_CNT_W-1:0]   csr_epoch_interval;
  logic                     csr_epoch_clear;
  logic                     csr_train_enable;

  nas_csr dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_valid        (reg_req_valid),
      .reg_req_ready        (reg_req_ready),
      .reg_req_write        (reg_req_write),
      .reg_req_addr         (reg_req_addr),
      .reg_req_wdata        (reg_req_wdata),
      .reg_resp_valid       (reg_resp_valid),
      .reg_resp_rdata       (reg_resp_rdata),
      .pred_epoch_count     (pred_epoch_count),
      .ldp_fwd_event        (ldp_fwd_event),
      .ldp_sq_cmp_event     (ldp_sq_cmp_event),
      .lq_ordf_event        (lq_ordf_event),
      .lq_coh_replay_event  (lq_coh_replay_event),
      .pred_train_event     (pred_train_event),
      .pred_train_drop_event(pred_train_drop_event),
      .csr_epoch_interval   (csr_epoch_interval),
      .csr_epoch_clear      (csr_epoch_clear),
      .csr_train_enable     (csr_train_enable)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // counts[k] holds the events seen up to and including the previous cycle;
  // a counter shows them one cycle later.
  longint unsigned counts      [CNT_NUM];
  longint unsigned counts_prev [CNT_NUM];
  bit              ref_enable;
  int unsigned     ref_interval;
  bit              exp_resp;
  longint unsigned exp_rdata;
  bit              exp_clear;
  int              errors;
  int              reads_checked;
  int              clears_seen;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t %s", $time, what);
  endtask

  function automatic int counter_of(logic [REG_ADDR_W-1:0] addr);
    case (addr)
      REG_CNT_FORWARD:    return 0;
      REG_CNT_ORD_FLUSH:  return 1;
      REG_CNT_COH_REPLAY: return 2;
      REG_CNT_SQ_CMP0:    return 3;
      REG_CNT_SQ_CMP1:    return 4;
      REG_CNT_TRAIN:      return 5;
      REG_CNT_TRAIN_DROP: return 6;
      default:            return -1;
    endcase
  endfunction

  task automatic ref_reset();
    for (int k = 0; k < CNT_NUM; k++) begin
      counts[k]      = 0;
      counts_prev[k] = 0;
    end
    ref_enable   = 1;
    ref_interval = 0;
    exp_resp     = 0;
    exp_clear    = 0;
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  int event_percent;

  task automatic drive();
    int pick;
    reg_req_valid = ($urandom_range(0, 99) < 50);
    reg_req_write = ($urandom_range(0, 99) < 30);
    pick = $urandom_range(0, 15);
    if (pick < 10) reg_req_addr = 8'(pick * 8);
    else if (pick < 13) reg_req_addr = 8'($urandom);
    else reg_req_addr = 8'($urandom_range(0, 9) * 8 + $urandom_range(1, 7));
    reg_req_wdata = {$urandom, $urandom};
    if (reg_req_write && reg_req_addr == REG_EPOCH_INTERVAL && $urandom_range(0, 1) == 0)
      reg_req_wdata = {32'h0, 32'($urandom_range(0, 1000))};
    ldp_fwd_event         = 2'($urandom_range(0, 99) < event_percent ? $urandom : 0);
    ldp_sq_cmp_event      = 2'($urandom_range(0, 99) < event_percent ? $urandom : 0);
    lq_ordf_event         = 2'($urandom_range(0, 99) < event_percent ? $urandom : 0);
    lq_coh_replay_event   = ($urandom_range(0, 99) < event_percent) && $urandom_range(0, 1) == 1;
    pred_train_event      = ($urandom_range(0, 99) < event_percent) && $urandom_range(0, 1) == 1;
    pred_train_drop_event = ($urandom_range(0, 99) < event_percent) && $urandom_range(0, 1) == 1;
    pred_epoch_count      = {$urandom};
  endtask

  task automatic check();
    bit accept;
    accept = reg_req_valid && reg_req_ready;

    // response of the previous request
    if (reg_resp_valid !== exp_resp) fail($sformatf("response valid %0b expected %0b", reg_resp_valid, exp_resp));
    if (exp_resp && reg_resp_rdata !== exp_rdata)
      fail($sformatf("read data %h expected %h", reg_resp_rdata, exp_rdata));
    if (exp_resp) reads_checked++;

    // control outputs
    if (csr_train_enable !== ref_enable) fail("train enable");
    if (csr_epoch_interval !== ref_interval) fail("epoch interval");
    if (csr_epoch_clear !== exp_clear) fail($sformatf("clear pulse %0b expected %0b", csr_epoch_clear, exp_clear));
    if (csr_epoch_clear) clears_seen++;

    // this request
    exp_resp  = accept;
    exp_rdata = 0;
    exp_clear = 0;
    if (accept && !reg_req_write) begin
      int k;
      k = counter_of(reg_req_addr);
      if (k >= 0) exp_rdata = counts_prev[k];
      else if (reg_req_addr == REG_CONTROL) exp_rdata = {63'b0, ref_enable};
      else if (reg_req_addr == REG_EPOCH_INTERVAL) exp_rdata = {32'b0, ref_interval};
      else if (reg_req_addr == REG_EPOCH_COUNT) exp_rdata = {32'b0, pred_epoch_count};
    end
    if (accept && reg_req_write) begin
      if (reg_req_addr == REG_CONTROL) begin
        ref_enable = reg_req_wdata[0];
        exp_clear  = reg_req_wdata[1];
      end
      if (reg_req_addr == REG_EPOCH_INTERVAL) ref_interval = reg_req_wdata[31:0];
    end

    // events reach the counters one cycle after they are registered
    for (int k = 0; k < CNT_NUM; k++) counts_prev[k] = counts[k];
    counts[0] += 64'(ldp_fwd_event[0]) + 64'(ldp_fwd_event[1]);
    counts[1] += 64'(lq_ordf_event[0]) + 64'(lq_ordf_event[1]);
    counts[2] += 64'(lq_coh_replay_event);
    counts[3] += 64'(ldp_sq_cmp_event[0]);
    counts[4] += 64'(ldp_sq_cmp_event[1]);
    counts[5] += 64'(pred_train_event);
    counts[6] += 64'(pred_train_drop_event);
  endtask


  task automatic cycle();
    cycles_run++;
    if (cycles_run > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog after %0d cycles", cycles_run);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
    @(posedge clk);
    #1;
    drive();
    #3;
    check();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 0;
    reg_req_valid = 0;
    ldp_fwd_event = '0;
    ldp_sq_cmp_event = '0;
    lq_ordf_event = '0;
    lq_coh_replay_event = 0;
    pred_train_event = 0;
    pred_train_drop_event = 0;
    repeat (cycles) @(posedge clk);
    #1;
    ref_reset();
    rst_n = 1;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    event_percent = 40;
    reg_req_valid = 0;
    reg_req_write = 0;
    reg_req_addr = '0;
    reg_req_wdata = '0;
    ldp_fwd_event = '0;
    ldp_sq_cmp_event = '0;
    lq_ordf_event = '0;
    lq_coh_replay_event = 0;
    pred_train_event = 0;
    pred_train_drop_event = 0;
    pred_epoch_count = '0;
    apply_reset(3);

    // ready is low in the first cycle after reset
    #3;
    if (reg_req_ready) fail("ready in the first cycle after reset");
    if (!csr_train_enable || csr_epoch_interval != 0 || csr_epoch_clear) fail("control reset values");

    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      cycle();
      if (n == RANDOM_CYCLES / 2) begin
        apply_reset(2);
        #3;
        if (reg_req_ready || reg_resp_valid) fail("port active after reset");
      end
    end

    $display("reads %0d, clears %0d, forwards %0d", reads_checked, clears_seen, counts[0]);
    if (reads_checked < 1000 || clears_seen < 50) fail("traffic too thin");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
