// Classification register window

module ldn_cls_regs
  import ldn_pkg::*;
  import ldn_hash_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target      regs,
    ldn_steal_if.requester steal,

    input logic [SEED_W-1:0] seed,
    input logic              init_busy,

    // Command in its stolen slot, at stage 2 and at stage 3
    output logic                       cmd_match_slot,
    output logic                       cmd_exec,
    output logic                       cmd_read,
    output logic     [            2:0] cmd_target,
    output logic     [  CLS_ROW_W-1:0] cmd_index,
    output logic                       cmd_valid,
    output profile_t                   cmd_profile,
    output logic     [FIELD_KEY_W-1:0] cmd_key,
    output logic     [FIELD_KEY_W-1:0] cmd_mask,
    input  logic                       read_valid,
    input  logic                       read_entry_valid,
    input  profile_t                   read_profile,
    input  logic     [FIELD_KEY_W-1:0] read_key,
    input  logic     [FIELD_KEY_W-1:0] read_mask
);

  localparam int unsigned WINDOW_ADDR_W = 12;
  localparam int unsigned BUCKET1_LSB = 32;

  // Register offsets
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_TENANT = 12'h000;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_ROUTE_METHOD = 12'h004;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_PROF0 = 12'h008;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_PROF1 = 12'h00C;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_CMD = 12'h010;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_BUCKETS = 12'h014;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_MASK_TENANT = 12'h018;
  localparam logic [WINDOW_ADDR_W-1:0] ADDR_MASK_ROUTE_METHOD = 12'h01C;

  // CLS_CMD fields
  localparam int unsigned CMD_INDEX_LSB = 4;
  localparam int unsigned CMD_READ_BIT = 31;
  localparam int unsigned CMD_TARGET_W = 3;
  localparam logic [CMD_TARGET_W-1:0] TARGET_STASH = 3'd2;
  localparam logic [CMD_TARGET_W-1:0] TARGET_DEFAULT = 3'd3;
  localparam logic [CMD_TARGET_W-1:0] TARGET_TCAM = 3'd4;

  // Run stages of a command's slot
  localparam int unsigned MATCH_DELAY = 2;

  // CLS_PROF1 fields
  localparam int unsigned PROF1_TIER_EN_LSB = 16;
  localparam int unsigned PROF1_COST_BIT = 20;
  localparam int unsigned PROF1_VALID_BIT = 24;

  // Cycles from a grant to the command's response
  localparam int unsigned EXEC_DELAY = 3;
  localparam int unsigned RSP_DELAY = 5;

  // Cycles for the bucket hash to follow the staged key
  localparam int unsigned BUCKET_DELAY = 3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BUCKETS,
    ST_STEAL,
    ST_RUN
  } state_e;

  state_e                         state;
  logic        [     RSP_DELAY:1] run_stage;
  logic        [             1:0] wait_count;
  logic                           accept;
  logic        [  CSR_DATA_W-1:0] write_mask;
  logic        [  CSR_DATA_W-1:0] write_data;
  logic        [  CSR_DATA_W-1:0] read_data;
  logic                           bad_address;
  logic                           bad_command;
  logic        [CMD_TARGET_W-1:0] write_target;
  logic        [   CLS_ROW_W-1:0] write_index;
  logic                           cmd_write;

  // Staging registers
  logic        [    TENANT_W-1:0] staged_tenant;
  logic        [     ROUTE_W-1:0] staged_route;
  logic        [    METHOD_W-1:0] staged_method;
  profile_t                       staged_profile;
  logic                           staged_valid;
  logic        [    TENANT_W-1:0] staged_mask_tenant;
  logic        [     ROUTE_W-1:0] staged_mask_route;
  logic        [    METHOD_W-1:0] staged_mask_method;
  logic        [  CSR_DATA_W-1:0] prof0_word;
  logic        [  CSR_DATA_W-1:0] prof1_word;
  logic        [  CSR_DATA_W-1:0] prof0_next;
  logic        [  CSR_DATA_W-1:0] prof1_next;

  // Bucket helper
  hash_state_t                    bucket_hash;
  hash_state_t                    bucket_hash_q;
  hash_state_t                    bucket_hash_next;
  // Only the bucket bits of the digest are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      HASH_W-1:0] bucket_digest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   CLS_ROW_W-1:0] bucket0;
  logic        [   CLS_ROW_W-1:0] bucket1;

  // Response
  logic                           rsp_valid_q;
  logic        [  CSR_DATA_W-1:0] rsp_rdata_q;
  logic                           rsp_error_q;

  assign accept = regs.req_valid && regs.req_ready;
  assign regs.req_ready = (state == ST_IDLE);

  for (genvar b = 0; b < CSR_STRB_W; b++) begin : g_mask
    assign write_mask[b*8+:8] = {8{regs.req_wstrb[b]}};
  end
  assign write_data = regs.req_wdata & write_mask;

  // Pack the profile as software sees it
  assign prof0_word = {
    staged_profile.template_idx[1],
    staged_profile.policy[1],
    staged_profile.template_idx[0],
    staged_profile.policy[0]
  };
  assign prof1_word = {
    7'b0,
    staged_valid,
    3'b0,
    staged_profile.cost_per_call,
    1'b0,
    staged_profile.tier_en,
    staged_profile.template_idx[2],
    staged_profile.policy[2]
  };
  assign prof0_next = (prof0_word & ~write_mask) | write_data;
  assign prof1_next = (prof1_word & ~write_mask) | write_data;

  // Decode the access
  always_comb begin
    read_data   = '0;
    bad_address = 1'b0;
    case (regs.req_addr & ~WINDOW_ADDR_W'(3))
      ADDR_TENANT:       read_data = CSR_DATA_W'(staged_tenant);
      ADDR_ROUTE_METHOD: read_data = CSR_DATA_W'({staged_method, staged_route});
      ADDR_PROF0:        read_data = prof0_word;
      ADDR_PROF1:        read_data = prof1_word;
      ADDR_CMD:          read_data = '0;
      ADDR_BUCKETS:      read_data = '0;
      ADDR_MASK_TENANT:  read_data = CSR_DATA_W'(staged_mask_tenant);
      ADDR_MASK_ROUTE_METHOD: begin
        read_data = CSR_DATA_W'({staged_mask_method, staged_mask_route});
      end
      default:           bad_address = 1'b1;
    endcase
  end

  assign cmd_write = accept && regs.req_write && ((regs.req_addr >> 2) == (ADDR_CMD >> 2));
  assign write_target = write_data[CMD_TARGET_W-1:0];
  assign write_index = write_data[CMD_INDEX_LSB+:CLS_ROW_W];

  // Refuse targets past the TCAM and indices past the stash or the TCAM
  always_comb begin
    case (write_target)
      TARGET_STASH: bad_command = (write_index >= CLS_ROW_W'(CLS_STASH));
      TARGET_TCAM:  bad_command = (write_index >= CLS_ROW_W'(CLS_TCAM_ENTRIES));
      default:      bad_command = (write_target > TARGET_TCAM);
    endcase
  end

  // Sequence accesses one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      run_stage   <= '0;
      wait_count  <= '0;
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      run_stage   <= {run_stage[RSP_DELAY-1:1], 1'b0};
      case (state)
        ST_IDLE: begin
          if (accept) begin
            rsp_error_q <= bad_address || (cmd_write && bad_command);
            if (cmd_write && !bad_command) begin
              state <= ST_STEAL;
            end else if (!regs.req_write && (regs.req_addr >> 2) == (ADDR_BUCKETS >> 2)) begin
              wait_count <= 2'(BUCKET_DELAY - 1);
              state      <= ST_BUCKETS;
            end else begin
              rsp_valid_q <= 1'b1;
            end
          end
        end
        ST_BUCKETS: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == '0) begin
            rsp_valid_q <= 1'b1;
            state       <= ST_IDLE;
          end
        end
        ST_STEAL: begin
          if (steal.gnt && !init_busy) begin
            run_stage[1] <= 1'b1;
            state        <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (run_stage[RSP_DELAY-1]) begin
            rsp_valid_q <= 1'b1;
          end
          if (run_stage[RSP_DELAY]) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Ask for the slot once the table is cleared, and hold it through the response
  assign steal.req = ((state == ST_STEAL) && !init_busy) || (state == ST_RUN);

  // Latch the command fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_read   <= 1'b0;
      cmd_target <= '0;
      cmd_index  <= '0;
    end else if (cmd_write) begin
      cmd_read   <= write_data[CMD_READ_BIT];
      cmd_target <= write_target;
      cmd_index  <= write_index;
    end
  end

  assign cmd_match_slot = run_stage[MATCH_DELAY];
  assign cmd_exec       = run_stage[EXEC_DELAY];
  assign cmd_valid      = staged_valid;
  assign cmd_profile    = staged_profile;
  assign cmd_key        = {staged_method, staged_route, staged_tenant};
  assign cmd_mask       = {staged_mask_method, staged_mask_route, staged_mask_tenant};

  // Staging registers, also loaded by a read command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_tenant <= '0;
      staged_route <= '0;
      staged_method <= '0;
      staged_profile <= '0;
      staged_valid <= 1'b0;
      staged_mask_tenant <= '0;
      staged_mask_route <= '0;
      staged_mask_method <= '0;
    end else if (read_valid) begin
      staged_profile <= read_profile;
      if (cmd_target != TARGET_DEFAULT) begin
        {staged_method, staged_route, staged_tenant} <= read_key;
        staged_valid <= read_entry_valid;
      end
      if (cmd_target == TARGET_TCAM) begin
        {staged_mask_method, staged_mask_route, staged_mask_tenant} <= read_mask;
      end
    end else if (accept && regs.req_write) begin
      case (regs.req_addr & ~WINDOW_ADDR_W'(3))
        ADDR_TENANT: begin
          staged_tenant <= TENANT_W'((CSR_DATA_W'(staged_tenant) & ~write_mask) | write_data);
        end
        ADDR_ROUTE_METHOD: begin
          {staged_method, staged_route} <= (METHOD_W + ROUTE_W)'(
              (CSR_DATA_W'({staged_method, staged_route}) & ~write_mask) | write_data);
        end
        ADDR_PROF0: begin
          staged_profile.policy[0]       <= prof0_next[11:0];
          staged_profile.template_idx[0] <= prof0_next[15:12];
          staged_profile.policy[1]       <= prof0_next[27:16];
          staged_profile.template_idx[1] <= prof0_next[31:28];
        end
        ADDR_PROF1: begin
          staged_profile.policy[2]       <= prof1_next[11:0];
          staged_profile.template_idx[2] <= prof1_next[15:12];
          staged_profile.tier_en         <= prof1_next[PROF1_TIER_EN_LSB+:MAX_TIERS];
          staged_profile.cost_per_call   <= prof1_next[PROF1_COST_BIT];
          staged_valid                   <= prof1_next[PROF1_VALID_BIT];
        end
        ADDR_MASK_TENANT: begin
          staged_mask_tenant <= TENANT_W'(
              (CSR_DATA_W'(staged_mask_tenant) & ~write_mask) | write_data);
        end
        ADDR_MASK_ROUTE_METHOD: begin
          {staged_mask_method, staged_mask_route} <= (METHOD_W + ROUTE_W)'(
              (CSR_DATA_W'({staged_mask_method, staged_mask_route}) & ~write_mask) | write_data);
        end
        default: ;
      endcase
    end
  end

  // Hash the staged key in two stages
  always_comb begin
    bucket_hash      = hash_init(seed);
    bucket_hash.left = bucket_hash.left ^ HASH_W'(cmd_key);
    bucket_hash      = hash_rounds(bucket_hash, 0, HASH_ROUNDS_PER_STAGE);
  end

  assign bucket_hash_next = hash_rounds(
      bucket_hash_q, HASH_ROUNDS_PER_STAGE, HASH_ROUNDS - HASH_ROUNDS_PER_STAGE
  );
  assign bucket_digest = bucket_hash_next.left ^ bucket_hash_next.right;

  always_ff @(posedge clk) begin
    bucket_hash_q <= bucket_hash;
    bucket0       <= bucket_digest[CLS_ROW_W-1:0];
    bucket1       <= bucket_digest[BUCKET1_LSB+:CLS_ROW_W];
  end

  // Capture read data when the access is decoded, buckets when they settle
  always_ff @(posedge clk) begin
    if (accept) begin
      rsp_rdata_q <= regs.req_write ? '0 : read_data;
    end else if (state == ST_BUCKETS && wait_count == '0) begin
      rsp_rdata_q <= CSR_DATA_W'({4'b0, bucket1, 4'b0, bucket0});
    end
  end

  assign regs.rsp_valid = rsp_valid_q;
  assign regs.rsp_rdata = rsp_rdata_q;
  assign regs.rsp_error = rsp_error_q;

endmodule
