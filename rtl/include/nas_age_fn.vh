// =============================================================================
// nas_age_fn.vh : age and flush comparisons shared by every unit
// =============================================================================
//
// Included inside a module body after nas_params.vh. Tags and ROB tags carry a
// wrap bit, so the older of two live tags is the one whose difference is
// negative.

// tag_a is older than tag_b (per-thread LQ or SQ tag with wrap bit)
function automatic tag_older;
  input [TAG_W-1:0] tag_a;
  input [TAG_W-1:0] tag_b;
  reg   [TAG_W-1:0] diff;
  begin
    diff      = tag_a - tag_b;
    tag_older = diff[TAG_W-1];
  end
endfunction

// rob_a is older than rob_b
function automatic rob_older;
  input [ROB_TAG_W-1:0] rob_a;
  input [ROB_TAG_W-1:0] rob_b;
  reg   [ROB_TAG_W-1:0] diff;
  begin
    diff      = rob_a - rob_b;
    rob_older = diff[ROB_TAG_W-1];
  end
endfunction

// an op of (thread, rob_tag) is removed by a registered flush of kill_thread
// that removes kill_rob_tag and everything younger
function automatic flush_hit;
  input                 kill_valid;
  input [TID_W-1:0]     kill_thread;
  input [ROB_TAG_W-1:0] kill_rob_tag;
  input [TID_W-1:0]     thread;
  input [ROB_TAG_W-1:0] rob_tag;
  begin
    flush_hit = kill_valid && (thread == kill_thread) && !rob_older(rob_tag, kill_rob_tag);
  end
endfunction
