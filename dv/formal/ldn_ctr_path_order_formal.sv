// Counter path latency and order proof

module ldn_ctr_path_order_formal
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    // Front end
    input logic                      fe_valid,
    input slot_t                     fe_slot,
    input tier_req_t [NUM_TIERS-1:0] fe_tier,

    // Banks and scrubbers
    input logic     [NUM_TIERS-1:0]                rd_data_valid,
    input ctr_row_t [NUM_TIERS-1:0]                rd_data,
    input logic     [NUM_TIERS-1:0][   BANK_W-1:0] scrub_bank,
    input logic     [NUM_TIERS-1:0][ROW_W_MAX-1:0] scrub_row,
    input logic     [NUM_TIERS-1:0][WAY_IDX_W-1:0] scrub_way
);

  // Cycles from the front end to the commit write and to the commit's verdict. The retry
  // unit's delay from the verdict to the decision beat is the proof ldn_retry_beat's;
  // nothing here observes the beat, so the retry logic drops out of this proof.
  localparam int unsigned WRITE_DELAY = STAGE_COMMIT + 1 - STAGE_TIER;
  localparam int unsigned DECISION_DELAY = STAGE_DECISION - STAGE_TIER;

  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) fe ();
  ldn_ctr_rd_if rd[NUM_TIERS] ();
  ldn_ctr_wr_if wr[NUM_TIERS] ();
  ldn_scrub_if scrub[NUM_TIERS] ();
  ldn_dec_if dec ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stats ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  assign fe.valid = fe_valid;
  assign fe.slot  = fe_slot;
  assign fe.tier  = fe_tier;

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier_in
    assign rd[t].rd_data_valid = rd_data_valid[t];
    assign rd[t].rd_data = rd_data[t];
    assign scrub[t].bank = scrub_bank[t];
    assign scrub[t].row = scrub_row[t];
    assign scrub[t].way = scrub_way[t];
  end

  ldn_ctr_path #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe     (fe),
      .rd     (rd),
      .wr     (wr),
      .scrub  (scrub),
      .dec    (dec),
      .records(records),
      .stats  (stats),
      .ctl_rsp(ctl_rsp)
  );

  logic                                     started = 1'b0;
  logic [DECISION_DELAY-1:0]                slot_q;
  logic [DECISION_DELAY-1:0]                request_q;
  logic [DECISION_DELAY-1:0][REQ_TAG_W-1:0] tag_q;
  logic [DECISION_DELAY-1:0]                counter_q;
  logic                                     request_in;
  logic                                     counter_in;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Delay every slot by the pipeline's own stages
  assign request_in = fe_valid && fe_slot.op == OP_REQUEST;
  assign counter_in = fe_valid && fe_slot.op inside {OP_CTR_READ, OP_CTR_CLEAR};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
      request_q <= '0;
      counter_q <= '0;
    end else begin
      slot_q <= {slot_q[DECISION_DELAY-2:0], fe_valid};
      request_q <= {request_q[DECISION_DELAY-2:0], request_in};
      counter_q <= {counter_q[DECISION_DELAY-2:0], counter_in};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[DECISION_DELAY-2:0], fe_slot.tag};
  end

  // Reach a decision behind one of every other kind of slot
  c_decision :
  cover property (@(posedge clk) started && rst_n && u_dut.verdict.valid &&
      slot_q[DECISION_DELAY-2] && !request_q[DECISION_DELAY-2]);

  // Every request leaves the commit as a verdict exactly DECISION_DELAY cycles later,
  // with its own tag, so verdicts leave in acceptance order
  a_verdict_latency :
  assert property (@(posedge clk) !started || !rst_n ||
      u_dut.verdict.valid == request_q[DECISION_DELAY-1]);
  a_verdict_order :
  assert property (@(posedge clk) !started || !rst_n || !u_dut.verdict.valid ||
      u_dut.verdict.beat.tag == tag_q[DECISION_DELAY-1]);

  // Every slot commits in every tier WRITE_DELAY cycles after it arrives
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_commit
    a_commit_latency :
    assert property (@(posedge clk) !started || !rst_n || wr[t].wr_valid == slot_q[WRITE_DELAY-1]);
  end

  // Every slot reaches the records, the statistics and the control results once
  a_slot_out :
  assert property (@(posedge clk) !started || !rst_n ||
      (records.slot == slot_q[DECISION_DELAY-1] && stats.valid == slot_q[DECISION_DELAY-1]));
  a_counter_result :
  assert property (@(posedge clk) !started || !rst_n ||
      ctl_rsp.ctr_valid == counter_q[DECISION_DELAY-1]);

endmodule
