// Event engine checker

module ldn_event_checker
  import ldn_pkg::*;
#(
    parameter int unsigned SEQ_W = 10,
    parameter int unsigned MAX_OUTSTANDING = 32,
    parameter int unsigned BURST_RECORDS = 8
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

  `include "ldn_checks_off.svh"

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned MAX_BEATS = BURST_RECORDS * RECORD_BEATS;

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
  int unsigned             aw_beats    [$];
  int unsigned             w_beats     [$];
  int unsigned             aw_records  [$];
  int unsigned             answered;
  logic                    failed;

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
  assert property (@(posedge clk) disable iff (checks_off) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awcache, awprot, awid}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (checks_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({awvalid, wvalid, bready}));

  // Burst shape: whole records, at most 16 beats, WLAST where AWLEN puts it
  a_burst_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      awvalid |-> awlen[0] && awlen < AXI_LEN_W'(MAX_BEATS) && awsize == 3'd4 &&
      awburst == 2'b01 && awid == '0);
  a_wstrb :
  assert property (@(posedge clk) disable iff (checks_off) wvalid |-> wstrb == '1);
  a_wlast_bound :
  assert property (@(posedge clk) disable iff (checks_off) wvalid |-> wlast || beat < MAX_BEATS - 1);

  // Pair AW lengths with W bursts in order, since W may lead AW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beats.delete();
    end else begin
      if (aw_fire) begin
        aw_beats.push_back(int'(awlen) + 1);
      end
      if (w_fire && wlast) begin
        w_beats.push_back(beat + 1);
      end
      if (aw_beats.size() != 0 && w_beats.size() != 0) begin
        a_wlast_matches_awlen :
        assert (aw_beats[0] == w_beats[0])
        else $error("W burst of %0d beats for AWLEN %0d", w_beats[0], aw_beats[0] - 1);
        void'(aw_beats.pop_front());
        void'(w_beats.pop_front());
      end
    end
  end
  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (checks_off)
      awvalid |-> (int'(awaddr[11:0]) + (int'(awlen) + 1) * BEAT_BYTES) <= PAGE_BYTES);
  a_record_aligned :
  assert property (@(posedge clk) disable iff (checks_off) awvalid |-> awaddr[4:0] == '0);

  // Responses only for bursts that were sent, and only with ID 0
  a_b_after_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      b_fire |-> b_responses < aw_bursts + 32'(aw_fire) && b_responses < w_bursts + 32'(w_fire && wlast));
  a_bid :
  assert property (@(posedge clk) disable iff (checks_off) b_fire |-> bid == '0);

  // Count the records of every burst answered OKAY before the first error
  always_ff @(posedge clk) begin
    int unsigned records;
    if (!rst_n || finish_drain) begin
      aw_records.delete();
      answered <= 0;
      failed   <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_records.push_back((int'(awlen) + 1) / RECORD_BEATS);
      end
      if (b_fire && aw_records.size() != 0) begin
        records = aw_records.pop_front();
        if (bresp[1]) begin
          failed <= 1'b1;
        end else if (!failed) begin
          answered <= answered + records;
        end
      end
    end
  end

  // A record completes only with the last B response of its burst
  a_prod_counts_answered :
  assert property (@(posedge clk) disable iff (checks_off) prod_index == 32'(answered));
  a_prod_moves_on_b :
  assert property (@(posedge clk) disable iff (checks_off) prod_index != $past(
      prod_index
  ) |-> $past(
      b_fire
  ) || $past(
      finish_drain
  ));

  // The producer index never passes the records issued
  a_prod_behind_issued :
  assert property (@(posedge clk) disable iff (checks_off)
      issued - prod_index <= MAX_OUTSTANDING * BURST_RECORDS);

  // One decision per head, in slot order
  a_issue_or_drop :
  assert property (@(posedge clk) disable iff (checks_off) !(issue && drop_now));
  a_merge_order :
  assert property (@(posedge clk) disable iff (checks_off) load && seq_seen |-> !seq_step[SEQ_W-1]);

  // A soft reset never acknowledges with a burst outstanding
  a_drain :
  assert property (@(posedge clk) disable iff (checks_off) $fell(draining) |-> dma_idle);

  // Reset leaves the manager idle
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready);

  c_hold :
  cover property (@(posedge clk) disable iff (checks_off) resv_hold);
  c_error :
  cover property (@(posedge clk) disable iff (checks_off) b_fire && bresp[1]);
  c_drain_done :
  cover property (@(posedge clk) disable iff (checks_off) $fell(draining));
  c_drop :
  cover property (@(posedge clk) disable iff (checks_off) drop_now && !error);
  c_aw_wait :
  cover property (@(posedge clk) disable iff (checks_off) awvalid && !awready);
  c_lone_record :
  cover property (@(posedge clk) disable iff (checks_off) aw_fire && awlen == 8'd1);
  c_full_burst :
  cover property (@(posedge clk) disable iff (checks_off) aw_fire && awlen == 8'(MAX_BEATS - 1));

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
