// Counter write cover points

module ldn_ctr_cover
  import ldn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       wr_valid,
    input logic       wr_en,
    input ctr_write_t wr
);

  `include "ldn_checks_off.svh"

  localparam int unsigned ROW_KEY_W = BANK_W + ROW_W_MAX;
  localparam int unsigned ADDR_W = ROW_KEY_W + WAY_IDX_W;

  // Writes closer than the counter path's own depth came from slots in flight together.
  // The retry stages behind the commit do not count.
  localparam int unsigned IN_FLIGHT = STAGE_DECISION + 1;

  typedef struct {
    ctr_way_t        data;
    longint unsigned cycle;
  } shadow_t;

  shadow_t                         shadow           [logic [   ADDR_W-1:0]];
  longint unsigned                 row_written      [logic [ROW_KEY_W-1:0]];
  longint unsigned                 cycle;
  logic                            write;
  logic            [   ADDR_W-1:0] addr;
  logic            [ROW_KEY_W-1:0] row_key;

  // Events of the current write, against the way and row it replaces
  logic                            allocate;
  logic                            allocate_stale;
  logic                            allocate_expired;
  logic                            shared_row;
  logic                            roll_one;
  logic                            roll_stale;
  logic                            expired_match;
  logic                            straddle;
  logic                            key_hazard;
  logic                            row_hazard;

  assign write   = wr_valid && wr_en;
  assign row_key = {wr.bank, wr.row};
  assign addr    = {row_key, wr.way};

  always_comb begin
    ctr_way_t old;
    logic same_key;
    logic [EPOCH_W-1:0] step;
    logic recent;
    allocate = 1'b0;
    allocate_stale = 1'b0;
    allocate_expired = 1'b0;
    shared_row = 1'b0;
    roll_one = 1'b0;
    roll_stale = 1'b0;
    expired_match = 1'b0;
    straddle = 1'b0;
    key_hazard = 1'b0;
    row_hazard = 1'b0;
    if (write && wr.data.valid) begin
      old = shadow.exists(addr) ? shadow[addr].data : '0;
      recent = shadow.exists(addr) && (cycle - shadow[addr].cycle < IN_FLIGHT);
      same_key = old.valid && old.entry.key_tag == wr.data.entry.key_tag &&
          old.entry.policy == wr.data.entry.policy;
      step = wr.data.entry.epoch - old.entry.epoch;

      // Allocation of a free way, or of a live way that another key loses
      if (!same_key) begin
        allocate = 1'b1;
        if (old.valid && old.entry.policy == wr.data.entry.policy && step >= 2) begin
          allocate_stale = 1'b1;
        end else if (old.valid) begin
          allocate_expired = 1'b1;
        end
        for (int w = 0; w < NUM_WAYS; w++) begin
          logic [ADDR_W-1:0] other;
          other = {row_key, WAY_IDX_W'(w)};
          if (w != int'(wr.way) && shadow.exists(other) && shadow[other].data.valid) begin
            shared_row = 1'b1;
          end
        end
      end

      // Roll-forward of the way's own key
      if (same_key && step == 1) begin
        if (wr.data.entry.prev == old.entry.curr) begin
          roll_one = 1'b1;
          straddle = recent;
        end else if (old.entry.curr != '0 && wr.data.entry.prev == '0) begin
          expired_match = 1'b1;
        end
      end
      if (same_key && step >= 2) roll_stale = 1'b1;

      // Writes of requests still in flight together
      key_hazard = same_key && recent;
      row_hazard = !recent && row_written.exists(row_key) &&
          (cycle - row_written[row_key] < IN_FLIGHT);
    end
  end

  // Shadow every write, cleared by reset like the banks
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      row_written.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (write) begin
        shadow[addr] = '{data: wr.data, cycle: cycle};
        row_written[row_key] = cycle;
      end
    end
  end

  c_allocate :
  cover property (@(posedge clk) disable iff (checks_off) allocate);
  c_allocate_stale :
  cover property (@(posedge clk) disable iff (checks_off) allocate_stale);
  c_allocate_expired :
  cover property (@(posedge clk) disable iff (checks_off) allocate_expired);
  c_shared_row :
  cover property (@(posedge clk) disable iff (checks_off) shared_row);
  c_roll_one :
  cover property (@(posedge clk) disable iff (checks_off) roll_one);
  c_roll_stale :
  cover property (@(posedge clk) disable iff (checks_off) roll_stale);
  c_expired_match :
  cover property (@(posedge clk) disable iff (checks_off) expired_match);
  c_straddle :
  cover property (@(posedge clk) disable iff (checks_off) straddle);
  c_key_hazard :
  cover property (@(posedge clk) disable iff (checks_off) key_hazard);
  c_row_hazard :
  cover property (@(posedge clk) disable iff (checks_off) row_hazard);
  c_saturate :
  cover property (@(posedge clk) disable iff (checks_off)
      write && wr.data.valid && wr.data.entry.curr == COUNT_MAX);
  c_prev_nonzero :
  cover property (@(posedge clk) disable iff (checks_off)
      write && wr.data.valid && wr.data.entry.prev != '0);

endmodule

bind ldn_ctr_bank ldn_ctr_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr.wr_valid),
    .wr_en   (wr.wr_en),
    .wr      (wr.wr)
);
