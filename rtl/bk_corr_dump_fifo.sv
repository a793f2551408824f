// Dump FIFO of one lane, stored in a 1R1W RAM; popped data appears one cycle after the pop
module bk_corr_dump_fifo #(
    parameter int unsigned DEPTH = 28,
    parameter type dump_t = bk_pkg::bk_dump_t,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push,
    input  dump_t push_data,
    output logic  full,
    output logic  not_empty,
    input  logic  pop,
    output dump_t pop_data
);

  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic write;

  assign full = count == COUNT_W'(DEPTH);
  assign not_empty = count != '0;
  assign write = push && !full;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return ptr == ADDR_W'(DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (write) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + COUNT_W'(write) - COUNT_W'(pop);
    end
  end

  bk_ram_1r1w #(
      .WIDTH($bits(dump_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (pop),
      .raddr(read_ptr),
      .rdata(pop_data),
      .we   (write),
      .waddr(write_ptr),
      .wdata(push_data)
  );

`ifndef SYNTHESIS
  property p_no_pop_when_empty;
    @(posedge clk) disable iff (!rst_n) pop |-> not_empty;
  endproperty
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty);

  property p_count_in_range;
    @(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH;
  endproperty
  a_count_in_range :
  assert property (p_count_in_range);

  property p_full_push_dropped;
    @(posedge clk) disable iff (!rst_n) push && full && !pop |=> full;
  endproperty
  a_full_push_dropped :
  assert property (p_full_push_dropped);
`endif

endmodule
