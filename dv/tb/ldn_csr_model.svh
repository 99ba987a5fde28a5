// Register map model

typedef struct {
  logic [31:0] data;
  logic [31:0] mask;
  logic [1:0]  resp;
  bit          check_resp;
} csr_expect_t;

class ldn_csr_model;
  localparam logic [9:0] POL_FLAGS_MASK = 10'h313;

  ldn_ref_model model;

  bit ctrl_enable;
  logic [1:0] irq_enable;
  bit init_seen;

  // Classification staging
  logic [19:0] cls_tenant;
  logic [19:0] cls_route_method;
  logic [31:0] cls_prof0;
  logic [31:0] cls_prof1;
  logic [19:0] cls_mask_tenant;
  logic [19:0] cls_mask_route_method;

  // Policy staging
  logic [23:0] pol_limit;
  logic [23:0] pol_soft;
  logic [31:0] pol_window_lo;
  logic [9:0] pol_window_hi;
  logic [9:0] pol_flags;
  logic [23:0] pol_burst;
  logic [31:0] pol_recip;
  logic [19:0] pol_read_label;
  logic [63:0] pol_read_start;
  int pol_read_index;

  // Counter key staging and results
  logic [31:0] key_digest[4];
  logic [19:0] key_tenant;
  logic [19:0] key_route_method;
  ctr_results_t ctr_candidates[$];

  // Statistics, with the sums that read-and-clears returned since reset
  logic [11:0] stat_policy;
  int stat_command_policy;
  stats_t stat_candidates[$];
  stats_t stat_cleared[int];

  bit control_pending;
  bit control_clear;
  bit control_is_stat;
  bit control_raced;

  function new(ldn_ref_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    ctrl_enable = 1'b0;
    irq_enable = '0;
    init_seen = 1'b0;
    cls_tenant = '0;
    cls_route_method = '0;
    cls_prof0 = '0;
    cls_prof1 = '0;
    cls_mask_tenant = '0;
    cls_mask_route_method = '0;
    pol_limit = '0;
    pol_soft = '0;
    pol_window_lo = '0;
    pol_window_hi = '0;
    pol_flags = '0;
    pol_burst = '0;
    pol_recip = '0;
    pol_read_label = '0;
    pol_read_start = '0;
    pol_read_index = -1;
    foreach (key_digest[i]) key_digest[i] = '0;
    key_tenant = '0;
    key_route_method = '0;
    ctr_candidates.delete();
    stat_policy = '0;
    stat_command_policy = 0;
    stat_candidates.delete();
    stat_cleared.delete();
    control_pending = 1'b0;
    control_raced = 1'b0;
  endfunction

  function logic [31:0] irq_status();
    return 32'(model.irq_status);
  endfunction

  function bit irq_line();
    return |(model.irq_status & irq_enable);
  endfunction

  function cls_entry_t staged_entry();
    cls_entry_t entry;
    entry.valid = cls_prof1[PROF1_VALID_BIT];
    entry.tenant = cls_tenant;
    entry.route = cls_route_method[15:0];
    entry.method = cls_route_method[19:16];
    entry.profile.policy0 = cls_prof0[11:0];
    entry.profile.template0 = cls_prof0[15:12];
    entry.profile.policy1 = cls_prof0[27:16];
    entry.profile.template1 = cls_prof0[31:28];
    entry.profile.policy2 = cls_prof1[11:0];
    entry.profile.template2 = cls_prof1[15:12];
    entry.profile.tier_enable = cls_prof1[18:16];
    entry.profile.cost_per_call = cls_prof1[PROF1_COST_PER_CALL_BIT];
    return entry;
  endfunction

  function void stage_entry(input cls_entry_t entry);
    cls_tenant = entry.tenant;
    cls_route_method = {entry.method, entry.route};
    cls_prof0 = {
      entry.profile.template1, entry.profile.policy1, entry.profile.template0, entry.profile.policy0
    };
    cls_prof1 = '0;
    cls_prof1[11:0] = entry.profile.policy2;
    cls_prof1[15:12] = entry.profile.template2;
    cls_prof1[18:16] = entry.profile.tier_enable;
    cls_prof1[PROF1_COST_PER_CALL_BIT] = entry.profile.cost_per_call;
    cls_prof1[PROF1_VALID_BIT] = entry.valid;
  endfunction

  function logic [CLS_KEY_W-1:0] staged_mask();
    return {cls_mask_route_method, cls_mask_tenant};
  endfunction

  function policy_fields_t staged_policy();
    policy_fields_t fields;
    fields.limit = pol_limit;
    fields.soft_mark = pol_soft;
    fields.window = {pol_window_hi, pol_window_lo};
    fields.action = pol_flags[1:0];
    fields.count_denied = pol_flags[POL_FLAGS_COUNT_DENIED_BIT];
    fields.policy_type = pol_flags[POL_FLAGS_TYPE_LSB+:2];
    fields.burst = pol_burst;
    return fields;
  endfunction

  function request_t staged_key();
    request_t key;
    key = '0;
    key.digest = {key_digest[3], key_digest[2], key_digest[1], key_digest[0]};
    key.tenant = key_tenant;
    key.route = key_route_method[15:0];
    key.method = key_route_method[19:16];
    return key;
  endfunction

  // Control request enters its slot, after the write has been accepted
  function void control_start(input logic [15:0] addr, input logic [31:0] data);
    control_pending = 1'b1;
    control_raced = 1'b0;
    control_is_stat = addr == REG_STAT_CMD;
    control_clear = data[0];
    stat_command_policy = int'(stat_policy);
    ctr_candidates.delete();
    stat_candidates.delete();
    control_sample(control_clear);
  endfunction

  // Statistics are only sampled here, because a clear is settled once its place is known
  function void control_sample(input bit clear);
    ctr_results_t result;
    if (control_is_stat) begin
      stat_candidates.push_back(model.stats[stat_command_policy]);
    end else begin
      model.ctr_request(staged_key(), clear, result);
      ctr_candidates.push_back(result);
    end
  endfunction

  // A request accepted while the control request waits for its slot
  function void control_overtaken();
    if (!control_pending) return;
    if (control_clear && !control_is_stat) begin
      control_raced = 1'b1;
      return;
    end
    control_sample(1'b0);
  endfunction

  // First place of the last statistics command whose sums equal the result, or -1
  function int stat_place(input stats_t seen);
    foreach (stat_candidates[place]) begin
      if (stat_candidates[place] == seen) return place;
    end
    return -1;
  endfunction

  // Take the sums at the clear's place off the model, so that later results stay exact. With no
  // place found the latest one is taken, and the failure has been reported.
  function void stat_clear_settle(input stats_t seen, input int place);
    stats_t taken;
    stats_t returned;
    if (stat_candidates.size() == 0) return;
    taken = place >= 0 ? stat_candidates[place] : stat_candidates[$];
    model.stat_clear_at(stat_command_policy, taken);
    returned = stat_cleared.exists(stat_command_policy) ? stat_cleared[stat_command_policy] : '0;
    returned.allowed += seen.allowed;
    returned.marked += seen.marked;
    returned.denied += seen.denied;
    returned.table_full += seen.table_full;
    stat_cleared[stat_command_policy] = returned;
  endfunction

  function bit is_tier_register(input logic [11:0] offset, input logic [11:0] base,
                                input logic [11:0] stride, input int words, output int tier,
                                output int word);
    for (int t = 0; t < MAX_TIERS; t++) begin
      for (int w = 0; w < words; w++) begin
        if (offset == base + 12'(t) * stride + 12'(4 * w)) begin
          tier = t;
          word = w;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function csr_expect_t decerr();
    csr_expect_t result;
    result.data = '0;
    result.mask = '0;
    result.resp = RESP_DECERR;
    result.check_resp = 1'b1;
    return result;
  endfunction

  function csr_expect_t okay(input logic [31:0] data, input logic [31:0] mask);
    csr_expect_t result;
    result.data = data;
    result.mask = mask;
    result.resp = RESP_OKAY;
    result.check_resp = 1'b1;
    return result;
  endfunction

  function csr_expect_t unchecked();
    csr_expect_t result;
    result.data = '0;
    result.mask = '0;
    result.resp = RESP_OKAY;
    result.check_resp = 1'b0;
    return result;
  endfunction

  // Write applied in the cycle its response is presented
  function csr_expect_t write(input logic [15:0] addr, input logic [31:0] data);
    logic [11:0] offset;
    int tier;
    int word;
    csr_expect_t result;
    offset = addr[11:0];
    result = okay('0, '0);
    case (addr & WIN_MASK)
      WIN_GLOBAL: begin
        case (addr)
          REG_CTRL: ctrl_enable = data[CTRL_ENABLE_BIT];
          REG_IRQ_STATUS: model.irq_status = model.irq_status & ~data[1:0];
          REG_IRQ_ENABLE: irq_enable = data[1:0];
          REG_ID, REG_VERSION, REG_CONFIG, REG_STATUS: result = okay('0, '0);
          default: result = decerr();
        endcase
      end
      WIN_INGRESS: begin
        if (is_tier_register(offset, 12'h000, 12'h000, 4, tier, word)) begin
          if (ctrl_enable) return write_refused();
          model.cls_seed[32*word+:32] = data;
        end else if (is_tier_register(offset, 12'h010, 12'h010, 4, tier, word)) begin
          if (tier >= model.num_tiers) return ctrl_enable ? unchecked() : okay('0, '0);
          if (ctrl_enable) return write_refused();
          model.tier_seed[tier][32*word+:32] = data;
        end else if (offset >= 12'h100 && offset < 12'h300 && offset[4:0] < 5'h18) begin
          if (ctrl_enable) return write_refused();
          tier = int'((offset - 12'h100) >> 5);
          word = int'(offset[4:0] >> 2);
          if (word == 5) model.templates[tier][167:160] = data[7:0];
          else model.templates[tier][32*word+:32] = data;
        end else if (offset >= 12'h080 && offset <= 12'h08C) begin
          result = okay('0, '0);
        end else begin
          result = decerr();
        end
      end
      WIN_CLASSIFY: begin
        case (addr)
          REG_CLS_TENANT: cls_tenant = data[19:0];
          REG_CLS_ROUTE_METHOD: cls_route_method = data[19:0];
          REG_CLS_PROF0: cls_prof0 = data;
          REG_CLS_PROF1: cls_prof1 = data & 32'h0117_FFFF;
          REG_CLS_MASK_TENANT: cls_mask_tenant = data[19:0];
          REG_CLS_MASK_ROUTE_METHOD: cls_mask_route_method = data[19:0];
          REG_CLS_CMD: begin
            cls_entry_t entry;
            logic [CLS_KEY_W-1:0] mask;
            if (data[CMD_READ_BIT]) begin
              if (!model.cls_read(data[2:0], data[15:4], entry, mask)) return write_refused();
              if (data[2:0] == CLS_TARGET_DEFAULT) begin
                entry.valid  = cls_prof1[PROF1_VALID_BIT];
                entry.tenant = cls_tenant;
                entry.route  = cls_route_method[15:0];
                entry.method = cls_route_method[19:16];
              end
              stage_entry(entry);
              if (data[2:0] == CLS_TARGET_TCAM) {cls_mask_route_method, cls_mask_tenant} = mask;
            end else begin
              if (!model.cls_write(data[2:0], data[15:4], staged_entry(), staged_mask())) begin
                return write_refused();
              end
            end
          end
          REG_CLS_BUCKETS: result = okay('0, '0);
          default: result = decerr();
        endcase
      end
      WIN_POLICY: begin
        case (addr)
          REG_POL_LIMIT: pol_limit = data[23:0];
          REG_POL_SOFT: pol_soft = data[23:0];
          REG_POL_WINDOW_LO: pol_window_lo = data;
          REG_POL_WINDOW_HI: pol_window_hi = data[9:0];
          REG_POL_FLAGS: pol_flags = data[9:0] & POL_FLAGS_MASK;
          REG_POL_BURST: pol_burst = data[23:0];
          REG_POL_CMD: begin
            if (data[CMD_READ_BIT]) begin
              policy_fields_t fields;
              fields = model.policies[data[11:0]];
              pol_limit = fields.limit;
              pol_soft = fields.soft_mark;
              {pol_window_hi, pol_window_lo} = fields.window;
              pol_flags = '0;
              pol_flags[1:0] = fields.action;
              pol_flags[POL_FLAGS_COUNT_DENIED_BIT] = fields.count_denied;
              pol_flags[POL_FLAGS_TYPE_LSB+:2] = fields.policy_type;
              pol_burst = fields.burst;
              pol_recip = reciprocal(fields.window);
              pol_read_index = int'(data[11:0]);
              pol_read_label = model.anchor_label[data[11:0]];
              pol_read_start = model.anchor_start[data[11:0]];
            end else begin
              if (!model.policy_write(int'(data[11:0]), staged_policy())) return write_refused();
            end
          end
          REG_POL_RECIP, REG_POL_LABEL, REG_POL_START_LO, REG_POL_START_HI: result = okay('0, '0);
          default: result = decerr();
        endcase
      end
      WIN_COUNTER: begin
        if (offset < 12'h010) begin
          key_digest[offset[3:2]] = data;
        end else if (addr == REG_KEY_TENANT) begin
          key_tenant = data[19:0];
        end else if (addr == REG_KEY_ROUTE_METHOD) begin
          key_route_method = data[19:0];
        end else if (addr == REG_CTR_CMD) begin
          control_pending = 1'b0;
        end else if (is_tier_register(offset, 12'h100, 12'h020, 6, tier, word)) begin
          result = okay('0, '0);
        end else begin
          result = decerr();
        end
      end
      WIN_EVENT: begin
        if (!model.events_present) return decerr();
        case (addr)
          REG_EVT_CTRL: begin
            model.evt_enable = data[EVT_CTRL_ENABLE_BIT];
            if (data[EVT_CTRL_SOFT_RESET_BIT]) model.evt_draining = 1'b1;
          end
          REG_RING_BASE_LO: begin
            if (model.evt_enable || data[11:0] != 0) return write_refused();
            model.ring_base[31:0] = data;
          end
          REG_RING_BASE_HI: begin
            if (model.evt_enable) return write_refused();
            model.ring_base[47:32] = data[15:0];
          end
          REG_RING_SIZE: begin
            if (model.evt_enable || data == 0 || data > 32'h10_0000 || (data & (data - 1)) != 0) begin
              return write_refused();
            end
            model.ring_size = data;
          end
          REG_CONS_INDEX: model.cons_index = data;
          REG_DROP_COUNT: model.drop_count = '0;
          REG_EVT_STATUS, REG_PROD_INDEX: result = okay('0, '0);
          default: result = decerr();
        endcase
      end
      WIN_STATS: begin
        if (!model.stats_present) return decerr();
        case (addr)
          REG_STAT_POLICY: stat_policy = data[11:0];
          REG_STAT_CMD: control_pending = 1'b0;
          default: begin
            if (offset >= 12'h010 && offset < 12'h030) result = okay('0, '0);
            else result = decerr();
          end
        endcase
      end
      default: result = decerr();
    endcase
    return result;
  endfunction

  function csr_expect_t write_refused();
    csr_expect_t result;
    result = okay('0, '0);
    result.resp = RESP_SLVERR;
    return result;
  endfunction

  // Read value as seen when the response is presented
  function csr_expect_t read(input logic [15:0] addr);
    logic [11:0] offset;
    int tier;
    int word;
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    logic [31:0] config_value;
    offset = addr[11:0];
    case (addr & WIN_MASK)
      WIN_GLOBAL: begin
        case (addr)
          REG_ID: return okay(ID_VALUE, '1);
          REG_VERSION: return okay(VERSION_VALUE, '1);
          REG_CONFIG: begin
            config_value = '0;
            config_value[1:0] = 2'(model.num_tiers);
            config_value[CONFIG_EVENTS_BIT] = model.events_present;
            config_value[CONFIG_STATS_BIT] = model.stats_present;
            config_value[CONFIG_RETRY_BIT] = 1'b1;
            config_value[CONFIG_TCAM_BIT] = 1'b1;
            config_value[20:16] = 5'(floor_log2(64'(model.ctr_entries)));
            config_value[27:24] = 4'(floor_log2(64'(TCAM_ENTRIES)));
            return okay(config_value, 32'h0F1F_0F03);
          end
          REG_CTRL: return okay(32'(ctrl_enable), 32'h1);
          REG_STATUS: return okay(32'(init_seen), 32'(init_seen));
          REG_IRQ_STATUS: return okay('0, '0);
          REG_IRQ_ENABLE: return okay(32'(irq_enable), 32'h3);
          default: return decerr();
        endcase
      end
      WIN_INGRESS: begin
        if (is_tier_register(offset, 12'h000, 12'h000, 4, tier, word)) begin
          return okay(model.cls_seed[32*word+:32], '1);
        end else if (is_tier_register(offset, 12'h010, 12'h010, 4, tier, word)) begin
          if (tier >= model.num_tiers) return okay('0, '1);
          return okay(model.tier_seed[tier][32*word+:32], '1);
        end else if (offset >= 12'h100 && offset < 12'h300 && offset[4:0] < 5'h18) begin
          tier = int'((offset - 12'h100) >> 5);
          word = int'(offset[4:0] >> 2);
          if (word == 5) return okay(32'(model.templates[tier][167:160]), 32'hFF);
          return okay(model.templates[tier][32*word+:32], '1);
        end else if (offset >= 12'h080 && offset <= 12'h08C) begin
          return okay('0, '0);
        end
        return decerr();
      end
      WIN_CLASSIFY: begin
        case (addr)
          REG_CLS_TENANT: return okay(32'(cls_tenant), 32'hF_FFFF);
          REG_CLS_ROUTE_METHOD: return okay(32'(cls_route_method), 32'hF_FFFF);
          REG_CLS_PROF0:
          return okay(cls_prof0, model.num_tiers > 1 ? 32'hFFFF_FFFF : 32'h0000_FFFF);
          REG_CLS_PROF1:
          return okay(
              cls_prof1,
              model.num_tiers > 2 ? 32'h0117_FFFF :
                                     model.num_tiers > 1 ? 32'h0113_0000 : 32'h0111_0000
          );
          REG_CLS_MASK_TENANT: return okay(32'(cls_mask_tenant), 32'hF_FFFF);
          REG_CLS_MASK_ROUTE_METHOD: return okay(32'(cls_mask_route_method), 32'hF_FFFF);
          REG_CLS_CMD: return okay('0, '1);
          REG_CLS_BUCKETS: begin
            model.cls_buckets(cls_tenant, cls_route_method[15:0], cls_route_method[19:16], bucket0,
                              bucket1);
            return okay({4'd0, bucket1, 4'd0, bucket0}, 32'h0FFF_0FFF);
          end
          default: return decerr();
        endcase
      end
      WIN_POLICY: begin
        case (addr)
          REG_POL_LIMIT: return okay(32'(pol_limit), 32'hFF_FFFF);
          REG_POL_SOFT: return okay(32'(pol_soft), 32'hFF_FFFF);
          REG_POL_WINDOW_LO: return okay(pol_window_lo, '1);
          REG_POL_WINDOW_HI: return okay(32'(pol_window_hi), 32'h3FF);
          REG_POL_FLAGS: return okay(32'(pol_flags), 32'(POL_FLAGS_MASK));
          REG_POL_BURST: return okay(32'(pol_burst), 32'hFF_FFFF);
          REG_POL_CMD: return okay('0, '1);
          REG_POL_RECIP: return okay(pol_recip, pol_read_index >= 0 ? '1 : '0);
          REG_POL_LABEL, REG_POL_START_LO, REG_POL_START_HI: return okay('0, '0);
          default: return decerr();
        endcase
      end
      WIN_COUNTER: begin
        if (offset < 12'h010) return okay(key_digest[offset[3:2]], '1);
        if (addr == REG_KEY_TENANT) return okay(32'(key_tenant), 32'hF_FFFF);
        if (addr == REG_KEY_ROUTE_METHOD) return okay(32'(key_route_method), 32'hF_FFFF);
        if (addr == REG_CTR_CMD) return okay('0, '1);
        if (is_tier_register(offset, 12'h100, 12'h020, 6, tier, word)) begin
          if (tier >= model.num_tiers) return okay('0, '1);
          return okay('0, '0);
        end
        return decerr();
      end
      WIN_EVENT: begin
        if (!model.events_present) return decerr();
        case (addr)
          REG_EVT_CTRL: return okay(32'(model.evt_enable), 32'h1);
          REG_RING_BASE_LO: return okay(model.ring_base[31:0], '1);
          REG_RING_BASE_HI: return okay(32'(model.ring_base[47:32]), 32'hFFFF);
          REG_RING_SIZE: return okay(model.ring_size, '1);
          REG_CONS_INDEX: return okay(model.cons_index, '1);
          REG_EVT_STATUS, REG_PROD_INDEX, REG_DROP_COUNT: return okay('0, '0);
          default: return decerr();
        endcase
      end
      WIN_STATS: begin
        if (!model.stats_present) return decerr();
        if (addr == REG_STAT_POLICY) return okay(32'(stat_policy), 32'hFFF);
        if (addr == REG_STAT_CMD) return okay('0, '1);
        if (offset >= 12'h010 && offset < 12'h030) return okay('0, '0);
        return decerr();
      end
      default: return decerr();
    endcase
  endfunction

endclass
