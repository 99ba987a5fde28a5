// Scrubber position of one tier, taken by a scrub slot

interface ldn_scrub_if;
  import ldn_pkg::*;

  logic [   BANK_W-1:0] bank;
  logic [ROW_W_MAX-1:0] row;
  logic [WAY_IDX_W-1:0] way;
  logic                 take;

  modport bank_side(output bank, output row, output way, input take);
  modport path_side(input bank, input row, input way, output take);
endinterface
