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

  logic                started = 1'b0;
  logic                hold_q;
  logic                bvalid_q;
  logic                bready_q;
  logic [         1:0] bresp_q;
  logic [FLIGHT_W-1:0] in_flight;
  logic [ INDEX_W-1:0] aw_count;
  logic [ INDEX_W-1:0] w_count;
  logic [ INDEX_W-1:0] b_count;
  logic                aw_fire;
  logic                w_last_fire;
  logic                b_fire;
  logic                cleared;
  logic [ INDEX_W-1:0] prod_index;
  logic [ INDEX_W-1:0] issued;
  logic [ INDEX_W-1:0] outstanding;
  logic [ INDEX_W-1:0] aw_owed;
  logic [ INDEX_W-1:0] w_owed;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_last_fire = axi.wvalid && axi.wready && axi.wlast;
  assign b_fire = axi.bvalid && axi.bready;
  assign cleared = u_dut.u_regs.finish_drain;
  assign prod_index = u_dut.u_regs.prod_index;
  assign issued = u_dut.u_regs.issued;
  assign outstanding = INDEX_W'(u_dut.u_dma.outstanding);
  assign aw_owed = INDEX_W'(u_dut.u_dma.needs_aw[0]) + INDEX_W'(u_dut.u_dma.needs_aw[1]);
  assign w_owed = INDEX_W'(u_dut.u_dma.needs_w[0]) + INDEX_W'(u_dut.u_dma.needs_w[1]);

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

  // Each B response completes exactly one record
  a_prod_counts_b :
  assert property (@(posedge clk) !started || !rst_n || prod_index == b_count);

  // Records complete only after they were issued, at most MAX_OUTSTANDING behind
  a_prod_behind_issued :
  assert property (@(posedge clk) !started || !rst_n ||
      (issued - prod_index) <= MAX_OUTSTANDING);

  // Records complete only after their AW and last W were taken
  a_prod_behind_written :
  assert property (@(posedge clk) !started || !rst_n ||
      ((aw_count - prod_index) <= MAX_OUTSTANDING &&
      (w_count - prod_index) <= MAX_OUTSTANDING));

  // Reach completions, an error response and a finished soft reset
  c_two_completed :
  cover property (@(posedge clk) started && rst_n && prod_index == 2);
  c_error_response :
  cover property (@(posedge clk) started && rst_n && b_fire && bresp[1]);
  c_soft_reset_done :
  cover property (@(posedge clk) started && rst_n && cleared && b_count != '0);

  // Helper invariants that make the proof inductive
  a_outstanding_counts :
  assert property (@(posedge clk) !started || !rst_n ||
      (outstanding == issued - prod_index && outstanding <= MAX_OUTSTANDING));
  a_aw_owed :
  assert property (@(posedge clk) !started || !rst_n ||
      (aw_owed == issued - aw_count && aw_owed <= outstanding));
  a_w_owed :
  assert property (@(posedge clk) !started || !rst_n ||
      (w_owed == issued - w_count && w_owed <= outstanding));

endmodule
