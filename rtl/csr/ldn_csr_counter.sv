// Counter access by key

module ldn_csr_counter
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target regs,

    // Control request, granted by the control port arbiter
    output logic                cmd_valid,
    input  logic                cmd_ready,
    output logic                cmd_clear,
    output logic [DIGEST_W-1:0] key_digest,
    output logic [TENANT_W-1:0] key_tenant,
    output logic [ ROUTE_W-1:0] key_route,
    output logic [METHOD_W-1:0] key_method,

    ldn_ctl_rsp_if.sink results
);

  localparam int unsigned DIGEST_WORDS = DIGEST_W / CSR_DATA_W;
  localparam int unsigned STATUS_HIT_BIT = 1;
  localparam int unsigned STATUS_WAY_LSB = 2;
  localparam int unsigned STATUS_EVENT_BIT = 4;
  localparam int unsigned STATUS_BANK_LSB = 8;
  localparam int unsigned EPOCH_POLICY_LSB = 20;
  localparam int unsigned RESULT_SEL_W = WORD_ADDR_W - 3;
  localparam int unsigned COLUMN_W = 3;

  typedef enum logic [1:0] {
    COUNTER_IDLE,
    COUNTER_ISSUE,
    COUNTER_WAIT
  } counter_state_e;

  counter_state_e                    state;
  ctr_result_t    [   NUM_TIERS-1:0] result;
  logic           [  CSR_DATA_W-1:0] digest_words  [DIGEST_WORDS];
  logic           [  CSR_DATA_W-1:0] write_bits;
  logic                              access;
  logic                              write_command;
  logic           [ WORD_ADDR_W-1:0] word;
  logic           [RESULT_SEL_W-1:0] result_row;
  logic           [    COLUMN_W-1:0] column;
  logic           [  CSR_DATA_W-1:0] read_data;
  logic           [  CSR_DATA_W-1:0] result_word;

  // Decode the access; a command holds off the next one until it is answered
  assign regs.req_ready = (state == COUNTER_IDLE);
  assign access = regs.req_valid && regs.req_ready;
  assign write_command = access && regs.req_write && regs.req_addr == CTR_CMD;
  assign write_bits = regs.req_wdata & strobe_mask(regs.req_wstrb);
  assign word = regs.req_addr[WINDOW_ADDR_W-1:2];
  assign result_row = word[WORD_ADDR_W-1:3];
  assign column = word[COLUMN_W-1:0];

  // Key registers, merged under the byte strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DIGEST_WORDS; i++) begin
        digest_words[i] <= '0;
      end
      key_tenant <= '0;
      key_route  <= '0;
      key_method <= '0;
    end else if (access && regs.req_write) begin
      for (int unsigned i = 0; i < DIGEST_WORDS; i++) begin
        if (regs.req_addr == CTR_KEY_DIGEST0 + WINDOW_ADDR_W'(4 * i)) begin
          digest_words[i] <= (digest_words[i] & ~strobe_mask(regs.req_wstrb)) | write_bits;
        end
      end
      if (regs.req_addr == CTR_KEY_TENANT) begin
        key_tenant <= (key_tenant & ~TENANT_W'(strobe_mask(regs.req_wstrb))) |
            TENANT_W'(write_bits);
      end
      if (regs.req_addr == CTR_KEY_ROUTE_METHOD) begin
        {key_method, key_route} <=
            ({key_method, key_route} & ~(METHOD_W + ROUTE_W)'(strobe_mask(regs.req_wstrb))) |
            (METHOD_W + ROUTE_W)'(write_bits);
      end
    end
  end

  for (genvar i = 0; i < DIGEST_WORDS; i++) begin : g_digest
    assign key_digest[i*CSR_DATA_W+:CSR_DATA_W] = digest_words[i];
  end

  // Run one command: request a slot, then wait for the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COUNTER_IDLE;
      cmd_clear <= 1'b0;
      result <= '0;
    end else begin
      unique case (state)
        COUNTER_IDLE: begin
          if (write_command) begin
            cmd_clear <= write_bits[0];
            state <= COUNTER_ISSUE;
          end
        end
        COUNTER_ISSUE: begin
          if (cmd_ready) begin
            state <= COUNTER_WAIT;
          end
        end
        COUNTER_WAIT: begin
          if (results.ctr_valid) begin
            result <= results.ctr;
            state  <= COUNTER_IDLE;
          end
        end
        default: state <= COUNTER_IDLE;
      endcase
    end
  end

  assign cmd_valid = (state == COUNTER_ISSUE);

  // Format one result word; tiers that are not built read as zero
  always_comb begin
    result_word = '0;
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      if (result_row == RESULT_SEL_W'((32'(CTR_RESULT_BASE) >> 5) + t)) begin
        unique case (column)
          COLUMN_W'(CTR_STATUS_WORD):
          result_word = (CSR_DATA_W'(result[t].en)) |
              (CSR_DATA_W'(result[t].hit) << STATUS_HIT_BIT) |
              (CSR_DATA_W'(result[t].way) << STATUS_WAY_LSB) |
              (CSR_DATA_W'(result[t].event_sent) << STATUS_EVENT_BIT) |
              (CSR_DATA_W'(result[t].bank) << STATUS_BANK_LSB);
          COLUMN_W'(CTR_ROW_WORD): result_word = CSR_DATA_W'(result[t].row);
          COLUMN_W'(CTR_EPOCH_WORD):
          result_word = CSR_DATA_W'(result[t].epoch) |
              (CSR_DATA_W'(result[t].policy) << EPOCH_POLICY_LSB);
          COLUMN_W'(CTR_CURR_WORD): result_word = CSR_DATA_W'(result[t].curr);
          COLUMN_W'(CTR_PREV_WORD): result_word = CSR_DATA_W'(result[t].prev);
          COLUMN_W'(CTR_LABEL_WORD): result_word = CSR_DATA_W'(result[t].label);
          default: result_word = '0;
        endcase
      end
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    if (regs.req_addr >= CTR_RESULT_BASE) begin
      read_data = result_word;
    end else begin
      for (int unsigned i = 0; i < DIGEST_WORDS; i++) begin
        if (regs.req_addr == CTR_KEY_DIGEST0 + WINDOW_ADDR_W'(4 * i)) begin
          read_data = digest_words[i];
        end
      end
      if (regs.req_addr == CTR_KEY_TENANT) begin
        read_data = CSR_DATA_W'(key_tenant);
      end
      if (regs.req_addr == CTR_KEY_ROUTE_METHOD) begin
        read_data = CSR_DATA_W'({key_method, key_route});
      end
    end
  end

  // Answer register accesses in the next cycle, and a command once its result is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= (access && !write_command) || (state == COUNTER_WAIT && results.ctr_valid);
      regs.rsp_rdata <= (access && !regs.req_write) ? read_data : '0;
    end
  end

  assign regs.rsp_error = 1'b0;

endmodule
