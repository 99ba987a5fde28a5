// Front-end unit test: ingress with the classification table

module ldn_ingress_tb #(
    parameter int unsigned NUM_TIERS   = 3,
    parameter int unsigned CTR_ENTRIES = 65536
);
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_fe_model_pkg::*;

  localparam int unsigned ROW_BITS = $clog2(CTR_ENTRIES) - 5;
  localparam int unsigned POLICY_DELAY = STAGE_TIER - STAGE_POLICY_LOOKUP;
  localparam int unsigned SWEEP_CYCLES = 4096;
  localparam int unsigned NUM_KEYS = 48;
  localparam logic [63:0] MARGIN = 64'd1_000_000;

  typedef struct {
    logic [127:0] digest;
    logic [19:0]  tenant;
    logic [15:0]  route;
    logic [3:0]   method;
  } req_key_t;

  // What a slot must carry at stage 5 and stage 12
  typedef struct {
    op_e                        op;
    logic [31:0]                tag;
    logic [63:0]                ts_eff;
    bit                         late;
    logic [63:0]                late_ns;
    logic [15:0]                cost;
    logic [11:0]                stat_policy;
    bit                         scrub;
    logic [NUM_TIERS-1:0]       en;
    logic [NUM_TIERS-1:0][11:0] policy;
    logic [NUM_TIERS-1:0][63:0] digest;
  } slot_m;

  typedef struct {
    bit valid;
    op_e op;
    logic [63:0] ts;
    bit gate;
    logic [NUM_TIERS-1:0][11:0] policy;
  } lookup_m;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n;
  logic port_open;
  logic port_take;
  logic req_tvalid;
  logic req_tready;
  logic s_req_tvalid;
  logic s_req_tready;
  logic [REQ_BEAT_W-1:0] s_req_tdata;
  logic dec_pop;
  logic enable;
  logic init_done;
  logic tb_init_ready;
  logic cls_init_busy;
  longint unsigned cycle = 0;
  int unsigned unit_reset_edges = 0;
  req_beat_t presented_beat;
  int unsigned passed = 0;
  int unsigned failed = 0;

  ldn_reg_if ingress_regs ();
  ldn_reg_if classify_regs ();
  ldn_ctl_if ctl ();
  ldn_steal_if cls_steal ();
  ldn_steal_if pol_steal ();
  ldn_resv_if resv ();
  ldn_time_if time_base ();
  ldn_pol_if #(.NUM_TIERS(NUM_TIERS)) pol ();
  ldn_cls_if cls ();
  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_fe_tb_clk_if clock (.clk(clk));

  // Reset the unit and close the request port as the top level does
  ldn_tb_port_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n),
      .port_open (port_open),
      .port_take (port_take)
  );

  assign s_req_tvalid = port_take && req_tvalid;
  assign req_tready   = port_open && s_req_tready;

  ldn_ingress #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_tdata (s_req_tdata),
      .regs        (ingress_regs),
      .ctl         (ctl),
      .cls_steal   (cls_steal),
      .pol_steal   (pol_steal),
      .resv        (resv),
      .dec_pop     (dec_pop),
      .enable      (enable),
      .init_done   (init_done),
      .time_base   (time_base),
      .pol         (pol),
      .cls         (cls),
      .fe          (fe)
  );

  ldn_classify u_classify (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .cls      (cls),
      .regs     (classify_regs),
      .steal    (cls_steal),
      .init_busy(cls_init_busy)
  );

  assign init_done = !cls_init_busy && tb_init_ready;

  always #1 clk = ~clk;

  // Compare one value and keep the tally
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Reference state

  cls_table_model cls_model = new();
  logic [127:0] cls_seed_m;
  logic [2:0][127:0] tier_seed_m;
  logic [15:0][167:0] template_m;
  logic [63:0] now_m;
  req_key_t key_pool[$];

  // Classification command handed to the slot model
  bit cls_cmd_pending;
  int cls_cmd_target;
  int cls_cmd_index;
  cls_entry_m cls_cmd_entry;

  // Expected outputs by cycle
  slot_m fe_expect[longint unsigned];
  lookup_m lookup_expect[longint unsigned];

  // Decision queue model
  longint unsigned arrivals[$];
  int unsigned outstanding;
  int unsigned queued;

  // Counters read by the phases
  longint unsigned beats;
  longint unsigned ctl_slots;
  longint unsigned scrub_slots;
  longint unsigned last_scrub;
  longint unsigned last_beat_cycle;
  longint unsigned stalled;
  longint unsigned forced_scrubs;
  longint unsigned cls_grants;
  longint unsigned pol_grants;
  longint unsigned gate_reqs;
  longint unsigned fe_checked;
  longint unsigned min_scrub_gap;
  longint unsigned pop_cycle;
  longint unsigned last_stolen;
  longint unsigned window_write_cycle;
  logic [63:0] last_gate_ts;
  longint unsigned gate_beats;
  longint unsigned gate_beat_cycle;
  longint unsigned gate_end_cycle;
  logic [63:0] gate_ts_m;
  logic [63:0] gate_now_m;
  bit gate_hold_m;
  bit gate_busy_seen;

  // Previous cycle, for holds decided a cycle ahead
  bit prev_enable;
  bit prev_init_done;
  bit prev_hold;
  bit prev_cls_req;
  bit prev_pol_req;
  bit prev_gate_busy;
  logic [63:0] prev_t_done;

  // Stimulus knobs

  bit stream_on;
  int unsigned beat_percent;
  int unsigned pop_percent;
  int unsigned hold_percent;
  int unsigned late_percent;
  int unsigned ctl_percent;
  int unsigned pol_percent;
  int unsigned ts_step;
  bit sweeps_on;
  int unsigned gate_cycles;
  req_beat_t directed[$];

  // Reference functions

  function automatic req_key_t random_req_key();
    req_key_t key;
    key.digest = {$urandom, $urandom, $urandom, $urandom};
    key.tenant = 20'($urandom);
    key.route  = 16'($urandom);
    key.method = 4'($urandom);
    return key;
  endfunction

  function automatic cls_key_t key_of(input req_key_t key);
    return cls_key(key.tenant, key.route, key.method);
  endfunction

  // Policy stand-in results, a function of the lookup
  function automatic policy_t stub_pol(input logic [11:0] policy, input int t,
                                       input logic [63:0] ts);
    policy_t p;
    p = '0;
    p.cfg.limit = {policy, 10'(t), 2'b01};
    p.cfg.window = 42'(ts) ^ 42'(policy);
    p.recip = {policy, 20'(ts)};
    p.norm_shift = 5'(t + 1);
    return p;
  endfunction

  function automatic logic [19:0] stub_label(input logic [11:0] policy, input int t,
                                             input logic [63:0] ts);
    return ts[19:0] ^ 20'(policy) ^ 20'(t);
  endfunction

  function automatic logic [41:0] stub_elapsed(input logic [11:0] policy, input logic [63:0] ts);
    return ts[41:0] + 42'(policy);
  endfunction

  function automatic logic [63:0] stub_start(input logic [11:0] policy, input logic [63:0] ts);
    return ts - 64'(policy);
  endfunction

  function automatic logic [25:0] stub_expiry(input int t, input logic [63:0] ts);
    return ts[45:20] ^ 26'(t);
  endfunction

  // Expected contents of a slot, from the model state at its handshake
  function automatic slot_m expect_slot(input op_e op, input req_key_t key, input logic [15:0] cost,
                                        input logic [63:0] ts, input logic [31:0] tag,
                                        input logic [11:0] stat_policy);
    slot_m s;
    profile_t p;
    p = cls_model.lookup(cls_seed_m, key_of(key));
    s.op = op;
    s.tag = tag;
    s.scrub = (op == OP_SCRUB);
    s.late = (op == OP_REQUEST) && (ts < now_m);
    s.ts_eff = (op == OP_REQUEST && ts > now_m) ? ts : now_m;
    s.late_ns = s.late ? now_m - ts : '0;
    s.cost = p.cost_per_call ? 16'd1 : cost;
    s.stat_policy = stat_policy;
    for (int t = 0; t < NUM_TIERS; t++) begin
      s.en[t] = (op == OP_SCRUB) ? 1'b1 :
          (op == OP_STAT_READ || op == OP_STAT_CLEAR) ? 1'b0 : p.tier_en[t];
      s.policy[t] = p.policy[t];
      s.digest[t] = tier_hash(
          tier_seed_m[t],
          template_m[p.template_idx[t]],
          key.digest,
          key.tenant,
          key.route,
          key.method
      );
    end
    return s;
  endfunction

  function automatic req_beat_t make_beat(input req_key_t key, input logic [15:0] cost,
                                          input logic [63:0] ts, input logic [31:0] tag);
    req_beat_t b;
    b.reserved = {$urandom, 8'($urandom)};
    b.tag = tag;
    b.ts = ts;
    b.cost = cost;
    b.method = key.method;
    b.route = key.route;
    b.tenant = key.tenant;
    b.digest = key.digest;
    return b;
  endfunction

  // Monitor: every check of a cycle, taken at its closing edge

  always @(posedge clk) begin
    req_beat_t beat;
    req_key_t key;
    bit beat_hs;
    bit ctl_hs;
    bit slot;
    bit scrub;
    slot_m s;
    lookup_m l;
    bit ready_now;

    beat = s_req_tdata;
    ready_now = s_req_tready;
    if (!unit_rst_n) begin
      if (unit_reset_edges != 0) begin
        check(!s_req_tready, "TREADY high after the first edge of reset");
      end
      unit_reset_edges++;
      fe_expect.delete();
      lookup_expect.delete();
      arrivals.delete();
      outstanding = 0;
      queued = 0;
      now_m = '0;
      cls_model.clear();
      cls_seed_m = '0;
      tier_seed_m = '0;
      template_m = '0;
      cls_cmd_pending = 1'b0;
      last_scrub = cycle;
      gate_hold_m = 1'b0;
    end else begin
      unit_reset_edges = 0;
      beat_hs = s_req_tvalid && s_req_tready;
      ctl_hs = ctl.valid && ctl.ready;
      slot = resv.accept;
      scrub = slot && !beat_hs && !ctl_hs;

      // One slot or grant a cycle, and only when the holds allowed it
      check(!(beat_hs && ctl_hs), "beat and control request in one slot");
      check(!((cls_steal.gnt || pol_steal.gnt) && slot), "slot in a grant cycle");
      check(!(cls_steal.gnt && pol_steal.gnt), "two grants in one cycle");
      check(slot == (beat_hs || ctl_hs || scrub), "reservation pulse without its slot");
      if (slot || cls_steal.gnt || pol_steal.gnt) begin
        check(prev_init_done, "slot earlier initialization was done");
      end
      if (slot) begin
        check(!prev_hold, "slot in the cycle after a reservation hold");
      end
      if (beat_hs) begin
        check(prev_enable, "beat accepted while disabled");
        check(!prev_cls_req && !prev_pol_req, "beat accepted while a table write held the stream");
        check(outstanding < EGRESS_DEPTH, "beat accepted with every decision credit taken");
      end
      if (ctl_hs || cls_steal.gnt || pol_steal.gnt) begin
        check(!prev_gate_busy && !time_base.gate_busy, "stolen slot during a time gate pass");
      end

      // No slot and no grant from the cycle after a gate beat until its pass ends
      if (gate_hold_m) begin
        check(!ready_now && !slot && !cls_steal.gnt && !pol_steal.gnt, $sformatf(
              "slot or grant %0d cycles after the gate beat", cycle - gate_beat_cycle));
      end
      if (s_req_tvalid && !s_req_tready && scrub) begin
        forced_scrubs++;
      end else if (s_req_tvalid && !s_req_tready) begin
        stalled++;
      end

      // Gate requests come two cycles after the gate beat, with its time and the now before it
      if (time_base.gate_req) begin
        gate_reqs++;
        last_gate_ts = time_base.gate_ts;
        check(gate_hold_m && cycle == gate_beat_cycle + 2, "gate request without a gate beat");
      end else if (gate_hold_m && cycle == gate_beat_cycle + 2) begin
        check(1'b0, "no gate request for the gate beat");
      end
      if (gate_hold_m && cycle >= gate_beat_cycle + 2) begin
        check(time_base.gate_ts == gate_ts_m && time_base.gate_now == gate_now_m, $sformatf(
              "gate time %0d and now %0d, expected %0d and %0d",
              time_base.gate_ts,
              time_base.gate_now,
              gate_ts_m,
              gate_now_m
              ));
      end

      // End the hold in the first cycle with the pass over
      if (gate_hold_m) begin
        if (time_base.gate_busy) begin
          gate_busy_seen = 1'b1;
        end else if (gate_busy_seen) begin
          gate_hold_m = 1'b0;
          gate_end_cycle = cycle;
        end
      end

      // Scrub cadence
      if (scrub) begin
        if (scrub_slots != 0 && cycle - last_scrub < min_scrub_gap) begin
          min_scrub_gap = cycle - last_scrub;
        end
        check(cycle - last_scrub >= SCRUB_IDLE_INTERVAL, $sformatf(
              "scrub slots %0d cycles apart", cycle - last_scrub));
        last_scrub = cycle;
        scrub_slots++;
      end

      // Expected outputs of this slot
      if (slot) begin
        if (beat_hs) begin
          key = '{
              digest: beat.digest,
              tenant: beat.tenant,
              route: beat.route,
              method: beat.method
          };
          s = expect_slot(OP_REQUEST, key, beat.cost, beat.ts, beat.tag, '0);
          if (beat.ts >= prev_t_done + MARGIN) begin
            gate_hold_m = 1'b1;
            gate_busy_seen = 1'b0;
            gate_beat_cycle = cycle;
            gate_ts_m = s.ts_eff;
            gate_now_m = now_m;
            gate_beats++;
          end
          beats++;
          last_beat_cycle = cycle;
          arrivals.push_back(cycle + DECISION_LATENCY);
          outstanding++;
        end else if (ctl_hs) begin
          key = '{digest: ctl.digest, tenant: ctl.tenant, route: ctl.route, method: ctl.method};
          s   = expect_slot(ctl.op, key, '0, '0, '0, ctl.policy);
          ctl_slots++;
        end else begin
          key = '{digest: '0, tenant: '0, route: '0, method: '0};
          s   = expect_slot(OP_SCRUB, key, '0, '0, '0, '0);
        end
        fe_expect[cycle+STAGE_TIER] = s;
        l.valid = 1'b1;
        l.op = s.op;
        l.ts = s.ts_eff;
        l.gate = beat_hs && gate_hold_m && gate_beat_cycle == cycle;
        l.policy = s.policy;
        lookup_expect[cycle+STAGE_POLICY_LOOKUP] = l;
        if (beat_hs && beat.ts > now_m) begin
          now_m = beat.ts;
        end
      end

      // Policy lookup at stage 5
      if (lookup_expect.exists(cycle)) begin
        l = lookup_expect[cycle];
        lookup_expect.delete(cycle);
        check(pol.lookup_valid && pol.lookup_op == l.op && pol.lookup_ts == l.ts, $sformatf(
              "lookup at stage 5: valid %b op %0d ts %0d, expected op %0d ts %0d",
              pol.lookup_valid,
              pol.lookup_op,
              pol.lookup_ts,
              l.op,
              l.ts
              ));
        check(pol.lookup_gate == l.gate, $sformatf(
              "lookup gate flag %b, expected %b", pol.lookup_gate, l.gate));
        if (l.gate) begin
          check(pol.lookup_now == gate_now_m, $sformatf(
                "gate beat's lookup with now %0d, expected %0d", pol.lookup_now, gate_now_m));
        end
        if (l.op != OP_SCRUB) begin
          for (int t = 0; t < NUM_TIERS; t++) begin
            check(
                pol.lookup_policy[t] == l.policy[t], $sformatf(
                "lookup policy of tier %0d: %0d, expected %0d", t, pol.lookup_policy[t], l.policy[t]
                ));
          end
        end
      end else begin
        check(!pol.lookup_valid, "lookup without a slot five cycles earlier");
      end

      // Front-end output at stage 12
      if (fe_expect.exists(cycle)) begin
        s = fe_expect[cycle];
        fe_expect.delete(cycle);
        fe_checked++;
        check(fe.valid, "no output at stage 12");
        check(
            fe.slot.op == s.op && fe.slot.ts_eff == s.ts_eff && fe.slot.late_ts == s.late &&
              fe.slot.late_ns == s.late_ns && fe.slot.tag == s.tag,
            $sformatf(
            "slot: op %0d tag %h ts_eff %0d late %b %0d ns, expected op %0d tag %h ts_eff %0d late %b %0d ns",
            fe.slot.op,
            fe.slot.tag,
            fe.slot.ts_eff,
            fe.slot.late_ts,
            fe.slot.late_ns,
            s.op,
            s.tag,
            s.ts_eff,
            s.late,
            s.late_ns
            ));
        for (int t = 0; t < NUM_TIERS; t++) begin
          check(fe.tier[t].en == s.en[t], $sformatf(
                "tier %0d enable %b, expected %b", t, fe.tier[t].en, s.en[t]));
        end
        if (!s.scrub) begin
          check(fe.slot.cost == s.cost && fe.slot.stat_policy == s.stat_policy, $sformatf(
                "slot cost %0d policy %0d, expected %0d and %0d",
                fe.slot.cost,
                fe.slot.stat_policy,
                s.cost,
                s.stat_policy
                ));
          for (int t = 0; t < NUM_TIERS; t++) begin
            check(
                fe.tier[t].policy == s.policy[t] &&
                  fe.tier[t].key_tag == s.digest[t][63:16] &&
                  fe.tier[t].bank == s.digest[t][2:0] &&
                  fe.tier[t].row == ROW_W_MAX'(s.digest[t][3+:ROW_BITS]),
                $sformatf(
                "tier %0d: policy %0d tag %h bank %0d row %0d, expected %0d %h %0d %0d",
                t,
                fe.tier[t].policy,
                fe.tier[t].key_tag,
                fe.tier[t].bank,
                fe.tier[t].row,
                s.policy[t],
                s.digest[t][63:16],
                s.digest[t][2:0],
                s.digest[t][3+:ROW_BITS]
                ));
            check(fe.tier[t].pol == stub_pol(s.policy[t], t, s.ts_eff
                  ) && fe.tier[t].label == stub_label(s.policy[t], t, s.ts_eff
                  ) && fe.tier[t].elapsed == stub_elapsed(s.policy[t], s.ts_eff
                  ) && fe.tier[t].win_start == stub_start(s.policy[t], s.ts_eff
                  ) && fe.tier[t].expiry == stub_expiry(t, s.ts_eff
                  ) && fe.tier[t].now_coarse == s.ts_eff[45:20], $sformatf(
                  "tier %0d: policy results not from the stage 5 lookup", t));
          end
        end
      end else begin
        check(!fe.valid, "output at stage 12 without a slot");
      end

      // Decision queue and credits
      while (arrivals.size() != 0 && arrivals[0] <= cycle) begin
        void'(arrivals.pop_front());
        queued++;
      end
      if (dec_pop) begin
        pop_cycle = cycle;
        check(queued != 0, "testbench popped an empty decision queue");
        queued--;
        outstanding--;
      end
      check(outstanding <= EGRESS_DEPTH, "more decisions in flight than the queue holds");

      // Classification commands land in their slot
      if (ctl_hs || scrub || cls_steal.gnt || pol_steal.gnt) begin
        last_stolen = cycle;
      end
      if (cls_steal.gnt) begin
        cls_grants++;
        check(cls_cmd_pending, "classification grant without a command");
        cls_model.put(cls_cmd_target, cls_cmd_index, cls_cmd_entry);
        cls_cmd_pending = 1'b0;
      end
      if (pol_steal.gnt) begin
        pol_grants++;
      end
    end

    if (unit_rst_n && ingress_regs.req_valid && ingress_regs.req_ready &&
        ingress_regs.req_write) begin
      window_write_cycle = cycle;
    end
    prev_enable = enable;
    prev_init_done = init_done;
    prev_hold = resv.hold;
    prev_cls_req = cls_steal.req;
    prev_pol_req = pol_steal.req;
    prev_gate_busy = time_base.gate_busy;
    prev_t_done = time_base.t_done;
    cycle++;
  end

  // Policy stand-in: lookup results at stage 12 and the time gate

  lookup_m pipe[POLICY_DELAY];
  logic [63:0] t_done_q;
  logic gate_busy_q;
  int unsigned gate_left;
  logic [63:0] gate_target;
  int unsigned sweep_left;
  logic [63:0] sweep_ref;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int k = 0; k < POLICY_DELAY; k++) begin
        pipe[k] <= '{valid: 1'b0, op: OP_REQUEST, ts: '0, gate: 1'b0, policy: '0};
      end
      t_done_q <= '0;
      gate_busy_q <= 1'b0;
      gate_left <= 0;
      sweep_left <= SWEEP_CYCLES - 1;
      sweep_ref <= '0;
    end else begin
      pipe[0] <= '{
          valid: pol.lookup_valid,
          op: pol.lookup_op,
          ts: pol.lookup_ts,
          gate: pol.lookup_gate,
          policy: pol.lookup_policy
      };
      for (int k = 1; k < POLICY_DELAY; k++) begin
        pipe[k] <= pipe[k-1];
      end

      // A gate pass ends with T_done at the held timestamp
      if (time_base.gate_req && !gate_busy_q) begin
        gate_busy_q <= 1'b1;
        gate_left   <= gate_cycles;
        gate_target <= time_base.gate_ts;
      end else if (gate_busy_q) begin
        if (gate_left == 0) begin
          gate_busy_q <= 1'b0;
          t_done_q <= gate_target;
          sweep_ref <= gate_target;
          sweep_left <= SWEEP_CYCLES - 1;
        end else begin
          gate_left <= gate_left - 1;
        end
      end else if (sweeps_on) begin
        if (sweep_left == 0) begin
          t_done_q   <= sweep_ref;
          sweep_ref  <= (time_base.now > sweep_ref) ? time_base.now : sweep_ref;
          sweep_left <= SWEEP_CYCLES - 1;
        end else begin
          sweep_left <= sweep_left - 1;
        end
      end
    end
  end

  assign time_base.t_done = t_done_q;
  assign time_base.gate_busy = gate_busy_q;

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_stub
    assign pol.result_pol[t] = stub_pol(pipe[POLICY_DELAY-1].policy[t], t, pipe[POLICY_DELAY-1].ts);
    assign pol.result_label[t] = stub_label(
        pipe[POLICY_DELAY-1].policy[t], t, pipe[POLICY_DELAY-1].ts
    );
    assign pol.result_elapsed[t] = stub_elapsed(
        pipe[POLICY_DELAY-1].policy[t], pipe[POLICY_DELAY-1].ts
    );
    assign pol.result_win_start[t] = stub_start(
        pipe[POLICY_DELAY-1].policy[t], pipe[POLICY_DELAY-1].ts
    );
    assign pol.result_expiry[t] = stub_expiry(t, pipe[POLICY_DELAY-1].ts);
  end
  assign pol.result_now_coarse = pipe[POLICY_DELAY-1].ts[45:20];

  // Drivers, from the falling edge

  logic [63:0] next_ts;
  logic [31:0] next_tag;
  bit req_taken;
  bit pop_request;
  bit pol_granted;
  int unsigned pol_hold_left;

  assign presented_beat = s_req_tdata;

  // Request stream: hold a beat until it is taken
  always @(negedge clk) begin
    req_beat_t b;
    req_key_t key;
    logic [63:0] ts;
    if (!req_tvalid || req_taken) begin
      req_tvalid = 1'b0;
      if (directed.size() != 0) begin
        b = directed.pop_front();
        s_req_tdata = b;
        req_tvalid = 1'b1;
      end else if (stream_on && $urandom_range(99) < beat_percent) begin
        key = (key_pool.size() != 0 && $urandom_range(99) < 80) ?
            key_pool[$urandom_range(key_pool.size()-1)] : random_req_key();
        next_ts = next_ts + 64'($urandom_range(0, ts_step));
        ts = next_ts;
        if (late_percent != 0 && $urandom_range(99) < late_percent && next_ts > 64'd5000) begin
          ts = next_ts - 64'($urandom_range(1, 5000));
        end
        next_tag++;
        s_req_tdata = make_beat(key, 16'($urandom), ts, next_tag);
        req_tvalid  = 1'b1;
      end
    end
  end

  // Remember a handshake for the driver at the next falling edge. The driver is reset by rst_n,
  // so a handshake at an edge that samples rst_n low is not made.
  always @(posedge clk) begin
    req_taken <= rst_n && req_tvalid && req_tready;
  end

  // Decision pops, reservation holds and policy writes
  always @(negedge clk) begin
    if (pop_request) begin
      dec_pop = 1'b1;
      pop_request = 1'b0;
    end else begin
      dec_pop = unit_rst_n && (queued != 0) && ($urandom_range(99) < pop_percent);
    end
    if ($urandom_range(99) < 20) begin
      resv.hold = unit_rst_n && ($urandom_range(99) < hold_percent);
    end

    if (!unit_rst_n) begin
      pol_steal.req = 1'b0;
      pol_granted   = 1'b0;
    end else if (pol_steal.req && pol_granted) begin
      if (pol_hold_left == 0) begin
        pol_steal.req = 1'b0;
        pol_granted   = 1'b0;
      end else begin
        pol_hold_left--;
      end
    end else if (!pol_steal.req && $urandom_range(999) < pol_percent) begin
      pol_steal.req = 1'b1;
      pol_hold_left = $urandom_range(0, 6);
    end
  end

  always @(posedge clk) begin
    if (pol_steal.gnt) begin
      pol_granted <= 1'b1;
    end
  end

  // Control requests
  bit ctl_taken;
  bit ctl_auto;
  bit ctl_auto_busy;
  always @(posedge clk) begin
    ctl_taken <= ctl.valid && ctl.ready;
  end

  task automatic drive_ctl(input op_e op, input req_key_t key, input logic [11:0] policy);
    ctl.op = op;
    ctl.digest = key.digest;
    ctl.tenant = key.tenant;
    ctl.route = key.route;
    ctl.method = key.method;
    ctl.policy = policy;
    ctl.valid = 1'b1;
  endtask

  always @(negedge clk) begin
    op_e op;
    req_key_t key;
    if (!unit_rst_n) begin
      ctl.valid = 1'b0;
      ctl_auto_busy = 1'b0;
    end else begin
      if (ctl_auto_busy && ctl_taken) begin
        ctl.valid = 1'b0;
        ctl_auto_busy = 1'b0;
      end
      if (ctl_auto && !ctl_auto_busy && !ctl.valid && $urandom_range(999) < ctl_percent) begin
        case ($urandom_range(
            3
        ))
          0: op = OP_CTR_READ;
          1: op = OP_CTR_CLEAR;
          2: op = OP_STAT_READ;
          default: op = OP_STAT_CLEAR;
        endcase
        key = (key_pool.size() != 0 && $urandom_range(1)) ?
            key_pool[$urandom_range(key_pool.size()-1)] : random_req_key();
        drive_ctl(op, key, 12'($urandom));
        ctl_auto_busy = 1'b1;
      end
    end
  end

  // Register access and software steps

  reg_host ing_host;
  reg_host cls_host;

  task automatic expect_ok(input bit error, input string what);
    check(!error, $sformatf("%s answered with an error", what));
  endtask

  // Wait for a number of cycles
  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until no slot is in flight
  task automatic drain();
    stream_on = 1'b0;
    ctl_auto  = 1'b0;
    while (req_tvalid && enable) @(negedge clk);
    while (ctl_auto_busy) @(negedge clk);
    idle_cycles(STAGE_TIER + 2);
  endtask

  task automatic write_seeds_and_templates();
    bit error;
    logic [31:0] word;
    cls_seed_m = {$urandom, $urandom, $urandom, $urandom};
    for (int j = 0; j < 4; j++) begin
      ing_host.write(ING_CLS_SEED + 12'(4 * j), cls_seed_m[32*j+:32], error);
      expect_ok(error, "CLS_SEED write");
    end
    for (int t = 0; t < 3; t++) begin
      logic [127:0] seed;
      seed = {$urandom, $urandom, $urandom, $urandom};
      if (t < NUM_TIERS) tier_seed_m[t] = seed;
      for (int j = 0; j < 4; j++) begin
        ing_host.write(ING_TIER_SEED + 12'(16 * t + 4 * j), seed[32*j+:32], error);
        expect_ok(error, "TIER_SEED write");
      end
    end
    for (int i = 0; i < 16; i++) begin
      logic [191:0] mask;
      case ($urandom_range(
          3
      ))
        0: mask = '1;
        1: mask = {24'h0, 40'hFF_FFFF_FFFF, 128'h0};
        2: mask = {24'h0, 40'h00_000F_FFFF, {2{32'h0}}, {2{32'hFFFF_FFFF}}};
        default: mask = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      endcase
      template_m[i] = mask[167:0];
      for (int j = 0; j < 6; j++) begin
        ing_host.write(ING_TEMPLATE + 12'(32 * i + 4 * j), mask[32*j+:32], error);
        expect_ok(error, "TEMPLATE write");
      end
    end

    // Read a few back, word 5 keeps bits 7:0 only
    for (int n = 0; n < 8; n++) begin
      int i;
      int j;
      logic [191:0] padded;
      i = $urandom_range(15);
      j = $urandom_range(5);
      padded = 192'(template_m[i]);
      ing_host.read(ING_TEMPLATE + 12'(32 * i + 4 * j), word, error);
      check(!error && word == padded[32*j+:32], $sformatf(
            "TEMPLATE[%0d][%0d] reads %h, expected %h", i, j, word, padded[32*j+:32]));
    end
    for (int t = 0; t < 3; t++) begin
      ing_host.read(ING_TIER_SEED + 12'(16 * t + 8), word, error);
      check(!error && word == ((t < NUM_TIERS) ? tier_seed_m[t][95:64] : 32'h0), $sformatf(
            "TIER_SEED[%0d][2] reads %h", t, word));
    end
    $display("ingress: seeds and templates written");
  endtask

  // Place one key as software does, with the request stream running or not
  task automatic place_key(input req_key_t key, input profile_t profile);
    bit error;
    int target;
    int index;
    logic [31:0] word;
    cls_key_t k;
    k = key_of(key);
    cls_host.write(CLS_TENANT, 32'(key.tenant), error);
    cls_host.write(CLS_ROUTE_METHOD, 32'({key.method, key.route}), error);
    cls_host.write(CLS_PROF0, prof0_word(profile), error);
    cls_host.write(CLS_PROF1, prof1_word(profile, 1'b1), error);
    cls_host.read(CLS_BUCKETS, word, error);
    check(!error && word[11:0] == bucket0(cls_seed_m, k) && word[27:16] == bucket1(cls_seed_m, k),
          "CLS_BUCKETS disagrees with the model");
    if (!cls_model.place(cls_seed_m, k, target, index)) begin
      return;
    end
    cls_cmd_target  = target;
    cls_cmd_index   = index;
    cls_cmd_entry   = '{valid: 1'b1, key: k, profile: profile};
    cls_cmd_pending = 1'b1;
    cls_host.write(CLS_CMD, (32'(index) << 4) | 32'(target), error);
    expect_ok(error, "CLS_CMD write");
    check(!cls_cmd_pending, "classification write answered earlier its slot");
    key_pool.push_back(key);
  endtask

  // Send one control request and wait for its slot
  task automatic control_request(input op_e op, input req_key_t key, input int unsigned limit,
                                 output bit taken);
    longint unsigned earlier;
    int unsigned waited;
    earlier = ctl_slots;
    @(negedge clk);
    drive_ctl(op, key, 12'($urandom));
    waited = 0;
    while (ctl_slots == earlier && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    ctl.valid = 1'b0;
    taken = (ctl_slots != earlier);
  endtask

  // Hold rst_n low for a number of edges. The other units' signals drop when this unit's own
  // reset arrives, RESET_STAGES edges later, because they share it in the top level.
  task automatic reset_block(input int unsigned cycles);
    int unsigned waited;
    rst_n    = 1'b0;
    ctl_auto = 1'b0;
    key_pool.delete();
    directed.delete();
    next_ts = 64'd1000;

    // Drop the other units' signals with the unit's reset
    waited  = 0;
    while (unit_rst_n) begin
      @(negedge clk);
      waited++;
    end
    enable = 1'b0;
    ing_host.idle();
    cls_host.idle();
    ctl.valid = 1'b0;

    // Release, and return once the unit has left reset
    while (waited < cycles) begin
      @(negedge clk);
      waited++;
    end
    rst_n = 1'b1;
    while (!unit_rst_n) @(negedge clk);
  endtask

  // Phases

  // Reset, initialization and control requests that wait for it
  task automatic phase_init();
    bit error;
    bit taken;
    logic [31:0] word;
    longint unsigned earlier;
    $display("ingress: reset and initialization");
    tb_init_ready = 1'b0;
    stream_on = 1'b1;
    beat_percent = 100;
    reset_block(4);

    // First cycle after reset: register access and a beat presented
    ing_host.read(ING_NOW_LO, word, error);
    check(!error && word == '0, "NOW_LO after reset");
    ing_host.write(ING_TEMPLATE, 32'h1234_5678, error);
    expect_ok(error, "template write in the first cycles after reset");
    template_m[0][31:0] = 32'h1234_5678;

    // Nothing is taken while the tables initialize
    earlier = ctl_slots;
    fork
      control_request(OP_CTR_READ, random_req_key(), 6000, taken);
      begin
        while (cls_init_busy) @(negedge clk);
        idle_cycles(800);
        check(ctl_slots == earlier && beats == 0 && scrub_slots == 0,
              "slot taken earlier initialization was done");
        tb_init_ready = 1'b1;
      end
    join
    check(taken, "control request did not run after initialization");
    check(beats == 0, "beat accepted while disabled");
    stream_on = 1'b0;
    $display("ingress: initialization done, control request ran while disabled");
  endtask

  // Configuration while disabled, control requests still run (R5)
  task automatic phase_configure();
    bit error;
    bit taken;
    int unsigned ctl_before;
    drain();
    write_seeds_and_templates();
    for (int n = 0; n < NUM_KEYS; n++) begin
      place_key(random_req_key(), random_profile());
    end

    // Default entry with a random profile
    begin
      profile_t p;
      p = random_profile();
      cls_host.write(CLS_PROF0, prof0_word(p), error);
      cls_host.write(CLS_PROF1, prof1_word(p, 1'b0), error);
      cls_cmd_target  = TARGET_DEFAULT;
      cls_cmd_index   = 0;
      cls_cmd_entry   = '{valid: 1'b0, key: '0, profile: p};
      cls_cmd_pending = 1'b1;
      cls_host.write(CLS_CMD, 32'(TARGET_DEFAULT), error);
      expect_ok(error, "default entry write");
    end
    $display("ingress: %0d keys placed", key_pool.size());

    // Beats wait while disabled, control requests do not
    stream_on = 1'b1;
    beat_percent = 100;
    ctl_before = ctl_slots;
    for (int n = 0; n < 20; n++) begin
      op_e op;
      op = op_e'($urandom_range(1, 4));
      control_request(op, key_pool[$urandom_range(key_pool.size()-1)], 50, taken);
      check(taken, "control request while disabled did not run");
    end
    check(beats == 0, "beat accepted while disabled");
    check(ctl_slots - ctl_before == 20, "control requests lost while disabled");
    $display("ingress: control requests ran while disabled, beats held");
  endtask

  // Full rate with nothing holding: one beat a cycle
  task automatic phase_throughput(input int unsigned cycles);
    longint unsigned beats_before;
    longint unsigned stalled_before;
    longint unsigned forced_before;
    longint unsigned start;
    $display("ingress: full-rate traffic for %0d cycles", cycles);
    pop_percent = 100;
    hold_percent = 0;
    late_percent = 0;
    ctl_auto = 1'b0;
    pol_percent = 0;
    beat_percent = 100;
    stream_on = 1'b1;
    enable = 1'b1;
    idle_cycles(5);
    beats_before = beats;
    stalled_before = stalled;
    forced_before = forced_scrubs;
    start = cycle;
    idle_cycles(cycles);
    check(stalled == stalled_before, $sformatf(
          "%0d cycles held in full-rate traffic", stalled - stalled_before));
    check(beats - beats_before + forced_scrubs - forced_before >= cycle - start - 1, $sformatf(
          "%0d beats in %0d cycles", beats - beats_before, cycle - start));
  endtask

  // Everything at once
  task automatic phase_mixed(input int unsigned cycles);
    $display("ingress: mixed traffic for %0d cycles", cycles);
    pop_percent = 60;
    hold_percent = 10;
    late_percent = 10;
    ctl_percent = 30;
    ctl_auto = 1'b1;
    pol_percent = 5;
    beat_percent = 70;
    stream_on = 1'b1;
    fork
      idle_cycles(cycles);
      for (int n = 0; n < 6; n++) begin
        idle_cycles($urandom_range(100, 400));
        place_key(random_req_key(), random_profile());
      end
    join
    pol_percent = 0;
    hold_percent = 0;
    ctl_auto = 1'b0;
    late_percent = 0;
  endtask

  // Credits: 64 decisions, then one more per pop, a cycle later
  task automatic phase_credits();
    longint unsigned count;
    $display("ingress: decision credits");
    drain();
    pop_percent = 100;
    while (outstanding != 0) @(negedge clk);
    pop_percent = 0;
    beat_percent = 100;
    stream_on = 1'b1;
    idle_cycles(200);
    check(outstanding == EGRESS_DEPTH, $sformatf(
          "%0d decisions outstanding with no pops", outstanding));
    for (int n = 0; n < 10; n++) begin
      count = beats;
      pop_request = 1'b1;
      idle_cycles(3);
      check(beats == count + 1 && last_beat_cycle == pop_cycle + 1, $sformatf(
            "%0d beats after one pop, the first %0d cycles after it",
            beats - count,
            last_beat_cycle - pop_cycle
            ));
      idle_cycles($urandom_range(0, 5));
    end
    pop_percent = 100;
    idle_cycles(100);
  endtask

  // Reservation hold: a hold blocks exactly the next cycle
  task automatic phase_holds(input int unsigned cycles);
    int unsigned mismatches;
    bit hold_last;
    $display("ingress: reservation holds");
    pop_percent = 100;
    beat_percent = 100;
    stream_on = 1'b1;
    mismatches = 0;
    hold_percent = 50;
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      if (n > 4 && !(s_req_tvalid && !s_req_tready && resv.accept)) begin
        if ((s_req_tvalid && s_req_tready) == hold_last) mismatches++;
      end
      hold_last = resv.hold;
    end
    hold_percent = 0;
    check(mismatches == 0, $sformatf("%0d cycles where TREADY did not follow the hold", mismatches
          ));
  endtask

  // Gate beats at T_done + 1 ms and one below, taken at once and followed by their holds
  task automatic phase_gate();
    logic [63:0] limit;
    longint unsigned earlier;
    longint unsigned gates_before;
    longint unsigned ctl_before;
    req_key_t key;
    bit taken;
    bit error;
    logic [31:0] seed_word;
    $display("ingress: time gate");
    drain();
    enable = 1'b1;
    pop_percent = 100;
    sweeps_on = 1'b1;
    idle_cycles(2 * SWEEP_CYCLES + 10);
    check(time_base.t_done == now_m, "T_done did not reach now while idle");

    // One below the limit leaves the port open
    sweeps_on = 1'b0;
    limit = time_base.t_done + MARGIN;
    key = key_pool[0];
    earlier = beats;
    gates_before = gate_beats;
    directed.push_back(make_beat(key, 16'd1, limit - 1, 32'hCAFE_0001));
    directed.push_back(make_beat(key, 16'd1, limit - 1, 32'hCAFE_0002));
    idle_cycles(30);
    check(beats == earlier + 2 && gate_beats == gates_before,
          "beats one below the limit were held");

    // Exactly at the limit goes in at once, and the next beat waits for the end of the pass
    gate_cycles = 300;
    earlier = beats;
    directed.push_back(make_beat(key, 16'd1, limit, 32'hCAFE_0003));
    directed.push_back(make_beat(key, 16'd1, limit, 32'hCAFE_0004));
    idle_cycles(5);
    check(beats == earlier + 1 && gate_beats == gates_before + 1, "beat at the limit not taken");
    while (gate_hold_m) @(negedge clk);
    idle_cycles(3);
    check(beats == earlier + 2 && last_beat_cycle == gate_end_cycle + 1, $sformatf(
          "beat behind the gate beat taken %0d cycles after its hold",
          last_beat_cycle - gate_end_cycle
          ));
    check(time_base.t_done == limit && last_gate_ts == limit,
          "T_done is not the gate beat's time after the pass");

    // Stolen slots asked for during the hold are served after it
    limit = time_base.t_done + MARGIN;
    earlier = beats;
    ctl_before = ctl_slots;
    directed.push_back(make_beat(key, 16'd1, limit + 64'd3, 32'hCAFE_0005));
    while (beats == earlier) @(negedge clk);
    idle_cycles(2);
    pol_steal.req = 1'b1;
    pol_hold_left = 2;
    control_request(OP_CTR_READ, key, 2000, taken);
    check(taken, "control request lost around a gate pass");
    check(last_stolen > gate_end_cycle, "stolen slot inside the gate hold");

    // A beat on the limit right after a table write's slot goes in once the write is answered
    gate_cycles = 40;
    for (int n = 0; n < 2; n++) begin
      earlier = beats;
      gates_before = gate_beats;
      fork
        if (n == 0) begin
          place_key(random_req_key(), random_profile());
        end else begin
          pol_steal.req = 1'b1;
          pol_hold_left = 3;
        end
        begin
          while (!cls_steal.gnt && !pol_steal.gnt) @(negedge clk);
          directed.push_back(make_beat(key, 16'd1, time_base.t_done + MARGIN + 64'(n), 32'hCAFE_0010
                             ));
        end
      join
      idle_cycles(120);
      check(beats == earlier + 1 && gate_beats == gates_before + 1,
            "gate beat after a table write");
    end

    // A beat on the limit while disabled is not taken and starts no pass
    drain();
    enable = 1'b0;
    idle_cycles(2);
    gates_before = gate_beats;
    earlier = gate_reqs;
    limit = time_base.t_done + MARGIN;
    directed.push_back(make_beat(key, 16'd1, limit + 64'd5, 32'hCAFE_0006));
    idle_cycles(5);
    for (int n = 0; n < 4; n++) begin
      control_request(OP_STAT_READ, key, 50, taken);
      check(taken, "control request blocked by a beat on the limit while disabled");
    end
    check(gate_reqs == earlier && gate_beats == gates_before, "gate request while disabled");

    // Enable: the beat goes in at once, then a full-length pass
    gate_cycles = SWEEP_CYCLES;
    earlier = beats;
    enable = 1'b1;
    idle_cycles(10);
    check(beats == earlier + 1 && gate_beats == gates_before + 1, "gate beat after enable");
    idle_cycles(SWEEP_CYCLES + 40);

    // Disable right after a gate beat: its pass still runs, control requests and a seed write
    // go through after it while disabled, and the next beat waits for enable
    gate_cycles = 300;
    earlier = beats;
    gates_before = gate_beats;
    limit = time_base.t_done + MARGIN;
    directed.push_back(make_beat(key, 16'd1, limit + 64'd9, 32'hCAFE_0007));
    directed.push_back(make_beat(key, 16'd1, limit + 64'd10, 32'hCAFE_0008));
    while (beats == earlier) @(negedge clk);
    enable = 1'b0;
    seed_word = $urandom;
    ing_host.write(ING_TIER_SEED, seed_word, error);
    tier_seed_m[0][31:0] = seed_word;
    expect_ok(error, "TIER_SEED write after a gate beat");
    check(gate_hold_m && window_write_cycle > last_beat_cycle + STAGE_POLICY_LOOKUP,
          "seed write after a gate beat not taken inside its hold, after the beat's hashes");
    control_request(OP_CTR_READ, key, 2000, taken);
    check(taken, "control request lost after a gate beat while disabled");
    check(gate_beats == gates_before + 1 && last_gate_ts == limit + 64'd9,
          "no gate pass for the gate beat of a disable");
    while (gate_hold_m) @(negedge clk);
    idle_cycles(100);
    check(beats == earlier + 1 && time_base.t_done == limit + 64'd9, $sformatf(
          "%0d beats taken after a disable, T_done %0d", beats - earlier, time_base.t_done));
    enable = 1'b1;
    idle_cycles(20);
    check(beats == earlier + 2, "beat behind the gate beat not taken after enable");
    $display("ingress: %0d gate beats, each followed by its hold", gate_beats);
    gate_cycles = 40;
    sweeps_on = 1'b1;
    next_ts = now_m;
  endtask

  // Requests and an idle scrub chosen in the cycle of a gate beat wait for its pass
  task automatic phase_gate_withdraw();
    req_key_t key;
    logic [31:0] tag;
    longint unsigned pol_before;
    longint unsigned ctl_before;
    longint unsigned gates_before;
    longint unsigned target;
    int unsigned waited;
    $display("ingress: requests in the cycle of a gate beat");
    drain();
    sweeps_on = 1'b0;
    gate_cycles = 40;
    key = key_pool[0];
    tag = 32'hCAFE_0100;

    // Raise a policy write, then a control request, as the gate beat is presented
    for (int n = 0; n < 2; n++) begin
      pol_before   = pol_grants;
      ctl_before   = ctl_slots;
      gates_before = gate_beats;
      tag++;
      directed.push_back(make_beat(key, 16'd1, time_base.t_done + MARGIN, tag));
      wait (s_req_tvalid && presented_beat.tag == tag);
      check(s_req_tready, "port closed for the gate beat");
      if (n == 0) begin
        pol_steal.req = 1'b1;
        pol_hold_left = 1;
      end else begin
        drive_ctl(OP_CTR_READ, key, 12'd7);
      end
      waited = 0;
      while ((n == 0 ? pol_grants == pol_before : ctl_slots == ctl_before) && waited < 500) begin
        @(negedge clk);
        waited++;
      end
      ctl.valid = 1'b0;
      check(gate_beats == gates_before + 1, "beat with a request not taken as a gate beat");
      check(n == 0 ? pol_grants == pol_before + 1 : ctl_slots == ctl_before + 1, $sformatf(
            "%s raised with a gate beat not served", n == 0 ? "policy write" : "control request"));
      check(last_stolen == gate_end_cycle + 1, $sformatf(
            "request raised with a gate beat served %0d cycles after the hold",
            last_stolen - gate_end_cycle
            ));
      idle_cycles(10);
    end

    // Put a gate beat on each cycle around the one that picks the next idle scrub
    for (int unsigned offset = 0; offset < 10; offset++) begin
      gates_before = gate_beats;
      while (last_scrub <= gate_end_cycle) @(negedge clk);
      target = last_scrub + SCRUB_IDLE_INTERVAL - 6 + offset;
      while (cycle < target) @(negedge clk);
      tag++;
      directed.push_back(make_beat(key, 16'd1, time_base.t_done + MARGIN, tag));
      idle_cycles(4);
      check(gate_beats == gates_before + 1, "gate beat near an idle scrub not taken");
      while (gate_hold_m) @(negedge clk);
    end
    sweeps_on = 1'b1;
    next_ts   = now_m;
  endtask

  // Late timestamps count at now
  task automatic phase_late();
    logic [31:0] lo;
    logic [31:0] hi;
    bit error;
    $display("ingress: late timestamps");
    late_percent = 50;
    beat_percent = 80;
    stream_on = 1'b1;
    idle_cycles(2000);
    late_percent = 0;
    drain();
    ing_host.read(ING_NOW_LO, lo, error);
    ing_host.read(ING_NOW_HI, hi, error);
    check({hi, lo} == now_m, $sformatf("NOW reads %0d, expected %0d", {hi, lo}, now_m));
    sweeps_on = 1'b0;
    idle_cycles(10);
    ing_host.read(ING_TDONE_LO, lo, error);
    ing_host.read(ING_TDONE_HI, hi, error);
    check({hi, lo} == time_base.t_done, "TDONE disagrees with the policy unit");
    sweeps_on = 1'b1;
  endtask

  // Scrub slots: every 64 idle cycles, forced after SCRUB_FORCE_INTERVAL busy ones
  task automatic phase_scrub();
    longint unsigned earlier;
    longint unsigned forced_before;
    $display("ingress: scrub cadence");
    drain();
    idle_cycles(200);
    earlier = scrub_slots;
    min_scrub_gap = '1;
    idle_cycles(64 * 20);
    check(scrub_slots - earlier >= 19 && scrub_slots - earlier <= 21, $sformatf(
          "%0d idle scrub slots in %0d cycles", scrub_slots - earlier, 64 * 20));
    check(min_scrub_gap == SCRUB_IDLE_INTERVAL, $sformatf(
          "idle scrub slots %0d cycles apart", min_scrub_gap));

    // Continuous traffic: the next scrub is stolen
    forced_before = forced_scrubs;
    pop_percent = 100;
    beat_percent = 100;
    stream_on = 1'b1;
    earlier = scrub_slots;
    while (forced_scrubs == forced_before && cycle - last_scrub < SCRUB_FORCE_INTERVAL + 10) begin
      @(negedge clk);
    end
    check(forced_scrubs == forced_before + 1, "no forced scrub slot under traffic");
    min_scrub_gap = '1;
    while (forced_scrubs == forced_before + 1 && cycle - last_scrub < SCRUB_FORCE_INTERVAL + 10) begin
      @(negedge clk);
    end
    check(forced_scrubs == forced_before + 2 && min_scrub_gap == SCRUB_FORCE_INTERVAL, $sformatf(
          "forced scrub slots %0d cycles apart", min_scrub_gap));
  endtask

  // Register window errors
  task automatic phase_registers();
    bit error;
    logic [31:0] word;
    $display("ingress: register window");
    enable = 1'b1;
    ing_host.write(ING_CLS_SEED, 32'hDEAD_BEEF, error);
    check(error, "seed write while enabled should answer SLVERR");
    ing_host.write(ING_TEMPLATE + 12'h24, 32'hDEAD_BEEF, error);
    check(error, "template write while enabled should answer SLVERR");
    ing_host.read(ING_CLS_SEED, word, error);
    check(!error && word == cls_seed_m[31:0], "seed changed by a refused write");
    ing_host.read(ING_TEMPLATE + 12'h24, word, error);
    check(!error && word == template_m[1][63:32], "template changed by a refused write");
    ing_host.read(12'h040, word, error);
    check(error, "read of an unmapped offset");
    ing_host.read(ING_TEMPLATE + 12'h18, word, error);
    check(error, "read of template word 6");
    ing_host.write(12'h300, 32'h1, error);
    check(error, "write past the templates");
    ing_host.read(ING_NOW_HI | 12'h2, word, error);
    check(!error && word == now_m[63:32], "byte lane bits of the address are ignored");
  endtask

  // Reset in mid-traffic, then traffic again
  task automatic phase_reset();
    bit error;
    logic [31:0] word;
    $display("ingress: reset in mid-traffic");
    pop_percent = 70;
    beat_percent = 90;
    ctl_auto = 1'b1;
    ctl_percent = 50;
    stream_on = 1'b1;
    enable = 1'b1;
    idle_cycles($urandom_range(50, 150));
    stream_on = 1'b1;
    reset_block(3);
    ing_host.read(ING_NOW_LO, word, error);
    check(!error && word == '0, "NOW_LO in the first cycle after reset");
    while (cls_init_busy) @(negedge clk);
    idle_cycles(5);
    write_seeds_and_templates();
    for (int n = 0; n < 8; n++) begin
      place_key(random_req_key(), random_profile());
    end
    enable = 1'b1;
    pop_percent = 100;
    idle_cycles(1500);
  endtask

  initial begin
    ing_host = new(ingress_regs, clock, "ingress window");
    cls_host = new(classify_regs, clock, "classification window");
    ing_host.idle();
    cls_host.idle();
    req_tvalid = 1'b0;
    s_req_tdata = '0;
    dec_pop = 1'b0;
    resv.hold = 1'b0;
    pol_steal.req = 1'b0;
    ctl.valid = 1'b0;
    ctl_auto = 1'b0;
    enable = 1'b0;
    tb_init_ready = 1'b0;
    stream_on = 1'b0;
    beat_percent = 100;
    pop_percent = 100;
    ts_step = 60;
    sweeps_on = 1'b1;
    gate_cycles = 40;
    next_ts = 64'd1000;
    next_tag = '0;

    phase_init();
    phase_configure();
    phase_throughput(3000);
    phase_registers();
    phase_mixed(6000);
    phase_credits();
    phase_holds(2000);
    phase_gate();
    phase_gate_withdraw();
    phase_late();
    phase_mixed(3000);
    phase_scrub();
    phase_reset();
    drain();

    $display("ingress: %0d beats, %0d control requests, %0d scrub slots, %0d outputs checked",
             beats, ctl_slots, scrub_slots, fe_checked);
    $display(
        "ingress: %0d classification and %0d policy grants, %0d gate passes, %0d forced scrubs",
        cls_grants, pol_grants, gate_reqs, forced_scrubs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "timeout");
  end

endmodule
