// FIFO checker

module ldn_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic [          WIDTH-1:0] push_data,
    input logic                       full,
    input logic                       pop,
    input logic [          WIDTH-1:0] pop_data,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  `include "ldn_checks_off.svh"

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] model       [$];
  logic [  WIDTH-1:0] model_head;
  logic [COUNT_W-1:0] model_count;

  // Track contents in order
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(push_data);
      end
    end
    model_count <= COUNT_W'(model.size());
    model_head  <= (model.size() != 0) ? model[0] : '0;
  end

  // Handshake rules
  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({push, pop}));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (checks_off) !(push && full));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (checks_off) !(pop && empty));

  // Count and flags
  a_count_bound :
  assert property (@(posedge clk) disable iff (checks_off) count <= COUNT_W'(DEPTH));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (checks_off) empty == (count == '0));
  a_full_flag :
  assert property (@(posedge clk) disable iff (checks_off) full == (count == COUNT_W'(DEPTH)));
  a_count_model :
  assert property (@(posedge clk) disable iff (checks_off) count == model_count);
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> empty);

  // Data leaves in push order
  a_order :
  assert property (@(posedge clk) disable iff (checks_off) pop |-> pop_data == model_head);

  c_full :
  cover property (@(posedge clk) disable iff (checks_off) full);
  c_push_pop :
  cover property (@(posedge clk) disable iff (checks_off) push && pop);

endmodule

bind ldn_fifo ldn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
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
