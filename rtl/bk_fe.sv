// Sample ingress
//
// The sample side writes one FIFO entry per fe_clk edge, blank when fe_valid is low. The core side runs
// a free frame timer and, once the FIFO has primed, takes one entry per frame, blanks the streams hit
// by a pulse, removes the DC per component and holds the result in the frame register for the whole
// frame. Beside it the window unit counts histograms and watches for stuck bits. Either reset clears
// both FIFO pointers.
module bk_fe
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type frame_t = bk_frame_t,
    parameter type event_t = bk_event_t,
    localparam int unsigned FE_DATA_W = NUM_STREAMS * $bits(bk_iq_t),
    localparam int unsigned DC_SHIFT_W = 4,
    localparam int unsigned FE_COUNT_W = 32,
    localparam int unsigned BLANK_W = 8,
    localparam int unsigned WINDOW_W = 24,
    localparam int unsigned HIST_ADDR_W = 7,
    localparam int unsigned HIST_COUNT_W = 24,
    localparam int unsigned SEQUENCE_W = 16
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        fe_clk,
    input  logic                                        fe_rst_n,
    input  logic                                        fe_valid,
    input  logic   [     FE_DATA_W-1:0]                 fe_data,
    input  logic   [    DC_SHIFT_W-1:0]                 dc_shift,
    input  logic                                        core_enable,
    input  logic   [   NUM_STREAMS-1:0][   BLANK_W-1:0] blank_threshold,
    input  logic   [   NUM_STREAMS-1:0][   BLANK_W-1:0] blank_hold,
    input  logic   [      WINDOW_W-1:0]                 window_length,
    input  logic                                        window_restart,
    input  logic                                        gap_event_off,
    input  logic                                        blank_event_off,
    input  logic   [   HIST_ADDR_W-1:0]                 hist_read_bin,
    output logic   [  HIST_COUNT_W-1:0]                 hist_read_data,
    output logic                                        frame_start,
    output logic   [ FRAME_CYCLE_W-1:0]                 frame_cycle,
    output frame_t                                      frame,
    output frame_t                                      lane_frame,
    output logic                                        underflow_pulse,
    output logic                                        overflow_pulse,
    output logic                                        gap_pulse,
    output logic                                        blank_pulse,
    output logic                                        stuck_pulse,
    output logic                                        window_pulse,
    output logic   [    FE_COUNT_W-1:0]                 underflow_count,
    output logic   [    FE_COUNT_W-1:0]                 overflow_count,
    output logic   [    FE_COUNT_W-1:0]                 gap_count,
    output logic   [   NUM_STREAMS-1:0][FE_COUNT_W-1:0] blank_count,
    output logic   [    FE_COUNT_W-1:0]                 gap_run_count,
    output logic   [    FE_COUNT_W-1:0]                 blank_run_count,
    output logic   [    SEQUENCE_W-1:0]                 window_sequence,
    output logic                                        window_valid,
    output logic   [SAMPLE_INDEX_W-1:0]                 window_end,
    output logic   [     FE_DATA_W-1:0]                 stuck_status,
    output logic   [     FE_DATA_W-1:0]                 stuck_level,
    output logic                                        event_valid,
    input  logic                                        event_ready,
    output event_t                                      fe_event,
    output logic                                        primed
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned FIFO_DEPTH_LOG2 = 4;
  localparam int unsigned PRIME_LEVEL = 8;

  typedef struct packed {
    logic blank;
    bk_iq_t [NUM_STREAMS-1:0] stream;
  } fe_entry_t;

  // Frame latency
  // We take the pop decision POP_LEAD cycles before the frame boundary and register the entry. In
  // the last cycle of the frame the DC removal writes its result into the frame register, so the
  // frame is complete when frame_start is presented and frame_start is not delayed. The shift is
  // read in that last cycle too, which keeps a new DC_SHIFT within one frame of its write.
  localparam int unsigned POP_LEAD = 2;

  logic core_run_fe;
  logic fe_run_core;
  logic fe_either_rst_n;
  logic core_either_rst_n;

  logic wr_en;
  logic wr_full;
  logic [FIFO_DEPTH_LOG2:0] wr_level;
  fe_entry_t wr_entry;
  logic rd_en;
  logic rd_empty;
  logic [FIFO_DEPTH_LOG2:0] rd_level;
  fe_entry_t rd_entry;
  logic overflow_toggle;

  logic pop;
  logic frame_last;
  logic [SAMPLE_INDEX_W-1:0] index;
  logic entry_load;
  logic entry_blank;
  bk_iq_t [NUM_STREAMS-1:0] entry_stream;
  logic frame_blank;
  logic frame_blanked;
  bk_iq_t [NUM_STREAMS-1:0] frame_stream;
  logic lane_blank;
  logic lane_blanked;
  bk_iq_t [NUM_STREAMS-1:0] lane_stream;
  logic gap_start;
  logic [NUM_STREAMS-1:0] blanked;
  logic [NUM_STREAMS-1:0] blank_start;
  logic [HIST_COUNT_W-1:0] hist_count;
  logic window_event_valid;
  event_t window_event;

  // Resets seen across domains
  // The overflow toggle and its synchronizer are cleared by either reset, so a reset of one domain
  // never shows up as an overflow. A core reset reaches the fe side at once. An fe reset reaches the
  // core side through a plain synchronizer and asserts on a clk edge, as the FIFO's read side does,
  // so no core register sees the read side half cleared.
  bk_reset_sync u_core_to_fe_reset (
      .clk      (fe_clk),
      .rst_n_in (unit_rst_n),
      .rst_n_out(core_run_fe)
  );

  bk_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_fe_to_core_reset (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .d    (fe_rst_n),
      .q    (fe_run_core)
  );

  assign fe_either_rst_n   = fe_rst_n && core_run_fe;
  assign core_either_rst_n = unit_rst_n && fe_run_core;

  // Sample side
  bk_fe_write u_write (
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_either_rst_n),
      .fe_valid       (fe_valid),
      .fe_stream      (fe_data),
      .wr_full        (wr_full),
      .wr_en          (wr_en),
      .wr_blank       (wr_entry.blank),
      .wr_stream      (wr_entry.stream),
      .overflow_toggle(overflow_toggle)
  );

  // Elastic FIFO
  bk_async_fifo #(
      .WIDTH     ($bits(fe_entry_t)),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .wr_clk  (fe_clk),
      .wr_rst_n(fe_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_entry),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (clk),
      .rd_rst_n(unit_rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_entry),
      .rd_empty(rd_empty),
      .rd_level(rd_level)
  );

  // Frame timer
  bk_fe_timer #(
      .CFG     (CFG),
      .POP_LEAD(POP_LEAD)
  ) u_timer (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .frame_cycle(frame_cycle),
      .frame_start(frame_start),
      .frame_last (frame_last),
      .pop        (pop),
      .index      (index)
  );

  // Core side
  bk_fe_read #(
      .DEPTH_LOG2 (FIFO_DEPTH_LOG2),
      .PRIME_LEVEL(PRIME_LEVEL),
      .COUNT_W    (FE_COUNT_W)
  ) u_read (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .either_rst_n   (core_either_rst_n),
      .pop            (pop),
      .rd_empty       (rd_empty),
      .rd_level       (rd_level),
      .rd_blank       (rd_entry.blank),
      .rd_stream      (rd_entry.stream),
      .rd_en          (rd_en),
      .overflow_toggle(overflow_toggle),
      .entry_load     (entry_load),
      .entry_blank    (entry_blank),
      .entry_stream   (entry_stream),
      .primed         (primed),
      .underflow_pulse(underflow_pulse),
      .overflow_pulse (overflow_pulse),
      .gap_pulse      (gap_pulse),
      .gap_start      (gap_start),
      .underflow_count(underflow_count),
      .overflow_count (overflow_count),
      .gap_count      (gap_count),
      .gap_run_count  (gap_run_count)
  );

  // Pulse blanking, decided in the last cycle of the frame
  bk_fe_blank u_blank (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .load         (entry_load),
      .entry_blank  (entry_blank),
      .entry_stream (entry_stream),
      .threshold    (blank_threshold),
      .hold         (blank_hold),
      .blanked      (blanked),
      .frame_blanked(frame_blanked),
      .run_start    (blank_start),
      .blank_count  (blank_count),
      .run_count    (blank_run_count),
      .blank_pulse  (blank_pulse)
  );

  // DC removal into the frame register
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    bk_fe_dc #(
        .SHIFT_W(DC_SHIFT_W)
    ) u_dc_i (
        .clk           (clk),
        .rst_n         (unit_rst_n),
        .load          (entry_load),
        .blank         (entry_blank || blanked[s]),
        .sample        (entry_stream[s].i),
        .shift         (dc_shift),
        .lane_enable   (core_enable),
        .corrected     (frame_stream[s].i),
        .lane_corrected(lane_stream[s].i)
    );

    bk_fe_dc #(
        .SHIFT_W(DC_SHIFT_W)
    ) u_dc_q (
        .clk           (clk),
        .rst_n         (unit_rst_n),
        .load          (entry_load),
        .blank         (entry_blank || blanked[s]),
        .sample        (entry_stream[s].q),
        .shift         (dc_shift),
        .lane_enable   (core_enable),
        .corrected     (frame_stream[s].q),
        .lane_corrected(lane_stream[s].q)
    );
  end

  // Frame register
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      frame_blank <= 1'b1;
    end else if (frame_last) begin
      frame_blank <= entry_blank;
    end
  end

  always_comb begin
    frame         = '0;
    frame.index   = index;
    frame.blank   = frame_blank;
    frame.blanked = frame_blanked;
    frame.stream  = frame_stream;
  end

  // Soft enable of the lanes, taken at frame boundaries so that a frame never changes in the middle.
  // While it is off the lanes and the capture see blank frames, and the ingress statistics above
  // still see the samples. The lanes' copy of the frame takes the enable as it loads, so that its
  // port leaves flops rather than a mask behind the enable's fan-out.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      lane_blank   <= 1'b1;
      lane_blanked <= 1'b0;
    end else if (frame_last) begin
      lane_blank   <= entry_blank || !core_enable;
      lane_blanked <= core_enable && &blanked;
    end
  end

  always_comb begin
    lane_frame         = frame;
    lane_frame.blank   = lane_blank;
    lane_frame.blanked = lane_blanked;
    lane_frame.stream  = lane_stream;
  end

  // Histograms and stuck bits
  bk_fe_window #(
      .event_t(event_t)
  ) u_window (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .load           (entry_load),
      .entry_blank    (entry_blank),
      .entry_stream   (entry_stream),
      .blanked        (blanked),
      .index          (index),
      .window_length  (window_length),
      .window_restart (window_restart),
      .read_bin       (hist_read_bin),
      .read_count     (hist_count),
      .window_sequence(window_sequence),
      .valid          (window_valid),
      .end_index      (window_end),
      .stuck_status   (stuck_status),
      .stuck_level    (stuck_level),
      .window_pulse   (window_pulse),
      .stuck_pulse    (stuck_pulse),
      .event_valid    (window_event_valid),
      .window_event   (window_event)
  );

  // Histogram read port
  // The selected bin is registered so that the host's read does not cross this unit in one cycle.
  // The register has no reset, which makes its flop faster. It loads in every cycle, also in
  // reset, where the published counts read as zero.
  always_ff @(posedge clk) begin
    hist_read_data <= hist_count;
  end

  // Events towards the queue
  bk_fe_events #(
      .event_t(event_t)
  ) u_events (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .index          (index),
      .gap_event_off  (gap_event_off),
      .blank_event_off(blank_event_off),
      .window_valid   (window_event_valid),
      .window_event   (window_event),
      .gap_start      (gap_start),
      .blank_start    (blank_start),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_out      (fe_event)
  );

`ifndef SYNTHESIS
  // The lanes' copy equals the frame masked by the enable of the frame
  logic frame_enable;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      frame_enable <= 1'b0;
    end else if (frame_last) begin
      frame_enable <= core_enable;
    end
  end

  property p_lane_frame;
    @(posedge clk) disable iff (!unit_rst_n)
      frame_enable ? lane_frame == frame
      : lane_frame.blank && !lane_frame.blanked && lane_frame.stream == '0
        && lane_frame.index == frame.index;
  endproperty
  a_lane_frame :
  assert property (p_lane_frame);

  property p_frame_stable;
    @(posedge clk) disable iff (!unit_rst_n) !frame_start |-> $stable(
        frame_blank
    ) && $stable(
        frame_stream
    ) && $stable(
        index
    );
  endproperty
  a_frame_stable :
  assert property (p_frame_stable);

  property p_blank_frame_is_zero;
    @(posedge clk) disable iff (!unit_rst_n) frame.blank || frame.blanked |-> frame.stream == '0;
  endproperty
  a_blank_frame_is_zero :
  assert property (p_blank_frame_is_zero);

  property p_blanked_not_blank;
    @(posedge clk) disable iff (!unit_rst_n) !(frame.blank && frame.blanked);
  endproperty
  a_blanked_not_blank :
  assert property (p_blanked_not_blank);

  property p_no_write_when_full;
    @(posedge fe_clk) disable iff (!fe_either_rst_n)
      wr_en |-> wr_level < (FIFO_DEPTH_LOG2 + 1)'(2 ** FIFO_DEPTH_LOG2);
  endproperty
  a_no_write_when_full :
  assert property (p_no_write_when_full);

  property p_fifo_empty_in_core_reset;
    @(posedge fe_clk) !core_run_fe |=> wr_level == '0;
  endproperty
  a_fifo_empty_in_core_reset :
  assert property (p_fifo_empty_in_core_reset);

  property p_load_at_boundary;
    @(posedge clk) disable iff (!unit_rst_n) entry_load == frame_last;
  endproperty
  a_load_at_boundary :
  assert property (p_load_at_boundary);

  property p_pop_leads_frame;
    @(posedge clk) disable iff (!unit_rst_n) pop |-> ##POP_LEAD frame_start;
  endproperty
  a_pop_leads_frame :
  assert property (p_pop_leads_frame);
`endif

endmodule
