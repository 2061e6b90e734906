// =============================================================================
// nas_dc_tag_sva.sv : bound checker for nas_dc_tag
// =============================================================================

module nas_dc_tag_sva (
    clk,
    rst_n,
    ldp_valid_l0,
    ldp_set_l0,
    stp_rd_s0,
    stp_set_s0,
    stp_tag_wr_s1,
    stp_tag_set_s1,
    stp_tag_way_s1,
    tag_tags_l1,
    tag_valid_l1,
    tag_unique_l1,
    tag_tags_s1,
    tag_valid_s1,
    tag_unique_s1,
    tag_dirty_s1,
    stp_st_we_s1,
    stp_st_set_s1,
    stp_st_way_s1,
    stp_st_valid_s1,
    stp_st_unique_s1,
    stp_st_line_s1,
    l1inv_valid,
    l1inv_line,
    stp_dirty_we_s1,
    stp_dirty_set_s1,
    stp_dirty_way_s1,
    ldp_touch_l1,
    ldp_touch_set_l1,
    ldp_touch_way_l1,
    stp_touch_s1,
    stp_touch_set_s1,
    stp_touch_way_s1,
    ldp0_lock_set_l2,
    ldp0_lock_set_set_l2,
    ldp0_lock_set_way_l2,
    ldp0_lock_set_line_l2,
    stp_unlock_s1,
    valid_q,
    unique_q,
    dirty_q,
    ldp_set_sel_l1_q,
    stp_set_sel_s1_q,
    lock_valid_q,
    lock_set_q,
    lock_way_q,
    lock_line_q,
    plru_q
);

  `include "nas_dc_params.vh"

  localparam LINES = DC_SETS * DC_WAYS;
  localparam LINE_IDX_W = DC_SET_W + DC_WAY_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic [DC_LD_PORTS-1:0] ldp_valid_l0;
  input logic [DC_LD_PORTS*DC_SET_W-1:0] ldp_set_l0;
  input logic stp_rd_s0;
  input logic [DC_SET_W-1:0] stp_set_s0;
  input logic stp_tag_wr_s1;
  input logic [DC_SET_W-1:0] stp_tag_set_s1;
  input logic [DC_WAY_W-1:0] stp_tag_way_s1;
  input logic [DC_LD_PORTS*DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  input logic [DC_LD_PORTS*DC_WAYS-1:0] tag_valid_l1;
  input logic [DC_LD_PORTS*DC_WAYS-1:0] tag_unique_l1;
  input logic [DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  input logic [DC_WAYS-1:0] tag_valid_s1;
  input logic [DC_WAYS-1:0] tag_unique_s1;
  input logic [DC_WAYS-1:0] tag_dirty_s1;
  input logic stp_st_we_s1;
  input logic [DC_SET_W-1:0] stp_st_set_s1;
  input logic [DC_WAY_W-1:0] stp_st_way_s1;
  input logic stp_st_valid_s1;
  input logic stp_st_unique_s1;
  input logic [DC_LINE_W-1:0] stp_st_line_s1;
  input logic l1inv_valid;
  input logic [DC_LINE_W-1:0] l1inv_line;
  input logic stp_dirty_we_s1;
  input logic [DC_SET_W-1:0] stp_dirty_set_s1;
  input logic [DC_WAY_W-1:0] stp_dirty_way_s1;
  input logic [DC_LD_PORTS-1:0] ldp_touch_l1;
  input logic [DC_LD_PORTS*DC_SET_W-1:0] ldp_touch_set_l1;
  input logic [DC_LD_PORTS*DC_WAY_W-1:0] ldp_touch_way_l1;
  input logic stp_touch_s1;
  input logic [DC_SET_W-1:0] stp_touch_set_s1;
  input logic [DC_WAY_W-1:0] stp_touch_way_s1;
  input logic ldp0_lock_set_l2;
  input logic [DC_SET_W-1:0] ldp0_lock_set_set_l2;
  input logic [DC_WAY_W-1:0] ldp0_lock_set_way_l2;
  input logic [DC_LINE_W-1:0] ldp0_lock_set_line_l2;
  input logic stp_unlock_s1;
  input logic [LINES-1:0] valid_q;
  input logic [LINES-1:0] unique_q;
  input logic [LINES-1:0] dirty_q;
  input logic [DC_LD_PORTS*DC_SETS-1:0] ldp_set_sel_l1_q;
  input logic [DC_SETS-1:0] stp_set_sel_s1_q;
  input logic lock_valid_q;
  input logic [DC_SET_W-1:0] lock_set_q;
  input logic [DC_WAY_W-1:0] lock_way_q;
  input logic [DC_LINE_W-1:0] lock_line_q;
  input logic [DC_SETS*DC_PLRU_W-1:0] plru_q;

  // ===========================================================================
  // Line indexes
  // ===========================================================================
  logic [LINE_IDX_W-1:0] st_index;
  logic [LINE_IDX_W-1:0] dirty_index;
  logic [LINE_IDX_W-1:0] lock_index;
  logic [LINE_IDX_W-1:0] lock_set_index;

  assign st_index       = {stp_st_set_s1, stp_st_way_s1};
  assign dirty_index    = {stp_dirty_set_s1, stp_dirty_way_s1};
  assign lock_index     = {lock_set_q, lock_way_q};
  assign lock_set_index = {ldp0_lock_set_set_l2, ldp0_lock_set_way_l2};

  // ===========================================================================
  // Set reads
  // ===========================================================================
  // The unit reads the state through one-hot set registers. The checker keeps
  // the set numbers and compares the reads with plain indexing.
  logic [DC_LD_PORTS*DC_SET_W-1:0] ref_set_l1;
  logic [            DC_SET_W-1:0] ref_set_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_set_l1 <= '0;
      ref_set_s1 <= '0;
    end else begin
      for (int port = 0; port < DC_LD_PORTS; port++) begin
        if (ldp_valid_l0[port])
          ref_set_l1[port*DC_SET_W+:DC_SET_W] <= ldp_set_l0[port*DC_SET_W+:DC_SET_W];
      end
      if (stp_rd_s0) ref_set_s1 <= stp_set_s0;
    end
  end

  a_set_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      ldp_set_sel_l1_q[0+:DC_SETS]
  ) && $onehot(
      ldp_set_sel_l1_q[DC_SETS+:DC_SETS]
  ) && $onehot(
      stp_set_sel_s1_q
  ));

  generate
    for (genvar port = 0; port < DC_LD_PORTS; port++) begin : g_read_l1
      a_read_l1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          tag_valid_l1[port*DC_WAYS+:DC_WAYS] ==
          valid_q[ref_set_l1[port*DC_SET_W+:DC_SET_W]*DC_WAYS+:DC_WAYS] &&
          tag_unique_l1[port*DC_WAYS+:DC_WAYS] ==
          unique_q[ref_set_l1[port*DC_SET_W+:DC_SET_W]*DC_WAYS+:DC_WAYS]);
    end
  endgenerate

  a_read_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid_s1 == valid_q[ref_set_s1*DC_WAYS+:DC_WAYS] &&
      tag_unique_s1 == unique_q[ref_set_s1*DC_WAYS+:DC_WAYS] &&
      tag_dirty_s1 == dirty_q[ref_set_s1*DC_WAYS+:DC_WAYS]);

  // ===========================================================================
  // Line state
  // ===========================================================================
  a_unique_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (unique_q & ~valid_q) == '0);

  a_dirty_needs_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (dirty_q & ~unique_q) == '0);

  a_state_write_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_st_we_s1 && stp_st_unique_s1 |-> stp_st_valid_s1);

  // a state write and a drain's dirty write never share an S1 cycle
  a_one_state_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(stp_st_we_s1 && stp_dirty_we_s1));

  a_state_line_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_st_we_s1 |-> stp_st_line_s1[DC_SET_W-1:0] == stp_st_set_s1);

  a_dirty_on_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_dirty_we_s1 |-> valid_q[dirty_index] && unique_q[dirty_index]);

  // ===========================================================================
  // Invalidation port
  // ===========================================================================
  a_inv_was_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1inv_valid |-> stp_st_we_s1 && valid_q[st_index] && !stp_st_valid_s1);

  a_inv_every_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_st_we_s1 && valid_q[st_index] && !stp_st_valid_s1 |-> l1inv_valid);

  a_inv_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1inv_valid |-> !(lock_valid_q && lock_index == st_index));

  a_inv_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1inv_valid |-> l1inv_line == stp_st_line_s1 && !$isunknown(
      l1inv_line
  ));

  a_inv_gone_next :
  assert property (@(posedge clk) disable iff (!rst_n) l1inv_valid |=> !valid_q[$past(st_index)]);

  // ===========================================================================
  // Tag write
  // ===========================================================================
  // The write merges into the copy-2 row read in the cycle before, so that
  // read must be of the same set and nothing may read copy 2 in between.
  a_tag_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1 |-> $past(
      stp_rd_s0
  ) && $past(
      stp_set_s0
  ) == stp_tag_set_s1);

  a_tag_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1 |-> !stp_rd_s0);

  a_tag_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      stp_tag_wr_s1 |-> stp_st_we_s1 && stp_st_valid_s1 &&
      stp_st_set_s1 == stp_tag_set_s1 && stp_st_way_s1 == stp_tag_way_s1);

  a_tag_write_line :
  assert property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1 |-> !valid_q[{
    stp_tag_set_s1, stp_tag_way_s1
  }]);

  // A valid way read in a cycle without a tag write has a known tag.
  genvar port;
  genvar way;
  generate
    for (port = 0; port < DC_LD_PORTS; port++) begin : g_port
      for (way = 0; way < DC_WAYS; way++) begin : g_way
        a_tag_known_l1 :
        assert property (@(posedge clk) disable iff (!rst_n) $past(
            ldp_valid_l0[port] && !stp_tag_wr_s1
        ) && tag_valid_l1[port*DC_WAYS+way] |-> !$isunknown(
            tag_tags_l1[(port*DC_WAYS+way)*DC_TAG_W+:DC_TAG_W]
        ));
      end
    end
    for (way = 0; way < DC_WAYS; way++) begin : g_way_s1
      a_tag_known_s1 :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          stp_rd_s0 && !stp_tag_wr_s1
      ) && tag_valid_s1[way] |-> !$isunknown(
          tag_tags_s1[way*DC_TAG_W+:DC_TAG_W]
      ));
    end
  endgenerate

  // ===========================================================================
  // Lock
  // ===========================================================================
  a_lock_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) ldp0_lock_set_l2 |-> !lock_valid_q);

  a_lock_set_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldp0_lock_set_l2 |-> valid_q[lock_set_index] && unique_q[lock_set_index] &&
      ldp0_lock_set_line_l2[DC_SET_W-1:0] == ldp0_lock_set_set_l2);

  // a locked line stays held in E or M until its unlock
  a_lock_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid_q |-> valid_q[lock_index] && unique_q[lock_index] &&
      lock_line_q[DC_SET_W-1:0] == lock_set_q);

  a_lock_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldp0_lock_set_l2 |=> lock_valid_q && lock_line_q == $past(
      ldp0_lock_set_line_l2
  ));

  a_lock_no_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid_q && stp_st_we_s1 |-> st_index != lock_index);

  // ===========================================================================
  // Pseudo-LRU tree
  // ===========================================================================
  // The checker walks the tree of each set from the root. Every node on the
  // path of the touched way turns to the other side.
  function automatic logic [DC_PLRU_W-1:0] tree_touch(logic [DC_PLRU_W-1:0] bits,
                                                      logic [DC_WAY_W-1:0] touch_way);
    int node;
    node = 0;
    for (int level = DC_WAY_W - 1; level >= 0; level--) begin
      bits[node] = !touch_way[level];
      node       = 2 * node + 1 + int'(touch_way[level]);
    end
    return bits;
  endfunction

  logic [DC_SETS*DC_PLRU_W-1:0] tree_q;

  // touches of a cycle apply in port order, then the pipe's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
    end else begin
      logic [DC_SETS*DC_PLRU_W-1:0] tree;
      logic [DC_SET_W-1:0] set;
      tree = tree_q;
      for (int ld_port = 0; ld_port < DC_LD_PORTS; ld_port++) begin
        if (ldp_touch_l1[ld_port]) begin
          set = ldp_touch_set_l1[ld_port*DC_SET_W+:DC_SET_W];
          tree[set*DC_PLRU_W+:DC_PLRU_W] =
              tree_touch(tree[set*DC_PLRU_W+:DC_PLRU_W], ldp_touch_way_l1[ld_port*DC_WAY_W+:DC_WAY_W]);
        end
      end
      if (stp_touch_s1) begin
        tree[stp_touch_set_s1*DC_PLRU_W+:DC_PLRU_W] =
            tree_touch(tree[stp_touch_set_s1*DC_PLRU_W+:DC_PLRU_W], stp_touch_way_s1);
      end
      tree_q <= tree;
    end
  end

  // A touch of cycle c is in the tree that victim choices read from c+2.
  a_plru_tree :
  assert property (@(posedge clk) disable iff (!rst_n) plru_q == $past(tree_q));

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_inv :
  cover property (@(posedge clk) disable iff (!rst_n) l1inv_valid);

  c_tag_write :
  cover property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1);

  c_tag_write_load :
  cover property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1 && |ldp_valid_l0);

  c_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n)
      stp_st_we_s1 && !stp_tag_wr_s1 && stp_st_unique_s1 && valid_q[st_index] &&
      !unique_q[st_index]);

  c_lock_set :
  cover property (@(posedge clk) disable iff (!rst_n) ldp0_lock_set_l2);

  c_unlock_free :
  cover property (@(posedge clk) disable iff (!rst_n) stp_unlock_s1 && !lock_valid_q);

  c_touch_one_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      &ldp_touch_l1 && stp_touch_s1 &&
      ldp_touch_set_l1[0+:DC_SET_W] == ldp_touch_set_l1[DC_SET_W+:DC_SET_W] &&
      ldp_touch_set_l1[0+:DC_SET_W] == stp_touch_set_s1);

  c_touch_upper :
  cover property (@(posedge clk) disable iff (!rst_n) stp_touch_s1 && stp_touch_way_s1[DC_WAY_W-1]);

endmodule

bind nas_dc_tag nas_dc_tag_sva u_sva (.*);
