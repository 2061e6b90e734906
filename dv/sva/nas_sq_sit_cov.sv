// =============================================================================
// nas_sq_sit_cov.sv : store index table update outcomes
// =============================================================================

module nas_sq_sit_cov (
    clk,
    rst_n,
    upd_valid_q,
    upd_bucket_floor,
    upd_word_here,
    any_older,
    store_enter,
    store_pos,
    evict,
    refuse_order,
    refuse_floor,
    floor_set,
    word_take,
    word_same
);

`include "nas_params.vh"
  localparam WAY_CNT_W = $clog2(SIT_WAYS + 1);

  input logic                 clk;
  input logic                 rst_n;
  input logic                 upd_valid_q;
  input logic                 upd_bucket_floor;
  input logic                 upd_word_here;
  input logic                 any_older;
  input logic                 store_enter;
  input logic [WAY_CNT_W-1:0] store_pos;
  input logic                 evict;
  input logic                 refuse_order;
  input logic                 refuse_floor;
  input logic                 floor_set;
  input logic                 word_take;
  input logic                 word_same;

  // ===========================================================================
  // Insert position
  // ===========================================================================
  logic entered;

  assign entered = upd_valid_q && store_enter;

  c_sit_insert_way0 : cover property (@(posedge clk) disable iff (!rst_n)
      entered && (store_pos == WAY_CNT_W'(0)));
  c_sit_insert_way1 : cover property (@(posedge clk) disable iff (!rst_n)
      entered && (store_pos == WAY_CNT_W'(1)));
  c_sit_insert_way2 : cover property (@(posedge clk) disable iff (!rst_n)
      entered && (store_pos == WAY_CNT_W'(2)));
  c_sit_insert_way3 : cover property (@(posedge clk) disable iff (!rst_n)
      entered && (store_pos == WAY_CNT_W'(3)));

  // ===========================================================================
  // Eviction, refusals and the floor
  // ===========================================================================
  // A store that would be the oldest way of a bucket with a free way meets the
  // floor: refused below it, entered above it.
  c_sit_evict : cover property (@(posedge clk) disable iff (!rst_n)
      upd_valid_q && evict);
  c_sit_refuse_order : cover property (@(posedge clk) disable iff (!rst_n)
      upd_valid_q && refuse_order);
  c_sit_refuse_floor : cover property (@(posedge clk) disable iff (!rst_n)
      upd_valid_q && refuse_floor);
  c_sit_floor_pass : cover property (@(posedge clk) disable iff (!rst_n)
      entered && !any_older && (upd_bucket_floor || upd_word_here));

  // a drop of the word floor's own word, and one the bucket floor takes
  // because the word floor holds another word
  c_sit_drop_word : cover property (@(posedge clk) disable iff (!rst_n)
      floor_set && word_same);
  c_sit_drop_bucket : cover property (@(posedge clk) disable iff (!rst_n)
      floor_set && !word_take);

endmodule

bind nas_sq_sit nas_sq_sit_cov u_cov (.*);
