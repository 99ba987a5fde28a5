// Wildcard priority encoder proof

module ldn_cls_prio_formal #(
    parameter int unsigned ENTRIES = 256
) (
    input logic [ENTRIES-1:0] match
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic               hit;
  logic [INDEX_W-1:0] index;

  ldn_cls_prio #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .match(match),
      .hit  (hit),
      .index(index)
  );

  // Check the lowest set bit, or index 0 without a hit
  always_comb begin
    assert (hit == |match);
    if (hit) begin
      assert (match[index]);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (entry < index) assert (!match[entry]);
      end
    end else begin
      assert (index == '0);
    end
  end

endmodule
