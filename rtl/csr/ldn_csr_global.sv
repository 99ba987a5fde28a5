// Global registers

module ldn_csr_global
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS,
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target regs,

    output logic enable,
    input  logic init_done,
    input  logic gate_busy,
    input  logic event_error,
    input  logic event_drop,
    output logic irq
);

  localparam int unsigned CONFIG_TIERS_LSB = 0;
  localparam int unsigned CONFIG_EVENTS_BIT = 8;
  localparam int unsigned CONFIG_STATS_BIT = 9;
  localparam int unsigned CONFIG_RETRY_BIT = 10;
  localparam int unsigned CONFIG_TCAM_BIT = 11;
  localparam int unsigned CONFIG_ENTRIES_LSB = 16;
  localparam int unsigned CONFIG_TCAM_ENTRIES_LSB = 24;
  localparam int unsigned LOG2_ENTRIES = $clog2(CTR_ENTRIES);
  localparam logic [CSR_DATA_W-1:0] CONFIG_VALUE =
      (CSR_DATA_W'(NUM_TIERS) << CONFIG_TIERS_LSB) |
      (CSR_DATA_W'(HAS_EVENT) << CONFIG_EVENTS_BIT) |
      (CSR_DATA_W'(HAS_STATS) << CONFIG_STATS_BIT) |
      (CSR_DATA_W'(1) << CONFIG_RETRY_BIT) |
      (CSR_DATA_W'(1) << CONFIG_TCAM_BIT) |
      (CSR_DATA_W'(LOG2_ENTRIES) << CONFIG_ENTRIES_LSB) |
      (CSR_DATA_W'(CLS_TCAM_IDX_W) << CONFIG_TCAM_ENTRIES_LSB);

  logic [     IRQ_W-1:0] irq_status;
  logic [     IRQ_W-1:0] irq_enable;
  logic                  event_error_seen;
  logic [     IRQ_W-1:0] irq_raise;
  logic [     IRQ_W-1:0] clear_bits;
  logic                  write_ctrl;
  logic                  write_irq_status;
  logic                  write_irq_enable;
  logic [CSR_DATA_W-1:0] read_data;

  // Decode the access; every request is answered in the next cycle
  assign regs.req_ready = 1'b1;
  assign write_ctrl = regs.req_valid && regs.req_write && regs.req_addr == GLOBAL_CTRL;
  assign write_irq_status = regs.req_valid && regs.req_write && regs.req_addr == GLOBAL_IRQ_STATUS;
  assign write_irq_enable = regs.req_valid && regs.req_write && regs.req_addr == GLOBAL_IRQ_ENABLE;
  assign clear_bits = (write_irq_status && regs.req_wstrb[0]) ? regs.req_wdata[IRQ_W-1:0] : '0;

  // The event error is a sticky level, so its rising edge raises the interrupt once
  assign irq_raise[IRQ_EVENT_ERROR] = event_error && !event_error_seen;
  assign irq_raise[IRQ_RECORD_DROP] = event_drop;

  // Update the writable registers; a new event wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      irq_status <= '0;
      irq_enable <= '0;
      event_error_seen <= 1'b0;
      irq <= 1'b0;
    end else begin
      event_error_seen <= event_error;
      if (write_ctrl && regs.req_wstrb[0]) begin
        enable <= regs.req_wdata[0];
      end
      if (write_irq_enable && regs.req_wstrb[0]) begin
        irq_enable <= regs.req_wdata[IRQ_W-1:0];
      end
      irq_status <= (irq_status & ~clear_bits) | irq_raise;
      irq <= |(irq_status & irq_enable);
    end
  end

  // Read mux
  always_comb begin
    unique case (regs.req_addr)
      GLOBAL_ID: read_data = ID_VALUE;
      GLOBAL_VERSION: read_data = VERSION_VALUE;
      GLOBAL_CONFIG: read_data = CONFIG_VALUE;
      GLOBAL_CTRL: read_data = CSR_DATA_W'(enable);
      GLOBAL_STATUS: read_data = CSR_DATA_W'({gate_busy, init_done});
      GLOBAL_IRQ_STATUS: read_data = CSR_DATA_W'(irq_status);
      GLOBAL_IRQ_ENABLE: read_data = CSR_DATA_W'(irq_enable);
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= regs.req_valid;
      regs.rsp_rdata <= regs.req_write ? '0 : read_data;
    end
  end

  assign regs.rsp_error = 1'b0;

endmodule
