// Port monitor and scoreboard

typedef struct {
  logic [127:0] data;
  longint       accept_cycle;
} pending_decision_t;

typedef struct {
  logic [127:0] data;
  longint       shown_cycle;
  longint       taken_cycle;
} seen_decision_t;

typedef struct {
  logic [15:0] addr;
  logic [31:0] data;
} register_write_t;

typedef struct {
  logic [47:0]  addr;
  logic [255:0] data;
  int           position;
  int           length;
  longint       burst;
} host_record_t;

typedef struct {
  logic [47:0] addr;
  int          length;
  longint      number;
} host_aw_t;

typedef enum {
  EVENT_REQUEST,
  EVENT_PAIR,
  EVENT_WRITE_SHOWN,
  EVENT_WRITE_DONE,
  EVENT_READ_SHOWN,
  EVENT_READ_DONE
} event_kind_e;

// Everything that touches the model, kept in port order
typedef struct {
  event_kind_e  kind;
  logic [319:0] beat;
  longint       cycle;
  logic [15:0]  addr;
  logic [31:0]  data;
  logic [1:0]   resp;
} port_event_t;

class ldn_scoreboard;
  virtual ldn_tb_if vif;
  ldn_ref_model model;
  ldn_csr_model csr;

  longint cycle;
  longint max_cycles;
  int unsigned passed;
  int unsigned failed;
  bit in_reset;
  int unsigned resets;
  int unsigned high_edges;

  // Decisions
  pending_decision_t expected[$];
  seen_decision_t seen[$];
  bit decision_shown;
  logic [127:0] decision_data;
  longint decision_shown_cycle;
  longint last_decision_cycle;
  longint decisions;
  longint exact_latency_checks;
  int latency_min;
  int latency_max;

  // Throughput window
  bit measuring;
  longint measure_cycles;
  longint measure_accepts;
  longint measure_holds;
  longint total_accepts;
  longint decisions_taken;
  logic [63:0] stream_now;

  // Register port
  logic [15:0] aw_addrs[$];
  logic [31:0] w_datas[$];
  register_write_t writes_paired[$];
  logic [15:0] ar_addrs[$];
  bit write_shown;
  bit read_shown;
  logic [31:0] read_value;
  csr_expect_t write_expects[$];
  csr_expect_t read_expects[$];
  register_write_t writes_checked[$];
  logic [15:0] reads_checked[$];
  int unsigned writes_outstanding;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding_max;
  int unsigned reads_outstanding_max;
  int unsigned in_flight_at_table_write_max;

  // Table writes whose place among the requests is found from the decisions
  port_event_t events[$];
  bit deferring;
  int unsigned table_writes;
  int unsigned table_writes_moved;

  // Host memory port
  host_aw_t host_addrs[$];
  logic [127:0] host_beats[$];
  host_record_t host_records[$];
  int unsigned burst_records[$];
  longint bursts_seen;
  int unsigned records_seen;
  int unsigned responses_ok;
  int unsigned responses_error;
  longint error_cycle;
  int unsigned bursts_after_error;
  bit evt_uncertain;
  bit aw_shown;
  logic [31:0] prod_expected;
  bit prod_values[longint unsigned];
  int unsigned burst_length_count[9];
  host_aw_t burst_log[$];
  expected_record_t last_record;

  function new(virtual ldn_tb_if vif, ldn_ref_model model, ldn_csr_model csr);
    this.vif = vif;
    this.model = model;
    this.csr = csr;
    cycle = 0;
    max_cycles = 2_000_000;
    passed = 0;
    failed = 0;
    resets = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    decisions = 0;
    exact_latency_checks = 0;
    measuring = 1'b0;
    total_accepts = 0;
    decisions_taken = 0;
    in_reset = 1'b0;
    high_edges = 0;
    in_flight_at_table_write_max = 0;
    writes_outstanding_max = 0;
    reads_outstanding_max = 0;
    table_writes = 0;
    table_writes_moved = 0;
    clear();
  endfunction

  function void clear();
    expected.delete();
    seen.delete();
    decision_shown = 1'b0;
    last_decision_cycle = -1000;
    stream_now = '0;
    decisions_taken = total_accepts;
    aw_addrs.delete();
    w_datas.delete();
    writes_paired.delete();
    ar_addrs.delete();
    write_shown = 1'b0;
    read_shown  = 1'b0;
    write_expects.delete();
    read_expects.delete();
    writes_checked.delete();
    reads_checked.delete();
    writes_outstanding = 0;
    reads_outstanding  = 0;
    events.delete();
    deferring = 1'b0;
    host_addrs.delete();
    host_beats.delete();
    host_records.delete();
    bursts_seen  = 0;
    records_seen = 0;
    foreach (burst_length_count[i]) burst_length_count[i] = 0;
    burst_log.delete();
    aw_shown = 1'b0;
    evt_restart();
  endfunction

  // Completion state that a soft reset clears
  function void evt_restart();
    burst_records.delete();
    responses_ok = 0;
    responses_error = 0;
    error_cycle = -1;
    bursts_after_error = 0;
    evt_uncertain = 1'b0;
    prod_expected = '0;
    prod_values.delete();
    prod_values[0] = 1'b1;
  endfunction

  function void check(input bit ok, input string message);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Every event has reached the model and every decision has been compared
  function bit settled();
    return !deferring && events.size() == 0 && expected.size() == 0 && seen.size() == 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      sample ();
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  endtask

  function void sample ();
    if (!vif.rst_n) begin
      high_edges = 0;

      // The outputs show the state before the first low edge, whose handshakes neither side makes
      if (in_reset) check_closed();
      if (!in_reset) begin
        resets++;
        clear();
        model.reset();
        csr.reset();
      end
      in_reset = 1'b1;
      return;
    end
    in_reset = 1'b0;

    // Count the closed edges after the rise of rst_n
    if (high_edges < OPEN_EDGE) begin
      check_closed();
      high_edges++;
      return;
    end
    watch_responses();
    watch_requests();
    watch_register_requests();
    watch_decisions();
    watch_host_port();
    resolve_table_write();
    match_decisions();
    report_model_failures();
    match_records();
  endfunction

  // Retry promises that the model found broken, once no trial placement can take them back
  function void report_model_failures();
    if (deferring) return;
    while (model.retry_failures.size() != 0) check(1'b0, model.retry_failures.pop_front());
  endfunction

  // Nothing is accepted or offered while the ports are closed
  function void check_closed();
    if (vif.s_req_tready || vif.s_axil_awready || vif.s_axil_wready || vif.s_axil_arready
        || vif.s_axil_bvalid || vif.s_axil_rvalid || vif.m_dec_tvalid || vif.m_axi_awvalid
        || vif.m_axi_wvalid || vif.m_axi_bready || vif.irq) begin
      check(1'b0, $sformatf(
            "port open while closed (rst_n %b, edge %0d after its rise): tready %b awready %b wready %b arready %b bvalid %b rvalid %b dec %b awvalid %b wvalid %b bready %b irq %b",
            vif.rst_n,
            high_edges,
            vif.s_req_tready,
            vif.s_axil_awready,
            vif.s_axil_wready,
            vif.s_axil_arready,
            vif.s_axil_bvalid,
            vif.s_axil_rvalid,
            vif.m_dec_tvalid,
            vif.m_axi_awvalid,
            vif.m_axi_wvalid,
            vif.m_axi_bready,
            vif.irq
            ));
    end
  endfunction

  function port_event_t make_event(input event_kind_e kind);
    port_event_t item;
    item.kind  = kind;
    item.beat  = '0;
    item.cycle = cycle;
    item.addr  = '0;
    item.data  = '0;
    item.resp  = '0;
    return item;
  endfunction

  // Hand an event to the model now, or queue it behind an open table write
  function void post(input port_event_t item);
    if (deferring) events.push_back(item);
    else apply(item);
  endfunction

  function bit is_table_write(input logic [15:0] addr, input logic [31:0] data);
    if (addr == REG_POL_CMD && !data[CMD_READ_BIT]) return 1'b1;
    if (addr == REG_CLS_CMD && !data[CMD_READ_BIT]) return 1'b1;
    return 1'b0;
  endfunction

  // A table write that will answer SLVERR changes nothing and needs no placing
  function bit table_write_lands(input logic [15:0] addr, input logic [31:0] data);
    policy_fields_t fields;
    if (addr == REG_CLS_CMD) return !model.cls_refused(data[2:0], data[15:4]);
    fields = csr.staged_policy();
    return policy_fields_valid(fields);
  endfunction

  function void apply(input port_event_t item);
    case (item.kind)
      EVENT_REQUEST: begin
        pending_decision_t pending;
        pending.data = model.decide(item.beat, item.cycle);
        pending.accept_cycle = item.cycle;
        expected.push_back(pending);
        csr.control_overtaken();
      end
      EVENT_PAIR: begin
        if (is_table_write(item.addr, item.data) && table_write_lands(item.addr, item.data)) begin
          deferring = 1'b1;
          table_writes++;
        end else if (item.addr == REG_CTR_CMD
                     || (item.addr == REG_STAT_CMD && model.stats_present)) begin
          csr.control_start(item.addr, item.data);
        end
      end
      EVENT_WRITE_SHOWN: begin
        register_write_t write;
        write.addr = item.addr;
        write.data = item.data;
        writes_checked.push_back(write);
        write_expects.push_back(csr.write(item.addr, item.data));
        if (item.addr == REG_CTR_CMD || item.addr == REG_STAT_CMD) begin
          check(!csr.control_raced, "testbench raced a counter clear with traffic");
        end
      end
      EVENT_WRITE_DONE: begin
        csr_expect_t expect_write;
        register_write_t write;
        expect_write = write_expects.pop_front();
        write = writes_checked.pop_front();
        if (expect_write.check_resp) begin
          check(item.resp == expect_write.resp, $sformatf(
                "write %h data %h: resp %0d, expected %0d",
                write.addr,
                write.data,
                item.resp,
                expect_write.resp
                ));
        end
      end
      EVENT_READ_SHOWN: begin
        reads_checked.push_back(item.addr);
        read_expects.push_back(csr.read(item.addr));
      end
      EVENT_READ_DONE: begin
        csr_expect_t expect_read;
        logic [15:0] addr;
        expect_read = read_expects.pop_front();
        addr = reads_checked.pop_front();
        if (expect_read.check_resp) begin
          check(item.resp == expect_read.resp, $sformatf(
                "read %h: resp %0d, expected %0d", addr, item.resp, expect_read.resp));
          check(((item.data ^ expect_read.data) & expect_read.mask) == 0, $sformatf(
                "read %h: data %h, expected %h under mask %h",
                addr,
                item.data,
                expect_read.data,
                expect_read.mask
                ));
        end
        if ((addr & ~16'h3) == REG_STATUS && item.data[STATUS_INIT_DONE_BIT]) begin
          csr.init_seen = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Register responses, applied in the cycle they are first presented
  function void watch_responses();
    if (vif.s_axil_bvalid) begin
      if (writes_paired.size() == 0) begin
        check(1'b0, "write response with no write outstanding");
      end else if (!write_shown) begin
        port_event_t item;
        item = make_event(EVENT_WRITE_SHOWN);
        item.addr = writes_paired[0].addr;
        item.data = writes_paired[0].data;
        write_shown = 1'b1;
        if (is_table_write(
                item.addr, item.data
            ) && total_accepts - decisions_taken > in_flight_at_table_write_max) begin
          in_flight_at_table_write_max = int'(total_accepts - decisions_taken);
        end
        post(item);
      end
      if (write_shown && vif.s_axil_bready) begin
        port_event_t item;
        item = make_event(EVENT_WRITE_DONE);
        item.resp = vif.s_axil_bresp;
        void'(writes_paired.pop_front());
        write_shown = 1'b0;
        writes_outstanding--;
        post(item);
      end
    end else if (write_shown) begin
      check(1'b0, "bvalid dropped before the handshake");
      write_shown = 1'b0;
    end

    if (vif.s_axil_rvalid) begin
      if (ar_addrs.size() == 0) begin
        check(1'b0, "read response with no read outstanding");
      end else if (!read_shown) begin
        port_event_t item;
        item = make_event(EVENT_READ_SHOWN);
        item.addr = ar_addrs[0];
        read_value = vif.s_axil_rdata;
        if (ar_addrs[0] == REG_PROD_INDEX && model.events_present && vif.s_axil_rresp == 2'b00) begin
          check_prod_index(vif.s_axil_rdata);
        end
        read_shown = 1'b1;
        post(item);
      end
      if (read_shown && vif.s_axil_rready) begin
        port_event_t item;
        item = make_event(EVENT_READ_DONE);
        item.addr = ar_addrs.pop_front();
        item.data = vif.s_axil_rdata;
        item.resp = vif.s_axil_rresp;
        check(vif.s_axil_rdata == read_value, $sformatf(
              "read %h: rdata changed while held", item.addr));
        read_shown = 1'b0;
        reads_outstanding--;
        post(item);
      end
    end else if (read_shown) begin
      check(1'b0, "rvalid dropped before the handshake");
      read_shown = 1'b0;
    end
  endfunction

  // Accepted requests go to the model in acceptance order
  function void watch_requests();
    if (measuring) begin
      measure_cycles++;
      if (vif.s_req_tvalid && !vif.s_req_tready) measure_holds++;
    end
    if (vif.s_req_tvalid && vif.s_req_tready) begin
      port_event_t item;
      request_t request;
      item = make_event(EVENT_REQUEST);
      item.beat = vif.s_req_tdata;
      request = request_t'(vif.s_req_tdata);
      if (request.ts > stream_now) stream_now = request.ts;
      total_accepts++;
      if (measuring) measure_accepts++;
      post(item);
    end
  endfunction

  // Register requests, paired in order
  function void watch_register_requests();
    if (vif.s_axil_awvalid && vif.s_axil_awready) begin
      aw_addrs.push_back(vif.s_axil_awaddr & ~16'h3);
      writes_outstanding++;
    end
    if (vif.s_axil_wvalid && vif.s_axil_wready) w_datas.push_back(vif.s_axil_wdata);
    if (vif.s_axil_arvalid && vif.s_axil_arready) begin
      ar_addrs.push_back(vif.s_axil_araddr & ~16'h3);
      reads_outstanding++;
    end
    if (writes_outstanding > writes_outstanding_max) writes_outstanding_max = writes_outstanding;
    if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
    check(writes_outstanding <= 4 && reads_outstanding <= 4, $sformatf(
          "register port accepted %0d writes and %0d reads, at most four each",
          writes_outstanding,
          reads_outstanding
          ));
    while (aw_addrs.size() != 0 && w_datas.size() != 0) begin
      register_write_t write;
      port_event_t item;
      write.addr = aw_addrs.pop_front();
      write.data = w_datas.pop_front();
      writes_paired.push_back(write);
      item = make_event(EVENT_PAIR);
      item.addr = write.addr;
      item.data = write.data;
      post(item);
    end
  endfunction

  // Decisions are collected as they leave and compared in order
  function void watch_decisions();
    if (vif.m_dec_tvalid) begin
      if (!decision_shown) begin
        decision_shown = 1'b1;
        decision_data = vif.m_dec_tdata;
        decision_shown_cycle = cycle;
      end else begin
        check(vif.m_dec_tdata == decision_data, "m_dec_tdata changed while held");
      end
      if (vif.m_dec_tready) begin
        seen_decision_t decision;
        decision.data = vif.m_dec_tdata;
        decision.shown_cycle = decision_shown_cycle;
        decision.taken_cycle = cycle;
        seen.push_back(decision);
        decisions_taken++;
        decision_shown = 1'b0;
      end
    end else if (decision_shown) begin
      check(1'b0, "m_dec_tvalid dropped before the handshake");
      decision_shown = 1'b0;
    end
  endfunction

  function void match_decisions();
    while (expected.size() != 0 && seen.size() != 0) begin
      pending_decision_t pending;
      seen_decision_t decision;
      int latency;
      pending  = expected.pop_front();
      decision = seen.pop_front();
      latency  = int'(decision.shown_cycle - pending.accept_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      check(latency >= DECISION_LATENCY, $sformatf(
            "decision tag %h after %0d cycles, earlier than %0d",
            pending.data[31:0],
            latency,
            DECISION_LATENCY
            ));
      if (last_decision_cycle <= pending.accept_cycle + DECISION_LATENCY - 1) begin
        exact_latency_checks++;
        check(latency == DECISION_LATENCY, $sformatf(
              "decision tag %h after %0d cycles with the queue empty, expected %0d",
              pending.data[31:0],
              latency,
              DECISION_LATENCY
              ));
      end
      check(decision.data == pending.data, $sformatf(
            "decision tag %h: seen %s, expected %s",
            pending.data[31:0],
            decision_text(
                decision.data
            ),
            decision_text(
                pending.data
            )
            ));
      judge_ideal(pending.data[31:0], decision.data);
      last_decision_cycle = decision.taken_cycle;
      decisions++;
    end
    if (seen.size() != 0 && !deferring && events.size() == 0) begin
      check(1'b0, "decision with no request outstanding");
      seen.delete();
    end
  endfunction

  // Bucket tiers of a decided request against the ideal forms, moved by the block's verdict
  function void judge_ideal(input logic [31:0] tag, input logic [127:0] data);
    decision_t   decision;
    ldn_ideal_op op;
    decision = decision_t'(data);
    while (model.ideal_ops.size() != 0 && !model.ideal_ops[0].is_request) begin
      op = model.ideal_ops.pop_front();
      model.ideal.clear_keys(op.cleared);
    end
    if (model.ideal_ops.size() == 0 || model.ideal_ops[0].tag != tag) begin
      check(1'b0, $sformatf("decision tag %h has no bucket entry for the ideal forms", tag));
      return;
    end
    op = model.ideal_ops.pop_front();
    foreach (op.calls[i]) begin
      string failure;
      failure = model.ideal.judge(op.calls[i], decision.verdict != VERDICT_DENY, tag);
      check(failure == "", failure);
    end
  endfunction

  // Place the open table write among the requests accepted before its response
  function void resolve_table_write();
    int between;
    int shown_at;
    int placed;
    logic [127:0] results[$];
    port_event_t item;
    if (!deferring) return;
    shown_at = -1;
    foreach (events[i]) begin
      if (shown_at < 0 && events[i].kind == EVENT_WRITE_SHOWN && is_table_write(
              events[i].addr, events[i].data
          )) begin
        shown_at = i;
      end
    end
    if (shown_at < 0 || expected.size() != 0) return;
    between = 0;
    for (int i = 0; i < shown_at; i++) begin
      if (events[i].kind == EVENT_REQUEST) between++;
    end
    if (seen.size() < between) return;

    // Anything but requests in between is replayed in order, the write at its response
    for (int i = 0; i < shown_at; i++) begin
      if (events[i].kind != EVENT_REQUEST) begin
        deferring = 1'b0;
        while (events.size() != 0 && !deferring) apply(events.pop_front());
        return;
      end
    end

    // Try the latest place first, the order before the response
    placed = -1;
    for (int position = between; position >= 0 && placed < 0; position--) begin
      bit agrees;
      model.journal_begin();
      results.delete();
      agrees = 1'b1;
      for (int i = 0, request = 0; i < shown_at; i++) begin
        if (events[i].kind != EVENT_REQUEST) continue;
        if (request == position) void'(csr.write(events[shown_at].addr, events[shown_at].data));
        results.push_back(model.decide(events[i].beat, events[i].cycle));
        if (results[request] != seen[request].data) agrees = 1'b0;
        request++;
      end
      if (position == between) begin
        void'(csr.write(events[shown_at].addr, events[shown_at].data));
      end
      if (agrees) begin
        placed = position;
        model.journal_commit();
      end else begin
        model.journal_undo();
      end
    end
    if (placed < 0) begin
      placed = between;
      for (int i = 0; i < shown_at; i++) begin
        if (events[i].kind == EVENT_REQUEST) begin
          pending_decision_t pending;
          pending.data = model.decide(events[i].beat, events[i].cycle);
          pending.accept_cycle = events[i].cycle;
          expected.push_back(pending);
        end
      end
      void'(csr.write(events[shown_at].addr, events[shown_at].data));
    end else begin
      int request;
      request = 0;
      for (int i = 0; i < shown_at; i++) begin
        if (events[i].kind == EVENT_REQUEST) begin
          pending_decision_t pending;
          pending.data = results[request++];
          pending.accept_cycle = events[i].cycle;
          expected.push_back(pending);
        end
      end
    end
    if (placed != between) table_writes_moved++;

    // The response was predicted when the write was placed
    item = events[shown_at];
    write_expects.push_back(csr.okay('0, '0));
    begin
      register_write_t write;
      write.addr = item.addr;
      write.data = item.data;
      writes_checked.push_back(write);
    end
    for (int i = 0; i <= shown_at; i++) void'(events.pop_front());
    deferring = 1'b0;

    // Replay what queued up behind the write
    while (events.size() != 0 && !deferring) apply(events.pop_front());
  endfunction

  // PROD_INDEX moves by whole bursts and never ahead of their responses
  function void check_prod_index(input logic [31:0] value);
    check(prod_values.exists(64'(value)) && value <= prod_expected, $sformatf(
          "PROD_INDEX read %0d: not a burst boundary at or below %0d records completed",
          value,
          prod_expected
          ));
  endfunction

  // Records on the host memory port, checked against the model in order
  function void watch_host_port();
    if (!model.events_present) begin
      check(!vif.m_axi_awvalid && !vif.m_axi_wvalid && vif.m_axi_bready,
            "event port not idle in a build without events");
      return;
    end

    // Bursts offered after an error response come from the two buffer halves only
    if (vif.m_axi_awvalid && !aw_shown) begin
      aw_shown = 1'b1;
      if (error_cycle >= 0 && cycle > error_cycle + 1) bursts_after_error++;
      check(bursts_after_error <= 2, $sformatf(
            "burst %0d offered after the error response, more than the buffer holds", bursts_seen));
    end
    if (vif.m_axi_awvalid && vif.m_axi_awready) begin
      host_aw_t burst;
      check(vif.m_axi_awcache == 4'b0011 && vif.m_axi_awprot == 3'b000 && vif.m_axi_awid == 4'd0,
            $sformatf(
            "burst attributes cache %b prot %b id %0d",
            vif.m_axi_awcache,
            vif.m_axi_awprot,
            vif.m_axi_awid
            ));
      burst.addr   = vif.m_axi_awaddr;
      burst.length = (int'(vif.m_axi_awlen) + 1) / 2;
      burst.number = bursts_seen++;
      if (burst.length >= 1 && burst.length <= 8) burst_length_count[burst.length]++;
      host_addrs.push_back(burst);
      burst_log.push_back(burst);
      burst_records.push_back(burst.length);
      aw_shown = 1'b0;
    end
    if (vif.m_axi_wvalid && vif.m_axi_wready) host_beats.push_back(vif.m_axi_wdata);
    while (host_addrs.size() != 0 && host_beats.size() >= 2 * host_addrs[0].length) begin
      host_aw_t burst;
      burst = host_addrs.pop_front();
      for (int position = 0; position < burst.length; position++) begin
        host_record_t record;
        record.addr = burst.addr + 48'(32 * position);
        record.data[127:0] = host_beats.pop_front();
        record.data[255:128] = host_beats.pop_front();
        record.position = position;
        record.length = burst.length;
        record.burst = burst.number;
        host_records.push_back(record);
      end
    end

    // Only OKAY responses before the first error complete their records
    if (vif.m_axi_bvalid && vif.m_axi_bready) begin
      int unsigned count;
      check(vif.m_axi_bid == 4'd0, "unexpected bid");
      count = burst_records.size() != 0 ? burst_records.pop_front() : 0;
      check(count != 0, "B response with no burst outstanding");
      if (!vif.m_axi_bresp[1]) begin
        responses_ok++;
        if (error_cycle < 0) begin
          prod_expected += count;
          prod_values[64'(prod_expected)] = 1'b1;
        end
      end else begin
        responses_error++;
        if (error_cycle < 0) begin
          error_cycle = cycle;
          model.evt_error = 1'b1;
          model.irq_status[IRQ_EVENT_ERROR_BIT] = 1'b1;
          evt_uncertain = 1'b1;
        end
      end
    end
  endfunction

  // Records are compared once the model has decided every request before them
  function void match_records();
    while (host_records.size() != 0 && !deferring && events.size() == 0) begin
      host_record_t record;
      record = host_records.pop_front();
      compare_record(record);
    end
  endfunction

  // Content, place and the burst cuts that do not depend on timing
  function void compare_record(input host_record_t record);
    expected_record_t expected_record;
    records_seen++;
    if (model.records.size() == 0) begin
      check(1'b0, $sformatf(
            "record at %h with none expected: %s", record.addr, record_text(record.data)));
      return;
    end
    expected_record = model.records.pop_front();
    check(
        record.addr == expected_record.address, $sformatf(
        "record %0d at %h, expected %h", expected_record.index, record.addr, expected_record.address
        ));
    check(record.data == 256'(expected_record.record), $sformatf(
          "record %0d: seen %s, expected %s",
          expected_record.index,
          record_text(
              record.data
          ),
          record_text(
              256'(expected_record.record)
          )
          ));
    if (record.position != 0) begin
      check(!expected_record.after_drop, $sformatf(
            "burst %0d joins record %0d to the one before across a dropped record",
            record.burst,
            expected_record.index
            ));
      check(!last_record.burst_end, $sformatf(
            "burst %0d runs past record %0d at the end of a page or of the ring",
            record.burst,
            last_record.index
            ));
    end
    last_record = expected_record;
    model.record_written(expected_record);
  endfunction

  function string decision_text(input logic [127:0] data);
    decision_t decision;
    decision = decision_t'(data);
    return $sformatf(
        "{verdict %0d tier %0d full %0d late %0d remaining %0d reset_ns %0d retry %h (%s) rsvd %h}",
        decision.verdict,
        decision.tier,
        decision.table_full,
        decision.late,
        decision.remaining,
        decision.reset_ns,
        decision.retry,
        decision.retry == RETRY_NO_TIME ? "no time" : $sformatf("%0d ns", retry_decode(decision.retry)),
        decision.reserved_low
    );
  endfunction

  function string record_text(input logic [255:0] data);
    record_t record;
    record = record_t'(data);
    return $sformatf(
        "{ts %0d start %0d tag %h label %0d policy %0d tier %0d key %h zero %h}",
        record.ts_eff,
        record.start,
        record.tag,
        record.label,
        record.policy,
        record.tier,
        record.key_tag,
        record.zero
    );
  endfunction

  function void start_measure();
    measuring = 1'b1;
    measure_cycles = 0;
    measure_accepts = 0;
    measure_holds = 0;
  endfunction

  function void stop_measure();
    measuring = 1'b0;
  endfunction

endclass
