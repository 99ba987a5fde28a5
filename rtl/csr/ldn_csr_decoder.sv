// Ordered-response register decoder

module ldn_csr_decoder
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned DEPTH = ORDER_DEPTH,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Upstream AXI4-Lite
    input  logic                  s_awvalid,
    output logic                  s_awready,
    input  logic [CSR_ADDR_W-1:0] s_awaddr,
    input  logic                  s_wvalid,
    output logic                  s_wready,
    input  logic [CSR_DATA_W-1:0] s_wdata,
    input  logic [CSR_STRB_W-1:0] s_wstrb,
    output logic                  s_bvalid,
    input  logic                  s_bready,
    output logic [           1:0] s_bresp,
    input  logic                  s_arvalid,
    output logic                  s_arready,
    input  logic [CSR_ADDR_W-1:0] s_araddr,
    output logic                  s_rvalid,
    input  logic                  s_rready,
    output logic [CSR_DATA_W-1:0] s_rdata,
    output logic [           1:0] s_rresp,

    // One AXI4-Lite child per window
    output logic [  NUM_WINDOWS-1:0]                 child_awvalid,
    input  logic [  NUM_WINDOWS-1:0]                 child_awready,
    output logic [WINDOW_ADDR_W-1:0]                 child_awaddr,
    output logic [  NUM_WINDOWS-1:0]                 child_wvalid,
    input  logic [  NUM_WINDOWS-1:0]                 child_wready,
    output logic [   CSR_DATA_W-1:0]                 child_wdata,
    output logic [   CSR_STRB_W-1:0]                 child_wstrb,
    input  logic [  NUM_WINDOWS-1:0]                 child_bvalid,
    output logic [  NUM_WINDOWS-1:0]                 child_bready,
    input  logic [  NUM_WINDOWS-1:0][           1:0] child_bresp,
    output logic [  NUM_WINDOWS-1:0]                 child_arvalid,
    input  logic [  NUM_WINDOWS-1:0]                 child_arready,
    output logic [WINDOW_ADDR_W-1:0]                 child_araddr,
    input  logic [  NUM_WINDOWS-1:0]                 child_rvalid,
    output logic [  NUM_WINDOWS-1:0]                 child_rready,
    input  logic [  NUM_WINDOWS-1:0][CSR_DATA_W-1:0] child_rdata,
    input  logic [  NUM_WINDOWS-1:0][           1:0] child_rresp
);

  localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam logic [FILL_W-1:0] FULL = FILL_W'(DEPTH);

  typedef struct packed {
    logic                     mapped;
    logic [WINDOW_IDX_W-1:0]  window;
    logic [WINDOW_ADDR_W-1:0] addr;
  } target_t;

  typedef struct packed {
    target_t               target;
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_STRB_W-1:0] strb;
  } write_entry_t;

  // Holding registers
  logic                            aw_hold_valid;
  logic         [  CSR_ADDR_W-1:0] aw_hold_addr;
  logic                            w_hold_valid;
  logic         [  CSR_DATA_W-1:0] w_hold_data;
  logic         [  CSR_STRB_W-1:0] w_hold_strb;

  // Order queues
  write_entry_t                    write_queue        [DEPTH];
  target_t                         read_queue         [DEPTH];
  logic         [       PTR_W-1:0] write_tail;
  logic         [       PTR_W-1:0] write_issue;
  logic         [       PTR_W-1:0] write_head;
  logic         [       PTR_W-1:0] read_tail;
  logic         [       PTR_W-1:0] read_issue;
  logic         [       PTR_W-1:0] read_head;
  logic                            aw_sent;
  logic                            w_sent;

  logic         [      FILL_W-1:0] write_fill;
  logic         [      FILL_W-1:0] read_fill;
  logic                            write_full;
  logic                            pair_fire;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            ar_fire;
  target_t                         aw_target;
  target_t                         ar_target;

  write_entry_t                    write_issue_entry;
  logic         [ NUM_WINDOWS-1:0] write_issue_select;
  logic         [ NUM_WINDOWS-1:0] write_head_select;
  logic         [ NUM_WINDOWS-1:0] read_issue_select;
  logic         [ NUM_WINDOWS-1:0] read_head_select;
  logic                            write_head_mapped;
  logic         [WINDOW_IDX_W-1:0] write_head_window;
  target_t                         read_issue_entry;
  logic                            read_head_mapped;
  logic         [WINDOW_IDX_W-1:0] read_head_window;
  logic                            write_waiting;
  logic                            write_issued;
  logic                            read_waiting;
  logic                            read_issued;
  logic                            aw_done;
  logic                            w_done;
  logic                            write_issue_step;
  logic                            read_issue_step;
  logic                            b_fire;
  logic                            r_fire;

  // Decode once, as each access enters its queue
  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_aw_map (
      .addr  (aw_hold_addr),
      .mapped(aw_target.mapped),
      .window(aw_target.window)
  );

  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_ar_map (
      .addr  (s_araddr),
      .mapped(ar_target.mapped),
      .window(ar_target.window)
  );

  // Children see word-aligned offsets
  assign aw_target.addr = {aw_hold_addr[WINDOW_ADDR_W-1:2], 2'b00};
  assign ar_target.addr = {s_araddr[WINDOW_ADDR_W-1:2], 2'b00};

  // Queue occupancy
  assign write_fill = FILL_W'(write_tail - write_head);
  assign read_fill = FILL_W'(read_tail - read_head);
  assign write_full = (write_fill == FULL);
  assign write_waiting = (write_issue != write_tail);
  assign write_issued = (write_head != write_issue);
  assign read_waiting = (read_issue != read_tail);
  assign read_issued = (read_head != read_issue);

  // A held AW or W reserves a write queue entry, so at most DEPTH writes are accepted
  assign pair_fire = aw_hold_valid && w_hold_valid && !write_full;
  assign s_awready = (!aw_hold_valid || pair_fire) &&
      (write_fill + FILL_W'(aw_hold_valid) < FULL);
  assign s_wready = (!w_hold_valid || pair_fire) &&
      (write_fill + FILL_W'(w_hold_valid) < FULL);
  assign s_arready = (read_fill < FULL);
  assign aw_fire = s_awvalid && s_awready;
  assign w_fire = s_wvalid && s_wready;
  assign ar_fire = s_arvalid && s_arready;

  // Hold AW and W until they pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_valid <= 1'b0;
      w_hold_valid  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_hold_valid <= 1'b1;
      end else if (pair_fire) begin
        aw_hold_valid <= 1'b0;
      end
      if (w_fire) begin
        w_hold_valid <= 1'b1;
      end else if (pair_fire) begin
        w_hold_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_hold_addr <= s_awaddr;
    end
    if (w_fire) begin
      w_hold_data <= s_wdata;
      w_hold_strb <= s_wstrb;
    end
  end

  // Store entries at the tails
  always_ff @(posedge clk) begin
    if (pair_fire) begin
      write_queue[write_tail[SLOT_W-1:0]] <= '{
          target: aw_target,
          data: w_hold_data,
          strb: w_hold_strb
      };
    end
    if (ar_fire) begin
      read_queue[read_tail[SLOT_W-1:0]] <= ar_target;
    end
  end

  assign write_issue_entry = write_queue[write_issue[SLOT_W-1:0]];
  assign write_head_mapped = write_queue[write_head[SLOT_W-1:0]].target.mapped;
  assign write_head_window = write_queue[write_head[SLOT_W-1:0]].target.window;
  assign read_issue_entry = read_queue[read_issue[SLOT_W-1:0]];
  assign read_head_mapped = read_queue[read_head[SLOT_W-1:0]].mapped;
  assign read_head_window = read_queue[read_head[SLOT_W-1:0]].window;

  // Select the child of each position; the window field has one code beyond the children
  assign write_issue_select = write_issue_entry.target.mapped ?
      NUM_WINDOWS'(1) << write_issue_entry.target.window : '0;
  assign read_issue_select = read_issue_entry.mapped ?
      NUM_WINDOWS'(1) << read_issue_entry.window : '0;
  assign write_head_select = write_head_mapped ? NUM_WINDOWS'(1) << write_head_window : '0;
  assign read_head_select = read_head_mapped ? NUM_WINDOWS'(1) << read_head_window : '0;

  // Issue writes one at a time; AW and W may go in different cycles
  assign child_awvalid = (write_waiting && !aw_sent) ? write_issue_select : '0;
  assign child_wvalid = (write_waiting && !w_sent) ? write_issue_select : '0;
  assign child_awaddr = write_issue_entry.target.addr;
  assign child_wdata = write_issue_entry.data;
  assign child_wstrb = write_issue_entry.strb;
  assign aw_done = aw_sent || |(child_awvalid & child_awready);
  assign w_done = w_sent || |(child_wvalid & child_wready);
  assign write_issue_step = write_waiting &&
      (!write_issue_entry.target.mapped || (aw_done && w_done));

  // Issue reads one at a time
  assign child_arvalid = read_waiting ? read_issue_select : '0;
  assign child_araddr = read_issue_entry.addr;
  assign read_issue_step = read_waiting &&
      (!read_issue_entry.mapped || |(child_arvalid & child_arready));

  // Answer from the head: its child alone sees READY, and an unmapped entry answers DECERR
  assign child_bready = (write_issued && s_bready) ? write_head_select : '0;
  assign s_bvalid = write_issued &&
      (!write_head_mapped || |(child_bvalid & write_head_select));

  always_comb begin
    s_bresp = RESP_DECERR;
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (write_head_select[i]) begin
        s_bresp = child_bresp[i];
      end
    end
  end

  assign child_rready = (read_issued && s_rready) ? read_head_select : '0;
  assign s_rvalid = read_issued &&
      (!read_head_mapped || |(child_rvalid & read_head_select));

  always_comb begin
    s_rresp = RESP_DECERR;
    s_rdata = '0;
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (read_head_select[i]) begin
        s_rresp = child_rresp[i];
        s_rdata = child_rdata[i];
      end
    end
  end

  assign b_fire = s_bvalid && s_bready;
  assign r_fire = s_rvalid && s_rready;

  // Move the three positions of each queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_tail <= '0;
      write_issue <= '0;
      write_head <= '0;
      read_tail <= '0;
      read_issue <= '0;
      read_head <= '0;
      aw_sent <= 1'b0;
      w_sent <= 1'b0;
    end else begin
      if (pair_fire) begin
        write_tail <= write_tail + 1'b1;
      end
      if (write_issue_step) begin
        write_issue <= write_issue + 1'b1;
        aw_sent <= 1'b0;
        w_sent <= 1'b0;
      end else begin
        aw_sent <= aw_done;
        w_sent  <= w_done;
      end
      if (b_fire) begin
        write_head <= write_head + 1'b1;
      end
      if (ar_fire) begin
        read_tail <= read_tail + 1'b1;
      end
      if (read_issue_step) begin
        read_issue <= read_issue + 1'b1;
      end
      if (r_fire) begin
        read_head <= read_head + 1'b1;
      end
    end
  end

endmodule
