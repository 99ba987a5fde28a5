// Policy registers and table commands

module ldn_policy_regs
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldn_reg_if.target      regs,
    ldn_steal_if.requester steal,

    input logic            init_busy,
    input logic            gate_busy,
    input logic [TS_W-1:0] now,

    // Sweeper pause and table access
    output logic                          pause_req,
    input  logic                          paused,
    output logic                          table_read,
    output logic                          table_write,
    output logic       [ANCHOR_ROW_W-1:0] table_row,
    output sweep_row_t                    table_wdata,
    input  sweep_row_t                    table_rdata,

    // Restart fields of the commanded policy, read with its sweeper row
    output logic            restart_read,
    input  restart_fields_t restart_rdata,

    // Writes in the stolen slot
    output logic                            static_we,
    output logic        [ POLICY_IDX_W-1:0] static_addr,
    output policy_t                         static_wdata,
    output logic        [ANCHOR_COPIES-1:0] anchor_we,
    output logic        [ ANCHOR_ROW_W-1:0] anchor_row,
    output anchor_row_t                     anchor_wdata,

    // Register read of tier 0 in the stolen slot
    output logic                           reg_read,
    output logic        [POLICY_IDX_W-1:0] reg_policy,
    input  policy_cfg_t                    reg_cfg,
    input  logic        [     RECIP_W-1:0] reg_recip,
    input  anchor_t                        reg_anchor
);

  localparam int unsigned HALF_W = TS_W / 2;
  localparam int unsigned APPLY_W = 3;

  // Cycles after the grant, at which the slot reaches the lookup stage
  localparam logic [APPLY_W-1:0] APPLY_SAMPLE_NOW = APPLY_W'(3);
  localparam logic [APPLY_W-1:0] APPLY_LABEL = APPLY_W'(4);
  localparam logic [APPLY_W-1:0] APPLY_WRITE = APPLY_W'(STAGE_POLICY_LOOKUP);
  localparam logic [APPLY_W-1:0] APPLY_SECOND_COPY = APPLY_W'(STAGE_POLICY_LOOKUP + 1);
  localparam logic [APPLY_W-1:0] APPLY_CAPTURE = APPLY_W'(STAGE_POLICY_LOOKUP + 2);

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_RESPOND,
    CMD_WAIT_INIT,
    CMD_CHECK,
    CMD_DIVIDE,
    CMD_PAUSE,
    CMD_ROW_READ,
    CMD_ROW_CAPTURE,
    CMD_ROW_SUM_LO,
    CMD_ROW_SUM_HI,
    CMD_STEAL,
    CMD_APPLY
  } cmd_state_e;

  cmd_state_e                         state;

  // Staging and read-only registers
  logic            [     COUNT_W-1:0] limit_q;
  logic            [     COUNT_W-1:0] soft_q;
  logic            [    WINDOW_W-1:0] window_q;
  action_e                            action_q;
  logic                               denied_q;
  ptype_e                             ptype_q;
  logic            [     COUNT_W-1:0] burst_q;
  logic            [     RECIP_W-1:0] recip_q;
  logic            [     EPOCH_W-1:0] label_q;
  logic            [        TS_W-1:0] start_q;

  // Command in progress
  logic                               cmd_read;
  logic            [POLICY_IDX_W-1:0] cmd_policy;
  logic                               rsp_error_q;
  logic            [  CSR_DATA_W-1:0] rsp_rdata_q;
  logic            [     APPLY_W-1:0] apply_count;
  logic            [     RECIP_W-1:0] new_recip;
  logic            [NORM_SHIFT_W-1:0] new_shift;
  logic            [      RATE_W-1:0] new_rate;
  logic            [RATE_SHIFT_W-1:0] new_rate_shift;
  logic            [DRAIN_RATE_W-1:0] new_drain_rate;
  sweep_row_t                         old_row;
  sweep_entry_t                       old_entry;
  restart_fields_t                    old_fields;
  logic                               bucket;
  logic                               restart;
  logic            [        HALF_W:0] next_lo;
  logic            [        TS_W-1:0] next_start;
  logic            [        TS_W-1:0] restart_start;
  logic            [     EPOCH_W-1:0] restart_label;
  sweep_row_t                         new_row;

  // Register access decode
  logic                               accept;
  logic            [  CSR_DATA_W-1:0] byte_mask;
  logic            [  CSR_DATA_W-1:0] read_data;
  logic                               read_hit;
  logic                               write_hit;

  // Divider
  logic                               divide_start;
  logic                               divide_done;
  logic            [     RECIP_W-1:0] divide_recip;
  logic            [NORM_SHIFT_W-1:0] divide_shift;
  logic            [      RATE_W-1:0] divide_rate;
  logic            [RATE_SHIFT_W-1:0] divide_rate_shift;
  logic            [DRAIN_RATE_W-1:0] divide_drain_rate;
  logic                               window_in_range;
  logic                               type_valid;
  logic                               burst_valid;
  logic                               fields_valid;

  ldn_policy_divider u_divider (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (divide_start),
      .window    (window_q),
      .limit     (limit_q),
      .ptype     (ptype_q),
      .done      (divide_done),
      .recip     (divide_recip),
      .norm_shift(divide_shift),
      .rate      (divide_rate),
      .rate_shift(divide_rate_shift),
      .drain_rate(divide_drain_rate)
  );

  assign accept = regs.req_valid && regs.req_ready;
  assign regs.req_ready = (state == CMD_IDLE);
  assign regs.rsp_valid = (state == CMD_RESPOND);
  assign regs.rsp_rdata = rsp_rdata_q;
  assign regs.rsp_error = rsp_error_q;

  for (genvar b = 0; b < CSR_STRB_W; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{regs.req_wstrb[b]}};
  end

  // Merge the written bytes into a register
  function automatic logic [CSR_DATA_W-1:0] merge(input logic [CSR_DATA_W-1:0] current,
                                                  input logic [CSR_DATA_W-1:0] wdata,
                                                  input logic [CSR_DATA_W-1:0] mask);
    return (current & ~mask) | (wdata & mask);
  endfunction

  // Decode the offset and select read data
  always_comb begin
    read_hit  = 1'b1;
    write_hit = 1'b1;
    read_data = '0;
    case (regs.req_addr)
      REG_LIMIT: read_data = CSR_DATA_W'(limit_q);
      REG_SOFT: read_data = CSR_DATA_W'(soft_q);
      REG_WINDOW_LO: read_data = window_q[CSR_DATA_W-1:0];
      REG_WINDOW_HI: read_data = CSR_DATA_W'(window_q[WINDOW_W-1:CSR_DATA_W]);
      REG_FLAGS: begin
        read_data[1:0] = action_q;
        read_data[FLAG_DENIED_BIT] = denied_q;
        read_data[FLAG_TYPE_LSB+:PTYPE_W] = ptype_q;
      end
      REG_CMD: read_data = '0;
      REG_RECIP: read_data = recip_q;
      REG_LABEL: read_data = CSR_DATA_W'(label_q);
      REG_START_LO: read_data = start_q[CSR_DATA_W-1:0];
      REG_START_HI: read_data = start_q[TS_W-1:CSR_DATA_W];
      REG_BURST: read_data = CSR_DATA_W'(burst_q);
      default: begin
        read_hit  = 1'b0;
        write_hit = 1'b0;
      end
    endcase
  end

  // Check the staged fields
  assign bucket = (ptype_q == PTYPE_TOKEN) || (ptype_q == PTYPE_GCRA);
  assign window_in_range = (window_q >= WINDOW_MIN) && (window_q <= WINDOW_MAX);
  assign type_valid = (ptype_q != PTYPE_RSVD);
  assign burst_valid = !bucket || ((burst_q != '0) && (burst_q <= limit_q));
  assign fields_valid = window_in_range && type_valid && burst_valid;
  assign divide_start = (state == CMD_CHECK) && fields_valid;

  // Replace the policy's sweeper entry when the write restarts it
  assign old_entry = old_row[cmd_policy[0]];

  always_comb begin
    new_row = old_row;
    if (restart) begin
      new_row[cmd_policy[0]] = '{
          window: window_q,
          anchor: '{start: restart_start, label: restart_label}
      };
    end
  end

  // Step through register accesses and commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CMD_IDLE;
      limit_q <= '0;
      soft_q <= '0;
      window_q <= '0;
      action_q <= ACTION_ALLOW;
      denied_q <= 1'b0;
      ptype_q <= PTYPE_SLIDING;
      burst_q <= '0;
      recip_q <= '0;
      label_q <= '0;
      start_q <= '0;
      cmd_read <= 1'b0;
      cmd_policy <= '0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      apply_count <= '0;
      restart <= 1'b0;
      pause_req <= 1'b0;
      steal.req <= 1'b0;
    end else begin
      case (state)
        CMD_IDLE: begin
          if (accept) begin
            rsp_error_q <= regs.req_write ? !write_hit : !read_hit;
            rsp_rdata_q <= regs.req_write ? '0 : read_data;
            state <= CMD_RESPOND;
            if (regs.req_write) begin
              case (regs.req_addr)
                REG_LIMIT:
                limit_q <= COUNT_W'(merge(CSR_DATA_W'(limit_q), regs.req_wdata, byte_mask));
                REG_SOFT: soft_q <= COUNT_W'(merge(CSR_DATA_W'(soft_q), regs.req_wdata, byte_mask));
                REG_WINDOW_LO:
                window_q[CSR_DATA_W-1:0] <= merge(
                    window_q[CSR_DATA_W-1:0], regs.req_wdata, byte_mask
                );
                REG_WINDOW_HI:
                window_q[WINDOW_W-1:CSR_DATA_W] <= (WINDOW_W - CSR_DATA_W)'(merge(
                    CSR_DATA_W'(window_q[WINDOW_W-1:CSR_DATA_W]), regs.req_wdata, byte_mask
                ));
                REG_FLAGS: begin
                  if (regs.req_wstrb[0]) begin
                    action_q <= action_e'(regs.req_wdata[1:0]);
                    denied_q <= regs.req_wdata[FLAG_DENIED_BIT];
                  end
                  if (regs.req_wstrb[FLAG_TYPE_LSB/8]) begin
                    ptype_q <= ptype_e'(regs.req_wdata[FLAG_TYPE_LSB+:PTYPE_W]);
                  end
                end
                REG_BURST:
                burst_q <= COUNT_W'(merge(CSR_DATA_W'(burst_q), regs.req_wdata, byte_mask));
                REG_CMD: begin
                  cmd_read <= regs.req_wdata[CMD_READ_BIT];
                  cmd_policy <= regs.req_wdata[POLICY_IDX_W-1:0];
                  state <= CMD_WAIT_INIT;
                end
                default: ;
              endcase
            end
          end
        end

        // Table commands wait for the initialization pass, reads also for a gate pass
        CMD_WAIT_INIT: begin
          if (!cmd_read && !init_busy) begin
            state <= CMD_CHECK;
          end else if (cmd_read && !init_busy && !gate_busy) begin
            steal.req <= 1'b1;
            state <= CMD_STEAL;
          end
        end

        CMD_CHECK: begin
          if (fields_valid) begin
            state <= CMD_DIVIDE;
          end else begin
            rsp_error_q <= 1'b1;
            state <= CMD_RESPOND;
          end
        end

        CMD_DIVIDE: begin
          if (divide_done) begin
            state <= CMD_PAUSE;
          end
        end

        // Hold the sweeper still, but never while a gate pass is pending
        CMD_PAUSE: begin
          pause_req <= !gate_busy;
          if (pause_req && paused && !gate_busy) begin
            state <= CMD_ROW_READ;
          end
        end

        CMD_ROW_READ: state <= gate_busy ? CMD_PAUSE : CMD_ROW_CAPTURE;

        CMD_ROW_CAPTURE: state <= gate_busy ? CMD_PAUSE : CMD_ROW_SUM_LO;

        // Restart on a new W or type, and on a new limit or B of a bucket type
        CMD_ROW_SUM_LO: begin
          restart <= (old_entry.window != window_q) || (old_fields.ptype != ptype_q)
              || (bucket && ((old_fields.limit != limit_q) || (old_fields.burst != burst_q)));
          state <= gate_busy ? CMD_PAUSE : CMD_ROW_SUM_HI;
        end

        CMD_ROW_SUM_HI: begin
          if (!gate_busy) begin
            steal.req <= 1'b1;
            state <= CMD_STEAL;
          end else begin
            state <= CMD_PAUSE;
          end
        end

        // The ingress grants no slot from a gate beat until its pass ends, and the gate pass
        // needs the sweeper, so an ungranted request steps back and starts over afterwards.
        CMD_STEAL: begin
          if (steal.gnt) begin
            apply_count <= APPLY_W'(1);
            state <= CMD_APPLY;
          end else if (gate_busy) begin
            steal.req <= 1'b0;
            state <= cmd_read ? CMD_WAIT_INIT : CMD_PAUSE;
          end
        end

        CMD_APPLY: begin
          apply_count <= apply_count + 1'b1;
          if (!cmd_read && apply_count == APPLY_SECOND_COPY) begin
            rsp_error_q <= 1'b0;
            state <= CMD_RESPOND;
          end
          if (cmd_read && apply_count == APPLY_CAPTURE) begin
            limit_q <= reg_cfg.limit;
            soft_q <= reg_cfg.soft_mark;
            window_q <= reg_cfg.window;
            action_q <= reg_cfg.action;
            denied_q <= reg_cfg.count_denied;
            ptype_q <= reg_cfg.ptype;
            burst_q <= reg_cfg.burst;
            recip_q <= reg_recip;
            label_q <= reg_anchor.label;
            start_q <= reg_anchor.start;
            rsp_error_q <= 1'b0;
            state <= CMD_RESPOND;
          end
        end

        // The stolen slot stays held until the response is presented
        CMD_RESPOND: begin
          pause_req <= 1'b0;
          steal.req <= 1'b0;
          state <= CMD_IDLE;
        end

        default: state <= CMD_IDLE;
      endcase
    end
  end

  // Capture command data
  always_ff @(posedge clk) begin
    if (divide_done) begin
      new_recip <= divide_recip;
      new_shift <= divide_shift;
      new_rate <= bucket ? divide_rate : '0;
      new_rate_shift <= bucket ? divide_rate_shift : '0;
      new_drain_rate <= bucket ? divide_drain_rate : '0;
    end

    if (state == CMD_ROW_CAPTURE) begin
      old_row <= table_rdata;
      old_fields <= restart_rdata;
    end

    // Next boundary of the old window, to find the window of now
    if (state == CMD_ROW_SUM_LO) begin
      next_lo <= {1'b0, old_entry.anchor.start[HALF_W-1:0]} + {1'b0, old_entry.window[HALF_W-1:0]};
    end
    if (state == CMD_ROW_SUM_HI) begin
      next_start <= {
        old_entry.anchor.start[TS_W-1:HALF_W]
            + HALF_W'(old_entry.window[WINDOW_W-1:HALF_W]) + HALF_W'(next_lo[HALF_W]),
        next_lo[HALF_W-1:0]
      };
    end

    // Sample now once every earlier slot has reached it. The compare waits a cycle for the
    // sample, because now comes from the ingress across the die.
    if (state == CMD_APPLY && apply_count == APPLY_SAMPLE_NOW) begin
      restart_start <= now;
    end
    if (state == CMD_APPLY && apply_count == APPLY_LABEL) begin
      if (restart_start >= next_start) begin
        restart_label <= old_entry.anchor.label + RESTART_LABEL_STEP + 1'b1;
      end else begin
        restart_label <= old_entry.anchor.label + RESTART_LABEL_STEP;
      end
    end
  end

  // Write or read in the cycle the stolen slot reaches the lookup stage
  assign static_we = (state == CMD_APPLY) && !cmd_read && (apply_count == APPLY_WRITE);
  assign static_addr = cmd_policy;
  assign static_wdata = '{
          drain_rate: new_drain_rate,
          rate_shift: new_rate_shift,
          rate: new_rate,
          norm_shift: new_shift,
          recip: new_recip,
          cfg: '{
              ptype: ptype_q,
              burst: burst_q,
              count_denied: denied_q,
              action: action_q,
              soft_mark: soft_q,
              limit: limit_q,
              window: window_q
          }
      };

  assign table_read = (state == CMD_ROW_READ);
  assign table_write = static_we && restart;
  assign restart_read = table_read;
  assign table_row = cmd_policy[POLICY_IDX_W-1:1];
  assign table_wdata = new_row;

  assign anchor_we = {
    (state == CMD_APPLY) && !cmd_read && restart && (apply_count == APPLY_SECOND_COPY), table_write
  };
  assign anchor_row = cmd_policy[POLICY_IDX_W-1:1];
  assign anchor_wdata = '{new_row[1].anchor, new_row[0].anchor};

  assign reg_read = (state == CMD_APPLY) && cmd_read && (apply_count == APPLY_WRITE);
  assign reg_policy = cmd_policy;

endmodule
