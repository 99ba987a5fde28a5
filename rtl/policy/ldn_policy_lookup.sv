// Policy lookup, window label and elapsed time

module ldn_policy_lookup
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,

    ldn_pol_if.policy lookup,

    // Static field writes, every tier
    input logic                       static_we,
    input logic    [POLICY_IDX_W-1:0] static_addr,
    input policy_t                    static_wdata,

    // Anchor row writes, every tier, one bit per copy
    input logic        [ANCHOR_COPIES-1:0] anchor_we,
    input logic        [ ANCHOR_ROW_W-1:0] anchor_row,
    input anchor_row_t                     anchor_wdata,

    // Register read of tier 0 in a stolen slot
    input  logic                           reg_read,
    input  logic        [POLICY_IDX_W-1:0] reg_policy,
    output policy_cfg_t                    reg_cfg,
    output logic        [     RECIP_W-1:0] reg_recip,
    output anchor_t                        reg_anchor,

    // Copies read by each tier this cycle
    output logic [NUM_TIERS-1:0][ANCHOR_COPIES-1:0] anchor_read
);

  localparam int unsigned FAR_W = WINDOW_W + 4;
  localparam int unsigned FAR_FIRST = 2;
  localparam int unsigned FAR_LAST = RESTART_WINDOWS + 1;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned EXPIRY_LO_W = EXPIRY_SHIFT;
  localparam int unsigned EXPIRY_SUM_W = EXPIRY_SHIFT + EXPIRY_W;
  localparam logic [EXPIRY_SUM_W-1:0] EXPIRY_ROUND = EXPIRY_SUM_W'((64'd1 << EXPIRY_SHIFT) - 1);

  // Bits of each sum added in stage 8. The anchor registers load every adder of a tier, so stage
  // 8 adds a short low part and stage 9 the rest.
  localparam int unsigned LOW_PART_W = TS_W / 4;
  localparam int unsigned HIGH_PART_W = TS_W - LOW_PART_W;

  // Gate flag from the lookup stage to the window choice at stage 10
  localparam int unsigned GATE_DEPTH = 5;

  // Indices of the compare sums, with t - S - jW for j from 2 to 5 at the end
  localparam int unsigned COMPARE_DIFF = 0;
  localparam int unsigned COMPARE_AHEAD = 1;
  localparam int unsigned COMPARE_BEHIND = 2;
  localparam int unsigned COMPARE_NOW = 3;
  localparam int unsigned COMPARE_FAR = 4;
  localparam int unsigned NUM_COMPARES = COMPARE_FAR + FAR_LAST - FAR_FIRST + 1;

  // Window start sums are indexed by windows past the anchor's, and the anchor's own start needs
  // no sum, so index 0 holds the start of the window before it
  localparam int unsigned START_BEFORE = 0;

  typedef struct packed {
    logic [TS_W-1:0] a;
    logic [TS_W-1:0] b;
    logic            carry;
  } addends_t;

  // Slot fields common to every tier
  logic                  read_slot;
  logic [      TS_W-1:0] ts_c6;
  logic [      TS_W-1:0] ts_c7;
  logic [GATE_DEPTH-1:0] gate_line;
  logic                  gate_c10;
  logic [  EXPIRY_W-1:0] now_coarse_c8;
  logic [  EXPIRY_W-1:0] now_coarse_c9;
  logic [  EXPIRY_W-1:0] now_coarse_c10;
  logic [  EXPIRY_W-1:0] now_coarse_c11;
  logic [  EXPIRY_W-1:0] now_coarse_c12;

  // Read the tables for requests and counter accesses only
  assign read_slot = lookup.lookup_valid
      && (lookup.lookup_op inside {OP_REQUEST, OP_CTR_READ, OP_CTR_CLEAR});

  // Carry of a carry-save add, shifted up with the low bit given
  function automatic logic [TS_W-1:0] carry_of(input logic [TS_W-2:0] a, input logic [TS_W-2:0] b,
                                               input logic [TS_W-2:0] c, input logic low);
    return {(a & b) | (a & c) | (b & c), low};
  endfunction

  // Addends of the start of the window before the anchor's (step 0) or step windows after it
  function automatic addends_t start_addends(
      input logic [TS_W-1:0] start, input logic [WINDOW_W-1:0] window, input int unsigned step);
    logic     [TS_W-1:0] odd;
    logic     [TS_W-1:0] even;
    addends_t            addends;
    odd = (step % 2 == 1) ? TS_W'(window) : '0;
    even = (step >= 4) ? TS_W'(window) << 2 : (step >= 2) ? TS_W'(window) << 1 : '0;
    addends = '{a: start, b: odd | even, carry: 1'b0};
    if (step == 0) begin
      addends = '{a: start, b: ~TS_W'(window), carry: 1'b1};
    end else if (step % 2 == 1 && step >= 2) begin
      addends.a = start ^ odd ^ even;
      addends.b = carry_of(start[TS_W-2:0], odd[TS_W-2:0], even[TS_W-2:0], 1'b0);
    end
    return addends;
  endfunction

  // Carry the slot time and the gate flag along
  always_ff @(posedge clk) begin
    ts_c6 <= lookup.lookup_ts;
    ts_c7 <= ts_c6;
    gate_line <= {gate_line[GATE_DEPTH-2:0], lookup.lookup_gate};
    now_coarse_c8 <= ts_c7[EXPIRY_SHIFT+:EXPIRY_W];
    now_coarse_c9 <= now_coarse_c8;
    now_coarse_c10 <= now_coarse_c9;
    now_coarse_c11 <= now_coarse_c10;
    now_coarse_c12 <= now_coarse_c11;
  end

  assign gate_c10 = gate_line[GATE_DEPTH-1];
  assign lookup.result_now_coarse = now_coarse_c12;

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    logic                            tier_read;
    logic        [ POLICY_IDX_W-1:0] tier_policy;
    logic                            read_copy;
    anchor_row_t                     copy_rdata       [     ANCHOR_COPIES];
    policy_t                         static_rdata;

    // Stage 6, macro ports, kept apart per group because synthesis would otherwise join
    // the equal registers of the three tiers and lead one of them to every tier's macros
    (* keep *)logic        [ANCHOR_COPIES-1:0] copy_ce_c6;
    (* keep *)logic        [ANCHOR_COPIES-1:0] copy_we_c6;
    (* keep *)logic        [ ANCHOR_ROW_W-1:0] copy_addr_c6     [     ANCHOR_COPIES];
    (* keep *)anchor_row_t                     anchor_wdata_c6;
    (* keep *)logic                            static_ce_c6;
    (* keep *)logic                            static_we_c6;
    (* keep *)logic        [ POLICY_IDX_W-1:0] static_addr_c6;
    (* keep *)policy_t                         static_wdata_c6;

    // Stage 6, which half, copy and forward
    logic                            odd_c6;
    logic                            copy_c6;
    logic                            forward_c6;

    // Stage 7, fields as read
    logic                            odd_c7;
    logic                            copy_c7;
    logic                            forward_c7;
    anchor_t                         forward_c7_data;
    anchor_row_t                     read_row_c7;
    policy_t                         pol_c7;
    anchor_t                         anchor_c7;

    // Stage 8, own copies of the slot time, kept because synthesis would
    // otherwise join them into one register that loads all three tiers
    (* keep *)logic        [         TS_W-1:0] ts_c8;
    (* keep *)logic        [         TS_W-1:0] ts_diff_c8;

    // Stage 8, fields registered
    policy_t                         pol_c8;
    anchor_t                         anchor_c8;
    logic        [         TS_W-1:0] window_c8;
    logic        [         TS_W-1:0] ahead_sum;
    logic        [         TS_W-1:0] ahead_carry;
    logic        [         TS_W-1:0] behind_sum;
    logic        [         TS_W-1:0] behind_carry;
    addends_t                        compare_addends  [      NUM_COMPARES];

    // Stage 8, the gate beat's windows ahead, from t - S - jW, now - S - W and S + jW.
    // The gate beat's now is held from two cycles after its handshake until the next gate
    // beat, so it is taken straight from the ingress without a stage carry.
    (* keep *)logic        [         TS_W-1:0] now_c8;
    logic        [         TS_W-1:0] odd_multiple     [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] even_multiple    [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] far_first_sum    [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] far_first_carry  [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] far_sum          [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] far_carry        [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] now_sum;
    logic        [         TS_W-1:0] now_carry;

    // Stage 9, fields carried beside the adders
    policy_t                         pol_c9;
    logic        [      EPOCH_W-1:0] label_c9;
    logic        [         TS_W-1:0] start_c9;
    logic        [         TS_W-1:0] ts_c9;

    // Stage 10, full differences and window starts
    policy_t                         pol_c10;
    logic        [      EPOCH_W-1:0] label_c10;
    logic        [         TS_W-1:0] start_c10;
    logic        [         TS_W-1:0] compare_c10      [      NUM_COMPARES];
    logic        [         TS_W-1:0] diff_c10;
    logic        [         TS_W-1:0] ahead_c10;
    logic        [     WINDOW_W-1:0] behind_c10;
    logic        [         TS_W-1:0] window_start_c10 [ 0:RESTART_WINDOWS];
    logic        [         TS_W-1:0] ts_c10;
    logic        [        FAR_W-1:0] far_diff_c10     [FAR_FIRST:FAR_LAST];
    logic        [         TS_W-1:0] now_diff_c10;
    logic                            far_c10;
    logic        [       FAR_LAST:1] reached;
    logic                            next_of_now;
    logic                            restart;
    logic        [       STEP_W-1:0] move;
    logic        [      EPOCH_W-1:0] label_chosen;
    logic        [     WINDOW_W-1:0] elapsed_chosen;
    logic        [         TS_W-1:0] win_start_chosen;
    logic        [ EXPIRY_SUM_W-1:0] double_window;
    logic        [ EXPIRY_SUM_W-1:0] expiry_sum;
    logic        [ EXPIRY_SUM_W-1:0] expiry_carry;

    // Stage 11, chosen window and expiry low bits
    policy_t                         pol_c11;
    logic        [      EPOCH_W-1:0] label_c11;
    logic        [     WINDOW_W-1:0] elapsed_c11;
    logic        [         TS_W-1:0] win_start_c11;
    logic        [    EXPIRY_LO_W:0] expiry_lo_c11;
    logic        [     EXPIRY_W-1:0] expiry_a_hi_c11;
    logic        [     EXPIRY_W-1:0] expiry_b_hi_c11;

    // Stage 12, results
    policy_t                         pol_c12;
    logic        [      EPOCH_W-1:0] label_c12;
    logic        [     WINDOW_W-1:0] elapsed_c12;
    logic        [         TS_W-1:0] win_start_c12;
    logic        [     EXPIRY_W-1:0] expiry_c12;

    // Tier 0 also serves register reads, which arrive only in a stolen slot
    if (t == 0) begin : g_reg_port
      assign tier_read   = read_slot || reg_read;
      assign tier_policy = reg_read ? reg_policy : lookup.lookup_policy[t];
    end else begin : g_lookup_only
      assign tier_read   = read_slot;
      assign tier_policy = lookup.lookup_policy[t];
    end

    // Read the copy that is not being written
    assign read_copy = anchor_we[0];

    // Register the ports of each macro group beside it. Every group keeps its own
    // enables and address, so the writers' selects drive registers and no macro pins.
    for (genvar c = 0; c < ANCHOR_COPIES; c++) begin : g_copy
      assign anchor_read[t][c] = tier_read && (read_copy == 1'(c));

      always_ff @(posedge clk) begin
        copy_ce_c6[c]   <= anchor_we[c] || anchor_read[t][c];
        copy_we_c6[c]   <= anchor_we[c];
        copy_addr_c6[c] <= anchor_we[c] ? anchor_row : tier_policy[POLICY_IDX_W-1:1];
      end

      ldn_sram #(
          .DEPTH(ANCHOR_ROWS),
          .WIDTH($bits(anchor_row_t))
      ) u_anchor (
          .clk  (clk),
          .ce   (copy_ce_c6[c]),
          .we   (copy_we_c6[c]),
          .addr (copy_addr_c6[c]),
          .wdata(anchor_wdata_c6),
          .rdata(copy_rdata[c])
      );
    end

    always_ff @(posedge clk) begin
      anchor_wdata_c6 <= anchor_wdata;
      static_ce_c6 <= static_we || tier_read;
      static_we_c6 <= static_we;
      static_addr_c6 <= static_we ? static_addr : tier_policy;
      static_wdata_c6 <= static_wdata;
    end

    ldn_sram #(
        .DEPTH(NUM_POLICIES),
        .WIDTH($bits(policy_t))
    ) u_static (
        .clk  (clk),
        .ce   (static_ce_c6),
        .we   (static_we_c6),
        .addr (static_addr_c6),
        .wdata(static_wdata_c6),
        .rdata(static_rdata)
    );

    // Forward a copy 0 write that the other copy has not seen yet
    always_ff @(posedge clk) begin
      odd_c6 <= tier_policy[0];
      copy_c6 <= read_copy;
      forward_c6 <= anchor_we[0] && (anchor_row == tier_policy[POLICY_IDX_W-1:1]);
    end

    always_ff @(posedge clk) begin
      odd_c7 <= odd_c6;
      copy_c7 <= copy_c6;
      forward_c7 <= forward_c6;
      forward_c7_data <= anchor_wdata_c6[odd_c6];
    end

    // Pick copy, half and forward
    assign read_row_c7 = copy_c7 ? copy_rdata[1] : copy_rdata[0];
    assign pol_c7 = static_rdata;
    assign anchor_c7 = forward_c7 ? forward_c7_data : read_row_c7[odd_c7];

    always_ff @(posedge clk) begin
      ts_c8 <= ts_c7;
      ts_diff_c8 <= ts_c7;
      now_c8 <= lookup.lookup_now;
      pol_c8 <= pol_c7;
      anchor_c8 <= anchor_c7;
    end

    // Form t - S, t - S - W and t - S + W in carry-save form
    assign window_c8 = TS_W'(pol_c8.cfg.window);
    assign ahead_sum = ts_c8 ^ ~anchor_c8.start ^ ~window_c8;
    assign ahead_carry = {
      (ts_c8[TS_W-2:0] & ~anchor_c8.start[TS_W-2:0])
          | (ts_c8[TS_W-2:0] & ~window_c8[TS_W-2:0])
          | (~anchor_c8.start[TS_W-2:0] & ~window_c8[TS_W-2:0]),
      1'b1
    };
    assign behind_sum = ts_c8 ^ ~anchor_c8.start ^ window_c8;
    assign behind_carry = {
      (ts_c8[TS_W-2:0] & ~anchor_c8.start[TS_W-2:0])
          | (ts_c8[TS_W-2:0] & window_c8[TS_W-2:0])
          | (~anchor_c8.start[TS_W-2:0] & window_c8[TS_W-2:0]),
      1'b1
    };

    assign compare_addends[COMPARE_DIFF] = '{a: ts_diff_c8, b: ~anchor_c8.start, carry: 1'b1};
    assign compare_addends[COMPARE_AHEAD] = '{a: ahead_sum, b: ahead_carry, carry: 1'b1};
    assign compare_addends[COMPARE_BEHIND] = '{a: behind_sum, b: behind_carry, carry: 1'b0};

    // Form t - S - jW for j from 2 to 5 in carry-save form, as t + ~S + ~X + ~Y + 3 with
    // X + Y = jW. The window compare reads only the low FAR_W bits of the sum, and synthesis
    // drops the logic of the bits above.
    for (genvar j = FAR_FIRST; j <= FAR_LAST; j++) begin : g_far
      localparam int unsigned COMPARE = COMPARE_FAR + j - FAR_FIRST;

      assign odd_multiple[j] = (j % 2 == 1) ? window_c8 : '0;
      assign even_multiple[j] = (j >= 4) ? {window_c8[TS_W-3:0], 2'b00} :
          {window_c8[TS_W-2:0], 1'b0};
      assign far_first_sum[j] = ts_c8 ^ ~anchor_c8.start ^ ~even_multiple[j];
      assign far_first_carry[j] = carry_of(
          ts_c8[TS_W-2:0], ~anchor_c8.start[TS_W-2:0], ~even_multiple[j][TS_W-2:0], 1'b1
      );
      assign far_sum[j] = far_first_sum[j] ^ far_first_carry[j] ^ ~odd_multiple[j];
      assign far_carry[j] = carry_of(
          far_first_sum[j][TS_W-2:0], far_first_carry[j][TS_W-2:0], ~odd_multiple[j][TS_W-2:0], 1'b1
      );

      assign compare_addends[COMPARE] = '{a: far_sum[j], b: far_carry[j], carry: 1'b1};
      assign far_diff_c10[j] = compare_c10[COMPARE][FAR_W-1:0];
    end

    // Form now - S - W, whose sign says whether now is past the anchor's window
    assign now_sum = now_c8 ^ ~anchor_c8.start ^ ~window_c8;
    assign now_carry = {
      (now_c8[TS_W-2:0] & ~anchor_c8.start[TS_W-2:0])
          | (now_c8[TS_W-2:0] & ~window_c8[TS_W-2:0])
          | (~anchor_c8.start[TS_W-2:0] & ~window_c8[TS_W-2:0]),
      1'b1
    };

    assign compare_addends[COMPARE_NOW] = '{a: now_sum, b: now_carry, carry: 1'b1};

    // Add the compare sums, the low part in stage 8 and the rest in stage 9 from registered addends
    for (genvar k = 0; k < NUM_COMPARES; k++) begin : g_compare
      logic [HIGH_PART_W-1:0] a_high_c9;
      logic [HIGH_PART_W-1:0] b_high_c9;

      always_ff @(posedge clk) begin
        a_high_c9 <= compare_addends[k].a[TS_W-1:LOW_PART_W];
        b_high_c9 <= compare_addends[k].b[TS_W-1:LOW_PART_W];
      end

      ldn_staged_adder #(
          .WIDTH(TS_W),
          .LOW_W(LOW_PART_W)
      ) u_add (
          .clk     (clk),
          .low_a   (compare_addends[k].a[LOW_PART_W-1:0]),
          .low_b   (compare_addends[k].b[LOW_PART_W-1:0]),
          .carry_in(compare_addends[k].carry),
          .high_a  (a_high_c9),
          .high_b  (b_high_c9),
          .sum     (compare_c10[k])
      );
    end

    assign diff_c10 = compare_c10[COMPARE_DIFF];
    assign ahead_c10 = compare_c10[COMPARE_AHEAD];
    assign behind_c10 = compare_c10[COMPARE_BEHIND][WINDOW_W-1:0];
    assign now_diff_c10 = compare_c10[COMPARE_NOW];

    // Form S - W and S + jW for j from 1 to 4 and add them in the same two parts. Stage 9 forms
    // the addends of its part again from its own copies of S and W, so they need no register.
    for (genvar j = 0; j <= RESTART_WINDOWS; j++) begin : g_start
      addends_t low_addends;
      addends_t high_addends;
      logic     unused_addends;

      assign low_addends  = start_addends(anchor_c8.start, pol_c8.cfg.window, j);
      assign high_addends = start_addends(start_c9, pol_c9.cfg.window, j);

      ldn_staged_adder #(
          .WIDTH(TS_W),
          .LOW_W(LOW_PART_W)
      ) u_add (
          .clk     (clk),
          .low_a   (low_addends.a[LOW_PART_W-1:0]),
          .low_b   (low_addends.b[LOW_PART_W-1:0]),
          .carry_in(low_addends.carry),
          .high_a  (high_addends.a[TS_W-1:LOW_PART_W]),
          .high_b  (high_addends.b[TS_W-1:LOW_PART_W]),
          .sum     (window_start_c10[j])
      );

      assign unused_addends = ^{
        low_addends.a[TS_W-1:LOW_PART_W],
        low_addends.b[TS_W-1:LOW_PART_W],
        high_addends.a[LOW_PART_W-1:0],
        high_addends.b[LOW_PART_W-1:0],
        high_addends.carry
      };
    end

    // Carry the fields beside the adders
    always_ff @(posedge clk) begin
      pol_c9    <= pol_c8;
      label_c9  <= anchor_c8.label;
      start_c9  <= anchor_c8.start;
      ts_c9     <= ts_c8;
      pol_c10   <= pol_c9;
      label_c10 <= label_c9;
      start_c10 <= start_c9;
      ts_c10    <= ts_c9;
    end

    // Count the gate beat's windows ahead the way its pass does. A difference of 2^45 or
    // more is past every multiple, and below that the low bits hold the sign.
    always_comb begin
      far_c10 = (diff_c10[TS_W-1:FAR_W-1] != '0);
      reached[1] = !ahead_c10[TS_W-1];
      for (int j = FAR_FIRST; j <= FAR_LAST; j++) begin
        reached[j] = far_c10 || !far_diff_c10[j][FAR_W-1];
      end
      next_of_now = !now_diff_c10[TS_W-1];
      restart = next_of_now ? reached[RESTART_WINDOWS+1] : reached[RESTART_WINDOWS];
      move = '0;
      for (int j = 1; j <= RESTART_WINDOWS; j++) begin
        if (reached[j]) begin
          move = STEP_W'(j);
        end
      end
    end

    // Choose the gate beat's window, else the window before the anchor, the anchor's or the next
    always_comb begin
      if (gate_c10 && restart) begin
        label_chosen = label_c10 + RESTART_LABEL_STEP + EPOCH_W'(next_of_now);
        elapsed_chosen = '0;
        win_start_chosen = ts_c10;
      end else if (gate_c10) begin
        label_chosen = label_c10 + EPOCH_W'(move);
        case (move)
          3'd0: begin
            elapsed_chosen   = diff_c10[WINDOW_W-1:0];
            win_start_chosen = start_c10;
          end
          3'd1: begin
            elapsed_chosen   = ahead_c10[WINDOW_W-1:0];
            win_start_chosen = window_start_c10[1];
          end
          3'd2: begin
            elapsed_chosen   = far_diff_c10[2][WINDOW_W-1:0];
            win_start_chosen = window_start_c10[2];
          end
          3'd3: begin
            elapsed_chosen   = far_diff_c10[3][WINDOW_W-1:0];
            win_start_chosen = window_start_c10[3];
          end
          default: begin
            elapsed_chosen   = far_diff_c10[4][WINDOW_W-1:0];
            win_start_chosen = window_start_c10[4];
          end
        endcase
      end else if (diff_c10[TS_W-1]) begin
        label_chosen = label_c10 - 1'b1;
        elapsed_chosen = behind_c10;
        win_start_chosen = window_start_c10[START_BEFORE];
      end else if (!ahead_c10[TS_W-1]) begin
        label_chosen = label_c10 + 1'b1;
        elapsed_chosen = ahead_c10[WINDOW_W-1:0];
        win_start_chosen = window_start_c10[1];
      end else begin
        label_chosen = label_c10;
        elapsed_chosen = diff_c10[WINDOW_W-1:0];
        win_start_chosen = start_c10;
      end
    end

    // Round start + 2W up to 2^20, low bits first
    assign double_window = EXPIRY_SUM_W'({pol_c10.cfg.window, 1'b0});
    assign expiry_sum = win_start_chosen[EXPIRY_SUM_W-1:0] ^ double_window ^ EXPIRY_ROUND;
    assign expiry_carry = {
      (win_start_chosen[EXPIRY_SUM_W-2:0] & double_window[EXPIRY_SUM_W-2:0])
          | (win_start_chosen[EXPIRY_SUM_W-2:0] & EXPIRY_ROUND[EXPIRY_SUM_W-2:0])
          | (double_window[EXPIRY_SUM_W-2:0] & EXPIRY_ROUND[EXPIRY_SUM_W-2:0]),
      1'b0
    };

    always_ff @(posedge clk) begin
      pol_c11 <= pol_c10;
      label_c11 <= label_chosen;
      elapsed_c11 <= elapsed_chosen;
      win_start_c11 <= win_start_chosen;
      expiry_lo_c11 <= {1'b0, expiry_sum[EXPIRY_LO_W-1:0]} + {1'b0, expiry_carry[EXPIRY_LO_W-1:0]};
      expiry_a_hi_c11 <= expiry_sum[EXPIRY_SUM_W-1:EXPIRY_LO_W];
      expiry_b_hi_c11 <= expiry_carry[EXPIRY_SUM_W-1:EXPIRY_LO_W];
    end

    // Add the expiry high bits, mod 2^26
    always_ff @(posedge clk) begin
      pol_c12 <= pol_c11;
      label_c12 <= label_c11;
      elapsed_c12 <= elapsed_c11;
      win_start_c12 <= win_start_c11;
      expiry_c12 <= expiry_a_hi_c11 + expiry_b_hi_c11 + EXPIRY_W'(expiry_lo_c11[EXPIRY_LO_W]);
    end

    assign lookup.result_pol[t] = pol_c12;
    assign lookup.result_label[t] = label_c12;
    assign lookup.result_elapsed[t] = elapsed_c12;
    assign lookup.result_win_start[t] = win_start_c12;
    assign lookup.result_expiry[t] = expiry_c12;

    // Register reads take the fields straight from the macros
    if (t == 0) begin : g_reg_result
      assign reg_cfg    = pol_c7.cfg;
      assign reg_recip  = pol_c7.recip;
      assign reg_anchor = anchor_c7;
    end
  end

endmodule
