// RAM contents seen by a formal harness

module ldn_sram_words #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input logic [WIDTH-1:0] words[DEPTH]
);
endmodule

bind ldn_sram ldn_sram_words #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_words (.words(g_flops.mem));
