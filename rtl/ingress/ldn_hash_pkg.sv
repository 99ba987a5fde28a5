// Keyed hash rounds

package ldn_hash_pkg;
  import ldn_pkg::*;

  localparam logic [HASH_ROUNDS-1:0][HASH_W-1:0] HASH_CONST = {
    64'hD6E8FEB86659FD93, 64'h94D049BB133111EB, 64'hBF58476D1CE4E5B9, 64'h9E3779B97F4A7C15
  };

  // Rounds run per pipeline stage
  localparam int unsigned HASH_ROUNDS_PER_STAGE = 2;

  typedef struct packed {
    logic [HASH_W-1:0] right;
    logic [HASH_W-1:0] left;
  } hash_state_t;

  function automatic logic [HASH_W-1:0] rotl(input logic [HASH_W-1:0] x, input int unsigned n);
    return (x << n) | (x >> (HASH_W - n));
  endfunction

  function automatic logic [HASH_W-1:0] hash_mix(input logic [HASH_W-1:0] x);
    return (rotl(x, 1) & rotl(x, 8)) ^ rotl(x, 2) ^ rotl(x, 19) ^ rotl(x, 41);
  endfunction

  // Start a hash from its seed
  function automatic hash_state_t hash_init(input logic [SEED_W-1:0] seed);
    hash_state_t state;
    state.left  = seed[HASH_W-1:0];
    state.right = seed[SEED_W-1:HASH_W];
    return state;
  endfunction

  // Run rounds first .. first + count - 1 of one word
  function automatic hash_state_t hash_rounds(input hash_state_t state, input int unsigned first,
                                              input int unsigned count);
    hash_state_t next;
    next = state;
    for (int unsigned j = first; j < first + count; j++) begin
      next = '{right: next.left, left: next.right ^ hash_mix(next.left) ^ HASH_CONST[j]};
    end
    return next;
  endfunction

endpackage
