// Bucket policy registers

class ldn_test_bucket_regs extends ldn_test_bucket_system;

  localparam logic [31:0] ALL_ONES = 32'hFFFF_FFFF;
  localparam logic [31:0] READ_COMMAND = 32'h8000_0000;
  localparam int LAST_POLICY = 4095;

  // Answer times of refused writes and read commands
  localparam int REFUSED_ANSWER = 7;
  localparam int READ_ANSWER = 15;

  // Policy as the staging registers show it after a read command
  typedef struct {
    policy_fields_t fields;
    logic [31:0]    flags_word;
    logic [31:0]    recip;
    logic [19:0]    label;
    logic [63:0]    start;
  } policy_view_t;

  // Window at now of each policy, kept by the test from the restart rule
  logic [19:0] track_label[int];
  logic [63:0] track_start[int];
  logic [63:0] track_window[int];
  logic [63:0] track_now;
  int label_reads;
  int lagging_reads;

  function new(ldn_env env);
    super.new(env);
    track_now = '0;
    label_reads = 0;
    lagging_reads = 0;
  endfunction

  function policy_fields_t make_fields(
      input int limit, input int soft_mark, input longint unsigned window, input int action,
      input bit count_denied, input int policy_type, input int burst);
    policy_fields_t fields;
    fields.limit = 24'(limit);
    fields.soft_mark = 24'(soft_mark);
    fields.window = 42'(window);
    fields.action = 2'(action);
    fields.count_denied = count_denied;
    fields.policy_type = 2'(policy_type);
    fields.burst = 24'(burst);
    return fields;
  endfunction

  function logic [31:0] flags_of(input policy_fields_t fields);
    return {22'd0, fields.policy_type, 3'd0, fields.count_denied, 2'b00, fields.action};
  endfunction

  function string fields_text(input policy_fields_t fields);
    return $sformatf(
        "limit %0d soft %0d W %0d action %0d count_denied %0d type %0d B %0d",
        fields.limit,
        fields.soft_mark,
        fields.window,
        fields.action,
        fields.count_denied,
        fields.policy_type,
        fields.burst
    );
  endfunction

  // Stage every field, then write the command. A burst word of -1 writes the field as it is.
  task write_policy(input int policy, input policy_fields_t fields,
                    input logic [1:0] resp = RESP_OKAY, input longint burst_word = -1);
    env.write(REG_POL_LIMIT, 32'(fields.limit));
    env.write(REG_POL_SOFT, 32'(fields.soft_mark));
    env.write(REG_POL_WINDOW_LO, fields.window[31:0]);
    env.write(REG_POL_WINDOW_HI, 32'(fields.window[41:32]));
    env.write(REG_POL_FLAGS, flags_of(fields));
    env.write(REG_POL_BURST, burst_word < 0 ? 32'(fields.burst) : 32'(burst_word));
    env.write(REG_POL_CMD, 32'(policy), resp);
  endtask

  // Load a policy with a read command and read every register of the window
  task view_policy(input int policy, output policy_view_t view);
    logic [31:0] low;
    logic [31:0] high;
    env.write(REG_POL_CMD, READ_COMMAND | 32'(policy));
    env.read(REG_POL_LIMIT, low);
    view.fields.limit = low[23:0];
    env.read(REG_POL_SOFT, low);
    view.fields.soft_mark = low[23:0];
    env.read(REG_POL_WINDOW_LO, low);
    env.read(REG_POL_WINDOW_HI, high);
    view.fields.window = {high[9:0], low};
    env.read(REG_POL_FLAGS, view.flags_word);
    view.fields.action = view.flags_word[1:0];
    view.fields.count_denied = view.flags_word[POL_FLAGS_COUNT_DENIED_BIT];
    view.fields.policy_type = view.flags_word[POL_FLAGS_TYPE_LSB+:2];
    env.read(REG_POL_BURST, low);
    view.fields.burst = low[23:0];
    env.read(REG_POL_RECIP, view.recip);
    env.read(REG_POL_LABEL, low);
    view.label = low[19:0];
    env.read64(REG_POL_START_LO, view.start);
  endtask

  // Every field and the reciprocal of a policy
  task expect_fields(input int policy, input policy_fields_t expected, input string what);
    policy_view_t view;
    view_policy(policy, view);
    env.sb.check(view.fields == expected, $sformatf(
                 "%s: policy %0d reads %s, test expected %s",
                 what,
                 policy,
                 fields_text(
                     view.fields
                 ),
                 fields_text(
                     expected
                 )
                 ));
    env.sb.check(view.recip == reciprocal(expected.window), $sformatf(
                 "%s: policy %0d reads reciprocal %h, test expected %h for W %0d",
                 what,
                 policy,
                 view.recip,
                 reciprocal(
                     expected.window
                 ),
                 expected.window
                 ));
  endtask

  // Label and start of the window that holds now, from POL_LABEL and POL_START
  task label_now(input int policy, output logic [19:0] label, output logic [63:0] start,
                 output logic [63:0] now);
    policy_view_t view;
    logic [63:0] steps;
    view_policy(policy, view);
    env.read64(REG_NOW_LO, now);
    env.sb.check(view.start <= now, $sformatf(
                 "policy %0d reads start %0d beyond now %0d", policy, view.start, now));
    steps = view.start <= now ? (now - view.start) / 64'(view.fields.window) : '0;
    label = view.label + 20'(steps);
    start = view.start + steps * 64'(view.fields.window);
    label_reads++;
    if (steps != 0) lagging_reads++;
  endtask

  // A write that restarts moves the label on by three and the start to now
  task expect_restart(input int policy, input bit restarted, input logic [19:0] label_before,
                      input logic [63:0] start_before, input string what);
    logic [19:0] label;
    logic [63:0] start;
    logic [63:0] now;
    logic [19:0] label_wanted;
    logic [63:0] start_wanted;
    label_now(policy, label, start, now);
    label_wanted = restarted ? label_before + 20'd3 : label_before;
    start_wanted = restarted ? now : start_before;
    env.sb.check(label == label_wanted && start == start_wanted, $sformatf(
                 "%s: policy %0d window at now %0d has label %0d start %0d, test expected %0d %0d",
                 what,
                 policy,
                 now,
                 label,
                 start,
                 label_wanted,
                 start_wanted
                 ));
  endtask

  // Write a policy and check the restart rule on its label
  task rewrite(input int policy, input policy_fields_t fields, input bit restarted,
               input string what, input logic [1:0] resp = RESP_OKAY);
    logic [19:0] label;
    logic [63:0] start;
    logic [63:0] now;
    label_now(policy, label, start, now);
    env.note($sformatf("%s, label %0d before", what, label));
    write_policy(policy, fields, resp);
    expect_restart(policy, restarted, label, start, what);
    if (restarted) track_restart(policy, now);
    if (resp == RESP_OKAY) track_window[policy] = 64'(fields.window);
  endtask

  // Restart rule, kept apart from the model
  function void track_policy(input int policy, input logic [19:0] label, input logic [63:0] start,
                             input longint unsigned window);
    track_label[policy]  = label;
    track_start[policy]  = start;
    track_window[policy] = 64'(window);
  endfunction

  function void track_roll(input int policy, input logic [63:0] t, output logic [19:0] label,
                           output logic [63:0] start);
    logic [63:0] steps;
    steps = (t - track_start[policy]) / track_window[policy];
    label = track_label[policy] + 20'(steps);
    start = track_start[policy] + steps * track_window[policy];
  endfunction

  function void track_restart(input int policy, input logic [63:0] now);
    logic [19:0] label;
    logic [63:0] start;
    track_roll(policy, now, label, start);
    track_label[policy] = label + 20'd3;
    track_start[policy] = now;
  endfunction

  function void track_request(input logic [63:0] ts);
    logic [63:0] t;
    t = ts > track_now ? ts : track_now;
    foreach (track_label[policy]) begin
      logic [19:0] label;
      logic [63:0] start;
      track_roll(policy, track_now, label, start);
      if (t >= start + 4 * track_window[policy]) begin
        track_label[policy] = label + 20'd3;
        track_start[policy] = t;
      end
    end
    track_now = t;
  endfunction

  task expect_tracked(input int policy, input string what);
    logic [19:0] label;
    logic [63:0] start;
    logic [63:0] now;
    logic [19:0] label_wanted;
    logic [63:0] start_wanted;
    label_now(policy, label, start, now);
    track_roll(policy, now, label_wanted, start_wanted);
    env.sb.check(now == track_now && label == label_wanted && start == start_wanted, $sformatf(
                 "%s: policy %0d at now %0d has label %0d start %0d, test expected %0d %0d at %0d",
                 what,
                 policy,
                 now,
                 label,
                 start,
                 label_wanted,
                 start_wanted,
                 track_now
                 ));
  endtask

  function logic [31:0] tracked_call(input logic [127:0] digest, input logic [19:0] tenant,
                                     input logic [63:0] ts, input int cost = 1);
    track_request(ts);
    return call(digest, tenant, ts, cost);
  endfunction

  // Read and write every policy register and its neighbours, and every type and B at its edges
  task test_bucket_reg_fields();
    logic [15:0] staging[6];
    logic [31:0] masks[6];
    logic [15:0] read_only[4];
    logic [15:0] holes[$];
    logic [31:0] value;
    logic [31:0] earlier[4];
    logic [31:0] reserved_seen;
    policy_fields_t fields;
    policy_fields_t kept;
    int limits[4];
    int probes[4];

    env.reset(4);
    env.wait_init();

    env.note("policies as reset leaves them");
    fields = make_fields(0, 0, MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 0);
    foreach (probes[i]) probes[i] = i == 0 ? 0 : i == 1 ? 1 : i == 2 ? 2048 : LAST_POLICY;
    foreach (probes[i]) begin
      logic [19:0] label;
      logic [63:0] start;
      logic [63:0] now;
      expect_fields(probes[i], fields, "after reset");
      label_now(probes[i], label, start, now);
      env.sb.check(label == 0 && start == 0 && now == 0, $sformatf(
                   "policy %0d after reset: label %0d start %0d now %0d, test expected zeros",
                   probes[i],
                   label,
                   start,
                   now
                   ));
    end

    env.note("identity and version ignore writes");
    env.read(REG_VERSION, value);
    env.sb.check(value == 32'h0001_0003, $sformatf("VERSION reads %h", value));
    env.write(REG_VERSION, ALL_ONES);
    env.read(REG_VERSION + 16'd2, value);
    env.sb.check(value == 32'h0001_0003, $sformatf("VERSION reads %h after a write", value));
    env.read(REG_CONFIG, value);
    env.sb.check(value[CONFIG_RETRY_BIT], $sformatf("CONFIG %h does not show the retry field", value));
    env.read(REG_ID, value);
    env.sb.check(value == 32'h4C44_4E52, $sformatf("ID reads %h", value));

    env.note("walk a one through every bit of each staging register");
    staging = '{
        REG_POL_LIMIT,
        REG_POL_SOFT,
        REG_POL_WINDOW_LO,
        REG_POL_WINDOW_HI,
        REG_POL_FLAGS,
        REG_POL_BURST
    };
    masks = '{32'h00FF_FFFF, 32'h00FF_FFFF, ALL_ONES, 32'h0000_03FF, 32'h0000_0313, 32'h00FF_FFFF};
    reserved_seen = '0;
    foreach (staging[r]) begin
      for (int position = -1; position < 32; position++) begin
        logic [31:0] pattern;
        pattern = position < 0 ? ALL_ONES : 32'd1 << position;
        env.write(staging[r], pattern);
        env.read(staging[r], value);
        env.sb.check(
            (value & masks[r]) == (pattern & masks[r]), $sformatf(
            "register %h written %h reads %h, fields %h", staging[r], pattern, value, masks[r]));
        if (position < 0) reserved_seen |= value & ~masks[r];
      end
      env.write(staging[r], 32'd0);
      env.read(staging[r], value);
      env.sb.check((value & masks[r]) == 0, $sformatf(
                   "register %h reads %h after a write of zero", staging[r], value));
    end
    env.note($sformatf("reserved bits seen set after writes of all ones: %h", reserved_seen));

    env.note("read-only registers of the policy window ignore writes");
    read_only = '{REG_POL_RECIP, REG_POL_LABEL, REG_POL_START_LO, REG_POL_START_HI};
    foreach (read_only[i]) env.read(read_only[i], earlier[i]);
    foreach (read_only[i]) env.write(read_only[i], ALL_ONES);
    foreach (read_only[i]) begin
      env.read(read_only[i], value);
      env.sb.check(value == earlier[i], $sformatf(
                   "register %h reads %h after a write, %h before", read_only[i], value, earlier[i]
                   ));
    end
    env.read(REG_POL_CMD, value);
    env.sb.check(value == 0, $sformatf("POL_CMD reads %h", value));

    env.note("addresses past POL_BURST answer DECERR and change nothing");
    env.write(REG_POL_BURST, 32'h00AB_CDEF);
    holes = '{
        16'h302C,
        16'h3030,
        16'h3034,
        16'h3038,
        16'h303C,
        16'h3040,
        16'h3080,
        16'h3100,
        16'h3800,
        16'h3FFC,
        16'h0020,
        16'h000C
    };
    foreach (holes[i]) begin
      env.read(holes[i], value, RESP_DECERR);
      env.write(holes[i], ALL_ONES, RESP_DECERR);
    end
    for (int offset = 0; offset < 4; offset++) begin
      env.read(REG_POL_BURST + 16'(offset), value);
      env.sb.check(value[23:0] == 24'hAB_CDEF, $sformatf(
                   "POL_BURST + %0d reads %h after the DECERR writes", offset, value));
    end
    env.write(REG_POL_BURST + 16'd3, 32'h0012_3456);
    env.read(REG_POL_BURST, value);
    env.sb.check(value[23:0] == 24'h12_3456, $sformatf(
                 "POL_BURST reads %h after a write at offset 3", value));

    env.note("every type code, with reserved flag bits set as well");
    kept = make_fields(10, 8, 10 * MS, ACTION_MARK, 1'b0, POLICY_SLIDING, 5);
    for (int code = 0; code < 4; code++) begin
      fields = kept;
      fields.policy_type = 2'(code);
      write_policy(7, fields, code == POLICY_RESERVED ? RESP_SLVERR : RESP_OKAY);
      if (code != POLICY_RESERVED) kept = fields;
      expect_fields(7, kept, $sformatf("type %0d", code));
    end
    fields = kept;
    fields.policy_type = 2'(POLICY_TOKEN);
    write_policy(7, fields);
    env.write(REG_POL_FLAGS, 32'hFFFF_FCFF | (32'(POLICY_TOKEN) << POL_FLAGS_TYPE_LSB));
    env.write(REG_POL_CMD, 32'd7);
    kept = fields;
    kept.action = 2'd3;
    kept.count_denied = 1'b1;
    expect_fields(7, kept, "token bucket written with every reserved flag bit set");

    env.note("B of 0, 1, limit and limit + 1 under each bucket type");
    limits = '{1, 10, 24'hFF_FFFF, 0};
    kept   = make_fields(0, 0, MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 0);
    foreach (limits[i]) begin
      for (int code = POLICY_TOKEN; code <= POLICY_GCRA; code++) begin
        int bursts[4];
        bursts = '{0, 1, limits[i], limits[i] + 1};
        foreach (bursts[j]) begin
          bit valid;
          string what;
          valid  = bursts[j] >= 1 && bursts[j] <= limits[i] && bursts[j] < (1 << 24);
          fields = make_fields(limits[i], limits[i], 2 * MS, ACTION_DENY, 1'b1, code, bursts[j]);
          what   = $sformatf("type %0d limit %0d B %0d", code, limits[i], bursts[j]);
          write_policy(8, fields, valid ? RESP_OKAY : RESP_SLVERR, bursts[j]);
          if (valid) kept = fields;
          env.read(REG_POL_BURST, value);
          env.sb.check(value[23:0] == 24'(bursts[j]), $sformatf(
                       "%s: POL_BURST reads %h after the command", what, value));
          expect_fields(8, kept, what);
        end
      end
    end

    env.note("a sliding window takes any B, also with limit 0");
    fields = make_fields(0, 0, MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 24'hFF_FFFF);
    write_policy(9, fields);
    expect_fields(9, fields, "sliding window with limit 0 and B of all ones");

    env.note("W at and beyond its range under bucket types");
    kept = make_fields(100, 50, MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 100);
    write_policy(10, kept);
    expect_fields(10, kept, "GCRA at the shortest W");
    fields = kept;
    fields.window = 42'd3_600_000_000_000;
    fields.policy_type = 2'(POLICY_TOKEN);
    write_policy(10, fields);
    kept = fields;
    expect_fields(10, kept, "token bucket at the longest W");
    for (int i = 0; i < 4; i++) begin
      longint unsigned windows[4];
      windows = '{64'd999_999, 64'd3_600_000_000_001, 64'h3FF_FFFF_FFFF, 64'd0};
      fields = kept;
      fields.window = 42'(windows[i]);
      fields.policy_type = 2'(i % 2 == 0 ? POLICY_GCRA : POLICY_TOKEN);
      write_policy(10, fields, RESP_SLVERR);
      expect_fields(10, kept, $sformatf("bucket write with W %0d", windows[i]));
    end

    env.note("every field at its widest on the last policy");
    fields = make_fields(24'hFF_FFFF, 24'hFF_FFFF, 64'd3_600_000_000_000, 3, 1'b1, POLICY_GCRA,
                         24'hFF_FFFF);
    write_policy(LAST_POLICY, fields);
    expect_fields(LAST_POLICY, fields, "widest fields");
    env.write(REG_POL_CMD, 32'hFFFF_F000 | 32'(LAST_POLICY));
    env.read(REG_POL_BURST, value);
    env.sb.check(value[23:0] == 24'hFF_FFFF, $sformatf(
                 "read command with bits 30:12 set loads B %h", value));
    env.wait_settled();
  endtask

  // Refused writes leave the policy, its windows and its buckets as they were
  task test_bucket_reg_refused();
    policy_fields_t fields[4];
    logic [19:0] label[4];
    logic [63:0] start[4];
    logic [63:0] now;
    logic [34:0] stored[2];
    logic [31:0] tags[$];
    logic [63:0] ts;
    int refused;

    bucket_bring_up();
    fields[1] = make_fields(10, 10, 10 * MS, ACTION_ALLOW, 1'b0, POLICY_TOKEN, 5);
    fields[2] = make_fields(20, 20, 10 * MS, ACTION_DENY, 1'b1, POLICY_GCRA, 4);
    fields[3] = make_fields(6, 6, 10 * MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 0);
    for (int policy = 1; policy <= 3; policy++) write_policy(policy, fields[policy]);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    place_single(TENANT_C, 3);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_B, 10 * MS);
    add_key(TENANT_C, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("three calls on the token bucket, two on the GCRA and the sliding window");
    ts = ANCHOR_TS + 500_000;
    for (int i = 0; i < 3; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    for (int i = 0; i < 2; i++) void'(call(digests[1], TENANT_B, ts));
    for (int i = 0; i < 2; i++) void'(call(digests[2], TENANT_C, ts));
    env.drain();
    expect_decision(tags[2], "third token call", ALLOW, 0, 2, -1);
    read_bucket(0, 0, stored[0]);
    read_bucket(1, 0, stored[1]);
    for (int policy = 1; policy <= 3; policy++)
      label_now(policy, label[policy], start[policy], now);

    refused = 0;
    for (int attempt = 0; attempt < 9; attempt++) begin
      int policy;
      string what;
      policy = attempt < 4 ? 1 : attempt < 6 ? 2 : 3;
      env.write(REG_POL_CMD, READ_COMMAND | 32'(policy));
      case (attempt)
        0: begin
          what = "token bucket limit lowered below B";
          env.write(REG_POL_LIMIT, 32'd4);
        end
        1: begin
          what = "token bucket given the reserved type";
          env.write(REG_POL_FLAGS, 32'(POLICY_RESERVED) << POL_FLAGS_TYPE_LSB);
        end
        2: begin
          what = "token bucket B above limit";
          env.write(REG_POL_BURST, 32'd11);
        end
        3: begin
          what = "token bucket W below 1 ms";
          env.write(REG_POL_WINDOW_LO, 32'd999_999);
        end
        4: begin
          what = "GCRA limit lowered below B";
          env.write(REG_POL_LIMIT, 32'd3);
        end
        5: begin
          what = "GCRA B of zero";
          env.write(REG_POL_BURST, 32'd0);
        end
        6: begin
          what = "sliding window turned token bucket with B of zero";
          env.write(REG_POL_FLAGS, 32'(POLICY_TOKEN) << POL_FLAGS_TYPE_LSB);
        end
        7: begin
          what = "sliding window turned GCRA with B above limit";
          env.write(REG_POL_BURST, 32'd7);
          env.write(REG_POL_FLAGS, 32'(POLICY_GCRA) << POL_FLAGS_TYPE_LSB);
        end
        default: begin
          what = "sliding window turned GCRA with limit 0";
          env.write(REG_POL_LIMIT, 32'd0);
          env.write(REG_POL_BURST, 32'd1);
          env.write(REG_POL_FLAGS, 32'(POLICY_GCRA) << POL_FLAGS_TYPE_LSB);
        end
      endcase
      env.note(what);
      env.write(REG_POL_CMD, 32'(policy), RESP_SLVERR);
      refused++;
      expect_fields(policy, fields[policy], what);
      expect_restart(policy, 1'b0, label[policy], start[policy], what);
    end
    expect_bucket(0, 0, stored[0]);
    expect_bucket(1, 0, stored[1]);
    env.counter_request(digests[2], TENANT_C, ROUTE_A, METHOD_GET, 1'b0);

    env.note("calls go on from the same buckets");
    tags.delete();
    ts = ANCHOR_TS + 600_000;
    for (int i = 0; i < 3; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    for (int i = 0; i < 3; i++) void'(call(digests[1], TENANT_B, ts));
    for (int i = 0; i < 5; i++) void'(call(digests[2], TENANT_C, ts));
    env.drain();
    expect_decision(tags[0], "fourth token call", ALLOW, 0, 1, -1);
    expect_decision(tags[1], "fifth token call", ALLOW, 0, 0, -1);
    expect_decision(tags[2], "sixth token call", DENY, 0, 0, -1);

    env.note("an accepted write of the soft mark alone keeps the buckets");
    read_bucket(0, 0, stored[0]);
    fields[1].soft_mark = 24'd2;
    write_policy(1, fields[1]);
    expect_bucket(0, 0, stored[0]);
    expect_restart(1, 1'b0, label[1], start[1], "soft mark of the token bucket");
    tags.delete();
    tags.push_back(call(digests[0], TENANT_A, ts + 1));
    env.drain();
    expect_decision(tags[0], "token call after the soft mark write", DENY, 0, 0, -1);

    env.note("an accepted write of the limit refills the buckets");
    label_now(1, label[1], start[1], now);
    fields[1].limit = 24'd12;
    write_policy(1, fields[1]);
    expect_restart(1, 1'b1, label[1], start[1], "limit of the token bucket");
    tags.delete();
    tags.push_back(call(digests[0], TENANT_A, now));
    env.drain();
    expect_decision(tags[0], "token call after the restart", ALLOW, 0, 4, -1);
    env.note($sformatf("%0d refused writes checked", refused));
  endtask

  // The restart label rule for every kind of policy write, and for traffic
  task test_bucket_reg_restart();
    policy_fields_t fields;
    logic [31:0] tags[$];
    logic [63:0] now;
    logic [63:0] ts;
    int restarts;

    bucket_bring_up();
    for (int policy = 1; policy <= 3; policy++) track_policy(policy, 20'd0, '0, MS);
    fields = make_fields(10, 10, 10 * MS, ACTION_ALLOW, 1'b0, POLICY_TOKEN, 5);
    rewrite(1, fields, 1'b1, "token bucket over the reset policy");
    rewrite(2, make_fields(20, 20, 10 * MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 4), 1'b1,
            "GCRA over the reset policy");
    rewrite(3, make_fields(6, 6, 1000 * MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 0), 1'b1,
            "sliding window over the reset policy");
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    place_single(TENANT_C, 3);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_B, 10 * MS);
    add_key(TENANT_C, 1000 * MS);
    env.enable(1'b1);

    env.note("the anchor request restarts every policy");
    track_policy(0, 20'd0, '0, MS);
    track_policy(LAST_POLICY, 20'd0, '0, MS);
    track_request(ANCHOR_TS);
    anchor();
    expect_tracked(0, "untouched policy 0 after the anchor");
    expect_tracked(LAST_POLICY, "untouched last policy after the anchor");
    for (int policy = 1; policy <= 3; policy++) expect_tracked(policy, "after the anchor");
    track_label.delete(0);
    track_label.delete(LAST_POLICY);

    env.note("drain the token bucket");
    ts = ANCHOR_TS + 100;
    for (int i = 0; i < 5; i++) tags.push_back(tracked_call(digests[0], TENANT_A, ts));
    env.drain();
    expect_decision(tags[4], "fifth token call", ALLOW, 0, 0, -1);

    env.note("writes that keep the windows");
    fields.soft_mark = 24'd3;
    rewrite(1, fields, 1'b0, "soft mark changed");
    fields.action = 2'(ACTION_DENY);
    fields.count_denied = 1'b1;
    rewrite(1, fields, 1'b0, "action and count_denied changed");
    rewrite(1, fields, 1'b0, "same fields written again");
    rewrite(1, make_fields(10, 3, 10 * MS, ACTION_DENY, 1'b1, POLICY_TOKEN, 0), 1'b0,
            "refused B of zero", RESP_SLVERR);
    tags.delete();
    tags.push_back(tracked_call(digests[0], TENANT_A, ts + 1));
    env.drain();
    expect_decision(tags[0], "token call after writes that keep the windows", DENY, 0, 0, -1);

    env.note("writes that restart the token bucket, each one refilling it");
    for (int step = 0; step < 5; step++) begin
      string what;
      case (step)
        0: begin
          fields.limit = 24'd12;
          what = "limit changed";
        end
        1: begin
          fields.burst = 24'd6;
          what = "B changed";
        end
        2: begin
          fields.window = 42'(20 * MS);
          what = "W changed";
        end
        3: begin
          fields.policy_type = 2'(POLICY_GCRA);
          what = "type changed to GCRA";
        end
        default: begin
          fields.policy_type = 2'(POLICY_TOKEN);
          what = "type changed back to token bucket";
        end
      endcase
      env.read64(REG_NOW_LO, now);
      rewrite(1, fields, 1'b1, what);
      tags.delete();
      tags.push_back(tracked_call(digests[0], TENANT_A, now));
      env.drain();
      expect_decision(tags[0], $sformatf("first call after %s", what), ALLOW, 0, fields.burst - 1,
                      -1);
    end

    env.note("a restart from the middle of a later window");
    ts = track_now + 25 * MS + 1234;
    tags.delete();
    tags.push_back(tracked_call(digests[0], TENANT_A, ts));
    env.drain();
    expect_tracked(1, "two and a half windows on, no restart");
    expect_tracked(2, "GCRA a few windows on");
    fields.burst = 24'd5;
    rewrite(1, fields, 1'b1, "B changed two windows after the start");

    env.note("a sliding window restarts on W and type only");
    rewrite(3, make_fields(9, 2, 1000 * MS, ACTION_MARK, 1'b1, POLICY_SLIDING, 0), 1'b0,
            "sliding limit, soft mark, action and count_denied changed");
    rewrite(3, make_fields(9, 2, 1000 * MS, ACTION_MARK, 1'b1, POLICY_SLIDING, 77), 1'b0,
            "sliding B changed");
    rewrite(3, make_fields(9, 2, 500 * MS, ACTION_MARK, 1'b1, POLICY_SLIDING, 77), 1'b1,
            "sliding W changed");
    rewrite(3, make_fields(9, 2, 500 * MS, ACTION_MARK, 1'b1, POLICY_GCRA, 7), 1'b1,
            "sliding window turned GCRA");
    rewrite(3, make_fields(9, 2, 500 * MS, ACTION_MARK, 1'b1, POLICY_SLIDING, 7), 1'b1,
            "GCRA turned sliding window");

    env.note("six restarts in a row on one policy");
    restarts = 0;
    for (int step = 0; step < 6; step++) begin
      rewrite(2, make_fields(20, 20, (11 + step) * MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 4), 1'b1,
              $sformatf("GCRA W %0d ms", 11 + step));
      restarts++;
    end
    env.note($sformatf("%0d restarts in a row", restarts));
    expect_tracked(1, "token bucket after the GCRA restarts");
    expect_tracked(3, "sliding window after the GCRA restarts");

    // The gate beat goes ahead of the write, so the write restarts from the beat's window
    env.note("a restarting gate beat, then a write in its pass that restarts the GCRA");
    ts = track_now + 70 * MS;
    tags.delete();
    tags.push_back(tracked_call(digests[1], TENANT_B, ts));
    env.wait_cycles(50);
    env.sb.check(env.sb.expected.size() == 0 && env.req.idle() && env.sb.stream_now == ts,
                 "the gate beat was not taken and decided at once");
    write_policy(2, make_fields(20, 20, 9 * MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 4));
    track_restart(2, track_now);
    track_window[2] = 64'(9 * MS);
    env.drain();
    for (int policy = 1; policy <= 3; policy++) expect_tracked(policy, "after the gate beat");
    expect_decision(tags[0], "GCRA gate beat", ALLOW, 0, 3, -1);
    env.note(
        $sformatf(
        "%0d of %0d label reads showed a window before the one at now", lagging_reads, label_reads
        ));
  endtask

  // Labels of every tier's policy in a counter read, against the tracker
  task expect_counter_labels(input logic [127:0] key, input logic [19:0] tenant,
                             input int policies[3], input string what);
    env.counter_request(key, tenant, ROUTE_A, METHOD_GET, 1'b0);
    for (int tier = 0; tier < env.num_tiers; tier++) begin
      logic [31:0] value;
      logic [19:0] label;
      logic [63:0] start;
      env.read(REG_CTR_RESULT + CTR_RESULT_STRIDE * 16'(tier) + CTR_LABEL_OFFSET, value);
      track_roll(policies[tier], track_now, label, start);
      env.sb.check(value[19:0] == label, $sformatf(
                   "%s: CTR_LABEL of tier %0d reads %0d for policy %0d, test expected %0d",
                   what,
                   tier,
                   value[19:0],
                   policies[tier],
                   label
                   ));
    end
  endtask

  // Restarts by traffic and by writes on several policies and tiers, with labels read back
  task test_bucket_reg_labels();
    logic [127:0] keys[8];
    longint unsigned policy_windows[6];
    int policy_types[6];
    policy_fields_t state[6];
    int profile_a[3];
    int profile_b[3];
    logic [63:0] t;
    int rounds;
    int jumps;
    int restarts;
    int quiet_writes;

    rounds = 12;
    void'($value$plusargs("rounds=%d", rounds));
    foreach (keys[i]) keys[i] = env.random_digest();
    bucket_bring_up();
    policy_windows = '{MS, 3 * MS, 10 * MS, 7 * MS, 2 * MS, 40 * MS};
    policy_types = '{
        POLICY_TOKEN,
        POLICY_GCRA,
        POLICY_SLIDING,
        POLICY_GCRA,
        POLICY_TOKEN,
        POLICY_SLIDING
    };
    foreach (policy_windows[i]) begin
      track_policy(i + 1, 20'd0, '0, MS);
      state[i] = make_fields(30, 20, policy_windows[i], ACTION_ALLOW, 1'b0, policy_types[i], 8);
      rewrite(i + 1, state[i], 1'b1, $sformatf("policy %0d of type %0d", i + 1, policy_types[i]));
    end
    profile_a = '{1, 2, 3};
    profile_b = '{4, 5, 6};
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE
                      ));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 4, TEMPLATE_DIGEST, 5, TEMPLATE_DIGEST, 6, TEMPLATE_ALL));
    env.enable(1'b1);

    t = START_TS;
    jumps = 0;
    restarts = 0;
    quiet_writes = 0;
    for (int round = 0; round < rounds; round++) begin
      int count;
      int index;
      policy_fields_t fields;
      env.note($sformatf("round %0d from %0d", round, t));

      // Send traffic with steps, jumps of four windows or more and late timestamps
      count = $urandom_range(60, 20);
      for (int i = 0; i < count; i++) begin
        int choice;
        choice = $urandom_range(99);
        if (choice < 3) begin
          t = t + $urandom_range(45 * MS, 4 * MS);
          jumps++;
        end else if (choice < 8) begin
          t = t + $urandom_range(3 * MS, MS / 2);
        end else begin
          t = t + $urandom_range(20_000);
        end
        void'(tracked_call(
            keys[$urandom_range(
                7
            )],
            $urandom_range(
                1
            ) ? TENANT_A : TENANT_B,
            choice < 10 ? t - $urandom_range(
                50_000
            ) : t,
            $urandom_range(
                3)
        ));
      end

      // Change a soft mark while the traffic runs, which keeps the windows wherever it lands
      index = $urandom_range(5);
      state[index].soft_mark = 24'($urandom_range(30));
      env.wait_cycles($urandom_range(40));
      write_policy(index + 1, state[index]);
      quiet_writes++;
      env.drain();
      for (int policy = 1; policy <= 6; policy++) begin
        expect_tracked(policy, $sformatf("round %0d", round));
      end
      expect_counter_labels(keys[$urandom_range(7)], TENANT_A, profile_a, $sformatf(
                            "round %0d", round));
      expect_counter_labels(keys[$urandom_range(7)], TENANT_B, profile_b, $sformatf(
                            "round %0d", round));

      // Rewrite one or two policies on the idle block, restarting them or not by the rule
      for (int write = 0; write < 1 + (round % 2); write++) begin
        bit restarted;
        index  = $urandom_range(5);
        fields = state[index];
        if ($urandom_range(1)) fields.window = 42'(64'($urandom_range(20, 1)) * MS);
        if ($urandom_range(1)) fields.burst = 24'($urandom_range(30, 1));
        if ($urandom_range(1)) fields.limit = 24'($urandom_range(40, 30));
        restarted = fields.window != state[index].window || (policy_types[index] != POLICY_SLIDING
            && (fields.limit != state[index].limit || fields.burst != state[index].burst));
        rewrite(index + 1, fields, restarted, $sformatf(
                "round %0d: policy %0d written", round, index + 1));
        state[index] = fields;
        if (restarted) restarts++;
      end
    end
    env.note($sformatf(
             "%0d rounds, %0d time jumps, %0d soft mark writes in traffic, %0d restarts by a write",
             rounds,
             jumps,
             quiet_writes,
             restarts
             ));
    env.note(
        $sformatf(
        "%0d of %0d label reads showed a window before the one at now", lagging_reads, label_reads
        ));
    expect_hits(COVER_RESTART, "restart by traffic");
    expect_hits(COVER_BUCKET_RESTART, "bucket restart by a write");
  endtask

  // Time from the later of AW and W to BVALID of one command, with the response checked
  task time_command(input logic [31:0] data, input logic [1:0] resp, output int latency);
    int aw_at;
    int w_at;
    int b_at;
    aw_at = -1;
    w_at  = -1;
    b_at  = -1;
    fork
      env.write(REG_POL_CMD, data, resp);
      begin
        int count;
        count = 0;
        while (b_at < 0) begin
          @(posedge env.vif.clk);
          count++;
          if (aw_at < 0 && env.vif.s_axil_awvalid && env.vif.s_axil_awready) aw_at = count;
          if (w_at < 0 && env.vif.s_axil_wvalid && env.vif.s_axil_wready) w_at = count;
          if (aw_at >= 0 && w_at >= 0 && env.vif.s_axil_bvalid) b_at = count;
        end
      end
    join
    latency = b_at - (aw_at > w_at ? aw_at : w_at);
  endtask

  // A bucket command written during initialization, answered within 97 cycles of the end. The
  // end is bracketed by STATUS reads, so only an answer later than 97 cycles after the first
  // read that saw init_done is surely late.
  task init_write_time();
    longint answered;
    longint last_clear;
    longint first_set;
    bit done;
    env.reset(4);
    done = 1'b0;
    last_clear = 0;
    first_set = 0;
    fork
      begin
        write_policy(20, make_fields(50, 50, 3 * MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 5));
        answered = env.sb.cycle;
      end
      while (!done) begin
        logic [31:0] status;
        longint issued;
        issued = env.sb.cycle;
        env.read(REG_STATUS, status);
        if (status[STATUS_INIT_DONE_BIT]) begin
          first_set = env.sb.cycle;
          done = 1'b1;
        end else begin
          last_clear = issued;
        end
      end
    join
    env.sb.check(answered - first_set <= POLICY_ANSWER_MAX, $sformatf(
                 "command during initialization answered %0d cycles after init_done was seen",
                 answered - first_set
                 ));
    env.figure($sformatf(
               "bucket command during initialization: answered %0d to %0d cycles after init_done rose",
               answered - first_set,
               answered - last_clear
               ));
    env.wait_settled();
    expect_fields(20, make_fields(50, 50, 3 * MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 5),
                  "written during initialization");
  endtask

  // Write time of every kind of policy command, idle and in traffic, with AW and W apart
  task test_bucket_reg_write_time();
    logic [127:0] keys[16];
    policy_fields_t fields[4];
    policy_fields_t current;
    string kinds[$];
    int latency;
    int accepted_low;
    int accepted_high;
    int refused_low;
    int refused_high;
    int read_low;
    int read_high;

    foreach (keys[i]) keys[i] = env.random_digest();
    init_write_time();
    bucket_bring_up();
    fields[1] = make_fields(1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b0, POLICY_TOKEN, 1000);
    fields[2] = make_fields(1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b0, POLICY_GCRA, 1000);
    fields[3] = make_fields(1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b0, POLICY_SLIDING, 0);
    for (int policy = 1; policy <= 3; policy++) write_policy(policy, fields[policy]);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE
                      ));
    env.enable(1'b1);
    kinds = '{
        "token bucket soft mark",
        "token bucket limit",
        "token bucket B",
        "token bucket W",
        "token bucket to GCRA",
        "GCRA to sliding window",
        "sliding window to token bucket",
        "same fields again",
        "refused reserved type",
        "refused B of zero",
        "refused B above limit",
        "refused W"
    };

    for (int phase = 0; phase < 2; phase++) begin
      accepted_low = 1 << 30;
      accepted_high = 0;
      refused_low = 1 << 30;
      refused_high = 0;
      read_low = 1 << 30;
      read_high = 0;
      env.axil.max_delay = phase == 0 ? 2 : 12;
      if (phase == 1) begin
        env.note("one gate beat and its pass, then traffic at up to one request a cycle");
        env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS);
        env.drain();
        wait_pass_end();
        for (int i = 0; i < 8000; i++) begin
          env.send(keys[$urandom_range(15)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                   START_TS + 1000 + 64'(i) * 20);
        end
        env.wait_cycles(100);
      end
      current = make_fields(1000, 900, 5 * MS, ACTION_ALLOW, 1'b0, POLICY_TOKEN, 500);
      write_policy(8, current);
      foreach (kinds[k]) begin
        policy_fields_t staged;
        logic [1:0] resp;

        // Each kind changes the policy that the previous accepted write left
        staged = current;
        case (k)
          0: staged.soft_mark = current.soft_mark + 24'd1;
          1: staged.limit = current.limit + 24'd1;
          2: staged.burst = current.burst - 24'd1;
          3: staged.window = current.window + 42'(MS);
          4: staged.policy_type = 2'(POLICY_GCRA);
          5: staged.policy_type = 2'(POLICY_SLIDING);
          6: staged.policy_type = 2'(POLICY_TOKEN);
          7: ;
          8: staged.policy_type = 2'(POLICY_RESERVED);
          9: staged.burst = 24'd0;
          10: staged.burst = current.limit + 24'd1;
          default: staged.window = 42'(WINDOW_MAX + 1);
        endcase
        resp = k >= 8 ? RESP_SLVERR : RESP_OKAY;
        if (resp == RESP_OKAY) current = staged;
        env.write(REG_POL_LIMIT, 32'(staged.limit));
        env.write(REG_POL_SOFT, 32'(staged.soft_mark));
        env.write(REG_POL_WINDOW_LO, staged.window[31:0]);
        env.write(REG_POL_WINDOW_HI, 32'(staged.window[41:32]));
        env.write(REG_POL_FLAGS, flags_of(staged));
        env.write(REG_POL_BURST, 32'(staged.burst));
        time_command(32'd8, resp, latency);
        env.note($sformatf("%s: BVALID %0d cycles after AW and W", kinds[k], latency));
        if (resp == RESP_OKAY) begin
          env.sb.check(latency >= POLICY_ANSWER_MIN && latency <= POLICY_ANSWER_MAX, $sformatf(
                       "%s write (%s) answered after %0d cycles, expected %0d or %0d",
                       phase == 0 ? string'("idle") : string'("in traffic"),
                       kinds[k],
                       latency,
                       POLICY_ANSWER_MIN,
                       POLICY_ANSWER_MAX
                       ));
          if (latency < accepted_low) accepted_low = latency;
          if (latency > accepted_high) accepted_high = latency;
        end else begin
          env.sb.check(latency == REFUSED_ANSWER, $sformatf(
                       "%s refused write answered after %0d cycles, expected %0d",
                       kinds[k],
                       latency,
                       REFUSED_ANSWER
                       ));
          if (latency < refused_low) refused_low = latency;
          if (latency > refused_high) refused_high = latency;
        end

        // Read commands wait only for a stolen slot, so traffic may add cycles
        time_command(READ_COMMAND | 32'd8, RESP_OKAY, latency);
        env.sb.check(phase == 0 ? latency == READ_ANSWER : latency >= READ_ANSWER, $sformatf(
                     "read command after %s answered after %0d cycles, expected %s%0d",
                     kinds[k],
                     latency,
                     phase == 0 ? "" : "at least ",
                     READ_ANSWER
                     ));
        if (latency < read_low) read_low = latency;
        if (latency > read_high) read_high = latency;
      end
      env.figure($sformatf(
                 "policy commands %s: accepted writes %0d to %0d cycles, refused writes %0d to %0d, reads %0d to %0d",
                 phase == 0 ? string'("on an idle block") : string'("in traffic"),
                 accepted_low,
                 accepted_high,
                 refused_low,
                 refused_high,
                 read_low,
                 read_high
                 ));
    end
    env.axil.max_delay = 2;
    env.drain();
    env.policy_read(8);
  endtask

endclass
