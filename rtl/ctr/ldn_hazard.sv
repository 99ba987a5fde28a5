// Counter path hazard unit of one tier

module ldn_hazard
  import ldn_pkg::*;
#(
    parameter int unsigned TIER = 0
) (
    input logic                   clk,
    input logic                   rst_n,
          ldn_fe_if.sink          fe,
          ldn_ctr_rd_if.requester rd,
          ldn_scrub_if.path_side  scrub,
          ldn_hz_if.hazard        hz
);

  localparam int unsigned STAGE_ROW = STAGE_TIER + CTR_RD_LATENCY;
  localparam int unsigned STAGE_HAZARD = STAGE_ROW + 1;
  // The row misses the writes of the six slots ahead. Committed counts land here a
  // cycle after the commit, so five of those slots are still pending when this slot
  // picks its way, and four by the time it leaves.
  localparam int unsigned PEND = 5;
  localparam int unsigned PEND_OUT = PEND - 1;
  localparam int unsigned WINDOW = 6;
  localparam int unsigned CHAIN = 2 * PEND;
  localparam int unsigned LANDED = CHAIN - PEND;
  localparam int unsigned LANDED_WAY = WINDOW - PEND;
  localparam int unsigned KEY_STAGES = STAGE_HAZARD + WINDOW - STAGE_TIER;
  localparam int unsigned KEY_ROW = STAGE_ROW - STAGE_TIER - 1;
  localparam int unsigned KEY_HAZARD = STAGE_HAZARD - STAGE_TIER - 1;
  localparam logic [EPOCH_W-1:0] LABEL_NEXT = EPOCH_W'(1);

  typedef struct packed {
    op_e                     op;
    logic [KEY_TAG_W-1:0]    key_tag;
    logic [POLICY_IDX_W-1:0] policy;
    logic [EPOCH_W-1:0]      label;
    logic [EXPIRY_W-1:0]     expiry;
    logic [EXPIRY_W-1:0]     now_coarse;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W_MAX-1:0]    row;
    logic [WAY_IDX_W-1:0]    scrub_way;
    logic                    bucket;
  } key_t;

  // Chains a slot takes from a row way or from a slot ahead
  typedef struct packed {
    logic take_curr;
    logic take_prev;
    logic roll_prev;
    logic take_event;
  } choice_t;

  typedef struct packed {
    logic same_row;
    logic same_key;
    logic same_policy;
    logic label_same;
    logic label_next;
    logic expired;
    choice_t choice;
  } pair_t;

  typedef struct packed {
    logic                valid;
    logic                match;
    logic                free;
    logic                live_expired;
    logic                label_same;
    logic                label_next;
    logic                expired;
    logic                own_policy;
    logic [EXPIRY_W-1:0] expiry;
    logic [COUNT_W-1:0]  curr;
    logic [COUNT_W-1:0]  prev;
    logic                event_sent;
    logic [EPOCH_W-1:0]  epoch;
  } row_way_t;

  typedef struct packed {
    logic                 wr_en;
    logic                 entry;
    logic [WAY_IDX_W-1:0] way;
  } writer_t;

  // Expiry of a way, and whether it is a live way of the slot's own policy in the slot's
  // window or the one before
  typedef struct packed {
    logic [EXPIRY_W-1:0] expiry;
    logic                own_same;
    logic                own_next;
  } way_expiry_t;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BKT_W:0] level_t;

  typedef struct packed {
    level_t          base;
    logic [PEND-1:0] pend;
  } level_expr_t;

  typedef struct packed {
    count_t          base;
    logic [PEND-1:0] pend;
  } count_expr_t;

  typedef struct packed {
    level_expr_t curr;
    logic        event_base;
    count_expr_t prev;
  } chain_t;

  typedef struct packed {
    chain_t             chain;
    logic               fresh;
    logic [EPOCH_W-1:0] epoch;
  } state_t;

  logic        [KEY_STAGES-1:0]           uses_q;
  key_t        [KEY_STAGES-1:0]           key_q;
  key_t                                   key_in;
  logic                                   uses_in;

  pair_t       [      WINDOW:1]           pair_d;
  pair_t       [      WINDOW:1]           pair_q;
  row_way_t    [  NUM_WAYS-1:0]           row_d;
  row_way_t    [  NUM_WAYS-1:0]           row_q;

  writer_t     [      WINDOW:1]           writer_q;
  logic        [  NUM_WAYS-1:0][WINDOW:2] far_writer_d;
  logic        [  NUM_WAYS-1:0][WINDOW:2] far_writer_q;
  way_expiry_t [      WINDOW:1]           writer_expiry;
  way_expiry_t [  NUM_WAYS-1:0]           way_expiry;
  logic        [  EXPIRY_W-1:0]           near_expiry     [2];
  logic        [  EXPIRY_W-1:0]           free_expiry;
  logic                                   any_own_same;
  logic                                   any_own_next;
  chain_t      [        PEND:1]           chain_q;

  level_t      [    LANDED-1:0]           landed_curr_q;
  logic        [LANDED_WAY-1:0]           landed_event_q;
  count_t      [LANDED_WAY-1:0]           landed_prev_q;
  logic                                   curr_landed;
  logic                                   prev_landed;

  op_e                                    me_op;
  logic        [    BANK_W-1:0]           me_bank;
  logic        [ ROW_W_MAX-1:0]           me_row;
  logic        [ WAY_IDX_W-1:0]           me_scrub_way;
  logic                                   me_uses;
  logic                                   me_request;
  logic                                   me_control;
  logic                                   me_bucket;
  level_t                                 me_zero;

  level_expr_t [      WINDOW:1]           ahead_curr;
  count_expr_t [      WINDOW:1]           ahead_prev;
  logic        [      WINDOW:1]           ahead_event;

  logic        [  NUM_WAYS-1:0][WINDOW:1] writes_way;
  logic        [  NUM_WAYS-1:0][WINDOW:1] youngest;
  logic        [  NUM_WAYS-1:0]           way_match;
  logic        [  NUM_WAYS-1:0]           way_free;
  logic        [  NUM_WAYS-1:0]           way_stale;
  state_t      [  NUM_WAYS-1:0]           way_state;

  logic                                   hit;
  logic                                   any_free;
  logic        [ WAY_IDX_W-1:0]           hit_way;
  logic        [ WAY_IDX_W-1:0]           free_way;
  logic                                   has_way;
  logic        [ WAY_IDX_W-1:0]           way;
  logic                                   wr_en;
  logic                                   wr_clear;
  state_t                                 state;

  logic                                   out_has_way;
  logic                                   out_hit;
  logic                                   out_fresh;
  logic        [ WAY_IDX_W-1:0]           out_way;
  logic        [    BANK_W-1:0]           out_bank;
  logic        [ ROW_W_MAX-1:0]           out_row;
  logic                                   out_wr_clear;
  logic        [   EPOCH_W-1:0]           out_epoch;
  logic        [  EXPIRY_W-1:0]           out_free_expiry;
  logic                                   out_own_same;
  logic                                   out_own_next;

  // Test expiry against the coarse time, within half the wrap
  function automatic logic is_expired(input logic [EXPIRY_W-1:0] now_coarse,
                                      input logic [EXPIRY_W-1:0] expiry);
    logic [EXPIRY_W-1:0] diff;
    diff = now_coarse - expiry;
    return !diff[EXPIRY_W-1];
  endfunction

  // Choose the chains by label difference. A bucket keeps a previous-window value in its
  // current chain, in that window's frame, and control slots take the way as stored.
  function automatic choice_t choose(input logic control, input logic bucket,
                                     input logic label_same, input logic label_next,
                                     input logic expired);
    choice_t choice;
    logic    current;
    logic    previous;
    current = label_same && !expired;
    previous = label_next && !expired;
    choice.take_curr = control || current || (bucket && previous);
    choice.take_prev = !bucket && (control || current);
    choice.roll_prev = !bucket && !control && previous;
    choice.take_event = control || current;
    return choice;
  endfunction

  // Keep pending slots within reach and take the base from the youngest committed one
  function automatic level_expr_t prune(input logic [CHAIN:1] chain, input level_t base,
                                        input level_t [LANDED-1:0] done);
    level_expr_t expr;
    logic        found;
    expr.pend = chain[PEND:1];
    expr.base = base;
    found = 1'b0;
    for (int j = PEND + 1; j <= CHAIN; j++) begin
      if (chain[j] && !found) begin
        expr.base = done[j-PEND-1];
        found = 1'b1;
      end
    end
    return expr;
  endfunction

  // Issue the row read
  assign uses_in = fe.valid && fe.tier[TIER].en && (fe.slot.op inside {OP_REQUEST, OP_CTR_READ,
                                                                        OP_CTR_CLEAR, OP_SCRUB});

  always_comb begin
    key_in.op = fe.slot.op;
    key_in.key_tag = fe.tier[TIER].key_tag;
    key_in.policy = fe.tier[TIER].policy;
    key_in.label = fe.tier[TIER].label;
    key_in.expiry = fe.tier[TIER].expiry;
    key_in.now_coarse = fe.tier[TIER].now_coarse;
    key_in.bank = fe.tier[TIER].bank;
    key_in.row = fe.tier[TIER].row;
    key_in.scrub_way = scrub.way;
    key_in.bucket = fe.tier[TIER].pol.cfg.ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
    if (fe.slot.op == OP_SCRUB) begin
      key_in.bank = scrub.bank;
      key_in.row  = scrub.row;
    end
  end

  assign rd.rd_valid = uses_in;
  assign rd.rd_bank  = key_in.bank;
  assign rd.rd_row   = key_in.row;
  assign scrub.take  = uses_in && (fe.slot.op == OP_SCRUB);

  // Carry the key of every slot up to the last writer the hazard sees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uses_q <= '0;
    end else begin
      uses_q <= {uses_q[KEY_STAGES-2:0], uses_in};
    end
  end

  // Keep these registers apart from the commit's copies of the same key fields, which
  // synthesis would otherwise join with them, so that the row compare stays beside the bank.
  (* keep *)
  always_ff @(posedge clk) begin
    key_q <= {key_q[KEY_STAGES-2:0], key_in};
  end

  // Compare the slot with every slot ahead whose write the row misses
  always_comb begin
    logic [EPOCH_W-1:0] label_diff;
    logic control;
    control = key_q[KEY_ROW].op inside {OP_CTR_READ, OP_CTR_CLEAR};
    for (int k = 1; k <= WINDOW; k++) begin
      label_diff = key_q[KEY_ROW].label - key_q[KEY_ROW+k].label;
      pair_d[k].same_row = (key_q[KEY_ROW+k].bank == key_q[KEY_ROW].bank) &&
          (key_q[KEY_ROW+k].row == key_q[KEY_ROW].row);
      pair_d[k].same_key = (key_q[KEY_ROW+k].key_tag == key_q[KEY_ROW].key_tag) &&
          (key_q[KEY_ROW+k].policy == key_q[KEY_ROW].policy);
      pair_d[k].same_policy = (key_q[KEY_ROW+k].policy == key_q[KEY_ROW].policy);
      pair_d[k].label_same = (label_diff == '0);
      pair_d[k].label_next = (label_diff == LABEL_NEXT);
      pair_d[k].expired = is_expired(key_q[KEY_ROW].now_coarse, key_q[KEY_ROW+k].expiry);

      // Choose the chains from slot k a stage ahead of the way select
      pair_d[k].choice = choose(
        control,
        key_q[KEY_ROW].bucket,
        pair_d[k].label_same,
        pair_d[k].label_next,
        pair_d[k].expired
      );
    end
  end

  // Classify each way of the returned row
  always_comb begin
    ctr_way_t way_data;
    logic [EPOCH_W-1:0] label_diff;
    logic own_policy;
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_data = ctr_way_t'(rd.rd_data[w]);
      way_data.valid = way_data.valid && rd.rd_data_valid;
      label_diff = key_q[KEY_ROW].label - way_data.entry.epoch;
      own_policy = way_data.valid && (way_data.entry.policy == key_q[KEY_ROW].policy);
      row_d[w].valid = way_data.valid;
      row_d[w].expired = is_expired(key_q[KEY_ROW].now_coarse, way_data.expiry);
      row_d[w].match = own_policy && !row_d[w].expired &&
          (way_data.entry.key_tag == key_q[KEY_ROW].key_tag);
      row_d[w].label_same = (label_diff == '0);
      row_d[w].label_next = (label_diff == LABEL_NEXT);
      row_d[w].free = !way_data.valid || row_d[w].expired ||
          (own_policy && !row_d[w].label_same && !row_d[w].label_next);
      row_d[w].live_expired = way_data.valid && row_d[w].expired;
      row_d[w].own_policy = own_policy;
      row_d[w].expiry = way_data.expiry;
      row_d[w].curr = way_data.entry.curr;
      row_d[w].prev = way_data.entry.prev;
      row_d[w].event_sent = way_data.event_sent;
      row_d[w].epoch = way_data.entry.epoch;
    end
  end

  // Find the youngest writer of each way among the slots two to six ahead. This is done a
  // stage early, from the writers as they stand one stage younger, so that the expiry
  // select stays off the way select loop.
  always_comb begin
    logic taken;
    for (int w = 0; w < NUM_WAYS; w++) begin
      taken = 1'b0;
      for (int k = 2; k <= WINDOW; k++) begin
        far_writer_d[w][k] = !taken && writer_q[k-1].wr_en && pair_d[k].same_row &&
            (writer_q[k-1].way == WAY_IDX_W'(w));
        taken = taken || far_writer_d[w][k];
      end
    end
  end

  always_ff @(posedge clk) begin
    pair_q <= pair_d;
    row_q <= row_d;
    far_writer_q <= far_writer_d;
  end

  // Land the committed counts a cycle after the commit. Keep the landing register apart
  // from the commit's copies, which synthesis would otherwise join with it, so that only
  // a wire crosses between the units.
  (* keep *)
  always_ff @(posedge clk) begin
    landed_curr_q  <= {landed_curr_q[LANDED-2:0], hz.done_curr};
    landed_event_q <= hz.done_event;
    landed_prev_q  <= hz.done_prev;
  end

  // Express each slot ahead's counts over the slots still to commit
  always_comb begin
    logic [CHAIN:1] curr_chain;
    logic [CHAIN:1] prev_chain;
    level_expr_t    prev_expr;
    prev_expr = '0;
    for (int k = 1; k <= WINDOW; k++) begin
      if (k <= PEND) begin
        curr_chain = '0;
        prev_chain = '0;
        curr_chain[k] = 1'b1;
        for (int m = 1; m <= PEND; m++) begin
          curr_chain[k+m] = chain_q[k].curr.pend[m-1];
          prev_chain[k+m] = chain_q[k].prev.pend[m-1];
        end
        ahead_curr[k] = prune(curr_chain, chain_q[k].curr.base, landed_curr_q);
        prev_expr = prune(prev_chain, level_t'(chain_q[k].prev.base), landed_curr_q);
        ahead_prev[k] = '{base: prev_expr.base[COUNT_W-1:0], pend: prev_expr.pend};
        ahead_event[k] = 1'b0;
      end else begin
        ahead_curr[k]  = '{base: landed_curr_q[k-PEND-1], pend: '0};
        ahead_prev[k]  = '{base: landed_prev_q[k-PEND-1], pend: '0};
        ahead_event[k] = landed_event_q[k-PEND-1];
      end
    end
  end

  // Overlay the youngest write of each way on the row
  assign me_op = key_q[KEY_HAZARD].op;
  assign me_bank = key_q[KEY_HAZARD].bank;
  assign me_row = key_q[KEY_HAZARD].row;
  assign me_scrub_way = key_q[KEY_HAZARD].scrub_way;
  assign me_uses = uses_q[KEY_HAZARD];
  assign me_request = (me_op == OP_REQUEST);
  assign me_control = (me_op inside {OP_CTR_READ, OP_CTR_CLEAR});
  assign me_bucket = key_q[KEY_HAZARD].bucket;
  assign me_zero = {key_q[KEY_HAZARD].label[0], BKT_W'(0)};

  always_comb begin
    logic taken;
    choice_t row_choice;
    level_t row_level;
    for (int w = 0; w < NUM_WAYS; w++) begin
      taken = 1'b0;
      for (int k = 1; k <= WINDOW; k++) begin
        writes_way[w][k] = writer_q[k].wr_en && pair_q[k].same_row &&
            (writer_q[k].way == WAY_IDX_W'(w));
        youngest[w][k] = writes_way[w][k] && !taken;
        taken = taken || writes_way[w][k];
      end

      // Take flags from the row, or from the youngest writer. An expired way is free and
      // never matches, so a scrub of it changes nothing that a request sees.
      way_match[w] = row_q[w].match;
      way_free[w]  = row_q[w].free;
      way_stale[w] = row_q[w].live_expired;
      for (int k = 1; k <= WINDOW; k++) begin
        if (youngest[w][k]) begin
          way_match[w] = writer_q[k].entry && pair_q[k].same_key && !pair_q[k].expired;
          way_free[w] = !writer_q[k].entry || pair_q[k].expired ||
              (pair_q[k].same_policy && !pair_q[k].label_same && !pair_q[k].label_next);
          way_stale[w] = writer_q[k].entry && pair_q[k].expired;
        end
      end

      // Roll the row forward, or take it as stored for control slots
      row_choice =
          choose(me_control, me_bucket, row_q[w].label_same, row_q[w].label_next, row_q[w].expired);
      row_level = {
        row_q[w].epoch[0], me_bucket ? row_q[w].prev[BKT_W-COUNT_W-1:0] : '0, row_q[w].curr
      };

      way_state[w] = '0;
      way_state[w].epoch = row_q[w].epoch;
      way_state[w].fresh = row_choice.take_event;
      way_state[w].chain.event_base = row_choice.take_event && row_q[w].event_sent;
      way_state[w].chain.curr.base = row_choice.take_curr ? row_level : me_zero;
      if (row_choice.take_prev) begin
        way_state[w].chain.prev.base = row_q[w].prev;
      end else if (row_choice.roll_prev) begin
        way_state[w].chain.prev.base = row_q[w].curr;
      end

      // Override with the youngest writer, by the chains chosen a stage earlier
      for (int k = 1; k <= WINDOW; k++) begin
        if (youngest[w][k]) begin
          way_state[w] = '0;
          way_state[w].epoch = key_q[KEY_HAZARD+k].label;
          way_state[w].fresh = pair_q[k].choice.take_event;
          way_state[w].chain.event_base = pair_q[k].choice.take_event && ahead_event[k];
          way_state[w].chain.curr = '{base: me_zero, pend: '0};
          if (pair_q[k].choice.take_curr) begin
            way_state[w].chain.curr = ahead_curr[k];
          end
          if (pair_q[k].choice.take_prev) begin
            way_state[w].chain.prev = ahead_prev[k];
          end else if (pair_q[k].choice.roll_prev) begin
            way_state[w].chain.prev = '{
                base: ahead_curr[k].base[COUNT_W-1:0],
                pend: ahead_curr[k].pend
            };
          end
        end
      end
    end
  end

  // Take each way's expiry from the slot just ahead, a slot further ahead or the row
  always_comb begin
    for (int k = 1; k <= WINDOW; k++) begin
      writer_expiry[k].expiry = key_q[KEY_HAZARD+k].expiry;
      writer_expiry[k].own_same = writer_q[k].entry && pair_q[k].same_policy &&
          pair_q[k].label_same && !pair_q[k].expired;
      writer_expiry[k].own_next = writer_q[k].entry && pair_q[k].same_policy &&
          pair_q[k].label_next && !pair_q[k].expired;
    end
  end

  always_comb begin
    way_expiry_t far;
    any_own_same = 1'b0;
    any_own_next = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      far = '0;
      for (int k = 2; k <= WINDOW; k++) begin
        if (far_writer_q[w][k]) begin
          far = far | writer_expiry[k];
        end
      end
      if (writes_way[w][1]) begin
        way_expiry[w] = writer_expiry[1];
      end else if (far_writer_q[w] != '0) begin
        way_expiry[w] = far;
      end else begin
        way_expiry[w] = '{
            expiry: row_q[w].expiry,
            own_same: row_q[w].own_policy && row_q[w].label_same && !row_q[w].expired,
            own_next: row_q[w].own_policy && row_q[w].label_next && !row_q[w].expired
        };
      end
      any_own_same = any_own_same || way_expiry[w].own_same;
      any_own_next = any_own_next || way_expiry[w].own_next;
    end
  end

  // Take the soonest expiry of the row, in pairs of ways. Every way of a full set is live,
  // so its expiry lies within half the wrap after now and the sign of a difference orders
  // two of them. The time left is taken after the register.
  always_comb begin
    logic [EXPIRY_W-1:0] diff;
    for (int p = 0; p < 2; p++) begin
      diff = way_expiry[2*p+1].expiry - way_expiry[2*p].expiry;
      near_expiry[p] = diff[EXPIRY_W-1] ? way_expiry[2*p+1].expiry : way_expiry[2*p].expiry;
    end
    diff = near_expiry[1] - near_expiry[0];
    free_expiry = diff[EXPIRY_W-1] ? near_expiry[1] : near_expiry[0];
  end

  // Take the matching way, or else the lowest free one
  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    any_free = 1'b0;
    free_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) begin
        hit = 1'b1;
        hit_way = WAY_IDX_W'(w);
      end
      if (way_free[w]) begin
        any_free = 1'b1;
        free_way = WAY_IDX_W'(w);
      end
    end
  end

  always_comb begin
    has_way = 1'b0;
    way = hit_way;
    wr_en = 1'b0;
    wr_clear = 1'b0;
    case (me_op)
      OP_REQUEST: begin
        has_way = hit || any_free;
        way = hit ? hit_way : free_way;
        wr_en = has_way;
      end
      OP_CTR_READ: begin
        has_way = hit;
      end
      OP_CTR_CLEAR: begin
        has_way = hit;
        wr_en = hit;
        wr_clear = 1'b1;
      end
      OP_SCRUB: begin
        way = me_scrub_way;
        wr_en = way_stale[me_scrub_way];
        wr_clear = 1'b1;
      end
      default: begin
      end
    endcase
    has_way = has_way && me_uses;
    wr_en = wr_en && me_uses;
    state = '0;
    state.chain.curr.base = me_zero;
    if (hit && me_uses && (me_request || me_control)) begin
      state = way_state[hit_way];
    end
  end

  // Register the result for the slots behind and for the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_q <= '0;
    end else begin
      writer_q[1] <= '{wr_en: wr_en, entry: me_request, way: way};
      for (int k = 2; k <= WINDOW; k++) begin
        writer_q[k] <= writer_q[k-1];
      end
    end
  end

  // Keep the chain apart from the commit's copies of its pending bits, so that the prune
  // selects read registers of this unit.
  (* keep *)
  always_ff @(posedge clk) begin
    chain_q[1] <= state.chain;
    for (int k = 2; k <= PEND; k++) begin
      chain_q[k] <= chain_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_has_way <= 1'b0;
      out_hit <= 1'b0;
    end else begin
      out_has_way <= has_way;
      out_hit <= hit && me_uses && (me_request || me_control);
    end
  end

  always_ff @(posedge clk) begin
    out_fresh <= state.fresh;
    out_way <= way;
    out_bank <= me_bank;
    out_row <= me_row;
    out_wr_clear <= wr_clear;
    out_epoch <= state.epoch;
    out_free_expiry <= free_expiry;
    out_own_same <= any_own_same;
    out_own_next <= any_own_next;
  end

  assign hz.has_way = out_has_way;
  assign hz.hit = out_hit;
  assign hz.fresh = out_fresh;
  assign hz.way = out_way;
  assign hz.bank = out_bank;
  assign hz.row = out_row;
  assign hz.wr_en = writer_q[1].wr_en;
  assign hz.wr_clear = out_wr_clear;
  assign hz.epoch = out_epoch;
  assign hz.free_dc = out_free_expiry - key_q[KEY_HAZARD+1].now_coarse;
  assign hz.own_same = out_own_same;
  assign hz.own_next = out_own_next;

  // Take the base from the slot five ahead when it is pending, since its count has landed
  assign curr_landed = chain_q[1].curr.pend[PEND-1];
  assign prev_landed = chain_q[1].prev.pend[PEND-1];

  assign hz.curr_base = curr_landed ? landed_curr_q[0] : chain_q[1].curr.base;
  assign hz.curr_pend = chain_q[1].curr.pend[PEND_OUT-1:0];
  assign hz.event_base = curr_landed ? landed_event_q[0] : chain_q[1].event_base;
  assign hz.prev_base = prev_landed ? landed_curr_q[0][COUNT_W-1:0] : chain_q[1].prev.base;
  assign hz.prev_pend = chain_q[1].prev.pend[PEND_OUT-1:0];

endmodule
