// Register port test model

package ldn_csr_tb_pkg;

  import ldn_tb_check_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int unsigned WINDOWS = 7;

  // One access as the test expects to see it answered
  typedef struct {
    int unsigned id;
    logic [15:0] addr;
    bit          mapped;
    int unsigned window;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          visible;
    bit          issued;
    bit          answered;
    logic [1:0]  resp;
    logic [31:0] rdata;
  } access_t;

  typedef struct {
    logic [15:0] addr;
    bit          preset;
    logic [1:0]  resp;
    logic [31:0] rdata;
  } request_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
  } beat_t;

  // Build options seen by the model
  bit has_event = 1'b1;
  bit has_stats = 1'b1;
  bit [WINDOWS-1:0] visible_windows = '1;

  // Children see accesses in acceptance order across windows, not only within each one
  bit global_issue_order = 1'b1;

  // Stimulus waiting for the manager
  request_t aw_stimulus[$];
  beat_t w_stimulus[$];
  request_t ar_stimulus[$];

  // Accepted but not yet paired
  request_t aw_accepted[$];
  beat_t w_accepted[$];

  // Expected order of each direction
  access_t writes[$];
  access_t reads[$];
  int unsigned next_id = 0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned decerr_seen = 0;

  // Manager pacing, in percent per cycle
  int unsigned aw_rate = 70;
  int unsigned w_rate = 70;
  int unsigned ar_rate = 70;
  int unsigned b_ready_rate = 80;
  int unsigned r_ready_rate = 80;

  // Child pacing: request ready rate, answer latency, error rate, windows told to hold back
  int unsigned child_ready_rate = 70;
  int unsigned child_latency_max = 12;
  int unsigned child_error_rate = 20;
  bit [WINDOWS-1:0] child_stall = '0;

  // Map an address to its window, from the register map tables
  function automatic bit decode(input logic [15:0] addr, output int unsigned window);
    int unsigned offset;
    offset = int'(addr[11:0]) & ~3;
    window = int'(addr[15:12]);
    case (window)
      0: return offset inside {'h000, 'h004, 'h008, 'h010, 'h014, 'h018, 'h01C};
      1:
      return offset < 'h040 || (offset >= 'h080 && offset < 'h090) ||
          (offset >= 'h100 && offset < 'h300 && offset % 'h20 < 'h18);
      2: return offset <= 'h01C;
      3: return offset <= 'h028;
      4: return offset <= 'h018 || (offset >= 'h100 && offset < 'h160 && offset % 'h20 <= 'h14);
      5: return has_event && offset <= 'h01C;
      6:
      return has_stats && (offset == 'h000 || offset == 'h004 || (offset >= 'h010 && offset <= 'h02C));
      default: return 1'b0;
    endcase
  endfunction

  // Queue stimulus; an unmapped address is expected to answer DECERR
  function automatic void send_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb = 4'hF, input bit preset = 1'b0,
                                     input logic [1:0] resp = OKAY);
    request_t request;
    beat_t beat;
    int unsigned window;
    request = '{addr: addr, preset: preset, resp: resp, rdata: '0};
    if (!decode(addr, window)) begin
      request.preset = 1'b1;
      request.resp   = DECERR;
    end
    beat = '{data: data, strb: strb};
    aw_stimulus.push_back(request);
    w_stimulus.push_back(beat);
  endfunction

  function automatic void send_read(input logic [15:0] addr, input bit preset = 1'b0,
                                    input logic [31:0] rdata = '0, input logic [1:0] resp = OKAY);
    request_t request;
    int unsigned window;
    request = '{addr: addr, preset: preset, resp: resp, rdata: rdata};
    if (!decode(addr, window)) begin
      request = '{addr: addr, preset: 1'b1, resp: DECERR, rdata: '0};
    end
    ar_stimulus.push_back(request);
  endfunction

  // Turn a request into an expected access
  function automatic access_t new_access(input request_t request, input beat_t beat);
    access_t access;
    access.id = next_id++;
    access.addr = request.addr;
    access.mapped = decode(request.addr, access.window);
    access.data = beat.data;
    access.strb = beat.strb;
    access.visible = access.mapped && !request.preset && visible_windows[access.window];
    access.issued = 1'b0;
    access.answered = request.preset;
    access.resp = request.resp;
    access.rdata = request.rdata;
    return access;
  endfunction

  // Upstream handshakes; AW and W pair in acceptance order
  function automatic void accept_aw();
    aw_accepted.push_back(aw_stimulus.pop_front());
    pair_writes();
  endfunction

  function automatic void accept_w();
    w_accepted.push_back(w_stimulus.pop_front());
    pair_writes();
  endfunction

  function automatic void pair_writes();
    while (aw_accepted.size() != 0 && w_accepted.size() != 0) begin
      writes.push_back(new_access(aw_accepted.pop_front(), w_accepted.pop_front()));
    end
  endfunction

  function automatic void accept_ar();
    beat_t none;
    none = '{data: '0, strb: '0};
    reads.push_back(new_access(ar_stimulus.pop_front(), none));
  endfunction

  // A child sees an access: it must be the oldest one not yet issued to its window, and with
  // global_issue_order no older access that a child can see may still wait
  function automatic int take(ref access_t queue[$], input bit write, input int unsigned window,
                              input logic [11:0] offset, input logic [31:0] data,
                              input logic [3:0] strb);
    string kind;
    kind = write ? "write" : "read";
    foreach (queue[i]) begin
      bit candidate;
      candidate = queue[i].visible && !queue[i].issued &&
          (global_issue_order || queue[i].window == window);
      if (candidate) begin
        check(queue[i].window == window, $sformatf(
              "%s to window %0d issued ahead of the older one to window %0d (address %h)",
              kind,
              window,
              queue[i].window,
              queue[i].addr
              ));
        if (queue[i].window != window) begin
          return -1;
        end
        check({queue[i].addr[11:2], 2'b00} == offset, $sformatf(
              "%s to window %0d: offset %h, expected %h", kind, window, offset, queue[i].addr[11:0]
              ));
        if (write) begin
          check(queue[i].data == data && queue[i].strb == strb, $sformatf(
                "write to %h: data %h strobes %h, expected %h %h",
                queue[i].addr,
                data,
                strb,
                queue[i].data,
                queue[i].strb
                ));
        end
        queue[i].issued = 1'b1;
        return int'(queue[i].id);
      end
    end
    check(1'b0, $sformatf("%s to window %0d offset %h that was never accepted", kind, window, offset
          ));
    return -1;
  endfunction

  function automatic int take_write(input int unsigned window, input logic [11:0] offset,
                                    input logic [31:0] data, input logic [3:0] strb);
    return take(writes, 1'b1, window, offset, data, strb);
  endfunction

  function automatic int take_read(input int unsigned window, input logic [11:0] offset);
    return take(reads, 1'b0, window, offset, '0, '0);
  endfunction

  // A child decides its answer
  function automatic void answer(ref access_t queue[$], input int id, input logic [1:0] resp,
                                 input logic [31:0] rdata);
    foreach (queue[i]) begin
      if (int'(queue[i].id) == id) begin
        queue[i].answered = 1'b1;
        queue[i].resp = resp;
        queue[i].rdata = rdata;
        return;
      end
    end
  endfunction

  function automatic void answer_write(input int id, input logic [1:0] resp);
    answer(writes, id, resp, '0);
  endfunction

  function automatic void answer_read(input int id, input logic [1:0] resp,
                                      input logic [31:0] rdata);
    answer(reads, id, resp, rdata);
  endfunction

  // Upstream responses must follow acceptance order; child_id is -1 when unknown
  function automatic void upstream_b(input logic [1:0] resp, input int child_id);
    access_t expected;
    if (writes.size() == 0) begin
      check(1'b0, "B response with no write outstanding");
      return;
    end
    expected = writes.pop_front();
    writes_done++;
    if (resp == DECERR) begin
      decerr_seen++;
    end
    check(expected.answered, $sformatf(
          "B response for write %h before its window answered", expected.addr));
    check(resp == expected.resp, $sformatf(
          "B response %0d for write %h, expected %0d", resp, expected.addr, expected.resp));
    if (child_id >= 0) begin
      check(child_id == int'(expected.id), $sformatf(
            "B response of write %0d given for write %0d (%h)", child_id, expected.id, expected.addr
            ));
    end
  endfunction

  function automatic void upstream_r(input logic [1:0] resp, input logic [31:0] rdata,
                                     input int child_id);
    access_t expected;
    if (reads.size() == 0) begin
      check(1'b0, "R response with no read outstanding");
      return;
    end
    expected = reads.pop_front();
    reads_done++;
    if (resp == DECERR) begin
      decerr_seen++;
    end
    check(expected.answered, $sformatf(
          "R response for read %h before its window answered", expected.addr));
    check(resp == expected.resp && rdata == expected.rdata, $sformatf(
          "R response %0d %h for read %h, expected %0d %h",
          resp,
          rdata,
          expected.addr,
          expected.resp,
          expected.rdata
          ));
    if (child_id >= 0) begin
      check(child_id == int'(expected.id), $sformatf(
            "R response of read %0d given for read %0d (%h)", child_id, expected.id, expected.addr
            ));
    end
  endfunction

  // Reset abandons every access
  function automatic void flush();
    aw_stimulus.delete();
    w_stimulus.delete();
    ar_stimulus.delete();
    aw_accepted.delete();
    w_accepted.delete();
    writes.delete();
    reads.delete();
  endfunction

  function automatic bit idle();
    return aw_stimulus.size() == 0 && w_stimulus.size() == 0 && ar_stimulus.size() == 0 &&
        aw_accepted.size() == 0 && w_accepted.size() == 0 && writes.size() == 0 &&
        reads.size() == 0;
  endfunction

  // Draw an address: mostly registers, some holes, some outside every window
  function automatic logic [15:0] random_address(input int unsigned window_mask);
    int unsigned window;
    int unsigned pick;
    logic [11:0] offset;
    pick = $urandom_range(99);
    do begin
      window = $urandom_range(WINDOWS - 1);
    end while (!window_mask[window]);
    if (pick < 8) begin
      return 16'($urandom_range(16'h7000, 16'hFFFF));
    end
    if (pick < 18) begin
      return {4'(window), 12'($urandom)};
    end
    case (window)
      0: offset = 12'(4 * $urandom_range(7));
      1:
      offset = ($urandom_range(3) == 0) ? 12'('h080 + 4 * $urandom_range(3)) :
          ($urandom_range(1) == 0) ? 12'(4 * $urandom_range(15)) :
          12'('h100 + 'h20 * $urandom_range(15) + 4 * $urandom_range(5));
      2: offset = 12'(4 * $urandom_range(5));
      3: offset = 12'(4 * $urandom_range(9));
      4:
      offset = ($urandom_range(1) == 0) ? 12'(4 * $urandom_range(6)) :
          12'('h100 + 'h20 * $urandom_range(2) + 4 * $urandom_range(5));
      5: offset = 12'(4 * $urandom_range(7));
      default:
      offset = ($urandom_range(1) == 0) ? 12'(4 * $urandom_range(1)) :
          12'('h010 + 4 * $urandom_range(7));
    endcase
    return {4'(window), offset};
  endfunction

endpackage
