// =============================================================================
// nas_csr.v : register port, predictor control and event counters
// =============================================================================

module nas_csr (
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
    csr_train_enable
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                         clk;
  input  wire                         rst_n;

  // register port
  input  wire                         reg_req_valid;
  output reg                          reg_req_ready;
  input  wire                         reg_req_write;
  input  wire [REG_ADDR_W-1:0]        reg_req_addr;
  input  wire [REG_DATA_W-1:0]        reg_req_wdata;
  output reg                          reg_resp_valid;
  output reg  [REG_DATA_W-1:0]        reg_resp_rdata;

  // status and events
  input  wire [EPOCH_CNT_W-1:0]       pred_epoch_count;
  input  wire [LD_PIPES-1:0]          ldp_fwd_event;
  input  wire [LD_PIPES-1:0]          ldp_sq_cmp_event;
  input  wire [NAS_THREADS-1:0]       lq_ordf_event;
  input  wire                         lq_coh_replay_event;
  input  wire                         pred_train_event;
  input  wire                         pred_train_drop_event;

  // predictor control
  output reg  [EPOCH_CNT_W-1:0]       csr_epoch_interval;
  output reg                          csr_epoch_clear;
  output reg                          csr_train_enable;

  // ===========================================================================
  // Fields and counters
  // ===========================================================================
  localparam CONTROL_TRAIN_EN_BIT = 0;
  localparam CONTROL_CLEAR_BIT    = 1;

  localparam CNT_W       = REG_DATA_W;
  localparam CNT_LOW_W   = 32;
  localparam CNT_HIGH_W  = CNT_W - CNT_LOW_W;
  localparam INC_W       = 2;
  localparam CNT_NUM     = 7;
  localparam CNT_FORWARD = 0;
  localparam CNT_ORDF    = 1;
  localparam CNT_COH     = 2;
  localparam CNT_CMP0    = 3;
  localparam CNT_CMP1    = 4;
  localparam CNT_TRAIN   = 5;
  localparam CNT_DROP    = 6;

  genvar counter;

  // ===========================================================================
  // Request decode
  // ===========================================================================
  wire req_accept;
  wire req_rd;
  wire req_wr;

  assign req_accept = reg_req_valid && reg_req_ready;
  assign req_rd     = req_accept && !reg_req_write;
  assign req_wr     = req_accept && reg_req_write;

  // The port takes a request in every cycle once reset is released.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_ready <= 1'b0;
    end else begin
      reg_req_ready <= 1'b1;
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================
  wire wr_control;
  wire wr_interval;

  assign wr_control  = req_wr && (reg_req_addr == REG_CONTROL);
  assign wr_interval = req_wr && (reg_req_addr == REG_EPOCH_INTERVAL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_train_enable   <= 1'b1;
      csr_epoch_clear    <= 1'b0;
      csr_epoch_interval <= {EPOCH_CNT_W{1'b0}};
    end else begin
      csr_epoch_clear <= wr_control && reg_req_wdata[CONTROL_CLEAR_BIT];
      if (wr_control) begin
        csr_train_enable <= reg_req_wdata[CONTROL_TRAIN_EN_BIT];
      end
      if (wr_interval) begin
        csr_epoch_interval <= reg_req_wdata[EPOCH_CNT_W-1:0];
      end
    end
  end

  wire unused_wdata;
  assign unused_wdata = ^reg_req_wdata[REG_DATA_W-1:EPOCH_CNT_W];

  // ===========================================================================
  // Event counters
  // ===========================================================================
  // Events are registered before the add to keep the other units' event
  // logic out of the counter carry path, so a count lags its event by a cycle.
  reg  [CNT_NUM*INC_W-1:0] event_inc_q;
  wire [CNT_NUM*INC_W-1:0] event_inc;
  wire [CNT_NUM*CNT_W-1:0] count_value;

  assign event_inc[CNT_FORWARD*INC_W+:INC_W] = {1'b0, ldp_fwd_event[0]} + {1'b0, ldp_fwd_event[1]};
  assign event_inc[CNT_ORDF*INC_W+:INC_W]    = {1'b0, lq_ordf_event[0]} + {1'b0, lq_ordf_event[1]};
  assign event_inc[CNT_COH*INC_W+:INC_W]     = {1'b0, lq_coh_replay_event};
  assign event_inc[CNT_CMP0*INC_W+:INC_W]    = {1'b0, ldp_sq_cmp_event[0]};
  assign event_inc[CNT_CMP1*INC_W+:INC_W]    = {1'b0, ldp_sq_cmp_event[1]};
  assign event_inc[CNT_TRAIN*INC_W+:INC_W]   = {1'b0, pred_train_event};
  assign event_inc[CNT_DROP*INC_W+:INC_W]    = {1'b0, pred_train_drop_event};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_inc_q <= {(CNT_NUM * INC_W) {1'b0}};
    end else begin
      event_inc_q <= event_inc;
    end
  end

  // Each counter is kept as a low and a high half. The high half steps on a
  // carry foreseen from a registered flag, which is set while the upper bits
  // of the low half are all ones, so the halves never add in series and a
  // read sees the exact count.
  generate
    for (counter = 0; counter < CNT_NUM; counter = counter + 1) begin : g_count
      reg  [CNT_LOW_W-1:0]  low_q;
      reg  [CNT_HIGH_W-1:0] high_q;
      reg                   low_full_q;
      wire [INC_W-1:0]      inc;
      wire [CNT_LOW_W-1:0]  low_next;
      wire                  carry;

      assign inc      = event_inc_q[counter*INC_W+:INC_W];
      assign low_next = low_q + {{(CNT_LOW_W - INC_W) {1'b0}}, inc};

      // an increment of at most two wraps only from the top two values
      assign carry    = low_full_q & (inc[1] | (inc[0] & low_q[0]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q      <= {CNT_LOW_W{1'b0}};
          high_q     <= {CNT_HIGH_W{1'b0}};
          low_full_q <= 1'b0;
        end else begin
          low_q      <= low_next;
          low_full_q <= &low_next[CNT_LOW_W-1:1];
          if (carry) begin
            high_q <= high_q + 1'b1;
          end
        end
      end

      assign count_value[counter*CNT_W+:CNT_W] = {high_q, low_q};
    end
  endgenerate

  // ===========================================================================
  // Read data and response
  // ===========================================================================
  reg [REG_DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {REG_DATA_W{1'b0}};
    case (reg_req_addr)
      REG_CONTROL:        read_data[CONTROL_TRAIN_EN_BIT] = csr_train_enable;
      REG_EPOCH_INTERVAL: read_data[EPOCH_CNT_W-1:0] = csr_epoch_interval;
      REG_EPOCH_COUNT:    read_data[EPOCH_CNT_W-1:0] = pred_epoch_count;
      REG_CNT_FORWARD:    read_data = count_value[CNT_FORWARD*CNT_W+:CNT_W];
      REG_CNT_ORD_FLUSH:  read_data = count_value[CNT_ORDF*CNT_W+:CNT_W];
      REG_CNT_COH_REPLAY: read_data = count_value[CNT_COH*CNT_W+:CNT_W];
      REG_CNT_SQ_CMP0:    read_data = count_value[CNT_CMP0*CNT_W+:CNT_W];
      REG_CNT_SQ_CMP1:    read_data = count_value[CNT_CMP1*CNT_W+:CNT_W];
      REG_CNT_TRAIN:      read_data = count_value[CNT_TRAIN*CNT_W+:CNT_W];
      REG_CNT_TRAIN_DROP: read_data = count_value[CNT_DROP*CNT_W+:CNT_W];
      default:            read_data = {REG_DATA_W{1'b0}};
    endcase
  end

  // A write is answered with zero data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_resp_valid <= 1'b0;
      reg_resp_rdata <= {REG_DATA_W{1'b0}};
    end else begin
      reg_resp_valid <= req_accept;
      if (req_accept) begin
        reg_resp_rdata <= req_rd ? read_data : {REG_DATA_W{1'b0}};
      end
    end
  end

endmodule
