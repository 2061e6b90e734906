// =============================================================================
// nas_dc_data.v : data banks and bank arbiter
// =============================================================================

module nas_dc_data (
    clk,
    rst_n,
    stp_lread_s1,
    stp_lread_set_s1,
    stp_lread_way_s1,
    data_hold_bank,
    mshr_fwr,
    mshr_fwr_bank,
    mshr_fwr_row,
    link_d_data,
    stp_wq_req,
    stp_wq_write,
    stp_wq_bank,
    stp_wq_row,
    stp_wq_wdata,
    data_wq_gnt,
    ldp_bank_req_l1,
    ldp_bank_l1,
    ldp_row_l1,
    data_ld_gnt_l1,
    data_rdata
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // S-pipe line read
  input wire stp_lread_s1;
  input wire [DC_SET_W-1:0] stp_lread_set_s1;
  input wire [DC_WAY_W-1:0] stp_lread_way_s1;
  output wire [DC_BANKS-1:0] data_hold_bank;

  // fill beat write
  input wire mshr_fwr;
  input wire [DC_BANK_W-1:0] mshr_fwr_bank;
  input wire [DC_ROW_W-1:0] mshr_fwr_row;
  input wire [DC_BEAT_BITS-1:0] link_d_data;

  // write queue head
  input wire stp_wq_req;
  input wire stp_wq_write;
  input wire [DC_BANK_W-1:0] stp_wq_bank;
  input wire [DC_ROW_W-1:0] stp_wq_row;
  input wire [DC_ROW_BITS-1:0] stp_wq_wdata;
  output wire data_wq_gnt;

  // load ports
  input wire [DC_LD_PORTS-1:0] ldp_bank_req_l1;
  input wire [DC_LD_PORTS*DC_BANK_W-1:0] ldp_bank_l1;
  input wire [DC_LD_PORTS*DC_ROW_W-1:0] ldp_row_l1;
  output wire [DC_LD_PORTS-1:0] data_ld_gnt_l1;

  // read data of every bank
  output wire [DC_BANKS*DC_ROW_BITS-1:0] data_rdata;

  localparam WQ_WAIT_W = $clog2(DC_WQ_WAIT_MAX + 1);
  localparam LD_REFUSE_W = $clog2(DC_LD_BANK_MAX + 1);

  // ===========================================================================
  // Write-queue wait
  // ===========================================================================
  // Cycles the head has asked for its bank without a grant. Once it reaches
  // the bound the head goes ahead of loads.
  reg  [WQ_WAIT_W-1:0] wq_wait_q;
  wire                 wq_urgent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wait_q <= {WQ_WAIT_W{1'b0}};
    end else if (!stp_wq_req || data_wq_gnt) begin
      wq_wait_q <= {WQ_WAIT_W{1'b0}};
    end else if (!wq_urgent) begin
      wq_wait_q <= wq_wait_q + 1'b1;
    end
  end

  assign wq_urgent = wq_wait_q == DC_WQ_WAIT_MAX[WQ_WAIT_W-1:0];

  // ===========================================================================
  // Load refusals in a row
  // ===========================================================================
  // Each port counts its refusals for one bank. At the bound the write queue
  // keeps off that bank in the next cycle the port asks for it, because the
  // drains of the other thread can keep an urgent head busy without end.
  reg  [DC_LD_PORTS*LD_REFUSE_W-1:0] refuse_cnt_q;
  reg  [  DC_LD_PORTS*DC_BANK_W-1:0] refuse_bank_q;
  wire [            DC_LD_PORTS-1:0] refuse_full;

  genvar port;
  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_refuse
      wire [LD_REFUSE_W-1:0] count;
      wire [  DC_BANK_W-1:0] bank;
      wire                   same_bank;
      wire                   refused;
      wire                   granted;

      assign count             = refuse_cnt_q[port*LD_REFUSE_W+:LD_REFUSE_W];
      assign bank              = ldp_bank_l1[port*DC_BANK_W+:DC_BANK_W];
      assign same_bank         = refuse_bank_q[port*DC_BANK_W+:DC_BANK_W] == bank;
      assign refused           = ldp_bank_req_l1[port] && !data_ld_gnt_l1[port];
      assign granted           = ldp_bank_req_l1[port] && data_ld_gnt_l1[port];

      assign refuse_full[port] = count == DC_LD_BANK_MAX[LD_REFUSE_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          refuse_cnt_q[port*LD_REFUSE_W+:LD_REFUSE_W] <= {LD_REFUSE_W{1'b0}};
          refuse_bank_q[port*DC_BANK_W+:DC_BANK_W]    <= {DC_BANK_W{1'b0}};
        end else if (granted) begin
          refuse_cnt_q[port*LD_REFUSE_W+:LD_REFUSE_W] <= {LD_REFUSE_W{1'b0}};
        end else if (refused && same_bank && (count != {LD_REFUSE_W{1'b0}})) begin
          if (!refuse_full[port]) begin
            refuse_cnt_q[port*LD_REFUSE_W+:LD_REFUSE_W] <= count + 1'b1;
          end
        end else if (refused) begin
          refuse_cnt_q[port*LD_REFUSE_W+:LD_REFUSE_W] <= {{(LD_REFUSE_W - 1) {1'b0}}, 1'b1};
          refuse_bank_q[port*DC_BANK_W+:DC_BANK_W]    <= bank;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Bank arbiter
  // ===========================================================================
  // Priority per bank: line read, fill beat, urgent write-queue head, loads,
  // write-queue head. The line read holds both banks of its set from flops
  // only, and the load requests, which come from the tag compare, enter last.
  reg                             turn_q;
  wire [            DC_BANKS-1:0] conflict_done;
  wire [            DC_BANKS-1:0] wq_gnt;
  wire [DC_BANKS*DC_LD_PORTS-1:0] ld_gnt;
  wire                            same_row;

  assign same_row = ldp_row_l1[0+:DC_ROW_W] == ldp_row_l1[DC_ROW_W+:DC_ROW_W];

  genvar bank;
  generate
    for (bank = 0; bank < DC_BANKS; bank = bank + 1) begin : g_bank
      localparam [DC_BANK_W-1:0] BANK_ID = bank;

      wire                   hold;
      wire                   fill;
      wire                   wq_here;
      wire [DC_LD_PORTS-1:0] ld_here;
      wire [DC_LD_PORTS-1:0] ld_req;
      wire [DC_LD_PORTS-1:0] armed;
      wire                   yield;
      wire                   wq_first;
      wire                   ld_open;
      wire                   conflict;
      wire [DC_LD_PORTS-1:0] gnt;
      wire                   ce;
      wire                   we;
      wire [   DC_ROW_W-1:0] addr;
      wire                   ld_pick0;
      wire [   DC_ROW_W-1:0] ld_row;
      wire [DC_ROW_BITS-1:0] wdata;

      // requests on this bank
      assign hold    = stp_lread_s1 && (stp_lread_set_s1[0] == BANK_ID[DC_BANK_W-1]);
      assign fill    = mshr_fwr && (mshr_fwr_bank == BANK_ID);
      assign wq_here = stp_wq_req && (stp_wq_bank == BANK_ID);

      for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_port
        assign ld_here[port] = ldp_bank_l1[port*DC_BANK_W+:DC_BANK_W] == BANK_ID;
        assign armed[port]   = refuse_full[port] && ld_here[port] &&
            (refuse_bank_q[port*DC_BANK_W+:DC_BANK_W] == BANK_ID);
      end

      assign ld_req = ldp_bank_req_l1 & ld_here;
      assign yield = |(armed & ldp_bank_req_l1);

      // grants
      assign wq_first = wq_here && wq_urgent && !yield;
      assign ld_open = !hold && !fill && !wq_first;
      assign conflict = (&ld_req) && !same_row;

      assign gnt[0] = ld_req[0] && ld_open && !(conflict && turn_q);
      assign gnt[1] = ld_req[1] && ld_open && !(conflict && !turn_q);

      assign wq_gnt[bank] = wq_here && !hold && !fill && (wq_first || !(|ld_req));
      assign conflict_done[bank] = conflict && ld_open;

      assign ld_gnt[bank*DC_LD_PORTS+:DC_LD_PORTS] = gnt;

      // Macro pins. The load row and the enable avoid the full grant, because
      // the load requests arrive last.
      assign ld_pick0 = ld_req[0] && !(ld_req[1] && turn_q);
      assign ld_row = ld_pick0 ? ldp_row_l1[0+:DC_ROW_W] : ldp_row_l1[DC_ROW_W+:DC_ROW_W];
      assign ce = hold || fill || wq_here || (|ld_req);
      assign we = !hold && (fill || (wq_gnt[bank] && stp_wq_write));
      assign addr     = hold ? {stp_lread_set_s1[DC_SET_W-1:1], stp_lread_way_s1} :
                        fill ? mshr_fwr_row :
                        wq_gnt[bank] ? stp_wq_row : ld_row;
      assign wdata = fill ? link_d_data : stp_wq_wdata;

      assign data_hold_bank[bank] = hold;

      nas_dc_data_ram u_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(data_rdata[bank*DC_ROW_BITS+:DC_ROW_BITS])
      );
    end
  endgenerate

  // grant of a port on any bank
  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_ld_gnt
      wire [DC_BANKS-1:0] by_bank;

      for (bank = 0; bank < DC_BANKS; bank = bank + 1) begin : g_bank
        assign by_bank[bank] = ld_gnt[bank*DC_LD_PORTS+port];
      end

      assign data_ld_gnt_l1[port] = |by_bank;
    end
  endgenerate

  assign data_wq_gnt = |wq_gnt;

  // ---------------------------------------------------------------------------
  // Load turn
  // ---------------------------------------------------------------------------
  // Two loads of one bank and different rows take turns. The turn moves only
  // when a load got the bank.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (|conflict_done) begin
      turn_q <= !turn_q;
    end
  end

endmodule
