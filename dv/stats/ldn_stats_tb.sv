// Statistics unit test

module ldn_stats_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned NUM_TIERS = 3;
  localparam int unsigned PIPE_LATENCY = STAGE_DECISION;
  localparam int unsigned NUM_COUNTS = 4;
  localparam int unsigned TIMEOUT_CYCLES = 100000;
  localparam int unsigned LARGE_SLOTS = 150000;
  localparam int unsigned LARGE_POLICIES = 3;
  localparam int unsigned LARGE_CARRY_READS = 50;
  localparam int unsigned QUARTER_W = STAT_W / 4;
  localparam logic [STAT_W-1:0] QUARTER_STEP = STAT_W'(1) << QUARTER_W;
  localparam logic [STAT_W-1:0] CLEAR_LEVEL = 5 * (STAT_W'(1) << (QUARTER_W - 2));

  typedef logic [NUM_COUNTS-1:0][STAT_W-1:0] totals_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_busy;

  always #1 clk = ~clk;

  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) updates ();
  ldn_resv_if resv ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) result ();

  ldn_stats #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .updates  (updates),
      .resv     (resv),
      .result   (result),
      .init_busy(init_busy)
  );

  // ---------------------------------------------------------------------
  // Traffic: each accepted slot reaches the unit a fixed time later
  // ---------------------------------------------------------------------

  typedef enum int {
    MIX_RANDOM,
    MIX_HOT,
    MIX_ONE_BANK,
    MIX_FEW,
    MIX_LARGE
  } mix_e;

  typedef struct {
    longint unsigned              due;
    op_e                          op;
    logic [POLICY_IDX_W-1:0]      read_policy;
    logic [NUM_TIERS-1:0]         update_en;
    stat_update_t [NUM_TIERS-1:0] update;
  } slot_s;

  longint unsigned cycle = 0;
  bit offer_enable = 1'b0;
  int unsigned offer_percent = 100;
  int unsigned slots_to_offer = 0;
  mix_e mix = MIX_RANDOM;
  logic [POLICY_IDX_W-1:0] hot_policy[NUM_TIERS];
  int unsigned hold_cycles = 0;
  int unsigned accepted = 0;
  int unsigned one_bank_next = 0;
  slot_s pipe[$];

  // Policies of the large counts, each with its own leading count
  logic [POLICY_IDX_W-1:0] large_policy[LARGE_POLICIES] = '{12'h2B1, 12'h6B1, 12'hAC4};
  int unsigned large_focus = 0;

  // A read or clear waiting for its turn, and the one in flight
  bit read_request = 1'b0;
  bit read_request_clear = 1'b0;
  logic [POLICY_IDX_W-1:0] read_request_policy;
  bit read_in_flight = 1'b0;
  int unsigned reads_done = 0;

  // Reference counts per tier and policy
  totals_t model[NUM_TIERS][logic [POLICY_IDX_W-1:0]];
  totals_t expected_results[$];

  // Reads whose final add carries out of the low quarter, per count
  int unsigned carry_reads[NUM_COUNTS] = '{default: 0};
  int unsigned carry_clears = 0;
  logic [STAT_W-1:0] largest_read = '0;

  // Find the index of a large policy
  function automatic int unsigned large_kind(input logic [POLICY_IDX_W-1:0] policy);
    for (int unsigned k = 0; k < LARGE_POLICIES; k++) begin
      if (large_policy[k] == policy) begin
        return k;
      end
    end
    return LARGE_POLICIES;
  endfunction

  // Pick the policy that a large slot sends to most of its tiers
  function automatic int unsigned pick_focus();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 40) return 0;
    if (draw < 67) return 1;
    return 2;
  endfunction

  // Enable nearly every tier
  function automatic logic [NUM_TIERS-1:0] large_enables();
    logic [NUM_TIERS-1:0] enables;
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      enables[t] = ($urandom_range(31) != 0);
    end
    if (enables == '0) begin
      enables[0] = 1'b1;
    end
    return enables;
  endfunction

  // Sum one count of a policy over the tiers
  function automatic logic [STAT_W-1:0] model_sum(input logic [POLICY_IDX_W-1:0] policy,
                                                  input int unsigned count);
    logic [STAT_W-1:0] sum;
    sum = '0;
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      if (model[t].exists(policy)) begin
        sum += model[t][policy][count];
      end
    end
    return sum;
  endfunction

  // Tell whether the sum word and the carry word of the tier values carry out of bit 15 when
  // added. Only then does the sum take the upper quarter that was added with a carry in, which a
  // sum below 2^16 never does.
  function automatic bit quarter_carry(input logic [POLICY_IDX_W-1:0] policy,
                                       input int unsigned count);
    logic [STAT_W-1:0] value[3];
    logic [STAT_W-1:0] sum_word;
    logic [STAT_W-1:0] carry_word;
    logic [QUARTER_W:0] low_add;
    value = '{default: '0};
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      if (model[t].exists(policy)) begin
        value[t] = model[t][policy][count];
      end
    end
    sum_word = value[0] ^ value[1] ^ value[2];
    carry_word = ((value[0] & value[1]) | (value[0] & value[2]) | (value[1] & value[2])) << 1;
    low_add = {1'b0, sum_word[QUARTER_W-1:0]} + {1'b0, carry_word[QUARTER_W-1:0]};
    return low_add[QUARTER_W];
  endfunction

  function automatic logic [POLICY_IDX_W-1:0] pick_policy(input int unsigned tier);
    case (mix)
      MIX_HOT: begin
        // Three hot policies share one bank, the third one rarely
        case (accepted % 8)
          1, 3, 5: return hot_policy[tier] ^ 12'h010;
          7: return hot_policy[tier] ^ 12'h020;
          default: return hot_policy[tier];
        endcase
      end
      MIX_ONE_BANK: begin
        one_bank_next = (one_bank_next + 1) % 256;
        return {8'(one_bank_next), 4'hA};
      end
      MIX_FEW: return POLICY_IDX_W'($urandom_range(3) + 16 * $urandom_range(1));
      MIX_LARGE: begin
        // Send a tier to another large policy now and then, so the tier values differ
        if ($urandom_range(31) == 0) begin
          return large_policy[$urandom_range(LARGE_POLICIES-1)];
        end
        return large_policy[large_focus];
      end
      default: return POLICY_IDX_W'($urandom);
    endcase
  endfunction

  function automatic stat_update_t random_update(input int unsigned tier);
    stat_update_t update;
    int unsigned  verdict;
    int unsigned  kind;
    verdict = $urandom_range(2);
    update.policy = pick_policy(tier);
    update.table_full = ($urandom_range(9) == 0);

    // Lead with allowed, marked, or denied and table-full on the large policies
    if (mix == MIX_LARGE) begin
      kind = large_kind(update.policy);
      if ($urandom_range(15) != 0) begin
        verdict = kind;
      end
      if (kind == 2 && $urandom_range(15) != 0) begin
        update.table_full = 1'b1;
      end
    end

    update.allowed = (verdict == 0);
    update.marked  = (verdict == 1);
    update.denied  = (verdict == 2);
    return update;
  endfunction

  // Apply a slot to the model in slot order
  function automatic void model_slot(input slot_s slot);
    totals_t sum;
    bit      carried;
    if (slot.op == OP_REQUEST) begin
      for (int unsigned t = 0; t < NUM_TIERS; t++) begin
        if (slot.update_en[t]) begin
          if (!model[t].exists(slot.update[t].policy)) begin
            model[t][slot.update[t].policy] = '0;
          end
          model[t][slot.update[t].policy][0] += STAT_W'(slot.update[t].allowed);
          model[t][slot.update[t].policy][1] += STAT_W'(slot.update[t].marked);
          model[t][slot.update[t].policy][2] += STAT_W'(slot.update[t].denied);
          model[t][slot.update[t].policy][3] += STAT_W'(slot.update[t].table_full);
        end
      end
    end else if (slot.op == OP_STAT_READ || slot.op == OP_STAT_CLEAR) begin
      carried = 1'b0;
      for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
        if (quarter_carry(slot.read_policy, i)) begin
          carry_reads[i]++;
          carried = 1'b1;
        end
      end
      if (carried && slot.op == OP_STAT_CLEAR) begin
        carry_clears++;
      end

      sum = '0;
      for (int unsigned t = 0; t < NUM_TIERS; t++) begin
        if (model[t].exists(slot.read_policy)) begin
          for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
            sum[i] += model[t][slot.read_policy][i];
          end
          if (slot.op == OP_STAT_CLEAR) begin
            model[t][slot.read_policy] = '0;
          end
        end
      end
      for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
        if (sum[i] > largest_read) begin
          largest_read = sum[i];
        end
      end
      expected_results.push_back(sum);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    slot_s slot;
    bit want;
    bit take_read;
    if (!rst_n) begin
      pipe.delete();
      resv.accept   <= 1'b0;
      updates.valid <= 1'b0;
      read_in_flight = 1'b0;
    end else begin
      // Offer a read as soon as the last one has answered
      take_read = read_request && !read_in_flight;
      want = take_read ||
          (offer_enable && slots_to_offer != 0 && $urandom_range(99) < offer_percent);
      if (resv.hold) begin
        hold_cycles++;
      end
      resv.accept <= want && !resv.hold;
      if (want && !resv.hold) begin
        slot.due = cycle + longint'(PIPE_LATENCY);
        slot.read_policy = POLICY_IDX_W'($urandom);
        slot.update_en = '0;
        if (mix == MIX_LARGE) begin
          large_focus = pick_focus();
        end
        for (int unsigned t = 0; t < NUM_TIERS; t++) begin
          slot.update[t] = random_update(t);
        end
        if (take_read) begin
          slot.op = read_request_clear ? OP_STAT_CLEAR : OP_STAT_READ;
          slot.read_policy = read_request_policy;
          read_request = 1'b0;
          read_in_flight = 1'b1;
        end else begin
          // Mostly requests, with the other slot kinds now and then
          case ((mix == MIX_HOT) ? 2 : $urandom_range(
              19
          ))
            0: slot.op = OP_CTR_READ;
            1: slot.op = OP_SCRUB;
            default: slot.op = OP_REQUEST;
          endcase
          slot.update_en = (slot.op != OP_REQUEST) ? '0 :
              (mix == MIX_HOT) ? '1 : (mix == MIX_LARGE) ? large_enables() :
              NUM_TIERS'($urandom) | NUM_TIERS'(1);
          slots_to_offer--;
          accepted++;
        end
        pipe.push_back(slot);
      end

      // Deliver the slot that is due
      if (pipe.size() != 0 && pipe[0].due == cycle) begin
        slot = pipe.pop_front();
        model_slot(slot);
        updates.valid <= 1'b1;
        updates.op <= slot.op;
        updates.read_policy <= slot.read_policy;
        updates.update_en <= slot.update_en;
        updates.update <= slot.update;
      end else begin
        updates.valid <= 1'b0;
        updates.op <= op_e'($urandom_range(5));
        updates.update_en <= NUM_TIERS'($urandom);
      end
    end
  end

  // Compare each result with the model
  always @(posedge clk) begin
    totals_t want;
    if (rst_n && result.stat_valid) begin
      check(expected_results.size() != 0, "result without a read");
      if (expected_results.size() != 0) begin
        want = expected_results.pop_front();
        check(result.stat == want, $sformatf(
              "read %0d: allowed %0d marked %0d denied %0d full %0d, expected %0d %0d %0d %0d",
              reads_done,
              result.stat.allowed,
              result.stat.marked,
              result.stat.denied,
              result.stat.table_full,
              want[0],
              want[1],
              want[2],
              want[3]
              ));
      end
      reads_done++;
      read_in_flight = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  task automatic reset_all();
    offer_enable   = 1'b0;
    slots_to_offer = 0;
    read_request   = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      model[t].delete();
    end
    expected_results.delete();
    rst_n = 1'b1;
    @(negedge clk);
    check(init_busy, "init_busy low after reset");
    while (init_busy) begin
      @(negedge clk);
    end
  endtask

  // Queue one read and wait for its answer
  task automatic read_policy(input logic [POLICY_IDX_W-1:0] policy, input bit clear);
    int unsigned start;
    int unsigned waited = 0;
    start = reads_done;
    @(negedge clk);
    read_request_policy = policy;
    read_request_clear = clear;
    read_request = 1'b1;
    while (reads_done == start && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "timeout waiting for a statistics result");
  endtask

  task automatic offer(input int unsigned count, input int unsigned percent, input mix_e kind);
    @(negedge clk);
    mix = kind;
    offer_percent = percent;
    slots_to_offer = count;
    offer_enable = 1'b1;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    while ((slots_to_offer != 0 || pipe.size() != 0 || read_request || read_in_flight) &&
           waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "timeout waiting for traffic to finish");
    offer_enable = 1'b0;
    repeat (10) @(negedge clk);
  endtask

  // Read a spread of policies, some of them with clear
  task automatic read_many(input int unsigned count, input bit random_policies);
    logic [POLICY_IDX_W-1:0] policy;
    for (int unsigned i = 0; i < count; i++) begin
      policy = random_policies ? POLICY_IDX_W'($urandom) :
          pick_policy($urandom_range(NUM_TIERS - 1));
      read_policy(policy, ($urandom_range(3) == 0));
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic full_rate(input string name, input mix_e kind, input int unsigned slots);
    int unsigned holds_before;
    int unsigned reads_before;
    longint unsigned start_cycle;
    $display("stats %s: %0d slots at one per cycle with reads in between", name, slots);
    reset_all();
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      hot_policy[t] = (t == 2) ? 12'h5A3 : 12'h123;
    end
    holds_before = hold_cycles;
    reads_before = reads_done;
    start_cycle  = cycle;
    offer(slots, 100, kind);
    while (slots_to_offer != 0) begin
      if (kind == MIX_HOT) begin
        read_policy(hot_policy[$urandom_range(NUM_TIERS-1)], ($urandom_range(3) == 0));
      end else begin
        read_many(1, 1'b1);
      end
    end
    $display("stats %s: %0d slots in %0d cycles, hold high %0d cycles, %0d reads", name, slots,
             cycle - start_cycle, hold_cycles - holds_before, reads_done - reads_before);
    check(hold_cycles == holds_before, $sformatf(
          "%s: hold high %0d cycles at full rate", name, hold_cycles - holds_before));
    wait_idle();
    read_many(20, 1'b1);
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      read_policy(hot_policy[t], 1'b0);
      read_policy(hot_policy[t] ^ 12'h010, 1'b0);
      read_policy(hot_policy[t] ^ 12'h020, 1'b0);
    end
    check(expected_results.size() == 0, $sformatf("%s: results missing", name));
  endtask

  // Reads meet updates of the same policy in neighbouring slots
  task automatic test_ordered();
    $display("stats ordered: reads see the slots ahead and none behind");
    reset_all();
    for (int unsigned i = 0; i < 200; i++) begin
      offer($urandom_range(6), 100, MIX_FEW);
      repeat ($urandom_range(3)) @(negedge clk);
      read_policy(POLICY_IDX_W'($urandom_range(3) + 16 * $urandom_range(1)), ($urandom_range(1
                  ) == 0));
    end
    wait_idle();
    for (int unsigned p = 0; p < 4; p++) begin
      read_policy(POLICY_IDX_W'(p), 1'b0);
      read_policy(POLICY_IDX_W'(p + 16), 1'b0);
    end
    check(expected_results.size() == 0, "ordered: results missing");
  endtask

  // Distinct policies on one bank outrun it, so hold must rise
  task automatic test_one_bank();
    int unsigned holds_before;
    longint unsigned start_cycle;
    $display("stats one bank: distinct policies on one bank raise hold, nothing lost");
    reset_all();
    holds_before = hold_cycles;
    start_cycle  = cycle;
    offer(4000, 100, MIX_ONE_BANK);
    while (slots_to_offer != 0) begin
      read_many(1, 1'b0);
    end
    wait_idle();
    $display("stats one bank: %0d slots in %0d cycles, hold high %0d cycles", 4000,
             cycle - start_cycle, hold_cycles - holds_before);
    check(hold_cycles != holds_before, "one bank: hold never rose");
    for (int unsigned r = 0; r < 256; r += 17) begin
      read_policy({8'(r), 4'hA}, 1'b0);
    end
    check(expected_results.size() == 0, "one bank: results missing");
  endtask

  // Reset in mid-traffic clears every counter
  task automatic test_reset();
    $display("stats reset: reset in mid-traffic, counters zero after initialization");
    reset_all();
    offer(3000, 100, MIX_FEW);
    repeat (500) @(negedge clk);
    reset_all();
    for (int unsigned p = 0; p < 4; p++) begin
      read_policy(POLICY_IDX_W'(p), 1'b0);
      read_policy(POLICY_IDX_W'(p + 16), 1'b0);
    end
    offer(200, 100, MIX_FEW);
    wait_idle();
    for (int unsigned p = 0; p < 4; p++) begin
      read_policy(POLICY_IDX_W'(p + 16), 1'b1);
      read_policy(POLICY_IDX_W'(p + 16), 1'b0);
      read_policy(POLICY_IDX_W'(p + 32), 1'b0);
    end
    check(expected_results.size() == 0, "reset: results missing");
  endtask

  // Counts past 2^16 in every tier, read and cleared where the low quarter of the sum carries
  task automatic test_large();
    int unsigned holds_before;
    int unsigned carry_before[NUM_COUNTS];
    int unsigned clears_before;
    int unsigned turn = 0;
    int unsigned kind;
    longint unsigned start_cycle;
    bit clear;
    $display("stats large: %0d slots on %0d policies in every tier, counts past 2^16", LARGE_SLOTS,
             LARGE_POLICIES);
    reset_all();
    holds_before  = hold_cycles;
    carry_before  = carry_reads;
    clears_before = carry_clears;
    largest_read  = '0;
    start_cycle   = cycle;
    offer(LARGE_SLOTS, 100, MIX_LARGE);

    // Read the policies in turn. The marked and the denied policy are cleared once they pass the
    // clear level at a read that should carry, and the allowed policy keeps climbing.
    while (slots_to_offer != 0) begin
      kind = turn % LARGE_POLICIES;
      clear = kind != 0 && model_sum(large_policy[kind], kind) >= CLEAR_LEVEL &&
          quarter_carry(large_policy[kind], kind);
      read_policy(large_policy[kind], clear);
      turn++;
    end
    $display("stats large: %0d slots in %0d cycles, hold high %0d cycles, %0d reads", LARGE_SLOTS,
             cycle - start_cycle, hold_cycles - holds_before, turn);
    check(hold_cycles == holds_before, $sformatf(
          "large: hold high %0d cycles at full rate", hold_cycles - holds_before));
    wait_idle();

    // Read, clear and read again with the pipeline quiet
    for (int unsigned k = 0; k < LARGE_POLICIES; k++) begin
      read_policy(large_policy[k], 1'b0);
    end
    for (int unsigned k = 0; k < LARGE_POLICIES; k++) begin
      read_policy(large_policy[k], 1'b1);
    end
    for (int unsigned k = 0; k < LARGE_POLICIES; k++) begin
      read_policy(large_policy[k], 1'b0);
    end

    // Require the carrying reads that this test is for
    $display("stats large: largest sum %0d, %0d carrying clears", largest_read,
             carry_clears - clears_before);
    $display("stats large: carrying reads %0d allowed, %0d marked, %0d denied, %0d table-full",
             carry_reads[0] - carry_before[0], carry_reads[1] - carry_before[1],
             carry_reads[2] - carry_before[2], carry_reads[3] - carry_before[3]);
    for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
      check(carry_reads[i] - carry_before[i] >= LARGE_CARRY_READS, $sformatf(
            "large: only %0d reads of count %0d carry out of bit 15",
            carry_reads[i] - carry_before[i],
            i
            ));
    end
    check(carry_clears != clears_before, "large: no clear carries out of bit 15");
    check(largest_read >= 2 * QUARTER_STEP, $sformatf(
          "large: largest sum %0d is below 2^17", largest_read));
    check(expected_results.size() == 0, "large: results missing");
  endtask

  initial begin
    string test_name;
    rst_n = 1'b0;
    updates.valid = 1'b0;
    updates.op = OP_REQUEST;
    updates.read_policy = '0;
    updates.update_en = '0;
    updates.update = '0;
    resv.accept = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "all";
    end
    repeat (3) @(negedge clk);

    if (test_name == "all" || test_name == "random") full_rate("random", MIX_RANDOM, 25000);
    if (test_name == "all" || test_name == "hot") full_rate("hot", MIX_HOT, 25000);
    if (test_name == "all" || test_name == "ordered") test_ordered();
    if (test_name == "all" || test_name == "one_bank") test_one_bank();
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "all" || test_name == "large") test_large();

    if (passed == 0) begin
      failed++;
      $error("no check ran for test %s", test_name);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "statistics tests failed");
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "timeout");
  end

endmodule
