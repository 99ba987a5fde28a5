// Policy table and time base

module ldn_policy
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    ldn_pol_if.policy      lookup,
    ldn_time_if.policy     time_base,
    ldn_reg_if.target      regs,
    ldn_steal_if.requester steal,

    output logic init_busy
);

  // Initialization pass
  logic            [ POLICY_IDX_W-1:0]                    init_index;

  // Static field writes
  logic                                                   static_we;
  logic            [ POLICY_IDX_W-1:0]                    static_addr;
  policy_t                                                static_wdata;

  // Anchor writes, merged from the three writers
  logic            [ANCHOR_COPIES-1:0]                    anchor_we;
  logic            [ ANCHOR_ROW_W-1:0]                    anchor_row;
  anchor_row_t                                            anchor_wdata;
  logic            [ANCHOR_COPIES-1:0]                    sweep_anchor_we;
  logic            [ ANCHOR_ROW_W-1:0]                    sweep_anchor_row;
  anchor_row_t                                            sweep_anchor_wdata;
  logic            [ANCHOR_COPIES-1:0]                    cmd_anchor_we;
  logic            [ ANCHOR_ROW_W-1:0]                    cmd_anchor_row;
  anchor_row_t                                            cmd_anchor_wdata;

  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    NUM_TIERS-1:0][ANCHOR_COPIES-1:0] anchor_read;
  logic                                                   visit;
  logic            [ ANCHOR_ROW_W-1:0]                    visit_row;
  logic                                                   gate_running;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweeper table access
  logic                                                   ext_read;
  logic                                                   ext_write;
  logic            [ ANCHOR_ROW_W-1:0]                    ext_row;
  sweep_row_t                                             ext_wdata;
  sweep_row_t                                             table_rdata;
  logic                                                   cmd_table_read;
  logic                                                   cmd_table_write;
  logic            [ ANCHOR_ROW_W-1:0]                    cmd_table_row;
  sweep_row_t                                             cmd_table_wdata;

  // Command side
  logic                                                   cmd_static_we;
  logic            [ POLICY_IDX_W-1:0]                    cmd_static_addr;
  policy_t                                                cmd_static_wdata;
  logic                                                   pause_req;
  logic                                                   paused;
  logic                                                   reg_read;
  logic            [ POLICY_IDX_W-1:0]                    reg_policy;
  policy_cfg_t                                            reg_cfg;
  logic            [      RECIP_W-1:0]                    reg_recip;
  anchor_t                                                reg_anchor;

  // Restart fields table
  logic                                                   restart_read;
  logic                                                   restart_ce;
  logic            [ POLICY_IDX_W-1:0]                    restart_addr;
  restart_fields_t                                        restart_wdata;
  restart_fields_t                                        restart_rdata;

  // Write every table once after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == '1) begin
        init_busy <= 1'b0;
      end
    end
  end

  // Merge static writers
  assign static_we = init_busy || cmd_static_we;
  assign static_addr = init_busy ? init_index : cmd_static_addr;
  assign static_wdata = init_busy ? INIT_POLICY : cmd_static_wdata;

  // Keep the restart fields with every static write. A command reads them only after
  // initialization and before its own static write, so the port is never shared.
  assign restart_ce = static_we || restart_read;
  assign restart_addr = static_we ? static_addr : cmd_static_addr;
  assign restart_wdata = '{
          ptype: static_wdata.cfg.ptype,
          burst: static_wdata.cfg.burst,
          limit: static_wdata.cfg.limit
      };

  ldn_sram #(
      .DEPTH(NUM_POLICIES),
      .WIDTH($bits(restart_fields_t))
  ) u_restart_fields (
      .clk  (clk),
      .ce   (restart_ce),
      .we   (static_we),
      .addr (restart_addr),
      .wdata(restart_wdata),
      .rdata(restart_rdata)
  );

  // Merge anchor writers. They never overlap, because a command writes only while the
  // sweeper is paused.
  always_comb begin
    if (init_busy) begin
      anchor_we = '1;
      anchor_row = init_index[ANCHOR_ROW_W-1:0];
      anchor_wdata = '0;
    end else if (cmd_anchor_we != '0) begin
      anchor_we = cmd_anchor_we;
      anchor_row = cmd_anchor_row;
      anchor_wdata = cmd_anchor_wdata;
    end else begin
      anchor_we = sweep_anchor_we;
      anchor_row = sweep_anchor_row;
      anchor_wdata = sweep_anchor_wdata;
    end
  end

  // Merge sweeper table access
  assign ext_read  = !init_busy && cmd_table_read;
  assign ext_write = init_busy || cmd_table_write;
  assign ext_row   = init_busy ? init_index[ANCHOR_ROW_W-1:0] : cmd_table_row;
  assign ext_wdata = init_busy ? {INIT_SWEEP_ENTRY, INIT_SWEEP_ENTRY} : cmd_table_wdata;

  ldn_policy_lookup #(
      .NUM_TIERS(NUM_TIERS)
  ) u_lookup (
      .clk         (clk),
      .lookup      (lookup),
      .static_we   (static_we),
      .static_addr (static_addr),
      .static_wdata(static_wdata),
      .anchor_we   (anchor_we),
      .anchor_row  (anchor_row),
      .anchor_wdata(anchor_wdata),
      .reg_read    (reg_read),
      .reg_policy  (reg_policy),
      .reg_cfg     (reg_cfg),
      .reg_recip   (reg_recip),
      .reg_anchor  (reg_anchor),
      .anchor_read (anchor_read)
  );

  ldn_policy_sweeper u_sweeper (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (!init_busy),
      .time_base   (time_base),
      .pause_req   (pause_req),
      .paused      (paused),
      .ext_read    (ext_read),
      .ext_write   (ext_write),
      .ext_row     (ext_row),
      .ext_wdata   (ext_wdata),
      .table_rdata (table_rdata),
      .anchor_we   (sweep_anchor_we),
      .anchor_row  (sweep_anchor_row),
      .anchor_wdata(sweep_anchor_wdata),
      .visit       (visit),
      .visit_row   (visit_row),
      .gate_running(gate_running)
  );

  ldn_policy_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .steal        (steal),
      .init_busy    (init_busy),
      .gate_busy    (time_base.gate_busy),
      .now          (time_base.now),
      .pause_req    (pause_req),
      .paused       (paused),
      .table_read   (cmd_table_read),
      .table_write  (cmd_table_write),
      .table_row    (cmd_table_row),
      .table_wdata  (cmd_table_wdata),
      .table_rdata  (table_rdata),
      .restart_read (restart_read),
      .restart_rdata(restart_rdata),
      .static_we    (cmd_static_we),
      .static_addr  (cmd_static_addr),
      .static_wdata (cmd_static_wdata),
      .anchor_we    (cmd_anchor_we),
      .anchor_row   (cmd_anchor_row),
      .anchor_wdata (cmd_anchor_wdata),
      .reg_read     (reg_read),
      .reg_policy   (reg_policy),
      .reg_cfg      (reg_cfg),
      .reg_recip    (reg_recip),
      .reg_anchor   (reg_anchor)
  );

endmodule
