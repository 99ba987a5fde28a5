// Shared test helpers

class ldn_test_base;
  ldn_env env;
  ldn_ref_model model;

  localparam logic [19:0] TENANT_A = 20'h0_0011;
  localparam logic [19:0] TENANT_B = 20'h0_0022;
  localparam logic [15:0] ROUTE_A = 16'h0101;
  localparam logic [15:0] ROUTE_B = 16'h0202;
  localparam logic [3:0] METHOD_GET = 4'd1;
  localparam logic [3:0] METHOD_POST = 4'd2;
  localparam longint unsigned MS = 64'd1_000_000;
  localparam longint unsigned START_TS = 64'd100_000_000;

  // Template indices set up by the environment
  localparam int TEMPLATE_NONE = 0;
  localparam int TEMPLATE_DIGEST = 1;
  localparam int TEMPLATE_TENANT = 2;
  localparam int TEMPLATE_ROUTE = 3;
  localparam int TEMPLATE_ALL = 4;
  localparam int TEMPLATE_TENANT_ROUTE = 5;

  function new(ldn_env env);
    this.env   = env;
    this.model = env.model;
  endfunction

  function logic [2:0] tiers_mask(input logic [2:0] wanted);
    return wanted & 3'((1 << env.num_tiers) - 1);
  endfunction

  // Bank, row and key tag of a key in one tier
  function void locate_key(input int tier, input int template_index, input logic [127:0] digest,
                           input logic [19:0] tenant, input logic [15:0] route,
                           input logic [3:0] method, output logic [2:0] bank,
                           output logic [12:0] row, output logic [47:0] key_tag);
    request_t request;
    logic [63:0] h;
    request = '0;
    request.digest = digest;
    request.tenant = tenant;
    request.route = route;
    request.method = method;
    h = tier_hash(model.tier_seed[tier], model.templates[template_index], request);
    model.tier_address(tier, h, bank, row, key_tag);
  endfunction

  // Bank and row of a key in one tier
  function void locate(input int tier, input int template_index, input logic [127:0] digest,
                       input logic [19:0] tenant, input logic [15:0] route,
                       input logic [3:0] method, output logic [2:0] bank, output logic [12:0] row);
    logic [47:0] key_tag;
    locate_key(tier, template_index, digest, tenant, route, method, bank, row, key_tag);
  endfunction

  // Digests that share one set of a tier under the digest template
  function void find_set_keys(input int tier, input int count, input logic [19:0] tenant,
                              input logic [15:0] route, input logic [3:0] method,
                              output logic [127:0] digests[$]);
    logic [127:0] buckets[int][$];
    logic [2:0] bank;
    logic [12:0] row;
    int set;
    for (int attempt = 0; attempt < 400000; attempt++) begin
      logic [127:0] digest;
      digest = env.random_digest();
      locate(tier, TEMPLATE_DIGEST, digest, tenant, route, method, bank, row);
      set = (int'(bank) << 13) | int'(row);
      buckets[set].push_back(digest);
      if (buckets[set].size() == count) begin
        digests = buckets[set];
        env.note($sformatf(
                 "%0d keys share bank %0d row %0d of tier %0d after %0d draws",
                 count,
                 bank,
                 row,
                 tier,
                 attempt + 1
                 ));
        return;
      end
    end
    $fatal(1, "no set with %0d keys found", count);
  endfunction

  // Distinct digests that all land in one bank of a tier
  function void find_bank_keys(input int tier, input int bank_wanted, input int count,
                               input logic [19:0] tenant, input logic [15:0] route,
                               input logic [3:0] method, output logic [127:0] digests[$]);
    logic [ 2:0] bank;
    logic [12:0] row;
    digests.delete();
    while (digests.size() < count) begin
      logic [127:0] digest;
      digest = env.random_digest();
      locate(tier, TEMPLATE_DIGEST, digest, tenant, route, method, bank, row);
      if (int'(bank) == bank_wanted) digests.push_back(digest);
    end
  endfunction

  function logic [63:0] window_start(input int policy, input logic [63:0] t);
    logic [19:0] label;
    logic [63:0] start;
    model.window_at(policy, t, label, start);
    return start;
  endfunction

  // Cycles that the beat with this tag waited with TVALID high
  task beat_wait(input logic [31:0] tag, output int waited);
    request_t request;
    waited = 0;
    forever begin
      @(posedge env.vif.clk);
      request = request_t'(env.vif.s_req_tdata);
      if (env.vif.s_req_tvalid && request.tag == tag) begin
        if (env.vif.s_req_tready) return;
        waited++;
      end
    end
  endtask

  // One key of one profile, sent back to back
  function void send_burst(input logic [127:0] digest, input logic [19:0] tenant,
                           input logic [15:0] route, input logic [3:0] method, input int count,
                           input logic [63:0] first_ts, input longint unsigned step,
                           input logic [15:0] cost = 16'd1);
    for (int i = 0; i < count; i++) begin
      env.send(digest, tenant, route, method, cost, first_ts + 64'(i) * step);
    end
  endfunction

  // Watch a read and a write that wait for the end of a reset. Presented early, from the rise of
  // rst_n, they must wait through the closed edges. Otherwise the test presents them in the
  // cycle after the last closed edge. Either way they must be accepted at the edge where the
  // ports open.
  task check_open_edge(input bit early);
    @(posedge env.vif.rst_n);
    for (int edge_number = 0; edge_number < OPEN_EDGE; edge_number++) begin
      @(posedge env.vif.clk);
      if (early) begin
        env.sb.check(env.vif.s_axil_arvalid && env.vif.s_axil_awvalid && env.vif.s_axil_wvalid,
                     $sformatf("read and write not presented at edge %0d after reset", edge_number
                     ));
        env.sb.check(
            !env.vif.s_axil_arready && !env.vif.s_axil_awready && !env.vif.s_axil_wready, $sformatf(
            "register access accepted at edge %0d after reset, while closed", edge_number));
      end else begin
        env.sb.check(!env.vif.s_axil_arvalid && !env.vif.s_axil_awvalid && !env.vif.s_axil_wvalid,
                     $sformatf("read or write presented before edge %0d after reset", OPEN_EDGE));
      end
    end

    // Check the handshakes at the opening edge
    @(posedge env.vif.clk);
    env.sb.check(env.vif.s_axil_arvalid && env.vif.s_axil_arready, $sformatf(
                 "read not accepted at edge %0d after reset, where the ports open", OPEN_EDGE));
    env.sb.check(
        env.vif.s_axil_awvalid && env.vif.s_axil_awready
                 && env.vif.s_axil_wvalid && env.vif.s_axil_wready,
        $sformatf("write not accepted at edge %0d after reset, where the ports open", OPEN_EDGE));
    env.note($sformatf("read and write accepted at edge %0d after reset", OPEN_EDGE));
  endtask

  function void expect_hits(input cover_e point, input string what);
    env.sb.check(model.hits[point] != 0, $sformatf("%s never happened (%s)", what, point.name()));
  endfunction

endclass
