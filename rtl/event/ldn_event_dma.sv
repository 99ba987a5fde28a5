// Record write DMA

module ldn_event_dma
  import ldn_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 32
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  push,
    input  logic                 [AXI_ADDR_W-1:0] push_addr,
    input  logic                 [  RECORD_W-1:0] push_record,
    output logic                                  push_ready,
    output logic                                  complete,
    output logic                                  complete_error,
    output logic                                  idle,
           ldn_axi_wr_if.manager                  axi
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;
  localparam int unsigned BEAT_W = (RECORD_BEATS > 1) ? $clog2(RECORD_BEATS) : 1;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(RECORD_BEATS - 1);

  logic [   AXI_ADDR_W-1:0] slot_addr   [SLOTS];
  logic [     RECORD_W-1:0] slot_record [SLOTS];
  logic [        SLOTS-1:0] needs_aw;
  logic [        SLOTS-1:0] needs_w;
  logic                     fill_ptr;
  logic                     aw_ptr;
  logic                     w_ptr;
  logic [       BEAT_W-1:0] w_beat;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     aw_fire;
  logic                     w_fire;
  logic                     w_last_fire;
  logic                     b_fire;
  logic                     bready;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign w_last_fire = w_fire && axi.wlast;
  assign b_fire = axi.bvalid && axi.bready;

  // Accept a record when its slot is empty and the response budget allows
  assign push_ready = !needs_aw[fill_ptr] && !needs_w[fill_ptr] &&
      (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));

  // Hold each whole burst before offering it
  always_ff @(posedge clk) begin
    if (push) begin
      slot_addr[fill_ptr]   <= push_addr;
      slot_record[fill_ptr] <= push_record;
    end
  end

  // Track what each slot still owes on AW and W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      needs_aw <= '0;
      needs_w <= '0;
      fill_ptr <= 1'b0;
      aw_ptr <= 1'b0;
      w_ptr <= 1'b0;
      w_beat <= '0;
    end else begin
      if (push) begin
        needs_aw[fill_ptr] <= 1'b1;
        needs_w[fill_ptr] <= 1'b1;
        fill_ptr <= !fill_ptr;
      end
      if (aw_fire) begin
        needs_aw[aw_ptr] <= 1'b0;
        aw_ptr <= !aw_ptr;
      end
      if (w_last_fire) begin
        w_beat <= '0;
      end else if (w_fire) begin
        w_beat <= w_beat + 1'b1;
      end
      if (w_last_fire) begin
        needs_w[w_ptr] <= 1'b0;
        w_ptr <= !w_ptr;
      end
    end
  end

  // Count bursts pushed and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      bready <= 1'b0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(push) - OUTSTANDING_W'(b_fire);
      bready <= 1'b1;
    end
  end

  assign idle = (outstanding == '0);
  assign complete = b_fire;
  assign complete_error = b_fire && (axi.bresp == RESP_SLVERR || axi.bresp == RESP_DECERR);

  // Drive the write channels
  assign axi.awvalid = needs_aw[aw_ptr];
  assign axi.awaddr = slot_addr[aw_ptr];
  assign axi.awlen = AXI_LEN_W'(RECORD_BEATS - 1);
  assign axi.awsize = BEAT_SIZE;
  assign axi.awburst = BURST_INCR;
  assign axi.awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign axi.awprot = '0;
  assign axi.awid = '0;
  assign axi.wvalid = needs_w[w_ptr];
  assign axi.wdata = slot_record[w_ptr][w_beat*AXI_DATA_W+:AXI_DATA_W];
  assign axi.wstrb = '1;
  assign axi.wlast = (w_beat == LAST_BEAT);
  assign axi.bready = bready;

endmodule
