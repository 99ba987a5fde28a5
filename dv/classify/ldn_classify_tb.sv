// Classification table unit test

module ldn_classify_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_fe_model_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned LOOKUP_DELAY = 4;
  localparam int unsigned INIT_CYCLES = CLS_ROWS;
  localparam int unsigned RANDOM_KEYS = 300;
  localparam string VECTOR_FILE = "dv/tests/cases/hash_vectors.txt";
  localparam int TARGET_TCAM = 4;
  localparam logic [11:0] CLS_MASK_TENANT = 12'h018;
  localparam logic [11:0] CLS_MASK_ROUTE_METHOD = 12'h01C;
  localparam logic [11:0] UNMAPPED_OFFSET = 12'h020;

  typedef struct {
    bit       valid;
    cls_key_t value;
    cls_key_t mask;
    profile_t profile;
  } tcam_entry_m;

  typedef struct {
    longint unsigned due;
    cls_key_t        key;
    profile_t        expected;
  } lookup_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_busy;
  longint unsigned cycle = 0;

  ldn_cls_if cls ();
  ldn_reg_if regs ();
  ldn_steal_if steal ();
  ldn_fe_tb_clk_if clock (.clk(clk));

  ldn_classify u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cls      (cls),
      .regs     (regs),
      .steal    (steal),
      .init_busy(init_busy)
  );

  // Model state
  cls_table_model table_model = new();
  reg_host host;
  logic [127:0] seed;
  cls_key_t staged_key;
  profile_t staged_profile;
  bit staged_valid;
  cls_key_t staged_mask;
  tcam_entry_m tcam_model[CLS_TCAM_ENTRIES];
  int tcam_used[$];

  // Command handed to the slot model
  bit cmd_pending;
  int cmd_target;
  int cmd_index;
  bit cmd_read;
  cls_entry_m cmd_entry;
  cls_entry_m read_expected;
  tcam_entry_m read_tcam;

  // Keys forced into the slots just ahead of and just behind a grant
  bit neighbours_on;
  cls_key_t ahead_key;
  cls_key_t behind_key;
  int unsigned since_gnt = 100;
  int unsigned neighbours_checked;

  // Slot and lookup models
  bit lookups_on;
  int unsigned lookup_percent;
  int unsigned grant_delay;
  int unsigned req_cycles;
  bit granted;
  bit gnt_last;
  bit rsp_seen;
  cls_key_t key_pool[$];
  cls_key_t focus_pool[$];
  lookup_t lookups[$];
  int unsigned lookups_checked;
  int unsigned grants;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic cls_key_t random_key();
    return cls_key_t'({$urandom, $urandom});
  endfunction

  // Exact match first, then the lowest matching valid TCAM entry, then the default
  function automatic profile_t expected_profile(input cls_key_t key);
    cls_entry_m entry;
    bit exact;
    entry = table_model.get(TARGET_WAY0, int'(bucket0(seed, key)));
    exact = entry.valid && entry.key == key;
    entry = table_model.get(TARGET_WAY1, int'(bucket1(seed, key)));
    exact |= entry.valid && entry.key == key;
    for (int i = 0; i < 8; i++) begin
      exact |= table_model.stash[i].valid && table_model.stash[i].key == key;
    end
    if (exact) return table_model.lookup(seed, key);
    for (int i = 0; i < CLS_TCAM_ENTRIES; i++) begin
      if (tcam_model[i].valid && ((key ^ tcam_model[i].value) & tcam_model[i].mask) == '0) begin
        return tcam_model[i].profile;
      end
    end
    return table_model.default_profile;
  endfunction

  // A key that one of the written TCAM entries covers
  function automatic cls_key_t tcam_key();
    tcam_entry_m entry;
    entry = tcam_model[tcam_used[$urandom_range(tcam_used.size()-1)]];
    return (random_key() & ~entry.mask) | (entry.value & entry.mask);
  endfunction

  function automatic void clear_tcam_model();
    foreach (tcam_model[i]) begin
      tcam_model[i] = '{valid: 1'b0, value: '0, mask: '0, profile: '0};
    end
    tcam_used.delete();
  endfunction

  // Ingress stand-in: grant stolen slots, issue lookups, check profiles at stage 5
  always @(negedge clk) begin
    lookup_t lookup;
    bit      gnt_now;

    if (!rst_n) begin
      lookups.delete();
      gnt_last = 1'b0;
    end

    // Profiles due in this cycle
    while (lookups.size() != 0 && lookups[0].due == cycle) begin
      lookup = lookups.pop_front();
      lookups_checked++;
      check(cls.profile == lookup.expected, $sformatf(
            "lookup of key %010h: profile %h, expected %h", lookup.key, cls.profile, lookup.expected
            ));
    end
    if (lookups.size() != 0 && lookups[0].due < cycle) begin
      check(1'b0, "lookup check missed its cycle");
      lookups.delete();
    end

    // Grant a waiting request after a random delay
    gnt_now = 1'b0;
    if (!rst_n) begin
      granted = 1'b0;
      req_cycles = 0;
    end else if (steal.req && !granted) begin
      req_cycles++;
      if (req_cycles > grant_delay) begin
        gnt_now = 1'b1;
        granted = 1'b1;
        grant_delay = $urandom_range(1, 6);
      end
    end else if (!steal.req) begin
      granted = 1'b0;
      req_cycles = 0;
    end
    steal.gnt = gnt_now;

    // Count cycles from the last grant
    if (gnt_now) begin
      since_gnt = 0;
    end else if (since_gnt < 100) begin
      since_gnt++;
    end

    // Issue a lookup unless the previous cycle was the stolen slot. In neighbour mode
    // the slots just ahead of and just behind the stolen one carry the chosen keys.
    cls.req_valid = 1'b0;
    if (rst_n && lookups_on && !init_busy && !gnt_last && ($urandom_range(
            99
        ) < lookup_percent || (neighbours_on && since_gnt inside {0, 2}))) begin
      if (neighbours_on && since_gnt == 0) begin
        lookup.key = ahead_key;
        neighbours_checked++;
      end else if (neighbours_on && since_gnt == 2) begin
        lookup.key = behind_key;
        neighbours_checked++;
      end else if (focus_pool.size() != 0 && $urandom_range(99) < 60) begin
        lookup.key = focus_pool[$urandom_range(focus_pool.size()-1)];
      end else if (tcam_used.size() != 0 && $urandom_range(99) < 30) begin
        lookup.key = tcam_key();
      end else if (key_pool.size() != 0 && $urandom_range(99) < 70) begin
        lookup.key = key_pool[$urandom_range(key_pool.size()-1)];
      end else begin
        lookup.key = random_key();
      end
      lookup.due = cycle + LOOKUP_DELAY;
      lookup.expected = expected_profile(lookup.key);
      {cls.req_method, cls.req_route, cls.req_tenant} = lookup.key;
      cls.req_valid = 1'b1;
      lookups.push_back(lookup);
    end
    gnt_last = gnt_now;

    // The command lands in its slot, after the lookups of earlier slots
    if (gnt_now) begin
      grants++;
      check(cmd_pending, "grant without a command");
      if (cmd_target == TARGET_TCAM && cmd_read) begin
        read_tcam = tcam_model[cmd_index];
      end else if (cmd_target == TARGET_TCAM) begin
        tcam_model[cmd_index] = '{
            valid: cmd_entry.valid,
            value: cmd_entry.key,
            mask: staged_mask,
            profile: cmd_entry.profile
        };
        if (!(cmd_index inside {tcam_used})) tcam_used.push_back(cmd_index);
      end else if (cmd_read) begin
        read_expected = table_model.get(cmd_target, cmd_index);
      end else begin
        table_model.put(cmd_target, cmd_index, cmd_entry);
      end
      cmd_pending = 1'b0;
    end
  end

  // The request stays up through the response and drops after it
  always @(negedge clk) begin
    if (!rst_n) begin
      rsp_seen = 1'b0;
    end else if (regs.rsp_valid && granted) begin
      check(steal.req, "slot request dropped before the response");
      rsp_seen = 1'b1;
    end else if (rsp_seen) begin
      check(!steal.req, "slot request held after the response");
      rsp_seen = 1'b0;
    end
  end

  task automatic expect_ok(input bit error, input string what);
    check(!error, $sformatf("%s answered with an error", what));
  endtask

  // Stage a whole entry
  task automatic stage(input cls_key_t key, input profile_t profile, input bit valid);
    bit error;
    host.write(CLS_TENANT, 32'(key[19:0]), error);
    expect_ok(error, "CLS_TENANT write");
    host.write(CLS_ROUTE_METHOD, 32'(key[39:20]), error);
    expect_ok(error, "CLS_ROUTE_METHOD write");
    host.write(CLS_PROF0, prof0_word(profile), error);
    expect_ok(error, "CLS_PROF0 write");
    host.write(CLS_PROF1, prof1_word(profile, valid), error);
    expect_ok(error, "CLS_PROF1 write");
    staged_key = key;
    staged_profile = profile;
    staged_valid = valid;
  endtask

  // Issue one command and wait for its response
  task automatic command(input int target, input int index, input bit read, output bit error);
    logic [31:0] word;
    int unsigned grants_before;
    word = {read, 15'b0, 12'(index), 1'b0, 3'(target)};
    grants_before = grants;
    cmd_target = target;
    cmd_index = index;
    cmd_read = read;
    cmd_entry = '{valid: staged_valid, key: staged_key, profile: staged_profile};
    cmd_pending = 1'b1;
    host.write(CLS_CMD, word, error);
    if (!error) begin
      check(!cmd_pending, "command answered before its slot");
    end else begin
      check(grants == grants_before, "a refused command took a slot");
    end
    cmd_pending = 1'b0;
    if (read && !error && target == TARGET_TCAM) begin
      staged_profile = read_tcam.profile;
      staged_key     = read_tcam.value;
      staged_mask    = read_tcam.mask;
      staged_valid   = read_tcam.valid;
    end else if (read && !error) begin
      staged_profile = read_expected.profile;
      if (target != TARGET_DEFAULT) begin
        staged_key   = read_expected.key;
        staged_valid = read_expected.valid;
      end
    end
  endtask

  // Stage a TCAM entry: value, care mask, profile and valid bit
  task automatic stage_tcam(input cls_key_t value, input cls_key_t mask, input profile_t profile,
                            input bit valid);
    bit error;
    stage(value, profile, valid);
    host.write(CLS_MASK_TENANT, 32'(mask[19:0]), error);
    expect_ok(error, "CLS_MASK_TENANT write");
    host.write(CLS_MASK_ROUTE_METHOD, 32'(mask[39:20]), error);
    expect_ok(error, "CLS_MASK_ROUTE_METHOD write");
    staged_mask = mask;
  endtask

  // Write one TCAM entry
  task automatic write_tcam(input int index, input cls_key_t value, input cls_key_t mask,
                            input profile_t profile, input bit valid);
    bit error;
    stage_tcam(value, mask, profile, valid);
    command(TARGET_TCAM, index, 1'b0, error);
    expect_ok(error, $sformatf("TCAM write of entry %0d", index));
  endtask

  // Look a key up several times and compare with the model
  task automatic probe(input cls_key_t key, input string what);
    int unsigned checked_before;
    checked_before = lookups_checked;
    focus_pool = '{key};
    repeat (30) @(negedge clk);
    focus_pool.delete();
    repeat (LOOKUP_DELAY + 1) @(negedge clk);
    check(lookups_checked > checked_before, $sformatf("%s: no lookup checked", what));
  endtask

  // Compare the staging registers with the model
  task automatic check_staged(input string what);
    logic [31:0] word;
    bit error;
    host.read(CLS_TENANT, word, error);
    check(!error && word == 32'(staged_key[19:0]), $sformatf(
          "%s: CLS_TENANT %h, expected %h", what, word, staged_key[19:0]));
    host.read(CLS_ROUTE_METHOD, word, error);
    check(!error && word == 32'(staged_key[39:20]), $sformatf(
          "%s: CLS_ROUTE_METHOD %h, expected %h", what, word, staged_key[39:20]));
    host.read(CLS_PROF0, word, error);
    check(!error && word == prof0_word(staged_profile), $sformatf(
          "%s: CLS_PROF0 %h, expected %h", what, word, prof0_word(staged_profile)));
    host.read(CLS_PROF1, word, error);
    check(!error && word == prof1_word(staged_profile, staged_valid), $sformatf(
          "%s: CLS_PROF1 %h, expected %h", what, word, prof1_word(staged_profile, staged_valid)));
    host.read(CLS_MASK_TENANT, word, error);
    check(!error && word == 32'(staged_mask[19:0]), $sformatf(
          "%s: CLS_MASK_TENANT %h, expected %h", what, word, staged_mask[19:0]));
    host.read(CLS_MASK_ROUTE_METHOD, word, error);
    check(!error && word == 32'(staged_mask[39:20]), $sformatf(
          "%s: CLS_MASK_ROUTE_METHOD %h, expected %h", what, word, staged_mask[39:20]));
  endtask

  // Read CLS_BUCKETS for the staged key and compare with the model
  task automatic check_buckets(input cls_key_t key);
    logic [31:0] word;
    bit error;
    host.read(CLS_BUCKETS, word, error);
    check(!error && word[11:0] == bucket0(seed, key) && word[27:16] == bucket1(seed, key
          ) && word[15:12] == '0 && word[31:28] == '0, $sformatf(
          "CLS_BUCKETS of %010h: %h, expected %03h and %03h",
          key,
          word,
          bucket0(
              seed, key
          ),
          bucket1(
              seed, key
          )
          ));
  endtask

  // Place a key as software does and write it
  task automatic place(input cls_key_t key, input profile_t profile, output bit placed);
    int target;
    int index;
    bit error;
    stage(key, profile, 1'b1);
    check_buckets(key);
    placed = table_model.place(seed, key, target, index);
    if (placed) begin
      focus_pool = '{key};
      command(target, index, 1'b0, error);
      expect_ok(error, "CLS_CMD write");
      key_pool.push_back(key);
      focus_pool.delete();
    end
  endtask

  // Write one entry with a fresh profile and look it up for a while
  task automatic write_entry(input cls_key_t key, input int target, input int index,
                             input bit valid);
    bit error;
    stage(key, random_profile(), valid);
    command(target, index, 1'b0, error);
    expect_ok(error, "CLS_CMD write");
    repeat (20) @(negedge clk);
  endtask

  // Draw a key whose bucket of one way is the given row
  function automatic cls_key_t key_in_bucket(input int way, input logic [11:0] row);
    cls_key_t key;
    do begin
      key = random_key();
    end while ((way == 0 ? bucket0(
        seed, key
    ) : bucket1(
        seed, key
    )) != row);
    return key;
  endfunction

  // Rewrite one TCAM entry with chosen keys in the slots just ahead of and behind the write
  task automatic rewrite_beside(input int index, input cls_key_t value, input cls_key_t mask,
                                input profile_t profile, input cls_key_t ahead,
                                input cls_key_t behind);
    int unsigned checked_before;
    ahead_key = ahead;
    behind_key = behind;
    checked_before = neighbours_checked;
    neighbours_on = 1'b1;
    write_tcam(index, value, mask, profile, 1'b1);
    neighbours_on = 1'b0;
    repeat (LOOKUP_DELAY + 2) @(negedge clk);
    check(neighbours_checked == checked_before + 2, $sformatf(
          "entry %0d rewrite: %0d neighbour lookups, expected 2",
          index,
          neighbours_checked - checked_before
          ));
  endtask

  // Wildcard entries: order, overlap, invalid and catch-all entries, writes beside lookups
  task automatic tcam_cases();
    localparam cls_key_t MASK_ROUTE_METHOD = 40'hFF_FFF0_0000;
    localparam cls_key_t MASK_ROUTE = 40'h0F_FFF0_0000;
    cls_key_t key;
    cls_key_t exact_key;
    cls_key_t old_key;
    cls_key_t new_key;
    cls_key_t value;
    cls_key_t mask;
    profile_t old_profile;
    profile_t new_profile;
    bit placed;

    // Any tenant of one route and method
    value = cls_key(20'h0, 16'h1234, 4'h2);
    write_tcam(20, value, MASK_ROUTE_METHOD, random_profile(), 1'b1);
    key = cls_key(20'($urandom), 16'h1234, 4'h2);
    probe(key, "tenant wildcard");
    check(expected_profile(key) == tcam_model[20].profile, "key should take entry 20");

    // A lower entry over the same key wins, and is ignored once invalid
    write_tcam(10, value, MASK_ROUTE, random_profile(), 1'b1);
    probe(key, "overlapping entries");
    check(expected_profile(key) == tcam_model[10].profile, "key should take entry 10");
    write_tcam(10, value, MASK_ROUTE, random_profile(), 1'b0);
    probe(key, "invalid entry");
    check(expected_profile(key) == tcam_model[20].profile, "key should fall to entry 20");

    // An exact entry hides the TCAM
    exact_key = cls_key(20'($urandom), 16'h1234, 4'h2);
    place(exact_key, random_profile(), placed);
    check(placed, "exact key not placed");
    probe(exact_key, "exact over TCAM");
    check(expected_profile(exact_key) != tcam_model[20].profile, "exact key should hide entry 20");

    // Catch-all entries at the bottom and the top
    key = random_key();
    probe(key, "no TCAM match");
    write_tcam(255, random_key(), '0, random_profile(), 1'b1);
    probe(key, "catch-all at 255");
    probe(cls_key(20'($urandom), 16'h1234, 4'h2), "entry 20 above the catch-all");
    write_tcam(0, random_key(), '0, random_profile(), 1'b1);
    probe(cls_key(20'($urandom), 16'h1234, 4'h2), "catch-all at 0");
    probe(exact_key, "exact over catch-all");
    write_tcam(0, '0, '0, '0, 1'b0);
    write_tcam(255, '0, '0, '0, 1'b0);
    probe(key, "catch-all removed");
    $display("classify: TCAM order, overlap, invalid and catch-all entries checked");

    // Whole old entry just ahead of a write, whole new entry just behind, for both keys
    old_key = cls_key(20'd5, 16'h0777, 4'h1);
    new_key = cls_key(20'd9, 16'h0777, 4'h1);
    mask = 40'hFF_FFFF_FFFF;
    for (int n = 0; n < 8; n++) begin
      cls_key_t from_key;
      cls_key_t to_key;
      from_key = n[2] ? new_key : old_key;
      to_key = n[2] ? old_key : new_key;
      old_profile = random_profile();
      new_profile = random_profile();
      write_tcam(30, from_key, mask, old_profile, 1'b1);
      repeat (10) @(negedge clk);
      rewrite_beside(30, to_key, mask, new_profile, n[0] ? to_key : from_key,
                     n[1] ? to_key : from_key);
    end

    // A narrower mask and a changed profile in one write
    write_tcam(30, old_key, mask, old_profile, 1'b1);
    rewrite_beside(30, old_key, 40'hFF_FFFF_FFF0, new_profile, old_key | 40'h3, old_key | 40'h3);
    rewrite_beside(30, old_key, mask, old_profile, old_key | 40'h3, old_key);
    $display("classify: %0d lookups beside TCAM writes checked", neighbours_checked);

    // Random entries with sparse care masks, written under traffic
    for (int n = 0; n < 60; n++) begin
      mask = cls_key_t'({$urandom, $urandom}) & cls_key_t'({$urandom, $urandom}) &
          cls_key_t'({$urandom, $urandom});
      write_tcam($urandom_range(CLS_TCAM_ENTRIES - 1), random_key(), mask, random_profile(),
                 $urandom_range(3) != 0);
      repeat ($urandom_range(0, 8)) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    $display("classify: random TCAM entries written, %0d lookups checked", lookups_checked);
  endtask

  // Read TCAM entries back, and check that other reads keep the mask registers
  task automatic tcam_readback();
    bit error;
    int index;
    foreach (tcam_used[i]) begin
      command(TARGET_TCAM, tcam_used[i], 1'b1, error);
      expect_ok(error, "TCAM read");
      check_staged($sformatf("read of TCAM entry %0d", tcam_used[i]));
    end
    for (int n = 0; n < 8; n++) begin
      index = (n == 0) ? CLS_TCAM_ENTRIES - 1 : $urandom_range(CLS_TCAM_ENTRIES - 1);
      command(TARGET_TCAM, index, 1'b1, error);
      expect_ok(error, "TCAM read");
      check_staged($sformatf("read of TCAM entry %0d", index));
      command((n % 2 != 0) ? TARGET_STASH : TARGET_DEFAULT, n, 1'b1, error);
      expect_ok(error, "stash or default read");
      check_staged("mask kept by another read");
    end
    $display("classify: %0d TCAM entries read back", tcam_used.size());
  endtask

  // Refuse TCAM indices past the end and targets 5 to 7
  task automatic tcam_errors();
    bit error;
    int index;
    stage_tcam(random_key(), random_key(), random_profile(), 1'b1);
    for (int n = 0; n < 4; n++) begin
      index = (n == 0) ?
          CLS_TCAM_ENTRIES : (n == 1) ? 4095 : $urandom_range(CLS_TCAM_ENTRIES, 4095);
      command(TARGET_TCAM, index, n[0], error);
      check(error, $sformatf("TCAM index %0d should answer SLVERR", index));
    end
    for (int target = 5; target < 8; target++) begin
      command(target, $urandom_range(7), 1'b0, error);
      check(error, $sformatf("write of target %0d should answer SLVERR", target));
      command(target, 0, 1'b1, error);
      check(error, $sformatf("read of target %0d should answer SLVERR", target));
    end
    check_staged("staging after refused commands");
    $display("classify: TCAM errors checked");
  endtask

  function automatic logic [127:0] random_seed();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Apply reset and wait for the initialization pass
  task automatic reset_and_init(input int unsigned cycles, input bit early_access);
    longint unsigned released;
    logic [31:0] word;
    bit error;
    lookups_on = 1'b0;
    rst_n = 1'b0;
    host.idle();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    released = cycle;
    lookups.delete();
    table_model.clear();
    clear_tcam_model();
    staged_mask = '0;
    staged_key = '0;
    staged_profile = '0;
    staged_valid = 1'b0;
    cmd_pending = 1'b0;
    check(init_busy, "initialization not running after reset");

    // Access the window in the first cycle after reset
    if (early_access) begin
      host.write(CLS_TENANT, 32'h000A_BCDE, error);
      expect_ok(error, "CLS_TENANT write in the first cycle after reset");
      staged_key[19:0] = 20'hABCDE;
      host.read(CLS_TENANT, word, error);
      check(!error && word == 32'h000A_BCDE, "CLS_TENANT readback during initialization");
    end
    while (init_busy) begin
      @(negedge clk);
    end
    check(cycle - released >= INIT_CYCLES && cycle - released <= INIT_CYCLES + 2, $sformatf(
          "initialization took %0d cycles", cycle - released));
    $display("classify: initialization done after reset");
  endtask

  // Known-answer test of the bucket hash
  task automatic check_vectors();
    int fd;
    int words;
    int code;
    string line;
    logic [127:0] vector_seed;
    logic [63:0] w0;
    logic [63:0] w1;
    logic [63:0] w2;
    logic [63:0] h;
    logic [31:0] word;
    bit error;
    int count;
    fd = $fopen(VECTOR_FILE, "r");
    check(fd != 0, $sformatf("cannot open %s", VECTOR_FILE));
    if (fd == 0) return;
    count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code == 0 || line.len() < 2 || line[0] == "#") continue;
      code = $sscanf(line, "%d %h %h %h %h %h", words, vector_seed, w0, w1, w2, h);
      if (code != 6) continue;
      count++;
      check(model_hash(vector_seed, w0, w1, w2, words) == h, $sformatf(
            "model hash of vector %0d", count));
      if (words == 1) begin
        seed = vector_seed;
        cls.seed = seed;
        host.write(CLS_TENANT, 32'(w0[19:0]), error);
        host.write(CLS_ROUTE_METHOD, 32'(w0[39:20]), error);
        host.read(CLS_BUCKETS, word, error);
        check(
            !error && word[11:0] == h[11:0] && word[27:16] == h[43:32], $sformatf(
            "CLS_BUCKETS of vector %0d: %h, expected %03h and %03h", count, word, h[11:0], h[43:32]
            ));
        staged_key = w0[39:0];
      end
    end
    $fclose(fd);
    check(count >= 8, $sformatf("only %0d hash vectors read", count));
    $display("classify: %0d hash vectors checked", count);
  endtask

  // Fill the stash: take both buckets of a key, then place it
  task automatic fill_stash();
    cls_key_t key;
    cls_key_t other;
    cls_key_t blocker;
    bit placed;
    int overflow;
    overflow = 0;
    do begin
      key = random_key();
      if (!table_model.get(TARGET_WAY0, int'(bucket0(seed, key))).valid) begin
        place(key_in_bucket(0, bucket0(seed, key)), random_profile(), placed);
      end
      if (!table_model.get(TARGET_WAY1, int'(bucket1(seed, key))).valid) begin
        other = key_in_bucket(1, bucket1(seed, key));
        if (!table_model.get(TARGET_WAY0, int'(bucket0(seed, other))).valid) begin
          blocker = key_in_bucket(0, bucket0(seed, other));
          place(blocker, random_profile(), placed);
        end
        place(other, random_profile(), placed);
      end
      check(table_model.get(TARGET_WAY0, int'(bucket0(seed, key))).valid && table_model.get(
            TARGET_WAY1, int'(bucket1(seed, key))).valid, "both buckets should be taken");
      place(key, random_profile(), placed);
      if (placed) begin
        overflow++;
      end else begin
        key_pool.push_back(key);
      end
    end while (placed);
    for (int i = 0; i < 8; i++) begin
      check(table_model.stash[i].valid, $sformatf("stash slot %0d should be taken", i));
    end
    $display("classify: %0d keys overflowed to the stash, the next one left on the default entry",
             overflow);
  endtask

  initial begin
    bit placed;
    bit error;
    logic [31:0] word;
    cls_key_t key;
    profile_t profile;
    int written[$];

    host = new(regs, clock, "classification window");
    host.idle();
    cls.req_valid = 1'b0;
    cls.req_tenant = '0;
    cls.req_route = '0;
    cls.req_method = '0;
    steal.gnt = 1'b0;
    lookup_percent = 60;
    grant_delay = 2;
    seed = '0;
    cls.seed = seed;

    // Reset, initialization and an access in the first cycle after reset
    reset_and_init(4, 1'b1);
    check_vectors();

    // Random seed and random keys
    seed = random_seed();
    cls.seed = seed;
    lookups_on = 1'b1;
    for (int n = 0; n < RANDOM_KEYS; n++) begin
      place(random_key(), random_profile(), placed);
      if (n % 100 == 99) begin
        $display("classify: %0d keys placed, %0d lookups checked", n + 1, lookups_checked);
      end
    end

    // Default entry
    stage('0, random_profile(), 1'b0);
    command(TARGET_DEFAULT, 0, 1'b0, error);
    expect_ok(error, "default entry write");
    repeat (50) @(negedge clk);

    // Collisions into way 1 and the stash
    fill_stash();
    repeat (50) @(negedge clk);

    // Duplicate keys: way 0, way 1, lower stash slots, in that order
    key = key_pool[1];
    focus_pool = '{key};
    write_entry(key, TARGET_WAY0, int'(bucket0(seed, key)), 1'b1);
    write_entry(key, TARGET_WAY1, int'(bucket1(seed, key)), 1'b1);
    write_entry(key, TARGET_WAY0, int'(bucket0(seed, key)), 1'b0);
    key = table_model.stash[5].key;
    focus_pool = '{key};
    write_entry(key, TARGET_STASH, 2, 1'b1);
    write_entry(key, TARGET_STASH, 0, 1'b0);
    write_entry(key, TARGET_WAY1, int'(bucket1(seed, key)), 1'b1);
    write_entry(key, TARGET_WAY1, int'(bucket1(seed, key)), 1'b0);
    write_entry(key, TARGET_STASH, 2, 1'b0);
    focus_pool.delete();
    $display("classify: priority and invalid entries checked, %0d lookups", lookups_checked);

    // Read entries back
    for (int n = 0; n < 40; n++) begin
      int target;
      int index;
      target = $urandom_range(3);
      if (n < 8) begin
        target = TARGET_STASH;
        index  = n;
      end else if (target == TARGET_STASH) begin
        index = $urandom_range(7);
      end else if (n % 2 == 0 && key_pool.size() != 0) begin
        key   = key_pool[$urandom_range(key_pool.size()-1)];
        index = int'((target == TARGET_WAY1) ? bucket1(seed, key) : bucket0(seed, key));
      end else begin
        index = $urandom_range(4095);
      end
      command(target, index, 1'b1, error);
      expect_ok(error, "CLS_CMD read");
      check_staged($sformatf("read of target %0d index %0d", target, index));
    end
    $display("classify: entries read back");

    // Wildcard table
    tcam_cases();
    tcam_readback();
    tcam_errors();

    // Errors and write strobes
    stage(random_key(), random_profile(), 1'b1);
    for (int n = 0; n < 4; n++) begin
      int index;
      index = (n == 0) ? 8 : (n == 1) ? 4095 : $urandom_range(8, 4095);
      command(TARGET_STASH, index, n[0], error);
      check(error, $sformatf("stash slot %0d should answer SLVERR", index));
    end
    host.write(UNMAPPED_OFFSET, 32'h1, error);
    check(error, "write to an unmapped offset");
    host.read(12'hFFC, word, error);
    check(error, "read of an unmapped offset");
    host.read(CLS_CMD, word, error);
    check(!error && word == '0, "CLS_CMD reads as zero");
    host.write(CLS_TENANT, 32'hFFFF_FF5A, error, 4'b0001);
    staged_key[7:0] = 8'h5A;
    host.write(CLS_PROF1, 32'hFFFF_FFFF, error, 4'b0100);
    staged_profile.tier_en = 3'b111;
    staged_profile.cost_per_call = 1'b1;
    host.write(CLS_MASK_TENANT, 32'hFFFF_FFFF, error, 4'b0010);
    staged_mask[15:8] = 8'hFF;
    host.write(CLS_MASK_ROUTE_METHOD, 32'hFFFF_FFFF, error, 4'b0100);
    staged_mask[39:36] = 4'hF;
    check_staged("byte strobes");
    host.read(CLS_PROF0 | 12'h3, word, error);
    check(!error && word == prof0_word(staged_profile),
          "byte lane bits of the address are ignored");
    $display("classify: errors and strobes checked");

    // Reset in mid-traffic with a TCAM write in flight
    stage_tcam(random_key(), random_key(), random_profile(), 1'b1);
    written = tcam_used;
    fork
      command(TARGET_TCAM, written[0], 1'b0, error);
      begin
        wait (granted);
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
    join_any
    disable fork;
    reset_and_init(3, 1'b1);
    host.idle();
    seed = random_seed();
    cls.seed = seed;
    lookups_on = 1'b1;
    key_pool.delete();

    // Every TCAM entry reads back as zero and matches nothing
    foreach (written[i]) begin
      command(TARGET_TCAM, written[i], 1'b1, error);
      expect_ok(error, "TCAM read after reset");
      check_staged($sformatf("TCAM entry %0d after initialization", written[i]));
    end
    for (int n = 0; n < 200; n++) begin
      focus_pool.push_back(random_key());
    end
    repeat (300) @(negedge clk);
    focus_pool.delete();
    $display("classify: TCAM cleared by reset and initialization");

    for (int n = 0; n < 40; n++) begin
      place(random_key(), random_profile(), placed);
    end
    repeat (50) @(negedge clk);
    lookups_on = 1'b0;
    repeat (10) @(negedge clk);

    check(lookups_checked > 1000, $sformatf("only %0d lookups checked", lookups_checked));
    $display("classify: %0d lookups checked", lookups_checked);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
