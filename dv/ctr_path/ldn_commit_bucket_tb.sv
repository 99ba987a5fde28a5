// Bucket commit directed test

module ldn_commit_bucket_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;

  localparam int unsigned NUM_TIERS = 1;
  localparam int unsigned HZ_DELAY = CTR_RD_LATENCY + 2;
  localparam int unsigned IP_DELAY = STAGE_COMMIT - STAGE_TIER;
  localparam int unsigned WRITE_DELAY = IP_DELAY + 1;
  localparam int unsigned LANE_DELAY = STAGE_LANE - STAGE_TIER;
  localparam int unsigned OUT_DELAY = STAGE_DECISION - STAGE_TIER;
  localparam int unsigned SPACING = 20;
  localparam longint unsigned CALL = 1024;

  // Policy of every case: limit 100 per 1 ms, so T = 10,000 x 2^18 and z + 10 = 28
  localparam logic [COUNT_W-1:0] LIMIT = 24'd100;
  localparam logic [WINDOW_W-1:0] WINDOW = 42'd1_000_000;
  localparam logic [RATE_W-1:0] RATE = 33'd2_621_440_000;
  localparam logic [RATE_SHIFT_W-1:0] RATE_SHIFT = 6'd28;
  localparam logic [COUNT_W-1:0] BURST = 24'd10;

  typedef logic signed [BKT_CMP_W-1:0] cmp_t;

  // One slot: when it enters, the hazard and interpolation values it meets (own label bit
  // and drain D, which is floor(elapsed x LIMIT / WINDOW) whole calls), and what it must
  // produce
  typedef struct {
    longint               at;
    string                name;
    op_e                  op;
    logic [EPOCH_W-1:0]   label;
    logic [COST_W-1:0]    cost;
    logic                 count_denied;
    logic [COUNT_W-1:0]   soft_mark;
    logic [WINDOW_W-1:0]  elapsed;
    logic [ROW_W_MAX-1:0] row;
    longint               level;
    logic                 source;
    logic                 forward;
    logic                 event_base;
    logic                 mine;
    longint               drain;
    verdict_e             verdict;
    longint               level_new;
    logic                 event_new;
    logic                 record;
    logic [COUNT_W-1:0]   remaining;
    longint               reset_ns;
  } case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  logic [REQ_TAG_W-1:0] next_tag = '0;

  case_t at_fe[longint];
  case_t at_hz[longint];
  case_t at_ip[longint];
  case_t at_write[longint];
  case_t at_lane[longint];
  case_t at_out[longint];

  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_hz_if hz[NUM_TIERS] ();
  ldn_ip_if ip[NUM_TIERS] ();
  ldn_ctr_wr_if wr[NUM_TIERS] ();
  ldn_dec_if dec ();
  ldn_rt_if #(.NUM_TIERS(NUM_TIERS)) rt ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stats ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  always #1 clk = ~clk;

  ldn_commit #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe     (fe),
      .hz     (hz),
      .ip     (ip),
      .wr     (wr),
      .dec    (dec),
      .rt     (rt),
      .records(records),
      .stats  (stats),
      .ctl_rsp(ctl_rsp)
  );

  assign ctl_rsp.stat_valid = 1'b0;
  assign ctl_rsp.stat = '0;

  // Keep the tally and show every failure
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic cmp_t calls(input longint value);
    return cmp_t'(value);
  endfunction

  // Slot time, lateness and full-set fields of a case, made up from its start cycle so that
  // each case carries its own values through to the lane
  function automatic logic [TS_W-1:0] time_of(input case_t c);
    return TS_W'(64'h0000_1234_5678_9abc) + TS_W'(c.at) * TS_W'(1_048_583);
  endfunction

  function automatic logic [TS_W-1:0] late_of(input case_t c);
    return (c.at % 3 == 0) ? (TS_W'(c.at) << 33) + TS_W'(5) : '0;
  endfunction

  function automatic logic [EXPIRY_W-1:0] free_dc_of(input case_t c);
    return EXPIRY_W'(c.at * 40_503 + 1);
  endfunction

  // Drive the front end, the hazard result and the interpolation values of each slot
  always @(negedge clk) begin
    case_t  c;
    longint spare;
    longint other;
    longint restart_calls;
    fe.valid = 1'b0;
    fe.slot  = '0;
    fe.tier  = '0;
    if (at_fe.exists(cycle)) begin
      c = at_fe[cycle];
      fe.valid = 1'b1;
      fe.slot.op = c.op;
      fe.slot.tag = next_tag;
      fe.slot.ts_eff = time_of(c);
      fe.slot.late_ts = (late_of(c) != '0);
      fe.slot.late_ns = late_of(c);
      fe.slot.cost = c.cost;
      fe.tier[0].en = 1'b1;
      fe.tier[0].policy = POLICY_IDX_W'(7);
      fe.tier[0].key_tag = KEY_TAG_W'(48'h0000_c0ff_ee00);
      fe.tier[0].row = c.row;
      fe.tier[0].label = c.label;
      fe.tier[0].elapsed = c.elapsed;
      fe.tier[0].pol.cfg.ptype = PTYPE_TOKEN;
      fe.tier[0].pol.cfg.burst = BURST;
      fe.tier[0].pol.cfg.count_denied = c.count_denied;
      fe.tier[0].pol.cfg.action = ACTION_DENY;
      fe.tier[0].pol.cfg.soft_mark = c.soft_mark;
      fe.tier[0].pol.cfg.limit = LIMIT;
      fe.tier[0].pol.cfg.window = WINDOW;
      fe.tier[0].pol.rate = RATE;
      fe.tier[0].pol.rate_shift = RATE_SHIFT;
      next_tag++;
    end

    hz[0].has_way = 1'b0;
    hz[0].hit = 1'b0;
    hz[0].fresh = 1'b0;
    hz[0].way = '0;
    hz[0].bank = '0;
    hz[0].row = '0;
    hz[0].wr_en = 1'b0;
    hz[0].wr_clear = 1'b0;
    hz[0].epoch = '0;
    hz[0].curr_base = '0;
    hz[0].curr_pend = '0;
    hz[0].event_base = 1'b0;
    hz[0].prev_base = '0;
    hz[0].prev_pend = '0;
    hz[0].free_dc = '0;
    hz[0].own_same = 1'b0;
    hz[0].own_next = 1'b0;
    if (at_hz.exists(cycle)) begin
      c = at_hz[cycle];
      hz[0].has_way = 1'b1;
      hz[0].hit = 1'b1;
      hz[0].row = c.row;
      hz[0].wr_en = (c.op == OP_REQUEST);
      hz[0].epoch = c.label;
      hz[0].curr_base = {c.source, BKT_W'(c.level)};
      hz[0].curr_pend[0] = c.forward;
      hz[0].event_base = c.event_base;
      hz[0].free_dc = free_dc_of(c);
      hz[0].own_same = c.at[0];
      hz[0].own_next = c.at[1];
    end

    ip[0].head_a = '0;
    ip[0].head_b = '0;
    ip[0].prev_a = '0;
    ip[0].prev_b = '0;
    ip[0].bkt_bound = '0;
    ip[0].bkt_drain = '0;
    ip[0].bkt_cap = '0;
    ip[0].bkt_restart = '0;
    ip[0].bkt_full = '0;
    ip[0].bkt_floor = '0;
    ip[0].bkt_cost_fits = 1'b0;
    if (at_ip.exists(cycle)) begin
      c = at_ip[cycle];
      ip[0].bkt_cost_fits = (COUNT_W'(c.cost) <= BURST);

      // Fill the compare values of a request from burst B, cost c, drain D and own label bit
      if (c.op == OP_REQUEST) begin
        spare = (longint'(BURST) - longint'(c.cost)) * CALL;
        for (int b = 0; b < 2; b++) begin
          other = (b == c.mine) ? 0 : longint'(LIMIT) * CALL;
          ip[0].bkt_bound[b] = calls(spare + c.drain + other);
          ip[0].bkt_drain[b] = calls(c.drain + other);
          ip[0].bkt_cap[b] = calls(c.drain + spare + other);
        end
        restart_calls = (c.cost <= BURST) ? longint'(c.cost) : longint'(BURST);
        ip[0].bkt_restart = BKT_W'(c.drain + restart_calls * CALL);
        ip[0].bkt_full = BKT_W'(c.drain + longint'(BURST) * CALL);
        ip[0].bkt_floor = BKT_W'(c.drain);
      end
    end
  end

  // Compare the way written and the decision with the hand-computed values
  always @(posedge clk) begin
    case_t c;
    if (rst_n && at_write.exists(cycle)) begin
      c = at_write[cycle];
      if (c.op == OP_REQUEST) begin
        check(wr[0].wr_valid && wr[0].wr_en, {c.name, ": way written"});
        check(wr[0].wr.data.entry.curr == COUNT_W'(c.level_new), $sformatf(
              "%s: curr written %0d, expected %0d",
              c.name,
              wr[0].wr.data.entry.curr,
              COUNT_W'(c.level_new)
              ));
        check(wr[0].wr.data.entry.prev == COUNT_W'(c.level_new >> COUNT_W), $sformatf(
              "%s: prev written %0d, expected %0d",
              c.name,
              wr[0].wr.data.entry.prev,
              COUNT_W'(c.level_new >> COUNT_W)
              ));
        check(wr[0].wr.data.entry.epoch == c.label, {c.name, ": epoch written"});
        check(wr[0].wr.data.event_sent == c.event_new, {c.name, ": event bit written"});
      end else begin
        check(wr[0].wr_valid && !wr[0].wr_en, {c.name, ": nothing written"});
      end
    end
    if (rst_n && at_lane.exists(cycle)) begin
      c = at_lane[cycle];
      check_lane(c);
    end
    if (rst_n && at_out.exists(cycle)) begin
      c = at_out[cycle];
      $display("[%0t]   %s: checked, %0d checks failed so far", $time, c.name, failed);
      if (c.op == OP_REQUEST) begin
        check(dec.valid, {c.name, ": decision"});
        check(dec.beat.retry == '0, {c.name, ": retry field not zero at the commit"});
        check(dec.beat.verdict == c.verdict, $sformatf(
              "%s: verdict %s, expected %s", c.name, dec.beat.verdict.name(), c.verdict.name()));
        check(dec.beat.remaining == c.remaining, $sformatf(
              "%s: remaining %0d, expected %0d", c.name, dec.beat.remaining, c.remaining));
        check(dec.beat.reset_ns == RESET_TIME_W'(c.reset_ns), $sformatf(
              "%s: reset time %0d ns, expected %0d", c.name, dec.beat.reset_ns, c.reset_ns));
        check(dec.beat.tier == '0, {c.name, ": reported tier"});
        check(records.valid[0] == c.record, $sformatf(
              "%s: record %0b, expected %0b", c.name, records.valid[0], c.record));
      end else begin
        check(!dec.valid && ctl_rsp.ctr_valid, {c.name, ": counter result"});
        check(ctl_rsp.ctr[0].hit, {c.name, ": counter hit"});
        check(ctl_rsp.ctr[0].curr == c.level[COUNT_W-1:0], $sformatf(
              "%s: counter curr %h, expected %h", c.name, ctl_rsp.ctr[0].curr, c.level[COUNT_W-1:0]
              ));
        check(ctl_rsp.ctr[0].prev == COUNT_W'(c.level[BKT_W-1:COUNT_W]), $sformatf(
              "%s: counter prev %h, expected %h",
              c.name,
              ctl_rsp.ctr[0].prev,
              COUNT_W'(c.level[BKT_W-1:COUNT_W])
              ));
      end
    end
    cycle <= cycle + 1;
  end

  // Compare the retry lane with the case. Every field of the lane is compared but prev,
  // which the retry unit reads only for a sliding window.
  function automatic void check_lane(input case_t c);
    rt_lane_t expected;
    rt_lane_t lane;
    check(rt.valid == (c.op == OP_REQUEST), {c.name, ": lane valid"});
    if (c.op != OP_REQUEST) return;
    check(rt.late_ns == late_of(c), $sformatf(
          "%s: lane late_ns %0d, expected %0d", c.name, rt.late_ns, late_of(c)));
    check(rt.ts_eff == time_of(c), {c.name, ": lane ts_eff"});
    expected = '{
        active: 1'b1,
        has_way: 1'b1,
        full: 1'b0,
        ptype: PTYPE_TOKEN,
        action: ACTION_DENY,
        cost: c.cost,
        limit: LIMIT,
        burst: BURST,
        window: WINDOW,
        elapsed: c.elapsed,
        rate: RATE,
        rate_shift: RATE_SHIFT,
        curr: COUNT_W'(c.level_new),
        prev: '0,
        level: BKT_W'(c.level_new),
        free_dc: free_dc_of(c),
        own_same: c.at[0],
        own_next: c.at[1]
    };
    lane = rt.lane[0];
    lane.prev = '0;
    check(lane == expected, $sformatf("%s: lane %p, expected %p", c.name, lane, expected));
  endfunction

  // Place one slot at the front end and its values at the later stages
  function automatic void plan(input case_t c);
    at_fe[c.at] = c;
    at_hz[c.at+HZ_DELAY] = c;
    at_ip[c.at+IP_DELAY] = c;
    at_write[c.at+WRITE_DELAY] = c;
    at_lane[c.at+LANE_DELAY] = c;
    at_out[c.at+OUT_DELAY] = c;
  endfunction

  initial begin
    case_t cases[];

    // verilog_format: off
    cases = '{
      // Allowed, not drained, marked: U 5 -> 6, level 4 above the soft mark of 3
      '{at: 10, name: "allowed", op: OP_REQUEST, label: 20'd8, cost: 16'd1, count_denied: 1'b0,
        soft_mark: 24'd3, elapsed: 42'd20_000, row: 13'd1,
        level: 5 * CALL, source: 1'b0, forward: 1'b0, event_base: 1'b0,
        mine: 1'b0, drain: 2 * CALL,
        verdict: VERDICT_MARK, level_new: 6 * CALL, event_new: 1'b0, record: 1'b0,
        remaining: 24'd6, reset_ns: 60_000 - 20_000},

      // Allowed on a drained bucket: restart at D + c
      '{at: 30, name: "drained", op: OP_REQUEST, label: 20'd8, cost: 16'd1, count_denied: 1'b0,
        soft_mark: 24'd10, elapsed: 42'd20_000, row: 13'd2,
        level: 1 * CALL, source: 1'b0, forward: 1'b0, event_base: 1'b0,
        mine: 1'b0, drain: 2 * CALL,
        verdict: VERDICT_ALLOW, level_new: 3 * CALL, event_new: 1'b0, record: 1'b0,
        remaining: 24'd9, reset_ns: 30_000 - 20_000},

      // Denied with count_denied and over the cap: level held at the burst
      '{at: 50, name: "denied cap", op: OP_REQUEST, label: 20'd8, cost: 16'd1, count_denied: 1'b1,
        soft_mark: 24'd10, elapsed: 42'd20_000, row: 13'd3,
        level: 11 * CALL + 512, source: 1'b0, forward: 1'b0, event_base: 1'b0,
        mine: 1'b0, drain: 2 * CALL,
        verdict: VERDICT_DENY, level_new: 12 * CALL, event_new: 1'b1, record: 1'b1,
        remaining: 24'd0, reset_ns: 120_000 - 20_000},

      // Cost above the burst with count_denied on a drained bucket: restart at D + B
      '{at: 70, name: "cost above burst", op: OP_REQUEST, label: 20'd8, cost: 16'd20,
        count_denied: 1'b1, soft_mark: 24'd10, elapsed: 42'd20_000, row: 13'd4,
        level: 1 * CALL, source: 1'b0, forward: 1'b0, event_base: 1'b0,
        mine: 1'b0, drain: 2 * CALL,
        verdict: VERDICT_DENY, level_new: 12 * CALL, event_new: 1'b1, record: 1'b1,
        remaining: 24'd0, reset_ns: 120_000 - 20_000},

      // Denied without count_denied, event already sent: level kept, the refill rounds up
      '{at: 90, name: "denied kept", op: OP_REQUEST, label: 20'd8, cost: 16'd1, count_denied: 1'b0,
        soft_mark: 24'd10, elapsed: 42'd20_000, row: 13'd5,
        level: 11 * CALL + 513, source: 1'b0, forward: 1'b0, event_base: 1'b1,
        mine: 1'b0, drain: 2 * CALL,
        verdict: VERDICT_DENY, level_new: 11 * CALL + 513, event_new: 1'b1, record: 1'b0,
        remaining: 24'd0, reset_ns: 115_010 - 20_000},

      // Previous window from the row, drained and denied: level to D, the old event bit
      // is dropped so a record goes out, and the refill time is already past
      '{at: 110, name: "previous floor", op: OP_REQUEST, label: 20'd9, cost: 16'd20,
        count_denied: 1'b0, soft_mark: 24'd10, elapsed: 42'd29_000, row: 13'd6,
        level: 50 * CALL, source: 1'b0, forward: 1'b0, event_base: 1'b1,
        mine: 1'b1, drain: 2 * CALL,
        verdict: VERDICT_DENY, level_new: 2 * CALL, event_new: 1'b1, record: 1'b1,
        remaining: 24'd10, reset_ns: 0},

      // A slot at the end of its window, then the same key in the next window forwarded
      // from it: U 101 in the previous frame becomes 101 + 1 - 100
      '{at: 130, name: "window end", op: OP_REQUEST, label: 20'd4, cost: 16'd1, count_denied: 1'b0,
        soft_mark: 24'd10, elapsed: 42'd950_000, row: 13'd7,
        level: 100 * CALL, source: 1'b0, forward: 1'b0, event_base: 1'b1,
        mine: 1'b0, drain: 95 * CALL,
        verdict: VERDICT_ALLOW, level_new: 101 * CALL, event_new: 1'b1, record: 1'b0,
        remaining: 24'd4, reset_ns: 1_010_000 - 950_000},
      '{at: 131, name: "previous forward", op: OP_REQUEST, label: 20'd5, cost: 16'd1,
        count_denied: 1'b0, soft_mark: 24'd10, elapsed: 42'd5_000, row: 13'd7,
        level: 0, source: 1'b1, forward: 1'b1, event_base: 1'b0,
        mine: 1'b1, drain: 0,
        verdict: VERDICT_ALLOW, level_new: 2 * CALL, event_new: 1'b0, record: 1'b0,
        remaining: 24'd8, reset_ns: 20_000 - 5_000},

      // Counter read of a bucket entry returns the two fields as stored
      '{at: 150, name: "counter read", op: OP_CTR_READ, label: 20'd8, cost: 16'd1,
        count_denied: 1'b0, soft_mark: 24'd10, elapsed: 42'd20_000, row: 13'd8,
        level: (longint'(11'h4ab) << COUNT_W) | 24'h123456, source: 1'b0, forward: 1'b0,
        event_base: 1'b0, mine: 1'b0, drain: 0,
        verdict: VERDICT_ALLOW, level_new: 0, event_new: 1'b0, record: 1'b0,
        remaining: 24'd0, reset_ns: 0}
    };
    // verilog_format: on

    foreach (cases[i]) plan(cases[i]);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("[%0t] bucket commit cases running, %0d cases", $time, cases.size());
    repeat (200) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
