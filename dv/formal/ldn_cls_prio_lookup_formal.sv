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

  logic [  KEY_W-1:0] value [ENTRIES];
  logic [  KEY_W-1:0] mask  [ENTRIES];
  logic [ENTRIES-1:0] match;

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

  // Check the encoder on the match bits with its own harness
  ldn_cls_prio_formal #(.ENTRIES(ENTRIES)) u_encoder (.match(match));

  // Check every entry against the match rule
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      assert (match[entry] == (valid[entry] && ((key ^ values[entry]) & masks[entry]) == '0));
    end
  end

endmodule
