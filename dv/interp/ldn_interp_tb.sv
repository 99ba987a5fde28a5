// Bucket drain values of the interpolation

module ldn_interp_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned TIER = 1;
  localparam int unsigned LATENCY = STAGE_COMMIT - STAGE_TIER;
  localparam int unsigned RANDOM_DRAWS = 20000;
  localparam longint unsigned HOUR = 64'd3_600_000_000_000;
  localparam longint unsigned MILLISECOND = 64'd1_000_000;
  localparam longint unsigned LIMIT_MAX = (64'd1 << COUNT_W) - 1;

  typedef logic [127:0] wide_t;
  typedef logic signed [127:0] signed_wide_t;

  typedef struct {
    longint unsigned    window;
    longint unsigned    elapsed;
    longint unsigned    limit;
    longint unsigned    burst;
    longint unsigned    cost;
    ptype_e             ptype;
    logic [EPOCH_W-1:0] label;
  } draw_t;

  typedef struct {
    draw_t        draw;
    signed_wide_t bound[2];
    signed_wide_t drain[2];
    signed_wide_t cap[2];
    wide_t        restart;
    wide_t        full;
    wide_t        floor;
    bit           cost_fits;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned draws = 0;
  int unsigned rounded_up = 0;
  int unsigned bucket_draws = 0;
  expect_t pending[$];

  ldn_fe_if fe ();
  ldn_hz_if hz ();
  ldn_ip_if ip ();

  ldn_interp #(
      .TIER(TIER)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fe   (fe),
      .hz   (hz),
      .ip   (ip)
  );

  always #1 clk = ~clk;

  function automatic int floor_log2(input longint unsigned value);
    for (int i = 63; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  // Draw log-uniformly from [low, high]
  function automatic longint unsigned log_uniform(input longint unsigned low,
                                                  input longint unsigned high);
    longint unsigned value;
    int bits;
    do begin
      bits  = $urandom_range(floor_log2(high) + 1, floor_log2(low) + 1);
      value = {$urandom, $urandom} & ((64'd1 << bits) - 1);
    end while (value < low || value > high);
    return value;
  endfunction

  // Pick a window among the corners or at random
  function automatic longint unsigned pick_window();
    int k;
    case ($urandom_range(
        5
    ))
      0: return MILLISECOND;
      1: return HOUR;
      2: begin
        k = $urandom_range(41, 20);
        return 64'd1 << k;
      end
      3: begin
        k = $urandom_range(41, 20);
        return (64'd1 << k) - 1;
      end
      default: return log_uniform(MILLISECOND, HOUR);
    endcase
  endfunction

  function automatic longint unsigned pick_limit();
    int k;
    case ($urandom_range(
        5
    ))
      0: return 1;
      1: return LIMIT_MAX;
      2: begin
        k = $urandom_range(23, 0);
        return 64'd1 << k;
      end
      3: begin
        k = $urandom_range(24, 1);
        return (64'd1 << k) - 1;
      end
      default: return log_uniform(1, LIMIT_MAX);
    endcase
  endfunction

  // Drain grid of the type: 2^10 steps a call for GCRA, whole calls otherwise
  function automatic int grid_shift(input ptype_e ptype);
    return ptype == PTYPE_GCRA ? BKT_FRAC_W : 0;
  endfunction

  function automatic longint unsigned gcd(input longint unsigned a, input longint unsigned b);
    longint unsigned rest;
    while (b != 0) begin
      rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  // Spacing of the elapsed times at which elapsed x limit x 2^G is a multiple of W
  function automatic longint unsigned grid_step(input longint unsigned window,
                                                input longint unsigned limit, input ptype_e ptype);
    return window / gcd(window, limit << grid_shift(ptype));
  endfunction

  // Grid point: the first, the last below W, or one in between; just before it when early
  function automatic longint unsigned grid_point(input longint unsigned window,
                                                 input longint unsigned limit, input ptype_e ptype,
                                                 input int which, input bit early);
    longint unsigned step;
    longint unsigned last;
    longint unsigned point;
    step = grid_step(window, limit, ptype);
    last = (window - 1) / step;
    if (last == 0) return early ? window - 1 : 0;
    case (which)
      0: point = step;
      1: point = last * step;
      default: point = ({$urandom, $urandom} % last + 1) * step;
    endcase
    return early ? point - 1 : point;
  endfunction

  // Elapsed on the edges, on a token instant, just before one, on the exact grid, or anywhere
  function automatic longint unsigned pick_elapsed(
      input longint unsigned window, input longint unsigned limit, input ptype_e ptype);
    wide_t instant;
    longint unsigned tokens;
    tokens  = $urandom_range(32'(limit - 1), 0);
    instant = (wide_t'(tokens) * wide_t'(window) + wide_t'(limit) - 1) / wide_t'(limit);
    if (instant >= wide_t'(window)) instant = wide_t'(window - 1);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return window - 1;
      3: return window / 2;
      4: return 64'(instant);
      5: return instant == 0 ? 0 : 64'(instant) - 1;
      6: return grid_point(window, limit, ptype, $urandom_range(2), 1'b0);
      7: return grid_point(window, limit, ptype, $urandom_range(2), 1'b1);
      default: return {$urandom, $urandom} % window;
    endcase
  endfunction

  function automatic longint unsigned pick_burst(input longint unsigned limit);
    case ($urandom_range(
        3
    ))
      0: return 1;
      1: return limit;
      default: return log_uniform(1, limit);
    endcase
  endfunction

  function automatic longint unsigned pick_cost(input longint unsigned burst);
    longint unsigned cost_max;
    cost_max = (64'd1 << COST_W) - 1;
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return cost_max;
      3: return burst > cost_max ? cost_max : burst;
      4: return burst + 1 > cost_max ? cost_max : burst + 1;
      5: return burst - 1 > cost_max ? cost_max : burst - 1;
      default: return log_uniform(1, cost_max);
    endcase
  endfunction

  // Draw a slot of a bucket policy, or now and then of another type
  function automatic draw_t random_draw();
    draw_t draw;
    case ($urandom_range(
        9
    ))
      0: draw.ptype = PTYPE_SLIDING;
      1: draw.ptype = PTYPE_RSVD;
      2, 3, 4, 5: draw.ptype = PTYPE_TOKEN;
      default: draw.ptype = PTYPE_GCRA;
    endcase
    draw.window = pick_window();
    draw.limit = pick_limit();
    draw.elapsed = pick_elapsed(draw.window, draw.limit, draw.ptype);
    draw.burst = pick_burst(draw.limit);
    draw.cost = pick_cost(draw.burst);
    draw.label = EPOCH_W'($urandom);
    if (draw.ptype inside {PTYPE_SLIDING, PTYPE_RSVD}) begin
      draw.burst = {$urandom} % (LIMIT_MAX + 1);
    end
    return draw;
  endfunction

  // Drain rate of the policy, floor(limit x 2^(p + 1 + G) / W)
  function automatic wide_t drain_rate(input draw_t draw);
    int p;
    p = floor_log2(draw.window);
    return (wide_t'(draw.limit) << (p + 1 + grid_shift(draw.ptype))) / wide_t'(draw.window);
  endfunction

  // Exact drain in units of 2^-10: floor(e x limit / W) whole calls for a token bucket and
  // every other type, floor(e x limit x 2^10 / W) for GCRA
  function automatic wide_t exact_drain(input draw_t draw);
    wide_t calls;
    if (draw.ptype == PTYPE_GCRA) begin
      return (wide_t'(draw.elapsed) * wide_t'(draw.limit) << BKT_FRAC_W) / wide_t'(draw.window);
    end
    calls = wide_t'(draw.elapsed) * wide_t'(draw.limit) / wide_t'(draw.window);
    return calls << BKT_FRAC_W;
  endfunction

  // Count the slots whose drain is one step above floor(e x rate / 2^(p + 1)), and check
  // that it is never further away
  function automatic void count_round_up(input draw_t draw, input wide_t drain);
    wide_t estimate;
    wide_t exact;
    int p;
    p = floor_log2(draw.window);
    estimate = wide_t'(draw.elapsed) * drain_rate(draw) >> (p + 1);
    exact = drain >> (BKT_FRAC_W - grid_shift(draw.ptype));
    check(exact == estimate || exact == estimate + 1, $sformatf(
          "exact drain %0d steps, %0d from the rate (%s)", exact, estimate, describe(draw)));
    bucket_draws++;
    if (exact != estimate) rounded_up++;
  endfunction

  // Compute the outputs from the exact drain in wide arithmetic
  function automatic expect_t reference(input draw_t draw);
    expect_t         result;
    signed_wide_t    drain;
    signed_wide_t    slack;
    signed_wide_t    offset;
    longint unsigned restart_cost;
    drain = signed_wide_t'(exact_drain(draw));
    if (draw.ptype inside {PTYPE_TOKEN, PTYPE_GCRA}) count_round_up(draw, wide_t'(drain));
    slack = (signed_wide_t'(draw.burst) - signed_wide_t'(draw.cost)) <<< 10;
    for (int b = 0; b < 2; b++) begin
      offset = (b == int'(draw.label[0])) ? '0 : signed_wide_t'(draw.limit) <<< 10;
      result.bound[b] = slack + drain + offset;
      result.drain[b] = drain + offset;
      result.cap[b] = drain + slack + offset;
    end
    restart_cost = draw.cost < draw.burst ? draw.cost : draw.burst;
    result.restart = wide_t'(drain) + (wide_t'(restart_cost) << 10);
    result.full = wide_t'(drain) + (wide_t'(draw.burst) << 10);
    result.floor = wide_t'(drain);
    result.cost_fits = draw.cost <= draw.burst;
    result.draw = draw;
    return result;
  endfunction

  function automatic string describe(input draw_t draw);
    return $sformatf(
        "type %s W %0d elapsed %0d limit %0d B %0d cost %0d label %0d",
        draw.ptype.name(),
        draw.window,
        draw.elapsed,
        draw.limit,
        draw.burst,
        draw.cost,
        draw.label[0]
    );
  endfunction

  // Compare a signed output in full where the policy is valid, else in its own width
  function automatic void check_signed(input string name, input logic signed [BKT_CMP_W-1:0] actual,
                                       input signed_wide_t expected, input bit exact,
                                       input draw_t draw);
    bit ok;
    if (exact) ok = signed_wide_t'(actual) == expected;
    else ok = actual == BKT_CMP_W'(expected);
    check(ok, $sformatf("%s %0d, expected %0d (%s)", name, actual, expected, describe(draw)));
  endfunction

  function automatic void check_level(input string name, input logic [BKT_W-1:0] actual,
                                      input wide_t expected, input bit exact, input draw_t draw);
    bit ok;
    if (exact) ok = wide_t'(actual) == expected;
    else ok = actual == BKT_W'(expected);
    check(ok, $sformatf("%s %0d, expected %0d (%s)", name, actual, expected, describe(draw)));
  endfunction

  // Check the outputs of the slot that has reached the commit stage
  function automatic void check_outputs(input expect_t expected);
    bit exact;
    exact = expected.draw.ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
    for (int b = 0; b < 2; b++) begin
      check_signed($sformatf("bkt_bound[%0d]", b), ip.bkt_bound[b], expected.bound[b], exact,
                   expected.draw);
      check_signed($sformatf("bkt_drain[%0d]", b), ip.bkt_drain[b], expected.drain[b], exact,
                   expected.draw);
      check_signed($sformatf("bkt_cap[%0d]", b), ip.bkt_cap[b], expected.cap[b], exact,
                   expected.draw);
    end
    check_level("bkt_restart", ip.bkt_restart, expected.restart, exact, expected.draw);
    check_level("bkt_full", ip.bkt_full, expected.full, exact, expected.draw);
    check_level("bkt_floor", ip.bkt_floor, expected.floor, exact, expected.draw);
    check(ip.bkt_cost_fits == expected.cost_fits, $sformatf(
          "bkt_cost_fits %0b (%s)", ip.bkt_cost_fits, describe(expected.draw)));
  endfunction

  // Fill a tier with the draw, and the other tiers with noise. Every type but GCRA gets the
  // drain rate of a token bucket, so that the values of the other types can be compared too.
  function automatic tier_req_t tier_of(input draw_t draw);
    tier_req_t               tier;
    logic      [RECIP_W-1:0] recip;
    int                      p;
    tier = '0;
    p = floor_log2(draw.window);
    recip = RECIP_W'(((wide_t'(1) << (p + 32)) - 1) / wide_t'(draw.window));
    tier.en = 1'b1;
    tier.pol.cfg.window = WINDOW_W'(draw.window);
    tier.pol.cfg.limit = COUNT_W'(draw.limit);
    tier.pol.cfg.burst = COUNT_W'(draw.burst);
    tier.pol.cfg.ptype = draw.ptype;
    tier.pol.recip = recip;
    tier.pol.norm_shift = NORM_SHIFT_W'(41 - p);
    tier.pol.drain_rate = DRAIN_RATE_W'(drain_rate(draw));
    tier.label = draw.label;
    tier.elapsed = WINDOW_W'(draw.elapsed);
    return tier;
  endfunction

  // Present one slot at the tier stage and queue its expected outputs
  task automatic drive(input draw_t draw);
    draw_t noise;
    fe.valid = 1'b1;
    fe.slot = '0;
    fe.slot.op = OP_REQUEST;
    fe.slot.cost = COST_W'(draw.cost);
    for (int t = 0; t < MAX_TIERS; t++) begin
      noise = random_draw();
      noise.cost = draw.cost;
      fe.tier[t] = tier_of(t == TIER ? draw : noise);
    end
    hz.prev_base = COUNT_W'($urandom);
    hz.prev_pend = '0;
    ip.done_inc  = 1'($urandom);
    pending.push_back(reference(draw));
    draws++;
  endtask

  // Step one cycle and check the slot that arrives at the commit stage
  task automatic step();
    @(negedge clk);
    if (pending.size() >= LATENCY) begin
      check_outputs(pending.pop_front());
    end
  endtask

  // Sweep the corners of W, limit, elapsed, burst and cost
  task automatic run_corners();
    longint unsigned windows[6] = '{
        MILLISECOND,
        HOUR,
        (64'd1 << 20) - 1,
        64'd1 << 20,
        (64'd1 << 41) - 1,
        64'd1 << 41
    };
    longint unsigned limits[5] = '{1, 2, 64'd1 << 12, 64'd1_000_003, LIMIT_MAX};
    draw_t draw;
    foreach (windows[w]) begin
      foreach (limits[l]) begin
        for (int e = 0; e < 8; e++) begin
          for (int kind = 0; kind < 2; kind++) begin
            for (int my = 0; my < 2; my++) begin
              draw.window = windows[w];
              draw.limit  = limits[l];
              draw.ptype  = kind == 0 ? PTYPE_TOKEN : PTYPE_GCRA;
              case (e)
                0: draw.elapsed = 0;
                1: draw.elapsed = 1;
                2: draw.elapsed = windows[w] - 1;
                3: draw.elapsed = windows[w] / 3;
                4: draw.elapsed = grid_point(windows[w], limits[l], draw.ptype, 0, 1'b0);
                5: draw.elapsed = grid_point(windows[w], limits[l], draw.ptype, 0, 1'b1);
                6: draw.elapsed = grid_point(windows[w], limits[l], draw.ptype, 1, 1'b0);
                default: draw.elapsed = grid_point(windows[w], limits[l], draw.ptype, 1, 1'b1);
              endcase
              draw.burst = my == 0 ? 1 : limits[l];
              draw.cost  = my == 0 ? 1 : (64'd1 << COST_W) - 1;
              draw.label = EPOCH_W'(my);
              drive(draw);
              step();
            end
          end
        end
      end
    end
    $display("corners: %0d slots", draws);
  endtask

  task automatic run_random();
    for (int i = 0; i < RANDOM_DRAWS; i++) begin
      drive(random_draw());
      step();
      if (i % 5000 == 4999) begin
        $display("random: %0d slots", i + 1);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    fe.valid = 1'b0;
    fe.slot = '0;
    fe.tier = '0;
    hz.prev_base = '0;
    hz.prev_pend = '0;
    ip.done_inc = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_corners();
    run_random();

    // Drain the pipeline
    fe.valid = 1'b0;
    while (pending.size() != 0) begin
      @(negedge clk);
      check_outputs(pending.pop_front());
    end

    $display("%0d slots checked, %0d of %0d bucket drains one step above the rate's", draws,
             rounded_up, bucket_draws);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
