// Statistics bank port sequencer

module ldn_stats_bank
  import ldn_pkg::*;
#(
    parameter int unsigned ROWS = 256,
    parameter int unsigned ROW_BITS = 4 * STAT_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    init,
    input  logic [$clog2(ROWS)-1:0] init_row,
    input  logic                    start,
    input  logic                    start_write,
    input  logic [$clog2(ROWS)-1:0] start_row,
    input  logic [    ROW_BITS-1:0] wdata,
    output logic                    ready,
    output logic [    ROW_BITS-1:0] rdata
);

  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_READ,
    PHASE_WRITE
  } phase_e;

  phase_e             phase;
  logic               op_write;
  logic   [ROW_W-1:0] op_row;
  logic               ram_ce;
  logic               ram_we;
  logic   [ROW_W-1:0] ram_addr;

  // Read in one cycle, write back in the next; a new read may follow the write
  assign ready = !init && (phase != PHASE_READ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
    end else if (phase == PHASE_READ) begin
      phase <= PHASE_WRITE;
    end else begin
      phase <= (start && ready) ? PHASE_READ : PHASE_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (start && ready) begin
      op_write <= start_write;
      op_row   <= start_row;
    end
  end

  // Port use: initialization, then the operation's read and write
  always_comb begin
    ram_ce   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = op_row;
    if (init) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_row;
    end else if (phase == PHASE_READ) begin
      ram_ce = 1'b1;
    end else if (phase == PHASE_WRITE && op_write) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
    end
  end

  ldn_sram #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wdata),
      .rdata(rdata)
  );

endmodule
