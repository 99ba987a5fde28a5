// Counter path unit test

module ldn_ctr_path_tb #(
    parameter int unsigned NUM_TIERS = 3,
    parameter bit REAL_BANK = 1'b0
);
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_ctr_path_model_pkg::*;

  localparam int unsigned OUT_DELAY = STAGE_DECISION - STAGE_TIER + 1;
  localparam int unsigned LANE_DELAY = STAGE_LANE - STAGE_TIER + 1;
  localparam int unsigned BEAT_DELAY = STAGE_BEAT - STAGE_TIER + 1;
  localparam int unsigned WRITE_DELAY = STAGE_COMMIT + 2 - STAGE_TIER;
  localparam int unsigned FRAC_DELAY = STAGE_TIER + CTR_RD_LATENCY + 2 - STAGE_TIER + 1;
  localparam logic [WINDOW_W-1:0] MS = WINDOW_W'(64'd1_000_000);
  localparam int unsigned MAX_SHOWN = 20;
  localparam int unsigned REAL_BANK_ENTRIES = 8192;

  typedef struct packed {
    logic [KEY_TAG_W-1:0]    tag;
    logic [POLICY_IDX_W-1:0] policy;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W_MAX-1:0]    row;
  } key_t;

  typedef struct {
    policy_t            pol;
    logic [TS_W-1:0]    start;
    logic [EPOCH_W-1:0] label;
  } policy_entry_t;

  typedef struct {
    logic       valid;
    slot_item_t item;
  } plan_t;

  typedef struct {
    longint  edge_no;
    expect_t exp;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned reset_cycles = 4;
  longint edge_no = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned shown = 0;
  logic [REQ_TAG_W-1:0] next_tag = '0;
  logic [TS_W-1:0] now_ts = '0;

  ctr_path_model model;
  policy_entry_t policies[MAX_TIERS][int];
  plan_t plan[$];
  pending_t write_q[$];
  pending_t out_q[$];
  pending_t lane_q[$];
  pending_t beat_q[$];
  slot_item_t history[longint];

  // Tallies reported at the end
  int unsigned records_seen[MAX_TIERS];
  int unsigned decisions_seen = 0;
  int unsigned hold_cycles = 0;
  int unsigned verdicts_seen[3];
  int unsigned full_lanes_seen = 0;
  int unsigned retry_failed = 0;
  longint unsigned accuracy_samples = 0;
  real accuracy_worst = 0.0;
  logic accuracy_on = 1'b0;

  // Outputs of a stream kept for comparison with a second run of the same stream
  logic capture_on = 1'b0;
  string captured[$];

  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_ctr_rd_if rd[NUM_TIERS] ();
  ldn_ctr_wr_if wr[NUM_TIERS] ();
  ldn_scrub_if scrub[NUM_TIERS] ();
  ldn_dec_if dec ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stats ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  always #1 clk = ~clk;

  // Number edges between them, so that every block sees one value
  always @(negedge clk) edge_no++;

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

  assign ctl_rsp.stat_valid = 1'b0;
  assign ctl_rsp.stat = '0;

  // Keep the tally and show the first failures
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (shown < MAX_SHOWN) begin
        shown++;
        $error("edge %0d: %s", edge_no, what);
      end
    end
  endfunction

  // Name the lane fields that differ
  function automatic string lane_diff(input rt_lane_t lane, input rt_lane_t expected);
    string text;
    text = "";
    if (lane.active !== expected.active) begin
      text = {text, $sformatf(" active %b (expected %b)", lane.active, expected.active)};
    end
    if (lane.has_way !== expected.has_way) begin
      text = {text, $sformatf(" has_way %b (expected %b)", lane.has_way, expected.has_way)};
    end
    if (lane.full !== expected.full) begin
      text = {text, $sformatf(" full %b (expected %b)", lane.full, expected.full)};
    end
    if (lane.ptype !== expected.ptype) begin
      text = {text, $sformatf(" ptype %0d (expected %0d)", lane.ptype, expected.ptype)};
    end
    if (lane.action !== expected.action) begin
      text = {text, $sformatf(" action %0d (expected %0d)", lane.action, expected.action)};
    end
    if (lane.cost !== expected.cost) begin
      text = {text, $sformatf(" cost %0d (expected %0d)", lane.cost, expected.cost)};
    end
    if (lane.limit !== expected.limit) begin
      text = {text, $sformatf(" limit %0d (expected %0d)", lane.limit, expected.limit)};
    end
    if (lane.burst !== expected.burst) begin
      text = {text, $sformatf(" burst %0d (expected %0d)", lane.burst, expected.burst)};
    end
    if (lane.window !== expected.window) begin
      text = {text, $sformatf(" window %0d (expected %0d)", lane.window, expected.window)};
    end
    if (lane.elapsed !== expected.elapsed) begin
      text = {text, $sformatf(" elapsed %0d (expected %0d)", lane.elapsed, expected.elapsed)};
    end
    if (lane.rate !== expected.rate) begin
      text = {text, $sformatf(" rate %0d (expected %0d)", lane.rate, expected.rate)};
    end
    if (lane.rate_shift !== expected.rate_shift) begin
      text = {
        text, $sformatf(" rate_shift %0d (expected %0d)", lane.rate_shift, expected.rate_shift)
      };
    end
    if (lane.curr !== expected.curr) begin
      text = {text, $sformatf(" curr %0d (expected %0d)", lane.curr, expected.curr)};
    end
    if (lane.prev !== expected.prev) begin
      text = {text, $sformatf(" prev %0d (expected %0d)", lane.prev, expected.prev)};
    end
    if (lane.level !== expected.level) begin
      text = {text, $sformatf(" level %0d (expected %0d)", lane.level, expected.level)};
    end
    if (lane.free_dc !== expected.free_dc) begin
      text = {text, $sformatf(" free_dc %0d (expected %0d)", lane.free_dc, expected.free_dc)};
    end
    if (lane.own_same !== expected.own_same) begin
      text = {text, $sformatf(" own_same %b (expected %b)", lane.own_same, expected.own_same)};
    end
    if (lane.own_next !== expected.own_next) begin
      text = {text, $sformatf(" own_next %b (expected %b)", lane.own_next, expected.own_next)};
    end
    return text;
  endfunction

  // Bank model: a row returns three cycles after its read with every earlier write applied
  ctr_row_t bank_mem[MAX_TIERS][logic [BANK_W+ROW_W_MAX-1:0]];

  function automatic void bank_set(int t, logic [BANK_W-1:0] bank, logic [ROW_W_MAX-1:0] row,
                                   int way, ctr_way_t data);
    if (!bank_mem[t].exists({bank, row})) bank_mem[t][{bank, row}] = '0;
    bank_mem[t][{bank, row}][way] = data;
  endfunction

  function automatic ctr_row_t bank_get(int t, logic [BANK_W-1:0] bank, logic [ROW_W_MAX-1:0] row);
    if (!bank_mem[t].exists({bank, row})) return '0;
    return bank_mem[t][{bank, row}];
  endfunction

  logic [   BANK_W-1:0] scrub_bank_drv     [MAX_TIERS];
  logic [ROW_W_MAX-1:0] scrub_row_drv      [MAX_TIERS];
  logic [WAY_IDX_W-1:0] scrub_way_drv      [MAX_TIERS];

  // Real banks at layout size, or else the bank model
  logic [NUM_TIERS-1:0] bank_hold;
  logic [NUM_TIERS-1:0] bank_init_busy;
  logic                 slot_accept = 1'b0;

  ldn_resv_if resv[NUM_TIERS] ();

  if (REAL_BANK) begin : g_real
    for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
      ldn_ctr_bank #(
          .CTR_ENTRIES(REAL_BANK_ENTRIES)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .rd       (rd[t]),
          .wr       (wr[t]),
          .resv     (resv[t]),
          .scrub    (scrub[t]),
          .init_busy(bank_init_busy[t])
      );

      assign resv[t].accept = slot_accept;
      assign bank_hold[t]   = resv[t].hold;
    end
  end else begin : g_model
    assign bank_hold = '0;
    assign bank_init_busy = '0;

    for (genvar t = 0; t < NUM_TIERS; t++) begin : g_bank
      logic                        read1_valid;
      logic [BANK_W+ROW_W_MAX-1:0] read1_addr;
      logic                        read2_valid;
      logic [BANK_W+ROW_W_MAX-1:0] read2_addr;

      initial begin
        rd[t].rd_data_valid = 1'b0;
        rd[t].rd_data = '0;
        read1_valid = 1'b0;
        read2_valid = 1'b0;
      end

      always @(posedge clk) begin
        if (wr[t].wr_valid && wr[t].wr_en) begin
          bank_set(t, wr[t].wr.bank, wr[t].wr.row, int'(wr[t].wr.way), wr[t].wr.data);
        end
        rd[t].rd_data_valid <= read2_valid;
        rd[t].rd_data <= read2_valid ? bank_get(
            t, read2_addr[BANK_W+ROW_W_MAX-1:ROW_W_MAX], read2_addr[ROW_W_MAX-1:0]
        ) : 'x;
        read2_valid = read1_valid;
        read2_addr  = read1_addr;
        read1_valid = rd[t].rd_valid;
        read1_addr  = {rd[t].rd_bank, rd[t].rd_row};
      end
    end

    for (genvar t = 0; t < NUM_TIERS; t++) begin : g_scrub_drive
      assign scrub[t].bank  = scrub_bank_drv[t];
      assign scrub[t].row   = scrub_row_drv[t];
      assign scrub[t].way   = scrub_way_drv[t];
      assign resv[t].accept = slot_accept;
    end
  end

  // Drive one planned slot or bubble per cycle and run the model in slot order

  always @(posedge clk) begin
    plan_t   next;
    expect_t exp;
    if (!rst_n) begin
      write_q.delete();
      out_q.delete();
      lane_q.delete();
      beat_q.delete();
      history.delete();
    end
    if (reset_cycles != 0) begin
      reset_cycles--;
    end
    rst_n <= (reset_cycles == 0);
    if (plan.size() != 0 && reset_cycles == 0 && bank_hold != '0) hold_cycles++;
    if (plan.size() != 0 && reset_cycles == 0 && bank_hold == '0 && bank_init_busy == '0) begin
      next = plan.pop_front();
    end else begin
      next.valid = 1'b0;
    end
    fe.valid <= next.valid;
    slot_accept <= next.valid;
    if (next.valid) begin
      fe.slot <= next.item.slot;
      for (int t = 0; t < NUM_TIERS; t++) begin
        fe.tier[t] <= next.item.tier[t];
        scrub_bank_drv[t] <= next.item.scrub_bank[t];
        scrub_row_drv[t] <= next.item.scrub_row[t];
        scrub_way_drv[t] <= next.item.scrub_way[t];
      end
      exp = model.step(next.item);
      write_q.push_back('{edge_no: edge_no + WRITE_DELAY, exp: exp});
      out_q.push_back('{edge_no: edge_no + OUT_DELAY, exp: exp});
      lane_q.push_back('{edge_no: edge_no + LANE_DELAY, exp: exp});
      beat_q.push_back('{edge_no: edge_no + BEAT_DELAY, exp: exp});
      history[edge_no] = next.item;
    end else begin
      fe.slot <= 'x;
      for (int t = 0; t < NUM_TIERS; t++) begin
        fe.tier[t] <= 'x;
        scrub_bank_drv[t] <= 'x;
        scrub_row_drv[t] <= 'x;
        scrub_way_drv[t] <= 'x;
      end
    end
  end


  // Check way writes at the write stage
  logic [NUM_TIERS-1:0] wr_valid_now;
  logic [NUM_TIERS-1:0] wr_en_now;
  ctr_write_t wr_now[NUM_TIERS];
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_wr_tap
    assign wr_valid_now[t] = wr[t].wr_valid;
    assign wr_en_now[t] = wr[t].wr_en;
    assign wr_now[t] = wr[t].wr;
  end

  always @(posedge clk) begin
    pending_t p;
    if (rst_n) begin
      if (write_q.size() != 0 && write_q[0].edge_no == edge_no) begin
        p = write_q.pop_front();
        for (int t = 0; t < NUM_TIERS; t++) begin
          check(wr_valid_now[t] === 1'b1, $sformatf("tier %0d: no wr_valid", t));
          check(wr_en_now[t] === p.exp.wr_en[t], $sformatf(
                "tier %0d: wr_en %b, expected %b", t, wr_en_now[t], p.exp.wr_en[t]));
          if (p.exp.wr_en[t] && wr_en_now[t] === 1'b1) begin
            check(wr_now[t] === p.exp.wr[t], $sformatf(
                  "tier %0d: way write %h, expected %h", t, wr_now[t], p.exp.wr[t]));
          end
          if (capture_on && p.exp.op != OP_SCRUB) begin
            captured.push_back($sformatf("tier %0d write %b %h", t, wr_en_now[t], wr_now[t]));
          end
        end
      end else begin
        for (int t = 0; t < NUM_TIERS; t++) begin
          if (wr_valid_now[t] !== 1'b0) begin
            check(1'b0, $sformatf("tier %0d: wr_valid with no slot", t));
          end
        end
      end
    end
  end

  // Check records, statistics and counter results at the decision stage
  always @(posedge clk) begin
    pending_t p;
    if (rst_n) begin
      if (out_q.size() != 0 && out_q[0].edge_no == edge_no) begin
        p = out_q.pop_front();
        check(records.slot === 1'b1, "no record slot strobe");
        check(stats.valid === 1'b1, "no statistics strobe");
        check(stats.op === p.exp.op, "statistics op");
        if (p.exp.op inside {OP_STAT_READ, OP_STAT_CLEAR}) begin
          check(stats.read_policy === p.exp.read_policy, "statistics read policy");
        end
        for (int t = 0; t < NUM_TIERS; t++) begin
          check(records.valid[t] === p.exp.record_valid[t], $sformatf(
                "tier %0d: record valid %b, expected %b", t, records.valid[t], p.exp.record_valid[t]
                ));
          if (p.exp.record_valid[t] && records.valid[t] === 1'b1) begin
            records_seen[t]++;
            check(records.record[t] === p.exp.record[t], $sformatf(
                  "tier %0d: record %h, expected %h", t, records.record[t], p.exp.record[t]));
          end
          check(stats.update_en[t] === p.exp.update_en[t], $sformatf(
                "tier %0d: statistics update_en %b, expected %b",
                t,
                stats.update_en[t],
                p.exp.update_en[t]
                ));
          if (p.exp.update_en[t]) begin
            check(stats.update[t] === p.exp.update[t], $sformatf(
                  "tier %0d: statistics update %h, expected %h", t, stats.update[t], p.exp.update[t]
                  ));
          end
        end
        check(ctl_rsp.ctr_valid === p.exp.ctr_valid, "counter result valid");
        if (p.exp.ctr_valid) begin
          for (int t = 0; t < NUM_TIERS; t++) begin
            check(ctl_rsp.ctr[t] === p.exp.ctr[t], $sformatf(
                  "tier %0d: counter result %h, expected %h", t, ctl_rsp.ctr[t], p.exp.ctr[t]));
            if (capture_on) captured.push_back($sformatf("tier %0d counter %h", t, ctl_rsp.ctr[t]));
          end
        end
      end else begin
        check(
            records.slot === 1'b0 && stats.valid === 1'b0 && ctl_rsp.ctr_valid === 1'b0 &&
                  records.valid === '0 && stats.update_en === '0,
            "output strobe with no slot");
      end
    end
  end

  // Check the lanes handed to the retry unit a stage after the commit. The bench compares
  // every field that the retry unit reads in the lane's case: of a tier with a way, curr,
  // prev and level; of a full set, free_dc, own_same and own_next. It leaves out the other
  // case's fields. Of an inactive lane it compares active alone.
  always @(posedge clk) begin
    pending_t p;
    rt_lane_t lane;
    rt_lane_t expected;
    if (rst_n) begin
      if (lane_q.size() != 0 && lane_q[0].edge_no == edge_no) begin
        p = lane_q.pop_front();
        check(u_dut.rt.valid === p.exp.dec_valid, $sformatf(
              "lane valid %b, expected %b", u_dut.rt.valid, p.exp.dec_valid));
        if (p.exp.dec_valid) begin
          check(u_dut.rt.late_ns === p.exp.late_ns, $sformatf(
                "lane late_ns %0d, expected %0d", u_dut.rt.late_ns, p.exp.late_ns));
          check(u_dut.rt.ts_eff === p.exp.ts_eff, $sformatf(
                "lane ts_eff %h, expected %h", u_dut.rt.ts_eff, p.exp.ts_eff));
          for (int t = 0; t < NUM_TIERS; t++) begin
            lane = u_dut.rt.lane[t];
            expected = p.exp.lane[t];
            if (!expected.active) begin
              check(lane.active === 1'b0, $sformatf("tier %0d: lane active, expected idle", t));
              continue;
            end
            if (expected.has_way) begin
              {lane.free_dc, lane.own_same, lane.own_next} = '0;
              {expected.free_dc, expected.own_same, expected.own_next} = '0;
            end else begin
              full_lanes_seen++;
              {lane.curr, lane.prev, lane.level} = '0;
              {expected.curr, expected.prev, expected.level} = '0;
            end
            check(lane === expected, $sformatf(
                  "tier %0d: lane differs in%s", t, lane_diff(lane, expected)));
          end
        end
      end else begin
        check(u_dut.rt.valid === 1'b0, "lane valid with no slot");
      end
    end
  end

  // Check decisions where they leave the retry unit. Every field but retry is compared with
  // the model. The model does not compute retry, so it is held to the rule that the field
  // must obey: zero for allow and mark, all ones for a denial by a tier that no wait can
  // satisfy, and otherwise a value that decodes to at least one ns and at least late_ns
  // without saturating (late_ns stays far below 2^56 here).
  always @(posedge clk) begin
    pending_t p;
    dec_beat_t beat;
    dec_beat_t expected;
    wide_t wait_ns;
    bit retry_ok;
    if (rst_n) begin
      if (beat_q.size() != 0 && beat_q[0].edge_no == edge_no) begin
        p = beat_q.pop_front();
        check(dec.valid === p.exp.dec_valid, $sformatf(
              "decision valid %b, expected %b", dec.valid, p.exp.dec_valid));
        if (p.exp.dec_valid && dec.valid === 1'b1) begin
          decisions_seen++;
          verdicts_seen[p.exp.dec.verdict]++;
          beat = dec.beat;
          beat.retry = '0;
          expected = p.exp.dec;
          expected.retry = '0;
          check(beat === expected, $sformatf(
                "decision tag %0h: verdict %0d tier %0d rem %0d reset %0d full %b, expected verdict %0d tier %0d rem %0d reset %0d full %b",
                dec.beat.tag,
                dec.beat.verdict,
                dec.beat.tier,
                dec.beat.remaining,
                dec.beat.reset_ns,
                dec.beat.flags.table_full,
                p.exp.dec.verdict,
                p.exp.dec.tier,
                p.exp.dec.remaining,
                p.exp.dec.reset_ns,
                p.exp.dec.flags.table_full
                ));
          wait_ns = retry_ns(dec.beat.retry);
          if (p.exp.dec.verdict != VERDICT_DENY) begin
            retry_ok = (dec.beat.retry === '0);
          end else if (p.exp.no_time) begin
            retry_ok = (dec.beat.retry === RETRY_NO_TIME);
          end else begin
            retry_ok = !$isunknown(dec.beat.retry) && dec.beat.retry != RETRY_NO_TIME &&
                wait_ns >= 1 && wait_ns >= wide_t'(p.exp.late_ns);
          end
          if (!retry_ok) retry_failed++;
          if (capture_on) captured.push_back($sformatf("decision %h", dec.beat));
          check(retry_ok, $sformatf(
                "decision tag %0h: verdict %0d no_time %b late_ns %0d, retry %h breaks its rule",
                dec.beat.tag,
                p.exp.dec.verdict,
                p.exp.no_time,
                p.exp.late_ns,
                dec.beat.retry
                ));
        end
      end else begin
        check(dec.valid === 1'b0, "decision with no slot");
      end
    end
  end

  // Measure the estimate that tier 0 forms against real arithmetic
  always @(posedge clk) begin
    slot_item_t item;
    logic [31:0] fraction;
    logic [31:0] expected;
    wide_t weighted;
    wide_t ceil_256;
    wide_t lhs;
    wide_t rhs;
    logic [COUNT_W-1:0] prev;
    logic [WINDOW_W-1:0] window;
    logic [WINDOW_W-1:0] elapsed;
    if (accuracy_on && rst_n && history.exists(edge_no - FRAC_DELAY)) begin
      item = history[edge_no-FRAC_DELAY];
      if (item.slot.op == OP_REQUEST && item.tier[0].en) begin
        fraction = u_dut.g_tier[0].u_interp.frac_q;
        expected = weight_fraction(item.tier[0].elapsed, item.tier[0].pol.norm_shift,
                                   item.tier[0].pol.recip);
        check(fraction === expected, $sformatf("fraction %h, expected %h", fraction, expected));
        prev = u_dut.hz[0].prev_base;
        window = item.tier[0].pol.cfg.window;
        elapsed = item.tier[0].elapsed;
        weighted = wide_t'(prev) * ((wide_t'(1) << 32) - wide_t'(fraction));
        ceil_256 = (weighted + (wide_t'(1) << 24) - 1) >> 24;
        lhs = ceil_256 * wide_t'(window);
        rhs = wide_t'(256) * wide_t'(prev) * wide_t'(window - elapsed);
        check(lhs >= rhs, $sformatf(
              "estimate below the real value: prev %0d W %0d elapsed %0d", prev, window, elapsed));
        check(lhs - rhs < wide_t'(4) * wide_t'(window), $sformatf(
              "estimate error 1/64 or more: prev %0d W %0d elapsed %0d", prev, window, elapsed));
        if (lhs >= rhs) begin
          accuracy_samples++;
          if (real'(longint'(lhs - rhs)) / (256.0 * real'(longint'(window))) > accuracy_worst) begin
            accuracy_worst = real'(longint'(lhs - rhs)) / (256.0 * real'(longint'(window)));
          end
        end
      end
    end
    if (history.exists(edge_no - OUT_DELAY - 1)) history.delete(edge_no - OUT_DELAY - 1);
  end

  `include "ldn_ctr_path_scenarios.svh"

endmodule
