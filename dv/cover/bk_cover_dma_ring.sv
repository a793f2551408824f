// Test plan cover points of a DMA ring: full, wrap and an error stop
module bk_cover_dma_ring #(
    parameter int unsigned INDEX_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic               error,
    input logic               take_drop,
    input logic               advance,
    input logic [INDEX_W-1:0] size,
    input logic [INDEX_W-1:0] read_index,
    input logic [INDEX_W-1:0] issue_next,
    input logic [INDEX_W-1:0] write_index
);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_drop && enable && !error && size >= INDEX_W'(2) && issue_next == read_index);

  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      advance && size != '0 && write_index == size - 1'b1);

  c_ring_error :
  cover property (@(posedge clk) disable iff (!rst_n) enable && error);

endmodule

bind bk_host_dma_ring bk_cover_dma_ring #(
    .INDEX_W(RING_INDEX_W)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .error      (error),
    .take_drop  (take_drop),
    .advance    (advance),
    .size       (size),
    .read_index (read_index),
    .issue_next (issue_next),
    .write_index(write_index)
);
