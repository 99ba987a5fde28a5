// Classification table

module ldn_classify
  import ldn_pkg::*;
  import ldn_hash_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldn_cls_if.classify    cls,
    ldn_reg_if.target      regs,
    ldn_steal_if.requester steal,

    output logic init_busy
);

  localparam int unsigned KEY_W = FIELD_KEY_W;
  localparam int unsigned PROFILE_W = $bits(profile_t);
  localparam int unsigned ENTRY_W = 1 + PROFILE_W + KEY_W;
  localparam int unsigned NUM_WAYS_CLS = 2;
  localparam int unsigned BUCKET1_LSB = 32;

  // Command targets of CLS_CMD
  localparam logic [2:0] TARGET_WAY0 = 3'd0;
  localparam logic [2:0] TARGET_WAY1 = 3'd1;
  localparam logic [2:0] TARGET_STASH = 3'd2;
  localparam logic [2:0] TARGET_DEFAULT = 3'd3;
  localparam logic [2:0] TARGET_TCAM = 3'd4;

  typedef struct packed {
    logic             valid;
    profile_t         profile;
    logic [KEY_W-1:0] key;
  } cls_entry_t;

  // Command execution from the register window
  logic                           cmd_match_slot;
  logic                           cmd_exec;
  logic                           cmd_read;
  logic        [             2:0] cmd_target;
  logic        [   CLS_ROW_W-1:0] cmd_index;
  cls_entry_t                     cmd_entry;
  logic        [       KEY_W-1:0] cmd_mask;
  logic                           read_valid;
  cls_entry_t                     read_entry;

  // Lookup pipeline, stages 1 to 5
  logic                           s1_valid;
  logic        [       KEY_W-1:0] s1_key;
  hash_state_t                    s1_hash;
  logic                           s2_valid;
  logic        [       KEY_W-1:0] s2_key;
  hash_state_t                    s2_hash;
  hash_state_t                    s2_hash_next;
  // Only the bucket bits of the digest are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      HASH_W-1:0] s2_digest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           s3_valid;
  logic        [       KEY_W-1:0] s3_key;
  logic        [   CLS_ROW_W-1:0] s3_bucket          [NUM_WAYS_CLS];
  logic        [   CLS_STASH-1:0] s3_stash_match;
  logic                           s3_stash_hit;
  profile_t                       s3_stash_profile;
  logic                           s3_tcam_hit;
  profile_t                       s3_tcam_profile;
  logic                           s4_valid;
  logic        [       KEY_W-1:0] s4_key;
  profile_t                       s4_fallback;
  profile_t                       s4_profile;
  profile_t                       s5_profile;

  // Tables
  cls_entry_t                     stash              [   CLS_STASH];
  profile_t                       default_profile;
  logic                           way_ce             [NUM_WAYS_CLS];
  logic                           way_we             [NUM_WAYS_CLS];
  logic        [   CLS_ROW_W-1:0] way_addr           [NUM_WAYS_CLS];
  logic        [     ENTRY_W-1:0] way_wdata          [NUM_WAYS_CLS];
  logic        [     ENTRY_W-1:0] way_rdata          [NUM_WAYS_CLS];
  cls_entry_t                     way_entry          [NUM_WAYS_CLS];
  logic        [NUM_WAYS_CLS-1:0] way_hit;
  logic                           tcam_cmd;
  logic                           tcam_key_write;
  logic                           tcam_profile_write;
  logic        [       KEY_W-1:0] tcam_read_value;
  logic        [       KEY_W-1:0] tcam_read_mask;
  logic                           tcam_read_valid;

  // Initialization pass
  logic                           init_active;
  logic        [   CLS_ROW_W-1:0] init_row;

  // Command readback
  logic                           read_pending;
  logic                           read_from_way;
  logic                           read_way;
  cls_entry_t                     read_hold;
  logic        [       KEY_W-1:0] read_mask_hold;

  ldn_cls_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .steal           (steal),
      .seed            (cls.seed),
      .init_busy       (init_active),
      .cmd_match_slot  (cmd_match_slot),
      .cmd_exec        (cmd_exec),
      .cmd_read        (cmd_read),
      .cmd_target      (cmd_target),
      .cmd_index       (cmd_index),
      .cmd_valid       (cmd_entry.valid),
      .cmd_profile     (cmd_entry.profile),
      .cmd_key         (cmd_entry.key),
      .cmd_mask        (cmd_mask),
      .read_valid      (read_valid),
      .read_entry_valid(read_entry.valid),
      .read_profile    (read_entry.profile),
      .read_key        (read_entry.key),
      .read_mask       (read_mask_hold)
  );

  // Clear both ways and the TCAM after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_row    <= '0;
    end else if (init_active) begin
      init_row <= init_row + 1'b1;
      if (init_row == CLS_ROW_W'(CLS_ROWS - 1)) begin
        init_active <= 1'b0;
      end
    end
  end

  assign init_busy = init_active;

  // Run the first half of the bucket hash
  assign s1_valid = cls.req_valid;
  assign s1_key = {cls.req_method, cls.req_route, cls.req_tenant};

  always_comb begin
    s1_hash      = hash_init(cls.seed);
    s1_hash.left = s1_hash.left ^ HASH_W'(s1_key);
    s1_hash      = hash_rounds(s1_hash, 0, HASH_ROUNDS_PER_STAGE);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_key  <= s1_key;
    s2_hash <= s1_hash;
  end

  // Finish the hash and take the two buckets
  assign s2_hash_next = hash_rounds(
      s2_hash, HASH_ROUNDS_PER_STAGE, HASH_ROUNDS - HASH_ROUNDS_PER_STAGE
  );
  assign s2_digest = s2_hash_next.left ^ s2_hash_next.right;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_key       <= s2_key;
    s3_bucket[0] <= s2_digest[CLS_ROW_W-1:0];
    s3_bucket[1] <= s2_digest[BUCKET1_LSB+:CLS_ROW_W];
  end

  // Compare the stash while the ways are read
  for (genvar i = 0; i < CLS_STASH; i++) begin : g_stash_match
    assign s3_stash_match[i] = stash[i].valid && (stash[i].key == s3_key);
  end

  always_comb begin
    s3_stash_hit     = 1'b0;
    s3_stash_profile = '0;
    for (int i = CLS_STASH - 1; i >= 0; i--) begin
      if (s3_stash_match[i]) begin
        s3_stash_hit     = 1'b1;
        s3_stash_profile = stash[i].profile;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  // Wildcard entries beside the exact match
  assign tcam_cmd           = (cmd_target == TARGET_TCAM) && !cmd_read;
  assign tcam_key_write     = cmd_match_slot && tcam_cmd;
  assign tcam_profile_write = cmd_exec && tcam_cmd;

  ldn_cls_tcam u_tcam (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_active  (init_active),
      .init_index   (init_row[CLS_TCAM_IDX_W-1:0]),
      .key_write    (tcam_key_write),
      .profile_write(tcam_profile_write),
      .write_index  (cmd_index[CLS_TCAM_IDX_W-1:0]),
      .write_value  (cmd_entry.key),
      .write_mask   (cmd_mask),
      .write_valid  (cmd_entry.valid),
      .write_profile(cmd_entry.profile),
      .read_select  (cmd_exec),
      .read_index   (cmd_index[CLS_TCAM_IDX_W-1:0]),
      .read_value   (tcam_read_value),
      .read_mask    (tcam_read_mask),
      .read_valid   (tcam_read_valid),
      .s2_key       (s2_key),
      .s3_hit       (s3_tcam_hit),
      .s3_profile   (s3_tcam_profile)
  );

  // Settle on the stash, the TCAM or the default entry a stage early
  always_ff @(posedge clk) begin
    s4_key <= s3_key;
    if (s3_stash_hit) begin
      s4_fallback <= s3_stash_profile;
    end else if (s3_tcam_hit) begin
      s4_fallback <= s3_tcam_profile;
    end else begin
      s4_fallback <= default_profile;
    end
  end

  // Way ports: initialization, then commands, then lookups
  for (genvar w = 0; w < NUM_WAYS_CLS; w++) begin : g_way
    logic cmd_here;

    assign cmd_here = cmd_exec && (cmd_target == ((w == 0) ? TARGET_WAY0 : TARGET_WAY1));

    always_comb begin
      if (init_active) begin
        way_ce[w]    = 1'b1;
        way_we[w]    = 1'b1;
        way_addr[w]  = init_row;
        way_wdata[w] = '0;
      end else if (cmd_here) begin
        way_ce[w]    = 1'b1;
        way_we[w]    = !cmd_read;
        way_addr[w]  = cmd_index;
        way_wdata[w] = cmd_entry;
      end else begin
        way_ce[w]    = s3_valid;
        way_we[w]    = 1'b0;
        way_addr[w]  = s3_bucket[w];
        way_wdata[w] = '0;
      end
    end

    ldn_sram #(
        .DEPTH(CLS_ROWS),
        .WIDTH(ENTRY_W)
    ) u_way (
        .clk  (clk),
        .ce   (way_ce[w]),
        .we   (way_we[w]),
        .addr (way_addr[w]),
        .wdata(way_wdata[w]),
        .rdata(way_rdata[w])
    );

    assign way_entry[w] = way_rdata[w];
    assign way_hit[w]   = way_entry[w].valid && (way_entry[w].key == s4_key);
  end

  // Pick way 0, way 1, then the fallback
  always_comb begin
    if (way_hit[0]) begin
      s4_profile = way_entry[0].profile;
    end else if (way_hit[1]) begin
      s4_profile = way_entry[1].profile;
    end else begin
      s4_profile = s4_fallback;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_profile <= '0;
    end else if (s4_valid) begin
      s5_profile <= s4_profile;
    end
  end

  assign cls.profile = s5_profile;

  // Stash and default writes land with the way writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CLS_STASH; i++) begin
        stash[i] <= '0;
      end
      default_profile <= '0;
    end else if (cmd_exec && !cmd_read) begin
      if (cmd_target == TARGET_STASH) begin
        stash[cmd_index[CLS_STASH_IDX_W-1:0]] <= cmd_entry;
      end
      if (cmd_target == TARGET_DEFAULT) begin
        default_profile <= cmd_entry.profile;
      end
    end
  end

  // Read the addressed entry, a cycle later from a way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending  <= 1'b0;
      read_from_way <= 1'b0;
      read_way      <= 1'b0;
    end else begin
      read_pending  <= cmd_exec && cmd_read;
      read_from_way <= (cmd_target == TARGET_WAY0) || (cmd_target == TARGET_WAY1);
      read_way      <= (cmd_target == TARGET_WAY1);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_exec && cmd_read) begin
      read_mask_hold <= tcam_read_mask;
      if (cmd_target == TARGET_STASH) begin
        read_hold <= stash[cmd_index[CLS_STASH_IDX_W-1:0]];
      end else if (cmd_target == TARGET_TCAM) begin
        read_hold <= '{valid: tcam_read_valid, profile: s3_tcam_profile, key: tcam_read_value};
      end else begin
        read_hold <= '{valid: 1'b0, profile: default_profile, key: '0};
      end
    end
  end

  assign read_valid = read_pending;
  assign read_entry = !read_from_way ? read_hold : read_way ? way_entry[1] : way_entry[0];

endmodule
