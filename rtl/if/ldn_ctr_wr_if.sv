// Counter bank commit port: one per slot, at most one way written

interface ldn_ctr_wr_if;
  import ldn_pkg::*;

  logic       wr_valid;
  logic       wr_en;
  ctr_write_t wr;

  modport committer(output wr_valid, output wr_en, output wr);
  modport bank(input wr_valid, input wr_en, input wr);
endinterface
