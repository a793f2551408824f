// Core-side reader of the ingress FIFO with priming and the ingress counters
//
// The reader waits until the FIFO holds PRIME_LEVEL entries, then takes one entry at each pop strobe.
// An empty FIFO at a pop strobe gives a blank frame, counts an underflow and starts priming again, which
// puts the port-to-core latency back where it was. Overflows happen on the sample side and arrive here
// as a toggle through a synchronizer.
module bk_fe_read
  import bk_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2  = 4,
    parameter int unsigned PRIME_LEVEL = 8,
    parameter int unsigned COUNT_W     = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     either_rst_n,
    input  logic                     pop,
    input  logic                     rd_empty,
    input  logic   [   DEPTH_LOG2:0] rd_level,
    input  logic                     rd_blank,
    input  bk_iq_t [NUM_STREAMS-1:0] rd_stream,
    output logic                     rd_en,
    input  logic                     overflow_toggle,
    output logic                     entry_load,
    output logic                     entry_blank,
    output bk_iq_t [NUM_STREAMS-1:0] entry_stream,
    output logic                     primed,
    output logic                     underflow_pulse,
    output logic                     overflow_pulse,
    output logic                     gap_pulse,
    output logic                     gap_start,
    output logic   [    COUNT_W-1:0] underflow_count,
    output logic   [    COUNT_W-1:0] overflow_count,
    output logic   [    COUNT_W-1:0] gap_count,
    output logic   [    COUNT_W-1:0] gap_run_count
);

  localparam int unsigned OVERFLOW_STAGES = 3;

  logic underflow;
  logic gap;
  logic underflow_q;
  logic gap_q;
  logic gap_start_q;
  logic previous_gap;
  logic overflow_q;
  logic overflow_toggle_sync;
  logic overflow_toggle_seen;
  logic overflow;

  // Pop decision
  assign rd_en     = pop && primed && !rd_empty;
  assign underflow = pop && primed && rd_empty;
  assign gap       = rd_en && rd_blank;

  // Priming
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= 1'b0;
    end else if (underflow) begin
      primed <= 1'b0;
    end else if (!primed && rd_level >= (DEPTH_LOG2 + 1)'(PRIME_LEVEL)) begin
      primed <= 1'b1;
    end
  end

  // Entry for the next frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_load   <= 1'b0;
      entry_blank  <= 1'b1;
      entry_stream <= '0;
    end else begin
      entry_load <= pop;
      if (pop) begin
        entry_blank  <= !rd_en || rd_blank;
        entry_stream <= rd_en ? rd_stream : '0;
      end
    end
  end

  // Gap runs
  // A run starts at a popped gap entry whose previous popped entry was not one. Frames that pop
  // nothing neither start nor end a run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_gap <= 1'b0;
    end else if (rd_en) begin
      previous_gap <= rd_blank;
    end
  end

  // Overflow crossing
  // The synchronizer is cleared by either reset, as the sample side's toggle is, so that a reset of
  // one domain alone never shows up as an overflow. It has one stage more than the fe reset's path
  // into this domain, so a toggle cleared by an fe reset is still inside it when that reset arrives.
  bk_sync #(
      .WIDTH (1),
      .STAGES(OVERFLOW_STAGES)
  ) u_overflow_sync (
      .clk  (clk),
      .rst_n(either_rst_n),
      .d    (overflow_toggle),
      .q    (overflow_toggle_sync)
  );

  always_ff @(posedge clk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      overflow_toggle_seen <= 1'b0;
    end else begin
      overflow_toggle_seen <= overflow_toggle_sync;
    end
  end

  assign overflow = overflow_toggle_sync != overflow_toggle_seen;

  // Event pulses and counters
  // Events are registered once before they reach the 32-bit increments. A pulse and its count
  // change in the same cycle, which for underflows and gaps is the frame_start of their frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_q     <= 1'b0;
      gap_q           <= 1'b0;
      gap_start_q     <= 1'b0;
      overflow_q      <= 1'b0;
      underflow_pulse <= 1'b0;
      overflow_pulse  <= 1'b0;
      gap_pulse       <= 1'b0;
      gap_start       <= 1'b0;
      underflow_count <= '0;
      overflow_count  <= '0;
      gap_count       <= '0;
      gap_run_count   <= '0;
    end else begin
      underflow_q     <= underflow;
      gap_q           <= gap;
      gap_start_q     <= gap && !previous_gap;
      overflow_q      <= overflow;
      underflow_pulse <= underflow_q;
      overflow_pulse  <= overflow_q;
      gap_pulse       <= gap_q;
      gap_start       <= gap_start_q;
      if (underflow_q) begin
        underflow_count <= underflow_count + 1'b1;
      end
      if (overflow_q) begin
        overflow_count <= overflow_count + 1'b1;
      end
      if (gap_q) begin
        gap_count <= gap_count + 1'b1;
      end
      if (gap_start) begin
        gap_run_count <= gap_run_count + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_no_pop_unprimed;
    @(posedge clk) disable iff (!rst_n) rd_en |-> primed;
  endproperty
  a_no_pop_unprimed :
  assert property (p_no_pop_unprimed);

  property p_no_pop_empty;
    @(posedge clk) disable iff (!rst_n) rd_en |-> !rd_empty;
  endproperty
  a_no_pop_empty :
  assert property (p_no_pop_empty);

  property p_pop_on_strobe;
    @(posedge clk) disable iff (!rst_n) rd_en |-> pop;
  endproperty
  a_pop_on_strobe :
  assert property (p_pop_on_strobe);

  property p_underflow_unprimes;
    @(posedge clk) disable iff (!rst_n) underflow |=> !primed;
  endproperty
  a_underflow_unprimes :
  assert property (p_underflow_unprimes);

  property p_primes_at_level;
    @(posedge clk) disable iff (!rst_n) $rose(
        primed
    ) |-> $past(
        rd_level
    ) >= (DEPTH_LOG2 + 1)'(PRIME_LEVEL);
  endproperty
  a_primes_at_level :
  assert property (p_primes_at_level);

  property p_blank_entry_is_zero;
    @(posedge clk) disable iff (!rst_n) entry_blank |-> entry_stream == '0;
  endproperty
  a_blank_entry_is_zero :
  assert property (p_blank_entry_is_zero);

  property p_underflow_counted;
    @(posedge clk) disable iff (!rst_n) underflow_pulse |-> underflow_count == $past(
        underflow_count
    ) + 1'b1;
  endproperty
  a_underflow_counted :
  assert property (p_underflow_counted);

  property p_overflow_counted;
    @(posedge clk) disable iff (!rst_n) overflow_pulse |-> overflow_count == $past(
        overflow_count
    ) + 1'b1;
  endproperty
  a_overflow_counted :
  assert property (p_overflow_counted);

  property p_overflow_count_holds;
    @(posedge clk) disable iff (!rst_n) !overflow_pulse |-> $stable(
        overflow_count
    );
  endproperty
  a_overflow_count_holds :
  assert property (p_overflow_count_holds);

  property p_gap_counted;
    @(posedge clk) disable iff (!rst_n) gap_pulse |-> gap_count == $past(
        gap_count
    ) + 1'b1;
  endproperty
  a_gap_counted :
  assert property (p_gap_counted);

  property p_gap_start_is_gap;
    @(posedge clk) disable iff (!rst_n) gap_start |-> gap_pulse;
  endproperty
  a_gap_start_is_gap :
  assert property (p_gap_start_is_gap);

  property p_underflow_count_holds;
    @(posedge clk) disable iff (!rst_n) !underflow_pulse |-> $stable(
        underflow_count
    );
  endproperty
  a_underflow_count_holds :
  assert property (p_underflow_count_holds);

  property p_gap_run_counted;
    @(posedge clk) disable iff (!rst_n) gap_start |=> gap_run_count == $past(
        gap_run_count
    ) + 1'b1;
  endproperty
  a_gap_run_counted :
  assert property (p_gap_run_counted);

  property p_gap_run_count_holds;
    @(posedge clk) disable iff (!rst_n) !gap_start |=> $stable(
        gap_run_count
    );
  endproperty
  a_gap_run_count_holds :
  assert property (p_gap_run_count_holds);
`endif

endmodule
