// Event registers and ring state

module ldn_event_regs
  import ldn_pkg::*;
#(
    parameter int unsigned TALLY_W = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
           ldn_reg_if.target                  regs,
    input  logic                              issue,
    input  logic                              drop,
    input  logic                              complete,
    input  logic             [   TALLY_W-1:0] complete_count,
    input  logic                              complete_error,
    input  logic                              dma_idle,
    output logic                              open,
    output logic                              ring_full,
    output logic                              write_busy,
    output logic             [AXI_ADDR_W-1:0] record_addr,
    output logic                              record_cut,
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
  localparam int unsigned ROOM_W = SIZE_W + 2;
  localparam int unsigned HALF_W = INDEX_W / 2;
  localparam int unsigned PAGE_SLOT_W = RING_INDEX_W - PAGE_RECORDS_W;
  localparam int unsigned BASE_HIGH_W = BASE_W - PAGE_SLOT_W;
  localparam int unsigned PROD_LOW_W = 8;

  // Registers by word offset
  localparam int unsigned REG_COUNT = 8;
  localparam int unsigned REG_EVT_CTRL = 0;
  localparam int unsigned REG_EVT_STATUS = 1;
  localparam int unsigned REG_RING_BASE_LO = 2;
  localparam int unsigned REG_RING_BASE_HI = 3;
  localparam int unsigned REG_RING_SIZE = 4;
  localparam int unsigned REG_PROD_INDEX = 5;
  localparam int unsigned REG_CONS_INDEX = 6;
  localparam int unsigned REG_DROP_COUNT = 7;

  // Access in flight, decoded when it is taken
  logic                    pending;
  logic                    pending_write;
  logic                    pending_refused;
  logic [   REG_COUNT-1:0] pending_select;
  logic [  CSR_DATA_W-1:0] pending_wdata;
  logic [  CSR_STRB_W-1:0] pending_wstrb;
  logic [  CSR_DATA_W-1:0] pending_size;
  logic [  CSR_DATA_W-1:0] pending_cons;
  logic [RING_INDEX_W-1:0] pending_mask;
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
  logic [     INDEX_W-1:0] prod_next;
  logic [     INDEX_W-1:0] cons_index;
  logic [     INDEX_W-1:0] ring_used;
  logic [      ROOM_W-1:0] room;
  logic [ BASE_HIGH_W-1:0] base_high_next;

  // Settling of the ring state after a write, two adds split over three cycles
  logic [             1:0] settle;
  logic [      HALF_W : 0] used_low;
  logic [ PAGE_SLOT_W : 0] page_low;
  logic [     INDEX_W-1:0] drop_count;

  // Decode of the access offered
  logic                    take_request;
  logic [    OFFSET_W-1:0] request_addr;
  logic [   REG_COUNT-1:0] request_select;
  logic [  CSR_DATA_W-1:0] request_size;
  logic [  CSR_DATA_W-1:0] request_cons;
  logic                    request_mapped;
  logic                    request_locked;
  logic                    request_bad;
  logic                    size_ok;

  // Apply of the access in flight
  logic [  CSR_DATA_W-1:0] read_value;
  logic [  CSR_DATA_W-1:0] merged;
  logic                    refused;
  logic                    apply;
  logic                    apply_size;
  logic                    access_write;
  logic                    finish_drain;

  // Take one access at a time
  assign regs.req_ready = !pending;
  assign take_request   = regs.req_valid && regs.req_ready;
  assign request_addr   = {regs.req_addr[OFFSET_W-1:2], 2'b00};

  always_comb begin
    for (int index = 0; index < REG_COUNT; index++) begin
      request_select[index] = (request_addr == OFFSET_W'(4 * index));
    end
  end

  assign request_mapped = |request_select;

  // Merge written bytes over the ring size and consumer index when the access is taken.
  // No other write lands before it, and a drain that ends in this cycle clears the index.
  always_comb begin
    logic [CSR_DATA_W-1:0] cons_now;
    cons_now = finish_drain ? '0 : cons_index;
    for (int lane = 0; lane < CSR_STRB_W; lane++) begin
      request_size[lane*8+:8] = regs.req_wstrb[lane] ? regs.req_wdata[lane*8+:8] :
          8'(CSR_DATA_W'(ring_size) >> (8 * lane));
      request_cons[lane*8+:8] = regs.req_wstrb[lane] ? regs.req_wdata[lane*8+:8] :
          cons_now[lane*8+:8];
    end
  end

  // Refuse ring changes while enabled and values the ring cannot use
  always_comb begin
    request_locked = enable && (request_select[REG_RING_BASE_LO] ||
        request_select[REG_RING_BASE_HI] || request_select[REG_RING_SIZE]);
    request_bad = request_select[REG_RING_BASE_LO] &&
        ((regs.req_wstrb[0] && regs.req_wdata[7:0] != '0) ||
        (regs.req_wstrb[1] && regs.req_wdata[PAGE_SHIFT-1:8] != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= take_request;
    end
  end

  always_ff @(posedge clk) begin
    if (take_request) begin
      pending_write   <= regs.req_write;
      pending_select  <= request_select;
      pending_refused <= !request_mapped || (regs.req_write && (request_locked || request_bad));
      pending_wdata   <= regs.req_wdata;
      pending_wstrb   <= regs.req_wstrb;
      pending_size    <= request_size;
      pending_mask    <= RING_INDEX_W'(request_size[SIZE_W-1:0] - 1'b1);
      pending_cons    <= request_cons;
    end
  end

  // Check a new ring size a cycle later, off the input path
  assign size_ok = (pending_size[CSR_DATA_W-1:SIZE_W] == '0) && (pending_size[SIZE_W-1:0] != '0) &&
      ((pending_size[SIZE_W-1:0] & (pending_size[SIZE_W-1:0] - 1'b1)) == '0);
  assign refused = pending_refused || (pending_write && pending_select[REG_RING_SIZE] && !size_ok);

  // Read current values
  always_comb begin
    read_value = '0;
    read_value |= pending_select[REG_EVT_CTRL] ? {30'd0, draining, enable} : '0;
    read_value |= pending_select[REG_EVT_STATUS] ? {29'd0, !dma_idle, reset_done, error_flag} : '0;
    read_value |= pending_select[REG_RING_BASE_LO] ?
        {ring_base[31-PAGE_SHIFT:0], {PAGE_SHIFT{1'b0}}} : '0;
    read_value |= pending_select[REG_RING_BASE_HI] ?
        CSR_DATA_W'(ring_base[BASE_W-1:32-PAGE_SHIFT]) : '0;
    read_value |= pending_select[REG_RING_SIZE] ? CSR_DATA_W'(ring_size) : '0;
    read_value |= pending_select[REG_PROD_INDEX] ? prod_index : '0;
    read_value |= pending_select[REG_CONS_INDEX] ? cons_index : '0;
    read_value |= pending_select[REG_DROP_COUNT] ? drop_count : '0;
  end

  // Merge written bytes over the current value
  always_comb begin
    for (int lane = 0; lane < CSR_STRB_W; lane++) begin
      merged[lane*8+:8] = pending_wstrb[lane] ? pending_wdata[lane*8+:8] : read_value[lane*8+:8];
    end
  end

  // Only the ring size waits for its late value check
  assign apply = pending && pending_write && !pending_refused;
  assign apply_size = apply && pending_select[REG_RING_SIZE] && size_ok;
  assign access_write = pending && pending_write;

  // Hold the ring still while a write lands and while the ring state settles after it
  assign write_busy = access_write || settle != '0;

  // Respond one cycle after the access is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      rsp_error <= 1'b0;
    end else begin
      rsp_valid <= pending;
      rsp_rdata <= (pending && !pending_write) ? read_value : '0;
      rsp_error <= pending && refused;
    end
  end

  assign regs.rsp_valid = rsp_valid;
  assign regs.rsp_rdata = rsp_rdata;
  assign regs.rsp_error = rsp_error;

  // Finish a soft reset once every burst has been answered
  assign finish_drain   = draining && dma_idle && !access_write;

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
      if (apply && pending_select[REG_EVT_CTRL] && pending_wstrb[0]) begin
        enable <= pending_wdata[0];
        if (pending_wdata[1] && !draining) begin
          draining   <= 1'b1;
          reset_done <= 1'b0;
        end
      end
      if (apply && pending_select[REG_RING_BASE_LO]) begin
        ring_base[31-PAGE_SHIFT:0] <= merged[31:PAGE_SHIFT];
      end
      if (apply && pending_select[REG_RING_BASE_HI]) begin
        ring_base[BASE_W-1:32-PAGE_SHIFT] <= merged[BASE_W-1-(32-PAGE_SHIFT):0];
      end
      if (apply_size) begin
        ring_size <= pending_size[SIZE_W-1:0];
        ring_mask <= pending_mask;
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
      ring_slot <= '0;
    end else if (finish_drain) begin
      issued <= '0;
      prod_index <= '0;
      cons_index <= '0;
      ring_slot <= '0;
    end else begin
      if (issue) begin
        issued <= issued + 1'b1;
        ring_slot <= (ring_slot + 1'b1) & ring_mask;
      end
      if (complete && !complete_error && !error_flag) begin
        prod_index <= prod_next;
      end
      if (apply_size) begin
        ring_slot <= issued[RING_INDEX_W-1:0] & pending_mask;
      end
      if (apply && pending_select[REG_CONS_INDEX]) begin
        cons_index <= pending_cons;
      end
    end
  end

  // Keep the free room of the ring signed, so that full is a sign and zero test. Keep the
  // page of the next record as the low bits of base plus page index with their carry, and
  // the upper base bits with one added, so that no wide add sits in front of the DMA.
  // Reset, a write or the end of a drain recomputes them from the indices over three
  // cycles, while the ring is held still.
  always_ff @(posedge clk) begin
    if (!rst_n || finish_drain ||
        (apply && (pending_select[REG_CONS_INDEX] || pending_select[REG_RING_SIZE] ||
        pending_select[REG_RING_BASE_LO] || pending_select[REG_RING_BASE_HI]))) begin
      settle <= 2'd1;
    end else if (settle != '0) begin
      settle <= settle + 1'b1;
    end
  end

  // Step the settling adds. A restart while they run repeats them, so they need no reset
  // and stay off the reset and trigger logic.
  always_ff @(posedge clk) begin
    case (settle)
      2'd1: begin
        used_low <= {1'b0, issued[HALF_W-1:0]} - {1'b0, cons_index[HALF_W-1:0]};
        page_low <= {1'b0, ring_base[PAGE_SLOT_W-1:0]} +
            {1'b0, ring_slot[RING_INDEX_W-1:PAGE_RECORDS_W]};
      end
      2'd2: begin
        ring_used <= {
          issued[INDEX_W-1:HALF_W] - cons_index[INDEX_W-1:HALF_W] - HALF_W'(used_low[HALF_W]),
          used_low[HALF_W-1:0]
        };
        base_high_next <= ring_base[BASE_W-1:PAGE_SLOT_W] + 1'b1;
      end
      2'd3: begin
        if (ring_used[INDEX_W-1:SIZE_W+1] != '0) begin
          room <= '1;
        end else begin
          room <= ROOM_W'(ring_size) - ROOM_W'(ring_used[SIZE_W:0]);
        end
      end
      default: begin
        if (issue) begin
          room <= room - 1'b1;
          if (ring_slot == ring_mask) begin
            page_low <= {1'b0, ring_base[PAGE_SLOT_W-1:0]};
          end else if (ring_slot[PAGE_RECORDS_W-1:0] == '1) begin
            page_low <= page_low + 1'b1;
          end
        end
      end
    endcase
  end

  // Add a burst's records to the low byte and select the high bits already incremented
  always_comb begin
    logic [PROD_LOW_W:0] low_sum;
    logic [INDEX_W-PROD_LOW_W-1:0] high_plus;
    low_sum = {1'b0, prod_index[PROD_LOW_W-1:0]} + (PROD_LOW_W + 1)'(complete_count);
    high_plus = prod_index[INDEX_W-1:PROD_LOW_W] + 1'b1;
    prod_next = {
      low_sum[PROD_LOW_W] ? high_plus : prod_index[INDEX_W-1:PROD_LOW_W], low_sum[PROD_LOW_W-1:0]
    };
  end

  // Count drops, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else if (apply && pending_select[REG_DROP_COUNT]) begin
      drop_count <= '0;
    end else if (drop && drop_count != '1) begin
      drop_count <= drop_count + 1'b1;
    end
  end

  assign open = enable && !draining && !error_flag;
  assign ring_full = room[ROOM_W-1] || room == '0;
  assign error = error_flag;

  // Cut a burst where the next slot starts a page or the ring
  always_comb begin
    logic [PAGE_RECORDS_W-1:0] next_in_page;
    next_in_page = ring_slot[PAGE_RECORDS_W-1:0] + 1'b1;
    record_cut   = (next_in_page & ring_mask[PAGE_RECORDS_W-1:0]) == '0;
  end

  // Place the next record in its page
  assign record_addr = {
    page_low[PAGE_SLOT_W] ? base_high_next : ring_base[BASE_W-1:PAGE_SLOT_W],
    page_low[PAGE_SLOT_W-1:0],
    ring_slot[PAGE_RECORDS_W-1:0],
    {RECORD_SHIFT{1'b0}}
  };

endmodule
