// Counter bank forwarding proof

module ldn_ctr_bank_formal
  import ldn_pkg::*;
#(
    parameter int unsigned CTR_ENTRIES = 128,
    parameter int unsigned POOL_ENTRIES = 16,
    parameter int unsigned BANK_SEL_W = 2,
    parameter int unsigned VALUE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Pipeline side
    input logic                              accept,
    input logic                              rd_valid,
    input logic [            BANK_SEL_W-1:0] rd_bank,
    input logic [$clog2(CTR_ENTRIES/32)-1:0] rd_row,
    input logic                              wr_valid,
    input logic                              wr_en,
    input logic [            BANK_SEL_W-1:0] wr_bank,
    input logic [$clog2(CTR_ENTRIES/32)-1:0] wr_row,
    input logic [             WAY_IDX_W-1:0] wr_way,
    input logic [               VALUE_W-1:0] wr_value,
    input logic                              scrub_take,

    // Way followed by the proof, held constant
    input logic [            BANK_SEL_W-1:0] track_bank,
    input logic [$clog2(CTR_ENTRIES/32)-1:0] track_row,
    input logic [             WAY_IDX_W-1:0] track_way
);

  localparam int unsigned ROWS = CTR_ENTRIES / (NUM_BANKS * NUM_WAYS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RESV_W = $clog2(POOL_ENTRIES + 1) + 1;

  ldn_ctr_rd_if rd ();
  ldn_ctr_wr_if wr_port ();
  ldn_resv_if resv ();
  ldn_scrub_if scrub ();

  logic init_busy;

  // Drive the low banks only, two on each write-back port, and one bit lane of
  // each way. Every bit of a way moves through the same multiplexers and OR
  // trees, so one lane with free values stands for all of them. Fixed zero bits
  // let synthesis drop the other banks and lanes.
  assign rd.rd_valid = rd_valid;
  assign rd.rd_bank = BANK_W'(rd_bank);
  assign rd.rd_row = ROW_W_MAX'(rd_row);
  assign wr_port.wr_valid = wr_valid;
  assign wr_port.wr_en = wr_en;
  assign wr_port.wr.bank = BANK_W'(wr_bank);
  assign wr_port.wr.row = ROW_W_MAX'(wr_row);
  assign wr_port.wr.way = wr_way;
  assign wr_port.wr.data = ctr_way_t'(wr_value);
  assign resv.accept = accept;
  assign scrub.take = scrub_take;

  ldn_ctr_bank #(
      .CTR_ENTRIES (CTR_ENTRIES),
      .POOL_ENTRIES(POOL_ENTRIES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd       (rd),
      .wr       (wr_port),
      .resv     (resv),
      .scrub    (scrub),
      .init_busy(init_busy)
  );

  logic                      started = 1'b0;
  logic                      hold_q;
  logic [        RESV_W-1:0] reserved;
  logic [    BANK_SEL_W-1:0] track_bank_q;
  logic [         ROW_W-1:0] track_row_q;
  logic [     WAY_IDX_W-1:0] track_way_q;
  logic                      write_tracked;
  logic                      read_tracked;
  logic [CTR_RD_LATENCY-1:0] read_tracked_q;
  logic [       VALUE_W-1:0] youngest;
  logic [       VALUE_W-1:0] older;
  logic [       VALUE_W-1:0] returned;
  logic                      from_pool_q;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_bank_q <= track_bank;
    track_row_q <= track_row;
    track_way_q <= track_way;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (track_bank == track_bank_q && track_row == track_row_q && track_way == track_way_q);
    end
  end

  // Count reservations not yet used by a commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      hold_q   <= 1'b1;
    end else begin
      reserved <= reserved + RESV_W'(accept) - RESV_W'(wr_valid);
      hold_q   <= resv.hold;
    end
  end

  // Keep the pipeline quiet during initialization, accept after a cycle without hold,
  // and commit once per reservation
  always_comb begin
    if (started && rst_n) begin
      assume (!init_busy || (!rd_valid && !wr_valid && !accept));
      assume (!accept || !hold_q);
      assume (!wr_valid || reserved != '0);
    end
  end

  // Follow the last write presented to the tracked way. The initialization pass
  // leaves every way zero
  assign write_tracked = wr_valid && wr_en && wr_bank == track_bank && wr_row == track_row &&
      wr_way == track_way;
  assign read_tracked = rd_valid && rd_bank == track_bank && rd_row == track_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      youngest <= '0;
      older <= '0;
      read_tracked_q <= '0;
    end else begin
      if (write_tracked) begin
        youngest <= wr_value;
        older <= youngest;
      end
      read_tracked_q <= {read_tracked_q[CTR_RD_LATENCY-2:0], read_tracked};
    end
  end

  assign returned = rd.rd_data[track_way][VALUE_W-1:0];

  // A read returns the youngest write presented up to two cycles after it
  a_youngest :
  assert property (@(posedge clk) !started || !rst_n ||
      !read_tracked_q[CTR_RD_LATENCY-1] || (rd.rd_data_valid && returned == youngest));

  // Reach a return from the pool and one from the RAM with the pool empty
  always_ff @(posedge clk) begin
    from_pool_q <= u_dut.fwd_hit[track_way] && !u_dut.presented_hit[track_way] &&
        !u_dut.committed_hit[track_way] && !u_dut.settled_hit[track_way];
  end

  c_from_pool :
  cover property (@(posedge clk) started && rst_n && read_tracked_q[CTR_RD_LATENCY-1] &&
      youngest != '0 && from_pool_q);
  c_from_ram :
  cover property (@(posedge clk) started && rst_n && read_tracked_q[CTR_RD_LATENCY-1] &&
      youngest != '0 && !from_pool_q && u_dut.u_pool.live == '0);

  // Find the tracked way in the commit register, in one pool entry or in the RAM
  localparam int unsigned WAY_ADDR_W = BANK_W + ROW_W + WAY_IDX_W;

  logic [  WAY_ADDR_W-1:0] track_addr;
  logic                    commit_tracked;
  logic [POOL_ENTRIES-1:0] in_pool;
  logic [     VALUE_W-1:0] pool_value;
  logic [     VALUE_W-1:0] ram_value;
  logic [     VALUE_W-1:0] settled_value;

  assign track_addr = {BANK_W'(track_bank), track_row, track_way};
  assign commit_tracked = u_dut.commit_en && u_dut.commit_bank == BANK_W'(track_bank) &&
      u_dut.commit_row == track_row && u_dut.commit_way == track_way;

  always_comb begin
    pool_value = '0;
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      in_pool[i] = u_dut.u_pool.live[i] && u_dut.u_pool.u_entries.addr[i] == track_addr;
      if (in_pool[i]) begin
        pool_value = pool_value | u_dut.u_pool.u_entries.data[i][VALUE_W-1:0];
      end
    end
  end

  logic [2**BANK_SEL_W-1:0][NUM_WAYS-1:0][VALUE_W-1:0] ram_values;

  for (genvar b = 0; b < 2 ** BANK_SEL_W; b++) begin : g_ram_bank
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_ram_way
      assign ram_values[b][w] =
          u_dut.g_bank[b].g_way[w].u_way.u_words.words[track_row][VALUE_W-1:0];
    end
  end

  assign ram_value = ram_values[track_bank][track_way];

  assign settled_value = commit_tracked ? older : youngest;

  // Helper invariants that make the proof inductive
  a_one_entry :
  assert property (@(posedge clk) !started || !rst_n || (in_pool & (in_pool - 1'b1)) == '0);
  a_commit_youngest :
  assert property (@(posedge clk) !started || !rst_n || !commit_tracked ||
      u_dut.commit_data[VALUE_W-1:0] == youngest);
  a_commit_match :
  assert property (@(posedge clk) !started || !rst_n || !commit_tracked ||
      (u_dut.u_pool.commit_match == in_pool && u_dut.u_pool.commit_hit == (in_pool != '0)));
  a_settled_value :
  assert property (@(posedge clk) !started || !rst_n || u_dut.init_active ||
      (in_pool != '0 ? pool_value == settled_value : ram_value == settled_value));
  a_pool_accounts :
  assert property (@(posedge clk) !started || !rst_n ||
      (reserved <= RESV_W'(POOL_ENTRIES) &&
      RESV_W'(u_dut.u_pool.reserved) == reserved + RESV_W'(u_dut.commit_valid) &&
      RESV_W'(u_dut.u_pool.used) == RESV_W'($countones(
      u_dut.u_pool.live
  )) && RESV_W'(u_dut.u_pool.avail) + RESV_W'(u_dut.u_pool.reserved) + RESV_W'(u_dut.u_pool.used) ==
      RESV_W'(POOL_ENTRIES)));
  a_pool_room :
  assert property (@(posedge clk) !started || !rst_n ||
      ((u_dut.u_pool.hold || u_dut.u_pool.avail >= 2) && (hold_q || u_dut.u_pool.avail >= 1)));
  a_init_clears :
  assert property (@(posedge clk) !started || !rst_n || !u_dut.init_active ||
      (youngest == '0 && u_dut.u_pool.live == '0 && !u_dut.commit_en &&
      (u_dut.init_row <= track_row || ram_value == '0)));

endmodule
