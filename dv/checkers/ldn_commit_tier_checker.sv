// Commit loop checker, one tier

module ldn_commit_tier_checker
  import ldn_pkg::*;
#(
    parameter int unsigned HEAD_W = 28
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fe_valid,
    input logic                           wr_valid,
    input logic                           wr_en,
    input ctr_write_t                     wr,
    input logic                           active,
    input logic                           has_way,
    input logic                           hit,
    input logic                           fresh,
    input logic                           prev_pend,
    input logic        [      BANK_W-1:0] bank,
    input logic        [   ROW_W_MAX-1:0] row,
    input logic        [   WAY_IDX_W-1:0] way,
    input logic        [     COUNT_W-1:0] curr_sel,
    input logic                           event_sel,
    input logic        [     COUNT_W-1:0] prev_sel,
    input logic        [     COUNT_W-1:0] curr_new,
    input logic                           inc,
    input logic                           fits,
    input logic                           tier_ok,
    input logic                           forward,
    input logic                           use_b,
    input logic signed [      HEAD_W-1:0] head_a,
    input logic signed [      HEAD_W-1:0] head_b,
    input logic        [     COUNT_W-1:0] prev_a,
    input logic        [     COUNT_W-1:0] prev_b,
    input logic        [      COST_W-1:0] cost,
    input logic        [     EPOCH_W-1:0] label,
    input logic        [   KEY_TAG_W-1:0] key_tag,
    input logic        [POLICY_IDX_W-1:0] policy,

    // Bucket tiers
    input logic               bucket,
    input logic               allow,
    input logic               count_denied,
    input logic [COUNT_W-1:0] limit,
    input logic [COUNT_W-1:0] burst,
    input logic [    BKT_W:0] value_sel,
    input logic [    BKT_W:0] value_new,
    input logic               drained,
    input logic               cost_fits,
    input logic [  BKT_W-1:0] restart
);

  `include "ldn_checks_off.svh"

  localparam int unsigned WRITE_DELAY = STAGE_COMMIT + 1 - STAGE_TIER;
  localparam int unsigned ADDR_W = BANK_W + ROW_W_MAX + WAY_IDX_W;

  ctr_way_t                  shadow      [logic [ADDR_W-1:0]];
  logic        [ ADDR_W-1:0] commit_addr;
  logic        [ ADDR_W-1:0] write_addr;
  logic                      check_q;
  ctr_way_t                  youngest_q;
  logic        [COUNT_W-1:0] curr_sel_q;
  logic                      event_sel_q;
  logic        [COUNT_W-1:0] prev_sel_q;
  logic                      bucket_q;
  logic        [  BKT_W-1:0] level_sel_q;
  int unsigned               since_reset;
  logic                      settled;

  assign commit_addr = {bank, row, way};
  assign write_addr  = {wr.bank, wr.row, wr.way};

  // Shadow every way written, and compare a fresh hit with its youngest write
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      check_q <= 1'b0;
      since_reset <= 0;
    end else begin
      check_q <= 1'b0;
      if (active && hit && fresh) begin
        if (wr_valid && wr_en && (write_addr == commit_addr)) begin
          check_q <= 1'b1;
          youngest_q <= wr.data;
        end else if (shadow.exists(commit_addr)) begin
          check_q <= 1'b1;
          youngest_q <= shadow[commit_addr];
        end
      end
      curr_sel_q  <= curr_sel;
      event_sel_q <= event_sel;
      prev_sel_q  <= prev_sel;
      bucket_q    <= bucket;
      level_sel_q <= value_sel[BKT_W-1:0];
      if (wr_valid && wr_en) shadow[write_addr] = wr.data;
      if (since_reset < WRITE_DELAY) since_reset <= since_reset + 1;
    end
  end

  assign settled = (since_reset >= WRITE_DELAY);

  // Sum the counted costs of every key in its newest window, and forget a key
  // whose way is cleared. A key seen for the first time starts from the count
  // the commit forwarded, because a testbench may plant ways in its bank.
  localparam int unsigned KEY_W = BANK_W + ROW_W_MAX + KEY_TAG_W + POLICY_IDX_W;

  typedef struct packed {
    logic [EPOCH_W-1:0] label;
    logic [COUNT_W-1:0] sum;
  } window_sum_t;

  window_sum_t               sums          [logic [ KEY_W-1:0]];
  logic        [  KEY_W-1:0] key_at        [logic [ADDR_W-1:0]];
  logic        [  KEY_W-1:0] commit_key;
  logic        [  KEY_W-1:0] counted_key_q;
  logic                      counted_q;
  logic        [COUNT_W-1:0] counted_sum_q;

  assign commit_key = {bank, row, key_tag, policy};

  always @(posedge clk) begin
    logic [COUNT_W-1:0] base;
    logic [  COUNT_W:0] total;
    if (!rst_n) begin
      sums.delete();
      key_at.delete();
      counted_q <= 1'b0;
    end else begin
      if (wr_valid && wr_en && !wr.data.valid && key_at.exists(write_addr)) begin
        sums.delete(key_at[write_addr]);
        key_at.delete(write_addr);
      end
      if (counted_q && wr_valid && wr_en) begin
        key_at[write_addr] = counted_key_q;
      end
      counted_q <= 1'b0;
      if (active && has_way && !bucket) begin
        if (!sums.exists(commit_key)) begin
          base = curr_sel;
        end else begin
          base = (sums[commit_key].label == label) ? sums[commit_key].sum : '0;
        end
        total = (COUNT_W + 1)'(base) + (COUNT_W + 1)'(inc ? cost : '0);
        sums[commit_key] = '{label: label, sum: total[COUNT_W] ? COUNT_MAX : total[COUNT_W-1:0]};
        counted_q <= 1'b1;
        counted_key_q <= commit_key;
        counted_sum_q <= sums[commit_key].sum;
      end
    end
  end

  // Exactly one write strobe per slot, at a fixed stage
  a_one_write_per_slot :
  assert property (@(posedge clk) disable iff (checks_off || !settled) wr_valid == $past(
      fe_valid, WRITE_DELAY
  ));
  a_write_in_slot :
  assert property (@(posedge clk) disable iff (checks_off) wr_en |-> wr_valid);

  // Forwarded counts equal the youngest committed way. A bucket level spans both fields.
  a_forward_youngest :
  assert property (@(posedge clk) disable iff (checks_off)
      check_q && !bucket_q |-> curr_sel_q == youngest_q.entry.curr &&
          event_sel_q == youngest_q.event_sent && prev_sel_q == youngest_q.entry.prev);
  a_forward_youngest_bucket :
  assert property (@(posedge clk) disable iff (checks_off)
      check_q && bucket_q |-> level_sel_q == {
        youngest_q.entry.prev[BKT_W-COUNT_W-1:0], youngest_q.entry.curr
      } && event_sel_q == youngest_q.event_sent && youngest_q.entry.prev[COUNT_W-1:BKT_W-COUNT_W] == '0);

  // A key's current count equals the counted costs of its window, so no update is
  // lost or counted twice
  a_count_sums_costs :
  assert property (@(posedge clk) disable iff (checks_off)
      counted_q |-> wr_valid && wr_en && wr.data.entry.curr == counted_sum_q);

  // Commit decisions
  a_tier_compare :
  assert property (@(posedge clk) disable iff (checks_off) active && has_way |-> tier_ok == fits);
  a_inc_needs_way :
  assert property (@(posedge clk) disable iff (checks_off) inc |-> active && has_way);
  a_count_rises :
  assert property (@(posedge clk) disable iff (checks_off) inc && !bucket |-> curr_new >= curr_sel);
  a_count_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      active && !inc && !bucket |-> curr_new == curr_sel);

  // Bucket rules, with the window offset formed here from the label bits
  logic             counted;
  logic             prev_frame;
  logic [BKT_W-1:0] offset;
  logic [BKT_W-1:0] cost_level;

  assign counted = active && has_way && bucket;
  assign prev_frame = (value_sel[BKT_W] != label[0]);
  assign offset = prev_frame ? (BKT_W'(limit) << BKT_FRAC_W) : '0;
  assign cost_level = BKT_W'(cost) << BKT_FRAC_W;

  // Keep the level below limit + B. The drain stays below the limit inside a window, and an
  // update keeps or lowers the level or sets it to at most the drain plus B.
  a_bucket_level_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      counted |-> value_new[BKT_W-1:0] < ((BKT_W'(limit) + BKT_W'(burst)) << BKT_FRAC_W));
  a_bucket_label :
  assert property (@(posedge clk) disable iff (checks_off) counted |-> value_new[BKT_W] == label[0]);
  a_bucket_allow_within_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      counted && tier_ok |-> cost_fits && COUNT_W'(cost) <= burst);
  a_bucket_allowed_adds_cost :
  assert property (@(posedge clk) disable iff (checks_off)
      counted && allow && !drained |-> value_new[BKT_W-1:0] ==
          value_sel[BKT_W-1:0] + cost_level - offset);
  a_bucket_restart :
  assert property (@(posedge clk) disable iff (checks_off)
      counted && drained && (allow || count_denied) |-> value_new[BKT_W-1:0] == restart);
  a_bucket_denied_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      counted && !allow && !count_denied && !(drained && prev_frame) |->
          value_new[BKT_W-1:0] == value_sel[BKT_W-1:0] - offset);
  a_bucket_prev_event :
  assert property (@(posedge clk) disable iff (checks_off)
      active && bucket && prev_frame |-> !event_sel);
  a_bucket_write :
  assert property (@(posedge clk) disable iff (checks_off)
      counted |=> wr_en && wr.data.entry.curr == $past(
      value_new[COUNT_W-1:0]
  ) && wr.data.entry.prev == COUNT_W'($past(
      value_new[BKT_W-1:COUNT_W]
  )));
  a_candidates_ordered :
  assert property (@(posedge clk) disable iff (checks_off)
      active && prev_pend |-> head_b <= head_a && prev_b >= prev_a);

  c_forward :
  cover property (@(posedge clk) disable iff (checks_off) active && forward);
  c_use_b :
  cover property (@(posedge clk) disable iff (checks_off) active && use_b);
  c_fresh_hit :
  cover property (@(posedge clk) disable iff (checks_off) check_q);

endmodule

bind ldn_commit_tier ldn_commit_tier_checker #(
    .HEAD_W(HEAD_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fe_valid    (fe.valid),
    .wr_valid    (wr.wr_valid),
    .wr_en       (wr.wr_en),
    .wr          (wr.wr),
    .active      (active),
    .has_way     (hz_q[HZ_COMMIT].has_way),
    .hit         (hz_q[HZ_COMMIT].hit),
    .fresh       (hz_q[HZ_COMMIT].fresh),
    .prev_pend   (hz_q[HZ_COMMIT].prev_pend),
    .bank        (hz_q[HZ_COMMIT].bank),
    .row         (hz_q[HZ_COMMIT].row),
    .way         (hz_q[HZ_COMMIT].way),
    .curr_sel    (curr_sel),
    .event_sel   (event_sel),
    .prev_sel    (prev_sel),
    .curr_new    (curr_new),
    .inc         (inc),
    .fits        (fits),
    .tier_ok     (tier_ok),
    .forward     (forward_q),
    .use_b       (use_b),
    .head_a      (ip.head_a),
    .head_b      (ip.head_b),
    .prev_a      (ip.prev_a),
    .prev_b      (ip.prev_b),
    .cost        (tier_q[AT_COMMIT].cost),
    .label       (tier_q[AT_COMMIT].label),
    .key_tag     (tier_q[AT_COMMIT].key_tag),
    .policy      (tier_q[AT_COMMIT].policy),
    .bucket      (bucket),
    .allow       (allow),
    .count_denied(tier_q[AT_COMMIT].count_denied),
    .limit       (tier_q[AT_COMMIT].limit),
    .burst       (tier_q[AT_COMMIT].burst),
    .value_sel   (value_sel),
    .value_new   (value_new),
    .drained     (drained),
    .cost_fits   (ip.bkt_cost_fits),
    .restart     (ip.bkt_restart)
);
