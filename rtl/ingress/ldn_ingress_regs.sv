// Ingress register window

module ldn_ingress_regs
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target regs,

    input logic            enable,
    input logic            seed_hold,
    input logic [TS_W-1:0] now,
    input logic [TS_W-1:0] t_done,

    output logic [       SEED_W-1:0]                 cls_seed,
    output logic [    NUM_TIERS-1:0][    SEED_W-1:0] tier_seed,
    output logic [NUM_TEMPLATES-1:0][TEMPLATE_W-1:0] templates
);

  localparam int unsigned WINDOW_ADDR_W = 12;
  localparam int unsigned SEED_WORDS = SEED_W / CSR_DATA_W;
  localparam int unsigned TEMPLATE_WORDS = (TEMPLATE_W + CSR_DATA_W - 1) / CSR_DATA_W;
  localparam int unsigned TEMPLATE_SLOTS = 8;
  localparam int unsigned TEMPLATE_PAD_W = TEMPLATE_SLOTS * CSR_DATA_W;
  localparam logic [TEMPLATE_PAD_W-1:0] TEMPLATE_BITS = {
    {(TEMPLATE_PAD_W - TEMPLATE_W) {1'b0}}, {TEMPLATE_W{1'b1}}
  };

  // Register offsets
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_CLS_SEED = 12'h000;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_TIER_SEED = 12'h010;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_NOW_LO = 12'h080;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_NOW_HI = 12'h084;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_TDONE_LO = 12'h088;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_TDONE_HI = 12'h08C;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_TEMPLATE = 12'h100;
  localparam int unsigned SEED_STRIDE_LOG2 = 4;
  localparam int unsigned TEMPLATE_STRIDE_LOG2 = 5;

  // Decoded access
  logic                                                          accept;
  logic [    CSR_DATA_W-1:0]                                     write_mask;
  logic [    CSR_DATA_W-1:0]                                     write_data;
  logic                                                          hit_cls_seed;
  logic                                                          hit_tier_seed;
  logic                                                          hit_template;
  logic                                                          hit_time;
  logic [               1:0]                                     word;
  logic [               1:0]                                     seed_tier;
  logic [TEMPLATE_IDX_W-1:0]                                     template_sel;
  logic [               2:0]                                     template_word;
  logic                                                          writable;
  logic                                                          write_held;
  logic [ WINDOW_ADDR_W-1:0]                                     word_addr;
  logic [    CSR_DATA_W-1:0]                                     read_data;

  // Stored words
  logic [    SEED_WORDS-1:0][    CSR_DATA_W-1:0]                 cls_seed_q;
  logic [     MAX_TIERS-1:0][    SEED_WORDS-1:0][CSR_DATA_W-1:0] tier_seed_q;
  logic [ NUM_TEMPLATES-1:0][TEMPLATE_PAD_W-1:0]                 template_q;

  // Response
  logic                                                          rsp_valid_q;
  logic [    CSR_DATA_W-1:0]                                     rsp_rdata_q;
  logic                                                          rsp_error_q;

  // A seed or template write waits while a slot in flight may still read the old value
  assign write_held = regs.req_write && writable && !enable && seed_hold;
  assign regs.req_ready = !rsp_valid_q && !write_held;
  assign accept = regs.req_valid && regs.req_ready;

  for (genvar b = 0; b < CSR_STRB_W; b++) begin : g_mask
    assign write_mask[b*8+:8] = {8{regs.req_wstrb[b]}};
  end
  assign write_data = regs.req_wdata & write_mask;

  // Decode the window, byte lanes ignored
  assign word_addr = regs.req_addr & ~WINDOW_ADDR_W'(3);
  assign word = regs.req_addr[3:2];
  assign seed_tier = 2'(regs.req_addr[WINDOW_ADDR_W-1:SEED_STRIDE_LOG2] - 1'b1);
  assign template_sel = TEMPLATE_IDX_W'((regs.req_addr - ADDR_TEMPLATE) >> TEMPLATE_STRIDE_LOG2);
  assign template_word = regs.req_addr[4:2];
  assign hit_cls_seed  = (regs.req_addr[WINDOW_ADDR_W-1:SEED_STRIDE_LOG2] ==
                          ADDR_CLS_SEED[WINDOW_ADDR_W-1:SEED_STRIDE_LOG2]);
  assign hit_tier_seed = (regs.req_addr >= ADDR_TIER_SEED) &&
      (regs.req_addr < ADDR_TIER_SEED + WINDOW_ADDR_W'(MAX_TIERS << SEED_STRIDE_LOG2));
  assign hit_template  = (regs.req_addr >= ADDR_TEMPLATE) &&
      (regs.req_addr < ADDR_TEMPLATE + WINDOW_ADDR_W'(NUM_TEMPLATES << TEMPLATE_STRIDE_LOG2)) &&
      (template_word < 3'(TEMPLATE_WORDS));
  assign hit_time      = (word_addr == ADDR_NOW_LO) || (word_addr == ADDR_NOW_HI) ||
      (word_addr == ADDR_TDONE_LO) || (word_addr == ADDR_TDONE_HI);
  assign writable = hit_cls_seed || hit_tier_seed || hit_template;

  // Select the read word
  always_comb begin
    read_data = '0;
    if (hit_cls_seed) begin
      read_data = cls_seed_q[word];
    end else if (hit_tier_seed) begin
      for (int t = 0; t < NUM_TIERS; t++) begin
        if (32'(seed_tier) == t) begin
          read_data = tier_seed_q[t][word];
        end
      end
    end else if (hit_template) begin
      read_data = template_q[template_sel][template_word*CSR_DATA_W+:CSR_DATA_W];
    end else begin
      case (word_addr)
        ADDR_NOW_LO:   read_data = now[CSR_DATA_W-1:0];
        ADDR_NOW_HI:   read_data = now[TS_W-1:CSR_DATA_W];
        ADDR_TDONE_LO: read_data = t_done[CSR_DATA_W-1:0];
        ADDR_TDONE_HI: read_data = t_done[TS_W-1:CSR_DATA_W];
        default:       read_data = '0;
      endcase
    end
  end

  // Seeds and templates change only while the block is disabled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cls_seed_q  <= '0;
      tier_seed_q <= '0;
      template_q  <= '0;
    end else if (accept && regs.req_write && !enable) begin
      if (hit_cls_seed) begin
        cls_seed_q[word] <= (cls_seed_q[word] & ~write_mask) | write_data;
      end
      for (int t = 0; t < MAX_TIERS; t++) begin
        if (hit_tier_seed && 32'(seed_tier) == t) begin
          tier_seed_q[t][word] <= (tier_seed_q[t][word] & ~write_mask) | write_data;
        end
      end
      if (hit_template) begin
        template_q[template_sel][template_word*CSR_DATA_W+:CSR_DATA_W] <=
            ((template_q[template_sel][template_word*CSR_DATA_W+:CSR_DATA_W] & ~write_mask) |
             write_data) & TEMPLATE_BITS[template_word*CSR_DATA_W+:CSR_DATA_W];
      end
    end
  end

  // Answer in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
    end else begin
      rsp_valid_q <= accept;
      if (accept) begin
        rsp_error_q <= !(writable || hit_time) || (regs.req_write && writable && enable);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      rsp_rdata_q <= regs.req_write ? '0 : read_data;
    end
  end

  assign regs.rsp_valid = rsp_valid_q;
  assign regs.rsp_rdata = rsp_rdata_q;
  assign regs.rsp_error = rsp_error_q;

  // Hand the fields to the pipeline
  assign cls_seed = cls_seed_q;
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier_seed
    assign tier_seed[t] = tier_seed_q[t];
  end
  for (genvar i = 0; i < NUM_TEMPLATES; i++) begin : g_template
    assign templates[i] = template_q[i][TEMPLATE_W-1:0];
  end

endmodule
