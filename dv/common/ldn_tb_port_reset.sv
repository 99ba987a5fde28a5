// Top-level reset and port opening for unit benches

module ldn_tb_port_reset
  import ldn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic unit_rst_n,
    output logic port_open,
    output logic port_take
);

  logic [RESET_STAGES-2:0] stages_q = '0;
  logic                    unit_rst_n_q = 1'b0;
  logic                    open_q = 1'b0;

  // Reset the unit RESET_STAGES edges behind rst_n, as the top level does. The port closes at the
  // first edge that samples rst_n low and opens with the unit, and nothing is taken while rst_n
  // is low. The registers start in reset, so that the unit's reset is known from the first edge.
  always @(posedge clk) begin
    stages_q[0] <= rst_n;
    for (int stage = 1; stage < RESET_STAGES - 1; stage++) begin
      stages_q[stage] <= stages_q[stage-1];
    end
    unit_rst_n_q <= stages_q[RESET_STAGES-2];
    open_q       <= rst_n && stages_q[RESET_STAGES-2];
  end

  assign unit_rst_n = unit_rst_n_q;
  assign port_open  = open_q;
  assign port_take  = open_q && rst_n;

endmodule
