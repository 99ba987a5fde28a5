// Event registers and ring state

module ldn_event_regs
  import ldn_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           ldn_reg_if.target                  regs,
    input  logic                              issue,
    input  logic                              drop,
    input  logic                              complete,
    input  logic                              complete_error,
    input  logic                              dma_idle,
    output logic                              open,
    output logic                              ring_full,
    output logic                              write_busy,
    output logic             [AXI_ADDR_W-1:0] record_addr,
    output logic                              error
);

  localparam int unsigned INDEX_W = 32;
  localparam int unsigned RING_INDEX_W = 20;
  localparam int unsigned SIZE_W = RING_INDEX_W + 1;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned RECORD_SHIFT = 5;
  localparam int unsigned PAGE_RECORDS_W = PAGE_SHIFT - RECORD_SHIFT;
  localparam int unsigned BASE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned OFFSET_W = 12;

  localparam logic [OFFSET_W-1:0] EVT_CTRL = 12'h000;
  localparam logic [OFFSET_W-1:0] EVT_STATUS = 12'h004;
  localparam logic [OFFSET_W-1:0] RING_BASE_LO = 12'h008;
  localparam logic [OFFSET_W-1:0] RING_BASE_HI = 12'h00C;
  localparam logic [OFFSET_W-1:0] RING_SIZE = 12'h010;
  localparam logic [OFFSET_W-1:0] PROD_INDEX = 12'h014;
  localparam logic [OFFSET_W-1:0] CONS_INDEX = 12'h018;
  localparam logic [OFFSET_W-1:0] DROP_COUNT = 12'h01C;

  // Access in flight
  logic                    pending;
  logic                    pending_write;
  logic [    OFFSET_W-1:0] pending_addr;
  logic [  CSR_DATA_W-1:0] pending_wdata;
  logic [  CSR_STRB_W-1:0] pending_wstrb;
  logic                    rsp_valid;
  logic [  CSR_DATA_W-1:0] rsp_rdata;
  logic                    rsp_error;

  // Control and ring state
  logic                    enable;
  logic                    draining;
  logic                    reset_done;
  logic                    error_flag;
  logic [      BASE_W-1:0] ring_base;
  logic [      SIZE_W-1:0] ring_size;
  logic [RING_INDEX_W-1:0] ring_mask;
  logic [RING_INDEX_W-1:0] ring_slot;
  logic [     INDEX_W-1:0] issued;
  logic [     INDEX_W-1:0] prod_index;
  logic [     INDEX_W-1:0] cons_index;
  logic [     INDEX_W-1:0] ring_used;
  logic [     INDEX_W-1:0] drop_count;

  // Decode of the access in flight
  logic [  CSR_DATA_W-1:0] read_value;
  logic [  CSR_DATA_W-1:0] merged;
  logic                    mapped;
  logic                    locked;
  logic                    bad_value;
  logic                    apply;
  logic                    size_ok;
  logic                    finish_drain;

  // Take one access at a time
  assign regs.req_ready = !pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= regs.req_valid && regs.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req_valid && regs.req_ready) begin
      pending_write <= regs.req_write;
      pending_addr  <= {regs.req_addr[OFFSET_W-1:2], 2'b00};
      pending_wdata <= regs.req_wdata;
      pending_wstrb <= regs.req_wstrb;
    end
  end

  // Read current values
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (pending_addr)
      EVT_CTRL: read_value = {30'd0, draining, enable};
      EVT_STATUS: read_value = {29'd0, !dma_idle, reset_done, error_flag};
      RING_BASE_LO: read_value = {ring_base[31-PAGE_SHIFT:0], {PAGE_SHIFT{1'b0}}};
      RING_BASE_HI: read_value = CSR_DATA_W'(ring_base[BASE_W-1:32-PAGE_SHIFT]);
      RING_SIZE: read_value = CSR_DATA_W'(ring_size);
      PROD_INDEX: read_value = prod_index;
      CONS_INDEX: read_value = cons_index;
      DROP_COUNT: read_value = drop_count;
      default: mapped = 1'b0;
    endcase
  end

  // Merge written bytes over the current value
  always_comb begin
    for (int lane = 0; lane < CSR_STRB_W; lane++) begin
      merged[lane*8+:8] = pending_wstrb[lane] ? pending_wdata[lane*8+:8] : read_value[lane*8+:8];
    end
  end

  assign size_ok = (merged[CSR_DATA_W-1:SIZE_W] == '0) &&
      (merged[SIZE_W-1:0] != '0) && ((merged[SIZE_W-1:0] & (merged[SIZE_W-1:0] - 1'b1)) == '0);

  // Refuse ring changes while enabled and values the ring cannot use
  always_comb begin
    locked = 1'b0;
    bad_value = 1'b0;
    case (pending_addr)
      RING_BASE_LO: begin
        locked = enable;
        bad_value = (merged[PAGE_SHIFT-1:0] != '0);
      end
      RING_BASE_HI: locked = enable;
      RING_SIZE: begin
        locked = enable;
        bad_value = !size_ok;
      end
      default: ;
    endcase
  end

  assign apply = pending && pending_write && mapped && !locked && !bad_value;
  assign write_busy = pending && pending_write;

  // Respond one cycle after the access is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      rsp_error <= 1'b0;
    end else begin
      rsp_valid <= pending;
      rsp_rdata <= (pending && !pending_write) ? read_value : '0;
      rsp_error <= pending && (!mapped || (pending_write && (locked || bad_value)));
    end
  end

  assign regs.rsp_valid = rsp_valid;
  assign regs.rsp_rdata = rsp_rdata;
  assign regs.rsp_error = rsp_error;

  // Finish a soft reset once every burst has been answered
  assign finish_drain   = draining && dma_idle && !write_busy;

  // Control, status and configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      draining <= 1'b0;
      reset_done <= 1'b0;
      error_flag <= 1'b0;
      ring_base <= '0;
      ring_size <= SIZE_W'(1);
      ring_mask <= '0;
    end else begin
      if (apply && pending_addr == EVT_CTRL && pending_wstrb[0]) begin
        enable <= pending_wdata[0];
        if (pending_wdata[1] && !draining) begin
          draining   <= 1'b1;
          reset_done <= 1'b0;
        end
      end
      if (apply && pending_addr == RING_BASE_LO) begin
        ring_base[31-PAGE_SHIFT:0] <= merged[31:PAGE_SHIFT];
      end
      if (apply && pending_addr == RING_BASE_HI) begin
        ring_base[BASE_W-1:32-PAGE_SHIFT] <= merged[BASE_W-1-(32-PAGE_SHIFT):0];
      end
      if (apply && pending_addr == RING_SIZE) begin
        ring_size <= merged[SIZE_W-1:0];
        ring_mask <= RING_INDEX_W'(merged[SIZE_W-1:0] - 1'b1);
      end
      if (complete_error) begin
        error_flag <= 1'b1;
      end
      if (finish_drain) begin
        draining   <= 1'b0;
        reset_done <= 1'b1;
        error_flag <= 1'b0;
      end
    end
  end

  // Ring indices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      prod_index <= '0;
      cons_index <= '0;
      ring_used <= '0;
      ring_slot <= '0;
    end else if (finish_drain) begin
      issued <= '0;
      prod_index <= '0;
      cons_index <= '0;
      ring_used <= '0;
      ring_slot <= '0;
    end else begin
      if (issue) begin
        issued <= issued + 1'b1;
        ring_slot <= (ring_slot + 1'b1) & ring_mask;
      end
      if (complete) begin
        prod_index <= prod_index + 1'b1;
      end
      if (apply && pending_addr == RING_SIZE) begin
        ring_slot <= issued[RING_INDEX_W-1:0] & RING_INDEX_W'(merged[SIZE_W-1:0] - 1'b1);
      end
      if (apply && pending_addr == CONS_INDEX) begin
        cons_index <= merged;
        ring_used  <= issued - merged;
      end else if (issue) begin
        ring_used <= ring_used + 1'b1;
      end
    end
  end

  // Count drops, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else if (apply && pending_addr == DROP_COUNT) begin
      drop_count <= '0;
    end else if (drop && drop_count != '1) begin
      drop_count <= drop_count + 1'b1;
    end
  end

  assign open = enable && !draining && !error_flag;
  assign ring_full = ring_used >= INDEX_W'(ring_size);
  assign error = error_flag;

  // Place the next record in its page
  assign record_addr = {
    ring_base + BASE_W'(ring_slot[RING_INDEX_W-1:PAGE_RECORDS_W]),
    ring_slot[PAGE_RECORDS_W-1:0],
    {RECORD_SHIFT{1'b0}}
  };

endmodule
