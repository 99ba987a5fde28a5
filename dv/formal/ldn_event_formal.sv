// Event engine completion proof

module ldn_event_formal
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pipeline side
    input logic    slot,
    input logic    record_valid,
    input record_t record,
    input logic    accept,

    // Register window
    input logic                  req_valid,
    input logic                  req_write,
    input logic [          11:0] req_addr,
    input logic [CSR_DATA_W-1:0] req_wdata,
    input logic [CSR_STRB_W-1:0] req_wstrb,

    // Host memory
    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bresp,
    input logic [3:0] bid
);

  localparam int unsigned NUM_TIERS = 1;
  localparam int unsigned INDEX_W = 32;
  localparam int unsigned FLIGHT_W = 6;
  localparam int unsigned MAX_OUTSTANDING = 32;
  localparam int unsigned BURST_RECORDS = 8;
  localparam int unsigned RECORDS_W = 4;
  localparam int unsigned BURST_PTR_W = 5;

  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_resv_if resv ();
  ldn_reg_if regs ();
  ldn_axi_wr_if axi ();

  logic error;
  logic drop;

  assign records.slot = slot;
  assign records.valid = record_valid;
  assign records.record = record;
  assign resv.accept = accept;
  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr = req_addr;
  assign regs.req_wdata = req_wdata;
  assign regs.req_wstrb = req_wstrb;
  assign axi.awready = awready;
  assign axi.wready = wready;
  assign axi.bvalid = bvalid;
  assign axi.bresp = bresp;
  assign axi.bid = bid;

  ldn_event #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .records(records),
      .resv   (resv),
      .regs   (regs),
      .axi    (axi),
      .error  (error),
      .drop   (drop)
  );

  logic                                      started = 1'b0;
  logic                                      hold_q;
  logic                                      bvalid_q;
  logic                                      bready_q;
  logic [                1:0]                bresp_q;
  logic [       FLIGHT_W-1:0]                in_flight;
  logic [        INDEX_W-1:0]                aw_count;
  logic [        INDEX_W-1:0]                w_count;
  logic [        INDEX_W-1:0]                b_count;
  logic                                      aw_fire;
  logic                                      w_last_fire;
  logic                                      b_fire;
  logic                                      cleared;
  logic [        INDEX_W-1:0]                prod_index;
  logic [        INDEX_W-1:0]                issued;

  // Records of each burst taken on AW and not yet answered, in order
  logic [MAX_OUTSTANDING-1:0][RECORDS_W-1:0] burst_records;
  logic [    BURST_PTR_W-1:0]                burst_head;
  logic [    BURST_PTR_W-1:0]                burst_tail;
  logic [      RECORDS_W-1:0]                head_records;
  logic [        INDEX_W-1:0]                answered;
  logic                                      failed;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_last_fire = axi.wvalid && axi.wready && axi.wlast;
  assign b_fire = axi.bvalid && axi.bready;
  assign cleared = u_dut.u_regs.finish_drain;
  assign prod_index = u_dut.u_regs.prod_index;
  assign issued = u_dut.u_regs.issued;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Count bursts and responses since reset or the end of a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n || cleared) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
    end else begin
      aw_count <= aw_count + INDEX_W'(aw_fire);
      w_count  <= w_count + INDEX_W'(w_last_fire);
      b_count  <= b_count + INDEX_W'(b_fire);
    end
  end

  // Add up the records of every burst answered OKAY before the first error
  always_comb begin
    head_records = '0;
    for (int entry = 0; entry < MAX_OUTSTANDING; entry++) begin
      if (burst_head == BURST_PTR_W'(entry)) begin
        head_records = burst_records[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      burst_records[burst_tail] <= RECORDS_W'(axi.awlen[AXI_LEN_W-1:1]) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cleared) begin
      burst_head <= '0;
      burst_tail <= '0;
      answered <= '0;
      failed <= 1'b0;
    end else begin
      burst_tail <= burst_tail + BURST_PTR_W'(aw_fire);
      burst_head <= burst_head + BURST_PTR_W'(b_fire);
      if (b_fire && bresp[1]) begin
        failed <= 1'b1;
      end else if (b_fire && !failed) begin
        answered <= answered + INDEX_W'(head_records);
      end
    end
  end

  // Track slots accepted and not yet delivered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      hold_q <= 1'b1;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(accept) - FLIGHT_W'(slot);
      hold_q <= resv.hold;
    end
  end

  always_ff @(posedge clk) begin
    bvalid_q <= bvalid;
    bready_q <= axi.bready;
    bresp_q  <= bresp;
  end

  // Pipeline accepts only after a cycle without hold and delivers each slot once
  always_comb begin
    if (started && rst_n) begin
      assume (!accept || !hold_q);
      assume (!slot || in_flight != '0);
      assume (in_flight != '1);
    end
  end

  // Host answers a burst only after its AW and last W, and holds B until taken
  always_comb begin
    if (started && rst_n) begin
      assume (!bvalid || (b_count != aw_count && b_count != w_count));
      assume (!bvalid_q || bready_q || (bvalid && bresp == bresp_q));
    end
  end

  // A record completes only with the B response of its burst, by the burst's count
  a_prod_counts_answered :
  assert property (@(posedge clk) !started || !rst_n || prod_index == answered);

  // Records complete only after they were issued
  a_prod_behind_issued :
  assert property (@(posedge clk) !started || !rst_n ||
      (issued - prod_index) <= MAX_OUTSTANDING * BURST_RECORDS);

  // Every burst is whole records and stays inside its 4 KB page
  a_burst_shape :
  assert property (@(posedge clk) !started || !rst_n || !axi.awvalid ||
      (axi.awlen[0] && axi.awlen < 8'd16 &&
      (32'(axi.awaddr[11:0]) + (32'(axi.awlen) + 1) * 16) <= 32'd4096));

  // Reach a burst of two records completed, an error response and a finished soft reset
  c_two_record_burst :
  cover property (@(posedge clk) started && rst_n && b_fire && !bresp[1] && !failed &&
      head_records == 2);
  c_error_response :
  cover property (@(posedge clk) started && rst_n && b_fire && bresp[1]);
  c_soft_reset_done :
  cover property (@(posedge clk) started && rst_n && cleared && b_count != '0);

endmodule
