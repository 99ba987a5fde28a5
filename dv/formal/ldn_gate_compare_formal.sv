// Time gate compare proof

module ldn_gate_compare_formal (
    input logic [63:0] value,
    input logic [63:0] limit
);

  logic at_limit;

  ldn_gate_compare #(
      .WIDTH(64)
  ) u_compare (
      .value   (value),
      .limit   (limit),
      .at_limit(at_limit)
  );

  // Match the compare of the specification
  always_comb begin
    assert (at_limit == (value >= limit));
  end

endmodule
