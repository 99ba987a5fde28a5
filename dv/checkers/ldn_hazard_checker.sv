// Hazard unit checker

module ldn_hazard_checker
  import ldn_pkg::*;
#(
    parameter int unsigned PEND   = 4,
    parameter int unsigned WINDOW = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fe_valid,
    input op_e                  fe_op,
    input logic                 rd_valid,
    input logic                 rd_data_valid,
    input logic                 scrub_take,
    input logic                 me_uses,
    input op_e                  me_op,
    input logic [ NUM_WAYS-1:0] way_match,
    input logic [ NUM_WAYS-1:0] way_free,
    input logic                 hit,
    input logic                 has_way,
    input logic [WAY_IDX_W-1:0] way,
    input logic                 wr_en,
    input logic [     WINDOW:1] writer_en,
    input logic [     WINDOW:1] writer_entry,
    input logic                 out_uses,
    input op_e                  out_op,
    input logic                 out_bucket,
    input logic                 out_label_bit,
    input logic                 out_hit,
    input logic                 out_fresh,
    input logic [      BKT_W:0] curr_base,
    input logic [     PEND-1:0] curr_pend,
    input logic                 event_base,
    input logic [  COUNT_W-1:0] prev_base,
    input logic [     PEND-1:0] prev_pend,

    // Way expiries as the overlay picks them, and what they come from
    input logic [NUM_WAYS-1:0][WINDOW:1] youngest,
    input logic [WINDOW:1][EXPIRY_W+1:0] writer_expiry,
    input logic [NUM_WAYS-1:0][EXPIRY_W+1:0] row_expiry,
    input logic [NUM_WAYS-1:0][EXPIRY_W+1:0] way_expiry,
    input logic [EXPIRY_W-1:0] me_now,
    input logic out_has_way,
    input logic [EXPIRY_W-1:0] free_dc
);

  `include "ldn_checks_off.svh"

  logic request;
  logic control;
  logic [NUM_WAYS-1:0] below_way;
  logic out_request;
  logic out_bucket_request;
  logic out_own_label;
  logic out_zero;

  assign request = me_uses && (me_op == OP_REQUEST);
  assign control = me_uses && (me_op inside {OP_CTR_READ, OP_CTR_CLEAR});
  assign below_way = (NUM_WAYS'(1) << way) - NUM_WAYS'(1);
  assign out_request = out_uses && (out_op == OP_REQUEST);
  assign out_bucket_request = out_request && out_bucket;
  assign out_own_label = (curr_base[BKT_W] == out_label_bit);
  assign out_zero = (curr_base[BKT_W-1:0] == '0) && (curr_pend == '0) && !event_base;

  // Take each way from its youngest writer or the row, and the nearest expiry as defined
  logic [NUM_WAYS-1:0][EXPIRY_W+1:0] expected_expiry;
  logic [EXPIRY_W-1:0] least_left;

  always_comb begin
    logic [EXPIRY_W-1:0] left;
    least_left = '1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      expected_expiry[w] = row_expiry[w];
      for (int k = WINDOW; k >= 1; k--) begin
        if (youngest[w][k]) expected_expiry[w] = writer_expiry[k];
      end
      left = way_expiry[w][EXPIRY_W+1:2] - me_now;
      if (left < least_left) least_left = left;
    end
  end

  // Bank read contract
  a_row_returns :
  assert property (@(posedge clk) disable iff (checks_off) rd_valid |-> ##CTR_RD_LATENCY rd_data_valid);
  a_row_only_when_read :
  assert property (@(posedge clk) disable iff (checks_off) rd_data_valid |-> $past(
      rd_valid, CTR_RD_LATENCY
  ));
  a_take_on_scrub :
  assert property (@(posedge clk) disable iff (checks_off)
      scrub_take |-> fe_valid && (fe_op == OP_SCRUB));

  // A key holds at most one way of its row, after the overlay
  a_one_way_per_key :
  assert property (@(posedge clk) disable iff (checks_off) (request || control) |-> $onehot0(
      way_match
  ));

  // An expired way never matches and is always free, so a scrub of it changes no choice
  logic [NUM_WAYS-1:0] way_expired;

  always_comb begin
    logic [EXPIRY_W-1:0] overdue;
    for (int w = 0; w < NUM_WAYS; w++) begin
      overdue = me_now - expected_expiry[w][EXPIRY_W+1:2];
      way_expired[w] = !overdue[EXPIRY_W-1];
    end
  end

  a_expired_no_match :
  assert property (@(posedge clk) disable iff (checks_off)
      (request || control) |-> (way_match & way_expired) == '0);
  a_expired_free :
  assert property (@(posedge clk) disable iff (checks_off)
      request |-> (way_expired & ~way_free) == '0);

  // A hit takes its way, a miss the lowest free way, a full set none
  a_hit_way :
  assert property (@(posedge clk) disable iff (checks_off)
      (request || control) && hit |-> has_way == 1'b1 && way_match[way]);
  a_lowest_free :
  assert property (@(posedge clk) disable iff (checks_off)
      request && !hit && has_way |-> way_free[way] && ((way_free & below_way) == '0));
  a_full_set :
  assert property (@(posedge clk) disable iff (checks_off)
      request && !has_way |-> (way_free == '0) && (way_match == '0) && !wr_en);
  a_clear_on_hit :
  assert property (@(posedge clk) disable iff (checks_off)
      me_uses && (me_op == OP_CTR_CLEAR) && wr_en |-> hit);
  a_read_no_write :
  assert property (@(posedge clk) disable iff (checks_off)
      me_uses && (me_op == OP_CTR_READ) |-> !wr_en);

  // Every pending increment belongs to a slot ahead that writes an entry
  for (genvar d = 1; d <= PEND; d++) begin : g_pend
    a_curr_pend_writer :
    assert property (@(posedge clk) disable iff (checks_off)
        out_uses && curr_pend[d-1] |-> writer_en[d+1] && writer_entry[d+1]);
    a_prev_pend_writer :
    assert property (@(posedge clk) disable iff (checks_off)
        out_uses && prev_pend[d-1] |-> writer_en[d+1] && writer_entry[d+1]);
    c_curr_pend :
    cover property (@(posedge clk) disable iff (checks_off) out_uses && curr_pend[d-1]);
    c_prev_pend :
    cover property (@(posedge clk) disable iff (checks_off) out_uses && prev_pend[d-1]);
  end

  // A new way starts from zero in the slot's own window
  a_new_way_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      out_request && !out_hit |-> out_zero && out_own_label);

  // A bucket keeps no previous chain. With nothing pending, its base carries its own
  // label exactly when the state is of its own window or a fresh zero.
  a_bucket_no_prev :
  assert property (@(posedge clk) disable iff (checks_off)
      out_uses && out_bucket |-> (prev_pend == '0) && (prev_base == '0));
  a_bucket_own_window :
  assert property (@(posedge clk) disable iff (checks_off)
      out_bucket_request && out_fresh && (curr_pend == '0) |-> out_own_label);
  a_bucket_zero_own_label :
  assert property (@(posedge clk) disable iff (checks_off)
      out_bucket_request && !out_fresh && (curr_pend == '0) && out_own_label |-> out_zero);

  // The expiry select made a stage early agrees with the youngest writer
  a_way_expiry_source :
  assert property (@(posedge clk) disable iff (checks_off)
      request || control |-> way_expiry == expected_expiry);

  // A full set reports its nearest expiry, which is live
  a_full_nearest_expiry :
  assert property (@(posedge clk) disable iff (checks_off)
      out_request && !out_has_way |-> free_dc == $past(
      least_left
  ));
  a_full_expiry_live :
  assert property (@(posedge clk) disable iff (checks_off)
      out_request && !out_has_way |-> free_dc != '0 && free_dc <= (EXPIRY_W'(1) << (EXPIRY_W - 1)));

  c_full :
  cover property (@(posedge clk) disable iff (checks_off) request && !has_way);
  c_alloc :
  cover property (@(posedge clk) disable iff (checks_off) request && !hit && has_way);
  c_scrub_clear :
  cover property (@(posedge clk) disable iff (checks_off) me_uses && (me_op == OP_SCRUB) && wr_en);

  // A scrub clears only a way whose expiry has passed. A gate beat's way can run up to four
  // labels ahead of its policy's stored label while its pass runs, and the expiry keeps it.
  logic [EXPIRY_W-1:0] scrub_overdue;
  assign scrub_overdue = me_now - expected_expiry[way][EXPIRY_W+1:2];

  a_scrub_only_expired :
  assert property (@(posedge clk) disable iff (checks_off)
      me_uses && (me_op == OP_SCRUB) && wr_en |-> !scrub_overdue[EXPIRY_W-1]);
  c_scrub_keep :
  cover property (@(posedge clk) disable iff (checks_off)
      me_uses && (me_op == OP_SCRUB) && !wr_en && scrub_overdue[EXPIRY_W-1]);

endmodule

bind ldn_hazard ldn_hazard_checker #(
    .PEND  (PEND_OUT),
    .WINDOW(WINDOW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fe_valid(fe.valid),
    .fe_op(fe.slot.op),
    .rd_valid(rd.rd_valid),
    .rd_data_valid(rd.rd_data_valid),
    .scrub_take(scrub.take),
    .me_uses(me_uses),
    .me_op(me_op),
    .way_match(way_match),
    .way_free(way_free),
    .hit(hit),
    .has_way(has_way),
    .way(way),
    .wr_en(wr_en),
    .writer_en({
      writer_q[6].wr_en,
      writer_q[5].wr_en,
      writer_q[4].wr_en,
      writer_q[3].wr_en,
      writer_q[2].wr_en,
      writer_q[1].wr_en
    }),
    .writer_entry({
      writer_q[6].entry,
      writer_q[5].entry,
      writer_q[4].entry,
      writer_q[3].entry,
      writer_q[2].entry,
      writer_q[1].entry
    }),
    .out_uses(uses_q[KEY_HAZARD+1]),
    .out_op(key_q[KEY_HAZARD+1].op),
    .out_bucket(key_q[KEY_HAZARD+1].bucket),
    .out_label_bit(key_q[KEY_HAZARD+1].label[0]),
    .out_hit(hz.hit),
    .out_fresh(hz.fresh),
    .curr_base(hz.curr_base),
    .curr_pend(hz.curr_pend),
    .event_base(hz.event_base),
    .prev_base(hz.prev_base),
    .prev_pend(hz.prev_pend),
    .youngest(youngest),
    .writer_expiry(writer_expiry),
    .row_expiry({
      row_q[3].expiry,
      row_q[3].own_policy && row_q[3].label_same && !row_q[3].expired,
      row_q[3].own_policy && row_q[3].label_next && !row_q[3].expired,
      row_q[2].expiry,
      row_q[2].own_policy && row_q[2].label_same && !row_q[2].expired,
      row_q[2].own_policy && row_q[2].label_next && !row_q[2].expired,
      row_q[1].expiry,
      row_q[1].own_policy && row_q[1].label_same && !row_q[1].expired,
      row_q[1].own_policy && row_q[1].label_next && !row_q[1].expired,
      row_q[0].expiry,
      row_q[0].own_policy && row_q[0].label_same && !row_q[0].expired,
      row_q[0].own_policy && row_q[0].label_next && !row_q[0].expired
    }),
    .way_expiry(way_expiry),
    .me_now(key_q[KEY_HAZARD].now_coarse),
    .out_has_way(hz.has_way),
    .free_dc(hz.free_dc)
);
