// Counter bank read: row address in, merged row CTR_RD_LATENCY cycles later

interface ldn_ctr_rd_if;
  import ldn_pkg::*;

  logic                     rd_valid;
  logic     [   BANK_W-1:0] rd_bank;
  logic     [ROW_W_MAX-1:0] rd_row;
  logic                     rd_data_valid;
  ctr_row_t                 rd_data;

  modport requester(
      output rd_valid,
      output rd_bank,
      output rd_row,
      input rd_data_valid,
      input rd_data
  );
  modport bank(input rd_valid, input rd_bank, input rd_row, output rd_data_valid, output rd_data);
endinterface
