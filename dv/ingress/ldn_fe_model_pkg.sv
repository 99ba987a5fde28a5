// Front-end reference model

package ldn_fe_model_pkg;
  import ldn_pkg::*;

  localparam logic [63:0] ROUND_CONST[4] = '{
      64'h9E3779B97F4A7C15,
      64'hBF58476D1CE4E5B9,
      64'h94D049BB133111EB,
      64'hD6E8FEB86659FD93
  };

  // Classification register offsets
  localparam logic [11:0] CLS_TENANT = 12'h000;
  localparam logic [11:0] CLS_ROUTE_METHOD = 12'h004;
  localparam logic [11:0] CLS_PROF0 = 12'h008;
  localparam logic [11:0] CLS_PROF1 = 12'h00C;
  localparam logic [11:0] CLS_CMD = 12'h010;
  localparam logic [11:0] CLS_BUCKETS = 12'h014;

  // Ingress register offsets
  localparam logic [11:0] ING_CLS_SEED = 12'h000;
  localparam logic [11:0] ING_TIER_SEED = 12'h010;
  localparam logic [11:0] ING_NOW_LO = 12'h080;
  localparam logic [11:0] ING_NOW_HI = 12'h084;
  localparam logic [11:0] ING_TDONE_LO = 12'h088;
  localparam logic [11:0] ING_TDONE_HI = 12'h08C;
  localparam logic [11:0] ING_TEMPLATE = 12'h100;

  localparam int TARGET_WAY0 = 0;
  localparam int TARGET_WAY1 = 1;
  localparam int TARGET_STASH = 2;
  localparam int TARGET_DEFAULT = 3;

  typedef logic [39:0] cls_key_t;

  typedef struct {
    bit       valid;
    cls_key_t key;
    profile_t profile;
  } cls_entry_m;

  function automatic logic [63:0] rotate_left(input logic [63:0] x, input int n);
    return (x << n) | (x >> (64 - n));
  endfunction

  // H(seed, w[0..n-1]) written out from the specification
  function automatic logic [63:0] model_hash(input logic [127:0] seed, input logic [63:0] w0,
                                             input logic [63:0] w1, input logic [63:0] w2,
                                             input int n);
    logic [63:0] words [3];
    logic [63:0] left;
    logic [63:0] right;
    logic [63:0] mixed;
    words = '{w0, w1, w2};
    left  = seed[63:0];
    right = seed[127:64];
    for (int i = 0; i < n; i++) begin
      left = left ^ words[i];
      for (int j = 0; j < 4; j++) begin
        mixed = (rotate_left(left, 1) & rotate_left(left, 8)) ^ rotate_left(left, 2) ^
            rotate_left(left, 19) ^ rotate_left(left, 41);
        mixed = right ^ mixed ^ ROUND_CONST[j];
        right = left;
        left = mixed;
      end
    end
    return left ^ right;
  endfunction

  function automatic cls_key_t cls_key(input logic [19:0] tenant, input logic [15:0] route,
                                       input logic [3:0] method);
    return {method, route, tenant};
  endfunction

  function automatic logic [11:0] bucket0(input logic [127:0] seed, input cls_key_t key);
    logic [63:0] h;
    h = model_hash(seed, 64'(key), 64'd0, 64'd0, 1);
    return h[11:0];
  endfunction

  function automatic logic [11:0] bucket1(input logic [127:0] seed, input cls_key_t key);
    logic [63:0] h;
    h = model_hash(seed, 64'(key), 64'd0, 64'd0, 1);
    return h[43:32];
  endfunction

  // Tier hash of a request under one template
  function automatic logic [63:0] tier_hash(input logic [127:0] seed, input logic [167:0] mask,
                                            input logic [127:0] digest, input logic [19:0] tenant,
                                            input logic [15:0] route, input logic [3:0] method);
    logic [167:0] k;
    k = {method, route, tenant, digest} & mask;
    return model_hash(seed, k[63:0], k[127:64], 64'(k[167:128]), 3);
  endfunction

  // Profile as CLS_PROF0 and CLS_PROF1 carry it
  function automatic logic [31:0] prof0_word(input profile_t p);
    return {p.template_idx[1], p.policy[1], p.template_idx[0], p.policy[0]};
  endfunction

  function automatic logic [31:0] prof1_word(input profile_t p, input bit valid);
    logic [31:0] w;
    w = '0;
    w[11:0] = p.policy[2];
    w[15:12] = p.template_idx[2];
    w[18:16] = p.tier_en;
    w[20] = p.cost_per_call;
    w[24] = valid;
    return w;
  endfunction

  function automatic profile_t random_profile();
    profile_t p;
    p.cost_per_call = 1'($urandom);
    p.tier_en = 3'($urandom);
    for (int t = 0; t < 3; t++) begin
      p.policy[t] = 12'($urandom);
      p.template_idx[t] = 4'($urandom);
    end
    return p;
  endfunction

  // Classification table as software sees it
  class cls_table_model;
    cls_entry_m way0[int];
    cls_entry_m way1[int];
    cls_entry_m stash[8];
    profile_t default_profile;

    function new();
      clear();
    endfunction

    function void clear();
      way0.delete();
      way1.delete();
      foreach (stash[i]) stash[i] = '{valid: 1'b0, key: '0, profile: '0};
      default_profile = '0;
    endfunction

    function cls_entry_m get(input int target, input int index);
      cls_entry_m empty;
      empty = '{valid: 1'b0, key: '0, profile: '0};
      case (target)
        TARGET_WAY0: if (way0.exists(index)) return way0[index];
        TARGET_WAY1: if (way1.exists(index)) return way1[index];
        TARGET_STASH: return stash[index];
        default: return '{valid: 1'b0, key: '0, profile: default_profile};
      endcase
      return empty;
    endfunction

    function void put(input int target, input int index, input cls_entry_m entry);
      case (target)
        TARGET_WAY0: way0[index] = entry;
        TARGET_WAY1: way1[index] = entry;
        TARGET_STASH: stash[index] = entry;
        default: default_profile = entry.profile;
      endcase
    endfunction

    // First valid match: way 0, way 1, stash 0 to 7, default
    function profile_t lookup(input logic [127:0] seed, input cls_key_t key);
      cls_entry_m entry;
      entry = get(TARGET_WAY0, int'(bucket0(seed, key)));
      if (entry.valid && entry.key == key) return entry.profile;
      entry = get(TARGET_WAY1, int'(bucket1(seed, key)));
      if (entry.valid && entry.key == key) return entry.profile;
      for (int i = 0; i < 8; i++) begin
        if (stash[i].valid && stash[i].key == key) return stash[i].profile;
      end
      return default_profile;
    endfunction

    // Place a key where software would: its way 0 bucket, its way 1 bucket, a free stash slot
    function bit place(input logic [127:0] seed, input cls_key_t key, output int target,
                       output int index);
      index  = int'(bucket0(seed, key));
      target = TARGET_WAY0;
      if (!get(target, index).valid) return 1'b1;
      index  = int'(bucket1(seed, key));
      target = TARGET_WAY1;
      if (!get(target, index).valid) return 1'b1;
      target = TARGET_STASH;
      for (index = 0; index < 8; index++) begin
        if (!stash[index].valid) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // One register window, one access at a time
  class reg_host;
    virtual ldn_reg_if bus;
    virtual ldn_fe_tb_clk_if clock;
    string name;
    int unsigned limit;

    function new(virtual ldn_reg_if bus, virtual ldn_fe_tb_clk_if clock, string name);
      this.bus   = bus;
      this.clock = clock;
      this.name  = name;
      this.limit = 20000;
    endfunction

    function void idle();
      bus.req_valid = 1'b0;
      bus.req_write = 1'b0;
      bus.req_addr  = '0;
      bus.req_wdata = '0;
      bus.req_wstrb = '0;
    endfunction

    // Present one access from a falling edge and wait for its response
    task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] wstrb, output logic [31:0] rdata, output bit error);
      int unsigned waited;
      bus.req_valid = 1'b1;
      bus.req_write = write;
      bus.req_addr = addr;
      bus.req_wdata = wdata;
      bus.req_wstrb = wstrb;
      waited = 0;

      // Sample req_ready at the edge that takes the access, because it may depend on the request
      @(posedge clock.clk);
      while (!bus.req_ready && waited < limit) begin
        @(posedge clock.clk);
        waited++;
      end
      @(negedge clock.clk);
      idle();
      while (!bus.rsp_valid && waited < limit) begin
        @(negedge clock.clk);
        waited++;
      end
      if (waited >= limit) begin
        $error("%s: access to %03h got no response", name, addr);
      end
      rdata = bus.rsp_rdata;
      error = bus.rsp_error;
      @(negedge clock.clk);
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit error,
                         input logic [3:0] wstrb = 4'hF);
      logic [31:0] unused;
      access (1'b1, addr, data, wstrb, unused, error);
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit error);
      access (1'b0, addr, '0, '0, data, error);
    endtask
  endclass

endpackage
