// Record write DMA

module ldn_event_dma
  import ldn_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 32,
    parameter int unsigned BURST_RECORDS   = 8
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               push,
    input  logic                 [             AXI_ADDR_W-1:0] push_addr,
    input  logic                 [               RECORD_W-1:0] push_record,
    input  logic                                               push_cut,
    output logic                                               push_ready,
    input  logic                                               more,
    input  logic                                               stop,
    output logic                                               complete,
    output logic                 [$clog2(BURST_RECORDS+1)-1:0] complete_count,
    output logic                                               complete_error,
    output logic                                               idle,
           ldn_axi_wr_if.manager                               axi
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned TALLY_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned ENTRY_W = $clog2(BURST_RECORDS);
  localparam int unsigned BEAT_W = $clog2(BURST_RECORDS * RECORD_BEATS);
  localparam int unsigned RECORD_BEAT_W = $clog2(RECORD_BEATS);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned TALLY_PTR_W = $clog2(MAX_OUTSTANDING);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  if (RECORD_BEATS != 2) begin : g_record_beats
    $error("ldn_event_dma: a record must be two beats");
  end

  if (MAX_OUTSTANDING != 2 ** TALLY_PTR_W) begin : g_outstanding_pow2
    $error("ldn_event_dma: the response budget must be a power of two");
  end

  // Burst buffer, one burst per half
  logic [     RECORD_W-1:0] buffer          [         HALVES] [BURST_RECORDS];
  logic [   AXI_ADDR_W-1:0] half_addr       [         HALVES];
  logic [      TALLY_W-1:0] half_count      [         HALVES];
  logic [       BEAT_W-1:0] half_last_beat  [         HALVES];
  logic [       HALVES-1:0] needs_aw;
  logic [       HALVES-1:0] needs_w;
  logic                     fill_ptr;
  logic                     aw_ptr;
  logic                     w_ptr;
  logic [       BEAT_W-1:0] w_beat;
  logic                     w_load;
  logic                     w_load_last;
  logic                     out_valid;
  logic [   AXI_DATA_W-1:0] out_data;
  logic                     out_last;
  logic [       HALVES-1:0] aw_left;
  logic [       HALVES-1:0] w_left;

  // Filling half
  logic [      TALLY_W-1:0] fill_count;
  logic [      TALLY_W-1:0] fill_count_next;
  logic                     fill_closed;
  logic                     w_busy;
  logic                     w_busy_after;
  logic                     close;

  // Responses
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     opening;
  logic [      TALLY_W-1:0] tally           [MAX_OUTSTANDING];
  logic [  TALLY_PTR_W-1:0] tally_head;
  logic [  TALLY_PTR_W-1:0] tally_tail;
  logic [  TALLY_PTR_W-1:0] tally_head_next;
  logic                     tally_push;
  logic [      TALLY_W-1:0] tally_count;
  logic [      TALLY_W-1:0] tally_front;
  logic                     aw_fire;
  logic                     b_fire;
  logic                     bready;

  assign aw_fire = axi.awvalid && axi.awready;
  assign b_fire = axi.bvalid && axi.bready;

  // A half is closed while it owes AW or W
  assign fill_count = half_count[fill_ptr];
  assign fill_closed = needs_aw[fill_ptr] || needs_w[fill_ptr];
  assign fill_count_next = fill_count + TALLY_W'(push);
  assign opening = push && (fill_count == '0);

  // Take records into the open half, and open a new one only within the response budget
  assign push_ready = !fill_closed &&
      (fill_count != '0 || outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));

  // Load the W register one beat ahead of the channel
  assign w_load = needs_w[w_ptr] && (!out_valid || axi.wready);
  assign w_load_last = w_load && (w_beat == half_last_beat[w_ptr]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!out_valid || axi.wready) begin
      out_valid <= needs_w[w_ptr];
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      out_data <= buffer[w_ptr][w_beat[BEAT_W-1:RECORD_BEAT_W]][w_beat[RECORD_BEAT_W-1:0]*AXI_DATA_W+:AXI_DATA_W];
      out_last <= (w_beat == half_last_beat[w_ptr]);
    end
  end

  // Only the other half can be sending while this one fills
  assign w_busy = needs_w[!fill_ptr];
  assign w_busy_after = w_busy && !w_load_last;

  // Close on a cut or when W would run dry
  always_comb begin
    close = 1'b0;
    if (!fill_closed && fill_count_next != '0) begin
      if (fill_count_next == TALLY_W'(BURST_RECORDS) || (push && push_cut) || stop) begin
        close = 1'b1;
      end else if (!w_busy_after) begin
        close = w_busy || !more;
      end
    end
  end

  // Write the offered record into the next entry every cycle, so that the wide enables
  // do not wait for the issue decision. The count says whether it was taken.
  always_ff @(posedge clk) begin
    if (!fill_closed) begin
      buffer[fill_ptr][fill_count[ENTRY_W-1:0]] <= push_record;
    end
    if (!fill_closed && fill_count == '0) begin
      half_addr[fill_ptr] <= push_addr;
    end
    if (close) begin
      half_last_beat[fill_ptr] <= BEAT_W'(fill_count_next * RECORD_BEATS - 1);
    end
  end

  // Free a half once both channels have taken it
  always_comb begin
    aw_left = needs_aw;
    w_left  = needs_w;
    if (aw_fire) begin
      aw_left[aw_ptr] = 1'b0;
    end
    if (w_load_last) begin
      w_left[w_ptr] = 1'b0;
    end
  end

  // Track each half's count and what it still owes on AW and W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      needs_aw <= '0;
      needs_w <= '0;
      fill_ptr <= 1'b0;
      aw_ptr <= 1'b0;
      w_ptr <= 1'b0;
      w_beat <= '0;
      for (int half = 0; half < HALVES; half++) begin
        half_count[half] <= '0;
      end
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if ((needs_aw[half] || needs_w[half]) && !aw_left[half] && !w_left[half]) begin
          half_count[half] <= '0;
        end
      end
      if (push) begin
        half_count[fill_ptr] <= fill_count_next;
      end
      if (close) begin
        needs_aw[fill_ptr] <= 1'b1;
        needs_w[fill_ptr] <= 1'b1;
        fill_ptr <= !fill_ptr;
      end
      if (aw_fire) begin
        needs_aw[aw_ptr] <= 1'b0;
        aw_ptr <= !aw_ptr;
      end
      if (w_load_last) begin
        w_beat <= '0;
        needs_w[w_ptr] <= 1'b0;
        w_ptr <= !w_ptr;
      end else if (w_load) begin
        w_beat <= w_beat + 1'b1;
      end
    end
  end

  // Count bursts from their first record to their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      bready <= 1'b0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(opening) - OUTSTANDING_W'(b_fire);
      bready <= 1'b1;
    end
  end

  // Queue the record count of every closed burst a cycle after it closes, off the close
  // logic. Its response is at least three cycles away.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tally_push <= 1'b0;
    end else begin
      tally_push <= close;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      tally_count <= fill_count_next;
    end
    if (tally_push) begin
      tally[tally_tail] <= tally_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tally_head <= '0;
      tally_tail <= '0;
    end else begin
      tally_head <= tally_head + TALLY_PTR_W'(b_fire);
      tally_tail <= tally_tail + TALLY_PTR_W'(tally_push);
    end
  end

  // Hold the oldest count in a register, off the path from B to PROD_INDEX
  assign tally_head_next = tally_head + 1'b1;

  always_ff @(posedge clk) begin
    if (b_fire) begin
      tally_front <= (tally_push && tally_tail == tally_head_next) ? tally_count :
          tally[tally_head_next];
    end else if (tally_push && tally_tail == tally_head) begin
      tally_front <= tally_count;
    end
  end

  assign complete_count = tally_front;

  assign idle = (outstanding == '0);
  assign complete = b_fire;
  assign complete_error = b_fire && (axi.bresp == RESP_SLVERR || axi.bresp == RESP_DECERR);

  // Drive the write channels
  assign axi.awvalid = needs_aw[aw_ptr];
  assign axi.awaddr = half_addr[aw_ptr];
  assign axi.awlen = AXI_LEN_W'(half_last_beat[aw_ptr]);
  assign axi.awsize = BEAT_SIZE;
  assign axi.awburst = BURST_INCR;
  assign axi.awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign axi.awprot = '0;
  assign axi.awid = '0;
  assign axi.wvalid = out_valid;
  assign axi.wdata = out_data;
  assign axi.wstrb = '1;
  assign axi.wlast = out_last;
  assign axi.bready = bready;

endmodule
