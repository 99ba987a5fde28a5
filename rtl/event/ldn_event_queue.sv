// Record queue of one tier

module ldn_event_queue
  import ldn_pkg::*;
#(
    parameter int unsigned DEPTH = RECORD_QUEUE_DEPTH,
    parameter int unsigned HOLD_THRESHOLD = RESV_HOLD_MARGIN + 1,
    parameter int unsigned SEQ_LSB = 0,
    parameter int unsigned SEQ_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                reserve,
    input  logic                release_slot,
    input  logic                write,
    input  logic [RECORD_W-1:0] write_record,
    input  logic                pop,
    output logic                head_valid,
    output logic [RECORD_W-1:0] head_record,
    output logic [   SEQ_W-1:0] head_seq,
    output logic                settled,
    output logic                low
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FREE_W = $clog2(DEPTH + 1);
  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned PREFETCH_FREE_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned BANKS = 2;

  logic [          PTR_W-1:0] write_ptr;
  logic [          PTR_W-1:0] read_ptr;
  logic [         FREE_W-1:0] stored;
  logic [         FREE_W-1:0] free;
  logic [         FREE_W-1:0] free_next;
  logic                       read;
  logic                       read_pending;
  logic                       read_bank;
  logic [       RECORD_W-1:0] read_data;
  logic [       RECORD_W-1:0] bank_data      [BANKS];
  logic [          BANKS-1:0] bank_write;
  logic [          BANKS-1:0] bank_read;
  logic                       prefetch_full;
  logic                       prefetch_empty;
  logic [PREFETCH_FREE_W-1:0] prefetch_count;
  logic [          SEQ_W-1:0] read_seq;
  logic [          SEQ_W-1:0] second_seq;

  // Keep even and odd records in separate banks so that the read-ahead can use one bank
  // while a record is written to the other. With one tier, a single port would need a write
  // and a read in every two cycles, with no cycle to spare, to keep W busy.
  assign read = (stored != '0) && !(write && write_ptr[0] == read_ptr[0]) &&
      (read_pending ? (prefetch_count == '0) : !prefetch_full);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_write[b] = write && (write_ptr[0] == 1'(b));
    assign bank_read[b]  = read && (read_ptr[0] == 1'(b));

    ldn_sram #(
        .DEPTH(DEPTH / BANKS),
        .WIDTH(RECORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_write[b] || bank_read[b]),
        .we   (bank_write[b]),
        .addr (bank_write[b] ? write_ptr[PTR_W-1:1] : read_ptr[PTR_W-1:1]),
        .wdata(write_record),
        .rdata(bank_data[b])
    );
  end

  // Select the bank that was read
  always_ff @(posedge clk) begin
    if (read) begin
      read_bank <= read_ptr[0];
    end
  end

  assign read_data = bank_data[read_bank];

  // Track pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + FREE_W'(write) - FREE_W'(read);
      read_pending <= read;
    end
  end

  ldn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data(read_data),
      .full     (prefetch_full),
      .pop      (pop),
      .pop_data (head_record),
      .empty    (prefetch_empty),
      .count    (prefetch_count)
  );

  assign head_valid = !prefetch_empty;

  // Shadow the read-ahead buffer's sequence numbers in flops, head first, so that the
  // merge compares them without the buffer's read mux in front
  assign read_seq   = read_data[SEQ_LSB+:SEQ_W];

  always_ff @(posedge clk) begin
    if (read_pending && (pop ? prefetch_count == 1 : prefetch_count == 0)) begin
      head_seq <= read_seq;
    end else if (pop) begin
      head_seq <= second_seq;
    end
    if (read_pending && (pop ? prefetch_count == 2 : prefetch_count == 1)) begin
      second_seq <= read_seq;
    end
  end

  // A tier is settled when its oldest record is visible or it holds none
  assign settled   = !prefetch_empty || (stored == '0 && !read_pending);

  // Count records neither reserved nor stored in the RAM
  assign free_next = free - FREE_W'(reserve) + FREE_W'(release_slot) + FREE_W'(read);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= FREE_W'(DEPTH);
      low  <= 1'b0;
    end else begin
      free <= free_next;
      low  <= free_next < FREE_W'(HOLD_THRESHOLD);
    end
  end

endmodule
