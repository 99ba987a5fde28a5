// Register address map

module ldn_csr_map
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
) (
    input  logic [  CSR_ADDR_W-1:0] addr,
    output logic                    mapped,
    output logic [WINDOW_IDX_W-1:0] window
);

  localparam int unsigned WINDOW_SEL_W = CSR_ADDR_W - WINDOW_ADDR_W;
  localparam int unsigned COLUMN_W = 3;
  localparam logic [WORD_ADDR_W-1:0] INGRESS_TIME_WORD = WORD_ADDR_W'(INGRESS_TIME_BASE >> 2);
  localparam logic [WORD_ADDR_W-1:0] TEMPLATE_FIRST = WORD_ADDR_W'(INGRESS_TEMPLATE_BASE >> 2);
  localparam logic [WORD_ADDR_W-1:0] TEMPLATE_END = WORD_ADDR_W'(
      (32'(INGRESS_TEMPLATE_BASE) + NUM_TEMPLATES * TEMPLATE_STRIDE) >> 2);
  localparam logic [WORD_ADDR_W-1:0] CTR_COMMAND_END = WORD_ADDR_W'((32'(CTR_CMD) >> 2) + 1);
  localparam logic [WORD_ADDR_W-1:0] CTR_RESULT_FIRST = WORD_ADDR_W'(CTR_RESULT_BASE >> 2);
  localparam logic [WORD_ADDR_W-1:0] CTR_RESULT_END = WORD_ADDR_W'(
      (32'(CTR_RESULT_BASE) + MAX_TIERS * CTR_RESULT_STRIDE) >> 2);
  localparam logic [WORD_ADDR_W-1:0] STAT_RESULT_FIRST = WORD_ADDR_W'(STAT_RESULT_BASE >> 2);
  localparam logic [WORD_ADDR_W-1:0] STAT_RESULT_END = WORD_ADDR_W'(
      STAT_RESULT_FIRST + STAT_RESULT_WORDS);

  logic [WINDOW_SEL_W-1:0] window_sel;
  logic [ WORD_ADDR_W-1:0] word;
  logic [    COLUMN_W-1:0] column;
  logic                    global_hit;
  logic                    ingress_hit;
  logic                    counter_hit;
  logic                    stats_hit;
  logic [             1:0] unused_lanes;

  // Split the address; the byte lane bits are ignored
  assign window_sel = addr[CSR_ADDR_W-1:WINDOW_ADDR_W];
  assign word = addr[WINDOW_ADDR_W-1:2];
  assign column = word[COLUMN_W-1:0];
  assign window = window_sel[WINDOW_IDX_W-1:0];
  assign unused_lanes = addr[1:0];

  // Registers of each window
  always_comb begin
    unique case (word)
      WORD_ADDR_W'(GLOBAL_ID >> 2),
      WORD_ADDR_W'(GLOBAL_VERSION >> 2),
      WORD_ADDR_W'(GLOBAL_CONFIG >> 2),
      WORD_ADDR_W'(GLOBAL_CTRL >> 2),
      WORD_ADDR_W'(GLOBAL_STATUS >> 2),
      WORD_ADDR_W'(GLOBAL_IRQ_STATUS >> 2),
      WORD_ADDR_W'(GLOBAL_IRQ_ENABLE >> 2):
      global_hit = 1'b1;
      default: global_hit = 1'b0;
    endcase
  end

  assign ingress_hit = (word < WORD_ADDR_W'(INGRESS_SEED_WORDS)) ||
      (word >= INGRESS_TIME_WORD && word < INGRESS_TIME_WORD + WORD_ADDR_W'(INGRESS_TIME_WORDS)) ||
      (word >= TEMPLATE_FIRST && word < TEMPLATE_END && column < COLUMN_W'(TEMPLATE_WORDS));

  assign counter_hit = (word < CTR_COMMAND_END) ||
      (word >= CTR_RESULT_FIRST && word < CTR_RESULT_END && column < COLUMN_W'(CTR_RESULT_WORDS));

  assign stats_hit = (word == WORD_ADDR_W'(STAT_POLICY >> 2)) ||
      (word == WORD_ADDR_W'(STAT_CMD >> 2)) ||
      (word >= STAT_RESULT_FIRST && word < STAT_RESULT_END);

  // Pick the window's own test; anything else answers DECERR
  always_comb begin
    mapped = 1'b0;
    if (window_sel < WINDOW_SEL_W'(NUM_WINDOWS)) begin
      unique case (window)
        WINDOW_GLOBAL: mapped = global_hit;
        WINDOW_INGRESS: mapped = ingress_hit;
        WINDOW_CLASSIFY: mapped = word < WORD_ADDR_W'(CLASSIFY_WORDS);
        WINDOW_POLICY: mapped = word < WORD_ADDR_W'(POLICY_WORDS);
        WINDOW_COUNTER: mapped = counter_hit;
        WINDOW_EVENT: mapped = HAS_EVENT && word < WORD_ADDR_W'(EVENT_WORDS);
        WINDOW_STATS: mapped = HAS_STATS && stats_hit;
        default: mapped = 1'b0;
      endcase
    end
  end

endmodule
