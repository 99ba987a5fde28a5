// Event engine checker

module ldn_event_checker
  import ldn_pkg::*;
#(
    parameter int unsigned SEQ_W = 10,
    parameter int unsigned MAX_OUTSTANDING = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic [           3:0] awid,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [           1:0] bresp,
    input logic [           3:0] bid,
    input logic [          31:0] issued,
    input logic [          31:0] prod_index,
    input logic                  load,
    input logic [     SEQ_W-1:0] load_seq,
    input logic                  issue,
    input logic                  drop_now,
    input logic                  draining,
    input logic                  finish_drain,
    input logic                  dma_idle,
    input logic                  resv_hold,
    input logic                  error
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;
  int unsigned             beat;
  int unsigned             aw_bursts;
  int unsigned             w_bursts;
  int unsigned             b_responses;
  logic        [SEQ_W-1:0] last_seq;
  logic                    seq_seen;
  logic        [SEQ_W-1:0] seq_step;
  logic        [     31:0] aw_since_clear;
  logic        [     31:0] w_since_clear;
  logic        [     31:0] b_since_clear;

  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;
  assign b_fire   = bvalid && bready;
  assign seq_step = load_seq - last_seq;

  // Count beats and bursts on each channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
      aw_bursts <= 0;
      w_bursts <= 0;
      b_responses <= 0;
      seq_seen <= 1'b0;
      last_seq <= '0;
    end else begin
      if (w_fire) begin
        beat <= wlast ? 0 : beat + 1;
      end
      aw_bursts <= aw_bursts + 32'(aw_fire);
      w_bursts <= w_bursts + 32'(w_fire && wlast);
      b_responses <= b_responses + 32'(b_fire);
      if (load) begin
        seq_seen <= 1'b1;
        last_seq <= load_seq;
      end
    end
  end

  // Channels hold still until taken
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awcache, awprot, awid}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, bready}));

  // Burst shape
  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wlast == (beat == RECORD_BEATS - 1));
  a_burst_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == AXI_LEN_W'(RECORD_BEATS - 1) && awsize == 3'd4 && awburst == 2'b01 &&
      awid == '0 && wstrb == '1);
  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> (int'(awaddr[11:0]) + (int'(awlen) + 1) * BEAT_BYTES) <= PAGE_BYTES);
  a_record_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[4:0] == '0);

  // Responses only for bursts that were sent, and only with ID 0
  a_b_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> b_responses < aw_bursts + 32'(aw_fire) && b_responses < w_bursts + 32'(w_fire && wlast));
  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> bid == '0);

  // Count bursts and responses since reset or the end of a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n || finish_drain) begin
      aw_since_clear <= '0;
      w_since_clear  <= '0;
      b_since_clear  <= '0;
    end else begin
      aw_since_clear <= aw_since_clear + 32'(aw_fire);
      w_since_clear  <= w_since_clear + 32'(w_fire && wlast);
      b_since_clear  <= b_since_clear + 32'(b_fire);
    end
  end

  // Each B response completes exactly one record, and only a written one
  a_prod_counts_b :
  assert property (@(posedge clk) disable iff (!rst_n) prod_index == b_since_clear);
  a_prod_behind_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_since_clear - prod_index <= MAX_OUTSTANDING &&
      w_since_clear - prod_index <= MAX_OUTSTANDING);

  // The producer index never passes the records issued
  a_prod_behind_issued :
  assert property (@(posedge clk) disable iff (!rst_n) issued - prod_index <= MAX_OUTSTANDING);

  // One decision per head, in slot order
  a_issue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && drop_now));
  a_merge_order :
  assert property (@(posedge clk) disable iff (!rst_n) load && seq_seen |-> !seq_step[SEQ_W-1]);

  // A soft reset never acknowledges with a burst outstanding
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(draining) |-> dma_idle);

  // Reset leaves the manager idle
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) resv_hold);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp[1]);
  c_drain_done :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(draining));
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_now && !error);
  c_aw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

endmodule

bind ldn_event ldn_event_checker #(
    .SEQ_W(SEQ_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .awaddr      (axi.awaddr),
    .awlen       (axi.awlen),
    .awsize      (axi.awsize),
    .awburst     (axi.awburst),
    .awcache     (axi.awcache),
    .awprot      (axi.awprot),
    .awid        (axi.awid),
    .wvalid      (axi.wvalid),
    .wready      (axi.wready),
    .wdata       (axi.wdata),
    .wstrb       (axi.wstrb),
    .wlast       (axi.wlast),
    .bvalid      (axi.bvalid),
    .bready      (axi.bready),
    .bresp       (axi.bresp),
    .bid         (axi.bid),
    .issued      (u_regs.issued),
    .prod_index  (u_regs.prod_index),
    .load        (load),
    .load_seq    (chosen.reserved[SEQ_W-1:0]),
    .issue       (issue),
    .drop_now    (drop_now),
    .draining    (u_regs.draining),
    .finish_drain(u_regs.finish_drain),
    .dma_idle    (dma_idle),
    .resv_hold   (resv.hold),
    .error       (error)
);
