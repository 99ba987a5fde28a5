// Retry beside a full row under allow

module ldn_ref_retry_full_allow_tb;
  import ldn_ref_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam longint unsigned MS = 64'd1_000_000;

  function automatic policy_fields_t sliding_policy(input int limit, input int action);
    policy_fields_t fields;
    fields = '0;
    fields.window = 42'(MS);
    fields.limit = 24'(limit);
    fields.soft_mark = 24'(limit);
    fields.action = 2'(action);
    return fields;
  endfunction

  // Write way w of the request's row in one tier
  task automatic place_way(ldn_ref_model model, input request_t request, input int tier,
                           input int way, input logic [47:0] key_flip, input int epoch,
                           input int curr, input logic [63:0] start);
    logic [2:0] bank;
    logic [12:0] row;
    logic [47:0] key_tag;
    way_t entry;
    model.tier_address(tier, tier_hash(model.tier_seed[tier], model.templates[0], request), bank,
                       row, key_tag);
    entry = '0;
    entry.valid = 1'b1;
    entry.key_tag = key_tag ^ key_flip;
    entry.policy = 12'(tier + 1);
    entry.epoch = 20'(epoch);
    entry.curr = 24'(curr);
    entry.expiry = expiry_of(start, 42'(MS));
    model.ways[tier][model.way_index(bank, row, way)] = entry;
  endtask

  initial begin
    ldn_ref_model model;
    cls_entry_t entry;
    request_t request;
    decision_t decision;
    $display("ldn_ref_retry_full_allow: retry of a call whose cost is above the limit of a full tier under allow");

    // Tier 0 allows on a full row, limit 10. Tier 1 denies, limit 20 and curr 20.
    model = new(3, 8192, 1'b0, 1'b0);
    void'(model.policy_write(1, sliding_policy(10, ACTION_ALLOW)));
    void'(model.policy_write(2, sliding_policy(20, ACTION_DENY)));
    entry = '0;
    entry.profile.tier_enable = 3'b011;
    entry.profile.policy0 = 12'd1;
    entry.profile.policy1 = 12'd2;
    void'(model.cls_write(3'd3, 12'd0, entry));

    // Fill tier 0's row with other keys of its policy from window 0, which free when window 2 starts
    request = '0;
    request.digest = 128'h1234;
    request.ts = 64'd1_900_000;
    request.cost = 16'd11;
    for (int way = 0; way < NUM_WAYS; way++) place_way(model, request, 0, way, 48'(way + 1), 0, 1, 0);
    place_way(model, request, 1, 0, '0, 1, 20, MS);

    // Cost 11 at e 900,000: tier 1 alone would wait 651,563 ns (field 28f9), but tier 0 would
    // take a freed way by then and deny the cost above its limit, so the field is no time
    decision = decision_t'(model.decide(320'(request), 1));
    check(decision.verdict == VERDICT_DENY && decision.retry == 16'hFFFF, $sformatf(
          "verdict %0d retry %h, expected 2 and ffff", decision.verdict, decision.retry));

    // Report any promise the model found broken
    while (model.retry_failures.size() != 0) check(1'b0, model.retry_failures.pop_front());
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ldn_ref_retry_full_allow failed");
    $finish;
  end

endmodule
