// Time gate compare

module ldn_gate_compare #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] value,
    input  logic [WIDTH-1:0] limit,
    output logic             at_limit
);

  localparam int unsigned RADIX = 4;
  localparam int unsigned LEVELS = $clog2(WIDTH) / $clog2(RADIX);

  // Greater and equal flags per group, one row per level of the tree. Each level is kept, because
  // synthesis otherwise maps the compare onto a subtractor's carry chain, which the whole-design
  // layout cannot meet from the pins.
  (* keep *)logic [WIDTH-1:0] greater[LEVELS+1];
  (* keep *)logic [WIDTH-1:0] equal  [LEVELS+1];

  // Compare bit by bit
  assign greater[0] = value & ~limit;
  assign equal[0]   = ~(value ^ limit);

  // Join four groups per level, the upper group deciding first
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned GROUPS = WIDTH / (RADIX ** level);

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [RADIX-1:0] greater_in;
      logic [RADIX-1:0] equal_in;

      assign greater_in = greater[level-1][group*RADIX+:RADIX];
      assign equal_in = equal[level-1][group*RADIX+:RADIX];

      assign greater[level][group] = greater_in[3] || (equal_in[3] && greater_in[2])
          || (equal_in[3] && equal_in[2] && greater_in[1])
          || (equal_in[3] && equal_in[2] && equal_in[1] && greater_in[0]);
      assign equal[level][group] = &equal_in;
    end

    assign greater[level][WIDTH-1:GROUPS] = '0;
    assign equal[level][WIDTH-1:GROUPS]   = '0;
  end

  assign at_limit = greater[LEVELS][0] || equal[LEVELS][0];

endmodule
