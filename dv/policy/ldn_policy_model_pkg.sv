// Policy reference model

package ldn_policy_model_pkg;
  import ldn_pkg::*;

  localparam longint unsigned MS = 64'd1_000_000;
  localparam longint unsigned LABEL_MOD = 64'd1 << EPOCH_W;
  localparam longint unsigned COARSE_UNIT = 64'd1 << EXPIRY_SHIFT;
  localparam longint unsigned COARSE_MOD = 64'd1 << EXPIRY_W;

  typedef struct {
    longint unsigned limit;
    longint unsigned soft_mark;
    longint unsigned window;
    int unsigned     action;
    bit              count_denied;
    ptype_e          ptype;
    longint unsigned burst;
    longint unsigned label;
    longint unsigned start;
  } model_policy_t;

  typedef struct {
    policy_t             pol;
    logic [EPOCH_W-1:0]  label;
    logic [WINDOW_W-1:0] elapsed;
    logic [TS_W-1:0]     win_start;
    logic [EXPIRY_W-1:0] expiry;
  } tier_expect_t;

  // Reciprocal and shift as defined, with 128-bit integers
  function automatic void reciprocal(input longint unsigned window,
                                     output logic [RECIP_W-1:0] recip,
                                     output logic [NORM_SHIFT_W-1:0] shift);
    int unsigned log2_floor;
    logic [127:0] dividend;
    logic [127:0] quotient;
    log2_floor = 0;
    while ((128'd1 << (log2_floor + 1)) <= 128'(window)) begin
      log2_floor++;
    end
    dividend = (128'd1 << (log2_floor + 32)) - 128'd1;
    quotient = dividend / 128'(window);
    recip = RECIP_W'(quotient);
    shift = NORM_SHIFT_W'(41 - log2_floor);
  endfunction

  function automatic int unsigned floor_log2(input longint unsigned value);
    int unsigned result;
    result = 0;
    while ((128'd1 << (result + 1)) <= 128'(value)) begin
      result++;
    end
    return result;
  endfunction

  function automatic bit is_bucket(input ptype_e ptype);
    return (ptype == PTYPE_TOKEN) || (ptype == PTYPE_GCRA);
  endfunction

  // Rate T = ceil(W x 2^z / limit) and rate_shift = z + 10 as defined, with 128-bit integers
  function automatic void bucket_rate(input longint unsigned window, input longint unsigned limit,
                                      output logic [RATE_W-1:0] rate,
                                      output logic [RATE_SHIFT_W-1:0] rate_shift);
    int z;
    logic [127:0] dividend;
    logic [127:0] divisor;
    logic [127:0] quotient;
    z = 31 + int'(floor_log2(limit)) - int'(floor_log2(window));
    dividend = 128'(window);
    divisor = 128'(limit);
    if (z >= 0) begin
      dividend = dividend << z;
    end else begin
      divisor = divisor << (-z);
    end
    quotient = (dividend + divisor - 128'd1) / divisor;
    rate = RATE_W'(quotient);
    rate_shift = RATE_SHIFT_W'(z + 10);
    if (quotient <= (128'd1 << 30) || quotient > (128'd1 << 32) || z + 10 < 0 || z + 10 > 45) begin
      $error("model: rate %0d shift %0d out of range for W %0d limit %0d", quotient, z + 10,
             window, limit);
    end
  endfunction

  // Drain rate floor(limit x 2^(p + 1 + G) / W) as defined, with 128-bit integers
  function automatic logic [DRAIN_RATE_W-1:0] drain_rate(
      input longint unsigned window, input longint unsigned limit, input ptype_e ptype);
    int unsigned fraction_bits;
    logic [127:0] quotient;
    fraction_bits = (ptype == PTYPE_GCRA) ? BKT_FRAC_W : 0;
    quotient = (128'(limit) << (floor_log2(window) + 1 + fraction_bits)) / 128'(window);
    if (quotient >= (128'd1 << DRAIN_RATE_W)) begin
      $error("model: drain rate %0d out of range for W %0d limit %0d", quotient, window, limit);
    end
    return DRAIN_RATE_W'(quotient);
  endfunction

  // Same value from real arithmetic, to cross-check the integer reference
  function automatic real drain_rate_real(input longint unsigned window,
                                          input longint unsigned limit, input ptype_e ptype);
    int unsigned fraction_bits;
    fraction_bits = (ptype == PTYPE_GCRA) ? BKT_FRAC_W : 0;
    return real'(limit) * (2.0 ** (floor_log2(window) + 1 + fraction_bits)) / real'(window);
  endfunction

  // A write of these fields is accepted
  function automatic bit write_valid(input longint unsigned window, input longint unsigned limit,
                                     input ptype_e ptype, input longint unsigned burst);
    if (window < 64'd1_000_000 || window > 64'd3_600_000_000_000 || ptype == PTYPE_RSVD) begin
      return 0;
    end
    return !is_bucket(ptype) || (burst >= 1 && burst <= limit);
  endfunction

  // Same value from real arithmetic, to cross-check the integer reference
  function automatic longint unsigned reciprocal_real(input longint unsigned window);
    int unsigned log2_floor;
    real scaled;
    log2_floor = $clog2(window + 1) - 1;
    scaled = (2.0 ** (log2_floor + 32)) / real'(window);
    return longint'($floor(scaled - 1.0e-6));
  endfunction

  class policy_model;
    model_policy_t   policies       [NUM_POLICIES];
    longint unsigned now;
    int unsigned     restarts;
    int unsigned     write_restarts;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (policies[i]) begin
        policies[i] = '{
            limit: 0,
            soft_mark: 0,
            window: MS,
            action: 0,
            count_denied: 0,
            ptype: PTYPE_SLIDING,
            burst: 0,
            label: 0,
            start: 0
        };
      end
      now = 0;
      restarts = 0;
      write_restarts = 0;
    endfunction

    // Window of a policy that contains t
    function void window_of(input int idx, input longint unsigned t, output longint unsigned label,
                            output longint unsigned start);
      longint unsigned windows;
      if (t < policies[idx].start) begin
        $error("model: time %0d before the start %0d of policy %0d", t, policies[idx].start, idx);
      end
      windows = (t - policies[idx].start) / policies[idx].window;
      label   = (policies[idx].label + windows) % LABEL_MOD;
      start   = policies[idx].start + windows * policies[idx].window;
    endfunction

    // Restart rule before a request at t; no policy can restart unless t > now + 3W
    function void before_request(input longint unsigned t);
      longint unsigned label;
      longint unsigned start;
      if (t <= now + 3 * MS) begin
        return;
      end
      foreach (policies[i]) begin
        window_of(i, now, label, start);
        if (t >= start + 4 * policies[i].window) begin
          policies[i].start = t;
          policies[i].label = (label + 3) % LABEL_MOD;
          restarts++;
        end
      end
    endfunction

    // Accept a request and return its effective time
    function longint unsigned accept(input longint unsigned ts);
      longint unsigned t;
      t = (ts > now) ? ts : now;
      before_request(t);
      now = t;
      return t;
    endfunction

    function policy_t static_fields(input int idx);
      policy_t pol;
      reciprocal(policies[idx].window, pol.recip, pol.norm_shift);
      pol.cfg.limit = COUNT_W'(policies[idx].limit);
      pol.cfg.soft_mark = COUNT_W'(policies[idx].soft_mark);
      pol.cfg.window = WINDOW_W'(policies[idx].window);
      pol.cfg.action = action_e'(policies[idx].action);
      pol.cfg.count_denied = policies[idx].count_denied;
      pol.cfg.ptype = policies[idx].ptype;
      pol.cfg.burst = COUNT_W'(policies[idx].burst);
      pol.rate = '0;
      pol.rate_shift = '0;
      pol.drain_rate = '0;
      if (is_bucket(policies[idx].ptype)) begin
        bucket_rate(policies[idx].window, policies[idx].limit, pol.rate, pol.rate_shift);
        pol.drain_rate = drain_rate(policies[idx].window, policies[idx].limit, policies[idx].ptype);
      end
      return pol;
    endfunction

    // Results of one tier for a slot at time t
    function tier_expect_t lookup(input int idx, input longint unsigned t);
      tier_expect_t result;
      longint unsigned label;
      longint unsigned start;
      logic [127:0] expiry_base;
      window_of(idx, t, label, start);
      result.pol = static_fields(idx);
      result.label = EPOCH_W'(label);
      result.elapsed = WINDOW_W'(t - start);
      result.win_start = start;
      expiry_base = 128'(start) + 128'(2 * policies[idx].window) + 128'(COARSE_UNIT - 1);
      result.expiry = EXPIRY_W'((expiry_base / 128'(COARSE_UNIT)) % 128'(COARSE_MOD));
      return result;
    endfunction

    static function logic [EXPIRY_W-1:0] coarse(input longint unsigned t);
      return EXPIRY_W'((t / COARSE_UNIT) % COARSE_MOD);
    endfunction

    // Policy write in its stolen slot. A new W or type, or a new limit or B of a bucket type,
    // restarts the windows at now.
    function void write(input int idx, input longint unsigned limit,
                        input longint unsigned soft_mark, input longint unsigned window,
                        input int unsigned action, input bit count_denied,
                        input ptype_e ptype = PTYPE_SLIDING, input longint unsigned burst = 0);
      longint unsigned label;
      longint unsigned start;
      bit restart;
      restart = (window != policies[idx].window) || (ptype != policies[idx].ptype) ||
          (is_bucket(ptype) && (limit != policies[idx].limit || burst != policies[idx].burst));
      if (restart) begin
        write_restarts++;
        window_of(idx, now, label, start);
        policies[idx].start  = now;
        policies[idx].label  = (label + 3) % LABEL_MOD;
        policies[idx].window = window;
      end
      policies[idx].limit = limit;
      policies[idx].soft_mark = soft_mark;
      policies[idx].action = action;
      policies[idx].count_denied = count_denied;
      policies[idx].ptype = ptype;
      policies[idx].burst = burst;
    endfunction

    // An anchor read back lies on the policy's grid and holds or precedes the reference time
    function bit anchor_plausible(input int idx, input longint unsigned label,
                                  input longint unsigned start, input longint unsigned ref_time);
      return on_grid(policies[idx], label, start, ref_time);
    endfunction

    // The same against a policy as it was when the read took its slot
    static function bit on_grid(input model_policy_t policy, input longint unsigned label,
                                input longint unsigned start, input longint unsigned ref_time);
      longint unsigned windows;
      if (start < policy.start) begin
        return 0;
      end
      if ((start - policy.start) % policy.window != 0) begin
        return 0;
      end
      windows = (start - policy.start) / policy.window;
      if (label != (policy.label + windows) % LABEL_MOD) begin
        return 0;
      end
      return (start <= ref_time) && (ref_time < start + 2 * policy.window);
    endfunction
  endclass

endpackage
