// Top-level cover points

module ldn_top_cover
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    // Request and decision streams
    input logic                  s_req_tvalid,
    input logic                  s_req_tready,
    input logic                  m_dec_tvalid,
    input logic                  m_dec_tready,
    input logic [DEC_BEAT_W-1:0] m_dec_tdata,

    // Register port
    input logic       s_axil_awvalid,
    input logic       s_axil_awready,
    input logic       s_axil_wvalid,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,
    input logic [1:0] s_axil_rresp,

    // Host port
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,

    // Reasons to hold the request stream
    input logic                              enable,
    input logic                              init_done,
    input logic [$clog2(EGRESS_DEPTH+1)-1:0] credits,
    input logic                              pool_hold,
    input logic                              stats_hold,
    input logic                              event_hold,
    input logic                              stolen,
    input logic                              gate_busy,
    input logic                              policy_write,
    input logic                              egress_full,

    // Slots entering the counter path
    input logic                      fe_valid,
    input slot_t                     fe_slot,
    input tier_req_t [NUM_TIERS-1:0] fe_tier
);

  localparam int unsigned IN_FLIGHT = STAGE_DECISION - STAGE_TIER;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  dec_beat_t beat;
  logic      dec_fire;
  logic      held;

  assign beat     = m_dec_tdata;
  assign dec_fire = m_dec_tvalid && m_dec_tready;
  assign held     = s_req_tvalid && !s_req_tready;

  // Hold reasons. Holds of the owners are registered, so they show a cycle late, and every
  // owner also holds through initialization, which has its own point.
  logic running;

  assign running = init_done && enable;

  c_hold_credits :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && credits == '0);
  c_hold_pool :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && $past(pool_hold));
  c_hold_stats :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && $past(stats_hold));
  c_hold_events :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && $past(event_hold));
  c_hold_stolen :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && stolen);
  c_hold_init :
  cover property (@(posedge clk) disable iff (!rst_n) held && !init_done);
  c_hold_disable :
  cover property (@(posedge clk) disable iff (!rst_n) held && init_done && !enable);
  c_hold_gate :
  cover property (@(posedge clk) disable iff (!rst_n) held && running && gate_busy);

  // Sink back-pressure on a full egress queue
  c_egress_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_dec_tvalid && !m_dec_tready && egress_full);

  // Verdicts and flags as they leave
  c_allow :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && beat.verdict == VERDICT_ALLOW);
  c_mark :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && beat.verdict == VERDICT_MARK);
  c_deny :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && beat.verdict == VERDICT_DENY);
  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && beat.flags.late_ts);
  c_full_allow :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && beat.flags.table_full && beat.verdict == VERDICT_ALLOW);
  c_full_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && beat.flags.table_full && beat.verdict == VERDICT_MARK);
  c_full_deny :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && beat.flags.table_full && beat.verdict == VERDICT_DENY);
  c_soft_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && beat.verdict == VERDICT_MARK && !beat.flags.table_full && beat.remaining != '0);

  // Count the accepted AW and W beats of the register port
  int aw_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead <= 0;
    end else begin
      aw_ahead <= aw_ahead + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_wvalid && s_axil_wready);
    end
  end

  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_ahead > 0);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) aw_ahead < 0);

  // Keep the last two response codes of each direction
  logic [1:0] b_last [2];
  logic [1:0] r_last [2];
  logic [1:0] b_seen;
  logic [1:0] r_seen;
  logic       b_fire;
  logic       r_fire;

  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_seen <= '0;
      r_seen <= '0;
    end else begin
      if (b_fire) begin
        b_last[1] <= b_last[0];
        b_last[0] <= s_axil_bresp;
        b_seen    <= {b_seen[0], 1'b1};
      end
      if (r_fire) begin
        r_last[1] <= r_last[0];
        r_last[0] <= s_axil_rresp;
        r_seen    <= {r_seen[0], 1'b1};
      end
    end
  end

  c_b_decerr_between_okay :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && s_axil_bresp == RESP_OKAY && b_seen == 2'b11 && b_last[0] == RESP_DECERR &&
      b_last[1] == RESP_OKAY);
  c_r_decerr_between_okay :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && s_axil_rresp == RESP_OKAY && r_seen == 2'b11 && r_last[0] == RESP_DECERR &&
      r_last[1] == RESP_OKAY);

  // Host responses by code
  logic host_b_fire;

  assign host_b_fire = m_axi_bvalid && m_axi_bready;

  c_host_okay :
  cover property (@(posedge clk) disable iff (!rst_n) host_b_fire && m_axi_bresp == RESP_OKAY);
  c_host_exokay :
  cover property (@(posedge clk) disable iff (!rst_n) host_b_fire && m_axi_bresp == RESP_EXOKAY);
  c_host_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) host_b_fire && m_axi_bresp == RESP_SLVERR);
  c_host_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) host_b_fire && m_axi_bresp == RESP_DECERR);

  // Count host bursts still owed a response, to see a reset land among them
  int host_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_owed <= 0;
    end else begin
      host_owed <= host_owed + int'(m_axi_awvalid && m_axi_awready) - int'(host_b_fire);
    end
  end

  c_reset_host_owed :
  cover property (@(posedge clk) $fell(rst_n) && host_owed > 0);

  // Policy table write arriving during a time-gate pass
  c_policy_write_in_gate :
  cover property (@(posedge clk) disable iff (!rst_n) policy_write && gate_busy);

  // Front-end cases
  logic fe_request;
  logic any_tier;
  logic boundary;
  logic above_limit;

  assign fe_request = fe_valid && fe_slot.op == OP_REQUEST;

  always_comb begin
    any_tier = 1'b0;
    boundary = 1'b0;
    above_limit = 1'b0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      if (fe_tier[t].en) begin
        any_tier = 1'b1;
        if (fe_tier[t].elapsed == '0) boundary = 1'b1;
        if (32'(fe_slot.cost) > 32'(fe_tier[t].pol.cfg.limit)) above_limit = 1'b1;
      end
    end
  end

  // Remember the requests that a count_denied tier takes part in, by tag
  bit   counted_when_denied[logic [REQ_TAG_W-1:0]];
  logic count_denied_tier;

  always_comb begin
    count_denied_tier = 1'b0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      if (fe_tier[t].en && fe_tier[t].pol.cfg.count_denied) count_denied_tier = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      counted_when_denied.delete();
    end else begin
      if (dec_fire) counted_when_denied.delete(beat.tag);
      if (fe_request && count_denied_tier) counted_when_denied[fe_slot.tag] = 1'b1;
    end
  end

  c_count_denied :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && beat.verdict == VERDICT_DENY && counted_when_denied.exists(
      beat.tag
  ));

  c_no_tier :
  cover property (@(posedge clk) disable iff (!rst_n) fe_request && !any_tier);
  c_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) fe_request && boundary);
  c_cost_above_limit :
  cover property (@(posedge clk) disable iff (!rst_n) fe_request && above_limit);

  // Requests of the last IN_FLIGHT slots, by their tier-0 key, still short of the commit's outputs
  typedef struct packed {
    logic                    valid;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W_MAX-1:0]    row;
    logic [KEY_TAG_W-1:0]    key_tag;
    logic [POLICY_IDX_W-1:0] policy;
    logic [EPOCH_W-1:0]      label;
  } flight_t;

  flight_t flight [IN_FLIGHT];
  flight_t entering;
  logic    same_key_ahead;
  logic    other_window_ahead;

  assign entering = '{
          valid: fe_request && fe_tier[0].en,
          bank: fe_tier[0].bank,
          row: fe_tier[0].row,
          key_tag: fe_tier[0].key_tag,
          policy: fe_tier[0].policy,
          label: fe_tier[0].label
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IN_FLIGHT; i++) flight[i].valid <= 1'b0;
    end else begin
      flight[0] <= entering;
      for (int i = 1; i < IN_FLIGHT; i++) flight[i] <= flight[i-1];
    end
  end

  always_comb begin
    same_key_ahead = 1'b0;
    other_window_ahead = 1'b0;
    for (int i = 0; i < IN_FLIGHT; i++) begin
      if (flight[i].valid && flight[i].bank == fe_tier[0].bank && flight[i].row == fe_tier[0].row &&
          flight[i].key_tag == fe_tier[0].key_tag && flight[i].policy == fe_tier[0].policy) begin
        same_key_ahead = 1'b1;
        if (flight[i].label != fe_tier[0].label) other_window_ahead = 1'b1;
      end
    end
  end

  c_counter_key_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      fe_valid && (fe_slot.op inside {OP_CTR_READ, OP_CTR_CLEAR}) && fe_tier[0].en &&
      same_key_ahead);
  c_hot_key_crosses_window :
  cover property (@(posedge clk) disable iff (!rst_n) entering.valid && other_window_ahead);

endmodule

bind ldn_top ldn_top_cover #(
    .NUM_TIERS(NUM_TIERS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_tvalid(s_req_tvalid),
    .s_req_tready(s_req_tready),
    .m_dec_tvalid(m_dec_tvalid),
    .m_dec_tready(m_dec_tready),
    .m_dec_tdata(m_dec_tdata),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rresp(s_axil_rresp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp),
    .enable(enable),
    .init_done(init_done),
    .credits(u_ingress.u_slot.credits),
    .pool_hold(|bank_hold),
    .stats_hold(stats_resv.hold),
    .event_hold(event_resv.hold),
    .stolen(u_ingress.ctl_slot || u_ingress.scrub_slot || classify_steal.gnt || policy_steal.gnt),
    .gate_busy(time_base.gate_busy),
    .policy_write    (policy_regs.req_valid && policy_regs.req_write &&
                      policy_regs.req_addr == ldn_policy_pkg::REG_CMD &&
                      !policy_regs.req_wdata[ldn_policy_pkg::CMD_READ_BIT]),
    .egress_full(dec_full),
    .fe_valid(front.valid),
    .fe_slot(front.slot),
    .fe_tier(front.tier)
);
