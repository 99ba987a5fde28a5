// Tier key template and hash

module ldn_tier_key
  import ldn_pkg::*;
  import ldn_hash_pkg::*;
(
    input logic clk,

    // Stage 5
    input logic [    TEMPLATE_W-1:0]                 key,
    input logic [TEMPLATE_IDX_W-1:0]                 template_idx,
    input logic [ NUM_TEMPLATES-1:0][TEMPLATE_W-1:0] templates,
    input logic [        SEED_W-1:0]                 seed,

    // Stage 12
    output logic [HASH_W-1:0] digest
);

  localparam int unsigned STAGES_PER_WORD = HASH_ROUNDS / HASH_ROUNDS_PER_STAGE;
  localparam int unsigned HASH_STAGES = KEY_WORDS * STAGES_PER_WORD;

  typedef logic [KEY_WORDS-1:0][HASH_W-1:0] key_words_t;

  logic        [TEMPLATE_W-1:0] masked;
  key_words_t                   words     [HASH_STAGES];
  hash_state_t                  state     [HASH_STAGES];
  hash_state_t                  state_next[HASH_STAGES];

  // Mask the key with the profile's template
  assign masked = key & templates[template_idx];

  always_ff @(posedge clk) begin
    words[0] <= {HASH_W'(masked[TEMPLATE_W-1:2*HASH_W]), masked[2*HASH_W-1:0]};
  end

  assign state[0] = hash_init(seed);

  // Run two rounds a stage, taking in a new word every second stage
  for (genvar i = 0; i < HASH_STAGES; i++) begin : g_stage
    localparam int unsigned WORD = i / STAGES_PER_WORD;
    localparam int unsigned FIRST = (i % STAGES_PER_WORD) * HASH_ROUNDS_PER_STAGE;

    always_comb begin
      state_next[i] = state[i];
      if (FIRST == 0) begin
        state_next[i].left = state[i].left ^ words[i][WORD];
      end
      state_next[i] = hash_rounds(state_next[i], FIRST, HASH_ROUNDS_PER_STAGE);
    end

    if (i + 1 < HASH_STAGES) begin : g_carry
      always_ff @(posedge clk) begin
        words[i+1] <= words[i];
        state[i+1] <= state_next[i];
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        digest <= state_next[i].left ^ state_next[i].right;
      end
    end
  end

endmodule
