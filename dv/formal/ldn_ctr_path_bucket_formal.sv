// Counter path bucket level proof

module ldn_ctr_path_bucket_formal
  import ldn_pkg::*;
#(
    parameter int unsigned KEY_SEL_W = 3,
    parameter int unsigned COST_SEL_W = 2,
    parameter int unsigned STEP_W = 2,
    parameter int unsigned LABEL_W = 3,
    parameter int unsigned LIMIT_SEL_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Kind, key, cost, label step and drain of each slot of one tier, and where the
    // interpolation splits the drain into its candidate and pick
    input logic                  fe_valid,
    input op_e                   op,
    input logic [ KEY_SEL_W-1:0] key,
    input logic [COST_SEL_W-1:0] cost,
    input logic [    STEP_W-1:0] label_step,
    input logic [     BKT_W-1:0] drain,
    input logic                  drain_pick,

    // Way the scrubber checks next
    input logic                 scrub_row,
    input logic [WAY_IDX_W-1:0] scrub_way,

    // Policy settings, held constant
    input ptype_e                    ptype,
    input logic    [LIMIT_SEL_W-1:0] limit,
    input logic    [LIMIT_SEL_W-1:0] burst,
    input logic                      count_denied,
    input action_e                   action,

    // Key followed by the proof, held constant
    input logic [KEY_SEL_W-1:0] track_key
);

  localparam int unsigned NUM_TIERS = 1;
  localparam int unsigned TABLE_ROWS = 2;
  localparam int unsigned DRAIN_DELAY = STAGE_COMMIT - 2 - STAGE_TIER;
  localparam int unsigned SIGN_BIT = WINDOW_W + 1;
  localparam int unsigned COMMIT_DELAY = STAGE_COMMIT - STAGE_TIER;
  localparam int unsigned WRITE_DELAY = STAGE_COMMIT + 1 - STAGE_TIER;
  localparam int unsigned DECISION_DELAY = STAGE_DECISION - STAGE_TIER;
  localparam int unsigned ALLOW_STAGES = DECISION_DELAY - COMMIT_DELAY;
  localparam int unsigned WRITE_STAGES = DECISION_DELAY - WRITE_DELAY;
  localparam logic [EXPIRY_W-1:0] NEVER_EXPIRES = EXPIRY_W'(1);

  typedef logic signed [BKT_CMP_W-1:0] level_t;

  typedef struct packed {
    logic                  request;
    logic                  read;
    logic                  clear;
    logic [KEY_SEL_W-1:0]  key;
    logic [COST_SEL_W-1:0] cost;
    logic [EPOCH_W-1:0]    label;
    logic [BKT_W-1:0]      drain;
    logic                  drain_pick;
  } slot_info_t;

  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_ctr_rd_if rd[NUM_TIERS] ();
  ldn_ctr_wr_if wr[NUM_TIERS] ();
  ldn_scrub_if scrub[NUM_TIERS] ();
  ldn_dec_if dec ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stats ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  logic                      started = 1'b0;
  logic    [    LABEL_W-1:0] label;
  logic    [    LABEL_W-1:0] label_next;
  logic    [  KEY_SEL_W-1:0] track_key_q;
  ptype_e                    ptype_q;
  logic    [LIMIT_SEL_W-1:0] limit_q;
  logic    [LIMIT_SEL_W-1:0] burst_q;
  logic                      count_denied_q;
  action_e                   action_q;

  // Build each slot with one bucket policy, a key tag per key, rows shared by several
  // keys, and an expiry that never passes so that only labels age a way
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
    fe.tier[0].pol.cfg.ptype = ptype;
    fe.tier[0].pol.cfg.limit = COUNT_W'(limit);
    fe.tier[0].pol.cfg.burst = COUNT_W'(burst);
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
    ptype_q <= ptype;
    limit_q <= limit;
    burst_q <= burst;
    count_denied_q <= count_denied;
    action_q <= action;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (track_key == track_key_q && ptype == ptype_q && limit == limit_q &&
              burst == burst_q && count_denied == count_denied_q && action == action_q);
    end
    assume (ptype inside {PTYPE_TOKEN, PTYPE_GCRA});
    assume (limit != '0 && burst != '0 && burst <= limit);
  end

  // Window labels never move back and never wrap in a short run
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

  // Keep the drain of a slot below the limit, as inside a window. A token bucket drains
  // whole calls. A drain of zero has no candidate below it to pick up from.
  always_comb begin
    assume (drain < BKT_W'(limit) << BKT_FRAC_W);
    if (ptype == PTYPE_TOKEN) begin
      assume (drain[BKT_FRAC_W-1:0] == '0);
    end
    if (drain == '0) begin
      assume (!drain_pick);
    end
  end

  // Carry each slot to its drains, its commit, its write and its decision
  slot_info_t [DECISION_DELAY-1:0]          info_q;
  logic       [DECISION_DELAY-1:0]          valid_q;
  logic       [  ALLOW_STAGES-1:0]          allow_q;
  logic       [  WRITE_STAGES-1:0]          written_q;
  ctr_way_t   [  WRITE_STAGES-1:0]          written_data_q;
  logic       [  WRITE_STAGES-1:0][BKT_W:0] forwarded_q;
  slot_info_t                               slot_in;
  slot_info_t                               at_drain;
  slot_info_t                               at_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      written_q <= '0;
    end else begin
      valid_q   <= {valid_q[DECISION_DELAY-2:0], fe_valid};
      written_q <= {written_q[WRITE_STAGES-2:0], wr[0].wr_valid && wr[0].wr_en};
    end
  end

  assign slot_in.request = fe_valid && op == OP_REQUEST;
  assign slot_in.read = fe_valid && op == OP_CTR_READ;
  assign slot_in.clear = fe_valid && op == OP_CTR_CLEAR;
  assign slot_in.key = key;
  assign slot_in.cost = cost;
  assign slot_in.label = fe.tier[0].label;
  assign slot_in.drain = drain;
  assign slot_in.drain_pick = drain_pick;

  always_ff @(posedge clk) begin
    info_q <= {info_q[DECISION_DELAY-2:0], slot_in};
    allow_q <= {allow_q[ALLOW_STAGES-2:0], u_dut.u_commit.allow};
    written_data_q <= {written_data_q[WRITE_STAGES-2:0], wr[0].wr.data};
    forwarded_q <= {forwarded_q[WRITE_STAGES-2:0], u_dut.hz[0].done_curr};
  end

  assign at_drain = info_q[DRAIN_DELAY-1];
  assign at_decision = info_q[DECISION_DELAY-1];

  // Force the candidate Dc and the sign of the check in the interpolation to the drain
  // chosen for the slot, in place of its products of elapsed time, drain rate and W. Dc
  // counts steps of the type's grid and the pick adds one step.
  logic [BKT_W-1:0] drain_steps;

  assign drain_steps = (ptype == PTYPE_GCRA) ? at_drain.drain : at_drain.drain >> BKT_FRAC_W;

  always_comb begin
    assume (u_dut.g_tier[0].u_interp.drain_cand_q == drain_steps - BKT_W'(at_drain.drain_pick));
    assume (u_dut.g_tier[0].u_interp.difference[SIGN_BIT] == !at_drain.drain_pick);
  end

  // Let other tiers deny a request that this tier allows. With one tier, allow and tier_ok
  // are one net, which the cut frees as a whole, so the tier's own compare is used here.
  always_comb begin
    assume (!u_dut.u_commit.allow || !u_dut.u_commit.g_tier[0].u_tier.counted ||
            u_dut.u_commit.g_tier[0].u_tier.fits);
  end

  // Follow the level of the tracked key from the decisions, by the rules of the bucket
  logic                   tracked_seen;
  logic     [EPOCH_W-1:0] tracked_label;
  logic     [  BKT_W-1:0] tracked_level;
  logic                   decided;
  logic                   cleared;
  logic                   read_back;
  logic                   admitted;
  logic     [EPOCH_W-1:0] step;
  logic                   same_window;
  logic                   next_window;
  level_t                 level;
  level_t                 cost_level;
  level_t                 burst_level;
  level_t                 limit_level;
  level_t                 floor;
  level_t                 restart;
  level_t                 raised;
  level_t                 capped;
  logic                   drained;
  logic                   conforms;
  level_t                 level_next;
  logic     [  BKT_W-1:0] expected;
  ctr_way_t               written;

  assign decided = rst_n && valid_q[DECISION_DELAY-1] && at_decision.request &&
      at_decision.key == track_key && !verdict_beat.flags.table_full;
  assign cleared = rst_n && valid_q[DECISION_DELAY-1] && at_decision.clear &&
      at_decision.key == track_key && ctl_rsp.ctr_valid && ctl_rsp.ctr[0].hit;
  assign read_back = rst_n && valid_q[DECISION_DELAY-1] && at_decision.read &&
      at_decision.key == track_key && ctl_rsp.ctr_valid && ctl_rsp.ctr[0].hit;
  assign admitted = allow_q[ALLOW_STAGES-1];

  // Take the level in the request's own window
  assign step = at_decision.label - tracked_label;
  assign same_window = tracked_seen && step == '0;
  assign next_window = tracked_seen && step == EPOCH_W'(1);
  assign cost_level = level_t'(at_decision.cost) <<< BKT_FRAC_W;
  assign burst_level = level_t'(burst) <<< BKT_FRAC_W;
  assign limit_level = level_t'(limit) <<< BKT_FRAC_W;

  always_comb begin
    if (same_window) begin
      level = level_t'(tracked_level);
    end else if (next_window) begin
      level = level_t'(tracked_level) - limit_level;
    end else begin
      level = '0;
    end
  end

  // Decide and step the level
  assign floor = level_t'(at_decision.drain);
  assign drained = level <= floor;
  assign conforms = at_decision.cost <= burst && level + cost_level <= burst_level + floor;
  assign restart = floor + (at_decision.cost <= burst ? cost_level : burst_level);
  assign raised = level + cost_level;
  assign capped = floor + burst_level;

  always_comb begin
    if (admitted) begin
      level_next = drained ? restart : raised;
    end else if (count_denied) begin
      if (drained) begin
        level_next = restart;
      end else begin
        level_next = (raised > capped) ? capped : raised;
      end
    end else begin
      level_next = (drained && next_window) ? floor : level;
    end
  end

  assign expected = BKT_W'(level_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_seen  <= 1'b0;
      tracked_label <= '0;
      tracked_level <= '0;
    end else if (decided) begin
      tracked_seen  <= 1'b1;
      tracked_label <= at_decision.label;
      tracked_level <= expected;
    end else if (cleared) begin
      tracked_seen <= 1'b0;
    end
  end

  assign written = written_data_q[WRITE_STAGES-1];

  // The level written back for the key equals the model, in both count fields, with the
  // request's label
  a_level_written :
  assert property (@(posedge clk) !started || !decided || written_q[WRITE_STAGES-1] &&
      {written.entry.prev, written.entry.curr} == (2 * COUNT_W)'(expected) &&
      written.entry.epoch == at_decision.label);

  // The level forwarded to the slots behind equals the model, with the request's label bit
  a_level_forwarded :
  assert property (@(posedge clk) !started || !decided ||
      forwarded_q[WRITE_STAGES-1] == {at_decision.label[0], expected});

  // The level stays below limit + B
  a_level_bound :
  assert property (@(posedge clk) !started || !decided ||
      expected < (BKT_W'(limit) + BKT_W'(burst)) << BKT_FRAC_W);

  // The tier denies exactly the calls that do not conform
  a_conforms :
  assert property (@(posedge clk) !started || !decided ||
      (verdict_beat.verdict == VERDICT_DENY) == !conforms);

  // A counter read returns the stored level and label
  a_level_read :
  assert property (@(posedge clk) !started || !read_back || tracked_seen &&
      {ctl_rsp.ctr[0].prev, ctl_rsp.ctr[0].curr} == (2 * COUNT_W)'(tracked_level) &&
      ctl_rsp.ctr[0].epoch == tracked_label);

  // A request writes a way exactly when its decision reports no full set
  a_full_without_write :
  assert property (@(posedge clk) !started || !rst_n || !verdict_valid ||
      written_q[WRITE_STAGES-1] == !verdict_beat.flags.table_full);

  // Reach requests back to back, a pair across a window step, each branch of the update,
  // and a GCRA pick that carries into the whole calls of the drain
  logic behind_tracked;

  assign behind_tracked = valid_q[DECISION_DELAY-2] && info_q[DECISION_DELAY-2].request &&
      info_q[DECISION_DELAY-2].key == track_key;

  c_back_to_back :
  cover property (@(posedge clk) started && decided && same_window && !drained && behind_tracked);
  c_window_step :
  cover property (@(posedge clk) started && decided && next_window && !drained && behind_tracked);
  c_restart :
  cover property (@(posedge clk) started && decided && tracked_level != '0 && drained && admitted);
  c_capped :
  cover property (@(posedge clk) started && decided && count_denied && !admitted && !drained &&
      raised > capped);
  c_floor :
  cover property (@(posedge clk) started && decided && !count_denied && !admitted &&
      drained && next_window);
  c_other_tier :
  cover property (@(posedge clk) started && decided && conforms && !admitted);
  c_read :
  cover property (@(posedge clk) started && read_back && tracked_level[BKT_FRAC_W-1:0] != '0);
  c_pick_carry :
  cover property (@(posedge clk) started && decided && ptype == PTYPE_GCRA &&
      at_decision.drain_pick && at_decision.drain[BKT_FRAC_W-1:0] == '0);

endmodule
