// Event engine cover points

module ldn_event_cover
  import ldn_pkg::*;
#(
    parameter int unsigned RING_INDEX_W = 20,
    parameter int unsigned INDEX_W = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    awvalid,
    input logic                    awready,
    input logic                    bvalid,
    input logic                    bready,
    input logic                    issue,
    input logic                    drop,
    input logic                    draining,
    input logic [     INDEX_W-1:0] issued,
    input logic [RING_INDEX_W-1:0] ring_slot
);

  `include "ldn_checks_off.svh"

  // Count bursts still owed a response
  int owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 0;
    end else begin
      owed <= owed + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  c_record :
  cover property (@(posedge clk) disable iff (checks_off) issue);
  c_record_drop :
  cover property (@(posedge clk) disable iff (checks_off) drop);
  c_ring_wrap :
  cover property (@(posedge clk) disable iff (checks_off) issue && ring_slot == '0 && issued != '0);
  c_soft_reset_owed :
  cover property (@(posedge clk) disable iff (checks_off) $rose(draining) && owed > 0);

endmodule

bind ldn_event ldn_event_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .awvalid  (axi.awvalid),
    .awready  (axi.awready),
    .bvalid   (axi.bvalid),
    .bready   (axi.bready),
    .issue    (issue),
    .drop     (drop_now),
    .draining (u_regs.draining),
    .issued   (u_regs.issued),
    .ring_slot(u_regs.ring_slot)
);
