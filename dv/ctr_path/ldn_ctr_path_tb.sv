// Counter path unit test

module ldn_ctr_path_tb #(
    parameter int unsigned NUM_TIERS = 3,
    parameter bit REAL_BANK = 1'b0
);
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_ctr_path_model_pkg::*;

  localparam int unsigned OUT_DELAY = STAGE_DECISION - STAGE_TIER + 1;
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
  slot_item_t history[longint];

  // Tallies reported at the end
  int unsigned records_seen[MAX_TIERS];
  int unsigned decisions_seen = 0;
  int unsigned hold_cycles = 0;
  int unsigned verdicts_seen[3];
  longint unsigned accuracy_samples = 0;
  real accuracy_worst = 0.0;
  logic accuracy_on = 1'b0;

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

  // Check decisions, records, statistics and counter results at the decision stage
  always @(posedge clk) begin
    pending_t p;
    if (rst_n) begin
      if (out_q.size() != 0 && out_q[0].edge_no == edge_no) begin
        p = out_q.pop_front();
        check(dec.valid === p.exp.dec_valid, $sformatf(
              "decision valid %b, expected %b", dec.valid, p.exp.dec_valid));
        if (p.exp.dec_valid && dec.valid === 1'b1) begin
          decisions_seen++;
          verdicts_seen[p.exp.dec.verdict]++;
          check(dec.beat === p.exp.dec, $sformatf(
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
        end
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
          end
        end
      end else begin
        check(
            dec.valid === 1'b0 && records.slot === 1'b0 && stats.valid === 1'b0 &&
                  ctl_rsp.ctr_valid === 1'b0 && records.valid === '0 && stats.update_en === '0,
            "output strobe with no slot");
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
