// Counter bank checker

module ldn_ctr_bank_checker
  import ldn_pkg::*;
#(
    parameter int unsigned WB_PORTS = 2,
    parameter int unsigned ROW_W = 11
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   init_busy,
    input logic                                   rd_valid,
    input logic                                   rd_data_valid,
    input logic                                   wr_valid,
    input logic                                   accept,
    input logic                                   hold,
    input logic                                   look_valid,
    input logic       [   BANK_W-1:0]             look_bank,
    input logic       [NUM_BANKS-1:0]             bank_read,
    input logic       [NUM_BANKS-1:0]             bank_write,
    input logic       [ WB_PORTS-1:0]             wb_write,
    input logic       [ WB_PORTS-1:0][BANK_W-1:0] wb_bank,
    input ctr_way_t   [ WB_PORTS-1:0]             wb_data,
    input logic       [   BANK_W-1:0]             rd_bank,
    input logic       [ROW_W_MAX-1:0]             rd_row,
    input ctr_row_t                               rd_data,
    input logic                                   wr_en,
    input ctr_write_t                             wr
);

  `include "ldn_checks_off.svh"

  localparam int unsigned WAY_ADDR_W = BANK_W + ROW_W + WAY_IDX_W;

  ctr_way_t                                        written     [logic [WAY_ADDR_W-1:0]];
  logic     [CTR_RD_LATENCY-1:0]                   read_q;
  logic     [CTR_RD_LATENCY-1:0][BANK_W+ROW_W-1:0] read_addr_q;
  ctr_row_t                                        youngest;

  // Shadow every way write presented, over the zeros of the initialization pass
  always @(posedge clk) begin
    if (!rst_n) begin
      written.delete();
      read_q <= '0;
    end else begin
      if (wr_valid && wr_en) begin
        written[{wr.bank, wr.row[ROW_W-1:0], wr.way}] = wr.data;
      end
      read_q <= {read_q[CTR_RD_LATENCY-2:0], rd_valid};
    end
    read_addr_q <= {read_addr_q[CTR_RD_LATENCY-2:0], {rd_bank, rd_row[ROW_W-1:0]}};
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      youngest[w] = written.exists({read_addr_q[CTR_RD_LATENCY-1], WAY_IDX_W'(w)}) ?
          written[{read_addr_q[CTR_RD_LATENCY-1], WAY_IDX_W'(w)}] : '0;
    end
  end

  // A read returns every way as written up to two cycles after it was issued
  a_youngest :
  assert property (@(posedge clk) disable iff (checks_off)
      read_q[CTR_RD_LATENCY-1] |-> rd_data_valid && rd_data == youngest);

  // Control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {rd_data_valid, hold, init_busy}
  ));

  // Fixed read latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (checks_off) rd_valid |-> ##CTR_RD_LATENCY rd_data_valid);
  a_read_origin :
  assert property (@(posedge clk) disable iff (checks_off) rd_data_valid |-> $past(
      rd_valid, CTR_RD_LATENCY
  ));

  // Single-port banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_single_port :
    assert property (@(posedge clk) disable iff (checks_off) !(bank_read[b] && bank_write[b]));
  end

  // Write-back only to an idle bank
  for (genvar p = 0; p < WB_PORTS; p++) begin : g_port
    a_wb_idle_bank :
    assert property (@(posedge clk) disable iff (checks_off)
        wb_write[p] && look_valid |-> wb_bank[p] != look_bank);
    c_wb :
    cover property (@(posedge clk) disable iff (checks_off) wb_write[p]);
  end

  // Quiet during the initialization pass
  a_init_quiet :
  assert property (@(posedge clk) disable iff (checks_off)
      init_busy |-> !rd_valid && !wr_valid && !accept);
  a_init_hold :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> hold);
  a_init_zero :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> wb_data == '0);

  c_init_done :
  cover property (@(posedge clk) disable iff (checks_off) $fell(init_busy));
  c_all_writing :
  cover property (@(posedge clk) disable iff (checks_off) !init_busy && (wb_write == '1));

endmodule

bind ldn_ctr_bank ldn_ctr_bank_checker #(
    .WB_PORTS(WB_PORTS),
    .ROW_W   (ROW_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_busy    (init_busy),
    .rd_valid     (rd.rd_valid),
    .rd_data_valid(rd.rd_data_valid),
    .wr_valid     (wr.wr_valid),
    .accept       (resv.accept),
    .hold         (resv.hold),
    .look_valid   (look_valid),
    .look_bank    (look_bank),
    .bank_read    (bank_read),
    .bank_write   (bank_write),
    .wb_write     (wb_write),
    .wb_bank      (wb_bank),
    .wb_data      (wb_data),
    .rd_bank      (rd.rd_bank),
    .rd_row       (rd.rd_row),
    .rd_data      (rd.rd_data),
    .wr_en        (wr.wr_en),
    .wr           (wr.wr)
);
