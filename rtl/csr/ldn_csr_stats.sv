// Statistics access by policy

module ldn_csr_stats
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target regs,

    // Control request, granted by the control port arbiter
    output logic                    cmd_valid,
    input  logic                    cmd_ready,
    output logic                    cmd_clear,
    output logic [POLICY_IDX_W-1:0] policy,

    ldn_ctl_rsp_if.sink results
);

  localparam int unsigned RESULT_IDX_W = $clog2(STAT_RESULT_WORDS);

  typedef enum logic [1:0] {
    STATS_IDLE,
    STATS_ISSUE,
    STATS_WAIT
  } stats_state_e;

  stats_state_e                                         state;
  logic         [STAT_RESULT_WORDS-1:0][CSR_DATA_W-1:0] sums;
  logic         [     POLICY_IDX_W-1:0]                 policy_bits;
  logic                                                 access;
  logic                                                 write_command;
  logic         [      WORD_ADDR_W-1:0]                 result_word;
  logic         [       CSR_DATA_W-1:0]                 read_data;

  // Decode the access; a command holds off the next one until it is answered
  assign regs.req_ready = (state == STATS_IDLE);
  assign access = regs.req_valid && regs.req_ready;
  assign write_command = access && regs.req_write && regs.req_addr == STAT_CMD;
  assign policy_bits = POLICY_IDX_W'(strobe_mask(regs.req_wstrb));
  assign result_word = regs.req_addr[WINDOW_ADDR_W-1:2] - WORD_ADDR_W'(STAT_RESULT_BASE >> 2);

  // Policy register, merged under the byte strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      policy <= '0;
    end else if (access && regs.req_write && regs.req_addr == STAT_POLICY) begin
      policy <= (policy & ~policy_bits) | (POLICY_IDX_W'(regs.req_wdata) & policy_bits);
    end
  end

  // Run one command: request a slot, then wait for the sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATS_IDLE;
      cmd_clear <= 1'b0;
      sums <= '0;
    end else begin
      unique case (state)
        STATS_IDLE: begin
          if (write_command) begin
            cmd_clear <= regs.req_wdata[0] && regs.req_wstrb[0];
            state <= STATS_ISSUE;
          end
        end
        STATS_ISSUE: begin
          if (cmd_ready) begin
            state <= STATS_WAIT;
          end
        end
        STATS_WAIT: begin
          if (results.stat_valid) begin
            sums  <= results.stat;
            state <= STATS_IDLE;
          end
        end
        default: state <= STATS_IDLE;
      endcase
    end
  end

  assign cmd_valid = (state == STATS_ISSUE);

  // Read mux; the sums are held low word first, in the order of the structure fields
  always_comb begin
    read_data = '0;
    if (regs.req_addr == STAT_POLICY) begin
      read_data = CSR_DATA_W'(policy);
    end else if (regs.req_addr >= STAT_RESULT_BASE &&
                 result_word < WORD_ADDR_W'(STAT_RESULT_WORDS)) begin
      read_data = sums[RESULT_IDX_W'(result_word)];
    end
  end

  // Answer register accesses in the next cycle, and a command once its sums are held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= (access && !write_command) || (state == STATS_WAIT && results.stat_valid);
      regs.rsp_rdata <= (access && !regs.req_write) ? read_data : '0;
    end
  end

  assign regs.rsp_error = 1'b0;

endmodule
