// Commit loop of one tier

module ldn_commit_tier
  import ldn_pkg::*;
#(
    parameter int unsigned TIER = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           ldn_fe_if.sink                             fe,
           ldn_hz_if.commit                           hz,
           ldn_ip_if.commit                           ip,
           ldn_ctr_wr_if.committer                    wr,
    input  logic                                      allow,
    output logic                                      tier_ok,
    output logic                                      ranked,
    output logic                                      denied,
    output logic                                      marked,
    output logic                                      full,
    output logic                   [     COUNT_W-1:0] remaining,
    output logic                                      record_valid,
    output record_t                                   record,
    output logic                                      update_en,
    output logic                   [POLICY_IDX_W-1:0] policy,
    output logic                   [RESET_TIME_W-1:0] reset_left,
    output ctr_result_t                               ctr,
    output rt_lane_t                                  lane
);

  localparam int unsigned STAGE_HAZARD_OUT = STAGE_TIER + CTR_RD_LATENCY + 2;
  localparam int unsigned STAGE_LAST = STAGE_DECISION - 1;
  localparam int unsigned STAGES = STAGE_LAST - STAGE_TIER;
  localparam int unsigned AT_COMMIT = STAGE_COMMIT - STAGE_TIER - 1;
  localparam int unsigned AT_LAST = STAGES - 1;
  localparam int unsigned HZ_STAGES = STAGE_LAST - STAGE_HAZARD_OUT;
  localparam int unsigned HZ_EARLY = STAGE_COMMIT - STAGE_HAZARD_OUT - 2;
  localparam int unsigned HZ_COMMIT = HZ_EARLY + 1;
  localparam int unsigned HZ_LAST = HZ_STAGES - 1;
  localparam int unsigned POST = STAGE_LAST - STAGE_COMMIT;
  localparam int unsigned AT_LANE = STAGE_LANE - STAGE_TIER - 1;
  localparam int unsigned HZ_LANE = STAGE_LANE - STAGE_HAZARD_OUT - 1;
  localparam int unsigned POST_LANE = STAGE_LANE - STAGE_COMMIT - 1;
  localparam int unsigned RANK_DELAY = STAGE_LAST - STAGE_COMMIT - 4;
  localparam int unsigned PEND = 4;
  localparam int unsigned DONE_CURR = PEND - 1;
  localparam int unsigned HEAD_W = 28;
  localparam int unsigned WIDE_W = HEAD_W + 1;
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam int unsigned MARGIN_W = COUNT_W + 1;
  localparam int unsigned DIFF_W = WIDE_W + 1;
  localparam int unsigned LOW_W = 15;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;
  localparam int unsigned VALUE_W = BKT_W + 1;
  localparam int unsigned STEP_W = BKT_INT_W + 1;
  localparam int unsigned GAP_W = BKT_CMP_W;
  localparam int unsigned PARTS = 3;
  localparam int unsigned LEVEL_PART_W = 12;
  localparam int unsigned RATE_PART_W = 11;
  localparam int unsigned PART_PROD_W = LEVEL_PART_W + RATE_PART_W;
  localparam int unsigned ROW_W = LEVEL_PART_W + RATE_W;
  localparam int unsigned SCALED_W = BKT_W + RATE_W;
  localparam int unsigned REFILL_W = RESET_TIME_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [BKT_CMP_W-1:0] cmp_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [GAP_W-1:0] gap_t;

  typedef struct packed {
    logic                       request;
    logic                       en;
    logic [COST_W-1:0]          cost;
    logic [POLICY_IDX_W-1:0]    policy;
    logic [KEY_TAG_W-1:0]       key_tag;
    logic [EPOCH_W-1:0]         label;
    logic [TS_W-1:0]            win_start;
    logic [EXPIRY_W-1:0]        expiry;
    action_e                    action;
    logic                       count_denied;
    logic signed [MARGIN_W-1:0] soft_margin;
    logic [WINDOW_W-1:0]        reset_left;
    ptype_e                     ptype;
    logic                       bucket;
    logic [COUNT_W-1:0]         limit;
    logic [COUNT_W-1:0]         soft_mark;
    logic [COUNT_W-1:0]         burst;
    step_t [1:0]                raise_step;
    step_t [1:0]                lower_step;
    logic [RATE_W-1:0]          rate;
    logic [RATE_SHIFT_W-1:0]    rate_shift;
    logic [WINDOW_W-1:0]        window;
    logic [WINDOW_W-1:0]        elapsed;
  } tier_pipe_t;

  typedef struct packed {
    logic                 has_way;
    logic                 hit;
    logic                 fresh;
    logic [WAY_IDX_W-1:0] way;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W_MAX-1:0] row;
    logic                 wr_en;
    logic                 wr_clear;
    logic [EPOCH_W-1:0]   epoch;
    logic [VALUE_W-1:0]   curr_base;
    logic [PEND-1:0]      curr_pend;
    logic                 event_base;
    logic                 prev_pend;
    logic [EXPIRY_W-1:0]  free_dc;
    logic                 own_same;
    logic                 own_next;
  } hz_pipe_t;

  typedef struct packed {
    logic               ranked;
    logic               denied;
    logic               marked;
    logic               full;
    logic [COUNT_W-1:0] remaining;
  } rank_t;

  typedef struct packed {
    logic                     active;
    logic                     full;
    logic                     fits;
    logic                     record;
    logic [COUNT_W-1:0]       curr_sel;
    logic [COUNT_W-1:0]       curr_new;
    logic [COUNT_W-1:0]       prev_sel;
    logic                     event_sel;
    logic signed [HEAD_W-1:0] head;
    logic                     bucket_way;
    logic [BKT_W-1:0]         level_new;
    logic [BKT_W-1:0]         floor;
    logic [VALUE_W-1:0]       burst_top;
    logic [VALUE_W-1:0]       mark_top;
  } done_t;

  logic        [      STAGES-1:0]              valid_q;
  tier_pipe_t  [      STAGES-1:0]              tier_q;
  tier_pipe_t                                  tier_in;
  tier_pipe_t                                  tier_next;
  tier_pipe_t                                  tier_step;
  logic        [     COUNT_W-1:0]              limit_q;
  logic        [    WINDOW_W-1:0]              elapsed_q;
  hz_pipe_t    [   HZ_STAGES-1:0]              hz_q;
  hz_pipe_t                                    hz_in;

  logic        [     VALUE_W-1:0]              value_early_q;
  logic                                        event_early_q;
  logic                                        forward_q;

  logic        [   DONE_CURR-1:0][VALUE_W-1:0] done_value_q;
  logic        [   DONE_CURR-1:0]              done_event_q;
  logic        [     COUNT_W-1:0]              done_prev_q;
  logic                                        done_inc_q;

  // Commit loop, shared part
  logic                                        active;
  logic                                        counted;
  logic                                        bucket;
  logic                                        own_label;
  logic        [     VALUE_W-1:0]              value_sel;
  logic        [     COUNT_W-1:0]              curr_sel;
  logic                                        event_ahead;
  logic                                        event_sel;
  logic                                        fits;
  logic                                        inc;
  logic        [     VALUE_W-1:0]              value_allow;
  logic        [     VALUE_W-1:0]              value_deny;
  logic        [     VALUE_W-1:0]              value_new;
  logic        [     COUNT_W-1:0]              curr_new;
  logic                                        own_deny;
  logic                                        event_new;

  // Commit loop, sliding window
  logic                                        use_b;
  logic signed [      HEAD_W-1:0]              head;
  logic        [     COUNT_W-1:0]              prev_sel;
  logic                                        fits_window;
  logic        [       SUM_W-1:0]              sum;
  logic        [     COUNT_W-1:0]              sum_sat;

  // Commit loop, bucket
  logic        [       BKT_W-1:0]              level;
  logic                                        source;
  logic                                        prev_frame;
  cmp_t                                        level_cmp;
  logic        [             1:0]              within_at;
  logic        [             1:0]              drained_at;
  logic        [             1:0]              over_at;
  logic        [             1:0][  BKT_W-1:0] raised_at;
  logic        [             1:0][  BKT_W-1:0] lowered_at;
  logic                                        fits_bucket;
  logic                                        drained;
  logic                                        over;
  logic        [       BKT_W-1:0]              raised;
  logic        [       BKT_W-1:0]              lowered;
  logic        [       BKT_W-1:0]              level_allow;
  logic        [       BKT_W-1:0]              level_deny;
  logic        [       BKT_W-1:0]              level_new;

  done_t                                       done;
  done_t       [        POST-1:0]              post_q;

  logic                                        wr_valid_q;
  logic                                        wr_en_q;
  ctr_write_t                                  wr_q;

  logic        [       LOW_W+1:0]              left_low_q;
  logic        [             1:0]              mark_carry_q;
  logic        [      HIGH_W-1:0]              left_high;
  logic        [      HIGH_W-1:0]              mark_high;
  logic        [     COUNT_W-1:0]              left;
  logic                                        ranked_in;
  rank_t       [    RANK_DELAY:0]              rank_q;

  // Bucket level, remaining calls and mark after the commit
  gap_t                                        level_gap_q;
  gap_t                                        room_q;
  gap_t                                        mark_gap_q;
  logic        [     COUNT_W-1:0]              bucket_left;

  // Bucket refill time
  logic        [ PART_PROD_W-1:0]              level_prod_q   [PARTS] [PARTS];
  logic        [       ROW_W-1:0]              row_sum        [PARTS];
  logic        [       ROW_W-1:0]              row_sum_q      [PARTS];
  logic        [    SCALED_W-1:0]              round_q;
  logic        [    SCALED_W-1:0]              scaled;
  logic        [    SCALED_W-1:0]              scaled_q;
  logic        [RESET_TIME_W-1:0]              refill_q;
  logic signed [    REFILL_W-1:0]              refill_left;
  logic        [RESET_TIME_W-1:0]              reset_left_q;
  logic                                        record_valid_q;
  record_t                                     record_q;
  logic                                        update_en_q;
  ctr_result_t                                 ctr_q;

  // Take the tier fields from the front end
  always_comb begin
    tier_in.request = (fe.slot.op == OP_REQUEST);
    tier_in.en = fe.tier[TIER].en;
    tier_in.cost = fe.slot.cost;
    tier_in.policy = fe.tier[TIER].policy;
    tier_in.key_tag = fe.tier[TIER].key_tag;
    tier_in.label = fe.tier[TIER].label;
    tier_in.win_start = fe.tier[TIER].win_start;
    tier_in.expiry = fe.tier[TIER].expiry;
    tier_in.action = fe.tier[TIER].pol.cfg.action;
    tier_in.count_denied = fe.tier[TIER].pol.cfg.count_denied;
    tier_in.soft_margin = MARGIN_W'(fe.tier[TIER].pol.cfg.soft_mark);
    tier_in.reset_left = fe.tier[TIER].pol.cfg.window;
    tier_in.ptype = fe.tier[TIER].pol.cfg.ptype;
    tier_in.bucket = fe.tier[TIER].pol.cfg.ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
    tier_in.limit = '0;
    tier_in.soft_mark = fe.tier[TIER].pol.cfg.soft_mark;
    tier_in.burst = fe.tier[TIER].pol.cfg.burst;
    tier_in.raise_step = '0;
    tier_in.lower_step = '0;
    tier_in.rate = fe.tier[TIER].pol.rate;
    tier_in.rate_shift = fe.tier[TIER].pol.rate_shift;
    tier_in.window = fe.tier[TIER].pol.cfg.window;
    tier_in.elapsed = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], fe.valid};
    end
  end

  // Take the limit and elapsed time off one stage in
  always_ff @(posedge clk) begin
    limit_q   <= fe.tier[TIER].pol.cfg.limit;
    elapsed_q <= fe.tier[TIER].elapsed;
  end

  always_comb begin
    tier_next = tier_q[0];
    tier_next.soft_margin = tier_q[0].soft_margin - MARGIN_W'(limit_q);
    tier_next.reset_left = tier_q[0].reset_left - elapsed_q;
    tier_next.limit = limit_q;
    tier_next.elapsed = elapsed_q;
  end

  // Step a bucket level by cost and by the window offset, indexed by the label bit of the
  // slot that gave the level. The other label bit is the previous window, one limit higher.
  always_comb begin
    logic mine;
    tier_step = tier_q[AT_COMMIT-1];
    for (int b = 0; b < 2; b++) begin
      mine = (tier_q[AT_COMMIT-1].label[0] == b[0]);
      tier_step.raise_step[b] = STEP_W'(tier_q[AT_COMMIT-1].cost) -
          (mine ? '0 : STEP_W'(tier_q[AT_COMMIT-1].limit));
      tier_step.lower_step[b] = mine ? '0 : -STEP_W'(tier_q[AT_COMMIT-1].limit);
    end
  end

  always_ff @(posedge clk) begin
    tier_q <= {tier_q[STAGES-2:AT_COMMIT], tier_step, tier_q[AT_COMMIT-2:1], tier_next, tier_in};
  end

  // Carry the way, write and count expression of the hazard unit
  always_comb begin
    hz_in.has_way = hz.has_way;
    hz_in.hit = hz.hit;
    hz_in.fresh = hz.fresh;
    hz_in.way = hz.way;
    hz_in.bank = hz.bank;
    hz_in.row = hz.row;
    hz_in.wr_en = hz.wr_en;
    hz_in.wr_clear = hz.wr_clear;
    hz_in.epoch = hz.epoch;
    hz_in.curr_base = hz.curr_base;
    hz_in.curr_pend = hz.curr_pend;
    hz_in.event_base = hz.event_base;
    hz_in.prev_pend = hz.prev_pend[0];
    hz_in.free_dc = hz.free_dc;
    hz_in.own_same = hz.own_same;
    hz_in.own_next = hz.own_next;
  end

  always_ff @(posedge clk) begin
    hz_q <= {hz_q[HZ_STAGES-2:0], hz_in};
  end

  // Select the committed value of a slot two to four ahead
  always_ff @(posedge clk) begin
    forward_q <= hz_q[HZ_EARLY].curr_pend[0];
    value_early_q <= hz_q[HZ_EARLY].curr_base;
    event_early_q <= hz_q[HZ_EARLY].event_base;
    for (int d = PEND; d >= 2; d--) begin
      if (hz_q[HZ_EARLY].curr_pend[d-1]) begin
        value_early_q <= done_value_q[d-2];
        event_early_q <= done_event_q[d-2];
      end
    end
  end

  // Close the loop on the slot just ahead
  assign active = valid_q[AT_COMMIT] && tier_q[AT_COMMIT].request && tier_q[AT_COMMIT].en;
  assign counted = active && hz_q[HZ_COMMIT].has_way;
  assign bucket = tier_q[AT_COMMIT].bucket;
  assign own_label = tier_q[AT_COMMIT].label[0];
  assign value_sel = forward_q ? done_value_q[0] : value_early_q;
  assign curr_sel = value_sel[COUNT_W-1:0];
  assign event_ahead = forward_q ? done_event_q[0] : event_early_q;

  // Compare the sliding window count with the headroom
  assign use_b = hz_q[HZ_COMMIT].prev_pend && done_inc_q;
  assign head = use_b ? ip.head_b : ip.head_a;
  assign prev_sel = use_b ? ip.prev_b : ip.prev_a;
  assign fits_window = $signed({(HEAD_W - COUNT_W)'(0), curr_sel}) <= head;
  assign sum = SUM_W'(curr_sel) + SUM_W'(tier_q[AT_COMMIT].cost);
  assign sum_sat = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];

  // Compare the bucket level against the values of both label bits, then pick by its own
  assign level = value_sel[BKT_W-1:0];
  assign source = value_sel[BKT_W];
  assign prev_frame = (source != own_label);
  assign level_cmp = cmp_t'({1'b0, level});

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      within_at[b] = (level_cmp <= ip.bkt_bound[b]);
      drained_at[b] = (level_cmp <= ip.bkt_drain[b]);
      over_at[b] = (level_cmp > ip.bkt_cap[b]);
      raised_at[b] = {
        level[BKT_W-1:BKT_FRAC_W] + BKT_INT_W'(tier_q[AT_COMMIT].raise_step[b]),
        level[BKT_FRAC_W-1:0]
      };
      lowered_at[b] = {
        level[BKT_W-1:BKT_FRAC_W] + BKT_INT_W'(tier_q[AT_COMMIT].lower_step[b]),
        level[BKT_FRAC_W-1:0]
      };
    end
  end

  assign fits_bucket = ip.bkt_cost_fits && within_at[source];
  assign drained = drained_at[source];
  assign over = over_at[source];
  assign raised = raised_at[source];
  assign lowered = lowered_at[source];

  // Form the new bucket level for either verdict
  always_comb begin
    level_allow = drained ? ip.bkt_restart : raised;
    if (tier_q[AT_COMMIT].count_denied) begin
      if (drained) begin
        level_deny = ip.bkt_restart;
      end else begin
        level_deny = over ? ip.bkt_full : raised;
      end
    end else begin
      level_deny = (drained && prev_frame) ? ip.bkt_floor : lowered;
    end
  end

  assign fits = bucket ? fits_bucket : fits_window;

  always_comb begin
    if (!active) begin
      tier_ok = 1'b1;
    end else if (hz_q[HZ_COMMIT].has_way) begin
      tier_ok = fits;
    end else begin
      tier_ok = (tier_q[AT_COMMIT].action inside {ACTION_ALLOW, ACTION_MARK});
    end
  end

  // Prepare both outcomes ahead of the verdict across tiers
  always_comb begin
    if (bucket) begin
      value_allow = counted ? {own_label, level_allow} : value_sel;
      value_deny  = counted ? {own_label, level_deny} : value_sel;
    end else begin
      value_allow = {own_label, (BKT_W - COUNT_W)'(0), counted ? sum_sat : curr_sel};
      value_deny = {
        own_label,
        (BKT_W - COUNT_W)'(0),
        (counted && tier_q[AT_COMMIT].count_denied) ? sum_sat : curr_sel
      };
    end
  end

  assign value_new = allow ? value_allow : value_deny;
  assign curr_new = value_new[COUNT_W-1:0];
  assign level_new = value_new[BKT_W-1:0];
  assign inc = counted && (allow || tier_q[AT_COMMIT].count_denied);

  // A request that takes a bucket level of the previous window starts with the event bit
  // clear. A counter read reports the bit as stored.
  assign event_sel = event_ahead && !(bucket && prev_frame && tier_q[AT_COMMIT].request);
  assign own_deny = counted && !fits;
  assign event_new = event_sel || own_deny;

  always_comb begin
    done.active = active;
    done.full = active && !hz_q[HZ_COMMIT].has_way;
    done.fits = fits;
    done.record = own_deny && !event_sel;
    done.curr_sel = curr_sel;
    done.curr_new = curr_new;
    done.prev_sel = bucket ? COUNT_W'(level[BKT_W-1:COUNT_W]) : prev_sel;
    done.event_sel = event_sel;
    done.head = head;
    done.bucket_way = counted && bucket;
    done.level_new = level_new;
    done.floor = ip.bkt_floor;
    done.burst_top = VALUE_W'(ip.bkt_floor) + (VALUE_W'(tier_q[AT_COMMIT].burst) << BKT_FRAC_W);
    done.mark_top = VALUE_W'(ip.bkt_floor) + (VALUE_W'(tier_q[AT_COMMIT].soft_mark) << BKT_FRAC_W);
  end

  // Keep committed results for the slots behind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_inc_q <= 1'b0;
    end else begin
      done_inc_q <= inc;
    end
  end

  always_ff @(posedge clk) begin
    done_value_q <= {done_value_q[DONE_CURR-2:0], value_new};
    done_event_q <= {done_event_q[DONE_CURR-2:0], event_new};
    done_prev_q <= prev_sel;
    post_q <= {post_q[POST-2:0], done};
  end

  assign hz.done_curr  = done_value_q[0];
  assign hz.done_event = done_event_q[0];
  assign hz.done_prev  = done_prev_q;
  assign ip.done_inc   = done_inc_q;

  // Write the way one stage after commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_en_q <= 1'b0;
    end else begin
      wr_valid_q <= valid_q[AT_COMMIT];
      wr_en_q <= valid_q[AT_COMMIT] && hz_q[HZ_COMMIT].wr_en;
    end
  end

  always_ff @(posedge clk) begin
    wr_q.bank <= hz_q[HZ_COMMIT].bank;
    wr_q.row  <= hz_q[HZ_COMMIT].row;
    wr_q.way  <= hz_q[HZ_COMMIT].way;
    wr_q.data <= '0;
    if (!hz_q[HZ_COMMIT].wr_clear) begin
      wr_q.data.expiry <= tier_q[AT_COMMIT].expiry;
      wr_q.data.event_sent <= event_new;
      wr_q.data.valid <= 1'b1;
      wr_q.data.entry.prev <= bucket ? COUNT_W'(level_new[BKT_W-1:COUNT_W]) : prev_sel;
      wr_q.data.entry.curr <= curr_new;
      wr_q.data.entry.epoch <= tier_q[AT_COMMIT].label;
      wr_q.data.entry.policy <= tier_q[AT_COMMIT].policy;
      wr_q.data.entry.key_tag <= tier_q[AT_COMMIT].key_tag;
    end
  end

  assign wr.wr_valid = wr_valid_q;
  assign wr.wr_en = wr_en_q;
  assign wr.wr = wr_q;

  // Add three terms in two parts
  function automatic logic [LOW_W+1:0] low_sum(logic [LOW_W-1:0] a, logic [LOW_W-1:0] b,
                                               logic [LOW_W-1:0] c);
    return (LOW_W + 2)'(a) + (LOW_W + 2)'(b) + (LOW_W + 2)'(c) + (LOW_W + 2)'(1);
  endfunction

  function automatic logic [HIGH_W-1:0] high_sum(diff_t a, diff_t b, diff_t c, logic [1:0] carry);
    return HIGH_W'(a >> LOW_W) + HIGH_W'(b >> LOW_W) + HIGH_W'(c >> LOW_W) + HIGH_W'(carry);
  endfunction

  // Add headroom, cost and new count, and headroom, margin and count, in two parts over
  // two stages to keep the carry chains short. The high part takes its operands again
  // from the next stage.
  always_ff @(posedge clk) begin
    left_low_q <= low_sum(
        LOW_W'(post_q[0].head), LOW_W'(tier_q[AT_COMMIT+1].cost), ~LOW_W'(post_q[0].curr_new)
    );
    mark_carry_q <= 2'(low_sum(
        LOW_W'(post_q[0].head), LOW_W'(tier_q[AT_COMMIT+1].soft_margin), ~LOW_W'(post_q[0].curr_sel)
    ) >> LOW_W);
  end

  assign left_high = high_sum(
      DIFF_W'(post_q[1].head),
      DIFF_W'(tier_q[AT_COMMIT+2].cost),
      ~DIFF_W'(post_q[1].curr_new),
      left_low_q[LOW_W+1:LOW_W]
  );
  assign mark_high = high_sum(
      DIFF_W'(post_q[1].head),
      DIFF_W'(tier_q[AT_COMMIT+2].soft_margin),
      ~DIFF_W'(post_q[1].curr_sel),
      mark_carry_q
  );
  assign left = COUNT_W'({left_high, left_low_q[LOW_W-1:0]});
  assign ranked_in = valid_q[AT_COMMIT+2] && post_q[1].active;

  // Take the bucket level above the drain, and its room below the burst and the soft mark
  always_ff @(posedge clk) begin
    level_gap_q <= gap_t'(post_q[0].level_new) - gap_t'(post_q[0].floor);
    room_q <= gap_t'(post_q[0].burst_top) - gap_t'(post_q[0].level_new);
    mark_gap_q <= gap_t'(post_q[0].level_new) - gap_t'(post_q[0].mark_top);
  end

  // Count whole calls of cost one still in the burst
  always_comb begin
    if (level_gap_q <= 0) begin
      bucket_left = tier_q[AT_COMMIT+2].burst;
    end else if (room_q < 0) begin
      bucket_left = '0;
    end else begin
      bucket_left = COUNT_W'(room_q >>> BKT_FRAC_W);
    end
  end

  // Compare for remaining quota and soft mark
  always_ff @(posedge clk) begin
    if (post_q[1].bucket_way) begin
      rank_q[0].remaining <= bucket_left;
      rank_q[0].marked <= ranked_in && (mark_gap_q > 0);
    end else begin
      rank_q[0].remaining <= left_high[HIGH_W-1] ? '0 : left;
      rank_q[0].marked <= ranked_in && (hz_q[HZ_COMMIT+2].has_way ? mark_high[HIGH_W-1] :
          (tier_q[AT_COMMIT+2].action == ACTION_MARK));
    end
    rank_q[0].denied <= ranked_in && (hz_q[HZ_COMMIT+2].has_way ? !post_q[1].fits :
        !(tier_q[AT_COMMIT+2].action inside {ACTION_ALLOW, ACTION_MARK}));
    rank_q[0].ranked <= ranked_in && hz_q[HZ_COMMIT+2].has_way;
    rank_q[0].full <= ranked_in && !hz_q[HZ_COMMIT+2].has_way;
  end

  // Hold the results until the tiers are ranked
  always_ff @(posedge clk) begin
    rank_q[RANK_DELAY:1] <= rank_q[RANK_DELAY-1:0];
  end

  assign ranked = rank_q[RANK_DELAY].ranked;
  assign denied = rank_q[RANK_DELAY].denied;
  assign marked = rank_q[RANK_DELAY].marked;
  assign full = rank_q[RANK_DELAY].full;
  assign remaining = rank_q[RANK_DELAY].remaining;

  // Multiply the new bucket level by the rate in parts of 12 by 11 bits
  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTS; i++) begin
      for (int j = 0; j < PARTS; j++) begin
        level_prod_q[i][j] <= PART_PROD_W'(LEVEL_PART_W'(post_q[0].level_new >> (i * LEVEL_PART_W))) *
            PART_PROD_W'(RATE_PART_W'(tier_q[AT_COMMIT+1].rate >> (j * RATE_PART_W)));
      end
    end
  end

  // Add the products of each level part, and form the round-up mask of the shift
  always_comb begin
    for (int i = 0; i < PARTS; i++) begin
      row_sum[i] = '0;
      for (int j = 0; j < PARTS; j++) begin
        row_sum[i] += ROW_W'(level_prod_q[i][j]) << (j * RATE_PART_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    row_sum_q <= row_sum;
    round_q   <= ~(SCALED_W'('1) << tier_q[AT_COMMIT+2].rate_shift);
  end

  // Add the rows and the mask, so that the shift below rounds up
  always_comb begin
    scaled = round_q;
    for (int i = 0; i < PARTS; i++) begin
      scaled += SCALED_W'(row_sum_q[i]) << (i * LEVEL_PART_W);
    end
  end

  always_ff @(posedge clk) begin
    scaled_q <= scaled;
  end

  // Shift to nanoseconds
  always_ff @(posedge clk) begin
    refill_q <= RESET_TIME_W'(scaled_q >> tier_q[AT_COMMIT+4].rate_shift);
  end

  // Take the elapsed time off, stopping at zero, or keep the window's end
  assign refill_left = $signed({1'b0, refill_q}) - $signed(REFILL_W'(tier_q[AT_COMMIT+5].elapsed));

  always_ff @(posedge clk) begin
    if (!post_q[4].bucket_way) begin
      reset_left_q <= RESET_TIME_W'(tier_q[AT_COMMIT+5].reset_left);
    end else if (refill_left < 0) begin
      reset_left_q <= '0;
    end else begin
      reset_left_q <= RESET_TIME_W'(refill_left);
    end
  end

  // Form the record, statistics update and counter result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      update_en_q <= 1'b0;
    end else begin
      record_valid_q <= valid_q[AT_LAST-1] && tier_q[AT_LAST-1].request && post_q[POST-2].record;
      update_en_q <= valid_q[AT_LAST-1] && tier_q[AT_LAST-1].request && post_q[POST-2].active;
    end
  end

  always_ff @(posedge clk) begin
    record_q.key_tag <= tier_q[AT_LAST-1].key_tag;
    record_q.reserved <= '0;
    record_q.tier <= TIER_IDX_W'(TIER);
    record_q.policy <= tier_q[AT_LAST-1].policy;
    record_q.label <= tier_q[AT_LAST-1].label;
    record_q.req_tag <= '0;
    record_q.win_start <= tier_q[AT_LAST-1].win_start;
    record_q.ts <= '0;
    ctr_q <= '0;
    if (tier_q[AT_LAST-1].en) begin
      ctr_q.en <= 1'b1;
      ctr_q.hit <= hz_q[HZ_LAST-1].hit;
      ctr_q.way <= hz_q[HZ_LAST-1].hit ? hz_q[HZ_LAST-1].way : '0;
      ctr_q.bank <= hz_q[HZ_LAST-1].bank;
      ctr_q.row <= hz_q[HZ_LAST-1].row;
      ctr_q.policy <= tier_q[AT_LAST-1].policy;
      ctr_q.label <= tier_q[AT_LAST-1].label;
      ctr_q.event_sent <= post_q[POST-2].event_sel;
      ctr_q.curr <= post_q[POST-2].curr_sel;
      ctr_q.prev <= post_q[POST-2].prev_sel;
      ctr_q.epoch <= hz_q[HZ_LAST-1].epoch;
    end
  end

  assign record_valid = record_valid_q;
  assign record = record_q;
  assign update_en = update_en_q;
  assign policy = tier_q[AT_LAST].policy;
  assign reset_left = reset_left_q;
  assign ctr = ctr_q;

  // Hand the retry lane the state after the commit. The counts come from the way write, to
  // add no load to the registers that close the commit loop, and a bucket level lies across
  // its two count fields there.
  always_comb begin
    lane.active = post_q[POST_LANE].active;
    lane.has_way = hz_q[HZ_LANE].has_way;
    lane.full = post_q[POST_LANE].full;
    lane.ptype = tier_q[AT_LANE].ptype;
    lane.action = tier_q[AT_LANE].action;
    lane.cost = tier_q[AT_LANE].cost;
    lane.limit = tier_q[AT_LANE].limit;
    lane.burst = tier_q[AT_LANE].burst;
    lane.window = tier_q[AT_LANE].window;
    lane.elapsed = tier_q[AT_LANE].elapsed;
    lane.rate = tier_q[AT_LANE].rate;
    lane.rate_shift = tier_q[AT_LANE].rate_shift;
    lane.curr = wr_q.data.entry.curr;
    lane.prev = wr_q.data.entry.prev;
    lane.level = BKT_W'({wr_q.data.entry.prev, wr_q.data.entry.curr});
    lane.free_dc = hz_q[HZ_LANE].free_dc;
    lane.own_same = hz_q[HZ_LANE].own_same;
    lane.own_next = hz_q[HZ_LANE].own_next;
  end

endmodule
