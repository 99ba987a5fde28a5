// Register file constants

package ldn_csr_pkg;

  // Register windows, one child each
  localparam int unsigned NUM_WINDOWS = 7;
  localparam int unsigned WINDOW_IDX_W = 3;
  localparam int unsigned WINDOW_ADDR_W = 12;
  localparam int unsigned WORD_ADDR_W = WINDOW_ADDR_W - 2;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_GLOBAL = 3'd0;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_INGRESS = 3'd1;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_CLASSIFY = 3'd2;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_POLICY = 3'd3;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_COUNTER = 3'd4;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_EVENT = 3'd5;
  localparam logic [WINDOW_IDX_W-1:0] WINDOW_STATS = 3'd6;

  // Order queue depth of each direction
  localparam int unsigned ORDER_DEPTH = 4;

  // Global window
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_ID = 12'h000;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_VERSION = 12'h004;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_CONFIG = 12'h008;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_CTRL = 12'h010;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_STATUS = 12'h014;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_IRQ_STATUS = 12'h018;
  localparam logic [WINDOW_ADDR_W-1:0] GLOBAL_IRQ_ENABLE = 12'h01C;
  localparam logic [31:0] ID_VALUE = 32'h4C44_4E52;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0003;

  // Interrupt status bits
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned IRQ_EVENT_ERROR = 0;
  localparam int unsigned IRQ_RECORD_DROP = 1;

  // Counter window
  localparam logic [WINDOW_ADDR_W-1:0] CTR_KEY_DIGEST0 = 12'h000;
  localparam logic [WINDOW_ADDR_W-1:0] CTR_KEY_TENANT = 12'h010;
  localparam logic [WINDOW_ADDR_W-1:0] CTR_KEY_ROUTE_METHOD = 12'h014;
  localparam logic [WINDOW_ADDR_W-1:0] CTR_CMD = 12'h018;
  localparam logic [WINDOW_ADDR_W-1:0] CTR_RESULT_BASE = 12'h100;
  localparam int unsigned CTR_RESULT_STRIDE = 'h20;
  localparam int unsigned CTR_RESULT_WORDS = 6;
  localparam int unsigned CTR_STATUS_WORD = 0;
  localparam int unsigned CTR_ROW_WORD = 1;
  localparam int unsigned CTR_EPOCH_WORD = 2;
  localparam int unsigned CTR_CURR_WORD = 3;
  localparam int unsigned CTR_PREV_WORD = 4;
  localparam int unsigned CTR_LABEL_WORD = 5;

  // Statistics window
  localparam logic [WINDOW_ADDR_W-1:0] STAT_POLICY = 12'h000;
  localparam logic [WINDOW_ADDR_W-1:0] STAT_CMD = 12'h004;
  localparam logic [WINDOW_ADDR_W-1:0] STAT_RESULT_BASE = 12'h010;
  localparam int unsigned STAT_RESULT_WORDS = 8;

  // Window sizes seen by the other units
  localparam int unsigned INGRESS_SEED_WORDS = 16;
  localparam logic [WINDOW_ADDR_W-1:0] INGRESS_TIME_BASE = 12'h080;
  localparam int unsigned INGRESS_TIME_WORDS = 4;
  localparam logic [WINDOW_ADDR_W-1:0] INGRESS_TEMPLATE_BASE = 12'h100;
  localparam int unsigned TEMPLATE_STRIDE = 'h20;
  localparam int unsigned TEMPLATE_WORDS = 6;
  localparam int unsigned CLASSIFY_WORDS = 6;
  localparam int unsigned POLICY_WORDS = 11;
  localparam int unsigned EVENT_WORDS = 8;

  // Expand byte strobes to a bit mask
  function automatic logic [ldn_pkg::CSR_DATA_W-1:0] strobe_mask(
      input logic [ldn_pkg::CSR_STRB_W-1:0] strb);
    logic [ldn_pkg::CSR_DATA_W-1:0] mask;
    for (int unsigned lane = 0; lane < ldn_pkg::CSR_STRB_W; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

endpackage
