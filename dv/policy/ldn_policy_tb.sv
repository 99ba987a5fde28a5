// Policy unit testbench

`define LDN_QUOTE(text) `"text`"

module ldn_policy_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
  import ldn_policy_model_pkg::*;

  localparam int unsigned NUM_TIERS = MAX_TIERS;
  localparam int unsigned NOW_DELAY = 2;
  localparam int unsigned INIT_CYCLES = NUM_POLICIES;
  localparam longint unsigned HOUR = 64'd3_600_000_000_000;
  localparam int unsigned HOT_POLICIES = 48;
  localparam int unsigned GATE_REQ_DELAY = 2;
  localparam longint unsigned GATE_HOLD_CYCLES = 4120;
  localparam string PHASES[10] = '{
      "init",
      "due",
      "range",
      "recip",
      "bucket",
      "boundary",
      "steady",
      "gate",
      "rewrite",
      "reset"
  };

  typedef struct {
    longint unsigned ts;
    int              policy[NUM_TIERS];
  } beat_t;

  typedef struct {
    longint unsigned cycle;
    op_e             op;
    longint unsigned ts;
    int              policy[NUM_TIERS];
    tier_expect_t    expected[NUM_TIERS];
    bit              checked;
    bit              gate;
  } slot_rec_t;

  typedef struct {
    bit              read;
    int              policy;
    longint unsigned limit;
    longint unsigned soft_mark;
    longint unsigned window;
    int unsigned     action;
    bit              count_denied;
    ptype_e          ptype;
    longint unsigned burst;
  } command_t;

  // Bucket phase cases
  typedef struct {
    longint unsigned limit;
    longint unsigned window;
    ptype_e          ptype;
    longint unsigned burst;
  } fields_t;
  typedef struct {
    longint unsigned window;
    longint unsigned limit;
    bit              full_rate;
  } rate_case_t;
  typedef struct {
    longint unsigned limit;
    longint unsigned soft_mark;
    longint unsigned window;
    int unsigned     action;
    bit              count_denied;
    ptype_e          ptype;
    longint unsigned burst;
    bit              restart;
  } restart_case_t;
  typedef struct {
    longint unsigned window;
    bit              power_of_two;
  } drain_case_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_busy;

  ldn_pol_if #(.NUM_TIERS(NUM_TIERS)) lookup ();
  ldn_time_if time_base ();
  ldn_reg_if regs ();
  ldn_steal_if steal ();

  ldn_policy #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (lookup),
      .time_base(time_base),
      .regs     (regs),
      .steal    (steal),
      .init_busy(init_busy)
  );

  always #1 clk = ~clk;

  policy_model model = new();

  // Tally
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned lookups_checked = 0;
  int unsigned gate_passes = 0;
  int unsigned policy_writes = 0;
  string test_name;

  // Cycle count and in-flight slots
  longint unsigned cycle = 0;
  slot_rec_t pipe[$];
  longint unsigned now_history[$];

  // Ingress state
  bit beat_valid = 1'b0;
  beat_t beat;
  bit granted = 1'b0;
  bit steal_seen = 1'b0;
  int unsigned grant_wait = 0;
  int unsigned grant_delay_max = 3;
  int unsigned withdrawals = 0;
  bit stream_on = 1'b0;
  int unsigned beat_percent = 100;
  int unsigned control_percent = 0;
  int unsigned late_percent = 0;
  longint unsigned step_min = 0;
  longint unsigned step_max = 200;
  longint unsigned last_ts = 0;
  beat_t script[$];
  bit use_script = 1'b0;
  int hot[$];
  int unsigned hot_percent = 80;
  command_t pending_command;
  bit pending_valid = 1'b0;
  bit pending_applied = 1'b0;
  longint unsigned applied_time = 0;
  model_policy_t applied_policy;
  longint unsigned accepted = 0;
  logic gate_busy_seen = 1'b0;
  longint unsigned all_due_passes = 0;

  // Time gate of the ingress model
  bit gate_hold = 1'b0;
  bit gate_busy_high = 1'b0;
  longint unsigned gate_cycle = 0;
  int unsigned gate_req_wait = 0;
  longint unsigned gate_ts_value = 0;
  longint unsigned gate_now_value = 0;
  int unsigned gate_beats = 0;

  // Staging registers as software sees them
  longint unsigned staged_limit = 0;
  longint unsigned staged_soft = 0;
  longint unsigned staged_window = 0;
  int unsigned staged_action = 0;
  bit staged_denied = 1'b0;
  ptype_e staged_ptype = PTYPE_SLIDING;
  longint unsigned staged_burst = 0;
  int unsigned bucket_lookups = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%0d] %s", cycle, what);
    end
  endfunction

  function automatic int random_policy();
    if (hot.size() != 0 && $urandom_range(99) < hot_percent) begin
      return hot[$urandom_range(hot.size()-1)];
    end
    return $urandom_range(NUM_POLICIES - 1);
  endfunction

  function automatic longint unsigned random_long(input longint unsigned low,
                                                  input longint unsigned high);
    longint unsigned span;
    longint unsigned value;
    span  = high - low + 1;
    value = {$urandom, $urandom};
    return (span == 0) ? value : low + (value % span);
  endfunction

  // Next beat from the script or the stream settings
  function automatic void next_beat();
    if (use_script) begin
      if (script.size() != 0) begin
        beat = script.pop_front();
        beat_valid = 1'b1;
      end
      return;
    end
    if (!stream_on || $urandom_range(99) >= beat_percent) begin
      return;
    end
    last_ts = last_ts + random_long(step_min, step_max);
    beat.ts = last_ts;
    if (late_percent != 0 && $urandom_range(99) < late_percent) begin
      beat.ts = last_ts - random_long(0, 5000 < last_ts ? 5000 : last_ts);
    end
    foreach (beat.policy[t]) begin
      beat.policy[t] = random_policy();
    end
    beat_valid = 1'b1;
  endfunction

  function automatic slot_rec_t make_slot(input op_e op, input longint unsigned t,
                                          input beat_t source);
    slot_rec_t slot;
    slot.cycle = cycle;
    slot.op = op;
    slot.ts = t;
    slot.checked = (op inside {OP_REQUEST, OP_CTR_READ, OP_CTR_CLEAR});
    slot.gate = 1'b0;
    foreach (slot.policy[i]) begin
      slot.policy[i]   = source.policy[i];
      slot.expected[i] = model.lookup(source.policy[i], t);
    end
    return slot;
  endfunction

  // Compare one tier result with the model
  function automatic void check_tier(input slot_rec_t slot, input int t);
    tier_expect_t exp;
    string where;
    exp = slot.expected[t];
    where = $sformatf("slot of cycle %0d tier %0d policy %0d ts %0d", slot.cycle, t, slot.policy[t],
                      slot.ts);
    check(lookup.result_pol[t].rate == exp.pol.rate, $sformatf(
          "%s: rate %0d, expected %0d", where, lookup.result_pol[t].rate, exp.pol.rate));
    check(lookup.result_pol[t].rate_shift == exp.pol.rate_shift, $sformatf(
          "%s: rate shift %0d, expected %0d",
          where,
          lookup.result_pol[t].rate_shift,
          exp.pol.rate_shift
          ));
    check(lookup.result_pol[t].drain_rate == exp.pol.drain_rate, $sformatf(
          "%s: drain rate %0d, expected %0d",
          where,
          lookup.result_pol[t].drain_rate,
          exp.pol.drain_rate
          ));
    if (is_bucket(exp.pol.cfg.ptype)) begin
      bucket_lookups++;
    end
    check(lookup.result_pol[t] == exp.pol, $sformatf(
          "%s: fields %h, expected %h", where, lookup.result_pol[t], exp.pol));
    check(lookup.result_label[t] == exp.label, $sformatf(
          "%s: label %0d, expected %0d", where, lookup.result_label[t], exp.label));
    check(lookup.result_elapsed[t] == exp.elapsed, $sformatf(
          "%s: elapsed %0d, expected %0d", where, lookup.result_elapsed[t], exp.elapsed));
    check(lookup.result_win_start[t] == exp.win_start, $sformatf(
          "%s: start %0d, expected %0d", where, lookup.result_win_start[t], exp.win_start));
    check(lookup.result_expiry[t] == exp.expiry, $sformatf(
          "%s: expiry %0d, expected %0d", where, lookup.result_expiry[t], exp.expiry));
  endfunction

  // Ingress model: stolen slots, time gate, acceptance, lookups and results
  always @(negedge clk) begin
    bit gate_cond;
    bit gnt_now;
    bit accept;
    longint unsigned now_before;
    slot_rec_t slot;
    beat_t control_beat;

    if (!rst_n) begin
      pipe.delete();
      now_history.delete();
      beat_valid = 1'b0;
      granted = 1'b0;
      steal_seen = 1'b0;
      steal.gnt = 1'b0;
      lookup.lookup_valid = 1'b0;
      lookup.lookup_gate = 1'b0;
      lookup.lookup_now = '0;
      time_base.gate_req = 1'b0;
      time_base.gate_ts = '0;
      time_base.gate_now = '0;
      time_base.now = '0;
      gate_hold = 1'b0;
      gate_busy_high = 1'b0;
      gate_req_wait = 0;
    end else begin
      // Results at STAGE_TIER
      if (pipe.size() != 0 && pipe[0].cycle + 64'(STAGE_TIER) == cycle) begin
        slot = pipe.pop_front();
        if (slot.checked) begin
          for (int t = 0; t < NUM_TIERS; t++) begin
            check_tier(slot, t);
          end
          check(lookup.result_now_coarse == policy_model::coarse(slot.ts), $sformatf(
                "slot of cycle %0d: coarse time %0d", slot.cycle, lookup.result_now_coarse));
          lookups_checked++;
        end
      end

      // Lookup at STAGE_POLICY_LOOKUP
      lookup.lookup_valid = 1'b0;
      lookup.lookup_gate  = 1'b0;
      foreach (pipe[i]) begin
        if (pipe[i].cycle + 64'(STAGE_POLICY_LOOKUP) == cycle) begin
          lookup.lookup_valid = 1'b1;
          lookup.lookup_gate = pipe[i].gate;
          lookup.lookup_op = pipe[i].op;
          lookup.lookup_ts = pipe[i].ts;
          for (int t = 0; t < NUM_TIERS; t++) begin
            lookup.lookup_policy[t] = POLICY_IDX_W'(pipe[i].policy[t]);
          end
        end
      end
      if (!lookup.lookup_valid) begin
        lookup.lookup_ts = {$urandom, $urandom};
        for (int t = 0; t < NUM_TIERS; t++) begin
          lookup.lookup_policy[t] = POLICY_IDX_W'($urandom);
        end
      end

      // Send the gate request two cycles after the gate beat, with its time and the now
      // before it, both held until the next gate beat
      time_base.gate_req = 1'b0;
      if (gate_req_wait != 0) begin
        gate_req_wait--;
        if (gate_req_wait == 0) begin
          time_base.gate_req = 1'b1;
          time_base.gate_ts  = gate_ts_value;
          time_base.gate_now = gate_now_value;
          lookup.lookup_now  = gate_now_value;
        end
      end

      // Grant a stolen slot after a random wait, never from a gate beat to the end of its pass
      if (!beat_valid) begin
        next_beat();
      end
      gate_cond = beat_valid && (beat.ts >= time_base.t_done + MS);
      gnt_now   = 1'b0;
      if (!steal.req) begin
        if (granted == 1'b0 && steal_seen) begin
          withdrawals++;
        end
        granted = 1'b0;
        grant_wait = $urandom_range(grant_delay_max);
      end else if (!granted && !gate_hold && !time_base.gate_busy) begin
        if (grant_wait == 0) begin
          gnt_now = 1'b1;
          granted = 1'b1;
          if (pending_valid) begin
            if (!pending_command.read) begin
              model.write(pending_command.policy, pending_command.limit, pending_command.soft_mark,
                          pending_command.window, pending_command.action,
                          pending_command.count_denied, pending_command.ptype,
                          pending_command.burst);
            end
            pending_applied = 1'b1;
            pending_valid   = 1'b0;
            applied_time    = (model.now > time_base.t_done) ? model.now : time_base.t_done;
            applied_policy  = model.policies[pending_command.policy];
          end else begin
            check(1'b0, "stolen slot requested with no command pending");
          end
        end else begin
          grant_wait--;
        end
      end
      steal.gnt = gnt_now;
      steal_seen = steal.req;

      // Accept the beat, a gate beat like any other
      accept = beat_valid && !gate_hold && !init_busy && !steal.req && !gnt_now
          && !time_base.gate_busy;
      if (accept) begin
        now_before = model.now;
        slot = make_slot(OP_REQUEST, model.accept(beat.ts), beat);
        slot.gate = gate_cond;
        pipe.push_back(slot);
        beat_valid = 1'b0;
        accepted++;
        if (gate_cond) begin
          gate_hold = 1'b1;
          gate_busy_high = 1'b0;
          gate_cycle = cycle;
          gate_req_wait = GATE_REQ_DELAY;
          gate_ts_value = slot.ts;
          gate_now_value = now_before;
          gate_beats++;
        end
      end else if (!init_busy && !gnt_now && !gate_hold && !time_base.gate_busy
                   && control_percent != 0
                   && $urandom_range(
              99
          ) < control_percent) begin
        // Control slot at now, or a slot that needs no policy
        foreach (control_beat.policy[t]) begin
          control_beat.policy[t] = random_policy();
        end
        control_beat.ts = model.now;
        slot =
            make_slot(($urandom_range(1) == 1) ? OP_CTR_READ : OP_SCRUB, model.now, control_beat);
        pipe.push_back(slot);
      end

      // now reaches the policy unit NOW_DELAY cycles after acceptance
      now_history.push_back(model.now);
      if (now_history.size() > NOW_DELAY) begin
        time_base.now = now_history.pop_front();
      end

      // End the hold in the first cycle with the pass over, which comes after a fixed time
      if (gate_hold) begin
        if (time_base.gate_busy) begin
          gate_busy_high = 1'b1;
        end else if (gate_busy_high) begin
          gate_hold = 1'b0;
          check(cycle - gate_cycle == GATE_HOLD_CYCLES, $sformatf(
                "gate beat of cycle %0d: pass over after %0d cycles", gate_cycle, cycle - gate_cycle
                ));
          check(time_base.t_done == gate_ts_value, $sformatf(
                "gate beat at %0d: T_done %0d after its pass", gate_ts_value, time_base.t_done));
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    gate_busy_seen <= time_base.gate_busy;
    if (gate_busy_seen && !time_base.gate_busy) begin
      gate_passes++;
    end
  end

  // Register access, one at a time
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    regs.req_valid = 1'b1;
    regs.req_write = write;
    regs.req_addr  = addr;
    regs.req_wdata = wdata;
    regs.req_wstrb = strobe;
    while (!regs.req_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    regs.req_valid = 1'b0;
    while (!regs.rsp_valid) begin
      @(negedge clk);
    end
    rdata = regs.rsp_rdata;
    error = regs.rsp_error;
    @(negedge clk);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata, output bit error);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, 4'hF, unused, error);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, 4'h0, rdata, error);
    check(!error, $sformatf("read of 0x%03h answered an error", addr));
  endtask

  // Stage every field and commit with one command
  task automatic policy_write(
      input int idx, input longint unsigned limit, input longint unsigned soft_mark,
      input longint unsigned window, input int unsigned action, input bit count_denied,
      input ptype_e ptype = PTYPE_SLIDING, input longint unsigned burst = 0);
    bit error;
    bit in_range;
    reg_write(REG_LIMIT, 32'(limit), error);
    reg_write(REG_SOFT, 32'(soft_mark), error);
    reg_write(REG_WINDOW_LO, window[31:0], error);
    reg_write(REG_WINDOW_HI, window[63:32], error);
    reg_write(REG_FLAGS,
              (32'(ptype) << FLAG_TYPE_LSB) | (32'(count_denied) << FLAG_DENIED_BIT) | 32'(action),
              error);
    reg_write(REG_BURST, 32'(burst), error);
    staged_limit = limit & 64'hFF_FFFF;
    staged_soft = soft_mark & 64'hFF_FFFF;
    staged_window = window & ((64'd1 << WINDOW_W) - 1);
    staged_action = action;
    staged_denied = count_denied;
    staged_ptype = ptype;
    staged_burst = burst & 64'hFF_FFFF;
    in_range = write_valid(staged_window, staged_limit, staged_ptype, staged_burst);
    pending_command = '{
        read: 1'b0,
        policy: idx,
        limit: staged_limit,
        soft_mark: staged_soft,
        window: staged_window,
        action: action,
        count_denied: count_denied,
        ptype: staged_ptype,
        burst: staged_burst
    };
    pending_applied = 1'b0;
    pending_valid = in_range;
    reg_write(REG_CMD, 32'(idx), error);
    check(error == !in_range, $sformatf(
          "policy %0d W %0d limit %0d type %0d B %0d: error %0d",
          idx,
          window,
          staged_limit,
          staged_ptype,
          staged_burst,
          error
          ));
    if (in_range) begin
      check(pending_applied, $sformatf("policy %0d: write answered before its stolen slot", idx));
      policy_writes++;
    end
    pending_valid = 1'b0;
  endtask

  // Read a policy back and compare every register with the model
  task automatic policy_check(input int idx);
    bit error;
    logic [31:0] value;
    logic [31:0] label_word;
    logic [63:0] start;
    logic [RECIP_W-1:0] recip;
    logic [NORM_SHIFT_W-1:0] shift;
    model_policy_t expected;
    longint unsigned ref_time;

    pending_command = '{read: 1'b1, policy: idx, ptype: PTYPE_SLIDING, default: 0};
    pending_applied = 1'b0;
    pending_valid   = 1'b1;
    reg_write(REG_CMD, (32'd1 << CMD_READ_BIT) | 32'(idx), error);
    check(!error && pending_applied, $sformatf("policy %0d: read command failed", idx));
    pending_valid = 1'b0;

    expected = model.policies[idx];
    reciprocal(expected.window, recip, shift);
    reg_read(REG_LIMIT, value);
    check(value == 32'(expected.limit), $sformatf("policy %0d: limit %0d", idx, value));
    reg_read(REG_SOFT, value);
    check(value == 32'(expected.soft_mark), $sformatf("policy %0d: soft mark %0d", idx, value));
    reg_read(REG_WINDOW_LO, value);
    check(value == expected.window[31:0], $sformatf("policy %0d: window low %0d", idx, value));
    reg_read(REG_WINDOW_HI, value);
    check(value == expected.window[63:32], $sformatf("policy %0d: window high %0d", idx, value));
    reg_read(REG_FLAGS, value);
    check(
        value == ((32'(expected.ptype) << FLAG_TYPE_LSB)
                    | (32'(expected.count_denied) << FLAG_DENIED_BIT) | 32'(expected.action)),
        $sformatf("policy %0d: flags %h", idx, value));
    reg_read(REG_BURST, value);
    check(value == 32'(expected.burst), $sformatf("policy %0d: burst %0d", idx, value));
    reg_read(REG_RECIP, value);
    check(value == recip, $sformatf("policy %0d: reciprocal %0d, expected %0d", idx, value, recip));
    reg_read(REG_LABEL, label_word);
    reg_read(REG_START_LO, start[31:0]);
    reg_read(REG_START_HI, start[63:32]);
    ref_time = applied_time;
    expected = applied_policy;
    check(policy_model::on_grid(expected, 64'(label_word), start, ref_time), $sformatf(
          "policy %0d: anchor label %0d start %0d, model label %0d start %0d W %0d now %0d",
          idx,
          label_word,
          start,
          expected.label,
          expected.start,
          expected.window,
          ref_time
          ));
    staged_limit  = expected.limit;
    staged_soft   = expected.soft_mark;
    staged_window = expected.window;
    staged_action = expected.action;
    staged_denied = expected.count_denied;
    staged_ptype  = expected.ptype;
    staged_burst  = expected.burst;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_init();
    while (init_busy) begin
      @(negedge clk);
    end
  endtask

  // Wait until every scripted beat is accepted and its slot has left
  task automatic drain_script();
    while (script.size() != 0 || beat_valid) begin
      @(negedge clk);
    end
    wait_cycles(STAGE_TIER + 2);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    regs.req_valid = 1'b0;
    wait_cycles(cycles);
    model.reset();
    last_ts = 0;
    script.delete();
    staged_limit = 0;
    staged_soft = 0;
    staged_window = 0;
    staged_action = 0;
    staged_denied = 0;
    staged_ptype = PTYPE_SLIDING;
    staged_burst = 0;
    rst_n = 1'b1;
  endtask

  // Initialization pass length and reset values
  task automatic test_init();
    int unsigned busy_cycles;
    int corners[$] = '{0, 1, 2, 2047, 2048, 4094, 4095};
    longint unsigned first_times[$] = '{0, 1, 500_000, 999_999};
    busy_cycles = 0;
    while (init_busy) begin
      busy_cycles++;
      @(negedge clk);
    end
    $display("init: pass took %0d cycles", busy_cycles);
    check(busy_cycles == INIT_CYCLES, $sformatf("init pass took %0d cycles", busy_cycles));
    foreach (corners[i]) begin
      policy_check(corners[i]);
    end
    repeat (8) policy_check($urandom_range(NUM_POLICIES - 1));
    $display("init: reset values read back");

    // Lookups of reset policies, first steps of time
    foreach (first_times[i]) begin
      beat_t b;
      b.ts = first_times[i];
      foreach (b.policy[t]) b.policy[t] = $urandom_range(NUM_POLICIES - 1);
      script.push_back(b);
    end
    use_script = 1'b1;
    drain_script();
    use_script = 1'b0;
    $display("init: %0d lookups checked", lookups_checked);
  endtask

  // Reciprocal and shift for the limits, powers of two and random W
  task automatic test_recip();
    longint unsigned windows[$];
    logic [RECIP_W-1:0] recip;
    logic [NORM_SHIFT_W-1:0] shift;
    longint unsigned approx;
    int idx;

    windows.push_back(MS);
    windows.push_back(HOUR);
    windows.push_back(MS + 1);
    windows.push_back(HOUR - 1);
    for (int p = 20; p <= 41; p++) begin
      windows.push_back(64'd1 << p);
      windows.push_back((64'd1 << p) - 1);
      windows.push_back((64'd1 << p) + 1);
    end
    repeat (40) begin
      int unsigned p;
      p = $urandom_range(41, 20);
      windows.push_back(random_long(64'd1 << (p - 1), (64'd1 << p) - 1));
    end

    // Cross-check the integer reference against real arithmetic
    foreach (windows[i]) begin
      if (windows[i] >= MS && windows[i] <= HOUR) begin
        reciprocal(windows[i], recip, shift);
        approx = reciprocal_real(windows[i]);
        check(
            recip >= 32'h8000_0000 && (approx == 64'(recip) || approx + 1 == 64'(recip)
              || approx == 64'(recip) + 1),
            $sformatf("reference R %0d for W %0d", recip, windows[i]));
      end
    end

    stream_on = 1'b1;
    beat_percent = 50;
    step_max = 100;
    foreach (windows[i]) begin
      if (windows[i] < MS || windows[i] > HOUR) begin
        continue;
      end
      idx = $urandom_range(NUM_POLICIES - 1);
      hot.push_back(idx);
      policy_write(idx, 64'($urandom_range(32'hFF_FFFF)), 64'($urandom_range(32'hFF_FFFF)),
                   windows[i], $urandom_range(3), 1'($urandom));
      policy_check(idx);
      if (i % 20 == 19) begin
        $display("recip: %0d of %0d windows written", i + 1, windows.size());
      end
    end
    wait_cycles(2000);
    stream_on = 1'b0;
    wait_cycles(STAGE_TIER + 2);
    $display("recip: %0d windows, %0d lookups checked", windows.size(), lookups_checked);
  endtask

  // Lookups of one policy in every tier at about now, so the unit's fields are compared
  task automatic lookup_policy(input int idx);
    beat_t b;
    b.ts = model.now + random_long(1, 1000);
    foreach (b.policy[t]) b.policy[t] = idx;
    script.push_back(b);
    use_script = 1'b1;
    drain_script();
    use_script = 1'b0;
    last_ts = model.now;
  endtask

  // Bucket fields, refused writes, the rate and the restart rule
  task automatic test_bucket();
    fields_t refused[$] = '{
        '{1000, 10 * MS, PTYPE_RSVD, 100},
        '{1000, 10 * MS, PTYPE_RSVD, 0},
        '{1000, MS - 1, PTYPE_RSVD, 100},
        '{1000, 10 * MS, PTYPE_TOKEN, 0},
        '{1000, 10 * MS, PTYPE_TOKEN, 1001},
        '{1000, 10 * MS, PTYPE_GCRA, 0},
        '{1000, 10 * MS, PTYPE_GCRA, 1001},
        '{0, 10 * MS, PTYPE_TOKEN, 0},
        '{0, 10 * MS, PTYPE_GCRA, 1},
        '{64'hFF_FFFF, 10 * MS, PTYPE_GCRA, 64'h100_0000},
        '{1000, HOUR + 1, PTYPE_TOKEN, 100},
        '{1000, MS - 1, PTYPE_GCRA, 100}
    };
    fields_t accepted[$] = '{
        '{1000, 10 * MS, PTYPE_TOKEN, 1000},
        '{1000, 10 * MS, PTYPE_GCRA, 1},
        '{64'hFF_FFFF, MS, PTYPE_TOKEN, 64'hFF_FFFF},
        '{5, 10 * MS, PTYPE_SLIDING, 64'hFF_FFFF},
        '{5, 10 * MS, PTYPE_SLIDING, 0},
        '{1, HOUR, PTYPE_GCRA, 1}
    };
    rate_case_t rates[$] = '{
        '{MS, 1, 0},
        '{HOUR, 1, 0},
        '{MS, 64'hFF_FFFF, 0},
        '{HOUR, 64'hFF_FFFF, 0},
        '{HOUR - 1, 64'hFF_FFFF, 0},
        '{MS + 1, 64'hFF_FFFE, 0},
        '{64'd1 << 20, 64'd1 << 10, 0},
        '{64'd1 << 20, 1, 0},
        '{64'd1 << 20, 64'd1 << 23, 0},
        '{64'd1 << 41, 1, 0},
        '{64'd1 << 41, 64'd1 << 23, 0},
        '{(64'd1 << 20) - 1, (64'd1 << 23) + 1, 0},
        '{(64'd1 << 33) - 1, 1, 1},
        '{(64'd1 << 33) - 1, 64'd1 << 12, 1},
        '{(64'd1 << 34) - 1, 4, 1},
        '{(64'd1 << 40) - 1, 32, 1},
        '{(64'd1 << 41) - 1, 64'd1 << 23, 1},
        '{(64'd1 << 32) - 1, 1, 0},
        '{3 * MS, 7, 0},
        '{HOUR, 1000, 0}
    };
    restart_case_t restarts[$] = '{
        '{200, 10, 10 * MS, 0, 0, PTYPE_SLIDING, 0, 0},
        '{200, 10, 10 * MS, 0, 0, PTYPE_SLIDING, 50, 0},
        '{200, 10, 10 * MS, 0, 0, PTYPE_TOKEN, 50, 1},
        '{200, 90, 10 * MS, 2, 1, PTYPE_TOKEN, 50, 0},
        '{300, 90, 10 * MS, 2, 1, PTYPE_TOKEN, 50, 1},
        '{300, 90, 10 * MS, 2, 1, PTYPE_TOKEN, 60, 1},
        '{300, 90, 10 * MS, 2, 1, PTYPE_GCRA, 60, 1},
        '{300, 90, 10 * MS, 2, 1, PTYPE_GCRA, 60, 0},
        '{300, 90, 20 * MS, 2, 1, PTYPE_GCRA, 60, 1},
        '{300, 90, 20 * MS, 2, 1, PTYPE_GCRA, 301, 0},
        '{400, 90, 20 * MS, 2, 1, PTYPE_GCRA, 60, 1},
        '{400, 5, 20 * MS, 0, 0, PTYPE_SLIDING, 60, 1},
        '{100, 5, 20 * MS, 0, 0, PTYPE_SLIDING, 7, 0},
        '{100, 5, 30 * MS, 0, 0, PTYPE_SLIDING, 7, 1}
    };
    int idx;
    bit error;
    logic [31:0] value;
    logic [RATE_W-1:0] rate;
    logic [RATE_SHIFT_W-1:0] rate_shift;
    longint unsigned label;
    longint unsigned start;
    int unsigned restarts_before;
    int unsigned lookups_before;
    real exact;
    int z;
    drain_case_t drains[$] = '{'{MS, 0}, '{HOUR, 0}, '{MS + 1, 0}, '{HOUR - 1, 0}};
    ptype_e drain_types[2] = '{PTYPE_TOKEN, PTYPE_GCRA};
    logic [DRAIN_RATE_W-1:0] drain;
    int unsigned drain_writes;
    longint unsigned scale;

    // Refused writes leave the policy as it was
    idx = 400;
    policy_write(idx, 1000, 800, 10 * MS, 1, 1, PTYPE_TOKEN, 100);
    policy_check(idx);
    foreach (refused[i]) begin
      policy_write(idx, refused[i].limit, 3, refused[i].window, 2, 0, refused[i].ptype,
                   refused[i].burst);
      policy_check(idx);
    end
    $display("bucket: %0d refused writes", refused.size());

    // Edges that are accepted, and a sliding window that ignores B
    foreach (accepted[i]) begin
      policy_write(410 + i, accepted[i].limit, 3, accepted[i].window, 0, 1, accepted[i].ptype,
                   accepted[i].burst);
      policy_check(410 + i);
      lookup_policy(410 + i);
    end
    $display("bucket: %0d accepted edge writes", accepted.size());

    // Type bits follow their own byte strobe, B keeps 24 bits
    reg_write(REG_FLAGS, 32'h0000_FFFF, error);
    reg_read(REG_FLAGS, value);
    check(value == 32'h0000_0313, $sformatf("flags %h after writing ones", value));
    reg_access(1'b1, REG_FLAGS, 32'h0000_0110, 4'b0001, value, error);
    reg_read(REG_FLAGS, value);
    check(value == 32'h0000_0310, $sformatf("flags %h after a low byte write", value));
    reg_access(1'b1, REG_FLAGS, 32'h0000_0203, 4'b0010, value, error);
    reg_read(REG_FLAGS, value);
    check(value == 32'h0000_0210, $sformatf("flags %h after a type byte write", value));
    reg_write(REG_BURST, 32'hFFFF_FFFF, error);
    check(!error, "write to POL_BURST answered an error");
    reg_read(REG_BURST, value);
    check(value == 32'h00FF_FFFF, $sformatf("burst %h after writing ones", value));
    reg_access(1'b1, REG_BURST, 32'h0000_1200, 4'b0010, value, error);
    reg_read(REG_BURST, value);
    check(value == 32'h00FF_12FF, $sformatf("strobed burst %h", value));

    // Rate corners against the exact value and real arithmetic
    for (int i = 0; i < 20; i++) begin
      longint unsigned window;
      window = random_long(MS, HOUR);
      rates.push_back(rate_case_t'{window, random_long(1, 64'hFF_FFFF), 0});
    end
    lookups_before = bucket_lookups;
    foreach (rates[i]) begin
      idx = 500 + i;
      bucket_rate(rates[i].window, rates[i].limit, rate, rate_shift);
      z = int'(rate_shift) - 10;
      exact = real'(rates[i].window) * (2.0 ** z) / real'(rates[i].limit);
      check(real'(rate) >= exact - 1.0e-4 && real'(rate) < exact + 1.0001, $sformatf(
            "reference T %0d for W %0d limit %0d, real %f",
            rate,
            rates[i].window,
            rates[i].limit,
            exact
            ));
      check(!rates[i].full_rate || rate == (33'd1 << 32), $sformatf(
            "W %0d limit %0d: T %0d, expected 2^32", rates[i].window, rates[i].limit, rate));
      policy_write(idx, rates[i].limit, 0, rates[i].window, 0, 0,
                   (i % 2 == 0) ? PTYPE_TOKEN : PTYPE_GCRA, random_long(1, rates[i].limit));
      policy_check(idx);
      lookup_policy(idx);
      if (i % 10 == 9) begin
        $display("bucket: %0d of %0d rates written, last T %0d shift %0d", i + 1, rates.size(),
                 rate, rate_shift);
      end
    end
    check(bucket_lookups >= lookups_before + NUM_TIERS * rates.size(), $sformatf(
          "only %0d bucket lookups for %0d rates", bucket_lookups - lookups_before, rates.size()));

    // Drain rate corners of both bucket types, then the same policy as a sliding window
    for (int k = 20; k <= 41; k += 3) begin
      drains.push_back(drain_case_t'{64'd1 << k, 1});
      drains.push_back(drain_case_t'{(64'd1 << k) - 1, 0});
    end
    drains.push_back(drain_case_t'{(64'd1 << 41) + 1, 0});
    repeat (6) drains.push_back(drain_case_t'{random_long(MS, HOUR), 0});
    lookups_before = bucket_lookups;
    drain_writes   = 0;
    foreach (drains[i]) begin
      longint unsigned limits[3];
      limits = '{1, 64'hFF_FFFF, random_long(2, 64'hFF_FFFE)};
      idx = 800 + i;
      foreach (limits[j]) begin
        foreach (drain_types[m]) begin
          drain = drain_rate(drains[i].window, limits[j], drain_types[m]);
          scale = (drain_types[m] == PTYPE_GCRA) ? 64'd2048 : 64'd2;
          exact = drain_rate_real(drains[i].window, limits[j], drain_types[m]);
          check(real'(drain) > exact - 1.0001 && real'(drain) <= exact + 1.0e-4, $sformatf(
                "reference drain rate %0d for W %0d limit %0d type %0d, real %f",
                drain,
                drains[i].window,
                limits[j],
                drain_types[m],
                exact
                ));
          check(!drains[i].power_of_two || 64'(drain) == limits[j] * scale, $sformatf(
                "W %0d limit %0d type %0d: drain rate %0d, expected %0d",
                drains[i].window,
                limits[j],
                drain_types[m],
                drain,
                limits[j] * scale
                ));
          policy_write(idx, limits[j], 0, drains[i].window, 0, 0, drain_types[m], limits[j]);
          lookup_policy(idx);
          drain_writes++;
        end
      end
      policy_write(idx, limits[2], 0, drains[i].window, 0, 0, PTYPE_SLIDING, 0);
      lookup_policy(idx);
      if (i % 10 == 9) begin
        $display("bucket: %0d of %0d drain windows written, last drain rate %0d", i + 1,
                 drains.size(), drain);
      end
    end
    check(
        bucket_lookups >= lookups_before + NUM_TIERS * drain_writes, $sformatf(
        "only %0d bucket lookups for %0d drain rates", bucket_lookups - lookups_before, drain_writes
        ));

    // Restart rule, one field at a time in a quiet moment
    idx = 600;
    policy_write(idx, 100, 5, 10 * MS, 0, 0, PTYPE_SLIDING, 0);
    foreach (restarts[i]) begin
      lookup_policy(idx);
      wait_cycles($urandom_range(50));
      model.window_of(idx, model.now, label, start);
      restarts_before = model.write_restarts;
      policy_write(idx, restarts[i].limit, restarts[i].soft_mark, restarts[i].window,
                   restarts[i].action, restarts[i].count_denied, restarts[i].ptype,
                   restarts[i].burst);
      check(model.write_restarts - restarts_before == 32'(restarts[i].restart), $sformatf(
            "restart case %0d: the model restarted %0d times",
            i,
            model.write_restarts - restarts_before
            ));
      policy_check(idx);
      reg_read(REG_LABEL, value);
      if (restarts[i].restart) begin
        check(value == 32'((label + 3) % LABEL_MOD), $sformatf(
              "restart case %0d: label %0d, expected %0d", i, value, (label + 3) % LABEL_MOD));
        reg_read(REG_START_LO, value);
        check(value == 32'(model.now), $sformatf(
              "restart case %0d: start %0d, expected now %0d", i, value, model.now));
      end
      lookup_policy(idx);
    end
    $display("bucket: %0d restart cases, %0d write restarts", restarts.size(),
             model.write_restarts);

    // Bucket rewrites under full-rate lookups and control slots
    idx = 700;
    policy_write(idx, 10, 5, 2 * MS, 0, 0, PTYPE_TOKEN, 10);
    hot.delete();
    hot.push_back(idx);
    hot.push_back(idx + 1);
    hot_percent = 60;
    last_ts = model.now;
    stream_on = 1'b1;
    beat_percent = 100;
    step_min = 0;
    step_max = 200;
    control_percent = 20;
    restarts_before = model.write_restarts;
    for (int i = 0; i < 40; i++) begin
      longint unsigned limit;
      longint unsigned burst;
      limit = (i % 4 == 0) ? 10 : 64'($urandom_range(1000));
      burst = (i % 5 == 4) ? limit + 1 : random_long(1, (limit == 0) ? 1 : limit);
      if (i % 6 == 5) burst = limit;
      policy_write(idx + (i % 2), limit, 64'($urandom_range(1000)), (i % 3 == 2) ? random_long(
                   MS, 6 * MS) : 2 * MS, $urandom_range(3), 1'($urandom), ptype_e'($urandom_range(2
                   )), burst);
      wait_cycles($urandom_range(40));
      if (i % 10 == 9) begin
        $display("bucket: %0d writes under traffic, %0d restarts, %0d lookups", i + 1,
                 model.write_restarts - restarts_before, lookups_checked);
      end
    end
    control_percent = 0;
    stream_on = 1'b0;
    wait_cycles(STAGE_TIER + 2);
    policy_check(idx);
    policy_check(idx + 1);
    $display("bucket: %0d bucket lookups checked", bucket_lookups);
  endtask

  // Out-of-range W answers an error and writes nothing
  task automatic test_range();
    longint unsigned bad[$] = '{
        0,
        1,
        MS - 1,
        HOUR + 1,
        (64'd1 << WINDOW_W) - 1,
        (64'd7 << 39),
        64'd1 << WINDOW_W
    };
    int idx;
    bit error;
    logic [31:0] value;

    idx = 77;
    policy_write(idx, 1000, 900, 5 * MS, 2, 1);
    foreach (bad[i]) begin
      policy_write(idx, 5, 5, bad[i], 0, 0);
      policy_check(idx);
    end

    // Unmapped offsets and writes to read-only registers
    reg_write(12'h02C, 32'h1, error);
    check(error, "write to an unmapped offset answered OKAY");
    reg_access(1'b0, 12'h800, '0, 4'h0, value, error);
    check(error, "read of an unmapped offset answered OKAY");
    reg_write(REG_RECIP, 32'h1234, error);
    check(!error, "write to POL_RECIP answered an error");
    reg_read(REG_CMD, value);
    check(value == 0, "POL_CMD read back non-zero");

    // Byte strobes on a staging register
    reg_write(REG_LIMIT, 32'h00AA_BBCC, error);
    reg_access(1'b1, REG_LIMIT, 32'h0011_2233, 4'b0010, value, error);
    reg_read(REG_LIMIT, value);
    check(value == 32'h00AA_22CC, $sformatf("strobed limit %h", value));
    $display("range: %0d out-of-range windows refused", bad.size());
  endtask

  // Timestamps on a boundary, one below, and late
  task automatic test_boundary();
    int idx[$];
    longint unsigned windows[$] = '{MS, 3 * MS / 2, 64'd1 << 20, MS + 1, 3 * MS, 7 * MS + 3};
    longint unsigned times[$];
    longint unsigned label;
    longint unsigned start;

    foreach (windows[i]) begin
      idx.push_back(100 + i);
      policy_write(100 + i, 10, 10, windows[i], 0, 0);
    end
    hot = idx;

    // Boundaries of each policy after now, and one below each
    foreach (idx[i]) begin
      model.window_of(idx[i], model.now, label, start);
      for (int k = 1; k <= 3; k++) begin
        times.push_back(start + k * windows[i] - 1);
        times.push_back(start + k * windows[i]);
        times.push_back(start + k * windows[i] + 1);
      end
    end
    times.sort();
    foreach (times[i]) begin
      beat_t b;
      b.ts = times[i];
      foreach (b.policy[t]) b.policy[t] = idx[$urandom_range(idx.size()-1)];
      script.push_back(b);

      // A late timestamp after each boundary is counted at now
      if (i % 3 == 1) begin
        b.ts = times[i] - 10;
        script.push_back(b);
      end
    end
    use_script = 1'b1;
    drain_script();
    use_script = 1'b0;
    $display("boundary: %0d timestamps, %0d gate passes, %0d lookups checked", times.size(),
             gate_passes, lookups_checked);
  endtask

  // Every policy crosses the same boundaries under full-rate lookups
  task automatic test_due();
    int unsigned sharing;
    int unsigned rows_written;
    int unsigned most_rows;
    longint unsigned last_done;
    sharing = 0;
    foreach (model.policies[i]) begin
      if (model.policies[i].window == MS
          && model.policies[i].start == model.policies[0].start) begin
        sharing++;
      end
    end
    $display("due: %0d policies share one window grid", sharing);
    last_ts = model.now;
    stream_on = 1'b1;
    beat_percent = 100;
    step_min = 0;
    step_max = 200;
    most_rows = 0;
    rows_written = 0;
    fork
      wait_cycles(40_000);
      // Count sweeper row writes between reference time updates
      forever begin
        last_done = time_base.t_done;
        @(negedge clk);
        if (u_dut.anchor_we[0]) begin
          rows_written++;
        end
        if (time_base.t_done != last_done) begin
          most_rows = (rows_written > most_rows) ? rows_written : most_rows;
          rows_written = 0;
        end
      end
    join_any
    disable fork;
    stream_on = 1'b0;
    wait_cycles(STAGE_TIER + 2);
    $display("due: time %0d ns, most rows advanced in one pass %0d, %0d lookups", model.now,
             most_rows, lookups_checked);
    check(sharing == NUM_POLICIES && most_rows == ANCHOR_ROWS, $sformatf(
          "due: %0d policies share the grid, %0d rows advanced in one pass", sharing, most_rows));
  endtask

  // Long full-rate run across many boundaries
  task automatic test_steady(input int unsigned cycles);
    longint unsigned windows  [$] = '{MS, MS + 7, 5 * MS / 4, 64'd1 << 20, 2 * MS, 3 * MS + 1};
    longint unsigned start_ts;
    for (int i = 0; i < HOT_POLICIES; i++) begin
      policy_write(200 + i, 64'($urandom_range(1000)), 64'($urandom_range(1000)),
                   windows[i%windows.size()], 0, 0);
      hot.push_back(200 + i);
    end
    start_ts = model.now;
    last_ts = model.now;
    stream_on = 1'b1;
    beat_percent = 100;
    step_min = 0;
    step_max = 200;
    late_percent = 3;
    control_percent = 0;
    for (int unsigned c = 0; c < cycles; c += 10_000) begin
      wait_cycles(10_000);
      $display("steady: %0d cycles, time %0d ns, %0d lookups, %0d gate passes", c + 10_000,
               model.now - start_ts, lookups_checked, gate_passes);
    end
    stream_on = 1'b0;
    wait_cycles(STAGE_TIER + 2);
  endtask

  // Gate beats one, two, three, four and many windows ahead, each tier on its own W. The
  // model applies the restart rule and whole windows by division, apart from the lookup.
  task automatic test_gate();
    longint unsigned windows[$] = '{MS, 2 * MS, 3 * MS, 5 * MS / 2, 4 * MS, 10 * MS, HOUR};
    longint unsigned offsets[$] = '{
        MS + 5,
        2 * MS - 1,
        2 * MS + 5,
        3 * MS + 5,
        4 * MS - 1,
        4 * MS,
        4 * MS + 1,
        5 * MS,
        7 * MS,
        8 * MS + 7,
        12 * MS,
        1000 * MS,
        HOUR,
        10 * HOUR
    };
    longint unsigned label;
    longint unsigned start;
    longint unsigned boundary;
    longint unsigned limit;
    int unsigned restarts_before;
    int unsigned gates_before;
    beat_t b;

    foreach (windows[i]) begin
      policy_write(300 + i, 100, 50, windows[i], 0, 0);
      hot.push_back(300 + i);
    end
    hot_percent = 90;
    foreach (offsets[j]) begin
      // Run up to just below the next boundary of policy 300, then let T_done catch up
      model.window_of(300, model.now, label, start);
      boundary = start + MS;
      last_ts = model.now;
      stream_on = 1'b1;
      beat_percent = 100;
      step_min = 0;
      step_max = 200;
      late_percent = 0;
      while (model.now + 300_000 < boundary) begin
        @(negedge clk);
      end
      stream_on = 1'b0;
      wait_cycles(2 * NUM_POLICIES + 100);

      // Cross the boundary, so now is one window past most anchors, and jump at once
      foreach (b.policy[t]) b.policy[t] = random_policy();
      b.ts = boundary + 50;
      script.push_back(b);
      foreach (b.policy[t]) b.policy[t] = 300 + (j + 2 * t) % windows.size();
      b.ts = boundary + offsets[j];
      script.push_back(b);
      b.ts = b.ts + 10;
      script.push_back(b);
      restarts_before = model.restarts;
      use_script = 1'b1;
      drain_script();
      use_script = 1'b0;
      last_ts = model.now;
      $display("gate: jump to %0d ns past the boundary, %0d policies restarted, %0d gate passes",
               offsets[j], model.restarts - restarts_before, gate_passes);

      // Traffic after each jump
      stream_on = 1'b1;
      wait_cycles(2000);
      stream_on = 1'b0;
      wait_cycles(STAGE_TIER + 2);
    end
    foreach (windows[i]) begin
      policy_check(300 + i);
    end

    // One nanosecond below the gate limit, then exactly on it
    wait_cycles(2 * NUM_POLICIES + 100);
    limit = time_base.t_done + MS;
    foreach (b.policy[t]) b.policy[t] = 300 + t;
    b.ts = limit - 1;
    script.push_back(b);
    gates_before = gate_beats;
    use_script   = 1'b1;
    drain_script();
    check(gate_beats == gates_before, "beat one below the gate limit held the port");
    wait_cycles(2 * NUM_POLICIES + 100);
    limit = time_base.t_done + MS;
    b.ts  = limit;
    script.push_back(b);
    drain_script();
    use_script = 1'b0;
    check(gate_beats == gates_before + 1, "beat on the gate limit did not hold the port");
    wait_cycles(GATE_HOLD_CYCLES);
    check(time_base.t_done == limit, $sformatf(
          "T_done %0d after the gate beat at %0d", time_base.t_done, limit));
    last_ts = model.now;
    $display("gate: %0d gate beats, lookups checked against the model", gate_beats);
  endtask

  // Policy rewritten while its lookups are in flight
  task automatic test_rewrite();
    int idx;
    longint unsigned label;
    longint unsigned start;
    logic [31:0] value;
    idx = 1234;
    policy_write(idx, 10, 5, 2 * MS, 0, 0);
    hot.delete();
    hot.push_back(idx);
    hot_percent = 60;
    stream_on = 1'b1;
    beat_percent = 100;
    step_min = 0;
    step_max = 200;
    control_percent = 20;
    wait_cycles(500);
    for (int i = 0; i < 40; i++) begin
      longint unsigned window;
      window = (i % 3 == 0) ? 2 * MS : (i % 3 == 1) ? 2 * MS : random_long(MS, 6 * MS);
      policy_write(idx, 64'($urandom_range(1000)), 64'($urandom_range(1000)), window,
                   $urandom_range(3), 1'($urandom));
      wait_cycles($urandom_range(40));
      if (i % 10 == 9) begin
        $display("rewrite: %0d writes under traffic, %0d lookups", i + 1, lookups_checked);
      end
    end
    control_percent = 0;
    stream_on = 1'b0;
    wait_cycles(STAGE_TIER + 2);

    // A W change just after now crosses a boundary counts from the window of now
    for (int i = 0; i < 6; i++) begin
      beat_t b;
      idx = 1500 + 97 * i;
      policy_write(idx, 10, 10, 2 * MS, 0, 0);
      model.window_of(idx, model.now, label, start);
      if (start + 2 * MS > model.now + 300_000) begin
        b.ts = start + 2 * MS - 300_000;
        foreach (b.policy[t]) b.policy[t] = idx;
        script.push_back(b);
        use_script = 1'b1;
        drain_script();
      end
      wait_cycles(2 * NUM_POLICIES + 100);
      b.ts = start + 2 * MS + 10;
      foreach (b.policy[t]) b.policy[t] = idx;
      script.push_back(b);
      use_script = 1'b1;
      drain_script();
      use_script = 1'b0;
      policy_write(idx, 10, 10, 3 * MS, 0, 0);
      policy_check(idx);
      reg_read(REG_LABEL, value);
      check(value == 32'(model.policies[idx].label), $sformatf(
            "policy %0d: label %0d after a restart, expected %0d",
            idx,
            value,
            model.policies[idx].label
            ));
    end
    last_ts = model.now;
    $display("rewrite: W changes one window past the anchor checked");

    // A gate beat lands just before a command asks for its slot, so the command steps back or
    // withdraws its request and starts over after the pass
    for (int i = 0; i < 8; i++) begin
      beat_t b;
      idx = 2500 + i;
      fork
        if (i % 4 == 3) begin
          policy_check(idx);
        end else begin
          policy_write(idx, 20, 10, (i % 2 == 0) ? 3 * MS : MS, 0, 0);
        end
        begin
          if (i % 4 == 3) begin
            while (!(regs.req_valid && regs.req_ready && regs.req_addr == REG_CMD)) begin
              @(negedge clk);
            end
          end else begin
            while (!u_dut.cmd_table_read) @(negedge clk);
          end
          @(posedge clk);
          repeat (i % 3) @(posedge clk);
          b.ts = model.now + 2 * MS + random_long(0, 5 * MS);
          foreach (b.policy[t]) b.policy[t] = idx;
          script.push_back(b);
          use_script = 1'b1;
          drain_script();
          use_script = 1'b0;
        end
      join
      policy_check(idx);
      $display("rewrite: command %0d met a gate pass, %0d withdrawn requests", i, withdrawals);
    end
    check(withdrawals != 0, "no slot request was withdrawn for a gate pass");
    last_ts = model.now;

    // A W change in a quiet moment restarts exactly at now
    idx = 1234;
    model.window_of(idx, model.now, label, start);
    policy_write(idx, 1, 1, model.policies[idx].window + 1000, 0, 0);
    policy_check(idx);
    reg_read(REG_LABEL, value);
    check(value == 32'((label + 3) % LABEL_MOD), $sformatf("restart label %0d", value));
    check(model.policies[idx].start == model.now, "model restart start");
    reg_read(REG_START_LO, value);
    check(value == 32'(model.now), $sformatf("restart start %0d, now %0d", value, model.now));
  endtask

  // Reset in mid-pass, an access in the first cycle after it
  task automatic test_reset();
    bit error;
    logic [31:0] value;
    int unsigned busy_cycles;

    for (int round = 0; round < 3; round++) begin
      stream_on = 1'b1;
      beat_percent = 100;
      step_max = 300;
      control_percent = 5;
      wait_cycles($urandom_range(9000, 500));
      if (round == 2) begin
        // Reset while a gate pass runs
        stream_on = 1'b0;
        wait_cycles(4);
        begin
          beat_t b;
          foreach (b.policy[t]) b.policy[t] = random_policy();
          b.ts = model.now + 20 * MS;
          script.push_back(b);
          use_script = 1'b1;
        end
        while (!time_base.gate_busy) @(negedge clk);
        wait_cycles($urandom_range(2000, 10));
        use_script = 1'b0;
      end
      $display("reset: round %0d at cycle %0d, gate %0d", round, cycle, time_base.gate_busy);
      stream_on = 1'b0;
      control_percent = 0;
      apply_reset($urandom_range(3, 1));

      // First cycle after reset
      regs.req_valid = 1'b1;
      regs.req_write = 1'b1;
      regs.req_addr  = REG_LIMIT;
      regs.req_wdata = 32'd4321;
      regs.req_wstrb = 4'hF;
      check(regs.req_ready, "register access refused in the first cycle after reset");
      check(init_busy, "init_busy low after reset");
      check(!steal.req && !time_base.gate_busy && time_base.t_done == 0, "state not reset");
      @(negedge clk);
      regs.req_valid = 1'b0;
      check(regs.rsp_valid && !regs.rsp_error, "first access not answered");
      staged_limit = 4321;
      @(negedge clk);

      // A command waits for the initialization pass
      busy_cycles = 2;
      fork
        policy_write(9, 4321, 7, 2 * MS, 1, 0);
        while (init_busy) begin
          busy_cycles++;
          @(negedge clk);
        end
      join
      check(busy_cycles == INIT_CYCLES, $sformatf("init pass took %0d cycles", busy_cycles));
      policy_check(9);
      policy_check(10);
      reg_read(REG_LIMIT, value);
      check(value == 0, "policy 10 limit after reset");
    end
  endtask

  task automatic run_phase(input string phase);
    $display("phase %s at cycle %0d", phase, cycle);
    if (phase != "init") begin
      wait_init();
    end
    case (phase)
      "init": test_init();
      "due": test_due();
      "recip": test_recip();
      "bucket": test_bucket();
      "range": test_range();
      "boundary": test_boundary();
      "steady": test_steady(100_000);
      "gate": test_gate();
      "rewrite": test_rewrite();
      "reset": test_reset();
      default: check(1'b0, $sformatf("unknown phase %s", phase));
    endcase
    hot.delete();
    hot_percent = 80;
    control_percent = 0;
    late_percent = 0;
    stream_on = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    steal.gnt = 1'b0;
    lookup.lookup_valid = 1'b0;
    lookup.lookup_op = OP_REQUEST;
    time_base.now = '0;
    lookup.lookup_gate = 1'b0;
    lookup.lookup_now = '0;
    time_base.gate_req = 1'b0;
    time_base.gate_ts = '0;
    time_base.gate_now = '0;
    // Test from the file list's define, or +TEST= on the command line
    test_name = "all";
`ifdef LDN_POLICY_TEST
    test_name = `LDN_QUOTE(`LDN_POLICY_TEST);
`endif
    void'($value$plusargs("TEST=%s", test_name));
    $display("policy test %s", test_name);
    wait_cycles(3);
    rst_n = 1'b1;

    // Run one phase, or every phase in order
    if (test_name == "all") begin
      foreach (PHASES[i]) begin
        run_phase(PHASES[i]);
      end
    end else begin
      run_phase(test_name);
    end

    $display("policy %s: %0d lookups, %0d policy writes, %0d gate passes", test_name,
             lookups_checked, policy_writes, gate_passes);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "timeout");
  end

endmodule
