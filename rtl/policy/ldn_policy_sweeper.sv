// Policy anchor sweeper and time gate pass

module ldn_policy_sweeper
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    ldn_time_if.policy time_base,

    // Pause for a policy write
    input  logic pause_req,
    output logic paused,

    // Table access during initialization or while paused
    input  logic                          ext_read,
    input  logic                          ext_write,
    input  logic       [ANCHOR_ROW_W-1:0] ext_row,
    input  sweep_row_t                    ext_wdata,
    output sweep_row_t                    table_rdata,

    // Anchor row writes to every tier copy
    output logic        [ANCHOR_COPIES-1:0] anchor_we,
    output logic        [ ANCHOR_ROW_W-1:0] anchor_row,
    output anchor_row_t                     anchor_wdata,

    // Pass progress
    output logic                    visit,
    output logic [ANCHOR_ROW_W-1:0] visit_row,
    output logic                    gate_running
);

  // Start every gate pass 14 cycles after its gate beat's handshake. By then the gate beat
  // has read its policies and the rows of an abandoned pass have landed, and the fixed
  // start gives the hold its fixed length.
  localparam int unsigned GATE_DRAIN_CYCLES = STAGE_TIER - 2;
  localparam int unsigned DRAIN_W = $clog2(GATE_DRAIN_CYCLES + 1);

  typedef struct packed {
    logic [ANCHOR_ROW_W-1:0] row;
    logic                    last;
    logic                    gate;
    logic                    odd;
  } row_tag_t;

  // Pass state
  logic                            started;
  logic                            phase;
  logic                            pass_active;
  logic                            pass_gate;
  logic         [ANCHOR_ROW_W-1:0] pass_row;
  logic         [        TS_W-1:0] pass_time;
  logic         [        TS_W-1:0] last_time;
  logic         [        TS_W-1:0] now_max;
  logic         [        TS_W-1:0] publish_time;
  logic         [        TS_W-1:0] t_done_q;

  // Time gate state
  logic                            gate_req_q;
  logic         [        TS_W-1:0] gate_ts_q;
  logic         [        TS_W-1:0] gate_now_q;
  logic                            gate_busy_q;
  logic                            gate_hit;
  logic                            gate_start;
  logic         [        TS_W-1:0] gate_time;
  logic         [        TS_W-1:0] gate_now;
  logic         [     DRAIN_W-1:0] drain_count;

  // Row pipeline
  logic                            issue;
  logic                            issue_last;
  logic                            read_valid_1;
  logic                            read_valid_2;
  row_tag_t                        read_tag_1;
  row_tag_t                        read_tag_2;
  logic         [        TS_W-1:0] read_time_1;
  logic         [        TS_W-1:0] read_time_2;
  sweep_row_t                      sweep_rdata;
  logic                            feed_valid;
  sweep_entry_t                    feed_entry;
  logic         [        TS_W-1:0] feed_time;
  row_tag_t                        feed_tag;
  logic                            advance_valid;
  sweep_entry_t                    advance_entry;
  logic                            advance_changed;
  row_tag_t                        advance_tag;
  logic                            advance_busy;
  sweep_entry_t                    even_entry;
  logic                            even_changed;
  logic                            row_done;
  logic                            row_write;
  sweep_row_t                      row_wdata;
  logic                            second_valid;
  logic                            second_write;
  logic                            second_last;
  logic                            second_gate;
  logic         [ANCHOR_ROW_W-1:0] second_row;
  anchor_row_t                     second_wdata;
  logic                            pipe_busy;

  // Give the table port to outside access first, then row writes, then pass reads
  logic                            table_ce;
  logic                            table_we;
  logic         [ANCHOR_ROW_W-1:0] table_addr;
  sweep_row_t                      table_wdata;

  assign table_ce = ext_read || ext_write || row_write || issue;
  assign table_we = ext_write || row_write;
  assign table_addr = (ext_read || ext_write) ? ext_row : row_write ? advance_tag.row : pass_row;
  assign table_wdata = ext_write ? ext_wdata : row_wdata;

  ldn_sram #(
      .DEPTH(ANCHOR_ROWS),
      .WIDTH($bits(sweep_row_t))
  ) u_table (
      .clk  (clk),
      .ce   (table_ce),
      .we   (table_we),
      .addr (table_addr),
      .wdata(table_wdata),
      .rdata(sweep_rdata)
  );

  assign table_rdata = sweep_rdata;

  // Reads go out on even cycles and row writes land on odd ones
  assign issue = enable && pass_active && !phase && !pause_req && !(gate_busy_q && !gate_running);
  assign issue_last = (pass_row == '1);

  assign gate_hit = enable && gate_req_q && !gate_busy_q;
  assign gate_start = gate_busy_q && !gate_running && !pass_active && !pipe_busy && !pause_req
      && (drain_count == '0);

  // Run passes and the time gate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      phase <= 1'b0;
      pass_active <= 1'b0;
      pass_gate <= 1'b0;
      pass_row <= '0;
      pass_time <= '0;
      last_time <= '0;
      now_max <= '0;
      publish_time <= '0;
      t_done_q <= '0;
      gate_req_q <= 1'b0;
      gate_ts_q <= '0;
      gate_now_q <= '0;
      gate_busy_q <= 1'b0;
      gate_running <= 1'b0;
      gate_time <= '0;
      gate_now <= '0;
      drain_count <= '0;
    end else begin
      phase <= !phase;
      now_max <= (time_base.now > last_time) ? time_base.now : last_time;
      gate_req_q <= time_base.gate_req;
      gate_ts_q <= time_base.gate_ts;
      gate_now_q <= time_base.gate_now;
      if (drain_count != '0) begin
        drain_count <= drain_count - 1'b1;
      end

      // Start the first pass once the tables are initialized
      if (enable && !started) begin
        started <= 1'b1;
        pass_active <= 1'b1;
        pass_gate <= 1'b0;
        pass_row <= '0;
        pass_time <= now_max;
        last_time <= now_max;
      end

      // Step through the rows and chain a normal pass after every pass
      if (issue) begin
        pass_row <= pass_row + 1'b1;
        if (issue_last) begin
          publish_time <= pass_time;
          pass_gate <= 1'b0;
          pass_time <= now_max;
          last_time <= now_max;
        end
      end

      // Publish the reference time once the last row has landed in both copies
      if (second_last) begin
        t_done_q <= publish_time;
        if (second_gate) begin
          gate_busy_q  <= 1'b0;
          gate_running <= 1'b0;
        end
      end

      // Abandon a normal pass for a gate beat. Its T is at most the now before the gate
      // beat, so the anchors it has moved still lie at or below that now.
      if (gate_hit) begin
        gate_busy_q <= 1'b1;
        gate_time   <= gate_ts_q;
        gate_now    <= gate_now_q;
        drain_count <= DRAIN_W'(GATE_DRAIN_CYCLES);
        if (!pass_gate) begin
          pass_active <= 1'b0;
        end
      end

      // Run the gate pass from row 0 with its first read in the next cycle
      if (gate_start) begin
        gate_running <= 1'b1;
        pass_active <= 1'b1;
        pass_gate <= 1'b1;
        pass_row <= '0;
        pass_time <= gate_time;
        last_time <= gate_time;
        phase <= 1'b0;
      end
    end
  end

  assign time_base.t_done = t_done_q;
  assign time_base.gate_busy = gate_busy_q;

  // Feed the two halves of a row read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_1 <= 1'b0;
      read_valid_2 <= 1'b0;
      feed_valid   <= 1'b0;
    end else begin
      read_valid_1 <= issue;
      read_valid_2 <= read_valid_1;
      feed_valid   <= read_valid_1 || read_valid_2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_tag_1  <= '{row: pass_row, last: issue_last, gate: pass_gate, odd: 1'b0};
      read_time_1 <= pass_time;
    end
    read_tag_2  <= read_tag_1;
    read_time_2 <= read_time_1;
    if (read_valid_2) begin
      feed_entry <= sweep_rdata[1];
      feed_tag <= read_tag_2;
      feed_tag.odd <= 1'b1;
      feed_time <= read_time_2;
    end else begin
      feed_entry <= sweep_rdata[0];
      feed_tag   <= read_tag_1;
      feed_time  <= read_time_1;
    end
  end

  ldn_policy_advance #(
      .TAG_W($bits(row_tag_t))
  ) u_advance (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (feed_valid),
      .in_entry   (feed_entry),
      .in_ref_time(feed_time),
      .in_gate    (feed_tag.gate),
      .in_tag     (feed_tag),
      .gate_now   (gate_now),
      .gate_time  (gate_time),
      .out_valid  (advance_valid),
      .out_entry  (advance_entry),
      .out_changed(advance_changed),
      .out_tag    (advance_tag),
      .busy       (advance_busy)
  );

  // Pair the two policies of a row
  always_ff @(posedge clk) begin
    if (advance_valid && !advance_tag.odd) begin
      even_entry   <= advance_entry;
      even_changed <= advance_changed;
    end
  end

  assign row_done  = advance_valid && advance_tag.odd;
  assign row_write = row_done && (advance_changed || even_changed);
  assign row_wdata = '{advance_entry, even_entry};

  // Write copy 1 one cycle after copy 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
      second_write <= 1'b0;
      second_last  <= 1'b0;
      second_gate  <= 1'b0;
    end else begin
      second_valid <= row_done;
      second_write <= row_write;
      second_last  <= row_done && advance_tag.last;
      second_gate  <= advance_tag.gate;
    end
  end

  always_ff @(posedge clk) begin
    second_row   <= advance_tag.row;
    second_wdata <= '{advance_entry.anchor, even_entry.anchor};
  end

  assign anchor_we = {second_write, row_write};
  assign anchor_row = second_write ? second_row : advance_tag.row;
  assign anchor_wdata = second_write ? second_wdata : anchor_row_t'{
          advance_entry.anchor,
          even_entry.anchor
      };

  assign pipe_busy = read_valid_1 || read_valid_2 || feed_valid || advance_busy || second_valid;
  assign paused = pause_req && !pipe_busy && !gate_running;

  assign visit = issue;
  assign visit_row = pass_row;

endmodule
