// FIFO unit test

module ldn_fifo_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_tb_check_pkg::*;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned DEPTHS[NUM_DUTS] = '{1, 4, 5};
  localparam int unsigned WIDTHS[NUM_DUTS] = '{8, 16, 33};
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned RESET_CYCLE = 2500;

  logic clk = 1'b0;
  logic [NUM_DUTS-1:0] done = '0;

  always #1 clk = ~clk;

  for (genvar d = 0; d < NUM_DUTS; d++) begin : g_dut
    localparam int unsigned DEPTH = DEPTHS[d];
    localparam int unsigned WIDTH = WIDTHS[d];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               rst_n;
    logic               push;
    logic [  WIDTH-1:0] push_data;
    logic               full;
    logic               pop;
    logic [  WIDTH-1:0] pop_data;
    logic               empty;
    logic [COUNT_W-1:0] count;
    logic [  WIDTH-1:0] expected  [$];

    ldn_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );

    // Draw a random word of any width
    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word = '0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    initial begin
      int unsigned push_percent;
      int unsigned pop_percent;

      rst_n = 1'b0;
      push = 1'b0;
      pop = 1'b0;
      push_data = '0;
      repeat (3) @(negedge clk);

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        // Change the traffic mix every 200 cycles
        if (cycle % 200 == 0) begin
          push_percent = $urandom_range(10, 95);
          pop_percent  = $urandom_range(10, 95);
        end

        // Fill up before the reset
        if (cycle == RESET_CYCLE - 50) begin
          push_percent = 90;
          pop_percent  = 10;
        end

        // Reset in mid-traffic, with requests still driven
        if (cycle == RESET_CYCLE) begin
          $display("fifo depth %0d: reset with %0d entries", DEPTH, expected.size());
          rst_n = 1'b0;
          push  = 1'($urandom);
          pop   = 1'($urandom);
          @(negedge clk);
          @(negedge clk);
          expected.delete();
          check(empty && count == '0, $sformatf("depth %0d: not empty after reset", DEPTH));
        end
        rst_n = 1'b1;

        // Check outputs against the model
        check(count == COUNT_W'(expected.size()), $sformatf(
              "depth %0d: count %0d, expected %0d", DEPTH, count, expected.size()));
        check(empty == (expected.size() == 0), $sformatf("depth %0d: empty flag", DEPTH));
        check(full == (expected.size() == DEPTH), $sformatf("depth %0d: full flag", DEPTH));
        if (expected.size() != 0) begin
          check(pop_data == expected[0], $sformatf(
                "depth %0d: head %h, expected %h", DEPTH, pop_data, expected[0]));
        end

        // Drive the next cycle, first cycle after reset included
        pop = (expected.size() != 0) && ($urandom_range(99) < pop_percent);
        push = (expected.size() != DEPTH) && ($urandom_range(99) < push_percent);
        push_data = random_word();
        if (pop) begin
          void'(expected.pop_front());
        end
        if (push) begin
          expected.push_back(push_data);
        end
        @(negedge clk);
        if (cycle % 1000 == 999) begin
          $display("fifo depth %0d: %0d cycles", DEPTH, cycle + 1);
        end
      end

      push = 1'b0;
      pop = 1'b0;
      done[d] = 1'b1;
    end
  end

  // Wait for every instance
  initial begin
    wait (&done);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "timeout");
  end

endmodule
