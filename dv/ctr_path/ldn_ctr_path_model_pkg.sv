// Sequential reference model of the counter path

package ldn_ctr_path_model_pkg;
  import ldn_pkg::*;

  typedef logic [127:0] wide_t;

  localparam longint BKT_ONE = longint'(1) << BKT_FRAC_W;

  // One slot as the front end presents it, with each tier's scrubber position
  typedef struct {
    slot_t                slot;
    tier_req_t            tier[MAX_TIERS];
    logic [BANK_W-1:0]    scrub_bank[MAX_TIERS];
    logic [ROW_W_MAX-1:0] scrub_row[MAX_TIERS];
    logic [WAY_IDX_W-1:0] scrub_way[MAX_TIERS];
  } slot_item_t;

  // Everything the path must emit for one slot
  typedef struct {
    logic                    wr_en[MAX_TIERS];
    ctr_write_t              wr[MAX_TIERS];
    logic                    dec_valid;
    dec_beat_t               dec;
    logic                    record_valid[MAX_TIERS];
    record_t                 record[MAX_TIERS];
    op_e                     op;
    logic [POLICY_IDX_W-1:0] read_policy;
    logic                    update_en[MAX_TIERS];
    stat_update_t            update[MAX_TIERS];
    logic                    ctr_valid;
    ctr_result_t             ctr[MAX_TIERS];
    logic [TS_W-1:0]         late_ns;
    logic [TS_W-1:0]         ts_eff;
    rt_lane_t                lane[MAX_TIERS];
    logic                    no_time;
    // Intermediate values for directed checks
    logic [COUNT_W-1:0]      est_curr[MAX_TIERS];
    logic [COUNT_W-1:0]      est_prev[MAX_TIERS];
    logic [31:0]             fraction[MAX_TIERS];
  } expect_t;

  // Fraction of the window elapsed, in units of 2^-32, rounded down
  function automatic logic [31:0] weight_fraction(input logic [WINDOW_W-1:0] elapsed,
                                                  input logic [NORM_SHIFT_W-1:0] shift,
                                                  input logic [RECIP_W-1:0] recip);
    wide_t product;
    product = (wide_t'(elapsed) << shift) * wide_t'(recip);
    return product[72:41];
  endfunction

  // Whole requests of prev times the weight, rounded up
  function automatic logic [COUNT_W-1:0] prev_weighted(input logic [COUNT_W-1:0] prev,
                                                       input logic [31:0] fraction);
    wide_t weighted;
    weighted = wide_t'(prev) * ((wide_t'(1) << 32) - wide_t'(fraction));
    return COUNT_W'((weighted + (wide_t'(1) << 32) - 1) >> 32);
  endfunction

  // Reciprocal and shift the policy unit derives from W
  function automatic void window_constants(input logic [WINDOW_W-1:0] window,
                                           output logic [RECIP_W-1:0] recip,
                                           output logic [NORM_SHIFT_W-1:0] shift);
    int p;
    wide_t numerator;
    p = 0;
    for (int i = 0; i < WINDOW_W; i++) begin
      if (window[i]) p = i;
    end
    shift = NORM_SHIFT_W'(41 - p);
    numerator = (wide_t'(1) << (p + 32)) - 1;
    recip = RECIP_W'(numerator / wide_t'(window));
  endfunction

  function automatic logic is_expired(input logic [EXPIRY_W-1:0] now_coarse,
                                      input logic [EXPIRY_W-1:0] expiry);
    logic [EXPIRY_W-1:0] diff;
    diff = now_coarse - expiry;
    return diff < (EXPIRY_W'(1) << (EXPIRY_W - 1));
  endfunction

  // Drain of a bucket since its window start in units of 2^-10, on the grid of its type
  function automatic longint bucket_drain(input ptype_e ptype, input logic [WINDOW_W-1:0] window,
                                          input logic [COUNT_W-1:0] limit,
                                          input logic [WINDOW_W-1:0] elapsed);
    wide_t product;
    product = wide_t'(elapsed) * wide_t'(limit);
    if (ptype == PTYPE_GCRA) return longint'((product << BKT_FRAC_W) / wide_t'(window));
    return longint'((product / wide_t'(window)) << BKT_FRAC_W);
  endfunction

  // Decoded retry field in ns, or all ones for no time
  function automatic wide_t retry_ns(input logic [RETRY_W-1:0] retry);
    logic [ RETRY_EXP_W-1:0] exponent;
    logic [RETRY_FRAC_W-1:0] fraction;
    {exponent, fraction} = retry;
    if (retry == RETRY_NO_TIME) return '1;
    if (exponent == '0) return wide_t'(fraction);
    return (wide_t'(1024) + wide_t'(fraction)) << (exponent - 1);
  endfunction

  class ctr_path_model;
    int unsigned num_tiers;
    ctr_row_t rows[MAX_TIERS][logic [BANK_W+ROW_W_MAX-1:0]];

    function new(int unsigned tiers);
      num_tiers = tiers;
    endfunction

    function void clear();
      for (int t = 0; t < MAX_TIERS; t++) rows[t].delete();
    endfunction

    function ctr_way_t get_way(int t, logic [BANK_W-1:0] bank, logic [ROW_W_MAX-1:0] row, int way);
      if (!rows[t].exists({bank, row})) return '0;
      return ctr_way_t'(rows[t][{bank, row}][way]);
    endfunction

    function void set_way(int t, logic [BANK_W-1:0] bank, logic [ROW_W_MAX-1:0] row, int way,
                          ctr_way_t data);
      if (!rows[t].exists({bank, row})) rows[t][{bank, row}] = '0;
      rows[t][{bank, row}][way] = data;
    endfunction

    // Handle one slot alone, as the interface specification describes
    function expect_t step(slot_item_t item);
      expect_t                      e;
      tier_req_t                    tr;
      ctr_way_t                     way_data;
      logic                         used       [MAX_TIERS];
      logic                         has_way    [MAX_TIERS];
      logic                         hit        [MAX_TIERS];
      int                           way        [MAX_TIERS];
      logic      [     COUNT_W-1:0] curr       [MAX_TIERS];
      logic      [     COUNT_W-1:0] prev       [MAX_TIERS];
      logic                         sent       [MAX_TIERS];
      logic      [     COUNT_W-1:0] weighted   [MAX_TIERS];
      logic                         fits       [MAX_TIERS];
      logic                         tier_ok    [MAX_TIERS];
      logic                         denied     [MAX_TIERS];
      logic                         marked     [MAX_TIERS];
      logic      [     COUNT_W-1:0] remaining  [MAX_TIERS];
      logic                         allowed;
      logic                         any_denied;
      logic                         any_marked;
      logic                         any_full;
      logic      [     EPOCH_W-1:0] label_diff;
      logic                         expired;
      logic      [    COUNT_W+16:0] total;
      logic      [     COUNT_W-1:0] next_curr;
      logic      [      COST_W-1:0] cost;
      int                           reported;
      logic      [     COUNT_W-1:0] least;
      logic                         bucket     [MAX_TIERS];
      logic                         previous   [MAX_TIERS];
      longint                       level      [MAX_TIERS];
      longint                       drain      [MAX_TIERS];
      logic                         drained    [MAX_TIERS];
      logic      [RESET_TIME_W-1:0] reset_left [MAX_TIERS];
      logic      [       BKT_W-1:0] stored;
      longint                       level_new;
      longint                       room;
      wide_t                        refill;

      e = '{op: OP_REQUEST, default: '0};
      foreach (e.wr_en[t]) begin
        e.wr_en[t] = 1'b0;
        e.wr[t] = '0;
        e.record_valid[t] = 1'b0;
        e.record[t] = '0;
        e.update_en[t] = 1'b0;
        e.update[t] = '0;
        e.ctr[t] = '0;
        e.est_curr[t] = '0;
        e.est_prev[t] = '0;
        e.fraction[t] = '0;
        e.lane[t] = '0;
      end
      e.op = item.slot.op;
      e.read_policy = item.slot.stat_policy;
      e.dec_valid = (item.slot.op == OP_REQUEST);
      e.late_ns = item.slot.late_ns;
      e.ts_eff = item.slot.ts_eff;
      e.ctr_valid = (item.slot.op inside {OP_CTR_READ, OP_CTR_CLEAR});
      cost = item.slot.cost;

      // Scrub: clear the named way when it is valid and expired
      if (item.slot.op == OP_SCRUB) begin
        for (int t = 0; t < num_tiers; t++) begin
          if (!item.tier[t].en) continue;
          way_data = get_way(t, item.scrub_bank[t], item.scrub_row[t], item.scrub_way[t]);
          if (way_data.valid && is_expired(item.tier[t].now_coarse, way_data.expiry)) begin
            e.wr_en[t] = 1'b1;
            e.wr[t] = '{
                bank: item.scrub_bank[t],
                row: item.scrub_row[t],
                way: item.scrub_way[t],
                data: '0
            };
            set_way(t, item.scrub_bank[t], item.scrub_row[t], item.scrub_way[t], '0);
          end
        end
        return e;
      end

      if (item.slot.op inside {OP_STAT_READ, OP_STAT_CLEAR}) return e;

      // Find the matching way, or else the lowest free one. An expired way never matches.
      for (int t = 0; t < MAX_TIERS; t++) begin
        used[t] = (t < num_tiers) && item.tier[t].en;
        has_way[t] = 1'b0;
        hit[t] = 1'b0;
        way[t] = 0;
        curr[t] = '0;
        prev[t] = '0;
        sent[t] = 1'b0;
        bucket[t] = 1'b0;
        previous[t] = 1'b0;
        level[t] = 0;
        if (!used[t]) continue;
        tr = item.tier[t];
        bucket[t] = tr.pol.cfg.ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          way_data = get_way(t, tr.bank, tr.row, w);
          expired  = is_expired(tr.now_coarse, way_data.expiry);
          if (way_data.valid && !expired && way_data.entry.key_tag == tr.key_tag &&
              way_data.entry.policy == tr.policy) begin
            hit[t] = 1'b1;
            way[t] = w;
          end
        end
        if (hit[t]) begin
          has_way[t] = 1'b1;
          way_data = get_way(t, tr.bank, tr.row, way[t]);
          label_diff = tr.label - way_data.entry.epoch;
          stored = {way_data.entry.prev[BKT_W-COUNT_W-1:0], way_data.entry.curr};
          if (item.slot.op != OP_REQUEST || label_diff == 0) begin
            curr[t]  = way_data.entry.curr;
            prev[t]  = way_data.entry.prev;
            sent[t]  = way_data.event_sent;
            level[t] = longint'(stored);
          end else if (label_diff == 1) begin
            prev[t] = way_data.entry.curr;
            previous[t] = 1'b1;
            level[t] = longint'(stored) - longint'(tr.pol.cfg.limit) * BKT_ONE;
          end
        end else if (item.slot.op == OP_REQUEST) begin
          for (int w = NUM_WAYS - 1; w >= 0; w--) begin
            way_data   = get_way(t, tr.bank, tr.row, w);
            label_diff = tr.label - way_data.entry.epoch;
            if (!way_data.valid || is_expired(
                    tr.now_coarse, way_data.expiry
                ) || (way_data.entry.policy == tr.policy && label_diff >= 2)) begin
              has_way[t] = 1'b1;
              way[t] = w;
            end
          end
        end
      end

      // Counter read or clear returns the way as stored
      if (e.ctr_valid) begin
        for (int t = 0; t < num_tiers; t++) begin
          if (!used[t]) continue;
          tr = item.tier[t];
          e.ctr[t].en = 1'b1;
          e.ctr[t].hit = hit[t];
          e.ctr[t].bank = tr.bank;
          e.ctr[t].row = tr.row;
          e.ctr[t].policy = tr.policy;
          e.ctr[t].label = tr.label;
          if (hit[t]) begin
            way_data = get_way(t, tr.bank, tr.row, way[t]);
            e.ctr[t].way = WAY_IDX_W'(way[t]);
            e.ctr[t].event_sent = way_data.event_sent;
            e.ctr[t].curr = way_data.entry.curr;
            e.ctr[t].prev = way_data.entry.prev;
            e.ctr[t].epoch = way_data.entry.epoch;
            if (item.slot.op == OP_CTR_CLEAR) begin
              e.wr_en[t] = 1'b1;
              e.wr[t] = '{bank: tr.bank, row: tr.row, way: WAY_IDX_W'(way[t]), data: '0};
              set_way(t, tr.bank, tr.row, way[t], '0);
            end
          end
        end
        return e;
      end

      // Compare every enabled tier
      allowed = 1'b1;
      for (int t = 0; t < num_tiers; t++) begin
        tier_ok[t] = 1'b1;
        fits[t] = 1'b1;
        if (!used[t]) continue;
        tr = item.tier[t];
        e.fraction[t] = weight_fraction(tr.elapsed, tr.pol.norm_shift, tr.pol.recip);
        weighted[t] = prev_weighted(prev[t], e.fraction[t]);
        e.est_curr[t] = curr[t];
        e.est_prev[t] = prev[t];
        total = (COUNT_W + 17)'(curr[t]) + (COUNT_W + 17)'(cost) + (COUNT_W + 17)'(weighted[t]);
        fits[t] = total <= (COUNT_W + 17)'(tr.pol.cfg.limit);

        // Test a bucket against its drain, in units of 2^-10
        drain[t] = bucket_drain(tr.pol.cfg.ptype, tr.pol.cfg.window, tr.pol.cfg.limit, tr.elapsed);
        drained[t] = level[t] <= drain[t];
        if (bucket[t]) begin
          fits[t] = (COUNT_W'(cost) <= tr.pol.cfg.burst) &&
              (level[t] + longint'(cost) * BKT_ONE <= longint'(tr.pol.cfg.burst) * BKT_ONE + drain[t]);
        end
        if (has_way[t]) tier_ok[t] = fits[t];
        else tier_ok[t] = tr.pol.cfg.action inside {ACTION_ALLOW, ACTION_MARK};
        allowed = allowed && tier_ok[t];
      end

      // Lane fields as the retry unit takes them, from the rows before this slot's write
      e.no_time = 1'b0;
      for (int t = 0; t < num_tiers; t++) begin
        if (!used[t]) continue;
        tr = item.tier[t];
        e.lane[t].active = 1'b1;
        e.lane[t].has_way = has_way[t];
        e.lane[t].full = !has_way[t];
        e.lane[t].ptype = tr.pol.cfg.ptype;
        e.lane[t].action = tr.pol.cfg.action;
        e.lane[t].cost = cost;
        e.lane[t].limit = tr.pol.cfg.limit;
        e.lane[t].burst = tr.pol.cfg.burst;
        e.lane[t].window = tr.pol.cfg.window;
        e.lane[t].elapsed = tr.elapsed;
        e.lane[t].rate = tr.pol.rate;
        e.lane[t].rate_shift = tr.pol.rate_shift;
        e.lane[t].prev = prev[t];
        e.lane[t].free_dc = '1;
        for (int w = 0; w < NUM_WAYS; w++) begin
          way_data = get_way(t, tr.bank, tr.row, w);
          label_diff = tr.label - way_data.entry.epoch;
          expired = is_expired(tr.now_coarse, way_data.expiry);
          if (EXPIRY_W'(way_data.expiry - tr.now_coarse) < e.lane[t].free_dc) begin
            e.lane[t].free_dc = way_data.expiry - tr.now_coarse;
          end
          if (way_data.valid && !expired && way_data.entry.policy == tr.policy) begin
            if (label_diff == 0) e.lane[t].own_same = 1'b1;
            if (label_diff == 1) e.lane[t].own_next = 1'b1;
          end
        end
        if (COUNT_W'(cost) > (bucket[t] ? tr.pol.cfg.burst : tr.pol.cfg.limit)) e.no_time = 1'b1;
      end

      // Count, mark and record
      any_denied = 1'b0;
      any_marked = 1'b0;
      any_full   = 1'b0;
      for (int t = 0; t < num_tiers; t++) begin
        denied[t] = 1'b0;
        marked[t] = 1'b0;
        remaining[t] = COUNT_MAX;
        if (!used[t]) continue;
        tr = item.tier[t];
        e.update_en[t] = 1'b1;
        e.update[t].policy = tr.policy;
        reset_left[t] = RESET_TIME_W'(tr.pol.cfg.window - tr.elapsed);
        if (has_way[t] && bucket[t]) begin
          if (allowed) begin
            level_new = (drained[t] ? drain[t] : level[t]) + longint'(cost) * BKT_ONE;
          end else if (tr.pol.cfg.count_denied && drained[t]) begin
            level_new = drain[t] + longint'((COUNT_W'(cost) < tr.pol.cfg.burst) ? COUNT_W'(cost) :
                                            tr.pol.cfg.burst) * BKT_ONE;
          end else if (tr.pol.cfg.count_denied) begin
            level_new = level[t] + longint'(cost) * BKT_ONE;
            if (level_new > drain[t] + longint'(tr.pol.cfg.burst) * BKT_ONE) begin
              level_new = drain[t] + longint'(tr.pol.cfg.burst) * BKT_ONE;
            end
          end else if (drained[t] && previous[t]) begin
            level_new = drain[t];
          end else begin
            level_new = level[t];
          end
          denied[t] = !fits[t];
          marked[t] = level_new - drain[t] > longint'(tr.pol.cfg.soft_mark) * BKT_ONE;

          // Whole calls left in the burst, and the time until the bucket is full again
          room = longint'(tr.pol.cfg.burst) * BKT_ONE + drain[t] - level_new;
          if (level_new <= drain[t]) remaining[t] = tr.pol.cfg.burst;
          else remaining[t] = (room < 0) ? '0 : COUNT_W'(room / BKT_ONE);
          refill = (wide_t'(level_new) * wide_t'(tr.pol.rate) + (wide_t'(1) << tr.pol.rate_shift) - 1)
              >> tr.pol.rate_shift;
          reset_left[t] = (refill <= wide_t'(tr.elapsed)) ? '0 :
              RESET_TIME_W'(refill - wide_t'(tr.elapsed));
          next_curr = COUNT_W'(level_new);
          prev[t] = COUNT_W'(level_new >> COUNT_W);
        end else if (has_way[t]) begin
          next_curr = curr[t];
          if (allowed || tr.pol.cfg.count_denied) begin
            total = (COUNT_W + 17)'(curr[t]) + (COUNT_W + 17)'(cost);
            next_curr = (total > (COUNT_W + 17)'(COUNT_MAX)) ? COUNT_MAX : COUNT_W'(total);
          end
          denied[t] = !fits[t];
          total = (COUNT_W + 17)'(curr[t]) + (COUNT_W + 17)'(cost) + (COUNT_W + 17)'(weighted[t]);
          marked[t] = total > (COUNT_W + 17)'(tr.pol.cfg.soft_mark);
          total = (COUNT_W + 17)'(next_curr) + (COUNT_W + 17)'(weighted[t]);
          remaining[t] = (total >= (COUNT_W + 17)'(tr.pol.cfg.limit)) ? '0 :
              COUNT_W'((COUNT_W + 17)'(tr.pol.cfg.limit) - total);
        end
        if (has_way[t]) begin
          if (!fits[t] && !sent[t]) begin
            e.record_valid[t] = 1'b1;
            e.record[t] = '{
                key_tag: tr.key_tag,
                reserved: '0,
                tier: TIER_IDX_W'(t),
                policy: tr.policy,
                label: tr.label,
                req_tag: item.slot.tag,
                win_start: tr.win_start,
                ts: item.slot.ts_eff
            };
          end
          e.lane[t].curr = next_curr;
          e.lane[t].prev = prev[t];
          e.lane[t].level = BKT_W'({prev[t], next_curr});
          way_data = '0;
          way_data.valid = 1'b1;
          way_data.expiry = tr.expiry;
          way_data.event_sent = sent[t] || !fits[t];
          way_data.entry = '{
              prev: prev[t],
              curr: next_curr,
              epoch: tr.label,
              policy: tr.policy,
              key_tag: tr.key_tag
          };
          e.wr_en[t] = 1'b1;
          e.wr[t] = '{bank: tr.bank, row: tr.row, way: WAY_IDX_W'(way[t]), data: way_data};
          set_way(t, tr.bank, tr.row, way[t], way_data);
        end else begin
          any_full = 1'b1;
          e.update[t].table_full = 1'b1;
          denied[t] = !(tr.pol.cfg.action inside {ACTION_ALLOW, ACTION_MARK});
          marked[t] = (tr.pol.cfg.action == ACTION_MARK);
        end
        any_denied = any_denied || denied[t];
        any_marked = any_marked || marked[t];
      end

      // Verdict, reported tier, remaining quota and reset time
      e.dec.tag = item.slot.tag;
      e.dec.verdict = any_denied ? VERDICT_DENY : (any_marked ? VERDICT_MARK : VERDICT_ALLOW);
      e.dec.flags.table_full = any_full;
      e.dec.flags.late_ts = item.slot.late_ts;
      reported = -1;
      least = COUNT_MAX;
      for (int t = 0; t < num_tiers; t++) begin
        if (used[t] && has_way[t] && (reported < 0 || remaining[t] < least)) begin
          reported = t;
          least = remaining[t];
        end
      end
      e.dec.remaining = least;
      if (any_denied) begin
        for (int t = num_tiers - 1; t >= 0; t--) begin
          if (denied[t]) reported = t;
        end
      end
      if (reported < 0) begin
        e.dec.tier = 2'd3;
        e.dec.reset_ns = '0;
      end else begin
        e.dec.tier = TIER_IDX_W'(reported);
        e.dec.reset_ns = reset_left[reported];
      end
      for (int t = 0; t < num_tiers; t++) begin
        e.update[t].allowed = (e.dec.verdict == VERDICT_ALLOW);
        e.update[t].marked  = (e.dec.verdict == VERDICT_MARK);
        e.update[t].denied  = (e.dec.verdict == VERDICT_DENY);
      end
      return e;
    endfunction
  endclass

endpackage
