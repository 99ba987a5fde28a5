// Classification table checker

module ldn_classify_checker
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register window
    input logic req_valid,
    input logic req_ready,
    input logic rsp_valid,

    // Stolen slot
    input logic steal_req,
    input logic steal_gnt,

    // Lookups and table ports
    input logic              lookup_valid,
    input logic              s2_valid,
    input logic              s3_valid,
    input logic              s4_valid,
    input logic              cmd_exec,
    input logic              init_busy,
    input ldn_pkg::profile_t profile,

    // Where a lookup found its profile
    input logic       stash_hit,
    input logic [1:0] way_hit,

    // TCAM writes and priority encoder
    input logic                        tcam_key_write,
    input logic                        tcam_profile_write,
    input logic [CLS_TCAM_ENTRIES-1:0] tcam_match,
    input logic                        tcam_hit,
    input logic [  CLS_TCAM_IDX_W-1:0] tcam_index,
    input logic                        tcam_s3_hit
);

  `include "ldn_checks_off.svh"

  int unsigned outstanding;
  logic        granted;

  // Count register accesses awaiting their response
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + ((req_valid && req_ready) ? 1 : 0) - (rsp_valid ? 1 : 0);
    end
  end

  // Remember a grant until the request drops
  always @(posedge clk) begin
    if (!rst_n) begin
      granted <= 1'b0;
    end else begin
      granted <= steal_req && (granted || steal_gnt);
    end
  end

  // Register window: one access at a time, one response each
  a_one_access :
  assert property (@(posedge clk) disable iff (checks_off) outstanding <= 1);
  a_rsp_owed :
  assert property (@(posedge clk) disable iff (checks_off) rsp_valid |-> outstanding == 1);
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (checks_off) rsp_valid |=> !rsp_valid);

  // Slot request held until its grant and through the response
  a_req_until_gnt :
  assert property (@(posedge clk) disable iff (checks_off)
      steal_req && !steal_gnt && !granted |=> steal_req);
  a_req_ends_at_rsp :
  assert property (@(posedge clk) disable iff (checks_off) $fell(steal_req) |-> $past(rsp_valid));
  a_no_req_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !steal_req);

  // Grants and lookups never meet the command's table cycle
  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (checks_off) steal_gnt |-> steal_req);
  a_slot_empty :
  assert property (@(posedge clk) disable iff (checks_off) steal_gnt |=> !lookup_valid);
  a_port_free :
  assert property (@(posedge clk) disable iff (checks_off) !(cmd_exec && s3_valid));
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !lookup_valid);
  a_no_cmd_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !cmd_exec);
  a_init_once :
  assert property (@(posedge clk) disable iff (checks_off) !init_busy |=> !init_busy);

  // The profile is known at stage 5
  a_profile_known :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      s4_valid
  ) |-> !$isunknown(
      profile
  ));

  // The answer moves only when a slot reaches stage 5
  a_answer_at_stage5 :
  assert property (@(posedge clk) disable iff (checks_off) $changed(profile) |-> $past(s4_valid));
  a_answer_delay :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> ##3 s4_valid);

  // TCAM value, mask and valid land with the stolen slot at stage 2, the profile at stage 3
  a_tcam_key_slot :
  assert property (@(posedge clk) disable iff (checks_off) tcam_key_write && !init_busy |-> $past(
      steal_gnt, 2
  ) && !s2_valid);
  a_tcam_profile_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      tcam_profile_write && !init_busy |-> $past(
      steal_gnt, 3
  ) && !s3_valid);
  a_tcam_key_write_once :
  assert property (@(posedge clk) disable iff (checks_off)
      tcam_key_write && !init_busy |-> ##1 tcam_profile_write);

  // The encoder picks the lowest matching entry, and exactly one at most
  logic [CLS_TCAM_ENTRIES-1:0] below_index;

  assign below_index = (CLS_TCAM_ENTRIES'(1) << tcam_index) - 1'b1;

  a_tcam_hit_any :
  assert property (@(posedge clk) disable iff (checks_off) tcam_hit == (|tcam_match));
  a_tcam_index_lowest :
  assert property (@(posedge clk) disable iff (checks_off)
      tcam_hit |-> tcam_match[tcam_index] && (tcam_match & below_index) == '0);
  a_tcam_index_zero :
  assert property (@(posedge clk) disable iff (checks_off) !tcam_hit |-> tcam_index == '0);

  c_tcam_overlap :
  cover property (@(posedge clk) disable iff (checks_off) tcam_hit && !$onehot(tcam_match));
  c_tcam_beside_key_write :
  cover property (@(posedge clk) disable iff (checks_off) tcam_key_write && !init_busy && $past(
      tcam_hit
  ));

  c_gnt_after_wait :
  cover property (@(posedge clk) disable iff (checks_off) steal_req && !steal_gnt ##1 steal_gnt);
  c_lookup_beside_cmd :
  cover property (@(posedge clk) disable iff (checks_off) cmd_exec && s4_valid);

  // Lookup outcomes at stage 4
  logic stash_hit_q;
  logic tcam_s3_hit_q;

  always_ff @(posedge clk) stash_hit_q <= stash_hit;
  always_ff @(posedge clk) tcam_s3_hit_q <= tcam_s3_hit;

  c_way0_hit :
  cover property (@(posedge clk) disable iff (checks_off) s4_valid && way_hit[0]);
  c_way1_hit :
  cover property (@(posedge clk) disable iff (checks_off) s4_valid && !way_hit[0] && way_hit[1]);
  c_stash_hit :
  cover property (@(posedge clk) disable iff (checks_off) s4_valid && way_hit == '0 && stash_hit_q);
  c_tcam_entry :
  cover property (@(posedge clk) disable iff (checks_off)
      s4_valid && way_hit == '0 && !stash_hit_q && tcam_s3_hit_q);
  c_default_entry :
  cover property (@(posedge clk) disable iff (checks_off)
      s4_valid && way_hit == '0 && !stash_hit_q && !tcam_s3_hit_q);

endmodule

bind ldn_classify ldn_classify_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_valid         (regs.req_valid),
    .req_ready         (regs.req_ready),
    .rsp_valid         (regs.rsp_valid),
    .steal_req         (steal.req),
    .steal_gnt         (steal.gnt),
    .lookup_valid      (cls.req_valid),
    .s2_valid          (s2_valid),
    .s3_valid          (s3_valid),
    .s4_valid          (s4_valid),
    .cmd_exec          (cmd_exec),
    .init_busy         (init_busy),
    .profile           (cls.profile),
    .stash_hit         (s3_stash_hit),
    .way_hit           (way_hit),
    .tcam_key_write    (u_tcam.key_write_en),
    .tcam_profile_write(u_tcam.profile_write_en),
    .tcam_match        (u_tcam.s2_match),
    .tcam_hit          (u_tcam.s2_hit),
    .tcam_index        (u_tcam.s2_index),
    .tcam_s3_hit       (s3_tcam_hit)
);
