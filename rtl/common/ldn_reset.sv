// Reset distribution

module ldn_reset
  import ldn_pkg::*;
#(
    parameter int unsigned COPIES      = 1,
    parameter int unsigned PORT_GROUPS = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic [     COPIES-1:0] unit_rst_n,
    output logic [PORT_GROUPS-1:0] port_open
);

  localparam int unsigned SHIFT_STAGES = RESET_STAGES - 1;

  if (RESET_STAGES < 2) begin : g_bad_stages
    $error("ldn_reset: RESET_STAGES must be at least 2");
  end

  // The stages are not reset themselves, because they carry the reset. Holding rst_n low
  // for one edge sends a low pulse through them from any power-up state.
  logic [SHIFT_STAGES-1:0] shift_q;
  (* keep *)
  logic [      COPIES-1:0] unit_rst_n_q;
  (* keep *)
  logic [ PORT_GROUPS-1:0] port_open_q;

  // Shift rst_n towards the units
  always_ff @(posedge clk) begin
    shift_q[0] <= rst_n;
    for (int unsigned stage = 1; stage < SHIFT_STAGES; stage++) begin
      shift_q[stage] <= shift_q[stage-1];
    end
  end

  // Copy the last stage once per unit, kept apart so that synthesis does not merge the copies
  always_ff @(posedge clk) begin
    unit_rst_n_q <= {COPIES{shift_q[SHIFT_STAGES-1]}};
  end

  // Close each port group at the first edge that samples rst_n low, and open it with the units.
  // Each group has its own register, so that it can be placed by its pins.
  always_ff @(posedge clk) begin
    port_open_q <= {PORT_GROUPS{rst_n && shift_q[SHIFT_STAGES-1]}};
  end

  assign unit_rst_n = unit_rst_n_q;
  assign port_open  = port_open_q;

endmodule
