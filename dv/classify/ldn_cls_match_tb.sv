// Wildcard match and priority unit test

module ldn_cls_match_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned KEY_W = FIELD_KEY_W;
  localparam int unsigned NUM_SIZES = 3;
  localparam int unsigned SIZES[NUM_SIZES] = '{256, 8, 2};
  localparam int unsigned RANDOM_VECTORS[NUM_SIZES] = '{3000, 3000, 500};
  localparam int unsigned KEYS_PER_CASE = 8;
  localparam int unsigned POOL_SIZE = 4;
  localparam int unsigned TENANT_LSB = 0;
  localparam int unsigned ROUTE_LSB = TENANT_W;
  localparam int unsigned METHOD_LSB = TENANT_W + ROUTE_W;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    key_t value;
    key_t mask;
  } rule_t;

  localparam key_t TENANT_FIELD = key_t'({TENANT_W{1'b1}}) << TENANT_LSB;
  localparam key_t ROUTE_FIELD = key_t'({ROUTE_W{1'b1}}) << ROUTE_LSB;
  localparam key_t METHOD_FIELD = key_t'({METHOD_W{1'b1}}) << METHOD_LSB;

  logic [NUM_SIZES-1:0] done = '0;

  function automatic key_t random_key();
    return key_t'({$urandom, $urandom});
  endfunction

  // Draw a mask whose bits are set with probability 2^-sparseness (0 gives all ones)
  function automatic key_t random_mask(input int unsigned sparseness);
    key_t mask = '1;
    for (int unsigned step = 0; step < sparseness; step++) begin
      mask &= random_key();
    end
    return mask;
  endfunction

  function automatic key_t one_bit(input int unsigned position);
    return key_t'(1) << position;
  endfunction

  // Build a rule that key matches, with every don't-care value bit drawn at random
  function automatic rule_t catching_rule(input key_t key, input key_t mask);
    rule_t rule;
    rule.mask  = mask;
    rule.value = key ^ (random_key() & ~mask);
    return rule;
  endfunction

  // Build a rule that key misses on a forced care bit, the other bits drawn at random
  function automatic rule_t missing_rule(input key_t key, input key_t mask);
    int unsigned position = $urandom_range(KEY_W - 1);
    rule_t rule;
    rule.mask = mask | one_bit(position);
    rule.value = random_key();
    rule.value[position] = ~key[position];
    return rule;
  endfunction

  // Build a rule whose don't-care value bits are all the inverse of the key, and
  // that misses on one forced care bit when asked
  function automatic rule_t inverted_rule(input key_t key, input key_t mask, input bit miss);
    int unsigned position = $urandom_range(KEY_W - 1);
    rule_t rule;
    rule.mask  = miss ? mask | one_bit(position) : mask;
    rule.value = key ^ ~rule.mask;
    if (miss) rule.value[position] = ~key[position];
    return rule;
  endfunction

  // Pick a field value from a small pool, so that rules and keys overlap
  function automatic key_t pooled_key();
    key_t key = '0;
    key[TENANT_LSB+:TENANT_W] = TENANT_W'(32'h1_0000 + $urandom_range(POOL_SIZE - 1));
    key[ROUTE_LSB+:ROUTE_W]   = ROUTE_W'(16'h0200 + $urandom_range(POOL_SIZE - 1));
    key[METHOD_LSB+:METHOD_W] = METHOD_W'($urandom_range(POOL_SIZE - 1));
    return key;
  endfunction

  function automatic key_t field_mask();
    key_t mask = '0;
    if ($urandom_range(1) == 1) mask |= TENANT_FIELD;
    if ($urandom_range(1) == 1) mask |= ROUTE_FIELD;
    if ($urandom_range(1) == 1) mask |= METHOD_FIELD;
    return mask;
  endfunction

  for (genvar s = 0; s < NUM_SIZES; s++) begin : g_size
    localparam int unsigned ENTRIES = SIZES[s];
    localparam int unsigned INDEX_W = $clog2(ENTRIES);

    key_t                      key;
    key_t                      value               [ENTRIES];
    key_t                      mask                [ENTRIES];
    logic        [ENTRIES-1:0] valid;
    logic        [ENTRIES-1:0] match;
    logic                      hit;
    logic        [INDEX_W-1:0] index;
    int unsigned               vectors = 0;
    int unsigned               case_vectors;
    int unsigned               random_hits = 0;
    int unsigned               random_overlaps = 0;

    ldn_cls_match #(
        .ENTRIES(ENTRIES),
        .KEY_W  (KEY_W)
    ) u_match (
        .key  (key),
        .value(value),
        .mask (mask),
        .valid(valid),
        .match(match)
    );

    ldn_cls_prio #(
        .ENTRIES(ENTRIES)
    ) u_prio (
        .match(match),
        .hit  (hit),
        .index(index)
    );

    function automatic void set_entry(input int unsigned entry, input rule_t rule, input bit on);
      value[entry] = rule.value;
      mask[entry]  = rule.mask;
      valid[entry] = on;
    endfunction

    // Compare key bit by bit with every care bit of every entry
    function automatic logic [ENTRIES-1:0] expected_match();
      logic [ENTRIES-1:0] expected = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        bit equal = 1'b1;
        for (int unsigned position = 0; position < KEY_W; position++) begin
          if (mask[entry][position] && key[position] != value[entry][position]) begin
            equal = 1'b0;
          end
        end
        expected[entry] = valid[entry] && equal;
      end
      return expected;
    endfunction

    function automatic string describe_entry(input int unsigned entry);
      if (entry >= ENTRIES) return $sformatf("entry %0d out of range", entry);
      return $sformatf(
          "entry %0d value %010h mask %010h valid %0b",
          entry,
          value[entry],
          mask[entry],
          valid[entry]
      );
    endfunction

    // Settle the inputs and check match, hit and index against the bench's own loop
    task automatic check_vector(input string label, input int expected_index = -1);
      logic        [ENTRIES-1:0] expected;
      bit                        expected_hit;
      int unsigned               lowest;
      bit                        ok;

      #1;
      expected = expected_match();
      expected_hit = 1'b0;
      lowest = 0;
      for (int unsigned entry = ENTRIES; entry > 0; entry--) begin
        if (expected[entry-1]) begin
          expected_hit = 1'b1;
          lowest = entry - 1;
        end
      end

      // Catch a case built wrong before blaming the design
      if (expected_index >= 0 && !(expected_hit && lowest == expected_index)) begin
        $fatal(1, "size %0d %s: case builds lowest hit %0d, loop finds %0d (hit %0b)", ENTRIES,
               label, expected_index, lowest, expected_hit);
      end

      vectors++;
      case_vectors++;
      ok = match === expected;
      check(ok, ok ? "" : $sformatf(
            "size %0d %s: key %010h match %h, expected %h", ENTRIES, label, key, match, expected));
      ok = hit === expected_hit;
      check(ok, ok ? "" : $sformatf(
            "size %0d %s: key %010h hit %b, expected %0b", ENTRIES, label, key, hit, expected_hit));
      ok = index === INDEX_W'(lowest);
      check(ok, ok ? "" : $sformatf(
            "size %0d %s: key %010h index %0d, expected %0d (%s, seen %s)",
            ENTRIES,
            label,
            key,
            index,
            lowest,
            describe_entry(
                lowest
            ),
            describe_entry(
                int'(index)
            )
            ));
    endtask

    function automatic void begin_case();
      case_vectors = 0;
    endfunction

    function automatic void end_case(input string label);
      $display("size %0d: %s, %0d vectors", ENTRIES, label, case_vectors);
    endfunction

    initial begin
      key   = '0;
      valid = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        value[entry] = '0;
        mask[entry]  = '0;
      end

      // No valid entry, including catch-alls that would match
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        key = random_key();
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, catching_rule(key, random_mask(round % 4)), 1'b0);
        end
        check_vector("no valid entry");
      end
      end_case("no valid entry");

      // Every entry valid and a catch-all
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, '{value: random_key(), mask: '0}, 1'b1);
        end
        key = random_key();
        check_vector("all catch-all", 0);
      end
      end_case("all catch-all");

      // Only the last entry matches
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        key = random_key();
        for (int unsigned entry = 0; entry < ENTRIES - 1; entry++) begin
          set_entry(entry, missing_rule(key, random_mask(round % 3)), 1'b1);
        end
        set_entry(ENTRIES - 1, catching_rule(key, round == 0 ? '1 : random_mask(round % 4)), 1'b1);
        check_vector("only the last entry", ENTRIES - 1);
      end
      end_case("only the last entry");

      // Only entry 0 matches
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        key = random_key();
        set_entry(0, catching_rule(key, round == 0 ? '1 : random_mask(round % 4)), 1'b1);
        for (int unsigned entry = 1; entry < ENTRIES; entry++) begin
          set_entry(entry, missing_rule(key, random_mask(round % 3)), 1'b1);
        end
        check_vector("only entry 0", 0);
      end
      end_case("only entry 0");

      // One care bit per entry, walked over every key bit
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, '{value: random_key(), mask: one_bit((entry + round) % KEY_W)}, 1'b1);
        end
        for (int unsigned position = 0; position < KEY_W; position++) begin
          key = random_key();
          check_vector("one care bit");
        end
      end
      end_case("one care bit");

      // Value bits under a zero mask all differ from the key
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        key = random_key();
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, inverted_rule(key, random_mask(1 + round % 4), 1'b0), 1'b1);
        end
        check_vector("inverted don't-care bits", 0);

        // Make the lower half miss on one care bit each, so that the middle entry wins
        for (int unsigned entry = 0; entry < ENTRIES / 2; entry++) begin
          set_entry(entry, inverted_rule(key, mask[entry], 1'b1), 1'b1);
        end
        check_vector("inverted don't-care bits", ENTRIES / 2);
      end
      end_case("inverted don't-care bits");

      // Invalid entries that would match
      begin_case();
      for (int unsigned round = 0; round < KEYS_PER_CASE; round++) begin
        automatic int unsigned first_valid = $urandom_range(ENTRIES - 1);
        key = random_key();
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, catching_rule(key, random_mask(round % 4)),
                    entry >= first_valid && $urandom_range(1) == 1);
        end
        valid[first_valid] = 1'b1;
        check_vector("invalid entries that would match", first_valid);
      end
      end_case("invalid entries that would match");

      // Every index as the lowest hit
      begin_case();
      for (int unsigned lowest = 0; lowest < ENTRIES; lowest++) begin
        key = random_key();
        for (int unsigned entry = 0; entry < lowest; entry++) begin
          if (entry % 2 == 0) begin
            set_entry(entry, missing_rule(key, random_mask(entry % 4)), 1'b1);
          end else begin
            set_entry(entry, catching_rule(key, random_mask(entry % 4)), 1'b0);
          end
        end
        for (int unsigned entry = lowest; entry < ENTRIES; entry++) begin
          set_entry(entry, catching_rule(key, random_mask(entry % 4)), 1'b1);
        end
        check_vector("index sweep, all above hit", lowest);

        for (int unsigned entry = lowest + 1; entry < ENTRIES; entry++) begin
          set_entry(entry, missing_rule(key, random_mask(entry % 4)), 1'b1);
        end
        check_vector("index sweep, alone", lowest);
      end
      end_case("index sweep");

      // Adjacent pairs of hits
      begin_case();
      for (int unsigned pair = 0; pair + 1 < ENTRIES; pair++) begin
        key = random_key();
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (entry == pair || entry == pair + 1) begin
            set_entry(entry, catching_rule(key, random_mask(1 + entry % 3)), 1'b1);
          end else begin
            set_entry(entry, missing_rule(key, random_mask(1 + entry % 3)), 1'b1);
          end
        end
        check_vector("adjacent pair", pair);

        valid[pair] = 1'b0;
        check_vector("adjacent pair, first invalid", pair + 1);
      end
      end_case("adjacent pairs");

      // Rules over whole fields, keys from small pools
      begin_case();
      for (int unsigned round = 0; round < 50; round++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          set_entry(entry, catching_rule(pooled_key(), field_mask()), $urandom_range(9) != 0);
        end
        for (int unsigned lookup = 0; lookup < KEYS_PER_CASE; lookup++) begin
          key = pooled_key();
          check_vector("field rules");
        end
      end
      end_case("field rules");

      // Random entries, near keys and random keys
      begin_case();
      for (int unsigned vector = 0; vector < RANDOM_VECTORS[s]; vector++) begin
        automatic int unsigned sparseness = $urandom_range(5);
        automatic int unsigned valid_percent = $urandom_range(3) * 33 + 1;
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          value[entry] = random_key();
          mask[entry]  = random_mask($urandom_range(2) == 0 ? $urandom_range(6) : sparseness);
          valid[entry] = $urandom_range(99) < valid_percent;
        end
        if ($urandom_range(1) == 1) begin
          key = value[$urandom_range(ENTRIES-1)] ^ random_mask(3);
        end else begin
          key = random_key();
        end
        check_vector("random");
        if (hit === 1'b1) random_hits++;
        if (!$onehot0(match)) random_overlaps++;
        if (vector % 1000 == 999) begin
          $display("size %0d: %0d random vectors", ENTRIES, vector + 1);
        end
      end
      end_case("random");
      $display("size %0d: %0d random vectors hit, %0d of them on several entries", ENTRIES,
               random_hits, random_overlaps);

      $display("size %0d: %0d vectors checked", ENTRIES, vectors);
      done[s] = 1'b1;
    end
  end

  // Wait for every size
  initial begin
    wait (&done);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "timeout");
  end

endmodule
