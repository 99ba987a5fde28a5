// Register window target with random latency

module ldn_csr_tb_target
  import ldn_csr_tb_pkg::*;
  import ldn_tb_check_pkg::*;
#(
    parameter int unsigned WINDOW = 1
) (
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target regs
);

  logic          ready;
  logic          answer_now;
  logic          late_valid;
  logic   [31:0] next_rdata;
  logic          next_error;
  logic   [31:0] late_rdata;
  logic          late_error;
  bit            busy;
  longint        cycle;
  longint        due;
  int            id;

  // Answer in the cycle of the request, or some cycles later
  assign regs.req_ready = ready;
  assign regs.rsp_valid = late_valid || (answer_now && regs.req_valid && ready);
  assign regs.rsp_rdata = late_valid ? late_rdata : next_rdata;
  assign regs.rsp_error = late_valid ? late_error : next_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy  = 1'b0;
      cycle = 0;
    end else begin
      cycle++;
      check(!(regs.req_valid && ready && busy), $sformatf(
            "window %0d got a second request before answering the first", WINDOW));
      if (late_valid) begin
        busy = 1'b0;
      end
      if (regs.req_valid && ready) begin
        if (regs.req_write) begin
          id = take_write(WINDOW, regs.req_addr, regs.req_wdata, regs.req_wstrb);
          answer_write(id, next_error ? SLVERR : OKAY);
        end else begin
          id = take_read(WINDOW, regs.req_addr);
          answer_read(id, next_error ? SLVERR : OKAY, next_rdata);
        end
        if (!answer_now) begin
          busy = 1'b1;
          due  = cycle + longint'($urandom_range(1, child_latency_max + 1));
          late_rdata <= next_rdata;
          late_error <= next_error;
        end
      end
    end
  end

  // Draw the next cycle's readiness and answer
  always @(negedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
      answer_now <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      late_valid <= busy && cycle >= due;
      ready <= !busy && !child_stall[WINDOW] && $urandom_range(99) < child_ready_rate;
      answer_now <= $urandom_range(3) == 0;
      next_rdata <= $urandom;
      next_error <= $urandom_range(99) < child_error_rate;
    end
  end

  initial begin
    ready = 1'b0;
    answer_now = 1'b0;
    late_valid = 1'b0;
    next_rdata = '0;
    next_error = 1'b0;
    late_rdata = '0;
    late_error = 1'b0;
  end

endmodule
