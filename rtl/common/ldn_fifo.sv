// Register FIFO

module ldn_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       full,
    input  logic                       pop,
    output logic [          WIDTH-1:0] pop_data,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] slots     [DEPTH];
  logic [  PTR_W-1:0] head;
  logic [  PTR_W-1:0] tail;
  logic [  PTR_W-1:0] head_next;
  logic [  PTR_W-1:0] tail_next;
  logic [COUNT_W-1:0] count_q;

  // Advance pointers with wrap at any depth
  assign head_next = (head == LAST) ? '0 : head + 1'b1;
  assign tail_next = (tail == LAST) ? '0 : tail + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail <= tail_next;
      end
      if (pop) begin
        head <= head_next;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store data, never reset
  always_ff @(posedge clk) begin
    if (push) begin
      slots[tail] <= push_data;
    end
  end

  assign pop_data = slots[head];
  assign count = count_q;
  assign empty = (count_q == '0);
  assign full = (count_q == COUNT_W'(DEPTH));

endmodule
