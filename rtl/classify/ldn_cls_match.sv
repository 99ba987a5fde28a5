// Wildcard match of every entry

module ldn_cls_match #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned KEY_W   = 40
) (
    input  logic [  KEY_W-1:0] key,
    input  logic [  KEY_W-1:0] value[ENTRIES],
    input  logic [  KEY_W-1:0] mask [ENTRIES],
    input  logic [ENTRIES-1:0] valid,
    output logic [ENTRIES-1:0] match
);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign match[i] = valid[i] && (((key ^ value[i]) & mask[i]) == '0);
  end

endmodule
