// Classification TCAM

module ldn_cls_tcam
  import ldn_pkg::*;
#(
    parameter  int unsigned ENTRIES = CLS_TCAM_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned KEY_W   = FIELD_KEY_W
) (
    input logic clk,
    input logic rst_n,

    // Initialization pass
    input logic               init_active,
    input logic [INDEX_W-1:0] init_index,

    // Entry write, value and mask with the slot at stage 2, profile at stage 3
    input logic                   key_write,
    input logic                   profile_write,
    input logic     [INDEX_W-1:0] write_index,
    input logic     [  KEY_W-1:0] write_value,
    input logic     [  KEY_W-1:0] write_mask,
    input logic                   write_valid,
    input profile_t               write_profile,

    // Readback at stage 3, in the command's slot
    input  logic               read_select,
    input  logic [INDEX_W-1:0] read_index,
    output logic [  KEY_W-1:0] read_value,
    output logic [  KEY_W-1:0] read_mask,
    output logic               read_valid,

    // Lookup: key at stage 2, result at stage 3
    input  logic     [KEY_W-1:0] s2_key,
    output logic                 s3_hit,
    output profile_t             s3_profile
);

  // Entries
  logic     [  KEY_W-1:0] value            [ENTRIES];
  logic     [  KEY_W-1:0] mask             [ENTRIES];
  logic     [ENTRIES-1:0] valid;
  profile_t               profile          [ENTRIES];

  // Write port
  logic                   key_write_en;
  logic                   profile_write_en;
  logic     [INDEX_W-1:0] row;

  // Lookup stages
  logic     [ENTRIES-1:0] s2_match;
  logic                   s2_hit;
  logic     [INDEX_W-1:0] s2_index;
  logic     [INDEX_W-1:0] s3_index;
  logic     [INDEX_W-1:0] select_index;

  // Share one port between the initialization pass and commands
  assign key_write_en     = init_active || key_write;
  assign profile_write_en = init_active || profile_write;
  assign row              = init_active ? init_index : write_index;

  // Write entries one flop group each, so that none is taken for a RAM
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic here;

    assign here = (row == INDEX_W'(i));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[i] <= 1'b0;
      end else if (key_write_en && here) begin
        valid[i] <= !init_active && write_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (key_write_en && here) begin
        value[i] <= init_active ? '0 : write_value;
        mask[i]  <= init_active ? '0 : write_mask;
      end
    end

    always_ff @(posedge clk) begin
      if (profile_write_en && here) begin
        profile[i] <= init_active ? '0 : write_profile;
      end
    end
  end

  // Stage 2: compare every entry and take the lowest match
  ldn_cls_match #(
      .ENTRIES(ENTRIES),
      .KEY_W  (KEY_W)
  ) u_match (
      .key  (s2_key),
      .value(value),
      .mask (mask),
      .valid(valid),
      .match(s2_match)
  );

  ldn_cls_prio #(
      .ENTRIES(ENTRIES)
  ) u_prio (
      .match(s2_match),
      .hit  (s2_hit),
      .index(s2_index)
  );

  always_ff @(posedge clk) begin
    s3_hit   <= s2_hit;
    s3_index <= s2_index;
  end

  // Stage 3: select the profile, or the whole entry for a read command
  assign select_index = read_select ? read_index : s3_index;
  assign s3_profile   = profile[select_index];
  assign read_value   = value[select_index];
  assign read_mask    = mask[select_index];
  assign read_valid   = valid[select_index];

endmodule
