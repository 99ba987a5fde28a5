// Register port driver

typedef struct {
  logic [15:0] addr;
  logic [31:0] data;
  int unsigned delay;
} axil_item_t;

class ldn_axil_driver;
  virtual ldn_tb_if vif;
  axil_item_t aw_items[$];
  axil_item_t w_items[$];
  axil_item_t ar_items[$];
  bit aw_on;
  bit w_on;
  bit ar_on;
  bit in_reset;
  bit paused;
  int unsigned epoch;
  int unsigned writes_issued;
  int unsigned writes_done;
  int unsigned reads_issued;
  int unsigned reads_done;
  logic [1:0] write_resp[int unsigned];
  logic [31:0] read_data[int unsigned];
  logic [1:0] read_resp[int unsigned];
  int unsigned max_delay;
  int unsigned ready_percent;

  function new(virtual ldn_tb_if vif);
    this.vif = vif;
    max_delay = 2;
    ready_percent = 100;
    epoch = 0;
    in_reset = 1'b0;
    paused = 1'b0;
    abandon();
  endfunction

  // Forget every access in flight, as the interconnect does on reset
  function void abandon();
    aw_items.delete();
    w_items.delete();
    ar_items.delete();
    aw_on = 1'b0;
    w_on = 1'b0;
    ar_on = 1'b0;
    writes_issued = 0;
    writes_done = 0;
    reads_issued = 0;
    reads_done = 0;
    write_resp.delete();
    read_data.delete();
    read_resp.delete();
  endfunction

  function axil_item_t item(input logic [15:0] addr, input logic [31:0] data);
    axil_item_t entry;
    entry.addr  = addr;
    entry.data  = data;
    entry.delay = $urandom_range(max_delay);
    return entry;
  endfunction

  // Returns 0 when a reset abandoned the access
  task write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
             output bit completed);
    int unsigned id;
    int unsigned my_epoch;
    id = writes_issued++;
    my_epoch = epoch;
    aw_items.push_back(item(addr, data));
    w_items.push_back(item(addr, data));
    wait_write(id, my_epoch, resp, completed);
  endtask

  // Write with the AW and W delays given, in cycles before each is presented
  task write_timed(input logic [15:0] addr, input logic [31:0] data, input int unsigned aw_delay,
                   input int unsigned w_delay, output logic [1:0] resp, output bit completed);
    axil_item_t  entry;
    int unsigned id;
    int unsigned my_epoch;
    id = writes_issued++;
    my_epoch = epoch;
    entry.addr = addr;
    entry.data = data;
    entry.delay = aw_delay;
    aw_items.push_back(entry);
    entry.delay = w_delay;
    w_items.push_back(entry);
    wait_write(id, my_epoch, resp, completed);
  endtask

  task wait_write(input int unsigned id, input int unsigned my_epoch, output logic [1:0] resp,
                  output bit completed);
    while (epoch == my_epoch && writes_done <= id) @(posedge vif.clk);
    completed = epoch == my_epoch;
    resp = completed ? write_resp[id] : 2'bxx;
    if (completed) write_resp.delete(id);
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
            output bit completed);
    int unsigned id;
    int unsigned my_epoch;
    id = reads_issued++;
    my_epoch = epoch;
    ar_items.push_back(item(addr, '0));
    while (epoch == my_epoch && reads_done <= id) @(posedge vif.clk);
    completed = epoch == my_epoch;
    data = completed ? read_data[id] : 'x;
    resp = completed ? read_resp[id] : 2'bxx;
    if (completed) begin
      read_data.delete(id);
      read_resp.delete(id);
    end
  endtask

  // Drive the channels for the next cycle, at once when asked. A paused driver starts no
  // new access but keeps presenting those it started.
  function void drive(input bit immediate);
    if (!vif.rst_n) begin
      if (!in_reset) begin
        epoch++;
        abandon();
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      if (!paused && !aw_on && aw_items.size() != 0) begin
        if (immediate || aw_items[0].delay == 0) aw_on = 1'b1;
        else aw_items[0].delay--;
      end
      if (!paused && !w_on && w_items.size() != 0) begin
        if (immediate || w_items[0].delay == 0) w_on = 1'b1;
        else w_items[0].delay--;
      end
      if (!paused && !ar_on && ar_items.size() != 0) begin
        if (immediate || ar_items[0].delay == 0) ar_on = 1'b1;
        else ar_items[0].delay--;
      end
    end
    vif.s_axil_awvalid = aw_on;
    vif.s_axil_awaddr  = aw_on ? aw_items[0].addr : 16'($urandom);
    vif.s_axil_awprot  = 3'($urandom);
    vif.s_axil_wvalid  = w_on;
    vif.s_axil_wdata   = w_on ? w_items[0].data : $urandom;
    vif.s_axil_wstrb   = w_on ? 4'hF : 4'($urandom);
    vif.s_axil_arvalid = ar_on;
    vif.s_axil_araddr  = ar_on ? ar_items[0].addr : 16'($urandom);
    vif.s_axil_arprot  = 3'($urandom);
    vif.s_axil_bready  = $urandom_range(99) < ready_percent;
    vif.s_axil_rready  = $urandom_range(99) < ready_percent;
  endfunction

  task run();
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid  = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_bready  = 1'b0;
    vif.s_axil_rready  = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        if (aw_on && vif.s_axil_awready) begin
          void'(aw_items.pop_front());
          aw_on = 1'b0;
        end
        if (w_on && vif.s_axil_wready) begin
          void'(w_items.pop_front());
          w_on = 1'b0;
        end
        if (ar_on && vif.s_axil_arready) begin
          void'(ar_items.pop_front());
          ar_on = 1'b0;
        end
        if (vif.s_axil_bvalid && vif.s_axil_bready) begin
          write_resp[writes_done] = vif.s_axil_bresp;
          writes_done++;
        end
        if (vif.s_axil_rvalid && vif.s_axil_rready) begin
          read_data[reads_done] = vif.s_axil_rdata;
          read_resp[reads_done] = vif.s_axil_rresp;
          reads_done++;
        end
      end
      @(negedge vif.clk);
      drive(1'b0);
    end
  endtask
endclass
