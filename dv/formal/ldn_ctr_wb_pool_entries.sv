// Write-back pool entries seen by a formal harness

module ldn_ctr_wb_pool_entries
  import ldn_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = 16,
    parameter int unsigned ADDR_W = 16
) (
    input logic     [POOL_ENTRIES-1:0] live,
    input logic     [      ADDR_W-1:0] addr[POOL_ENTRIES],
    input ctr_way_t                    data[POOL_ENTRIES]
);
endmodule

bind ldn_ctr_wb_pool ldn_ctr_wb_pool_entries #(
    .POOL_ENTRIES(POOL_ENTRIES),
    .ADDR_W      ($bits(way_addr_t))
) u_entries (
    .live(live),
    .addr(addr),
    .data(data)
);
