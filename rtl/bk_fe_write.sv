// Sample-side writer of the ingress FIFO
module bk_fe_write
  import bk_pkg::*;
(
    input  logic                     fe_clk,
    input  logic                     fe_rst_n,
    input  logic                     fe_valid,
    input  bk_iq_t [NUM_STREAMS-1:0] fe_stream,
    input  logic                     wr_full,
    output logic                     wr_en,
    output logic                     wr_blank,
    output bk_iq_t [NUM_STREAMS-1:0] wr_stream,
    output logic                     overflow_toggle
);

  // One entry per edge
  // wr_en carries no reset term because the FIFO ignores it while its write side is held in reset.
  assign wr_en     = !wr_full;
  assign wr_blank  = !fe_valid;
  assign wr_stream = fe_valid ? fe_stream : '0;

  // Overflow event as a toggle
  always_ff @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      overflow_toggle <= 1'b0;
    end else if (wr_full) begin
      overflow_toggle <= !overflow_toggle;
    end
  end

`ifndef SYNTHESIS
  property p_overflow_toggles;
    @(posedge fe_clk) disable iff (!fe_rst_n) wr_full |=> overflow_toggle != $past(
        overflow_toggle
    );
  endproperty
  a_overflow_toggles :
  assert property (p_overflow_toggles);

  property p_toggle_only_on_overflow;
    @(posedge fe_clk) disable iff (!fe_rst_n) !wr_full |=> $stable(
        overflow_toggle
    );
  endproperty
  a_toggle_only_on_overflow :
  assert property (p_toggle_only_on_overflow);

  property p_blank_is_zero;
    @(posedge fe_clk) disable iff (!fe_rst_n) wr_blank |-> wr_stream == '0;
  endproperty
  a_blank_is_zero :
  assert property (p_blank_is_zero);
`endif

endmodule
