// Counter write-back pool

module ldn_ctr_wb_pool
  import ldn_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = WB_POOL_ENTRIES,
    parameter int unsigned ROW_W = 11,
    parameter int unsigned WB_PORTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // Reservations
    input  logic accept,
    output logic hold,

    // Write presented on the commit port this cycle
    input logic                 wr_valid,
    input logic                 wr_en,
    input logic [   BANK_W-1:0] wr_bank,
    input logic [    ROW_W-1:0] wr_row,
    input logic [WAY_IDX_W-1:0] wr_way,

    // The same write one cycle later
    input logic                     commit_valid,
    input logic                     commit_en,
    input logic     [   BANK_W-1:0] commit_bank,
    input logic     [    ROW_W-1:0] commit_row,
    input logic     [WAY_IDX_W-1:0] commit_way,
    input ctr_way_t                 commit_data,

    // Read in its SRAM cycle, forwarded one cycle later
    input  logic                    look_valid,
    input  logic     [  BANK_W-1:0] look_bank,
    input  logic     [   ROW_W-1:0] look_row,
    output logic     [NUM_WAYS-1:0] fwd_hit,
    output ctr_row_t                fwd_data,

    // SRAM writes, one per port, never to the bank being read
    output logic     [WB_PORTS-1:0]                wb_write,
    output logic     [WB_PORTS-1:0][   BANK_W-1:0] wb_bank,
    output logic     [WB_PORTS-1:0][    ROW_W-1:0] wb_row,
    output logic     [WB_PORTS-1:0][WAY_IDX_W-1:0] wb_way,
    output ctr_way_t [WB_PORTS-1:0]                wb_data
);

  localparam int unsigned POOL_COUNT_W = $clog2(POOL_ENTRIES + 1);
  localparam int unsigned FREE_W = $clog2(WB_PORTS + 1);
  localparam logic [BANK_W-1:0] PORT_MASK = BANK_W'(WB_PORTS - 1);
  localparam int unsigned LANES = 8;
  localparam int unsigned GROUPS = POOL_ENTRIES / LANES;
  localparam logic [POOL_COUNT_W-1:0] POOL_SIZE = POOL_COUNT_W'(POOL_ENTRIES);
  localparam logic [POOL_COUNT_W-1:0] HOLD_MARGIN = POOL_COUNT_W'(RESV_HOLD_MARGIN);

  typedef logic [POOL_ENTRIES-1:0] entry_set_t;
  typedef logic [LANES-1:0] lane_set_t;
  typedef logic [GROUPS-1:0] group_set_t;

  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [WAY_IDX_W-1:0] way;
  } way_addr_t;

  // Set bit i when any bit at or below i is set, eight bits at a time and
  // then across groups, so the spread stays a shallow tree
  function automatic lane_set_t lane_spread(input lane_set_t set);
    lane_set_t spread;
    spread = set;
    for (int step = 1; step < LANES; step *= 2) begin
      spread = spread | (spread << step);
    end
    return spread;
  endfunction

  function automatic group_set_t group_spread(input group_set_t set);
    group_set_t spread;
    spread = set;
    for (int step = 1; step < GROUPS; step *= 2) begin
      spread = spread | (spread << step);
    end
    return spread;
  endfunction

  function automatic entry_set_t or_upward(input entry_set_t set);
    group_set_t any;
    group_set_t earlier;
    entry_set_t spread;
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = (set[g*LANES+:LANES] != '0);
    end
    earlier = group_spread(any) << 1;
    for (int g = 0; g < GROUPS; g++) begin
      spread[g*LANES+:LANES] = earlier[g] ? '1 : lane_spread(set[g*LANES+:LANES]);
    end
    return spread;
  endfunction

  function automatic entry_set_t lowest(input entry_set_t set);
    return set & ~(or_upward(set) << 1);
  endfunction

  entry_set_t                    live;
  entry_set_t                    pending;
  way_addr_t                     addr          [POOL_ENTRIES];
  ctr_way_t                      data          [POOL_ENTRIES];

  way_addr_t                     wr_addr;
  way_addr_t                     commit_addr;
  entry_set_t                    match_next;
  entry_set_t                    commit_match;
  logic                          commit_hit;
  logic                          commit_write;
  entry_set_t                    free_first;
  entry_set_t                    alloc;
  entry_set_t                    entry_write;
  logic                          release_resv;

  entry_set_t [    WB_PORTS-1:0] candidates;
  entry_set_t [    WB_PORTS-1:0] rr_mask;
  entry_set_t [    WB_PORTS-1:0] rr_next;
  entry_set_t [    WB_PORTS-1:0] pick;
  entry_set_t                    picked;
  logic       [    WB_PORTS-1:0] wb_staged;
  entry_set_t [    WB_PORTS-1:0] wb_entry;
  entry_set_t                    blocked;
  logic       [    WB_PORTS-1:0] freed_port;
  entry_set_t                    freed;
  logic       [      FREE_W-1:0] freed_count;

  logic       [POOL_COUNT_W-1:0] reserved;
  logic       [POOL_COUNT_W-1:0] used;
  logic       [POOL_COUNT_W-1:0] avail;
  logic       [POOL_COUNT_W-1:0] avail_base;
  logic       [      FREE_W-1:0] freed_last;
  logic       [POOL_COUNT_W-1:0] reserved_next;
  logic       [POOL_COUNT_W-1:0] used_next;
  logic       [POOL_COUNT_W-1:0] avail_held;

  entry_set_t [    NUM_WAYS-1:0] look_match;
  entry_set_t [    NUM_WAYS-1:0] fwd_match;

  assign wr_addr      = '{bank: wr_bank, row: wr_row, way: wr_way};
  assign commit_addr  = '{bank: commit_bank, row: commit_row, way: commit_way};
  assign commit_write = commit_valid && commit_en;

  // Match the presented write against the entries as they stand next cycle.
  // Registering the match keeps the address compare off the allocation path.
  for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_match_next
    assign match_next[i] = (live[i] && !freed[i] && (addr[i] == wr_addr)) ||
        (alloc[i] && (commit_addr == wr_addr));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_match <= '0;
      commit_hit   <= 1'b0;
    end else begin
      commit_match <= (wr_valid && wr_en) ? match_next : '0;
      commit_hit   <= wr_valid && wr_en && (match_next != '0);
    end
  end

  // Merge into the way's entry or take a free one
  assign free_first   = lowest(~live);
  assign alloc        = (commit_write && !commit_hit) ? free_first : '0;
  assign entry_write  = commit_write ? (commit_match | alloc) : '0;
  assign release_resv = commit_valid && (!commit_en || commit_hit);

  // Pick one waiting entry per port, round robin
  for (genvar p = 0; p < WB_PORTS; p++) begin : g_pick
    entry_set_t above_pointer;
    entry_set_t spread_above;
    entry_set_t spread_all;
    entry_set_t spread;

    for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_candidate
      assign candidates[p][i] = live[i] && pending[i] && ((addr[i].bank & PORT_MASK) == BANK_W'(p));
    end

    // Share one spread between the pick and the next pointer
    assign above_pointer = candidates[p] & rr_mask[p];
    assign spread_above = or_upward(above_pointer);
    assign spread_all = or_upward(candidates[p]);
    assign spread = spread_above[POOL_ENTRIES-1] ? spread_above : spread_all;
    assign pick[p] = spread & ~(spread << 1);
    assign rr_next[p] = spread << 1;
  end

  always_comb begin
    picked = '0;
    for (int p = 0; p < WB_PORTS; p++) begin
      picked = picked | pick[p];
    end
  end

  // Write a staged entry unless its bank is read this cycle. A staged entry is
  // live, so only a merge can rewrite it here.
  for (genvar p = 0; p < WB_PORTS; p++) begin : g_write
    assign wb_write[p]   = wb_staged[p] && !(look_valid && (look_bank == wb_bank[p]));
    assign freed_port[p] = wb_write[p] && ((wb_entry[p] & ~pending & ~commit_match) != '0);
  end

  // Free an entry once its SRAM write carries its latest data, and let a
  // blocked entry wait for another pick
  always_comb begin
    freed = '0;
    blocked = '0;
    freed_count = '0;
    for (int p = 0; p < WB_PORTS; p++) begin
      if (freed_port[p]) begin
        freed = freed | wb_entry[p];
        freed_count = freed_count + 1'b1;
      end
      if (wb_staged[p] && !wb_write[p]) begin
        blocked = blocked | wb_entry[p];
      end
    end
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live    <= '0;
      pending <= '0;
    end else begin
      live    <= (live & ~freed) | alloc;
      pending <= (pending & ~picked) | entry_write | (blocked & ~picked);
    end
  end

  for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (alloc[i]) begin
        addr[i] <= commit_addr;
      end
      if (entry_write[i]) begin
        data[i] <= commit_data;
      end
    end
  end

  // Stage the pick for next cycle's write. The contents are selected in the
  // write cycle, off the pick path, and carry any merge of the pick cycle.
  for (genvar p = 0; p < WB_PORTS; p++) begin : g_stage
    way_addr_t picked_addr;

    always_comb begin
      picked_addr = '0;
      for (int i = 0; i < POOL_ENTRIES; i++) begin
        if (pick[p][i]) begin
          picked_addr = picked_addr | addr[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wb_staged[p] <= 1'b0;
        wb_entry[p]  <= '0;
        rr_mask[p]   <= '1;
      end else begin
        wb_staged[p] <= (candidates[p] != '0);
        wb_entry[p]  <= pick[p];
        if (candidates[p] != '0) begin
          rr_mask[p] <= rr_next[p];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (candidates[p] != '0) begin
        wb_bank[p] <= picked_addr.bank;
        wb_row[p]  <= picked_addr.row;
        wb_way[p]  <= picked_addr.way;
      end
    end

    always_comb begin
      wb_data[p] = '0;
      for (int i = 0; i < POOL_ENTRIES; i++) begin
        if (wb_entry[p][i]) begin
          wb_data[p] = wb_data[p] | data[i];
        end
      end
    end
  end

  // Count reservations and entries in use. The hold leaves out this cycle's
  // frees, which keeps the read bank compare off its path, and sees them a
  // cycle later.
  //
  // avail is held as two registers, the count before the last cycle's frees
  // and those frees. The free count then ends at its own register, so no
  // adder follows the read bank compare.
  assign avail = avail_base + POOL_COUNT_W'(freed_last);
  assign reserved_next = reserved + POOL_COUNT_W'(accept) - POOL_COUNT_W'(commit_valid);
  assign used_next = used + POOL_COUNT_W'(alloc != '0) - POOL_COUNT_W'(freed_count);
  assign avail_held = avail - POOL_COUNT_W'(accept) + POOL_COUNT_W'(release_resv);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved   <= '0;
      used       <= '0;
      avail_base <= POOL_SIZE;
      freed_last <= '0;
      hold       <= 1'b1;
    end else begin
      reserved   <= reserved_next;
      used       <= used_next;
      avail_base <= avail_held;
      freed_last <= freed_count;
      hold       <= init_busy || (avail_held < HOLD_MARGIN);
    end
  end

  // Match the read row against live entries
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_fwd
    way_addr_t look_addr;

    assign look_addr = '{bank: look_bank, row: look_row, way: WAY_IDX_W'(w)};

    for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_match
      assign look_match[w][i] = look_valid && live[i] && (addr[i] == look_addr);
    end

    // Register the hit beside the match. An OR over the registered match put
    // 64 inputs in front of the merge select of the read data.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fwd_match[w] <= '0;
        fwd_hit[w]   <= 1'b0;
      end else begin
        fwd_match[w] <= look_match[w];
        fwd_hit[w]   <= (look_match[w] != '0);
      end
    end

    // Select the matching entry's contents
    always_comb begin
      fwd_data[w] = '0;
      for (int i = 0; i < POOL_ENTRIES; i++) begin
        if (fwd_match[w][i]) begin
          fwd_data[w] = fwd_data[w] | data[i];
        end
      end
    end
  end

endmodule
