// Register decoder ordering proof

module ldn_csr_decoder_formal
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned SELECT_W = 7,
    parameter int unsigned DEPTH = 2,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1,
    parameter bit CHECK_READS = 1'b1,
    parameter bit CHECK_WRITES = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Upstream manager
    input logic                  s_awvalid,
    input logic [  SELECT_W-1:0] s_awaddr_select,
    input logic                  s_wvalid,
    input logic                  s_wdata_bit,
    input logic [CSR_STRB_W-1:0] s_wstrb,
    input logic                  s_bready,
    input logic                  s_arvalid,
    input logic [  SELECT_W-1:0] s_araddr_select,
    input logic                  s_rready,

    // Children's free choices
    input logic [NUM_WINDOWS-1:0] child_awready,
    input logic [NUM_WINDOWS-1:0] child_wready,
    input logic [NUM_WINDOWS-1:0] child_arready,
    input logic [NUM_WINDOWS-1:0] child_b_offer,
    input logic [NUM_WINDOWS-1:0] child_r_offer,
    input logic [NUM_WINDOWS-1:0] child_b_exokay,
    input logic [NUM_WINDOWS-1:0] child_r_exokay,

    // Choice of the tracked accesses, and the address and data that mark them
    input logic                pick_read,
    input logic                pick_aw,
    input logic                pick_w,
    input logic [SELECT_W-1:0] mark_select,
    input logic                mark_bit
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 2) + 1;
  localparam int unsigned CHILD_COUNT_W = $clog2(DEPTH + 1);
  localparam logic [CSR_DATA_W-1:0] MARK_RDATA = 1;

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_WAIT,
    TRACK_PAIRED,
    TRACK_DONE
  } track_e;

  logic [   CSR_ADDR_W-1:0]                 s_awaddr;
  logic [   CSR_ADDR_W-1:0]                 s_araddr;
  logic [   CSR_ADDR_W-1:0]                 mark_addr;
  logic [   CSR_DATA_W-1:0]                 s_wdata;
  logic [   CSR_DATA_W-1:0]                 mark_data;
  logic                                     s_awready;
  logic                                     s_wready;
  logic                                     s_bvalid;
  logic [              1:0]                 s_bresp;
  logic                                     s_arready;
  logic                                     s_rvalid;
  logic [   CSR_DATA_W-1:0]                 s_rdata;
  logic [              1:0]                 s_rresp;

  logic [  NUM_WINDOWS-1:0]                 child_awvalid;
  logic [WINDOW_ADDR_W-1:0]                 child_awaddr;
  logic [  NUM_WINDOWS-1:0]                 child_wvalid;
  logic [   CSR_DATA_W-1:0]                 child_wdata;
  logic [   CSR_STRB_W-1:0]                 child_wstrb;
  logic [  NUM_WINDOWS-1:0]                 child_bvalid;
  logic [  NUM_WINDOWS-1:0]                 child_bready;
  logic [  NUM_WINDOWS-1:0][           1:0] child_bresp;
  logic [  NUM_WINDOWS-1:0]                 child_arvalid;
  logic [WINDOW_ADDR_W-1:0]                 child_araddr;
  logic [  NUM_WINDOWS-1:0]                 child_rvalid;
  logic [  NUM_WINDOWS-1:0]                 child_rready;
  logic [  NUM_WINDOWS-1:0][CSR_DATA_W-1:0] child_rdata;
  logic [  NUM_WINDOWS-1:0][           1:0] child_rresp;
  logic [  NUM_WINDOWS-1:0]                 child_awready_gated;
  logic [  NUM_WINDOWS-1:0]                 child_wready_gated;
  logic [  NUM_WINDOWS-1:0]                 child_arready_gated;

  ldn_csr_decoder #(
      .DEPTH    (DEPTH),
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_awvalid    (s_awvalid),
      .s_awready    (s_awready),
      .s_awaddr     (s_awaddr),
      .s_wvalid     (s_wvalid),
      .s_wready     (s_wready),
      .s_wdata      (s_wdata),
      .s_wstrb      (s_wstrb),
      .s_bvalid     (s_bvalid),
      .s_bready     (s_bready),
      .s_bresp      (s_bresp),
      .s_arvalid    (s_arvalid),
      .s_arready    (s_arready),
      .s_araddr     (s_araddr),
      .s_rvalid     (s_rvalid),
      .s_rready     (s_rready),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .child_awvalid(child_awvalid),
      .child_awready(child_awready_gated),
      .child_awaddr (child_awaddr),
      .child_wvalid (child_wvalid),
      .child_wready (child_wready_gated),
      .child_wdata  (child_wdata),
      .child_wstrb  (child_wstrb),
      .child_bvalid (child_bvalid),
      .child_bready (child_bready),
      .child_bresp  (child_bresp),
      .child_arvalid(child_arvalid),
      .child_arready(child_arready_gated),
      .child_araddr (child_araddr),
      .child_rvalid (child_rvalid),
      .child_rready (child_rready),
      .child_rdata  (child_rdata),
      .child_rresp  (child_rresp)
  );

  logic                     started = 1'b0;
  logic [ WINDOW_IDX_W-1:0] mark_window;
  logic [WINDOW_ADDR_W-1:0] mark_offset;
  logic [   CSR_ADDR_W-1:2] mark_word;
  logic [     SELECT_W-1:0] mark_select_q;
  logic                     mark_bit_q;
  logic                     aw_fire;
  logic                     w_fire;
  logic                     b_fire;
  logic                     ar_fire;
  logic                     r_fire;
  logic                     ar_mapped;
  logic                     aw_mapped;

  // Start in reset and hold the marks constant
  always_ff @(posedge clk) begin
    started <= 1'b1;
    mark_select_q <= mark_select;
    mark_bit_q <= mark_bit;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (mark_select == mark_select_q && mark_bit == mark_bit_q);
    end
  end

  // The decoder routes an address by its window and map alone. The window
  // select and the three low word bits reach every window, mapped and
  // unmapped, so the other address bits are held at zero.
  function automatic logic [CSR_ADDR_W-1:0] address(input logic [SELECT_W-1:0] select);
    return {select[SELECT_W-1:3], {(WINDOW_ADDR_W - 5) {1'b0}}, select[2:0], 2'b00};
  endfunction

  assign s_awaddr    = address(s_awaddr_select);
  assign s_araddr    = address(s_araddr_select);
  assign mark_addr   = address(mark_select);

  // The decoder moves write data without looking at it, so one data bit is
  // enough to tell the tracked write from the others
  assign s_wdata     = CSR_DATA_W'(s_wdata_bit);
  assign mark_data   = CSR_DATA_W'(mark_bit);
  assign mark_word   = mark_addr[CSR_ADDR_W-1:2];
  assign mark_window = mark_addr[WINDOW_ADDR_W+:WINDOW_IDX_W];
  assign mark_offset = {mark_addr[WINDOW_ADDR_W-1:2], 2'b00};

  assign aw_fire     = s_awvalid && s_awready;
  assign w_fire      = s_wvalid && s_wready;
  assign b_fire      = s_bvalid && s_bready;
  assign ar_fire     = s_arvalid && s_arready;
  assign r_fire      = s_rvalid && s_rready;

  // The map tells which accesses a child answers
  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_ar_map (
      .addr  (s_araddr),
      .mapped(ar_mapped),
      .window()
  );

  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_aw_map (
      .addr  (s_awaddr),
      .mapped(aw_mapped),
      .window()
  );

  // A child sees only the window offset, so it marks an access only while the
  // tracked one is mapped. The marked address is unique within its window while
  // tracked, and an access with the same offset outside the windows never
  // reaches a child.
  track_e read_track;
  track_e write_track;
  logic   read_mapped;
  logic   write_mapped;
  logic   read_marks;
  logic   write_marks;

  assign read_marks  = read_track == TRACK_PAIRED && read_mapped;
  assign write_marks = write_track == TRACK_PAIRED && write_mapped;

  // Children are in-order AXI4-Lite targets with free ready and latency. A child
  // answers the marked access with SLVERR (and read data 1) and every other
  // access with OKAY or EXOKAY (and read data 0), and holds a response until
  // it is taken.
  for (genvar c = 0; c < NUM_WINDOWS; c++) begin : g_child
    logic [        DEPTH-1:0] aw_marks;
    logic [        DEPTH-1:0] w_marks;
    logic [        DEPTH-1:0] ar_marks;
    logic [CHILD_COUNT_W-1:0] aw_stored;
    logic [CHILD_COUNT_W-1:0] w_stored;
    logic [CHILD_COUNT_W-1:0] ar_stored;
    logic                     aw_take;
    logic                     w_take;
    logic                     ar_take;
    logic                     b_take;
    logic                     r_take;
    logic                     b_shown;
    logic                     r_shown;
    logic                     b_exokay_q;
    logic                     r_exokay_q;
    logic                     b_marked;
    logic                     r_marked;

    assign child_awready_gated[c] = child_awready[c] && aw_stored != CHILD_COUNT_W'(DEPTH);
    assign child_wready_gated[c] = child_wready[c] && w_stored != CHILD_COUNT_W'(DEPTH);
    assign child_arready_gated[c] = child_arready[c] && ar_stored != CHILD_COUNT_W'(DEPTH);

    assign aw_take = child_awvalid[c] && child_awready_gated[c];
    assign w_take = child_wvalid[c] && child_wready_gated[c];
    assign ar_take = child_arvalid[c] && child_arready_gated[c];
    assign b_take = child_bvalid[c] && child_bready[c];
    assign r_take = child_rvalid[c] && child_rready[c];

    // Offer a response once the access is held, and keep it until taken
    assign child_bvalid[c] = aw_stored != '0 && w_stored != '0 && (b_shown || child_b_offer[c]);
    assign child_rvalid[c] = ar_stored != '0 && (r_shown || child_r_offer[c]);

    assign b_marked = aw_marks[0] && w_marks[0];
    assign r_marked = ar_marks[0];
    assign child_bresp[c] = b_marked ? RESP_SLVERR :
        (b_shown ? {1'b0, b_exokay_q} : {1'b0, child_b_exokay[c]});
    assign child_rresp[c] = r_marked ? RESP_SLVERR :
        (r_shown ? {1'b0, r_exokay_q} : {1'b0, child_r_exokay[c]});
    assign child_rdata[c] = r_marked ? MARK_RDATA : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_stored <= '0;
        w_stored  <= '0;
        ar_stored <= '0;
        b_shown   <= 1'b0;
        r_shown   <= 1'b0;
      end else begin
        aw_stored <= aw_stored + CHILD_COUNT_W'(aw_take) - CHILD_COUNT_W'(b_take);
        w_stored  <= w_stored + CHILD_COUNT_W'(w_take) - CHILD_COUNT_W'(b_take);
        ar_stored <= ar_stored + CHILD_COUNT_W'(ar_take) - CHILD_COUNT_W'(r_take);
        b_shown   <= child_bvalid[c] && !child_bready[c];
        r_shown   <= child_rvalid[c] && !child_rready[c];
      end
    end

    always_ff @(posedge clk) begin
      b_exokay_q <= child_bresp[c][0];
      r_exokay_q <= child_rresp[c][0];
    end

    // Keep one mark bit per access held, oldest in bit 0
    always_ff @(posedge clk) begin
      logic [DEPTH-1:0] aw_next;
      logic [DEPTH-1:0] w_next;
      logic [DEPTH-1:0] ar_next;
      logic [CHILD_COUNT_W-1:0] aw_left;
      logic [CHILD_COUNT_W-1:0] w_left;
      logic [CHILD_COUNT_W-1:0] ar_left;
      aw_next = b_take ? aw_marks >> 1 : aw_marks;
      w_next  = b_take ? w_marks >> 1 : w_marks;
      ar_next = r_take ? ar_marks >> 1 : ar_marks;
      aw_left = aw_stored - CHILD_COUNT_W'(b_take);
      w_left  = w_stored - CHILD_COUNT_W'(b_take);
      ar_left = ar_stored - CHILD_COUNT_W'(r_take);
      for (int i = 0; i < DEPTH; i++) begin
        if (aw_take && aw_left == CHILD_COUNT_W'(i)) begin
          aw_next[i] = write_marks && mark_window == WINDOW_IDX_W'(c) &&
              child_awaddr == mark_offset;
        end
        if (w_take && w_left == CHILD_COUNT_W'(i)) begin
          w_next[i] = child_wdata == mark_data;
        end
        if (ar_take && ar_left == CHILD_COUNT_W'(i)) begin
          ar_next[i] = read_marks && mark_window == WINDOW_IDX_W'(c) && child_araddr == mark_offset;
        end
      end
      aw_marks <= aw_next;
      w_marks  <= w_next;
      ar_marks <= ar_next;
    end
  end

  // Track one read with the responses still owed ahead of it
  logic [COUNT_W-1:0] reads_owed;
  logic [COUNT_W-1:0] reads_ahead;
  logic               read_pick_now;
  logic               read_done_now;

  assign read_pick_now = ar_fire && read_track == TRACK_IDLE && pick_read;
  assign read_done_now = r_fire && read_track == TRACK_PAIRED && reads_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_owed  <= '0;
      read_track  <= TRACK_IDLE;
      reads_ahead <= '0;
      read_mapped <= 1'b0;
    end else begin
      reads_owed <= reads_owed + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
      if (read_pick_now) begin
        read_track  <= TRACK_PAIRED;
        reads_ahead <= reads_owed - COUNT_W'(r_fire);
        read_mapped <= ar_mapped;
      end else if (read_done_now) begin
        read_track <= TRACK_DONE;
      end else if (r_fire && read_track == TRACK_PAIRED) begin
        reads_ahead <= reads_ahead - 1'b1;
      end
    end
  end

  // Only the tracked read carries the marked address while it is owed
  always_comb begin
    if (started && rst_n && ar_fire) begin
      if (read_pick_now) begin
        assume (s_araddr[CSR_ADDR_W-1:2] == mark_word);
      end else if (read_track != TRACK_DONE) begin
        assume (s_araddr[CSR_ADDR_W-1:2] != mark_word);
      end
    end
  end

  // Track one write from whichever of its AW and W comes first
  logic [COUNT_W-1:0] aw_owed;
  logic [COUNT_W-1:0] w_owed;
  logic [COUNT_W-1:0] partner_wait;
  logic               partner_is_w;
  logic [COUNT_W-1:0] writes_ahead;
  logic               aw_pick_now;
  logic               w_pick_now;
  logic               aw_partner_now;
  logic               w_partner_now;
  logic               write_done_now;
  logic               aw_tracked;
  logic               w_tracked;

  assign aw_pick_now = aw_fire && write_track == TRACK_IDLE && pick_aw && w_owed <= aw_owed;
  assign w_pick_now = w_fire && write_track == TRACK_IDLE && !aw_pick_now && pick_w &&
      aw_owed <= w_owed;

  // A partner arriving with the pick, or later after the others owed ahead of it
  assign w_partner_now = w_fire && ((aw_pick_now && w_owed == aw_owed) ||
      (write_track == TRACK_WAIT && partner_is_w && partner_wait == '0));
  assign aw_partner_now = aw_fire && ((w_pick_now && aw_owed == w_owed) ||
      (write_track == TRACK_WAIT && !partner_is_w && partner_wait == '0));
  assign aw_tracked = aw_pick_now || aw_partner_now;
  assign w_tracked = w_pick_now || w_partner_now;
  assign write_done_now = b_fire && write_track inside {TRACK_WAIT, TRACK_PAIRED} &&
      writes_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_owed <= '0;
      w_owed <= '0;
      write_track <= TRACK_IDLE;
      partner_wait <= '0;
      partner_is_w <= 1'b0;
      writes_ahead <= '0;
      write_mapped <= 1'b0;
    end else begin
      aw_owed <= aw_owed + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_owed  <= w_owed + COUNT_W'(w_fire) - COUNT_W'(b_fire);
      if (aw_tracked) begin
        write_mapped <= aw_mapped;
      end
      if (aw_pick_now || w_pick_now) begin
        writes_ahead <= (aw_pick_now ? aw_owed : w_owed) - COUNT_W'(b_fire);
        partner_is_w <= aw_pick_now;
        if (aw_tracked && w_tracked) begin
          write_track <= TRACK_PAIRED;
        end else begin
          write_track <= TRACK_WAIT;
          partner_wait <= aw_pick_now ? aw_owed - w_owed - COUNT_W'(w_fire) :
              w_owed - aw_owed - COUNT_W'(aw_fire);
        end
      end else begin
        if (write_done_now) begin
          write_track <= TRACK_DONE;
        end else if (write_track == TRACK_WAIT && (aw_partner_now || w_partner_now)) begin
          write_track <= TRACK_PAIRED;
        end else if (write_track == TRACK_WAIT &&
            ((partner_is_w && w_fire) || (!partner_is_w && aw_fire))) begin
          partner_wait <= partner_wait - 1'b1;
        end
        if (b_fire && write_track inside {TRACK_WAIT, TRACK_PAIRED} && writes_ahead != '0) begin
          writes_ahead <= writes_ahead - 1'b1;
        end
      end
    end
  end

  // Only the tracked write carries the marked address and data while it is owed
  always_comb begin
    if (started && rst_n && write_track != TRACK_DONE) begin
      if (aw_fire) begin
        if (aw_tracked) begin
          assume (s_awaddr[CSR_ADDR_W-1:2] == mark_word);
        end else begin
          assume (s_awaddr[CSR_ADDR_W-1:2] != mark_word);
        end
      end
      if (w_fire) begin
        if (w_tracked) begin
          assume (s_wdata == mark_data);
        end else begin
          assume (s_wdata != mark_data);
        end
      end
    end
  end

  // Responses held last cycle
  logic                  b_waiting_q;
  logic [           1:0] bresp_q;
  logic                  r_waiting_q;
  logic [           1:0] rresp_q;
  logic [CSR_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk) begin
    b_waiting_q <= rst_n && s_bvalid && !s_bready;
    bresp_q <= s_bresp;
    r_waiting_q <= rst_n && s_rvalid && !s_rready;
    rresp_q <= s_rresp;
    rdata_q <= s_rdata;
  end

  if (CHECK_READS) begin : g_reads
    // Read responses leave in acceptance order, a DECERR in its own place
    a_read_ahead_unmarked :
    assert property (@(posedge clk) !started || !rst_n ||
        !(r_fire && read_track == TRACK_PAIRED && reads_ahead != '0) ||
        (s_rdata == '0 && s_rresp != RESP_SLVERR));
    a_read_in_place :
    assert property (@(posedge clk) !started || !rst_n || !read_done_now ||
        (read_mapped ? (s_rdata == MARK_RDATA && s_rresp == RESP_SLVERR) :
        (s_rdata == '0 && s_rresp == RESP_DECERR)));

    // A response is presented only when owed, and holds until taken
    a_read_owed :
    assert property (@(posedge clk) !started || !rst_n || !s_rvalid || reads_owed != '0);
    a_read_stable :
    assert property (@(posedge clk) !started || !rst_n || !r_waiting_q ||
        (s_rvalid && s_rresp == rresp_q && s_rdata == rdata_q));

    // Accepted reads stay within the queue depth
    a_read_depth :
    assert property (@(posedge clk) !started || !rst_n || reads_owed <= COUNT_W'(DEPTH));

    // Reach tracked responses of both kinds behind others
    c_read_mapped :
    cover property (@(posedge clk) started && rst_n && read_done_now && read_mapped &&
        reads_owed > COUNT_W'(1));
    c_read_decerr :
    cover property (@(posedge clk) started && rst_n && read_done_now && !read_mapped &&
        reads_owed > COUNT_W'(1));
  end

  if (CHECK_WRITES) begin : g_writes
    // Write responses leave in acceptance order, a DECERR in its own place
    a_write_ahead_unmarked :
    assert property (@(posedge clk) !started || !rst_n ||
        !(b_fire && write_track inside {TRACK_WAIT, TRACK_PAIRED} && writes_ahead != '0) ||
        s_bresp != RESP_SLVERR);
    a_write_in_place :
    assert property (@(posedge clk) !started || !rst_n || !write_done_now ||
        (write_track == TRACK_PAIRED && s_bresp == (write_mapped ? RESP_SLVERR : RESP_DECERR)));

    // A response is presented only when owed, and holds until taken
    a_write_owed :
    assert property (@(posedge clk) !started || !rst_n || !s_bvalid ||
        (aw_owed != '0 && w_owed != '0));
    a_write_stable :
    assert property (@(posedge clk) !started || !rst_n || !b_waiting_q ||
        (s_bvalid && s_bresp == bresp_q));

    // Accepted writes stay within the queue depth
    a_write_depth :
    assert property (@(posedge clk) !started || !rst_n ||
        (aw_owed <= COUNT_W'(DEPTH) && w_owed <= COUNT_W'(DEPTH)));

    // Reach tracked responses of both kinds behind others, and a W ahead of its AW
    c_write_mapped :
    cover property (@(posedge clk) started && rst_n && write_done_now && write_mapped &&
        aw_owed > COUNT_W'(1));
    c_write_decerr :
    cover property (@(posedge clk) started && rst_n && write_done_now && !write_mapped &&
        aw_owed > COUNT_W'(1));
    c_w_first :
    cover property (@(posedge clk) started && rst_n && write_done_now && !partner_is_w);
  end

endmodule
