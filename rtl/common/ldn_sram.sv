// Single-port RAM wrapper

module ldn_sram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // Macro shape chosen by depth
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 :
      (DEPTH <= 256) ? 256 : 2048;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 : (MACRO_DEPTH == 128) ? 64 :
      (MACRO_DEPTH == 256) ? 256 : 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= MACRO_MIN_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_macros
    logic [ COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ COLS*MACRO_WIDTH-1:0] rdata_row   [ROWS];
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [   ROW_SEL_W-1:0] row_sel;

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
    assign macro_addr   = MACRO_ADDR_W'(addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;
      assign row_ce = ce && (row_sel == ROW_SEL_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        ldn_sram_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .ce   (row_ce),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_SEL_W-1:0] row_sel_q;

      // Remember which depth tile answers the read
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata = rdata_row[row_sel_q][WIDTH-1:0];
    end else begin : g_row_single
      assign rdata = rdata_row[0][WIDTH-1:0];
    end
  end

endmodule
