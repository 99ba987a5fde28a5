// Request and decision stream drivers

// TDATA while TVALID is low, from a test's own source
class ldn_idle_source;
  virtual function logic [319:0] next();
    return random_beat();
  endfunction

  // Draw random TDATA in the calling thread
  static function logic [319:0] random_beat();
    logic [319:0] value;
    for (int i = 0; i < 10; i++) value = {value[287:0], $urandom};
    return value;
  endfunction
endclass

class ldn_req_driver;
  virtual ldn_tb_if vif;
  logic [319:0] beats[$];
  int unsigned gap_percent;
  bit paused;
  bit presenting;
  longint unsigned sent;
  ldn_idle_source idle_source;

  function new(virtual ldn_tb_if vif);
    this.vif = vif;
    gap_percent = 0;
    paused = 1'b0;
    presenting = 1'b0;
    sent = 0;
  endfunction

  function void push(input logic [319:0] beat);
    beats.push_back(beat);
  endfunction

  function bit idle();
    return beats.size() == 0 && !presenting;
  endfunction

  function void flush();
    beats.delete();
    presenting = 1'b0;
  endfunction

  task run();
    vif.s_req_tvalid = 1'b0;
    vif.s_req_tdata  = '0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.s_req_tvalid && vif.s_req_tready && presenting) begin
        void'(beats.pop_front());
        presenting = 1'b0;
        sent++;
      end

      // Present the next beat after a random gap, and hold it until taken
      @(negedge vif.clk);
      if (!presenting && beats.size() != 0 && !paused && $urandom_range(99) >= gap_percent) begin
        presenting = 1'b1;
      end
      vif.s_req_tvalid = presenting;
      // Draw random TDATA without a source, so that the driver creates no object and every
      // other test keeps its random stream
      if (presenting) vif.s_req_tdata = beats[0];
      else if (idle_source == null) vif.s_req_tdata = ldn_idle_source::random_beat();
      else vif.s_req_tdata = idle_source.next();
    end
  endtask
endclass

class ldn_dec_sink;
  virtual ldn_tb_if vif;
  int unsigned ready_percent;

  function new(virtual ldn_tb_if vif);
    this.vif = vif;
    ready_percent = 100;
  endfunction

  task run();
    vif.m_dec_tready = 1'b0;
    forever begin
      @(negedge vif.clk);
      vif.m_dec_tready = $urandom_range(99) < ready_percent;
    end
  endtask
endclass
