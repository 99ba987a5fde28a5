// Record queue checker

module ldn_event_queue_checker #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned FREE_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              reserve,
    input logic              release_slot,
    input logic              write,
    input logic              read,
    input logic [       1:0] bank_write,
    input logic [       1:0] bank_read,
    input logic              pop,
    input logic              head_valid,
    input logic [FREE_W-1:0] free,
    input logic [FREE_W-1:0] stored
);

  `include "ldn_checks_off.svh"

  int unsigned reserved;

  // Reservations not yet turned into records or released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= 0;
    end else begin
      reserved <= reserved + 32'(reserve) - 32'(release_slot) - 32'(write);
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {reserve, release_slot, write, read, pop}
  ));
  a_slot_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
      (release_slot || write) |-> reserved != 0 || reserve);
  a_release_or_write :
  assert property (@(posedge clk) disable iff (checks_off) !(release_slot && write));

  // Never more records than the RAM holds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(stored) + int'(reserved) <= DEPTH && free <= FREE_W'(DEPTH));
  a_free_count :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(free) + int'(stored) + int'(reserved) == DEPTH);
  a_read_stored :
  assert property (@(posedge clk) disable iff (checks_off) read |-> stored != 0);

  // One access per bank, one bank per request
  a_bank_port :
  assert property (@(posedge clk) disable iff (checks_off) (bank_write & bank_read) == '0);
  a_bank_single :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      bank_write
  ) && $onehot0(
      bank_read
  ));
  a_bank_request :
  assert property (@(posedge clk) disable iff (checks_off)
      (bank_write != '0) == write && (bank_read != '0) == read);
  a_pop_head :
  assert property (@(posedge clk) disable iff (checks_off) pop |-> head_valid);

  c_nearly_full :
  cover property (@(posedge clk) disable iff (checks_off) int'(stored) >= DEPTH - 4);

endmodule

bind ldn_event_queue ldn_event_queue_checker #(
    .DEPTH (DEPTH),
    .FREE_W(FREE_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .reserve     (reserve),
    .release_slot(release_slot),
    .write       (write),
    .read        (read),
    .bank_write  (bank_write),
    .bank_read   (bank_read),
    .pop         (pop),
    .head_valid  (head_valid),
    .free        (free),
    .stored      (stored)
);
