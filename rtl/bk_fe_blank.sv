// Pulse blanking
//
// A sample whose power I^2 + Q^2 at the port reaches its stream's threshold is blanked, and the
// stream's hold counter is loaded so that the following samples stay blanked for the hold. The
// decision is combinational in the last cycle of the frame, beside the DC stage that it steers, and
// the counts and run starts are registered after it.
module bk_fe_blank
  import bk_pkg::*;
#(
    localparam int unsigned POWER_W = 8,
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned STEP_W  = $clog2(NUM_STREAMS + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  load,
    input  logic                                  entry_blank,
    input  bk_iq_t [NUM_STREAMS-1:0]              entry_stream,
    input  logic   [NUM_STREAMS-1:0][POWER_W-1:0] threshold,
    input  logic   [NUM_STREAMS-1:0][POWER_W-1:0] hold,
    output logic   [NUM_STREAMS-1:0]              blanked,
    output logic                                  frame_blanked,
    output logic   [NUM_STREAMS-1:0]              run_start,
    output logic   [NUM_STREAMS-1:0][COUNT_W-1:0] blank_count,
    output logic   [    COUNT_W-1:0]              run_count,
    output logic                                  blank_pulse
);

  logic [NUM_STREAMS-1:0] hit;
  logic [NUM_STREAMS-1:0] holding;
  logic [NUM_STREAMS-1:0][POWER_W-1:0] hold_count;
  logic [NUM_STREAMS-1:0] blanked_q;
  logic [NUM_STREAMS-1:0] count_q;
  logic [STEP_W-1:0] run_step;

  function automatic logic [POWER_W-1:0] power(input bk_iq_t sample);
    logic signed [POWER_W-1:0] i_wide;
    logic signed [POWER_W-1:0] q_wide;
    i_wide = POWER_W'(sample.i);
    q_wide = POWER_W'(sample.q);
    return POWER_W'(i_wide * i_wide) + POWER_W'(q_wide * q_wide);
  endfunction

  // Decision
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    assign hit[s] = !entry_blank && threshold[s] != '0 && power(entry_stream[s]) >= threshold[s];
    assign holding[s] = hold_count[s] != '0;
    assign blanked[s] = hit[s] || (holding[s] && !entry_blank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_count[s] <= '0;
      end else if (load) begin
        if (hit[s]) begin
          hold_count[s] <= hold[s];
        end else if (holding[s]) begin
          hold_count[s] <= hold_count[s] - 1'b1;
        end
      end
    end
  end

  // Runs started in the frame, from the registered run starts
  always_comb begin
    run_step = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      run_step = run_step + STEP_W'(run_start[s]);
    end
  end

  // Run starts, flag and counts
  // blanked_q keeps the previous frame's decision, so a run starts where it was clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blanked_q     <= '0;
      run_start     <= '0;
      frame_blanked <= 1'b0;
      count_q       <= '0;
      blank_pulse   <= 1'b0;
      blank_count   <= '0;
      run_count     <= '0;
    end else begin
      run_start <= '0;
      count_q   <= '0;
      if (load) begin
        blanked_q     <= blanked;
        run_start     <= blanked & ~blanked_q;
        frame_blanked <= &blanked;
        count_q       <= blanked;
      end
      blank_pulse <= |count_q;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (count_q[s]) begin
          blank_count[s] <= blank_count[s] + 1'b1;
        end
      end
      if (run_start != '0) begin
        run_count <= run_count + COUNT_W'(run_step);
      end
    end
  end

`ifndef SYNTHESIS
  property p_blank_frame_not_blanked;
    @(posedge clk) disable iff (!rst_n) load && entry_blank |-> blanked == '0;
  endproperty
  a_blank_frame_not_blanked :
  assert property (p_blank_frame_not_blanked);

  property p_hit_blanks;
    @(posedge clk) disable iff (!rst_n) (hit & ~blanked) == '0;
  endproperty
  a_hit_blanks :
  assert property (p_hit_blanks);

  property p_hold_counts_down;
    @(posedge clk) disable iff (!rst_n) !load |=> $stable(
        hold_count
    );
  endproperty
  a_hold_counts_down :
  assert property (p_hold_counts_down);

  property p_run_start_is_blanked;
    @(posedge clk) disable iff (!rst_n) (run_start & ~blanked_q) == '0;
  endproperty
  a_run_start_is_blanked :
  assert property (p_run_start_is_blanked);

  property p_run_counted;
    @(posedge clk) disable iff (!rst_n) run_start != '0 |=> run_count == $past(
        run_count
    ) + COUNT_W'($countones(
        $past(run_start)
    ));
  endproperty
  a_run_counted :
  assert property (p_run_counted);

  property p_run_count_holds;
    @(posedge clk) disable iff (!rst_n) run_start == '0 |=> $stable(
        run_count
    );
  endproperty
  a_run_count_holds :
  assert property (p_run_count_holds);

  property p_run_start_in_frame_start;
    @(posedge clk) disable iff (!rst_n) run_start != '0 |-> $past(
        load
    );
  endproperty
  a_run_start_in_frame_start :
  assert property (p_run_start_in_frame_start);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_count_checks
    property p_count_steps;
      @(posedge clk) disable iff (!rst_n) count_q[s] |=> blank_count[s] == $past(
          blank_count[s]
      ) + 1'b1;
    endproperty
    a_count_steps :
    assert property (p_count_steps);

    property p_count_holds;
      @(posedge clk) disable iff (!rst_n) !count_q[s] |=> $stable(
          blank_count[s]
      );
    endproperty
    a_count_holds :
    assert property (p_count_holds);
  end
`endif

endmodule
