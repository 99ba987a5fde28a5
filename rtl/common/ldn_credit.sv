// Credit counter

module ldn_credit #(
    parameter int unsigned CREDITS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         take,
    input  logic                         give,
    output logic [$clog2(CREDITS+1)-1:0] available,
    output logic                         has_credit
);

  localparam int unsigned AVAIL_W = $clog2(CREDITS + 1);

  logic [AVAIL_W-1:0] available_q;

  // Take and give in one cycle cancel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      available_q <= AVAIL_W'(CREDITS);
    end else if (take && !give) begin
      available_q <= available_q - 1'b1;
    end else if (give && !take) begin
      available_q <= available_q + 1'b1;
    end
  end

  assign available  = available_q;
  assign has_credit = (available_q != '0);

endmodule
