// Counter path test scenarios, included in the testbench module

// Build a policy with its reciprocal and shift
function automatic policy_t make_policy(
    input logic [COUNT_W-1:0] limit, input logic [COUNT_W-1:0] soft_mark,
    input logic [WINDOW_W-1:0] window, input action_e action, input logic count_denied);
  // verilator no_inline_task
  policy_t pol;
  pol = '0;
  pol.cfg.limit = limit;
  pol.cfg.soft_mark = soft_mark;
  pol.cfg.window = window;
  pol.cfg.action = action;
  pol.cfg.count_denied = count_denied;
  window_constants(window, pol.recip, pol.norm_shift);
  return pol;
endfunction

function automatic void add_policy(input int t, input int index, input policy_t pol,
                                   input logic [TS_W-1:0] start, input logic [EPOCH_W-1:0] label);
  policies[t][index] = '{pol: pol, start: start, label: label};
endfunction

// Restart a policy's windows at a time, three labels on
function automatic void restart_policy(input int t, input int index, input logic [TS_W-1:0] at);
  logic [TS_W-1:0] windows;
  windows = (at - policies[t][index].start) / TS_W'(policies[t][index].pol.cfg.window);
  policies[t][index].label = policies[t][index].label + EPOCH_W'(windows) + EPOCH_W'(3);
  policies[t][index].start = at;
endfunction

function automatic key_t make_key(input logic [KEY_TAG_W-1:0] tag,
                                  input logic [POLICY_IDX_W-1:0] policy,
                                  input logic [BANK_W-1:0] bank, input logic [ROW_W_MAX-1:0] row);
  // verilator no_inline_task
  return '{tag: tag, policy: policy, bank: bank, row: row};
endfunction

function automatic logic [EXPIRY_W-1:0] coarse(input logic [TS_W-1:0] ts);
  return ts[EXPIRY_SHIFT+:EXPIRY_W];
endfunction

// Tier fields of a key at a time, as the front end derives them
function automatic tier_req_t tier_fields(input policy_entry_t entry, input key_t key,
                                          input logic [TS_W-1:0] ts);
  // verilator no_inline_task
  tier_req_t req;
  logic [TS_W-1:0] windows;
  logic [TS_W-1:0] start;
  windows = (ts - entry.start) / TS_W'(entry.pol.cfg.window);
  start = entry.start + windows * TS_W'(entry.pol.cfg.window);
  req.en = 1'b1;
  req.policy = key.policy;
  req.key_tag = key.tag;
  req.bank = key.bank;
  req.row = key.row;
  req.pol = entry.pol;
  req.label = entry.label + EPOCH_W'(windows);
  req.elapsed = WINDOW_W'(ts - start);
  req.win_start = start;
  req.expiry = EXPIRY_W'((start + 2 * TS_W'(entry.pol.cfg.window) + (TS_W'(1) << EXPIRY_SHIFT) - 1)
                           >> EXPIRY_SHIFT);
  req.now_coarse = ts[EXPIRY_SHIFT+:EXPIRY_W];
  return req;
endfunction

function automatic tier_req_t tier_at(input int t, input key_t key, input logic [TS_W-1:0] ts);
  return tier_fields(policies[t][int'(key.policy)], key, ts);
endfunction

function automatic tier_req_t junk_tier();
  // verilator no_inline_task
  tier_req_t req;
  req = {
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom()
  };
  return req;
endfunction

function automatic slot_item_t empty_item(input op_e op, input logic [TS_W-1:0] ts);
  slot_item_t item;
  item.slot.op  = op;
  item.slot.tag = next_tag;
  next_tag++;
  item.slot.ts_eff = ts;
  item.slot.late_ts = 1'b0;
  item.slot.late_ns = '0;
  item.slot.cost = COST_W'($urandom());
  item.slot.stat_policy = POLICY_IDX_W'($urandom());
  for (int t = 0; t < MAX_TIERS; t++) begin
    item.tier[t] = junk_tier();
    item.tier[t].en = 1'b0;
    item.scrub_bank[t] = BANK_W'($urandom());
    item.scrub_row[t] = ROW_W_MAX'($urandom());
    item.scrub_way[t] = WAY_IDX_W'($urandom());
  end
  return item;
endfunction

function automatic void push_item(input slot_item_t item);
  plan.push_back('{valid: 1'b1, item: item});
endfunction

function automatic void push_gap(input int cycles);
  slot_item_t item;
  for (int i = 0; i < cycles; i++) plan.push_back('{valid: 1'b0, item: item});
endfunction

// Request on the keys of the enabled tiers
function automatic void push_request(input key_t keys[MAX_TIERS],
                                     input logic [MAX_TIERS-1:0] enable,
                                     input logic [COST_W-1:0] cost, input logic [TS_W-1:0] ts);
  slot_item_t item;
  logic [TS_W-1:0] late_ns;
  item = empty_item(OP_REQUEST, ts);
  item.slot.cost = cost;
  item.slot.late_ts = ($urandom_range(9) == 0) && ts != 0;

  // Keep the late time within ts_eff, because the request's own timestamp is ts_eff - late_ns
  if (item.slot.late_ts) begin
    late_ns = (TS_W'($urandom_range(255)) << 32) + TS_W'($urandom());
    late_ns = late_ns % ts;
    item.slot.late_ns = late_ns + 1;
  end
  for (int t = 0; t < NUM_TIERS; t++) begin
    if (enable[t]) item.tier[t] = tier_at(t, keys[t], ts);
  end
  if (ts > now_ts) now_ts = ts;
  push_item(item);
endfunction

// Counter read or clear on the keys, at the newest time
function automatic void push_counter(input op_e op, input key_t keys[MAX_TIERS],
                                     input logic [MAX_TIERS-1:0] enable);
  slot_item_t item;
  item = empty_item(op, now_ts);
  for (int t = 0; t < NUM_TIERS; t++) begin
    if (enable[t]) item.tier[t] = tier_at(t, keys[t], now_ts);
  end
  push_item(item);
endfunction

function automatic void push_stat(input op_e op, input logic [POLICY_IDX_W-1:0] policy);
  slot_item_t item;
  item = empty_item(op, now_ts);
  item.slot.stat_policy = policy;
  for (int t = 0; t < NUM_TIERS; t++) item.tier[t].en = $urandom_range(1);
  push_item(item);
endfunction

// Scrub one way of each enabled tier; only the enable and coarse time are meaningful
function automatic void push_scrub(
    input logic [MAX_TIERS-1:0] enable, input logic [BANK_W-1:0] bank[MAX_TIERS],
    input logic [ROW_W_MAX-1:0] row[MAX_TIERS], input logic [WAY_IDX_W-1:0] way[MAX_TIERS]);
  slot_item_t item;
  item = empty_item(OP_SCRUB, now_ts);
  for (int t = 0; t < NUM_TIERS; t++) begin
    item.tier[t].en = enable[t];
    item.tier[t].now_coarse = coarse(now_ts);
    item.scrub_bank[t] = bank[t];
    item.scrub_row[t] = row[t];
    item.scrub_way[t] = way[t];
  end
  push_item(item);
endfunction

// Put a way into both the bank model and the reference model
function automatic void preload(input int t, input key_t key, input int way, input ctr_way_t data);
  bank_set(t, key.bank, key.row, way, data);
  model.set_way(t, key.bank, key.row, way, data);
endfunction

function automatic ctr_way_t way_of(
    input int t, input key_t key, input logic [TS_W-1:0] ts, input logic [EPOCH_W-1:0] label_back,
    input logic [COUNT_W-1:0] curr, input logic [COUNT_W-1:0] prev, input logic event_sent);
  ctr_way_t  data;
  tier_req_t req;
  req = tier_at(t, key, ts);
  data = '0;
  data.valid = 1'b1;
  data.expiry = req.expiry;
  data.event_sent = event_sent;
  data.entry = '{
      prev: prev,
      curr: curr,
      epoch: req.label - label_back,
      policy: key.policy,
      key_tag: key.tag
  };
  return data;
endfunction

// Reset the path and start from empty tables
task automatic begin_scenario(input string name);
  @(negedge clk);
  plan.delete();
  reset_cycles = 3;
  wait (reset_cycles == 0);
  @(negedge clk);
  model.clear();
  for (int t = 0; t < MAX_TIERS; t++) begin
    bank_mem[t].delete();
    policies[t].delete();
    records_seen[t] = 0;
  end
  now_ts = TS_W'(64'd10_000_000_000);
  $display("[%0t] scenario %s", $time, name);
endtask

// Play the plan and wait until every slot has left
task automatic run_plan();
  wait (plan.size() == 0);
  repeat (BEAT_DELAY + 4) @(negedge clk);
  check(write_q.size() == 0 && out_q.size() == 0 && lane_q.size() == 0 && beat_q.size() == 0,
        "slots still expected after the plan");
  $display("[%0t]   done, %0d checks passed, %0d failed so far", $time, passed, failed);
endtask

function automatic void same_keys(output key_t keys[MAX_TIERS], input key_t key);
  for (int t = 0; t < MAX_TIERS; t++) keys[t] = key;
endfunction

// Generous policy 0 in every tier so that one tier decides
function automatic void quiet_tiers(input logic [TS_W-1:0] start);
  for (int t = 1; t < MAX_TIERS; t++) begin
    add_policy(t, 0, make_policy(COUNT_MAX, COUNT_MAX, 5 * MS, ACTION_DENY, 1'b0), start, '0);
  end
endfunction

// A single hot key at full rate across window boundaries
task automatic scenario_hot_key();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("hot key across window boundaries");
  add_policy(0, 7, make_policy(40, 30, MS, ACTION_DENY, 1'b0), now_ts, 20'd100);
  add_policy(1, 7, make_policy(900, 600, 5 * MS / 2, ACTION_DENY, 1'b1), now_ts, 20'd5);
  add_policy(2, 7, make_policy(2000, 2000, 3 * MS, ACTION_MARK, 1'b0), now_ts, 20'd9);
  keys[0] = make_key(48'h1111, 7, 1, 5);
  keys[1] = make_key(48'h2222, 7, 2, 7);
  keys[2] = make_key(48'h3333, 7, 3, 9);
  ts = now_ts;
  for (int i = 0; i < 700; i++) begin
    ts += TS_W'(MS / 50);
    push_request(keys, '1, (i < 350) ? COST_W'(1) : COST_W'(3), ts);
  end
  run_plan();
endtask

// Previous-window slots still in flight when the next window starts
task automatic scenario_straddle();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  logic [TS_W-1:0] base;
  logic [31:0] fraction;
  logic [COUNT_W-1:0] bound;
  int unsigned total;
  int unsigned trial;
  slot_item_t item;
  begin_scenario("straddle with pending previous-window slots (R8)");
  add_policy(0, 3, make_policy(1000, 1000, MS, ACTION_DENY, 1'b0), now_ts, 20'd50);
  quiet_tiers(now_ts);
  trial = 0;
  for (int ahead = 1; ahead <= 6; ahead++) begin
    for (int gap = 0; gap <= 7; gap++) begin
      for (int variant = 0; variant < 3; variant++) begin
        trial++;
        keys[0] = make_key(48'h5000 + 48'(trial), 3, BANK_W'(trial), ROW_W_MAX'(trial / 8));
        keys[1] = make_key(48'h6000 + 48'(trial), 0, BANK_W'(trial), ROW_W_MAX'(trial));
        keys[2] = make_key(48'h7000 + 48'(trial), 0, BANK_W'(trial), ROW_W_MAX'(trial));
        base = policies[0][3].start + TS_W'(trial * 10) * TS_W'(MS);

        // Fill the previous window near its end
        total = 0;
        for (int i = 0; i < ahead; i++) begin
          ts = base + TS_W'(MS) - TS_W'(1000 - i);
          push_request(keys, '1, (variant == 2) ? COST_W'(1 + i) : COST_W'(1), ts);
          total += (variant == 2) ? 1 + i : 1;
        end
        push_gap(gap);

        // Weight near 0.37 so that rounding each term up would overcount
        ts = base + TS_W'(MS) + TS_W'(MS) * 63 / 100 + TS_W'(trial);
        item = empty_item(OP_REQUEST, ts);
        item.tier[0] = tier_at(0, keys[0], ts);
        fraction = weight_fraction(item.tier[0].elapsed, item.tier[0].pol.norm_shift,
                                   item.tier[0].pol.recip);
        bound = 1 + prev_weighted(COUNT_W'(total), fraction);
        for (int j = 0; j < 3; j++) begin
          item = empty_item(OP_REQUEST, ts + TS_W'(j));
          item.slot.cost = 1;
          for (int t = 0; t < NUM_TIERS; t++) item.tier[t] = tier_at(t, keys[t], ts + TS_W'(j));
          item.tier[0].pol.cfg.limit = bound + COUNT_W'(j) - COUNT_W'(variant == 1);
          push_item(item);
        end
        now_ts = ts + 2;
      end
    end
  end
  run_plan();

  if (REAL_BANK) return;

  // Saturated previous count with pending increments
  begin_scenario("straddle into a saturated previous count");
  add_policy(0, 3, make_policy(COUNT_MAX, COUNT_MAX, MS, ACTION_DENY, 1'b1), now_ts, 20'd50);
  quiet_tiers(now_ts);
  for (int gap = 0; gap <= 6; gap++) begin
    keys[0] = make_key(48'h9000 + 48'(gap), 3, 4, ROW_W_MAX'(gap));
    keys[1] = make_key(48'h9100 + 48'(gap), 0, 4, ROW_W_MAX'(gap));
    keys[2] = make_key(48'h9200 + 48'(gap), 0, 4, ROW_W_MAX'(gap));
    base = policies[0][3].start + TS_W'(gap * 10) * TS_W'(MS);
    preload(0, keys[0], 2, way_of(0, keys[0], base, 0, COUNT_MAX - 3, COUNT_MAX, 1'b0));
    for (int i = 0; i < 5; i++) begin
      push_request(keys, 3'b001, COST_W'(2), base + TS_W'(MS) - TS_W'(100 - i));
    end
    push_gap(gap);
    for (int j = 0; j < 4; j++) begin
      push_request(keys, 3'b001, COST_W'(1), base + TS_W'(MS) + TS_W'(MS / 7) + TS_W'(j));
    end
  end
  run_plan();
endtask

// Several keys in one row, a set that fills, and stale ways reused
task automatic scenario_one_row();
  key_t keys[MAX_TIERS];
  key_t row_keys[6];
  logic [TS_W-1:0] ts;
  begin_scenario("distinct keys in one row (R1)");
  add_policy(0, 1, make_policy(12, 8, MS, ACTION_ALLOW, 1'b0), now_ts, 20'd7);
  add_policy(0, 2, make_policy(12, 8, MS, ACTION_MARK, 1'b0), now_ts, 20'd7);
  add_policy(0, 4, make_policy(12, 8, MS, ACTION_DENY, 1'b1), now_ts, 20'd7);
  quiet_tiers(now_ts);
  for (int k = 0; k < 6; k++) begin
    row_keys[k] =
        make_key(48'hA000 + 48'(k), (k % 3 == 0) ? 12'd1 : ((k % 3 == 1) ? 12'd2 : 12'd4), 5, 77);
  end
  keys[1] = make_key(48'hB000, 0, 5, 77);
  keys[2] = make_key(48'hC000, 0, 5, 77);
  ts = now_ts;
  for (int i = 0; i < 600; i++) begin
    ts += TS_W'(MS / 40);
    keys[0] = row_keys[(i<200)?(i%2) : ((i*7+i/13)%6)];
    push_request(keys, '1, COST_W'(1 + (i % 3 == 0)), ts);
    if (i % 97 == 50) push_gap(i % 5);
  end
  run_plan();
endtask

// A key whose stale way another key of the same policy has just taken
task automatic scenario_stale_taken();
  key_t keys[MAX_TIERS];
  key_t old_key;
  key_t new_key;
  key_t other;
  logic [TS_W-1:0] ts;
  begin_scenario("stale way taken by another key (R2)");
  add_policy(0, 9, make_policy(30, 30, MS, ACTION_DENY, 1'b0), now_ts, 20'd300);
  add_policy(0, 10, make_policy(30, 30, 2 * MS, ACTION_DENY, 1'b0), now_ts, 20'd40);
  quiet_tiers(now_ts);
  keys[1] = make_key(48'hD001, 0, 6, 3);
  keys[2] = make_key(48'hD002, 0, 6, 3);
  for (int round = 0; round < 8; round++) begin
    old_key = make_key(48'hE000 + 48'(round), 9, 6, ROW_W_MAX'(100 + round));
    new_key = make_key(48'hF000 + 48'(round), 9, 6, ROW_W_MAX'(100 + round));
    other = make_key(48'hF800 + 48'(round), 10, 6, ROW_W_MAX'(100 + round));
    ts = now_ts + TS_W'(MS);
    keys[0] = old_key;
    push_request(keys, '1, 1, ts);
    push_request(keys, '1, 1, ts + 1);

    // Two windows later the old way is stale for its own policy
    push_gap(round % 4);
    ts += TS_W'(2 * MS) + TS_W'(MS / 3);
    for (int i = 0; i < 12; i++) begin
      keys[0] = (i % 2 == 0) ? new_key : old_key;
      if (round >= 4 && i % 3 == 2) keys[0] = other;
      push_request(keys, '1, 1, ts + TS_W'(i));
      if (round % 2 == 1 && i == 3) push_gap(round / 2);
    end
    now_ts = ts + TS_W'(20);
  end
  run_plan();
endtask

// A set full of live keys under each overflow action
task automatic scenario_set_full();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("set full of live keys, each overflow action");
  add_policy(0, 20, make_policy(50, 10, 40 * MS, ACTION_DENY, 1'b0), now_ts, 20'd1);
  add_policy(0, 21, make_policy(50, 10, MS, ACTION_ALLOW, 1'b0), now_ts, 20'd1);
  add_policy(0, 22, make_policy(50, 10, MS, ACTION_MARK, 1'b0), now_ts, 20'd1);
  add_policy(0, 23, make_policy(50, 10, MS, ACTION_DENY, 1'b0), now_ts, 20'd1);
  add_policy(0, 24, make_policy(50, 10, MS, action_e'(2'd3), 1'b0), now_ts, 20'd1);
  for (int t = 1; t < MAX_TIERS; t++) begin
    add_policy(t, 20, make_policy(50, 40, 40 * MS, ACTION_DENY, 1'b0), now_ts, 20'd1);
    add_policy(t, 21, make_policy(50, 40, MS, ACTION_MARK, 1'b0), now_ts, 20'd1);
  end
  ts = now_ts + 1000;
  for (int w = 0; w < NUM_WAYS; w++) begin
    for (int t = 0; t < MAX_TIERS; t++) keys[t] = make_key(48'h100 + 48'(w), 20, 2, 40);
    push_request(keys, '1, 1, ts + TS_W'(w));
  end
  for (int i = 0; i < 40; i++) begin
    keys[0] = make_key(48'h200 + 48'(i % 5), 12'(21 + i % 4), 2, 40);
    keys[1] = make_key(48'h300 + 48'(i % 3), (i % 2 == 0) ? 12'd20 : 12'd21, 2, 40);
    keys[2] = make_key(48'h100 + 48'(i % 4), 20, 2, 40);
    push_request(keys, (i % 5 == 4) ? 3'b101 : 3'b111, 1, ts + TS_W'(10 + i));
    if (i % 9 == 4) push_gap(2);
  end
  run_plan();
endtask

// Ways of another policy become free once expired, whatever the scrubber did
task automatic scenario_other_policy_expired();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("expired ways of another policy are free");
  add_policy(0, 30, make_policy(50, 50, MS, ACTION_DENY, 1'b0), now_ts, 20'd5);
  add_policy(0, 31, make_policy(50, 50, MS, ACTION_DENY, 1'b0), now_ts, 20'd9);
  quiet_tiers(now_ts);
  keys[1] = make_key(48'hA001, 0, 5, 7);
  keys[2] = make_key(48'hA002, 0, 5, 7);
  ts = now_ts + 1000;

  // Fill one row with keys of one policy
  for (int w = 0; w < NUM_WAYS; w++) begin
    keys[0] = make_key(48'h7100 + 48'(w), 30, 4, 60);
    push_request(keys, '1, 1, ts + TS_W'(w));
  end

  // Before expiry the row is full for the other policy
  for (int i = 0; i < 3; i++) begin
    keys[0] = make_key(48'h7200 + 48'(i), 31, 4, 60);
    push_request(keys, '1, 1, ts + TS_W'(MS + MS / 2) + TS_W'(i));
  end

  // After expiry every way is free, with and without gaps
  for (int i = 0; i < 6; i++) begin
    keys[0] = make_key(48'h7300 + 48'(i), 31, 4, 60);
    push_request(keys, '1, 1, ts + TS_W'(5 * MS) + TS_W'(i));
    if (i == 2) push_gap(3);
  end
  now_ts = ts + TS_W'(5 * MS) + 10;
  run_plan();
endtask

// Costs above the limit and counts at saturation
task automatic scenario_limits();
  key_t keys[MAX_TIERS];
  key_t big;
  key_t tight;
  logic [TS_W-1:0] ts;
  begin_scenario("cost above the limit and saturation");
  add_policy(0, 30, make_policy(10, 5, MS, ACTION_DENY, 1'b0), now_ts, 20'd3);
  add_policy(0, 31, make_policy(10, 5, MS, ACTION_DENY, 1'b1), now_ts, 20'd3);
  add_policy(0, 32, make_policy(COUNT_MAX, COUNT_MAX - 50, 3 * MS, ACTION_DENY, 1'b1), now_ts,
             20'd3);
  add_policy(0, 33, make_policy(COUNT_MAX - 7, COUNT_MAX - 50, MS, ACTION_DENY, 1'b0), now_ts,
             20'd3);
  quiet_tiers(now_ts);
  keys[1] = make_key(48'h77, 0, 0, 0);
  keys[2] = make_key(48'h78, 0, 0, 0);
  ts = now_ts + 10;
  for (int i = 0; i < 40; i++) begin
    keys[0] = make_key(48'h400 + 48'(i % 2), 12'(30 + i % 2), 3, 3);
    push_request(keys, '1, (i % 4 == 3) ? COST_W'(65535) : COST_W'(11), ts + TS_W'(i));
  end

  // Saturate current and previous counts
  big   = make_key(48'h500, 32, 3, 4);
  tight = make_key(48'h501, 33, 3, 4);
  preload(0, big, 1, way_of(0, big, ts, 0, COUNT_MAX - 100, COUNT_MAX, 1'b0));
  preload(0, tight, 2, way_of(0, tight, ts, 0, COUNT_MAX - 9, COUNT_MAX - 3, 1'b0));
  for (int i = 0; i < 400; i++) begin
    keys[0] = (i % 5 == 4) ? tight : big;
    push_request(keys, '1, (i % 3 == 0) ? COST_W'(60) : COST_W'(65535),
                 ts + TS_W'(100 + i * 10000));
    if (i % 50 == 17) push_gap(i % 6);
  end
  run_plan();
endtask

// Denied calls counted by some tiers only
task automatic scenario_count_denied();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("count_denied per tier");
  add_policy(0, 40, make_policy(5, 3, MS, ACTION_DENY, 1'b0), now_ts, 20'd8);
  add_policy(1, 40, make_policy(1000, 3, MS, ACTION_DENY, 1'b1), now_ts, 20'd8);
  add_policy(2, 40, make_policy(1000, 3, MS, ACTION_DENY, 1'b0), now_ts, 20'd8);
  keys[0] = make_key(48'h600, 40, 4, 12);
  keys[1] = make_key(48'h601, 40, 4, 12);
  keys[2] = make_key(48'h602, 40, 4, 12);
  ts = now_ts + 5;
  for (int i = 0; i < 60; i++) begin
    push_request(keys, '1, 1, ts + TS_W'(i * 1000));
    if (i % 10 == 9) push_counter(OP_CTR_READ, keys, '1);
  end
  run_plan();
endtask

// One record per key, tier and window
task automatic scenario_records();
  key_t keys[MAX_TIERS];
  key_t heavy;
  key_t light;
  logic [TS_W-1:0] ts;
  int unsigned sent_records;
  begin_scenario("hot key crossing its limit (R4)");
  add_policy(0, 50, make_policy(20, 10, 1000 * MS, ACTION_DENY, 1'b0), now_ts, 20'd2);
  add_policy(1, 50, make_policy(30, 10, 1000 * MS, ACTION_DENY, 1'b1), now_ts, 20'd2);
  add_policy(2, 50, make_policy(45, 10, 1000 * MS, ACTION_DENY, 1'b0), now_ts, 20'd2);
  keys[0] = make_key(48'h700, 50, 5, 5);
  keys[1] = make_key(48'h701, 50, 5, 5);
  keys[2] = make_key(48'h702, 50, 5, 5);
  ts = now_ts + 5;
  for (int i = 0; i < 100; i++) push_request(keys, '1, 1, ts + TS_W'(i));
  run_plan();
  check(records_seen[0] == 1, $sformatf("tier 0 sent %0d records, expected 1", records_seen[0]));
  check(NUM_TIERS < 2 || records_seen[1] == 1, $sformatf(
        "tier 1 sent %0d records, expected 1", records_seen[1]));

  begin_scenario("cost above the limit alternating with a second key in one row (R4)");
  add_policy(0, 51, make_policy(10, 10, 1000 * MS, ACTION_DENY, 1'b0), now_ts, 20'd2);
  add_policy(0, 52, make_policy(10000, 10000, 1000 * MS, ACTION_DENY, 1'b0), now_ts, 20'd2);
  quiet_tiers(now_ts);
  heavy = make_key(48'h800, 51, 6, 6);
  light = make_key(48'h801, 52, 6, 6);
  keys[1] = make_key(48'h802, 0, 6, 6);
  keys[2] = make_key(48'h803, 0, 6, 6);
  ts = now_ts + 5;
  for (int i = 0; i < 100; i++) begin
    keys[0] = (i % 2 == 0) ? heavy : light;
    push_request(keys, '1, (i % 2 == 0) ? COST_W'(50) : COST_W'(1), ts + TS_W'(i));
    if (i == 60) push_gap(3);
  end
  run_plan();
  sent_records = records_seen[0];
  check(sent_records == 1, $sformatf(
        "cost-above-limit key sent %0d records, expected 1", sent_records));
endtask

// Scrub on expired and live ways, also next to requests in flight
task automatic scenario_scrub();
  key_t keys[MAX_TIERS];
  key_t live;
  key_t stale;
  key_t renewed;
  logic [BANK_W-1:0] bank[MAX_TIERS];
  logic [ROW_W_MAX-1:0] row[MAX_TIERS];
  logic [WAY_IDX_W-1:0] way[MAX_TIERS];
  logic [TS_W-1:0] ts;
  ctr_way_t data;
  begin_scenario("scrub of expired and live ways");
  add_policy(0, 60, make_policy(100, 100, MS, ACTION_DENY, 1'b0), now_ts, 20'd11);
  add_policy(1, 60, make_policy(100, 100, MS, ACTION_DENY, 1'b0), now_ts, 20'd11);
  add_policy(2, 60, make_policy(100, 100, MS, ACTION_DENY, 1'b0), now_ts, 20'd11);
  quiet_tiers(now_ts);
  ts = now_ts + TS_W'(10 * MS);
  now_ts = ts;
  live = make_key(48'h900, 60, 7, 8);
  stale = make_key(48'h901, 60, 7, 8);
  renewed = make_key(48'h902, 60, 7, 8);
  for (int t = 0; t < MAX_TIERS; t++) begin
    preload(t, live, 1, way_of(t, live, ts, 0, 5, 2, 1'b0));
    data = way_of(t, stale, ts, 5, 7, 3, 1'b1);
    data.expiry = coarse(ts) - 3;
    preload(t, stale, 0, data);
    data = way_of(t, renewed, ts, 6, 9, 9, 1'b0);
    data.expiry = coarse(ts) - 1;
    preload(t, renewed, 3, data);
    bank[t] = 7;
    row[t]  = 8;
  end
  for (int w = 0; w < NUM_WAYS; w++) begin
    for (int t = 0; t < MAX_TIERS; t++) way[t] = WAY_IDX_W'(w);
    push_scrub('1, bank, row, way);
  end
  push_gap(12);

  // Renew an expired way while a scrub of it is in flight
  for (int t = 0; t < MAX_TIERS; t++) begin
    data = way_of(t, renewed, ts, 6, 9, 9, 1'b0);
    data.expiry = coarse(ts) - 1;
    preload(t, renewed, 3, data);
  end
  same_keys(keys, renewed);
  for (int gap = 0; gap < 8; gap++) begin
    push_request(keys, '1, 1, ts + TS_W'(gap));
    push_gap(gap);
    for (int t = 0; t < MAX_TIERS; t++) way[t] = 3;
    push_scrub('1, bank, row, way);
  end

  // Clear an expired way just ahead of its own key
  ts += TS_W'(5 * MS);
  now_ts = ts;
  same_keys(keys, stale);
  for (int gap = 0; gap < 6; gap++) begin
    for (int t = 0; t < MAX_TIERS; t++) way[t] = WAY_IDX_W'(gap % NUM_WAYS);
    push_scrub('1, bank, row, way);
    push_gap(gap / 2);
    push_request(keys, '1, 1, ts + TS_W'(gap));
  end
  run_plan();
endtask

// Way with its own epoch and the expiry of a window that starts at a time
function automatic ctr_way_t way_in_window(
    input key_t key, input logic [EPOCH_W-1:0] epoch, input logic [TS_W-1:0] start,
    input logic [WINDOW_W-1:0] window, input logic [COUNT_W-1:0] curr);
  ctr_way_t data;
  data = '0;
  data.valid = 1'b1;
  data.expiry = EXPIRY_W'((start + 2 * TS_W'(window) + (TS_W'(1) << EXPIRY_SHIFT) - 1)
                           >> EXPIRY_SHIFT);
  data.entry = '{prev: 0, curr: curr, epoch: epoch, policy: key.policy, key_tag: key.tag};
  return data;
endfunction

// Scrub ways whose epoch runs ahead of or behind the policy's label
task automatic scenario_scrub_ahead();
  localparam int unsigned CASES = 12;
  localparam logic [EPOCH_W-1:0] LABEL = 20'd3;
  localparam logic [WINDOW_W-1:0] WINDOW = 5 * MS;
  key_t keys[MAX_TIERS];
  key_t case_key[CASES];
  logic [EPOCH_W-1:0] case_epoch[CASES];
  logic [TS_W-1:0] case_start[CASES];
  slot_item_t item;
  logic [TS_W-1:0] start;
  logic [TS_W-1:0] ts;
  ctr_way_t data;
  int steps[CASES];
  begin_scenario("scrub of ways ahead of and behind their label");
  start = now_ts;
  for (int t = 0; t < MAX_TIERS; t++) begin
    add_policy(t, 62, make_policy(100, 100, WINDOW, ACTION_DENY, 1'b0), start, LABEL);
  end
  ts = start + TS_W'(2 * MS);
  now_ts = ts;

  // Place one case in each way: 1 to 5 labels ahead in the window of now, as a gate
  // beat writes them, then 2, 3, 4, 5 and 2^19 labels behind in their own windows, and
  // 3 behind with its expiry still to come, as after a restart
  steps = '{1, 2, 3, 4, 5, -2, -3, -4, -5, -(1 << 19), -3, 0};
  for (int c = 0; c < CASES; c++) begin
    case_key[c]   = make_key(48'hA00 + c, 62, 2, 20 + c / NUM_WAYS);
    case_epoch[c] = LABEL + EPOCH_W'(steps[c]);
    case_start[c] = (steps[c] > 0) ? start : start + TS_W'(longint'(steps[c]) * longint'(WINDOW));
  end
  case_start[10] = ts;
  for (int c = 0; c < CASES; c++) begin
    for (int t = 0; t < MAX_TIERS; t++) begin
      data = way_in_window(case_key[c], case_epoch[c], case_start[c], WINDOW, COUNT_W'(30 + c));
      preload(t, case_key[c], c % NUM_WAYS, data);
    end
  end

  // Scrub every case with the policy's label on the slot
  for (int c = 0; c < CASES; c++) begin
    item = empty_item(OP_SCRUB, now_ts);
    for (int t = 0; t < NUM_TIERS; t++) begin
      item.tier[t].en = 1'b1;
      item.tier[t].policy = 62;
      item.tier[t].label = LABEL;
      item.tier[t].now_coarse = coarse(now_ts);
      item.scrub_bank[t] = case_key[c].bank;
      item.scrub_row[t] = case_key[c].row;
      item.scrub_way[t] = WAY_IDX_W'(c % NUM_WAYS);
    end
    push_item(item);
    push_gap(c % 3);
  end
  push_gap(12);

  // Advance the policy as the gate beat's pass does, then take the way four ahead again
  for (int t = 0; t < MAX_TIERS; t++) begin
    policies[t][62].label = LABEL + 20'd4;
  end
  same_keys(keys, case_key[3]);
  push_request(keys, '1, 1, ts + 1);
  run_plan();

  // Expect the live ways kept and the expired ones cleared
  for (int c = 0; c < CASES; c++) begin
    logic live;
    live = (steps[c] >= 0) || (c == 10);
    data = model.get_way(0, case_key[c].bank, case_key[c].row, c % NUM_WAYS);
    $display("[%0t]   case %0d, epoch %0d labels from the policy's: %s", $time, c, steps[c],
             data.valid ? "kept" : "cleared");
    check(data.valid == live, $sformatf(
          "case %0d of the scrub rule: way %s", c, data.valid ? "kept" : "cleared"));
  end
endtask

// Counter read and clear between requests of the same key
task automatic scenario_counter();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("counter read and clear");
  add_policy(0, 70, make_policy(30, 20, MS, ACTION_DENY, 1'b0), now_ts, 20'd4);
  add_policy(1, 70, make_policy(60, 20, 2 * MS, ACTION_DENY, 1'b1), now_ts, 20'd4);
  add_policy(2, 70, make_policy(90, 20, 3 * MS, ACTION_DENY, 1'b0), now_ts, 20'd4);
  keys[0] = make_key(48'hA00, 70, 1, 1);
  keys[1] = make_key(48'hA01, 70, 1, 1);
  keys[2] = make_key(48'hA02, 70, 1, 1);
  ts = now_ts + 5;
  push_counter(OP_CTR_READ, keys, '1);
  for (int i = 0; i < 200; i++) begin
    ts += TS_W'(MS / 30);
    push_request(keys, '1, 1, ts);
    case (i % 23)
      3: push_counter(OP_CTR_READ, keys, '1);
      7: push_counter(OP_CTR_READ, keys, 3'b101);
      11: push_counter(OP_CTR_CLEAR, keys, '1);
      12: push_counter(OP_CTR_READ, keys, '1);
      17: push_stat(OP_STAT_READ, 12'd70);
      19: push_stat(OP_STAT_CLEAR, 12'd71);
      default: ;
    endcase
    if (i % 31 == 30) push_gap(i % 7);
  end
  run_plan();
endtask

// Bucket policy with the rates the policy unit derives from W and limit
function automatic policy_t make_bucket_policy(
    input ptype_e ptype, input logic [COUNT_W-1:0] limit, input logic [COUNT_W-1:0] burst,
    input logic [COUNT_W-1:0] soft_mark, input logic [WINDOW_W-1:0] window,
    input logic count_denied);
  // verilator no_inline_task
  policy_t pol;
  pol = make_policy(limit, soft_mark, window, ACTION_DENY, count_denied);
  pol.cfg.ptype = ptype;
  pol.cfg.burst = burst;
  ldn_policy_model_pkg::bucket_rate(window, limit, pol.rate, pol.rate_shift);
  pol.drain_rate = ldn_policy_model_pkg::drain_rate(window, limit, ptype);
  return pol;
endfunction

// Compare every way of a row that the path wrote with the model's row
function automatic void check_row(input int t, input key_t key);
  ctr_row_t written;
  written = bank_get(t, key.bank, key.row);
  for (int w = 0; w < NUM_WAYS; w++) begin
    check(ctr_way_t'(written[w]) === model.get_way(t, key.bank, key.row, w), $sformatf(
          "tier %0d bank %0d row %0d way %0d: %h in the bank, %h in the model",
          t,
          key.bank,
          key.row,
          w,
          written[w],
          model.get_way(
              t, key.bank, key.row, w
          )
          ));
  end
endfunction

// Check that a way holds what was placed in it
function automatic void check_kept(input int t, input key_t key, input int way,
                                   input ctr_way_t data, input string what);
  ctr_row_t written;
  written = bank_get(t, key.bank, key.row);
  check(ctr_way_t'(written[way]) === data, $sformatf(
        "%s: way %0d holds %h, placed %h", what, way, written[way], data));
endfunction

// Report the way that the model gave a key
function automatic int way_of_key(input int t, input key_t key);
  ctr_way_t data;
  for (int w = 0; w < NUM_WAYS; w++) begin
    data = model.get_way(t, key.bank, key.row, w);
    if (data.valid && data.entry.key_tag == key.tag && data.entry.policy == key.policy &&
        data.expiry == tier_at(
            t, key, now_ts
        ).expiry) begin
      return w;
    end
  end
  return -1;
endfunction

// Expired way of a key, two windows back, with counts and its event bit set
function automatic ctr_way_t expired_way(input int t, input key_t key, input logic [TS_W-1:0] ts,
                                         input logic [COUNT_W-1:0] curr,
                                         input logic [COUNT_W-1:0] prev);
  ctr_way_t data;
  data = way_of(t, key, ts, 2, curr, prev, 1'b1);
  data.expiry = coarse(ts) - 2;
  return data;
endfunction

// A key whose own way has expired takes the lowest free way and leaves its old way alone
task automatic scenario_expired_own_way();
  key_t keys[MAX_TIERS];
  key_t own[4];
  key_t lower[4];
  key_t other[4];
  key_t newcomer[4];
  key_t spare[4];
  ctr_way_t old_way[4];
  logic [TS_W-1:0] start;
  logic [TS_W-1:0] ts;
  begin_scenario("own expired way with a lower free way");
  start = now_ts;
  add_policy(0, 80, make_policy(40, 40, MS, ACTION_DENY, 1'b0), start, 20'd200);
  add_policy(0, 81, make_policy(40, 40, MS, ACTION_DENY, 1'b0), start, 20'd60);
  quiet_tiers(start);
  ts = start + TS_W'(10) * TS_W'(MS) + TS_W'(MS / 4);
  now_ts = ts;

  // Place way 0 empty, free to policy 80 only (three labels back, expiry to come), or
  // expired under the other policy. Ways 1 and 3 hold live keys of policy 81.
  for (int v = 0; v < 4; v++) begin
    own[v] = make_key(48'h8100 + 48'(v), 80, 3, ROW_W_MAX'(30 + v));
    lower[v] = make_key(48'h8200 + 48'(v), (v == 2) ? 12'd81 : 12'd80, 3, ROW_W_MAX'(30 + v));
    other[v] = make_key(48'h8300 + 48'(v), 81, 3, ROW_W_MAX'(30 + v));
    newcomer[v] = make_key(48'h8400 + 48'(v), 81, 3, ROW_W_MAX'(30 + v));
    spare[v] = make_key(48'h8500 + 48'(v), 81, 3, ROW_W_MAX'(30 + v));
    if (v == 1 || v == 3) begin
      preload(0, lower[v], 0, way_in_window(
              lower[v],
              tier_at(
                  0, lower[v], ts
              ).label - 20'd3,
              tier_at(
                  0, lower[v], ts
              ).win_start,
              MS,
              12
              ));
    end else if (v == 2) begin
      preload(0, lower[v], 0, expired_way(0, lower[v], ts, 4, 4));
    end
    preload(0, other[v], 1, way_of(0, other[v], ts, 0, 3, 1, 1'b0));
    old_way[v] = expired_way(0, own[v], ts, 9, 5);
    preload(0, own[v], 2, old_way[v]);
    preload(0, spare[v], 3, way_of(0, spare[v], ts, 0, 2, 2, 1'b0));
  end
  keys[1] = make_key(48'h8601, 0, 3, 50);
  keys[2] = make_key(48'h8602, 0, 3, 50);

  // Request each own key, right behind the preload and then read it back
  for (int v = 0; v < 4; v++) begin
    keys[0] = own[v];
    push_request(keys, '1, 2, ts + TS_W'(v));
    if (v == 3) push_counter(OP_CTR_READ, keys, 3'b001);
  end
  push_counter(OP_CTR_READ, keys, 3'b001);
  run_plan();
  for (int v = 0; v < 4; v++) begin
    $display("[%0t]   variant %0d: own key in way %0d of the model", $time, v, way_of_key(0, own[v]
             ));
    check(way_of_key(0, own[v]) == 0, $sformatf(
          "variant %0d: model gave way %0d", v, way_of_key(0, own[v])));
    check_kept(0, own[v], 2, old_way[v], $sformatf("variant %0d: old way", v));
    check_row(0, own[v]);
  end

  // Give the old way to a key of the other policy, and roll the own key on
  for (int v = 0; v < 4; v++) begin
    keys[0] = newcomer[v];
    push_request(keys, '1, 1, ts + TS_W'(10 + v));
    keys[0] = lower[v];
    push_counter(OP_CTR_READ, keys, 3'b001);
  end
  for (int v = 0; v < 4; v++) begin
    keys[0] = own[v];
    push_request(keys, '1, 1, ts + TS_W'(MS) + TS_W'(v));
  end
  run_plan();
  for (int v = 0; v < 4; v++) check_row(0, own[v]);
endtask

// The writes of slots ahead expire under a later slot after a step in time
task automatic scenario_expired_writer();
  key_t keys[MAX_TIERS];
  key_t own;
  key_t lower;
  key_t elsewhere;
  logic [TS_W-1:0] ts;
  logic [TS_W-1:0] later;
  begin_scenario("own way expired in a slot ahead");
  add_policy(0, 82, make_policy(30, 30, MS, ACTION_DENY, 1'b0), now_ts, 20'd17);
  quiet_tiers(now_ts);
  ts = now_ts + TS_W'(MS / 8);
  keys[1] = make_key(48'h8701, 0, 2, 59);
  keys[2] = make_key(48'h8702, 0, 2, 59);

  // Fill ways 0 and 1, then step five windows on with the own write one to seven slots ahead
  for (int gap = 0; gap < 7; gap++) begin
    own = make_key(48'h8800 + 48'(gap), 82, 2, ROW_W_MAX'(60 + gap));
    lower = make_key(48'h8900 + 48'(gap), 82, 2, ROW_W_MAX'(60 + gap));
    later = ts + TS_W'(5) * TS_W'(MS);
    keys[0] = lower;
    push_request(keys, '1, 1, ts);
    keys[0] = own;
    push_request(keys, '1, 3, ts + 1);
    push_gap(gap);
    push_request(keys, '1, 1, later);
    push_request(keys, '1, 1, later + 1);
    keys[0] = lower;
    push_request(keys, '1, 1, later + 2);
    push_counter(OP_CTR_READ, keys, 3'b001);
    ts = later + TS_W'(MS);
  end

  // Read and clear the own key after the step, with its write still ahead
  for (int gap = 0; gap < 4; gap++) begin
    own = make_key(48'h8800 + 48'(gap), 82, 2, ROW_W_MAX'(70 + gap));
    lower = make_key(48'h8900 + 48'(gap), 82, 2, ROW_W_MAX'(70 + gap));
    elsewhere = make_key(48'h8a00 + 48'(gap), 82, 2, ROW_W_MAX'(78));
    later = ts + TS_W'(5) * TS_W'(MS);
    keys[0] = lower;
    push_request(keys, '1, 1, ts);
    keys[0] = own;
    push_request(keys, '1, 3, ts + 1);
    push_gap(gap / 2);
    keys[0] = elsewhere;
    push_request(keys, '1, 1, later);
    keys[0] = own;
    push_counter((gap % 2 == 0) ? OP_CTR_READ : OP_CTR_CLEAR, keys, 3'b001);
    push_counter((gap % 2 == 0) ? OP_CTR_CLEAR : OP_CTR_READ, keys, 3'b001);
    push_request(keys, '1, 1, later + 1);
    push_counter(OP_CTR_READ, keys, 3'b001);
    ts = later + TS_W'(MS);
  end
  run_plan();
  if (!REAL_BANK) begin
    for (int gap = 0; gap < 11; gap++) begin
      own = make_key(48'h8800 + 48'(gap % 7), 82, 2, ROW_W_MAX'((gap < 7) ? 60 + gap : 63 + gap));
      check(model.get_way(0, own.bank, own.row, 0).entry.key_tag == own.tag, $sformatf(
            "row %0d: the model did not give the own key way 0", own.row));
      check_row(0, own);
    end
  end
endtask

// A bucket tier whose own way has expired starts again in the lowest free way
task automatic scenario_expired_bucket();
  key_t keys[MAX_TIERS];
  key_t own[4];
  key_t other[4];
  ctr_way_t old_way[4];
  ctr_way_t data;
  logic [TS_W-1:0] start;
  logic [TS_W-1:0] ts;
  logic [TS_W-1:0] later;
  begin_scenario("bucket with its own way expired");
  start = now_ts;
  add_policy(0, 84, make_bucket_policy(PTYPE_TOKEN, 100, 10, 6, MS, 1'b0), start, 20'd40);
  add_policy(0, 85, make_bucket_policy(PTYPE_GCRA, 100, 10, 6, MS, 1'b1), start, 20'd90);
  add_policy(0, 86, make_policy(40, 40, MS, ACTION_DENY, 1'b0), start, 20'd5);
  quiet_tiers(start);
  ts = start + TS_W'(20) * TS_W'(MS) + TS_W'(MS * 3 / 10);
  now_ts = ts;
  keys[1] = make_key(48'h8b01, 0, 6, 80);
  keys[2] = make_key(48'h8b02, 0, 6, 80);

  // Place way 0 empty or free to the bucket's policy only, way 1 live, and the old way 2
  for (int v = 0; v < 4; v++) begin
    own[v]   = make_key(48'h8c00 + 48'(v), (v < 2) ? 12'd84 : 12'd85, 6, ROW_W_MAX'(80 + v));
    other[v] = make_key(48'h8d00 + 48'(v), 86, 6, ROW_W_MAX'(80 + v));
    if (v % 2 == 1) begin
      data = way_in_window(
          make_key(
              48'h8e00 + 48'(v), own[v].policy, 6, ROW_W_MAX'(80 + v)
          ),
          tier_at(
              0, own[v], ts
          ).label - 20'd3,
          tier_at(
              0, own[v], ts
          ).win_start,
          MS,
          5
      );
      preload(0, make_key(48'h8e00 + 48'(v), own[v].policy, 6, ROW_W_MAX'(80 + v)), 0, data);
    end
    preload(0, other[v], 1, way_of(0, other[v], ts, 0, 3, 0, 1'b0));
    old_way[v] = expired_way(0, own[v], ts, 24'h2400, 24'h0);
    preload(0, own[v], 2, old_way[v]);
  end

  // Spend the burst in this window, then roll into the next from the row and from a slot ahead
  for (int v = 0; v < 4; v++) begin
    keys[0] = own[v];
    for (int i = 0; i < 6; i++) push_request(keys, '1, COST_W'(1 + i % 3), ts + TS_W'(i * 1000));
  end
  push_counter(OP_CTR_READ, keys, 3'b001);
  run_plan();
  for (int v = 0; v < 4; v++) begin
    check(way_of_key(0, own[v]) == 0, $sformatf(
          "bucket variant %0d: model gave way %0d", v, way_of_key(0, own[v])));
    check_kept(0, own[v], 2, old_way[v], $sformatf("bucket variant %0d: old way", v));
    check_row(0, own[v]);
  end
  for (int v = 0; v < 4; v++) begin
    keys[0] = own[v];
    push_request(keys, '1, 2, ts + TS_W'(MS) + TS_W'(1000 * v));
    push_gap(v);
    push_request(keys, '1, 1, ts + TS_W'(MS) + TS_W'(1000 * v) + 1);
  end
  push_gap(10);

  // Step five windows on behind a write of the same key in a new row, so the write ahead
  // has expired along with the way below it
  for (int v = 0; v < 4; v++) begin
    later   = ts + TS_W'(2 + 6 * v) * TS_W'(MS);
    keys[0] = make_key(48'h8d10 + 48'(v), 86, 6, ROW_W_MAX'(84 + v));
    push_request(keys, '1, 1, later);
    keys[0] = make_key(own[v].tag, own[v].policy, 6, ROW_W_MAX'(84 + v));
    push_request(keys, '1, 4, later + 1);
    push_gap(v);
    push_request(keys, '1, 2, later + TS_W'(5) * TS_W'(MS));
    push_request(keys, '1, 9, later + TS_W'(5) * TS_W'(MS) + 1);
  end
  run_plan();
  for (int v = 0; v < 4; v++) begin
    check_row(0, own[v]);
    keys[0] = make_key(own[v].tag, own[v].policy, 6, ROW_W_MAX'(84 + v));
    check(model.get_way(0, 6, ROW_W_MAX'(84 + v), 0).entry.key_tag == own[v].tag, $sformatf(
          "bucket variant %0d: the model did not give way 0 after the step", v));
    check_row(0, keys[0]);
  end
endtask

// Counter read and clear of an expired way find no way and write nothing
task automatic scenario_expired_counter();
  key_t keys[MAX_TIERS];
  key_t stale;
  key_t live;
  ctr_way_t stale_way[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("counter read and clear of an expired way");
  for (int t = 0; t < MAX_TIERS; t++) begin
    add_policy(t, 87, make_policy(50, 50, MS, ACTION_DENY, 1'b0), now_ts, 20'd70);
  end
  ts = now_ts + TS_W'(10) * TS_W'(MS) + TS_W'(MS / 2);
  now_ts = ts;
  stale = make_key(48'h8f00, 87, 1, 90);
  live = make_key(48'h8f01, 87, 1, 90);
  for (int t = 0; t < MAX_TIERS; t++) begin
    stale_way[t] = expired_way(t, stale, ts, 11, 6);
    preload(t, stale, 1, stale_way[t]);
    preload(t, live, 3, way_of(t, live, ts, 0, 4, 2, 1'b1));
  end
  same_keys(keys, stale);
  push_counter(OP_CTR_READ, keys, '1);
  push_counter(OP_CTR_CLEAR, keys, '1);
  push_gap(8);
  push_counter(OP_CTR_CLEAR, keys, 3'b101);
  push_counter(OP_CTR_READ, keys, '1);
  same_keys(keys, live);
  push_counter(OP_CTR_READ, keys, '1);
  push_counter(OP_CTR_CLEAR, keys, 3'b011);
  push_counter(OP_CTR_READ, keys, '1);
  run_plan();
  for (int t = 0; t < NUM_TIERS; t++) begin
    check_kept(t, stale, 1, stale_way[t], $sformatf("tier %0d: expired way after the clears", t));
    check_row(t, stale);
  end
endtask

// Run one stream twice from one table, once with scrubs of its expired ways, and compare
task automatic scenario_scrub_twice();
  key_t keys[MAX_TIERS];
  key_t own;
  key_t lower;
  key_t other;
  key_t newcomer;
  key_t spare;
  slot_item_t stream[$];
  slot_item_t item;
  string first[$];
  logic [BANK_W-1:0] bank[MAX_TIERS];
  logic [ROW_W_MAX-1:0] row[MAX_TIERS];
  logic [WAY_IDX_W-1:0] way[MAX_TIERS];
  logic [TS_W-1:0] start;
  logic [TS_W-1:0] ts;
  own = make_key(48'h9a00, 88, 4, 100);
  lower = make_key(48'h9a01, 88, 4, 100);
  other = make_key(48'h9a02, 89, 4, 100);
  newcomer = make_key(48'h9a03, 89, 4, 100);
  spare = make_key(48'h9a04, 89, 4, 100);

  for (int run = 0; run < 2; run++) begin
    begin_scenario(
        run == 0 ? "stream on a table with expired ways" :
                              "same stream with scrubs of the expired ways");
    start = now_ts;
    ts = start + TS_W'(10) * TS_W'(MS) + TS_W'(MS / 4);
    now_ts = ts;
    add_policy(0, 88, make_policy(40, 40, MS, ACTION_DENY, 1'b0), start, 20'd300);
    add_policy(0, 89, make_policy(40, 40, MS, ACTION_DENY, 1'b0), start, 20'd10);
    quiet_tiers(start);

    // Way 0 free to policy 88 only, ways 1 and 3 live under policy 89, the own key's way 2
    // expired
    preload(0, lower, 0, way_in_window(
            lower, tier_at(0, lower, ts).label - 20'd3, tier_at(0, lower, ts).win_start, MS, 12));
    preload(0, other, 1, way_of(0, other, ts, 0, 3, 1, 1'b0));
    preload(0, own, 2, expired_way(0, own, ts, 9, 5));
    preload(0, spare, 3, way_of(0, spare, ts, 0, 2, 2, 1'b0));
    for (int t = 0; t < MAX_TIERS; t++) begin
      bank[t] = own.bank;
      row[t]  = own.row;
      way[t]  = 2;
    end

    // Build the stream once: the own key, a key of the other policy, reads and a second round
    if (run == 0) begin
      keys[1] = make_key(48'h9b01, 0, 4, 101);
      keys[2] = make_key(48'h9b02, 0, 4, 101);
      for (int i = 0; i < 8; i++) begin
        keys[0] = (i % 4 == 0) ? own : ((i % 4 == 1) ? newcomer : ((i % 4 == 2) ? lower : other));
        item = empty_item(OP_REQUEST, ts + TS_W'(i));
        item.slot.cost = 1;
        for (int t = 0; t < NUM_TIERS; t++) item.tier[t] = tier_at(t, keys[t], ts + TS_W'(i));
        stream.push_back(item);
        if (i % 4 == 3) begin
          item = empty_item(OP_CTR_READ, ts + TS_W'(i));
          for (int t = 0; t < NUM_TIERS; t++) item.tier[t] = tier_at(t, keys[t], ts + TS_W'(i));
          item.tier[0] = tier_at(0, own, ts + TS_W'(i));
          stream.push_back(item);
        end
      end
    end

    // Scrub way 2 ahead of the stream and again between its slots
    if (run == 1) begin
      push_scrub('1, bank, row, way);
      push_gap(8);
    end
    capture_on = 1'b1;
    captured.delete();
    foreach (stream[i]) begin
      push_item(stream[i]);
      if (run == 1 && i == 0) push_scrub('1, bank, row, way);
    end
    run_plan();
    capture_on = 1'b0;
    check_row(0, own);
    if (run == 0) begin
      first = captured;
    end else begin
      check(first.size() == captured.size() && first.size() != 0, $sformatf(
            "runs gave %0d and %0d outputs", first.size(), captured.size()));
      foreach (first[i]) begin
        if (i < captured.size()) begin
          check(first[i] == captured[i], $sformatf(
                "output %0d: %s without scrubs, %s with them", i, first[i], captured[i]));
        end
      end
      $display("[%0t]   %0d outputs compared between the runs", $time, first.size());
    end
  end
endtask

// Random traffic on a few rows with many collisions
task automatic scenario_random(input int slots);
  key_t pool[MAX_TIERS][16];
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  logic [BANK_W-1:0] bank[MAX_TIERS];
  logic [ROW_W_MAX-1:0] row[MAX_TIERS];
  logic [WAY_IDX_W-1:0] way[MAX_TIERS];
  logic [WINDOW_W-1:0] window;
  int pick;
  int kind;
  ctr_way_t data;
  begin_scenario($sformatf("random traffic, %0d slots", slots));
  for (int t = 0; t < MAX_TIERS; t++) begin
    for (int p = 0; p < 4; p++) begin
      window = (p == 3) ? WINDOW_W'($urandom_range(40, 400)) * MS / 10 :
          MS + WINDOW_W'($urandom_range(0, 2 * 1000 * 1000));
      add_policy(t, p, make_policy(
                 COUNT_W'($urandom_range(
                     3, 80
                 )),
                 COUNT_W'($urandom_range(
                     1, 60
                 )),
                 window,
                 action_e'($urandom_range(
                     3
                 )),
                 1'($urandom_range(
                     1))
                 ), now_ts - TS_W'($urandom_range(0, 5_000_000)), EPOCH_W'($urandom()));
    end
    add_policy(t, 4, make_policy(COUNT_MAX, COUNT_MAX - 1000, 2 * MS, ACTION_DENY, 1'b1), now_ts,
               EPOCH_W'($urandom()));
    for (int k = 0; k < 16; k++) begin
      pool[t][k] = make_key(
          48'($urandom()) << 8 | 48'(k),
          12'($urandom_range(
              0, 3
          )),
          BANK_W'(k % 3),
          ROW_W_MAX'(k % 3 + 10)
      );
      if (k == 15) pool[t][k].policy = 4;
    end

    // Start from a random table image
    for (int k = 0; k < 16; k++) begin
      if (!REAL_BANK && $urandom_range(2) == 0) begin
        data = way_of(
            t,
            pool[t][k],
            now_ts,
            EPOCH_W'($urandom_range(
                0, 3
            )),
            COUNT_W'($urandom_range(
                0, 90
            )),
            COUNT_W'($urandom_range(
                0, 90
            )),
            1'($urandom_range(
                1))
        );
        if ($urandom_range(4) == 0) data.expiry = coarse(now_ts) - EXPIRY_W'($urandom_range(5));
        preload(t, pool[t][k], $urandom_range(3), data);
      end
    end
  end
  ts = now_ts;
  for (int i = 0; i < slots; i++) begin
    kind = $urandom_range(99);
    if (kind < 80) begin
      ts += TS_W'($urandom_range(0, 60_000));
    end else if (kind < 83) begin
      ts += TS_W'($urandom_range(1, 4)) * TS_W'(MS);
    end else if (kind == 83) begin
      pick = $urandom_range(3);
      restart_policy(0, pick, ts);
      if (NUM_TIERS > 1) restart_policy(1, pick, ts);
    end
    for (int t = 0; t < MAX_TIERS; t++) begin
      pick = ($urandom_range(9) == 0) ? 15 : $urandom_range(0, 14);
      keys[t] = pool[t][pick];
    end
    kind = $urandom_range(99);
    if (kind < 84) begin
      push_request(keys, ($urandom_range(7) == 0) ? 3'($urandom()) : 3'b111, ($urandom_range(15
                   ) == 0) ? COST_W'($urandom()) : COST_W'($urandom_range(1, 4)), ts);
    end else if (kind < 89) begin
      push_counter(($urandom_range(2) == 0) ? OP_CTR_CLEAR : OP_CTR_READ, keys, 3'($urandom()));
    end else if (kind < 92 || REAL_BANK) begin
      push_stat(($urandom_range(1) == 0) ? OP_STAT_READ : OP_STAT_CLEAR, POLICY_IDX_W'($urandom()));
    end else begin
      for (int t = 0; t < MAX_TIERS; t++) begin
        bank[t] = keys[t].bank;
        row[t]  = keys[t].row;
        way[t]  = WAY_IDX_W'($urandom());
      end
      push_scrub(3'($urandom()), bank, row, way);
    end
    if ($urandom_range(5) == 0) push_gap($urandom_range(1, 7));
  end
  run_plan();
endtask

// Estimate error against real arithmetic over the whole range of W and counts
task automatic scenario_accuracy(input int samples);
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  logic [WINDOW_W-1:0] window;
  real exponent;
  slot_item_t item;
  ctr_way_t data;
  begin_scenario($sformatf("estimate accuracy, %0d samples", samples));
  accuracy_samples = 0;
  accuracy_worst = 0.0;
  accuracy_on = 1'b1;
  for (int i = 0; i < samples; i++) begin
    exponent = 6.0 + 6.556 * real'($urandom_range(0, 1_000_000)) / 1_000_000.0;
    window   = WINDOW_W'(longint'(10.0 ** exponent));
    if (window < WINDOW_MIN) window = WINDOW_MIN;
    if (window > WINDOW_MAX) window = WINDOW_MAX;
    if (i % 50 == 0) window = (i % 100 == 0) ? WINDOW_MIN : WINDOW_MAX;
    add_policy(
        0, 100, make_policy(
        COUNT_W'($urandom()), COUNT_W'($urandom()), window, ACTION_DENY, 1'($urandom_range(1))), 0,
        EPOCH_W'($urandom()));
    ts = TS_W'(window) * TS_W'($urandom_range(10, 1000)) +
        TS_W'({$urandom(), $urandom()} % 64'(window));
    if (i % 7 == 0) ts = ts - (ts % TS_W'(window));
    if (i % 7 == 1) ts = ts - (ts % TS_W'(window)) + TS_W'(window) - 1;
    keys[0] = make_key(48'($urandom()), 100, BANK_W'(i), ROW_W_MAX'(i / 8));
    data = way_of(0, keys[0], ts, 0, COUNT_W'($urandom()), COUNT_W'($urandom()), 1'b0);
    if (i % 3 == 0) data.entry.prev = COUNT_MAX - COUNT_W'($urandom_range(3));
    if (i % 5 == 0) data.entry.curr = '0;
    preload(0, keys[0], $urandom_range(3), data);
    item = empty_item(OP_REQUEST, ts);
    item.slot.cost = COST_W'($urandom());
    item.tier[0] = tier_at(0, keys[0], ts);
    push_item(item);
  end
  run_plan();
  accuracy_on = 1'b0;
  $display("[%0t]   %0d samples, worst error %0.6f of a request (bound 0.015625)", $time,
           accuracy_samples, accuracy_worst);
  check(accuracy_samples == longint'(samples), "accuracy samples missing");
endtask

// Reset in the middle of traffic, then a slot in the first cycle after it
task automatic scenario_reset();
  key_t keys[MAX_TIERS];
  logic [TS_W-1:0] ts;
  begin_scenario("reset in mid-traffic");
  add_policy(0, 5, make_policy(20, 10, MS, ACTION_DENY, 1'b0), now_ts, 20'd1);
  add_policy(1, 5, make_policy(20, 10, MS, ACTION_DENY, 1'b1), now_ts, 20'd1);
  add_policy(2, 5, make_policy(20, 10, MS, ACTION_MARK, 1'b0), now_ts, 20'd1);
  keys[0] = make_key(48'hC00, 5, 2, 2);
  keys[1] = make_key(48'hC01, 5, 2, 2);
  keys[2] = make_key(48'hC02, 5, 2, 2);
  ts = now_ts + 5;
  for (int i = 0; i < 60; i++) push_request(keys, '1, 1, ts + TS_W'(i * 100));
  repeat (30) @(negedge clk);
  plan.delete();
  reset_cycles = 2;

  // Clear the model before the first slot and the banks after the last write
  @(negedge clk);
  model.clear();
  for (int i = 0; i < 40; i++) push_request(keys, '1, 1, ts + TS_W'(10000 + i * 100));
  @(negedge clk);
  for (int t = 0; t < MAX_TIERS; t++) bank_mem[t].delete();
  run_plan();
endtask

initial begin
  model = new(NUM_TIERS);
  $display("counter path test, %0d tiers, %s", NUM_TIERS, REAL_BANK ? "real banks" : "bank model");
  scenario_hot_key();
  scenario_straddle();
  scenario_one_row();
  scenario_stale_taken();
  scenario_set_full();
  scenario_other_policy_expired();
  scenario_count_denied();
  scenario_records();
  scenario_counter();
  scenario_expired_writer();

  // Cases that load the table or place the scrubber need the bank model
  if (!REAL_BANK) begin
    scenario_limits();
    scenario_scrub();
    scenario_scrub_ahead();
    scenario_expired_own_way();
    scenario_expired_bucket();
    scenario_expired_counter();
    scenario_scrub_twice();
    scenario_reset();
    scenario_accuracy(20000);
  end
  scenario_random(REAL_BANK ? 20000 : 50000);
  $display("decisions %0d: allow %0d, mark %0d, deny %0d", decisions_seen, verdicts_seen[0],
           verdicts_seen[1], verdicts_seen[2]);
  $display("lanes of full sets checked: %0d, decisions that break the retry rule: %0d",
           full_lanes_seen, retry_failed);
  $display("cycles held by the banks: %0d", hold_cycles);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "counter path test failed");
  $finish;
end
