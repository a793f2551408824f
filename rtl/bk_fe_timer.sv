// Core frame timer and sample index
module bk_fe_timer
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter int unsigned POP_LEAD = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    output logic                      frame_start,
    output logic                      frame_last,
    output logic                      pop,
    output logic [SAMPLE_INDEX_W-1:0] index
);

  localparam logic [FRAME_CYCLE_W-1:0] LAST_CYCLE = FRAME_CYCLE_W'(CFG.frame_cycles - 1);
  localparam logic [FRAME_CYCLE_W-1:0] POP_CYCLE = FRAME_CYCLE_W'(CFG.frame_cycles - POP_LEAD);

  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;

  logic [HALF_W:0] low_next;
  logic start_q;
  logic [SAMPLE_INDEX_W-1:0] index_next;

  // Cycle counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle <= '0;
    end else if (frame_cycle == LAST_CYCLE) begin
      frame_cycle <= '0;
    end else begin
      frame_cycle <= frame_cycle + 1'b1;
    end
  end

  // Decoded strobes
  // Each strobe is decoded one cycle early so that it comes straight from a flop. The start flop
  // resets high because the first frame begins in the first cycle out of reset, so frame_start is
  // gated with the reset to keep it low while the reset is held.
  assign frame_start = start_q && rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q    <= 1'b1;
      frame_last <= 1'b0;
      pop        <= 1'b0;
    end else begin
      start_q    <= frame_cycle == LAST_CYCLE;
      frame_last <= frame_cycle == LAST_CYCLE - 1'b1;
      pop        <= frame_cycle == POP_CYCLE - 1'b1;
    end
  end

  // Sample index
  // A 48-bit increment is too long for one cycle here, so it runs in two registered halves every
  // cycle. It is ready two cycles after the index loads, long before the next boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_next   <= '0;
      index_next <= '0;
      index      <= '0;
    end else begin
      low_next <= {1'b0, index[HALF_W-1:0]} + 1'b1;
      index_next <= {
        index[SAMPLE_INDEX_W-1:HALF_W] + HALF_W'(low_next[HALF_W]), low_next[HALF_W-1:0]
      };
      if (frame_last) begin
        index <= index_next;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (CFG.frame_cycles < POP_LEAD + 1 || CFG.frame_cycles > 2 ** FRAME_CYCLE_W) begin
      $error("bk_fe_timer: frame_cycles %0d out of range", CFG.frame_cycles);
    end
  end

  property p_cycle_in_range;
    @(posedge clk) disable iff (!rst_n) frame_cycle <= LAST_CYCLE;
  endproperty
  a_cycle_in_range :
  assert property (p_cycle_in_range);

  property p_cycle_wraps;
    @(posedge clk) disable iff (!rst_n) frame_cycle == LAST_CYCLE |=> frame_cycle == '0;
  endproperty
  a_cycle_wraps :
  assert property (p_cycle_wraps);

  // The sampled rst_n in the antecedents skips the edge that releases the reset, where the
  // four-state simulator already sees the disable condition false but still samples the outputs
  // that the reset held.
  property p_cycle_steps;
    @(posedge clk) disable iff (!rst_n) rst_n && frame_cycle != LAST_CYCLE |=> frame_cycle == $past(
        frame_cycle
    ) + 1'b1;
  endproperty
  a_cycle_steps :
  assert property (p_cycle_steps);

  property p_start_at_zero;
    @(posedge clk) disable iff (!rst_n) rst_n |-> frame_start == (frame_cycle == '0);
  endproperty
  a_start_at_zero :
  assert property (p_start_at_zero);

  property p_last_decode;
    @(posedge clk) disable iff (!rst_n) frame_last == (frame_cycle == LAST_CYCLE);
  endproperty
  a_last_decode :
  assert property (p_last_decode);

  property p_pop_decode;
    @(posedge clk) disable iff (!rst_n) pop == (frame_cycle == POP_CYCLE);
  endproperty
  a_pop_decode :
  assert property (p_pop_decode);

  property p_index_steps_once;
    @(posedge clk) disable iff (!rst_n) frame_last |=> index == $past(
        index
    ) + 1'b1;
  endproperty
  a_index_steps_once :
  assert property (p_index_steps_once);

  property p_index_holds;
    @(posedge clk) disable iff (!rst_n) !frame_last |=> $stable(
        index
    );
  endproperty
  a_index_holds :
  assert property (p_index_holds);
`endif

endmodule
