// Counter path update count proof

module ldn_ctr_path_count_formal
  import ldn_pkg::*;
#(
    parameter int unsigned KEY_SEL_W = 3,
    parameter int unsigned COST_SEL_W = 2,
    parameter int unsigned STEP_W = 2,
    parameter int unsigned LABEL_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Kind, key, cost and label step of each slot of one tier
    input logic                  fe_valid,
    input op_e                   op,
    input logic [ KEY_SEL_W-1:0] key,
    input logic [COST_SEL_W-1:0] cost,
    input logic [    STEP_W-1:0] label_step,

    // Way the scrubber checks next
    input logic                 scrub_row,
    input logic [WAY_IDX_W-1:0] scrub_way,

    // Policy settings, held constant
    input logic    count_denied,
    input action_e action,

    // Key followed by the proof, held constant
    input logic [KEY_SEL_W-1:0] track_key
);

  localparam int unsigned NUM_TIERS = 1;
  localparam int unsigned TABLE_ROWS = 2;
  localparam int unsigned WRITE_DELAY = STAGE_COMMIT + 1 - STAGE_TIER;
  localparam int unsigned DECISION_DELAY = STAGE_DECISION - STAGE_TIER;
  localparam logic [EXPIRY_W-1:0] NEVER_EXPIRES = EXPIRY_W'(1);

  typedef struct packed {
    logic                 request;
    logic                 clear;
    logic [KEY_SEL_W-1:0] key;
    logic [COST_W-1:0]    cost;
    logic [EPOCH_W-1:0]   label;
  } slot_info_t;

  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_ctr_rd_if rd[NUM_TIERS] ();
  ldn_ctr_wr_if wr[NUM_TIERS] ();
  ldn_scrub_if scrub[NUM_TIERS] ();
  ldn_dec_if dec ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stats ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  logic                    started = 1'b0;
  logic    [  LABEL_W-1:0] label;
  logic    [  LABEL_W-1:0] label_next;
  logic    [KEY_SEL_W-1:0] track_key_q;
  logic                    count_denied_q;
  action_e                 action_q;

  // Build each slot with one policy, a key tag per key, rows shared by several keys,
  // and an expiry that never passes so that only labels age a way. A scrub then
  // never clears a way, but its slot still passes through the hazard window.
  always_comb begin
    fe.valid = fe_valid;
    fe.slot = '0;
    fe.slot.op = op;
    fe.slot.cost = COST_W'(cost);
    fe.tier = '0;
    fe.tier[0].en = 1'b1;
    fe.tier[0].key_tag = KEY_TAG_W'(key);
    fe.tier[0].row = ROW_W_MAX'(key[KEY_SEL_W-1] && key[KEY_SEL_W-2]);
    fe.tier[0].label = EPOCH_W'(label_next);
    fe.tier[0].expiry = NEVER_EXPIRES;
    fe.tier[0].pol.cfg.count_denied = count_denied;
    fe.tier[0].pol.cfg.action = action;
  end

  assign scrub[0].bank = '0;
  assign scrub[0].row  = ROW_W_MAX'(scrub_row);
  assign scrub[0].way  = scrub_way;

  ldn_ctr_path #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe     (fe),
      .rd     (rd),
      .wr     (wr),
      .scrub  (scrub),
      .dec    (dec),
      .records(records),
      .stats  (stats),
      .ctl_rsp(ctl_rsp)
  );

  // Read the commit's beat at the decision stage. The retry unit passes it on 12 stages
  // later with the retry field added, which this proof does not cover.
  logic      verdict_valid;
  dec_beat_t verdict_beat;

  assign verdict_valid = u_dut.verdict.valid;
  assign verdict_beat  = u_dut.verdict.beat;

  // Model the bank
  ldn_ctr_path_formal_bank #(
      .TABLE_ROWS(TABLE_ROWS)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (rd[0]),
      .wr   (wr[0])
  );

  // Start in reset and hold the settings constant
  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_key_q <= track_key;
    count_denied_q <= count_denied;
    action_q <= action;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (track_key == track_key_q && count_denied == count_denied_q && action == action_q);
    end
  end

  // Window labels never move back. Short runs never reach the wrap of a label,
  // so a few label bits are enough and the label may not overflow them.
  assign label_next = label + LABEL_W'(label_step);

  always_ff @(posedge clk) begin
    if (fe_valid) begin
      label <= label_next;
    end
  end

  always_comb begin
    if (started && fe_valid) begin
      assume (label_next >= label);
      assume (op <= OP_SCRUB);
    end
  end

  // Carry each slot to its write and to its decision
  slot_info_t [            DECISION_DELAY-1:0]              info_q;
  logic       [            DECISION_DELAY-1:0]              valid_q;
  logic       [DECISION_DELAY-WRITE_DELAY-1:0]              written_q;
  logic       [DECISION_DELAY-WRITE_DELAY-1:0][COUNT_W-1:0] written_curr_q;
  slot_info_t                                               slot_in;
  slot_info_t                                               at_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      written_q <= '0;
    end else begin
      valid_q   <= {valid_q[DECISION_DELAY-2:0], fe_valid};
      written_q <= {written_q[DECISION_DELAY-WRITE_DELAY-2:0], wr[0].wr_valid && wr[0].wr_en};
    end
  end

  assign slot_in.request = fe_valid && op == OP_REQUEST;
  assign slot_in.clear = fe_valid && op == OP_CTR_CLEAR;
  assign slot_in.key = key;
  assign slot_in.cost = COST_W'(cost);
  assign slot_in.label = fe.tier[0].label;

  always_ff @(posedge clk) begin
    info_q <= {info_q[DECISION_DELAY-2:0], slot_in};
    written_curr_q <= {written_curr_q[DECISION_DELAY-WRITE_DELAY-2:0], wr[0].wr.data.entry.curr};
  end

  assign at_decision = info_q[DECISION_DELAY-1];

  // Sum the counted costs of the tracked key in its newest window, from the
  // decisions alone, and forget the sum when a clear finds the key
  logic               tracked_seen;
  logic [EPOCH_W-1:0] tracked_label;
  logic [COUNT_W-1:0] tracked_sum;
  logic               decided;
  logic               cleared;
  logic               counted;
  logic [COUNT_W-1:0] base;
  logic [  COUNT_W:0] sum_next;
  logic [COUNT_W-1:0] expected;

  assign decided = rst_n && valid_q[DECISION_DELAY-1] && at_decision.request &&
      at_decision.key == track_key;
  assign cleared = rst_n && valid_q[DECISION_DELAY-1] && at_decision.clear &&
      at_decision.key == track_key && ctl_rsp.ctr_valid && ctl_rsp.ctr[0].hit;
  assign counted = !verdict_beat.flags.table_full && (verdict_beat.verdict != VERDICT_DENY || count_denied);
  assign base = (tracked_seen && at_decision.label == tracked_label) ? tracked_sum : '0;
  assign sum_next = (COUNT_W + 1)'(base) + (COUNT_W + 1)'(counted ? at_decision.cost : '0);
  assign expected = sum_next[COUNT_W] ? COUNT_MAX : sum_next[COUNT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_seen  <= 1'b0;
      tracked_label <= '0;
      tracked_sum   <= '0;
    end else if (decided) begin
      tracked_seen  <= 1'b1;
      tracked_label <= at_decision.label;
      tracked_sum   <= expected;
    end else if (cleared) begin
      tracked_seen <= 1'b0;
    end
  end

  // The count the commit wrote equals the counted costs of the key in its
  // window, so no update is lost or counted twice
  a_count :
  assert property (@(posedge clk) !started || !decided ||
      !written_q[DECISION_DELAY-WRITE_DELAY-1] ||
      written_curr_q[DECISION_DELAY-WRITE_DELAY-1] == expected);

  // A request writes a way exactly when its decision reports no full set
  a_full_without_write :
  assert property (@(posedge clk) !started || !rst_n || !verdict_valid ||
      written_q[DECISION_DELAY-WRITE_DELAY-1] == !verdict_beat.flags.table_full);

  // Reach a count built by requests back to back and one across a window step
  c_back_to_back :
  cover property (@(posedge clk) started && decided && expected >= COUNT_W'(3) &&
      valid_q[DECISION_DELAY-2] && info_q[DECISION_DELAY-2].key == track_key);
  c_label_step :
  cover property (@(posedge clk) started && decided && tracked_seen && tracked_sum != '0 &&
      at_decision.label == tracked_label + 1'b1 && valid_q[DECISION_DELAY-2] &&
      info_q[DECISION_DELAY-2].key == track_key);
  c_cleared :
  cover property (@(posedge clk) started && cleared && tracked_sum != '0);
  c_full :
  cover property (@(posedge clk) started && rst_n && verdict_valid && verdict_beat.flags.table_full);

endmodule
