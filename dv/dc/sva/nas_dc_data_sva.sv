// =============================================================================
// nas_dc_data_sva.sv : bound checker for nas_dc_data
// =============================================================================

module nas_dc_data_sva (
    clk,
    rst_n,
    stp_lread_s1,
    stp_lread_set_s1,
    data_hold_bank,
    mshr_fwr,
    mshr_fwr_bank,
    stp_wq_req,
    stp_wq_write,
    stp_wq_bank,
    stp_wq_row,
    data_wq_gnt,
    ldp_bank_req_l1,
    ldp_bank_l1,
    ldp_row_l1,
    data_ld_gnt_l1
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic stp_lread_s1;
  input logic [DC_SET_W-1:0] stp_lread_set_s1;
  input logic [DC_BANKS-1:0] data_hold_bank;
  input logic mshr_fwr;
  input logic [DC_BANK_W-1:0] mshr_fwr_bank;
  input logic stp_wq_req;
  input logic stp_wq_write;
  input logic [DC_BANK_W-1:0] stp_wq_bank;
  input logic [DC_ROW_W-1:0] stp_wq_row;
  input logic data_wq_gnt;
  input logic [DC_LD_PORTS-1:0] ldp_bank_req_l1;
  input logic [DC_LD_PORTS*DC_BANK_W-1:0] ldp_bank_l1;
  input logic [DC_LD_PORTS*DC_ROW_W-1:0] ldp_row_l1;
  input logic [DC_LD_PORTS-1:0] data_ld_gnt_l1;

  // ===========================================================================
  // Users of each bank
  // ===========================================================================
  logic [DC_BANK_W-1:0] ld_bank       [DC_LD_PORTS];
  logic [ DC_ROW_W-1:0] ld_row        [DC_LD_PORTS];
  logic [ DC_BANKS-1:0] fill_bank;
  logic [ DC_BANKS-1:0] wq_bank;
  logic [ DC_BANKS-1:0] ld_bank_gnt   [DC_LD_PORTS];
  logic [ DC_BANKS-1:0] hold_expected;

  always_comb begin
    fill_bank = '0;
    wq_bank   = '0;
    if (mshr_fwr) fill_bank[mshr_fwr_bank] = 1'b1;
    if (data_wq_gnt) wq_bank[stp_wq_bank] = 1'b1;
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      ld_bank[p]     = ldp_bank_l1[p*DC_BANK_W+:DC_BANK_W];
      ld_row[p]      = ldp_row_l1[p*DC_ROW_W+:DC_ROW_W];
      ld_bank_gnt[p] = '0;
      if (data_ld_gnt_l1[p]) ld_bank_gnt[p][ld_bank[p]] = 1'b1;
    end
    hold_expected = '0;
    if (stp_lread_s1) begin
      hold_expected[{stp_lread_set_s1[0], 1'b0}] = 1'b1;
      hold_expected[{stp_lread_set_s1[0], 1'b1}] = 1'b1;
    end
  end

  // ===========================================================================
  // Checker state: waits and refusals in a row
  // ===========================================================================
  int                     wq_wait;
  int                     refusals    [DC_LD_PORTS];
  logic [  DC_BANK_W-1:0] refused_bank[DC_LD_PORTS];
  logic [DC_LD_PORTS-1:0] starved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wait <= 0;
      for (int p = 0; p < DC_LD_PORTS; p++) begin
        refusals[p]     <= 0;
        refused_bank[p] <= '0;
      end
    end else begin
      wq_wait <= (stp_wq_req && !data_wq_gnt) ? wq_wait + 1 : 0;
      for (int p = 0; p < DC_LD_PORTS; p++) begin
        if (ldp_bank_req_l1[p] && data_ld_gnt_l1[p]) begin
          refusals[p] <= 0;
        end else if (ldp_bank_req_l1[p]) begin
          refusals[p] <= (refusals[p] > 0 && refused_bank[p] == ld_bank[p]) ? refusals[p] + 1 : 1;
          refused_bank[p] <= ld_bank[p];
        end
      end
    end
  end

  // a port at the refusal bound asking again for the same bank
  always_comb begin
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      starved[p] = ldp_bank_req_l1[p] && refusals[p] >= DC_LD_BANK_MAX &&
          refused_bank[p] == ld_bank[p];
    end
  end

  // ===========================================================================
  // One row per bank and cycle
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < DC_BANKS; bank++) begin : g_bank
      a_one_user :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {
            data_hold_bank[bank],
            fill_bank[bank],
            wq_bank[bank],
            ld_bank_gnt[0][bank] || ld_bank_gnt[1][bank]
          }
      ));

      a_loads_one_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          ld_bank_gnt[0][bank] && ld_bank_gnt[1][bank] |-> ld_row[0] == ld_row[1]);
    end
  endgenerate

  a_hold_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) data_hold_bank == hold_expected);

  a_macro_address_known :
  assert property (@(posedge clk) disable iff (!rst_n) (stp_lread_s1 |-> !$isunknown(
      stp_lread_set_s1
  )) and(data_wq_gnt |-> !$isunknown(
      {stp_wq_write, stp_wq_row}
  )));

  a_fill_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fwr |-> !data_hold_bank[mshr_fwr_bank]);

  a_wq_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) data_wq_gnt |-> stp_wq_req);

  a_ld_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (data_ld_gnt_l1 & ~ldp_bank_req_l1) == '0);

  // ===========================================================================
  // No idle bank while someone asks
  // ===========================================================================
  // A load is refused only for a line read, a fill beat, the write queue or
  // the other port reading another row of the bank.
  generate
    for (genvar p = 0; p < DC_LD_PORTS; p++) begin : g_port
      a_ld_work_conserving :
      assert property (@(posedge clk) disable iff (!rst_n)
          ldp_bank_req_l1[p] && !data_hold_bank[ld_bank[p]] && !fill_bank[ld_bank[p]] &&
          !wq_bank[ld_bank[p]] && !ld_bank_gnt[1-p][ld_bank[p]] |-> data_ld_gnt_l1[p]);

      // the write queue keeps off the bank of a port at the refusal bound
      a_ld_refusal_bound :
      assert property (@(posedge clk) disable iff (!rst_n) starved[p] |-> !wq_bank[ld_bank[p]]);
    end
  endgenerate

  a_wq_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_wq_req && !data_hold_bank[stp_wq_bank] && !fill_bank[stp_wq_bank] &&
      !ld_bank_gnt[0][stp_wq_bank] && !ld_bank_gnt[1][stp_wq_bank] |-> data_wq_gnt);

  // A head that has waited the bound goes ahead of loads, unless a port at the
  // refusal bound asks for that bank.
  logic wq_yielded;

  assign wq_yielded = (starved[0] && ld_bank[0] == stp_wq_bank) ||
      (starved[1] && ld_bank[1] == stp_wq_bank);

  a_wq_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_wq_req && wq_wait >= DC_WQ_WAIT_MAX && !data_hold_bank[stp_wq_bank] &&
      !fill_bank[stp_wq_bank] && !wq_yielded |-> data_wq_gnt);

  // two loads to different banks or to one row both proceed on free banks
  a_two_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      &ldp_bank_req_l1 && (ld_bank[0] != ld_bank[1] || ld_row[0] == ld_row[1]) &&
      !data_hold_bank[ld_bank[0]] && !data_hold_bank[ld_bank[1]] &&
      !fill_bank[ld_bank[0]] && !fill_bank[ld_bank[1]] &&
      !wq_bank[ld_bank[0]] && !wq_bank[ld_bank[1]] |-> &data_ld_gnt_l1);

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_line_read :
  cover property (@(posedge clk) disable iff (!rst_n) stp_lread_s1);

  c_fill_beat :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_fwr);

  c_wq_write :
  cover property (@(posedge clk) disable iff (!rst_n) data_wq_gnt && stp_wq_write);

  c_wq_urgent :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_wq_gnt && wq_wait >= DC_WQ_WAIT_MAX && |ldp_bank_req_l1);

  c_ld_starved :
  cover property (@(posedge clk) disable iff (!rst_n) |starved);

  c_ld_shared_row :
  cover property (@(posedge clk) disable iff (!rst_n) &data_ld_gnt_l1 && ld_bank[0] == ld_bank[1]);

  c_ld_conflict :
  cover property (@(posedge clk) disable iff (!rst_n)
      &ldp_bank_req_l1 && ld_bank[0] == ld_bank[1] && ld_row[0] != ld_row[1]);

endmodule

bind nas_dc_data nas_dc_data_sva u_sva (.*);
