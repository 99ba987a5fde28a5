// Counter banks of one tier

module ldn_ctr_bank
  import ldn_pkg::*;
#(
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT,
    parameter int unsigned POOL_ENTRIES = WB_POOL_ENTRIES,
    parameter int unsigned WB_PORTS = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
           ldn_ctr_rd_if.bank     rd,
           ldn_ctr_wr_if.bank     wr,
           ldn_resv_if.owner      resv,
           ldn_scrub_if.bank_side scrub,
    output logic                  init_busy
);

  localparam int unsigned ROWS = CTR_ENTRIES / (NUM_BANKS * NUM_WAYS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SCRUB_W = ROW_W + BANK_W + WAY_IDX_W;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  if (ROWS < 2 || (1 << ROW_W) != ROWS || ROW_W > ROW_W_MAX) begin : g_bad_rows
    $error("ldn_ctr_bank: CTR_ENTRIES must give a power-of-two row count up to 2^ROW_W_MAX");
  end
  if (POOL_ENTRIES < 16 || POOL_ENTRIES % 8 != 0) begin : g_bad_pool
    $error("ldn_ctr_bank: POOL_ENTRIES must be a multiple of 8 from 16 up");
  end
  if (WB_PORTS < 2 || WB_PORTS > NUM_BANKS || (WB_PORTS & (WB_PORTS - 1)) != 0) begin : g_bad_ports
    $error("ldn_ctr_bank: WB_PORTS must be a power of two from 2 to NUM_BANKS");
  end

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  logic                                    init_active;
  (* keep *)
  logic                                    init_busy_q;
  row_t                                    init_row;

  logic                                    look_valid;
  bank_t                                   look_bank;
  row_t                                    look_row;
  logic                                    merge_valid;
  bank_t                                   merge_bank;
  row_t                                    merge_row;

  logic                                    commit_valid;
  logic                                    commit_en;
  bank_t                                   commit_bank;
  row_t                                    commit_row;
  logic     [WAY_IDX_W-1:0]                commit_way;
  ctr_way_t                                commit_data;
  ctr_way_t                                settled_data;

  logic     [ NUM_WAYS-1:0]                settled_hit;
  logic     [ NUM_WAYS-1:0]                committed_hit;
  logic     [ NUM_WAYS-1:0]                presented_hit;

  logic     [ NUM_WAYS-1:0]                fwd_hit;
  ctr_row_t                                fwd_data;
  ctr_row_t                                sram_row;
  ctr_row_t                                merged_row;

  logic     [ WB_PORTS-1:0]                wb_write;
  logic     [ WB_PORTS-1:0][   BANK_W-1:0] wb_bank;
  logic     [ WB_PORTS-1:0][    ROW_W-1:0] wb_row;
  logic     [ WB_PORTS-1:0][WAY_IDX_W-1:0] wb_way;
  ctr_way_t [ WB_PORTS-1:0]                wb_data;

  logic     [NUM_BANKS-1:0]                bank_read;
  logic     [NUM_BANKS-1:0]                bank_write;
  ctr_row_t                                bank_rdata     [NUM_BANKS];

  logic     [  SCRUB_W-1:0]                scrub_position;

  // Row bits above the table size are ignored
  if (ROW_W < ROW_W_MAX) begin : g_row_unused
    logic unused_row_bits;
    assign unused_row_bits = ^{rd.rd_row[ROW_W_MAX-1:ROW_W], wr.wr.row[ROW_W_MAX-1:ROW_W]};
  end

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_row    <= '0;
    end else if (init_active) begin
      init_row <= init_row + 1'b1;
      if (init_row == LAST_ROW) begin
        init_active <= 1'b0;
      end
    end
  end

  // Drive init_busy from a copy of init_active. The copy is marked keep so that synthesis
  // does not merge it with the register that fans out to every macro.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
    end else if (init_active && init_row == LAST_ROW) begin
      init_busy_q <= 1'b0;
    end
  end

  assign init_busy = init_busy_q;

  // Register the read for its SRAM cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid  <= 1'b0;
      merge_valid <= 1'b0;
    end else begin
      look_valid  <= rd.rd_valid;
      merge_valid <= look_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rd_valid) begin
      look_bank <= rd.rd_bank;
      look_row  <= row_t'(rd.rd_row);
    end
    if (look_valid) begin
      merge_bank <= look_bank;
      merge_row  <= look_row;
    end
  end

  // Register the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 1'b0;
      commit_en    <= 1'b0;
    end else begin
      commit_valid <= wr.wr_valid;
      commit_en    <= wr.wr_valid && wr.wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr.wr_valid && wr.wr_en) begin
      commit_bank <= wr.wr.bank;
      commit_row  <= row_t'(wr.wr.row);
      commit_way  <= wr.wr.way;
      commit_data <= wr.wr.data;
    end
    settled_data <= commit_data;
  end

  // Compare the two commits behind the read while it is in the SRAM
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_bypass
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        settled_hit[w]   <= 1'b0;
        committed_hit[w] <= 1'b0;
      end else begin
        settled_hit[w] <= look_valid && commit_en && (commit_bank == look_bank) &&
            (commit_row == look_row) && (commit_way == WAY_IDX_W'(w));
        committed_hit[w] <= look_valid && wr.wr_valid && wr.wr_en &&
            (wr.wr.bank == look_bank) && (row_t'(wr.wr.row) == look_row) &&
            (wr.wr.way == WAY_IDX_W'(w));
      end
    end

    assign presented_hit[w] = wr.wr_valid && wr.wr_en && (wr.wr.bank == merge_bank) &&
        (row_t'(wr.wr.row) == merge_row) && (wr.wr.way == WAY_IDX_W'(w));
  end

  // Pool of write-back entries
  ldn_ctr_wb_pool #(
      .POOL_ENTRIES(POOL_ENTRIES),
      .ROW_W       (ROW_W),
      .WB_PORTS    (WB_PORTS)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_busy   (init_active),
      .accept      (resv.accept),
      .hold        (resv.hold),
      .wr_valid    (wr.wr_valid),
      .wr_en       (wr.wr_en),
      .wr_bank     (wr.wr.bank),
      .wr_row      (row_t'(wr.wr.row)),
      .wr_way      (wr.wr.way),
      .commit_valid(commit_valid),
      .commit_en   (commit_en),
      .commit_bank (commit_bank),
      .commit_row  (commit_row),
      .commit_way  (commit_way),
      .commit_data (commit_data),
      .look_valid  (look_valid),
      .look_bank   (look_bank),
      .look_row    (look_row),
      .fwd_hit     (fwd_hit),
      .fwd_data    (fwd_data),
      .wb_write    (wb_write),
      .wb_bank     (wb_bank),
      .wb_row      (wb_row),
      .wb_way      (wb_way),
      .wb_data     (wb_data)
  );

  // Banks of four way-wide macros
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned PORT = b & (WB_PORTS - 1);

    row_t     bank_addr;
    ctr_way_t bank_wdata;

    assign bank_read[b] = look_valid && (look_bank == bank_t'(b));
    assign bank_write[b] = wb_write[PORT] && (wb_bank[PORT] == bank_t'(b));
    assign bank_addr = init_active ? init_row : bank_read[b] ? look_row : wb_row[PORT];

    // Write the pool data as is, also during the initialization pass. The pool stages
    // nothing then, so its data is zero.
    assign bank_wdata = wb_data[PORT];

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      logic way_ce;
      logic way_we;

      assign way_we = init_active || (bank_write[b] && (wb_way[PORT] == WAY_IDX_W'(w)));
      assign way_ce = bank_read[b] || way_we;

      ldn_sram #(
          .DEPTH(ROWS),
          .WIDTH(CTR_WAY_W)
      ) u_way (
          .clk  (clk),
          .ce   (way_ce),
          .we   (way_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[b][w])
      );
    end
  end

  // Merge the row, newest write first
  assign sram_row = bank_rdata[merge_bank];

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (presented_hit[w]) begin
        merged_row[w] = wr.wr.data;
      end else if (committed_hit[w]) begin
        merged_row[w] = commit_data;
      end else if (settled_hit[w]) begin
        merged_row[w] = settled_data;
      end else if (fwd_hit[w]) begin
        merged_row[w] = fwd_data[w];
      end else begin
        merged_row[w] = sram_row[w];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.rd_data_valid <= 1'b0;
    end else begin
      rd.rd_data_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      rd.rd_data <= merged_row;
    end
  end

  // Walk the scrubber way, then bank, then row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_position <= '0;
    end else if (scrub.take) begin
      scrub_position <= scrub_position + 1'b1;
    end
  end

  assign scrub.way  = scrub_position[WAY_IDX_W-1:0];
  assign scrub.bank = scrub_position[WAY_IDX_W+:BANK_W];
  assign scrub.row  = ROW_W_MAX'(scrub_position[SCRUB_W-1-:ROW_W]);

endmodule
