// Wildcard lookup proof

module ldn_cls_prio_lookup_formal #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned KEY_W   = 40
) (
    input logic [  KEY_W-1:0]            key,
    input logic [ENTRIES-1:0][KEY_W-1:0] values,
    input logic [ENTRIES-1:0][KEY_W-1:0] masks,
    input logic [ENTRIES-1:0]            valid
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [  KEY_W-1:0] value [ENTRIES];
  logic [  KEY_W-1:0] mask  [ENTRIES];
  logic [ENTRIES-1:0] match;
  logic               hit;
  logic [INDEX_W-1:0] index;

  // Unpack the entries, since a top port can't be an unpacked array
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      value[entry] = values[entry];
      mask[entry]  = masks[entry];
    end
  end

  ldn_cls_match #(
      .ENTRIES(ENTRIES),
      .KEY_W  (KEY_W)
  ) u_match (
      .key  (key),
      .value(value),
      .mask (mask),
      .valid(valid),
      .match(match)
  );

  ldn_cls_prio #(
      .ENTRIES(ENTRIES)
  ) u_prio (
      .match(match),
      .hit  (hit),
      .index(index)
  );

  // Check every entry against the match rule, then the lookup result
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      assert (match[entry] == (valid[entry] && ((key ^ values[entry]) & masks[entry]) == '0));
    end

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
