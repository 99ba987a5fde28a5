// Hazard result of one tier, and committed counts fed back to the hazard

interface ldn_hz_if;
  import ldn_pkg::*;

  localparam int unsigned PEND = 4;

  // Way and write, one stage after the hazard loop
  logic                 has_way;
  logic                 hit;
  logic                 fresh;
  logic [WAY_IDX_W-1:0] way;
  logic [   BANK_W-1:0] bank;
  logic [ROW_W_MAX-1:0] row;
  logic                 wr_en;
  logic                 wr_clear;
  logic [  EPOCH_W-1:0] epoch;

  // Counts as a final base plus the pending increments of slots ahead. A current count
  // carries the label low bit of the slot that wrote it above the bucket level U.
  logic [      BKT_W:0] curr_base;
  logic [     PEND-1:0] curr_pend;
  logic                 event_base;
  logic [  COUNT_W-1:0] prev_base;
  logic [     PEND-1:0] prev_pend;

  // Full set nearest expiry in coarse units, and live ways of the request's policy
  logic [ EXPIRY_W-1:0] free_dc;
  logic                 own_same;
  logic                 own_next;

  // Committed result of the slot just past the commit stage
  logic [      BKT_W:0] done_curr;
  logic                 done_event;
  logic [  COUNT_W-1:0] done_prev;

  modport hazard(
      output has_way,
      output hit,
      output fresh,
      output way,
      output bank,
      output row,
      output wr_en,
      output wr_clear,
      output epoch,
      output curr_base,
      output curr_pend,
      output event_base,
      output prev_base,
      output prev_pend,
      output free_dc,
      output own_same,
      output own_next,
      input done_curr,
      input done_event,
      input done_prev
  );
  modport interp(input prev_base, input prev_pend);
  modport commit(
      input has_way,
      input hit,
      input fresh,
      input way,
      input bank,
      input row,
      input wr_en,
      input wr_clear,
      input epoch,
      input curr_base,
      input curr_pend,
      input event_base,
      input prev_pend,
      input free_dc,
      input own_same,
      input own_next,
      output done_curr,
      output done_event,
      output done_prev
  );
endinterface
