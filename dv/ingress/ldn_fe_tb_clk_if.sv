// Testbench clock for the model classes

interface ldn_fe_tb_clk_if (
    input logic clk
);
endinterface
