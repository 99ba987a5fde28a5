// Host memory write subordinate

typedef class ldn_scoreboard;

typedef struct {
  logic [47:0] addr;
  int unsigned length;
  int unsigned beats;
  longint      number;
} host_burst_t;

typedef struct {
  logic [127:0] data;
  logic         last;
} host_beat_t;

typedef struct {
  longint unsigned due;
  logic [1:0]      resp;
} host_response_t;

class ldn_host_mem;
  virtual ldn_tb_if vif;
  ldn_ref_model model;
  ldn_scoreboard sb;

  // Channel timing, ready levels held for random stretches
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned stretch_max;
  int unsigned response_delay_min;
  int unsigned response_delay_max;
  bit hold_w;
  bit hold_responses;
  int unsigned aw_stretch;
  int unsigned w_stretch;
  bit aw_level;
  bit w_level;

  // Error injection on the first burst from error_burst on with enough records
  int error_burst;
  int unsigned error_min_records;
  logic [1:0] error_resp;
  longint error_number;
  int unsigned error_outstanding;

  // Seeded generator of its own, so that other components do not shift it
  longint unsigned seed;
  longint unsigned state;

  longint unsigned cycle;
  longint unsigned cycles_out_of_reset;
  int unsigned bursts_accepted;
  int unsigned bursts_written;
  int unsigned responses_sent;
  int unsigned w_bursts;
  int unsigned outstanding_max;
  longint unsigned beats_taken;
  longint unsigned beats_ahead;
  int unsigned length_count[9];
  host_burst_t aw_pending[$];
  host_beat_t beats_pending[$];
  host_response_t responses[$];
  longint unsigned last_due;
  bit response_on;
  bit w_in_burst;
  int unsigned w_burst_beats;
  bit aw_held;
  bit w_held;
  logic [47:0] aw_addr_held;
  logic [7:0] aw_len_held;
  logic [127:0] w_data_held;
  logic w_last_held;
  logic [127:0] memory[longint unsigned];

  function new(virtual ldn_tb_if vif, ldn_ref_model model);
    this.vif   = vif;
    this.model = model;
    if (!$value$plusargs("host_seed=%d", seed)) seed = {$urandom, $urandom};
    state = seed ^ 64'h6A09_E667_F3BC_C909;
    $display("host memory: seed %0d", seed);
    slow();
    hold_w = 1'b0;
    hold_responses = 1'b0;
    error_burst = -1;
    error_min_records = 1;
    error_resp = 2'b10;
    cycle = 0;
    cycles_out_of_reset = 0;
    clear();
  endfunction

  // Splitmix64
  function longint unsigned next();
    longint unsigned value;
    state += 64'h9E37_79B9_7F4A_7C15;
    value = state;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  function int unsigned range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % (64'(high) - 64'(low) + 1));
  endfunction

  // Host that takes every beat at once and answers within a few cycles
  function void fast();
    aw_ready_percent = 100;
    w_ready_percent = 100;
    response_delay_min = 0;
    response_delay_max = 4;
  endfunction

  // Host with stalls on every channel and several responses outstanding
  function void slow();
    aw_ready_percent = 70;
    w_ready_percent = 70;
    stretch_max = 12;
    response_delay_min = 0;
    response_delay_max = 40;
  endfunction

  function void clear();
    bursts_accepted = 0;
    bursts_written = 0;
    responses_sent = 0;
    w_bursts = 0;
    outstanding_max = 0;
    beats_taken = 0;
    beats_ahead = 0;
    foreach (length_count[i]) length_count[i] = 0;
    aw_pending.delete();
    beats_pending.delete();
    responses.delete();
    last_due = 0;
    response_on = 1'b0;
    w_in_burst = 1'b0;
    w_burst_beats = 0;
    aw_held = 1'b0;
    w_held = 1'b0;
    aw_stretch = 0;
    w_stretch = 0;
    error_number = -1;
    error_outstanding = 0;
  endfunction

  // Bursts opened on either channel and not yet answered
  function int unsigned outstanding();
    return (bursts_accepted > w_bursts ? bursts_accepted : w_bursts) - responses_sent;
  endfunction

  // Nothing accepted and not yet answered
  function bit idle();
    return bursts_accepted == responses_sent && bursts_written == responses_sent
        && beats_pending.size() == 0 && aw_pending.size() == 0 && !vif.m_axi_awvalid
        && !vif.m_axi_wvalid;
  endfunction

  function void fail(input string message);
    sb.check(1'b0, {"host memory: ", message});
  endfunction

  // AXI4 rules and the record burst shape of one AW
  function void check_address(input logic [47:0] addr, input logic [7:0] len,
                              input logic [2:0] size, input logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    longint unsigned ring_first;
    longint unsigned ring_last;
    first = 64'(addr);
    last = first + (64'(len) + 1) * 16 - 1;
    ring_first = 64'(model.ring_base);
    ring_last = ring_first + 64'(model.ring_size) * 32 - 1;
    if (burst != 2'b01) fail($sformatf("awburst %0d, expected INCR", burst));
    if (size != 3'd4) fail($sformatf("awsize %0d, expected 16-byte beats", size));
    if (len[0] != 1'b1 || len > 8'd15) fail($sformatf("awlen %0d is not 1 to 8 records", len));
    if (addr[4:0] != 0) fail($sformatf("burst address %h not on a record", addr));
    if ((first >> 12) != (last >> 12)) begin
      fail($sformatf("burst at %h of %0d beats crosses a 4 KB boundary", addr, len + 1));
    end
    if (first < ring_first || last > ring_last) begin
      fail($sformatf("burst %h to %h outside the ring %h to %h", first, last, ring_first, ring_last
           ));
    end
  endfunction

  // Hand beats to the oldest bursts, one per W handshake
  function void assemble();
    while (aw_pending.size() != 0 && beats_pending.size() != 0) begin
      host_beat_t beat;
      beat = beats_pending.pop_front();
      memory[64'(aw_pending[0].addr)+16*64'(aw_pending[0].beats)] = beat.data;
      aw_pending[0].beats++;
      if (beat.last && aw_pending[0].beats != aw_pending[0].length) begin
        fail($sformatf(
             "burst %0d: wlast on beat %0d of %0d",
             aw_pending[0].number,
             aw_pending[0].beats,
             aw_pending[0].length
             ));
      end else if (!beat.last && aw_pending[0].beats == aw_pending[0].length) begin
        fail($sformatf("burst %0d: no wlast on its last beat", aw_pending[0].number));
      end
      if (beat.last || aw_pending[0].beats == aw_pending[0].length) written(aw_pending.pop_front());
    end
  endfunction

  // Schedule the response of a burst whose address and every beat have arrived
  function void written(input host_burst_t burst);
    host_response_t response;
    int unsigned records;
    records = burst.beats / 2;
    bursts_written++;
    response.due = cycle + range(response_delay_min, response_delay_max);
    if (response.due < last_due) response.due = last_due;
    last_due = response.due;
    response.resp = 2'b00;
    if (error_burst >= 0 && error_number < 0 && burst.number >= error_burst
        && records >= error_min_records) begin
      response.resp = error_resp;
      error_number  = burst.number;
    end
    responses.push_back(response);
  endfunction

  task run();
    vif.m_axi_awready = 1'b0;
    vif.m_axi_wready  = 1'b0;
    vif.m_axi_bvalid  = 1'b0;
    vif.m_axi_bresp   = 2'b00;
    vif.m_axi_bid     = 4'd0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        clear();
        cycles_out_of_reset = 0;
      end else begin
        cycles_out_of_reset++;
        sample ();
      end

      @(negedge vif.clk);
      drive();
    end
  endtask

  function void sample ();
    // Payload held while valid waits
    if (aw_held && !vif.m_axi_awvalid) fail("awvalid dropped before the handshake");
    if (aw_held && vif.m_axi_awvalid
        && (vif.m_axi_awaddr != aw_addr_held || vif.m_axi_awlen != aw_len_held)) begin
      fail("AW payload changed while awvalid waited");
    end
    if (w_held && !vif.m_axi_wvalid) fail("wvalid dropped before the handshake");
    if (w_held && vif.m_axi_wvalid
        && (vif.m_axi_wdata != w_data_held || vif.m_axi_wlast != w_last_held)) begin
      fail("W payload changed while wvalid waited");
    end
    if (w_in_burst && !vif.m_axi_wvalid) fail("gap in the W beats of a burst");
    // Check that the registered bready rises in the second cycle after the ports open
    if (model.events_present && vif.m_axi_bready != (cycles_out_of_reset > OPEN_EDGE + 1)) begin
      fail(
          $sformatf(
          "bready %b at edge %0d after the rise of rst_n", vif.m_axi_bready, cycles_out_of_reset - 1
          ));
    end

    // Address channel
    aw_held = vif.m_axi_awvalid && !vif.m_axi_awready;
    aw_addr_held = vif.m_axi_awaddr;
    aw_len_held = vif.m_axi_awlen;
    if (vif.m_axi_awvalid && vif.m_axi_awready) begin
      host_burst_t burst;
      check_address(vif.m_axi_awaddr, vif.m_axi_awlen, vif.m_axi_awsize, vif.m_axi_awburst);
      burst.addr   = vif.m_axi_awaddr;
      burst.length = int'(vif.m_axi_awlen) + 1;
      burst.beats  = 0;
      burst.number = bursts_accepted;
      if (vif.m_axi_awlen <= 8'd15 && vif.m_axi_awlen[0]) length_count[(vif.m_axi_awlen+1)/2]++;
      aw_pending.push_back(burst);
      bursts_accepted++;
    end

    // Data channel
    w_held = vif.m_axi_wvalid && !vif.m_axi_wready;
    w_data_held = vif.m_axi_wdata;
    w_last_held = vif.m_axi_wlast;
    if (vif.m_axi_wvalid && vif.m_axi_wready) begin
      host_beat_t beat;
      if (vif.m_axi_wstrb != 16'hFFFF) fail($sformatf("wstrb %h", vif.m_axi_wstrb));
      beat.data = vif.m_axi_wdata;
      beat.last = vif.m_axi_wlast;
      beats_pending.push_back(beat);
      beats_taken++;
      if (aw_pending.size() == 0) beats_ahead++;
      if (vif.m_axi_wlast) w_bursts++;
      w_in_burst = !vif.m_axi_wlast;
      w_burst_beats = vif.m_axi_wlast ? 0 : w_burst_beats + 1;
    end
    if (beats_pending.size() > 32) begin
      fail($sformatf("%0d W beats ahead of their AW, more than two bursts", beats_pending.size()));
    end
    assemble();

    // Response channel
    if (response_on && vif.m_axi_bready) begin
      void'(responses.pop_front());
      responses_sent++;
      response_on = 1'b0;
    end
    if (outstanding() > outstanding_max) outstanding_max = outstanding();
    if (outstanding() > 32) fail($sformatf("%0d bursts outstanding, at most 32", outstanding()));
  endfunction

  // Next ready level of a channel, held for a random stretch
  function bit stretch(input int unsigned percent, inout int unsigned left, inout bit level);
    if (left == 0) begin
      level = range(0, 99) < percent;
      left  = range(1, stretch_max);
    end
    left--;
    return level;
  endfunction

  function void drive();
    bit aw_ready;
    bit w_ready;
    aw_ready = stretch(aw_ready_percent, aw_stretch, aw_level);
    w_ready  = stretch(w_ready_percent, w_stretch, w_level);
    if (vif.rst_n && !response_on && !hold_responses && responses.size() != 0
        && responses[0].due <= cycle) begin
      response_on = 1'b1;
      if (responses[0].resp[1]) error_outstanding = outstanding() - 1;
    end
    vif.m_axi_awready = vif.rst_n && aw_ready;
    vif.m_axi_wready  = vif.rst_n && w_ready && !hold_w;
    vif.m_axi_bvalid  = response_on;
    vif.m_axi_bresp   = response_on ? responses[0].resp : 2'(next());
    vif.m_axi_bid     = response_on ? 4'd0 : 4'(next());
  endfunction
endclass
