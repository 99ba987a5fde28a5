// Host memory write subordinate

typedef struct {
  longint unsigned due;
  logic [1:0] resp;
} host_response_t;

class ldn_host_mem;
  virtual ldn_tb_if vif;
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned response_delay_max;
  int error_burst;
  logic [1:0] error_resp;
  longint unsigned cycle;
  int unsigned bursts_accepted;
  int unsigned bursts_written;
  int unsigned responses_sent;
  int unsigned outstanding_max;
  host_response_t responses[$];
  bit response_on;

  function new(virtual ldn_tb_if vif);
    this.vif = vif;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    response_delay_max = 4;
    error_burst = -1;
    error_resp = 2'b10;
    cycle = 0;
    clear();
  endfunction

  function void clear();
    bursts_accepted = 0;
    bursts_written  = 0;
    responses_sent  = 0;
    outstanding_max = 0;
    responses.delete();
    response_on = 1'b0;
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
      end else begin
        if (vif.m_axi_awvalid && vif.m_axi_awready) bursts_accepted++;

        // Answer each burst once its address and last beat have both arrived
        if (vif.m_axi_wvalid && vif.m_axi_wready && vif.m_axi_wlast) bursts_written++;
        while (responses_sent + responses.size() < bursts_accepted
               && responses_sent + responses.size() < bursts_written) begin
          host_response_t response;
          response.due = cycle + $urandom_range(response_delay_max);
          response.resp = int'(responses_sent + responses.size()) == error_burst ?
              error_resp : 2'b00;
          responses.push_back(response);
        end
        if (responses.size() > outstanding_max) outstanding_max = responses.size();
        if (response_on && vif.m_axi_bready) begin
          void'(responses.pop_front());
          responses_sent++;
          response_on = 1'b0;
        end
      end

      @(negedge vif.clk);
      if (vif.rst_n && !response_on && responses.size() != 0 && responses[0].due <= cycle) begin
        response_on = 1'b1;
      end
      vif.m_axi_awready = vif.rst_n && $urandom_range(99) < aw_ready_percent;
      vif.m_axi_wready  = vif.rst_n && $urandom_range(99) < w_ready_percent;
      vif.m_axi_bvalid  = response_on;
      vif.m_axi_bresp   = response_on ? responses[0].resp : 2'($urandom);
      vif.m_axi_bid     = response_on ? 4'd0 : 4'($urandom);
    end
  endtask
endclass
