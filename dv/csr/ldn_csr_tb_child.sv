// AXI4-Lite child with random latency

module ldn_csr_tb_child
  import ldn_csr_tb_pkg::*;
#(
    parameter int unsigned WINDOW = 0,
    parameter int unsigned MAX_OUTSTANDING = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic        awvalid,
    output logic        awready,
    input  logic [11:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        arvalid,
    output logic        arready,
    input  logic [11:0] araddr,
    output logic        rvalid,
    input  logic        rready,
    output logic [31:0] rdata,
    output logic [ 1:0] rresp,

    // Access behind the response on show
    output int b_id,
    output int r_id
);

  typedef struct {
    int          id;
    longint      due;
    logic [1:0]  resp;
    logic [31:0] rdata;
  } answer_t;

  longint         cycle;
  logic    [11:0] aw_offsets[$];
  beat_t          w_beats   [$];
  answer_t        b_answers [$];
  answer_t        r_answers [$];
  answer_t        answer;
  int             id;

  // Accept requests and answer them in order after a random delay
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      aw_offsets.delete();
      w_beats.delete();
      b_answers.delete();
      r_answers.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      b_id    <= -1;
      r_id    <= -1;
    end else begin
      cycle++;

      // Take requests
      if (awvalid && awready) begin
        aw_offsets.push_back(awaddr);
      end
      if (wvalid && wready) begin
        w_beats.push_back('{data: wdata, strb: wstrb});
      end
      while (aw_offsets.size() != 0 && w_beats.size() != 0) begin
        id = take_write(WINDOW, aw_offsets[0], w_beats[0].data, w_beats[0].strb);
        answer.id = id;
        answer.due = cycle + longint'($urandom_range(child_latency_max));
        answer.resp = ($urandom_range(99) < child_error_rate) ? SLVERR : OKAY;
        answer.rdata = '0;
        answer_write(id, answer.resp);
        b_answers.push_back(answer);
        void'(aw_offsets.pop_front());
        void'(w_beats.pop_front());
      end
      if (arvalid && arready) begin
        id = take_read(WINDOW, araddr);
        answer.id = id;
        answer.due = cycle + longint'($urandom_range(child_latency_max));
        answer.resp = ($urandom_range(99) < child_error_rate) ? SLVERR : OKAY;
        answer.rdata = $urandom;
        answer_read(id, answer.resp, answer.rdata);
        r_answers.push_back(answer);
      end

      // Retire responses that were taken
      if (bvalid && bready) begin
        void'(b_answers.pop_front());
      end
      if (rvalid && rready) begin
        void'(r_answers.pop_front());
      end

      // Show the oldest answer once due; a shown answer stays until taken
      if (!(bvalid && !bready)) begin
        bvalid <= b_answers.size() != 0 && b_answers[0].due <= cycle && !child_stall[WINDOW];
        bresp  <= (b_answers.size() != 0) ? b_answers[0].resp : OKAY;
        b_id   <= (b_answers.size() != 0) ? b_answers[0].id : -1;
      end
      if (!(rvalid && !rready)) begin
        rvalid <= r_answers.size() != 0 && r_answers[0].due <= cycle && !child_stall[WINDOW];
        rresp  <= (r_answers.size() != 0) ? r_answers[0].resp : OKAY;
        rdata  <= (r_answers.size() != 0) ? r_answers[0].rdata : '0;
        r_id   <= (r_answers.size() != 0) ? r_answers[0].id : -1;
      end

      // Ready for more while there is room
      awready <= !child_stall[WINDOW] && aw_offsets.size() + b_answers.size() < MAX_OUTSTANDING &&
          $urandom_range(
          99
      ) < child_ready_rate;
      wready <= !child_stall[WINDOW] && w_beats.size() + b_answers.size() < MAX_OUTSTANDING &&
          $urandom_range(
          99
      ) < child_ready_rate;
      arready <= !child_stall[WINDOW] && r_answers.size() < MAX_OUTSTANDING && $urandom_range(
          99
      ) < child_ready_rate;
    end
  end

endmodule
