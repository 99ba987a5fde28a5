// Control request port, one request in flight

module ldn_csr_ctl
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Counter window
    input  logic                counter_valid,
    output logic                counter_ready,
    input  logic                counter_clear,
    input  logic [DIGEST_W-1:0] key_digest,
    input  logic [TENANT_W-1:0] key_tenant,
    input  logic [ ROUTE_W-1:0] key_route,
    input  logic [METHOD_W-1:0] key_method,

    // Statistics window
    input  logic                    stats_valid,
    output logic                    stats_ready,
    input  logic                    stats_clear,
    input  logic [POLICY_IDX_W-1:0] stats_policy,

    ldn_ctl_if.requester ctl,
    ldn_ctl_rsp_if.sink  results
);

  typedef enum logic [2:0] {
    CTL_IDLE,
    CTL_ISSUE_COUNTER,
    CTL_ISSUE_STATS,
    CTL_WAIT_COUNTER,
    CTL_WAIT_STATS
  } ctl_state_e;

  ctl_state_e state;

  // The counter window goes first when both wait. It cannot starve the statistics window,
  // because its next command arrives only after its write response has gone upstream.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CTL_IDLE;
    end else begin
      unique case (state)
        CTL_IDLE: begin
          if (counter_valid) begin
            state <= CTL_ISSUE_COUNTER;
          end else if (stats_valid) begin
            state <= CTL_ISSUE_STATS;
          end
        end
        CTL_ISSUE_COUNTER: begin
          if (ctl.ready) begin
            state <= CTL_WAIT_COUNTER;
          end
        end
        CTL_ISSUE_STATS: begin
          if (ctl.ready) begin
            state <= CTL_WAIT_STATS;
          end
        end
        CTL_WAIT_COUNTER: begin
          if (results.ctr_valid) begin
            state <= CTL_IDLE;
          end
        end
        CTL_WAIT_STATS: begin
          if (results.stat_valid) begin
            state <= CTL_IDLE;
          end
        end
        default: state <= CTL_IDLE;
      endcase
    end
  end

  // Drive the request of the window that holds the port
  always_comb begin
    ctl.valid = 1'b0;
    ctl.op = OP_CTR_READ;
    unique case (state)
      CTL_ISSUE_COUNTER: begin
        ctl.valid = 1'b1;
        ctl.op = counter_clear ? OP_CTR_CLEAR : OP_CTR_READ;
      end
      CTL_ISSUE_STATS: begin
        ctl.valid = 1'b1;
        ctl.op = stats_clear ? OP_STAT_CLEAR : OP_STAT_READ;
      end
      default: ;
    endcase
  end

  assign ctl.digest = key_digest;
  assign ctl.tenant = key_tenant;
  assign ctl.route = key_route;
  assign ctl.method = key_method;
  assign ctl.policy = stats_policy;
  assign counter_ready = (state == CTL_ISSUE_COUNTER) && ctl.ready;
  assign stats_ready = (state == CTL_ISSUE_STATS) && ctl.ready;

endmodule
