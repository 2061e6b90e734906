// =============================================================================
// nas_alloc_room_rule.svh : reference room rule of one queue
// =============================================================================

// Returns the room codes of both threads and, in the top bit, whether the
// turn flips. Included by the room checker and by the room unit's formal
// harness, which both queue sizes share.
function automatic logic [NAS_THREADS*ROOM_W:0] room_rule(
    input int                     held0,
    input int                     held1,
    input logic [NAS_THREADS-1:0] blocked,
    input logic [NAS_THREADS-1:0] capped,
    input logic                   flushed,
    input logic                   turn,
    input int                     min,
    input int                     pool);
  int                            held [NAS_THREADS];
  int                            own  [NAS_THREADS];
  int                            lack [NAS_THREADS];
  int                            share[NAS_THREADS];
  int                            free_pool;
  int                            half_pool;
  logic                          flip;
  logic [NAS_THREADS*ROOM_W-1:0] result;

  held[0]   = held0;
  held[1]   = held1;
  free_pool = pool;
  flip      = 1'b0;

  // own entries, then what each thread lacks of two
  for (int t = 0; t < NAS_THREADS; t++) begin
    own[t] = (held[t] < min) ? min - held[t] : 0;
    if (own[t] > 2) own[t] = 2;
    if (held[t] > min) free_pool = free_pool - (held[t] - min);
    if (blocked[t]) own[t] = 0;
    lack[t]  = (blocked[t] || capped[t]) ? 0 : 2 - own[t];
    share[t] = lack[t];
  end
  half_pool = free_pool >>> 1;

  // short pool
  if (flushed) begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (share[t] > free_pool) share[t] = free_pool;
    end
  end else if (lack[0] + lack[1] <= free_pool) begin
    share[0] = lack[0];
    share[1] = lack[1];
  end else if (lack[0] <= half_pool) begin
    share[1] = free_pool - lack[0];
  end else if (lack[1] <= half_pool) begin
    share[0] = free_pool - lack[1];
  end else begin
    share[0] = half_pool;
    share[1] = half_pool;
    if ((free_pool & 1) != 0) begin
      share[turn] = half_pool + 1;
      flip        = 1'b1;
    end
  end

  for (int t = 0; t < NAS_THREADS; t++) begin
    result[t*ROOM_W+:ROOM_W] = ROOM_W'(own[t] + share[t]);
  end
  return {flip, result};
endfunction
