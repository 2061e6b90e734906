// =============================================================================
// nas_csr_sva.sv : register port and counter checks
// =============================================================================

module nas_csr_sva (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_write,
    reg_req_addr,
    reg_req_wdata,
    reg_resp_valid,
    reg_resp_rdata,
    pred_epoch_count,
    ldp_fwd_event,
    ldp_sq_cmp_event,
    lq_ordf_event,
    lq_coh_replay_event,
    pred_train_event,
    pred_train_drop_event,
    csr_epoch_interval,
    csr_epoch_clear,
    csr_train_enable,
    count_value
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam CNT_W   = REG_DATA_W;
  localparam CNT_NUM = 7;

  input logic                       clk;
  input logic                       rst_n;
  input logic                       reg_req_valid;
  input logic                       reg_req_ready;
  input logic                       reg_req_write;
  input logic [REG_ADDR_W-1:0]      reg_req_addr;
  input logic [REG_DATA_W-1:0]      reg_req_wdata;
  input logic                       reg_resp_valid;
  input logic [REG_DATA_W-1:0]      reg_resp_rdata;
  input logic [EPOCH_CNT_W-1:0]     pred_epoch_count;
  input logic [LD_PIPES-1:0]        ldp_fwd_event;
  input logic [LD_PIPES-1:0]        ldp_sq_cmp_event;
  input logic [NAS_THREADS-1:0]     lq_ordf_event;
  input logic                       lq_coh_replay_event;
  input logic                       pred_train_event;
  input logic                       pred_train_drop_event;
  input logic [EPOCH_CNT_W-1:0]     csr_epoch_interval;
  input logic                       csr_epoch_clear;
  input logic                       csr_train_enable;
  input logic [CNT_NUM*CNT_W-1:0]   count_value;

  // ===========================================================================
  // Settling after reset
  // ===========================================================================
  logic [1:0] settle_q;
  logic       settled1;
  logic       settled2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd0;
    end else if (settle_q != 2'd3) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign settled1 = (settle_q >= 2'd1);
  assign settled2 = (settle_q >= 2'd2);

  // ===========================================================================
  // Request and response
  // ===========================================================================
  wire accept;
  wire accept_rd;
  wire accept_wr;
  wire mapped;

  wire unused_wdata;
  assign unused_wdata = ^{reg_req_wdata[REG_DATA_W-1:2], reg_req_wdata[0]};

  assign accept    = reg_req_valid && reg_req_ready;
  assign accept_rd = accept && !reg_req_write;
  assign accept_wr = accept && reg_req_write;
  assign mapped    = (reg_req_addr == REG_CONTROL) || (reg_req_addr == REG_EPOCH_INTERVAL) ||
                     (reg_req_addr == REG_EPOCH_COUNT) || (reg_req_addr == REG_CNT_FORWARD) ||
                     (reg_req_addr == REG_CNT_ORD_FLUSH) || (reg_req_addr == REG_CNT_COH_REPLAY) ||
                     (reg_req_addr == REG_CNT_SQ_CMP0) || (reg_req_addr == REG_CNT_SQ_CMP1) ||
                     (reg_req_addr == REG_CNT_TRAIN) || (reg_req_addr == REG_CNT_TRAIN_DROP);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) settled1 |-> reg_req_ready);

  a_resp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 |-> (reg_resp_valid == $past(accept)));

  a_write_resp_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_wr |=> (reg_resp_rdata == '0));

  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_rd && !mapped |=> (reg_resp_rdata == '0));

  a_control_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_rd && (reg_req_addr == REG_CONTROL) |=>
      (reg_resp_rdata == {{(REG_DATA_W - 1) {1'b0}}, $past(csr_train_enable)}));

  a_interval_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_rd && (reg_req_addr == REG_EPOCH_INTERVAL) |=>
      (reg_resp_rdata == {{(REG_DATA_W - EPOCH_CNT_W) {1'b0}}, $past(csr_epoch_interval)}));

  a_epoch_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_rd && (reg_req_addr == REG_EPOCH_COUNT) |=>
      (reg_resp_rdata == {{(REG_DATA_W - EPOCH_CNT_W) {1'b0}}, $past(pred_epoch_count)}));

  // ===========================================================================
  // Control side effects
  // ===========================================================================
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 |-> (csr_epoch_clear ==
                    $past(accept_wr && (reg_req_addr == REG_CONTROL) && reg_req_wdata[1])));

  a_enable_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && !$past(accept_wr && (reg_req_addr == REG_CONTROL)) |-> $stable(csr_train_enable));

  a_interval_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && !$past(accept_wr && (reg_req_addr == REG_EPOCH_INTERVAL)) |->
      $stable(csr_epoch_interval));

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Each counter adds the events of two cycles before and ignores writes.
  wire [CNT_NUM*2-1:0] event_inc;

  assign event_inc = {{1'b0, pred_train_drop_event},
                      {1'b0, pred_train_event},
                      {1'b0, ldp_sq_cmp_event[1]},
                      {1'b0, ldp_sq_cmp_event[0]},
                      {1'b0, lq_coh_replay_event},
                      {1'b0, lq_ordf_event[0]} + {1'b0, lq_ordf_event[1]},
                      {1'b0, ldp_fwd_event[0]} + {1'b0, ldp_fwd_event[1]}};

  // Previous values are kept in flops of each loop iteration rather than
  // with $past, which the simulator shares between generate iterations.
  logic [CNT_NUM*2-1:0] event_inc_d1;

  always_ff @(posedge clk) begin
    event_inc_d1 <= event_inc;
  end

  genvar counter;
  generate
    for (counter = 0; counter < CNT_NUM; counter = counter + 1) begin : g_count
      wire  [CNT_W-1:0] value;
      logic [CNT_W-1:0] value_prev;
      logic [1:0]       inc_prev;

      assign value = count_value[counter*CNT_W+:CNT_W];

      always_ff @(posedge clk) begin
        value_prev <= value;
        inc_prev   <= event_inc_d1[counter*2+:2];
      end

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled2 |-> (value == value_prev + {{(CNT_W - 2) {1'b0}}, inc_prev}));

      a_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled1 |-> (value >= value_prev));
    end
  endgenerate

endmodule

bind nas_csr nas_csr_sva u_sva (.*);
