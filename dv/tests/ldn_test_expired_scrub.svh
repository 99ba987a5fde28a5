// Expired ways under the scrubber's walk

class ldn_test_expired_scrub extends ldn_test_reset_phase;

  localparam logic [19:0] SCRUB_TENANT = 20'h0_0010;
  localparam logic [15:0] ROUTE_P = 16'h0100;
  localparam logic [15:0] ROUTE_Q = 16'h0200;
  localparam logic [15:0] ROUTE_X = 16'h0300;
  localparam int POLICY_P = 1;
  localparam int POLICY_Q = 2;
  localparam int TEMPLATE_FULL = 0;
  localparam longint unsigned HOUR_NS = 64'd3_600_000_000_000;
  localparam int SCRUB_LEAD_ROWS = 4;
  localparam int SCRUB_IDLE = 30000;

  // Decisions of one run in stream order, and their names
  decision_t order_decisions[2][$];
  string step_names[$];

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Template 0 of all ones, policies P and Q and their classification entries
  task expired_scrub_setup();
    env.bring_up();
    for (int word = 0; word < TEMPLATE_WORDS; word++) begin
      env.write(REG_TEMPLATE + 16'(4 * word), 32'hFFFF_FFFF);
    end
    env.program_policy(POLICY_P, 100, 100, MS, ACTION_ALLOW);
    env.program_policy(POLICY_Q, 100, 100, HOUR_NS, ACTION_DENY);
    env.place_profile(SCRUB_TENANT, ROUTE_P, METHOD_GET, env.make_profile(3'b001, POLICY_P,
                                                                          TEMPLATE_FULL));
    env.place_profile(SCRUB_TENANT, ROUTE_Q, METHOD_GET, env.make_profile(3'b001, POLICY_Q,
                                                                          TEMPLATE_FULL));
    env.place_profile(SCRUB_TENANT, ROUTE_X, METHOD_GET, env.make_profile(3'b001, POLICY_Q,
                                                                          TEMPLATE_FULL));
    env.wait_settled();
    env.enable(1'b1);
  endtask

  // Three digests of each route on one key-tier row, drawn until some row holds them
  function void find_shared_row(output logic [127:0] on_p[$], output logic [127:0] on_q[$],
                                output logic [2:0] bank, output logic [12:0] row);
    logic [127:0] by_p[int][$];
    logic [127:0] by_q[int][$];
    int touched[2];
    for (int attempt = 0; attempt < 400000; attempt++) begin
      logic [127:0] digest;
      digest = env.random_digest();
      locate(0, TEMPLATE_FULL, digest, SCRUB_TENANT, ROUTE_P, METHOD_GET, bank, row);
      touched[0] = (int'(bank) << 13) | int'(row);
      if (by_p[touched[0]].size() < 3) by_p[touched[0]].push_back(digest);
      locate(0, TEMPLATE_FULL, digest, SCRUB_TENANT, ROUTE_Q, METHOD_GET, bank, row);
      touched[1] = (int'(bank) << 13) | int'(row);
      if (by_q[touched[1]].size() < 3) by_q[touched[1]].push_back(digest);
      foreach (touched[i]) begin
        int set;
        set = touched[i];
        if (!by_p.exists(set) || !by_q.exists(set)) continue;
        if (by_p[set].size() < 3 || by_q[set].size() < 3) continue;
        on_p = by_p[set];
        on_q = by_q[set];
        bank = 3'(set >> 13);
        row  = 13'(set & 32'h1FFF);
        env.note($sformatf("shared row: bank %0d row %0d after %0d draws", bank, row, attempt + 1));
        return;
      end
    end
    $fatal(1, "no key-tier row took three digests of each route");
  endfunction

  // Send one request and wait for its decision, which goes to the run's list
  task step(input int order, input string name, input logic [127:0] digest,
            input logic [15:0] route, input logic [63:0] ts);
    logic [31:0] tag;
    decision_t decision;
    tag = env.next_tag;
    env.send(digest, SCRUB_TENANT, route, METHOD_GET, 16'd1, ts);
    decision_wait(tag, decision);
    env.note($sformatf("%s at %0d: verdict %0d table_full %0d remaining %0d", name, ts,
                       decision.verdict, decision.table_full, decision.remaining));
    order_decisions[order].push_back(decision);
    if (order == 0) step_names.push_back(name);
  endtask

  // Move every tier's scrubber to the first way of a row
  task place_walk(input int row);
    for (int t = 0; t < env.num_tiers; t++) env.vif.scrub_position[t] = 32'(row * 32);
    @(negedge env.vif.clk);
    env.vif.scrub_move = 1'b1;
    @(negedge env.vif.clk);
    env.vif.scrub_move = 1'b0;
  endtask

  // One run of the stream. Order 0 lets the walk reach the shared row in the idle spell, after
  // A's way has expired. Order 1 puts the walk one row past it, so the way stays as written.
  task expired_scrub_order(input int order);
    logic [127:0] on_p[$];
    logic [127:0] on_q[$];
    logic [127:0] key_x;
    logic [2:0] bank;
    logic [12:0] row;
    logic [2:0] bank_x;
    logic [12:0] row_x;
    int rows;
    int walk_row;
    int takes_needed;
    rows = model.ctr_entries / 32;
    env.note(order == 0 ? "order 0: the walk clears A's way" : "order 1: the walk is past the row");
    expired_scrub_setup();
    find_shared_row(on_p, on_q, bank, row);
    do begin
      key_x = env.random_digest();
      locate(0, TEMPLATE_FULL, key_x, SCRUB_TENANT, ROUTE_X, METHOD_GET, bank_x, row_x);
    end while (bank_x == bank && row_x == row);

    // Fill the row: F and A of P, C on F's stale way, Q1 and Q2 of Q
    step(order, "F", on_p[0], ROUTE_P, 64'd100);
    step(order, "A", on_p[1], ROUTE_P, 64'd200);
    step(order, "C", on_p[2], ROUTE_P, 64'd2_000_100);
    step(order, "Q1", on_q[0], ROUTE_Q, 64'd2_000_200);
    step(order, "Q2", on_q[1], ROUTE_Q, 64'd2_000_300);

    // Move now on, so that A's way is expired, and read it by key
    step(order, "X", key_x, ROUTE_X, 64'd3_000_000);
    env.drain();
    env.counter_request(on_p[1], SCRUB_TENANT, ROUTE_P, METHOD_GET, 1'b0);

    // Place the walk, then idle
    if (order == 0) walk_row = (int'(row) - SCRUB_LEAD_ROWS + rows) % rows;
    else walk_row = (int'(row) + 1) % rows;
    place_walk(walk_row);
    env.wait_cycles(SCRUB_IDLE);
    takes_needed = SCRUB_LEAD_ROWS * 32 + int'(bank) * 4 + 2;
    env.note($sformatf("walk took %0d ways from row %0d in the idle spell", env.vif.scrub_takes[0],
                       walk_row));
    if (order == 0) begin
      env.sb.check(env.vif.scrub_takes[0] >= takes_needed, $sformatf(
                   "order 0: the walk took %0d ways, %0d reach way 1 of bank %0d row %0d",
                   env.vif.scrub_takes[0],
                   takes_needed,
                   bank,
                   row
                   ));
    end else begin
      env.sb.check(env.vif.scrub_takes[0] < (rows - 1) * 32, $sformatf(
                   "order 1: the walk took %0d ways and came back to row %0d",
                   env.vif.scrub_takes[0],
                   row
                   ));
    end

    // A returns in a gate beat, then D of Q
    step(order, "A again", on_p[1], ROUTE_P, 64'd4_100_000);
    step(order, "D", on_q[2], ROUTE_Q, 64'd4_100_010);
    env.drain();
    env.counter_request(on_p[1], SCRUB_TENANT, ROUTE_P, METHOD_GET, 1'b0);
    env.counter_request(on_p[2], SCRUB_TENANT, ROUTE_P, METHOD_GET, 1'b0);
    env.counter_request(on_q[2], SCRUB_TENANT, ROUTE_Q, METHOD_GET, 1'b0);
    env.check_events();
    env.check_time();
  endtask

  task test_expired_scrub();
    decision_t last;
    watch_gate();
    expired_scrub_order(0);
    expired_scrub_order(1);

    // Every decision but its tag is the same in both orders
    env.sb.check(order_decisions[0].size() == order_decisions[1].size(), $sformatf(
                 "%0d decisions in order 0, %0d in order 1",
                 order_decisions[0].size(),
                 order_decisions[1].size()
                 ));
    foreach (order_decisions[0][i]) begin
      decision_t first;
      decision_t second;
      if (i >= order_decisions[1].size()) break;
      first = order_decisions[0][i];
      second = order_decisions[1][i];
      first.tag = '0;
      second.tag = '0;
      env.sb.check(first == second, $sformatf(
                   "%s differs between the orders: %s with the walk, %s without",
                   step_names[i],
                   env.sb.decision_text(
                       128'(first)
                   ),
                   env.sb.decision_text(
                       128'(second)
                   )
                   ));
    end

    // D takes A's old way, which is free in both orders
    foreach (order_decisions[order]) begin
      if (order_decisions[order].size() == 0) continue;
      last = order_decisions[order][$];
      env.sb.check(last.verdict == VERDICT_ALLOW && !last.table_full, $sformatf(
                   "order %0d: D verdict %0d table_full %0d, expected allow on a free way",
                   order,
                   last.verdict,
                   last.table_full
                   ));
    end
    gate_summary(4);
    expect_hits(COVER_EXPIRED_OWN, "key met its own expired way");
  endtask

endclass
