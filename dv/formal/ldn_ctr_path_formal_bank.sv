// Counter bank model for the counter path proofs

// A read issued in cycle r returns the row with every write presented up to cycle r + 2, as
// proved for the counter bank, and the initialization pass leaves every way zero.
module ldn_ctr_path_formal_bank
  import ldn_pkg::*;
#(
    parameter int unsigned TABLE_ROWS = 2
) (
    input logic              clk,
    input logic              rst_n,
          ldn_ctr_rd_if.bank rd,
          ldn_ctr_wr_if.bank wr
);

  ctr_row_t                      table_rows [TABLE_ROWS];
  logic     [CTR_RD_LATENCY-1:0] read_q;
  logic     [CTR_RD_LATENCY-1:0] read_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < TABLE_ROWS; r++) begin
        table_rows[r] <= '0;
      end
      read_q <= '0;
    end else begin
      if (wr.wr_valid && wr.wr_en) begin
        table_rows[wr.wr.row[0]][wr.wr.way] <= wr.wr.data;
      end
      read_q <= {read_q[CTR_RD_LATENCY-2:0], rd.rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    read_row_q <= {read_row_q[CTR_RD_LATENCY-2:0], rd.rd_row[0]};
  end

  assign rd.rd_data_valid = read_q[CTR_RD_LATENCY-1];
  assign rd.rd_data = table_rows[read_row_q[CTR_RD_LATENCY-1]];

endmodule
