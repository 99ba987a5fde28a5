// Statistics of one tier

module ldn_stats_tier
  import ldn_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES   = 48,
    parameter int unsigned INC_W          = 10,
    parameter int unsigned HOLD_THRESHOLD = RESV_HOLD_MARGIN + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            init,
    input  logic         [             7:0] init_row,
    input  logic                            reserve,
    input  logic                            arrive,
    input  logic                            update_en,
    input  stat_update_t                    update,
    input  logic                            read_start,
    input  logic                            read_clear,
    input  logic         [POLICY_IDX_W-1:0] lookup_policy,
    output logic                            read_done,
    output stat_counts_t                    read_counts,
    output logic                            low
);

  localparam int unsigned NUM_COUNTS = 4;
  localparam int unsigned STAT_BANKS = 16;
  localparam int unsigned BANK_SEL_W = $clog2(STAT_BANKS);
  localparam int unsigned ROWS = NUM_POLICIES / STAT_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ENTRY_W = $clog2(POOL_ENTRIES);
  localparam int unsigned POOL_COUNT_W = $clog2(POOL_ENTRIES + 1);
  localparam int unsigned FILL_W = POOL_COUNT_W + 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_BANKS = STAT_BANKS / LANES;

  typedef logic [NUM_COUNTS-1:0][INC_W-1:0] increments_t;
  typedef logic [NUM_COUNTS-1:0][STAT_W-1:0] totals_t;

  typedef enum logic [1:0] {
    KIND_ADD,
    KIND_READ,
    KIND_CLEAR
  } op_kind_e;

  // Merge pool
  logic        [POOL_ENTRIES-1:0]                   entry_valid;
  logic        [POOL_ENTRIES-1:0]                   entry_busy;
  logic        [POOL_ENTRIES-1:0]                   entry_dirty;
  logic        [POOL_ENTRIES-1:0][POLICY_IDX_W-1:0] entry_policy;
  increments_t [POOL_ENTRIES-1:0]                   entry_counts;

  // Lookup, allocation and the slot's increments
  logic        [POOL_ENTRIES-1:0]                   match;
  logic                                             hit;
  logic        [POOL_ENTRIES-1:0]                   free_first;
  increments_t                                      step;
  increments_t                                      pending;

  // Write-back selection and the two lanes, one for even banks and one for odd
  logic        [       LANES-1:0][POOL_ENTRIES-1:0] pick;
  logic        [       LANES-1:0][     ENTRY_W-1:0] pick_index;
  logic        [       LANES-1:0][POOL_ENTRIES-1:0] after_mask;
  logic        [       LANES-1:0][POOL_ENTRIES-1:0] before_mask;
  logic        [       LANES-1:0][POLICY_IDX_W-1:0] pick_policy;
  logic        [       LANES-1:0]                   chosen_load;
  logic        [       LANES-1:0][POOL_ENTRIES-1:0] chosen;
  logic        [       LANES-1:0][  BANK_SEL_W-1:0] chosen_bank;
  logic        [       LANES-1:0][       ROW_W-1:0] chosen_row;
  logic        [       LANES-1:0]                   chosen_live;
  increments_t [       LANES-1:0]                   chosen_counts;
  logic        [       LANES-1:0]                   lane_go;
  logic        [       LANES-1:0]                   lane_write;
  logic        [       LANES-1:0][       ROW_W-1:0] lane_start_row;
  logic        [       LANES-1:0]                   lane_read;
  logic        [       LANES-1:0]                   fetch_valid;
  op_kind_e    [       LANES-1:0]                   fetch_kind;
  logic        [       LANES-1:0][  BANK_SEL_W-1:0] fetch_bank;
  increments_t [       LANES-1:0]                   fetch_add;
  logic        [       LANES-1:0]                   store_valid;
  op_kind_e    [       LANES-1:0]                   store_kind;
  logic        [       LANES-1:0][  BANK_SEL_W-1:0] store_bank;
  increments_t [       LANES-1:0]                   store_add;
  totals_t     [       LANES-1:0]                   lane_row;
  totals_t     [       LANES-1:0]                   lane_wdata;
  logic        [POOL_ENTRIES-1:0]                   started;
  logic        [POOL_ENTRIES-1:0]                   finished;

  // Banks
  logic        [  STAT_BANKS-1:0]                   bank_ready;
  logic        [  STAT_BANKS-1:0]                   bank_open;
  logic        [  STAT_BANKS-1:0]                   bank_start;
  logic        [  STAT_BANKS-1:0]                   bank_blocked;
  logic        [  STAT_BANKS-1:0]                   bank_claimed;
  logic        [  STAT_BANKS-1:0]                   bank_write_done;
  totals_t     [  STAT_BANKS-1:0]                   bank_rdata;

  // Read in flight
  logic                                             read_wait;
  logic                                             read_active;
  logic                                             read_returned;
  logic                                             read_go;
  logic                                             read_is_clear;
  logic        [  BANK_SEL_W-1:0]                   read_bank;
  logic        [       ROW_W-1:0]                   read_row;
  increments_t                                      read_pending;
  totals_t                                          read_sum;

  // Reservations
  logic        [POOL_COUNT_W-1:0]                   reserved;
  logic        [POOL_COUNT_W-1:0]                   reserved_next;
  logic        [POOL_COUNT_W-1:0]                   occupied;

  // Look up the slot's policy in the pool
  always_comb begin
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      match[e] = entry_valid[e] && (entry_policy[e] == lookup_policy);
    end
  end

  assign hit = |match;
  assign free_first = ~entry_valid & (entry_valid + 1'b1);

  always_comb begin
    step[0] = INC_W'(update.allowed);
    step[1] = INC_W'(update.marked);
    step[2] = INC_W'(update.denied);
    step[3] = INC_W'(update.table_full);
  end

  always_comb begin
    pending = '0;
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      if (match[e]) begin
        pending = pending | entry_counts[e];
      end
    end
  end

  // Serve dirty entries in turn. A lane picks an entry in one cycle and starts it in a
  // later one, waiting while the bank of the entry in turn is busy.
  for (genvar s = 0; s < LANES; s++) begin : g_lane
    logic    [POOL_ENTRIES-1:0]                 candidates;
    logic    [POOL_ENTRIES-1:0]                 preferred;
    logic    [POOL_ENTRIES-1:0]                 pool;
    logic    [POOL_ENTRIES-1:0]                 below;
    logic    [  NUM_COUNTS-1:0][LANE_BANKS-1:0] store_select;
    logic    [  STAT_BANKS-1:0]                 chosen_open;
    totals_t                                    selected;

    always_comb begin
      for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
        candidates[e] = entry_valid[e] && entry_dirty[e] && !entry_busy[e] &&
            (entry_policy[e][0] == 1'(s));
      end
    end

    // Pick the first candidate after the held entry, else the first before it
    assign preferred = candidates & after_mask[s];
    assign pool = (preferred != '0) ? preferred : (candidates & before_mask[s]);

    // Use a log-depth OR prefix, not pool & -pool, to keep a pool-wide carry chain out of the pick
    always_comb begin
      below = pool << 1;
      for (int unsigned d = 1; d < POOL_ENTRIES; d = d * 2) begin
        below = below | (below << d);
      end
    end

    assign pick[s] = pool & ~below;

    always_comb begin
      pick_index[s]  = '0;
      pick_policy[s] = '0;
      for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
        if (pick[s][e]) begin
          pick_index[s]  = pick_index[s] | ENTRY_W'(e);
          pick_policy[s] = pick_policy[s] | entry_policy[e];
        end
      end
    end

    // An entry cleared by a read leaves the pool, so it is dropped before it starts
    assign chosen_live[s] = (chosen[s] & candidates) != '0;
    assign chosen_load[s] = lane_go[s] || !chosen_live[s];

    // Keep the order masks as registers, so the held entry stays out of the next pick
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chosen[s] <= '0;
        after_mask[s] <= '1;
        before_mask[s] <= '0;
      end else if (chosen_load[s]) begin
        chosen[s] <= pick[s];
        if (pick[s] == '0) begin
          after_mask[s]  <= '1;
          before_mask[s] <= '0;
        end else begin
          for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
            after_mask[s][e]  <= ENTRY_W'(e) > pick_index[s];
            before_mask[s][e] <= ENTRY_W'(e) < pick_index[s];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (chosen_load[s]) begin
        chosen_bank[s] <= pick_policy[s][BANK_SEL_W-1:0];
        chosen_row[s]  <= pick_policy[s][POLICY_IDX_W-1:BANK_SEL_W];
      end
    end

    // Copy the increments of the started entry
    always_comb begin
      chosen_counts[s] = '0;
      for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
        if (chosen[s][e]) begin
          chosen_counts[s] = chosen_counts[s] | entry_counts[e];
        end
      end
    end

    // The read takes its lane for the cycle it starts
    assign lane_read[s] = read_go && (read_bank[0] == 1'(s));
    assign chosen_open = bank_open & ~bank_blocked;
    assign lane_go[s] = chosen_live[s] && chosen_open[chosen_bank[s]] && !lane_read[s];

    // A plain read leaves its row alone
    assign lane_write[s] = !(lane_read[s] && !read_is_clear);
    assign lane_start_row[s] = lane_read[s] ? read_row : chosen_row[s];

    // Follow each operation through its fetch and store cycles
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fetch_valid[s] <= 1'b0;
        store_valid[s] <= 1'b0;
      end else begin
        fetch_valid[s] <= lane_go[s] || lane_read[s];
        store_valid[s] <= fetch_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (lane_read[s]) begin
        fetch_kind[s] <= read_is_clear ? KIND_CLEAR : KIND_READ;
        fetch_bank[s] <= read_bank;
        fetch_add[s]  <= '0;
      end else begin
        fetch_kind[s] <= KIND_ADD;
        fetch_bank[s] <= chosen_bank[s];
        fetch_add[s]  <= chosen_counts[s];
      end
      store_kind[s] <= fetch_kind[s];
      store_bank[s] <= fetch_bank[s];
      store_add[s]  <= fetch_add[s];
      for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
        for (int unsigned k = 0; k < LANE_BANKS; k++) begin
          store_select[i][k] <= fetch_bank[s] == BANK_SEL_W'(k * LANES + s);
        end
      end
    end

    // Add to the row of the bank in its write cycle. The macro holds its read data, and
    // the bank select is kept once for each count to share out its load.
    always_comb begin
      selected = '0;
      for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
        for (int unsigned k = 0; k < LANE_BANKS; k++) begin
          if (store_select[i][k]) begin
            selected[i] = selected[i] | bank_rdata[k*LANES+s][i];
          end
        end
      end
    end

    assign lane_row[s] = selected;

    always_comb begin
      for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
        lane_wdata[s][i] = (init || store_kind[s] == KIND_CLEAR) ? '0 :
            selected[i] + STAT_W'(store_add[s][i]);
      end
    end
  end

  assign started = (lane_go[0] ? chosen[0] : '0) | (lane_go[1] ? chosen[1] : '0);

  // Banks, each fed by the lane of its parity
  for (genvar b = 0; b < STAT_BANKS; b++) begin : g_bank
    localparam int unsigned S = b % LANES;

    // Keep pool work off a bank that a read has claimed
    assign bank_claimed[b] = read_wait && (read_bank == BANK_SEL_W'(b));
    assign bank_blocked[b] = bank_claimed[b] ||
        (read_start && (lookup_policy[BANK_SEL_W-1:0] == BANK_SEL_W'(b)));
    assign bank_write_done[b] = store_valid[S] && (store_kind[S] == KIND_ADD) &&
        (store_bank[S] == BANK_SEL_W'(b));

    assign bank_start[b] = (lane_go[S] && (chosen_bank[S] == BANK_SEL_W'(b))) ||
        (lane_read[S] && bank_claimed[b]);

    // Register the bank's readiness for pool work. It opens one cycle late after
    // initialization, which costs nothing because no update arrives before then.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_open[b] <= 1'b0;
      end else begin
        bank_open[b] <= !init && !(bank_start[b] && bank_ready[b]);
      end
    end

    ldn_stats_bank #(
        .ROWS    (ROWS),
        .ROW_BITS(NUM_COUNTS * STAT_W)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .init       (init),
        .init_row   (init_row),
        .start      (bank_start[b]),
        .start_write(lane_write[S]),
        .start_row  (lane_start_row[S]),
        .wdata      (lane_wdata[S]),
        .ready      (bank_ready[b]),
        .rdata      (bank_rdata[b])
    );
  end

  // Pool entries
  for (genvar e = 0; e < POOL_ENTRIES; e++) begin : g_entry
    logic allocate;
    logic merge;
    logic clear;
    logic dirty_next;
    logic busy_next;

    // A bank has one operation in flight, so a busy entry finishes with its bank
    assign finished[e] = entry_busy[e] && bank_write_done[entry_policy[e][BANK_SEL_W-1:0]];

    assign allocate = update_en && !hit && free_first[e];
    assign merge = update_en && match[e];
    assign clear = read_start && read_clear && match[e];
    assign dirty_next = allocate || (!clear && (merge || (entry_dirty[e] && !started[e])));
    assign busy_next = started[e] || (entry_busy[e] && !finished[e]);

    // An entry lives while it has increments to write or a write in flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid[e] <= 1'b0;
        entry_busy[e]  <= 1'b0;
        entry_dirty[e] <= 1'b0;
      end else begin
        entry_valid[e] <= allocate || (entry_valid[e] && (busy_next || dirty_next));
        entry_busy[e]  <= busy_next;
        entry_dirty[e] <= dirty_next;
      end
    end

    // A free entry takes the slot's policy, so allocation needs no data select
    always_ff @(posedge clk) begin
      if (!entry_valid[e]) begin
        if (update_en) begin
          entry_policy[e] <= update.policy;
          entry_counts[e] <= step;
        end
      end else if (clear) begin
        entry_counts[e] <= '0;
      end else if (started[e]) begin
        entry_counts[e] <= merge ? step : '0;
      end else if (merge) begin
        for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
          entry_counts[e][i] <= entry_counts[e][i] + step[i];
        end
      end
    end
  end

  // Claim the bank for a read and keep the pool counts it saw
  assign read_go = read_wait && bank_ready[read_bank];
  assign read_returned = read_active && store_valid[read_bank[0]] &&
      (store_kind[read_bank[0]] != KIND_ADD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait   <= 1'b0;
      read_active <= 1'b0;
    end else begin
      if (read_start) begin
        read_wait <= 1'b1;
      end else if (read_go) begin
        read_wait <= 1'b0;
      end
      if (read_go) begin
        read_active <= 1'b1;
      end else if (read_returned) begin
        read_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_is_clear <= read_clear;
      read_bank <= lookup_policy[BANK_SEL_W-1:0];
      read_row <= lookup_policy[POLICY_IDX_W-1:BANK_SEL_W];
      read_pending <= pending;
    end
  end

  // Add the pool counts to the stored row
  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
      read_sum[i] = lane_row[read_bank[0]][i] + STAT_W'(read_pending[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= read_returned;
    end
  end

  always_ff @(posedge clk) begin
    if (read_returned) begin
      read_counts <= read_sum;
    end
  end

  // Keep room for every slot in flight; one allocation may not be counted yet
  assign reserved_next = reserved + POOL_COUNT_W'(reserve) - POOL_COUNT_W'(arrive);

  always_comb begin
    occupied = '0;
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      occupied = occupied + POOL_COUNT_W'(entry_valid[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      low <= 1'b0;
    end else begin
      reserved <= reserved_next;
      low <= (FILL_W'(reserved_next) + FILL_W'(occupied) + FILL_W'(1 + HOLD_THRESHOLD)) >
          FILL_W'(POOL_ENTRIES);
    end
  end

endmodule
