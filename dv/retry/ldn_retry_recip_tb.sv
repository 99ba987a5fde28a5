// Divisor reciprocal over every normalized divisor

module ldn_retry_recip_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;
  import ldn_retry_ref_pkg::*;

  localparam int unsigned LATENCY = 9;
  localparam int unsigned PICK_DELAY = 2;
  localparam int unsigned ZEROS_W = $clog2(COUNT_W);
  localparam int unsigned INV_W = 35;
  localparam longint unsigned NORM_LOW = 64'd1 << (COUNT_W - 1);
  localparam longint unsigned NORM_HIGH = 64'd1 << COUNT_W;
  localparam int unsigned RANDOM_DRAWS = 200000;
  localparam int unsigned REPORT_EVERY = 1 << 20;

  typedef struct {
    bit                      live;
    logic [1:0][COUNT_W-1:0] divisor;
    logic                    pick;
  } slot_t;

  logic                                       clk = 1'b0;
  logic            [        1:0][COUNT_W-1:0] divisor;
  logic                                       pick;
  logic            [  INV_W-1:0]              recip;
  logic            [ZEROS_W-1:0]              zeros;

  slot_t                                      slots          [$];
  longint unsigned                            driven = 0;
  longint unsigned                            checked = 0;
  wide_t                                      closest_margin;

  ldn_retry_recip #(
      .LATENCY(LATENCY)
  ) u_dut (
      .clk       (clk),
      .divisor   (divisor),
      .pick      (pick),
      .reciprocal(recip),
      .zeros     (zeros)
  );

  always #1 clk = ~clk;

  // Check the output of one slot against the definition and its stated facts. Messages
  // are formed only for a failure, because the sweep makes millions of checks.
  function automatic void check_slot(input slot_t slot);
    recip_t expected;
    longint unsigned value;
    wide_t product;
    bit ok;
    value = 64'(slot.divisor[slot.pick]);
    expected = recip_of(value);
    product = expected.recip * expected.norm;
    ok = wide_t'(recip) == expected.recip && int'(zeros) == expected.zeros;
    check(ok, ok ? "" : $sformatf(
          "d %0d: Y %0d lz %0d, expected Y %0d lz %0d",
          value,
          recip,
          zeros,
          expected.recip,
          expected.zeros
          ));
    ok = expected.error0 > 0 && expected.error1 > 0;
    check(ok, ok ? "" : $sformatf(
          "d %0d: Newton step factors %0d and %0d", value, expected.error0, expected.error1));
    ok = product <= (ONE << 57);
    check(ok, ok ? "" : $sformatf("d %0d: Y x dn = %0d is above 2^57", value, product));
    ok = product > (ONE << 57) - (ONE << 25);
    check(ok, ok ? "" : $sformatf("d %0d: Y x dn = %0d is 2^25 or more below 2^57", value, product
          ));
    ok = expected.recip <= (ONE << 34);
    check(ok, ok ? "" : $sformatf("d %0d: Y %0d above 2^34", value, expected.recip));
    if ((ONE << 57) - product < closest_margin) closest_margin = (ONE << 57) - product;
    checked++;
  endfunction

  // Present one divisor on a random side, with noise on the other
  task automatic drive(input longint unsigned value);
    slot_t slot;
    slot.live = 1'b1;
    slot.pick = 1'($urandom);
    slot.divisor[slot.pick] = COUNT_W'(value);
    slot.divisor[!slot.pick] = COUNT_W'($urandom);
    slots.push_back(slot);
    driven++;
    step();
  endtask

  // Push a bubble to move the last slots out
  task automatic bubble();
    slot_t slot;
    slot.live = 1'b0;
    slot.pick = 1'b0;
    slot.divisor = '0;
    slots.push_back(slot);
    step();
  endtask

  // Step one cycle: check the slot that leaves, and set the pick of the slot two stages in
  task automatic step();
    int count;
    count = slots.size();
    if (count > LATENCY) begin
      slot_t leaving;
      leaving = slots.pop_front();
      if (leaving.live) check_slot(leaving);
      count--;
    end
    divisor = slots[count-1].divisor;
    pick = count > PICK_DELAY ? slots[count-1-PICK_DELAY].pick : 1'b0;
    @(negedge clk);
  endtask

  task automatic run_normalized();
    for (longint unsigned value = NORM_LOW; value < NORM_HIGH; value++) begin
      drive(value);
      if ((value - NORM_LOW) % REPORT_EVERY == REPORT_EVERY - 1) begin
        $display("normalized: %0d of %0d divisors", value - NORM_LOW + 1, NORM_HIGH - NORM_LOW);
      end
    end
  endtask

  // Every 2^k - 1, 2^k and 2^k + 1, and the smallest divisors
  task automatic run_edges();
    for (int k = 0; k <= COUNT_W; k++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        longint signed value;
        value = (64'sd1 <<< k) + offset;
        if (value >= 1 && value < longint'(NORM_HIGH)) drive(64'(value));
      end
    end
    drive(1);
    drive(2);
    drive(3);
    drive(NORM_HIGH - 1);
    $display("edges: %0d divisors driven so far", driven);
  endtask

  task automatic run_random();
    longint unsigned value;
    for (int i = 0; i < RANDOM_DRAWS; i++) begin
      value = 64'($urandom_range(COUNT_W - 1, 0));
      value = 64'($urandom) & ((64'd1 << (value + 1)) - 1);
      drive(value == 0 ? 1 : value);
    end
    $display("random: %0d divisors of every size", RANDOM_DRAWS);
  endtask

  initial begin
    closest_margin = ONE << 57;
    divisor = '0;
    pick = 1'b0;
    @(negedge clk);

    run_edges();
    run_random();
    run_normalized();

    // Drain the pipeline
    repeat (LATENCY) bubble();

    $display("%0d slots checked, closest Y x dn to 2^57: %0d below", checked, closest_margin);
    check(checked == driven, $sformatf("%0d slots checked of %0d driven", checked, driven));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
