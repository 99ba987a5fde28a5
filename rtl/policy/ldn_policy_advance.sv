// Sweeper anchor advance

module ldn_policy_advance
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input sweep_entry_t             in_entry,
    input logic         [ TS_W-1:0] in_ref_time,
    input logic                     in_gate,
    input logic         [TAG_W-1:0] in_tag,

    // Held for the whole time gate pass
    input logic [TS_W-1:0] gate_now,
    input logic [TS_W-1:0] gate_time,

    output logic                     out_valid,
    output sweep_entry_t             out_entry,
    output logic                     out_changed,
    output logic         [TAG_W-1:0] out_tag,
    output logic                     busy
);

  localparam int unsigned HALF_W = TS_W / 2;
  localparam int unsigned MULTIPLE_W = WINDOW_W + 3;
  localparam int unsigned MULTIPLES = 5;
  localparam int unsigned STEP_W = 3;

  typedef logic [MULTIPLE_W-1:0] multiple_t;

  logic [5:0] valid_q;

  // Stage A, halves of T - S and now - S, low halves of 3W and 5W
  logic [EPOCH_W-1:0] label_a;
  logic [TS_W-1:0] start_a;
  logic [WINDOW_W-1:0] window_a;
  logic gate_a;
  logic [TAG_W-1:0] tag_a;
  logic [HALF_W:0] ref_diff_lo_a;
  logic [HALF_W:0] now_diff_lo_a;
  logic [HALF_W:0] ref_diff_hi_a;
  logic [HALF_W:0] now_diff_hi_a;
  logic [HALF_W:0] triple_lo_a;
  logic [HALF_W:0] quintuple_lo_a;

  // Stage B, full differences and multiples of W
  logic [EPOCH_W-1:0] label_b;
  logic [TS_W-1:0] start_b;
  logic [WINDOW_W-1:0] window_b;
  logic gate_b;
  logic [TAG_W-1:0] tag_b;
  logic [TS_W:0] ref_diff_b;
  logic [TS_W:0] now_diff_b;
  multiple_t triple_b;
  multiple_t quintuple_b;
  multiple_t multiple_b[1:MULTIPLES];

  // Stage C, compares
  logic [EPOCH_W-1:0] label_c;
  logic [TS_W-1:0] start_c;
  logic [WINDOW_W-1:0] window_c;
  logic gate_c;
  logic [TAG_W-1:0] tag_c;
  multiple_t multiple_c[1:RESTART_WINDOWS];
  logic [MULTIPLES:1] ref_reached_c;
  logic now_reached_c;

  // Stage D, windows to move
  logic next_of_now;
  logic [STEP_W-1:0] windows_past;
  logic [STEP_W-1:0] move;
  logic restart;
  logic [EPOCH_W-1:0] label_d;
  logic [TS_W-1:0] start_d;
  logic [WINDOW_W-1:0] window_d;
  logic [TAG_W-1:0] tag_d;
  multiple_t addend_d;
  logic [STEP_W-1:0] label_step_d;
  logic restart_d;

  // Stage E, low half of the new start
  logic [EPOCH_W-1:0] label_e;
  logic [HALF_W-1:0] start_hi_e;
  logic [HALF_W:0] start_lo_e;
  logic [MULTIPLE_W-HALF_W-1:0] addend_hi_e;
  logic [WINDOW_W-1:0] window_e;
  logic [TAG_W-1:0] tag_e;
  logic restart_e;
  logic changed_e;

  // Compare a 64-bit difference against a 45-bit multiple of W
  function automatic logic reached(input logic [TS_W:0] diff, input multiple_t multiple);
    logic hi_greater;
    logic hi_equal;
    logic lo_at_least;
    hi_greater = diff[TS_W-1:HALF_W] > HALF_W'(multiple[MULTIPLE_W-1:HALF_W]);
    hi_equal = diff[TS_W-1:HALF_W] == HALF_W'(multiple[MULTIPLE_W-1:HALF_W]);
    lo_at_least = diff[HALF_W-1:0] >= multiple[HALF_W-1:0];
    return !diff[TS_W] && (hi_greater || (hi_equal && lo_at_least));
  endfunction

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], in_valid};
    end
  end

  assign busy = |valid_q;
  assign out_valid = valid_q[5];

  // Subtract both halves and form the low halves of 3W and 5W
  always_ff @(posedge clk) begin
    label_a <= in_entry.anchor.label;
    start_a <= in_entry.anchor.start;
    window_a <= in_entry.window;
    gate_a <= in_gate;
    tag_a <= in_tag;
    ref_diff_lo_a <= {1'b0, in_ref_time[HALF_W-1:0]} - {1'b0, in_entry.anchor.start[HALF_W-1:0]};
    now_diff_lo_a <= {1'b0, gate_now[HALF_W-1:0]} - {1'b0, in_entry.anchor.start[HALF_W-1:0]};
    ref_diff_hi_a <= {1'b0, in_ref_time[TS_W-1:HALF_W]}
        - {1'b0, in_entry.anchor.start[TS_W-1:HALF_W]};
    now_diff_hi_a <= {1'b0, gate_now[TS_W-1:HALF_W]} - {1'b0, in_entry.anchor.start[TS_W-1:HALF_W]};
    triple_lo_a <= {1'b0, in_entry.window[HALF_W-1:0]} + {1'b0, in_entry.window[HALF_W-2:0], 1'b0};
    quintuple_lo_a <= {1'b0, in_entry.window[HALF_W-1:0]}
        + {1'b0, in_entry.window[HALF_W-3:0], 2'b00};
  end

  // Take the low halves' borrows and finish the multiples. The borrow is a decrement
  // only, because a three-operand subtract of the high halves missed the clock.
  always_ff @(posedge clk) begin
    label_b <= label_a;
    start_b <= start_a;
    window_b <= window_a;
    gate_b <= gate_a;
    tag_b <= tag_a;
    ref_diff_b <= {ref_diff_hi_a - (HALF_W + 1)'(ref_diff_lo_a[HALF_W]), ref_diff_lo_a[HALF_W-1:0]};
    now_diff_b <= {now_diff_hi_a - (HALF_W + 1)'(now_diff_lo_a[HALF_W]), now_diff_lo_a[HALF_W-1:0]};
    triple_b <= {
      (MULTIPLE_W - HALF_W)'(window_a[WINDOW_W-1:HALF_W])
          + (MULTIPLE_W - HALF_W)'(window_a[WINDOW_W-1:HALF_W-1])
          + (MULTIPLE_W - HALF_W)'(triple_lo_a[HALF_W]),
      triple_lo_a[HALF_W-1:0]
    };
    quintuple_b <= {
      (MULTIPLE_W - HALF_W)'(window_a[WINDOW_W-1:HALF_W])
          + (MULTIPLE_W - HALF_W)'(window_a[WINDOW_W-1:HALF_W-2])
          + (MULTIPLE_W - HALF_W)'(quintuple_lo_a[HALF_W]),
      quintuple_lo_a[HALF_W-1:0]
    };
  end

  assign multiple_b[1] = MULTIPLE_W'(window_b);
  assign multiple_b[2] = MULTIPLE_W'({window_b, 1'b0});
  assign multiple_b[3] = triple_b;
  assign multiple_b[4] = MULTIPLE_W'({window_b, 2'b00});
  assign multiple_b[5] = quintuple_b;

  // Compare T and now with the window boundaries
  always_ff @(posedge clk) begin
    label_c <= label_b;
    start_c <= start_b;
    window_c <= window_b;
    gate_c <= gate_b;
    tag_c <= tag_b;
    for (int j = 1; j <= RESTART_WINDOWS; j++) begin
      multiple_c[j] <= multiple_b[j];
    end
    for (int j = 1; j <= MULTIPLES; j++) begin
      ref_reached_c[j] <= reached(ref_diff_b, multiple_b[j]);
    end
    now_reached_c <= reached(now_diff_b, multiple_b[1]);
  end

  // Count windows to move, from the window of now in a gate pass and at most one otherwise
  always_comb begin
    next_of_now  = gate_c && now_reached_c;
    windows_past = '0;
    for (int j = 1; j <= RESTART_WINDOWS; j++) begin
      if (next_of_now ? ref_reached_c[j+1] : ref_reached_c[j]) begin
        windows_past = windows_past + 1'b1;
      end
    end
    restart = gate_c && (windows_past == STEP_W'(RESTART_WINDOWS));
    if (!gate_c) begin
      move = STEP_W'(ref_reached_c[1]);
    end else begin
      move = STEP_W'(next_of_now) + windows_past;
    end
  end

  always_ff @(posedge clk) begin
    label_d <= label_c;
    start_d <= start_c;
    window_d <= window_c;
    tag_d <= tag_c;
    restart_d <= restart;
    if (restart) begin
      addend_d <= '0;
      label_step_d <= STEP_W'(next_of_now) + STEP_W'(RESTART_LABEL_STEP);
    end else begin
      case (move)
        3'd1: addend_d <= multiple_c[1];
        3'd2: addend_d <= multiple_c[2];
        3'd3: addend_d <= multiple_c[3];
        3'd4: addend_d <= multiple_c[4];
        default: addend_d <= '0;
      endcase
      label_step_d <= move;
    end
  end

  // Add the low half of the move
  always_ff @(posedge clk) begin
    label_e <= label_d + EPOCH_W'(label_step_d);
    start_hi_e <= start_d[TS_W-1:HALF_W];
    start_lo_e <= {1'b0, start_d[HALF_W-1:0]} + {1'b0, addend_d[HALF_W-1:0]};
    addend_hi_e <= addend_d[MULTIPLE_W-1:HALF_W];
    window_e <= window_d;
    tag_e <= tag_d;
    restart_e <= restart_d;
    changed_e <= (label_step_d != '0);
  end

  // Add the high half, or restart at the gate time
  always_ff @(posedge clk) begin
    out_entry.window <= window_e;
    out_entry.anchor.label <= label_e;
    if (restart_e) begin
      out_entry.anchor.start <= gate_time;
    end else begin
      out_entry.anchor.start <= {
        start_hi_e + HALF_W'(addend_hi_e) + HALF_W'(start_lo_e[HALF_W]), start_lo_e[HALF_W-1:0]
      };
    end
    out_changed <= changed_e;
    out_tag <= tag_e;
  end

endmodule
