// Gate beats under the scrubber

class ldn_test_scrub_gate extends ldn_test_gate;

  localparam int GATE_LIMIT = 5;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Point every tier's scrubber at the first way of the key's row
  task move_scrubbers(input logic [127:0] digest);
    logic [2:0] bank;
    logic [12:0] row;
    int rows;
    rows = model.ctr_entries / 32;
    for (int t = 0; t < env.num_tiers; t++) begin
      locate(t, TEMPLATE_DIGEST, digest, TENANT_A, ROUTE_A, METHOD_GET, bank, row);
      env.vif.scrub_position[t] = 32'((int'(row) % rows) * 32 + int'(bank) * 4);
    end
    @(negedge env.vif.clk);
    env.vif.scrub_move = 1'b1;
    @(negedge env.vif.clk);
    env.vif.scrub_move = 1'b0;
  endtask

  // Wait until every tier's scrubber has taken a whole row since it was moved
  task wait_row_scrubbed(input string kind);
    int waited;
    bit done;
    waited = 0;
    done   = 1'b0;
    while (!done && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
      done = 1'b1;
      for (int t = 0; t < env.num_tiers; t++) done = done && (env.vif.scrub_takes[t] >= 4);
    end
    env.note($sformatf("%s: row scrubbed in every tier %0d cycles after the hold", kind, waited));
    env.sb.check(done, $sformatf("%s: the scrubbers did not pass the row in 5000 cycles", kind));
  endtask

  // One gate beat that takes the whole limit, with the scrubber moved to its rows during the
  // pass, then beats of the same key that must find the count
  task gate_under_scrub(input string kind, input logic [63:0] gate_ts);
    logic [127:0] key;
    logic [31:0] gate_tag;
    logic [31:0] next_tag;
    logic [31:0] takes[3];
    int gate_waited;
    int waited;
    bit moved;
    key = env.random_digest();
    env.note($sformatf("gate beat %s at %0d ns", kind, gate_ts));

    // Send the gate beat and the beat that waits behind its pass
    gate_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'(GATE_LIMIT), gate_ts);
    next_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, gate_ts + 1);

    // Move the scrubbers once the gate beat has committed, and count their scrubs until the
    // next beat is taken
    moved = 1'b0;
    takes = '{default: '0};
    fork
      begin
        beat_wait(gate_tag, gate_waited);
        env.wait_cycles(30);
        move_scrubbers(key);
        moved = 1'b1;
      end
      begin
        beat_wait(next_tag, waited);
        for (int t = 0; t < env.num_tiers; t++) takes[t] = env.vif.scrub_takes[t];
      end
    join
    env.figure($sformatf("%s: next beat held %0d cycles", kind, waited));
    env.sb.check(moved, $sformatf("%s: the next beat was taken before the scrubbers moved", kind));

    // The design takes no scrub during the hold, so the scrubbers meet the row right after it
    for (int t = 0; t < env.num_tiers; t++) begin
      env.sb.check(takes[t] == 0, $sformatf(
                   "%s: tier %0d took %0d scrubs during the hold", kind, t, takes[t]));
    end
    wait_row_scrubbed(kind);

    // Send one more beat of the key and read its counts
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, gate_ts + 2);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.wait_cycles(10000);
  endtask

  task test_scrub_gate();
    logic [127:0] filler;
    logic [ 63:0] t;
    filler = env.random_digest();
    env.bring_up();
    env.program_policy(1, GATE_LIMIT, GATE_LIMIT, MS, ACTION_DENY);

    // Count the request's cost, so that the gate beat takes the whole limit
    env.place_profile(
        TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
        tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 1, TEMPLATE_DIGEST, 1, TEMPLATE_DIGEST, 1'b0));
    env.enable(1'b1);

    env.note("settle in the first window");
    t = START_TS;
    send_burst(filler, TENANT_A, ROUTE_A, METHOD_GET, 3, t, 100);
    env.drain();
    env.wait_cycles(10000);

    // Advance by one, two and three windows, then restart
    t = t + 300_000;
    gate_under_scrub("one window on", t + MS);
    t = t + MS;
    gate_under_scrub("two windows on", t + 2 * MS);
    t = t + 2 * MS;
    gate_under_scrub("three windows on", t + 3 * MS);
    t = t + 3 * MS;
    gate_under_scrub("restart", t + 6 * MS + 123);

    env.check_time();
    env.policy_read(1);
    env.check_events();
    expect_hits(COVER_RESTART, "restart at a gate beat");
  endtask

endclass
