// Exhaustion record engine

module ldn_event
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input  logic                 clk,
    input  logic                 rst_n,
           ldn_evt_if.sink       records,
           ldn_resv_if.owner     resv,
           ldn_reg_if.target     regs,
           ldn_axi_wr_if.manager axi,
    output logic                 error,
    output logic                 drop
);

  // Records that can be queued or held at once bound the spread of live
  // sequence numbers, and one more bit orders them across the wrap.
  localparam int unsigned LIVE_RECORDS = NUM_TIERS * (RECORD_QUEUE_DEPTH + 2) + 1;
  localparam int unsigned SEQ_W = $clog2(LIVE_RECORDS) + 1;
  localparam int unsigned SEQ_LSB = RECORD_W - KEY_TAG_W - RECORD_RSVD_W;

  // One cycle of accept latency below, so one more record of hold slack
  localparam int unsigned HOLD_THRESHOLD = RESV_HOLD_MARGIN + 1;

  localparam int unsigned BURST_RECORDS = 8;
  localparam int unsigned TALLY_W = $clog2(BURST_RECORDS + 1);

  if (SEQ_W > RECORD_RSVD_W) begin : g_seq_too_wide
    $error("ldn_event: sequence number does not fit the record's reserved field");
  end

  // Input stage
  logic                                accept_q;
  logic                                slot_q;
  logic    [ NUM_TIERS-1:0]            valid_q;
  record_t [ NUM_TIERS-1:0]            record_q;
  logic    [     SEQ_W-1:0]            seq;

  // Queues and merge
  logic    [ NUM_TIERS-1:0]            head_valid;
  record_t [ NUM_TIERS-1:0]            head_record;
  logic    [ NUM_TIERS-1:0]            settled;
  logic    [ NUM_TIERS-1:0]            low;
  logic    [ NUM_TIERS-1:0]            winner;
  logic    [ NUM_TIERS-1:0]            pop;
  logic    [ NUM_TIERS-1:0][SEQ_W-1:0] head_seq;
  logic                                load;
  record_t                             chosen;

  // Dispatch
  logic                                head_full;
  record_t                             head;
  record_t                             outgoing;
  logic                                take;
  logic                                issue;
  logic                                drop_now;
  logic                                drop_q;
  logic                                open;
  logic                                ring_full;
  logic                                write_busy;
  logic    [AXI_ADDR_W-1:0]            record_addr;
  logic                                record_cut;
  logic                                head_full_next;
  logic                                stop;
  logic                                push_ready;
  logic                                complete;
  logic    [   TALLY_W-1:0]            complete_count;
  logic                                complete_error;
  logic                                dma_idle;

  // Register the pipeline's records and the accept strobe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      slot_q   <= 1'b0;
      valid_q  <= '0;
    end else begin
      accept_q <= resv.accept;
      slot_q   <= records.slot;
      valid_q  <= records.slot ? records.valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (records.slot) begin
      record_q <= records.record;
    end
  end

  // Number every slot that carries a record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '0;
    end else if (slot_q && valid_q != '0) begin
      seq <= seq + 1'b1;
    end
  end

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    record_t stamped;

    // Carry the sequence number in the reserved field while queued
    always_comb begin
      stamped = record_q[t];
      stamped.reserved = RECORD_RSVD_W'(seq);
    end

    ldn_event_queue #(
        .DEPTH         (RECORD_QUEUE_DEPTH),
        .HOLD_THRESHOLD(HOLD_THRESHOLD),
        .SEQ_LSB       (SEQ_LSB),
        .SEQ_W         (SEQ_W)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .reserve     (accept_q),
        .release_slot(slot_q && !valid_q[t]),
        .write       (slot_q && valid_q[t]),
        .write_record(stamped),
        .pop         (pop[t]),
        .head_valid  (head_valid[t]),
        .head_record (head_record[t]),
        .head_seq    (head_seq[t]),
        .settled     (settled[t]),
        .low         (low[t])
    );
  end

  // Registered hold: every tier keeps room for the slots in flight
  assign resv.hold = |low;

  // Pick the oldest head, lowest tier first within a slot
  always_comb begin
    logic [SEQ_W-1:0] diff;
    for (int t = 0; t < NUM_TIERS; t++) begin
      winner[t] = head_valid[t];
      for (int u = 0; u < NUM_TIERS; u++) begin
        diff = head_seq[t] - head_seq[u];
        if (u != t && head_valid[u]) begin
          if (u < t) begin
            winner[t] = winner[t] && diff[SEQ_W-1];
          end else begin
            winner[t] = winner[t] && (diff[SEQ_W-1] || diff == '0);
          end
        end
      end
    end
  end

  always_comb begin
    chosen = '0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      if (winner[t]) begin
        chosen = head_record[t];
      end
    end
  end

  // Merge only when every tier shows its oldest record or has none
  assign load = (&settled) && (|head_valid) && (!head_full || take);
  assign pop  = load ? winner : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_full <= 1'b0;
    end else if (load) begin
      head_full <= 1'b1;
    end else if (take) begin
      head_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head <= chosen;
    end
  end

  // Issue, drop or wait while a register write settles
  assign drop_now = head_full && !write_busy && (!open || ring_full);
  assign issue = head_full && !write_busy && open && !ring_full && push_ready;
  assign take = drop_now || issue;

  always_comb begin
    outgoing = head;
    outgoing.reserved = '0;
  end

  // Tell the DMA whether a record follows, and when the burst must close
  assign head_full_next = load || (head_full && !take);
  assign stop = !open || drop_now;

  ldn_event_regs #(
      .TALLY_W(TALLY_W)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .issue         (issue),
      .drop          (drop_now),
      .complete      (complete),
      .complete_count(complete_count),
      .complete_error(complete_error),
      .dma_idle      (dma_idle),
      .open          (open),
      .ring_full     (ring_full),
      .write_busy    (write_busy),
      .record_addr   (record_addr),
      .record_cut    (record_cut),
      .error         (error)
  );

  ldn_event_dma #(
      .BURST_RECORDS(BURST_RECORDS)
  ) u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (issue),
      .push_addr     (record_addr),
      .push_record   (outgoing),
      .push_cut      (record_cut),
      .push_ready    (push_ready),
      .more          (head_full_next),
      .stop          (stop),
      .complete      (complete),
      .complete_count(complete_count),
      .complete_error(complete_error),
      .idle          (dma_idle),
      .axi           (axi)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_now;
    end
  end

  assign drop = drop_q;

endmodule
