// PDK macro selection

module ldn_sram_macro #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_unsupported
    $error("ldn_sram_macro: no macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
