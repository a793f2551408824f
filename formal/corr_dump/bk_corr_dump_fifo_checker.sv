// Simulation form of the dump FIFO half of the dump proof, bound into bk_corr_dump_fifo
module bk_corr_dump_fifo_checker #(
    parameter int unsigned DEPTH = 28,
    parameter type dump_t = bk_pkg::bk_dump_t,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  push,
    input dump_t push_data,
    input logic  full,
    input logic  not_empty,
    input logic  pop,
    input dump_t pop_data
);

  // Every accepted dump in order
  logic accept;
  logic [COUNT_W-1:0] held;
  logic [31:0] write_count;
  logic [31:0] read_count;
  dump_t accepted[DEPTH+1];
  dump_t popped;

  assign accept = push && !full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= '0;
      write_count <= '0;
      read_count  <= '0;
    end else begin
      held        <= held + COUNT_W'(accept) - COUNT_W'(pop);
      write_count <= write_count + 32'(accept);
      read_count  <= read_count + 32'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      accepted[write_count%(DEPTH+1)] <= push_data;
    end
    if (pop) begin
      popped <= accepted[read_count%(DEPTH+1)];
    end
  end

  a_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) full == (held == COUNT_W'(DEPTH)));

  a_not_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n) not_empty == (held != '0));

  a_no_pop_of_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held != '0);

  // Pops return the accepted dumps in order, the cycle after the pop
  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> pop_data == popped);

endmodule
