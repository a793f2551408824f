// Capture and replay of one decimated stream
//
// A capture wipes the chosen stream with its own carrier NCO at the input rate, sums five wiped
// samples, rounds and saturates the sum to 4 bits with the job's shift, and packs 32 such samples
// into each word of the capture RAM. One input sample arrives per frame, so the wipe and the sum
// run as a short pipeline behind each frame start. A replay reads the same RAM back in segments.
// The two never run together, so they share the RAM's one port.
module bk_snap
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter type frame_t = bk_frame_t,
    parameter type iq_t = bk_iq_t
) (
    input logic clk,
    input logic rst_n,

    input logic   frame_start,
    input frame_t frame,

    input  logic                      capture_req_valid,
    output logic                      capture_req_ready,
    input  logic [               1:0] capture_req_stream,
    input  logic [               2:0] capture_req_shift,
    input  logic [              16:0] capture_req_length,
    input  logic [   CARR_FREQ_W-1:0] capture_req_freq,
    output logic                      capture_done,
    output logic [SAMPLE_INDEX_W-1:0] capture_index,

    input  logic                      segment_valid,
    output logic                      segment_ready,
    input  logic [CAPTURE_ADDR_W-1:0] segment_start,
    input  logic [      LENGTH_W-1:0] segment_length,
    input  logic [   CARR_FREQ_W-1:0] segment_freq,
    input  logic [  MIN_CYCLES_W-1:0] segment_min_cycles,

    output logic replay_valid,
    output logic replay_first,
    output logic replay_start,
    output iq_t  replay_sample,
    output logic busy
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned WORD_ADDR_W = $clog2(CAPTURE_WORDS);
  localparam int unsigned WORD_LANE_W = $clog2(CAPTURE_WORD_SAMPLES);
  localparam int unsigned DECIMATION = 5;
  localparam int unsigned TABLE_INDEX_W = bk_corr_pkg::PHASE_INDEX_W;
  localparam int unsigned TABLE_W = bk_corr_pkg::TRIG_W;
  localparam int unsigned PRODUCT_W = bk_corr_pkg::PRODUCT_W;
  localparam int unsigned WIPED_W = bk_corr_pkg::WIPE_W;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned ROUND_W = 13;
  localparam int unsigned TABLE_GAIN_SHIFT = 5;
  localparam int unsigned PHASE_HALF_W = CARR_FREQ_W / 2;
  localparam logic signed [ROUND_W-1:0] SAMPLE_MAX = 7;
  localparam logic signed [ROUND_W-1:0] SAMPLE_MIN = -8;

  // Where an input sample sits in the capture
  typedef struct packed {
    logic group_first;
    logic group_last;
    logic capture_last;
  } marks_t;

  logic alive;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Capture control
  logic armed;
  logic armed_next;
  logic taking;
  logic taking_next;
  logic take;
  logic accept;
  logic capturing;
  logic capturing_next;
  logic [1:0] stream;
  logic [2:0] shift;
  logic [16:0] left;
  logic [2:0] position;
  logic group_last;
  logic took;
  logic looked_up;
  logic multiplied;
  logic wiped;
  logic summed;
  logic rounded;
  marks_t wiped_marks;
  logic rounded_last;
  logic store;
  logic store_next;
  logic store_last;
  logic [WORD_LANE_W-1:0] lane;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic replay_busy;
  logic replay_busy_next;
  logic capture_ready_q;

  assign accept = capture_req_valid && capture_req_ready;
  assign take = frame_start && (armed || taking);
  assign group_last = position == 3'(DECIMATION - 1);
  assign capture_req_ready = alive && capture_ready_q;

  // Capture flags now and in the next cycle
  // The next-cycle value feeds the registered busy and the replay's registered segment ready, so
  // neither port hangs off the OR of the flags.
  assign armed_next = accept || (armed && !take);
  assign taking_next = take && !accept ? !(group_last && left == 17'd1) : taking;
  assign store_next = rounded && (lane == '1 || rounded_last);
  assign capturing = armed || taking || took || looked_up || multiplied || wiped || summed ||
      rounded || store;
  assign capturing_next = armed_next || taking_next || take || took || looked_up || multiplied ||
      (wiped && wiped_marks.group_last) || summed || store_next;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      busy <= 1'b0;
    end else begin
      busy <= capturing_next || replay_busy_next;
    end
  end

  // Capture ready, from registers only
  // It follows the idle state of the cycle before and drops for the cycle after a request is taken,
  // so the request no longer waits on segment_valid in the same cycle. A segment and a capture
  // request never meet, because the job queue asks for a capture only after the last search has
  // delivered its bins (asserted below).
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      capture_ready_q <= 1'b0;
    end else begin
      capture_ready_q <= !capturing && !replay_busy && !segment_valid && !accept;
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      armed        <= 1'b0;
      taking       <= 1'b0;
      position     <= '0;
      left         <= '0;
      took         <= 1'b0;
      looked_up    <= 1'b0;
      multiplied   <= 1'b0;
      wiped        <= 1'b0;
      summed       <= 1'b0;
      rounded      <= 1'b0;
      store        <= 1'b0;
      store_last   <= 1'b0;
      capture_done <= 1'b0;
      lane         <= '0;
      word_addr    <= '0;
    end else begin
      armed        <= armed_next;
      taking       <= taking_next;
      took         <= take;
      looked_up    <= took;
      multiplied   <= looked_up;
      wiped        <= multiplied;
      summed       <= wiped && wiped_marks.group_last;
      rounded      <= summed;
      store        <= store_next;
      capture_done <= store && store_last;

      if (accept) begin
        position  <= '0;
        left      <= capture_req_length;
        lane      <= '0;
        word_addr <= '0;
      end else if (take) begin
        position <= group_last ? '0 : position + 1'b1;
        if (group_last) begin
          left <= left - 1'b1;
        end
      end

      if (rounded) begin
        lane       <= lane + 1'b1;
        store_last <= rounded_last;
      end
      if (store) begin
        word_addr <= word_addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_req_valid && capture_req_ready) begin
      stream <= capture_req_stream;
      shift  <= capture_req_shift;
    end
    if (frame_start && armed) begin
      capture_index <= frame.index;
    end
  end

  // Capture NCO, at phase 0 on the first input sample
  // We add the high half in the cycle after the take, with a registered carry, because the whole
  // add and its select barely met the clock. The next take is a frame later.
  logic [CARR_FREQ_W-1:0] capture_freq;
  logic [CARR_FREQ_W-1:0] capture_phase;
  logic phase_carry;
  logic [TABLE_INDEX_W-1:0] table_index;
  iq_t taken_sample;
  marks_t taken_marks;

  always_ff @(posedge clk) begin
    if (capture_req_valid && capture_req_ready) begin
      capture_freq <= capture_req_freq;
    end

    if (capture_req_valid && capture_req_ready) begin
      capture_phase[PHASE_HALF_W-1:0] <= '0;
    end else if (take) begin
      {phase_carry, capture_phase[PHASE_HALF_W-1:0]} <= {1'b0, capture_phase[PHASE_HALF_W-1:0]} +
          {1'b0, capture_freq[PHASE_HALF_W-1:0]};
    end

    if (capture_req_valid && capture_req_ready) begin
      capture_phase[CARR_FREQ_W-1:PHASE_HALF_W] <= '0;
    end else if (took) begin
      capture_phase[CARR_FREQ_W-1:PHASE_HALF_W] <= capture_phase[CARR_FREQ_W-1:PHASE_HALF_W] +
          capture_freq[CARR_FREQ_W-1:PHASE_HALF_W] + PHASE_HALF_W'(phase_carry);
    end

    if (take) begin
      table_index              <= capture_phase[CARR_FREQ_W-1-:TABLE_INDEX_W];
      taken_sample             <= frame.blank || frame.blanked ? '0 : frame.stream[stream];
      taken_marks.group_first  <= position == '0;
      taken_marks.group_last   <= group_last;
      taken_marks.capture_last <= group_last && left == 17'd1;
    end
  end

  // Carrier lookup
  logic signed [TABLE_W-1:0] table_cos;
  logic signed [TABLE_W-1:0] table_sin;
  iq_t looked_up_sample;
  marks_t looked_up_marks;

  always_ff @(posedge clk) begin
    if (took) begin
      table_cos        <= bk_corr_pkg::carrier_cos(table_index);
      table_sin        <= bk_corr_pkg::carrier_sin(table_index);
      looked_up_sample <= taken_sample;
      looked_up_marks  <= taken_marks;
    end
  end

  // Wipe products
  logic signed [PRODUCT_W-1:0] product_ic;
  logic signed [PRODUCT_W-1:0] product_qs;
  logic signed [PRODUCT_W-1:0] product_qc;
  logic signed [PRODUCT_W-1:0] product_is;
  marks_t multiplied_marks;

  always_ff @(posedge clk) begin
    if (looked_up) begin
      product_ic       <= PRODUCT_W'(looked_up_sample.i) * PRODUCT_W'(table_cos);
      product_qs       <= PRODUCT_W'(looked_up_sample.q) * PRODUCT_W'(table_sin);
      product_qc       <= PRODUCT_W'(looked_up_sample.q) * PRODUCT_W'(table_cos);
      product_is       <= PRODUCT_W'(looked_up_sample.i) * PRODUCT_W'(table_sin);
      multiplied_marks <= looked_up_marks;
    end
  end

  // Wipe sums, a multiplication by exp(-j phase)
  logic signed [WIPED_W-1:0] wiped_i;
  logic signed [WIPED_W-1:0] wiped_q;

  always_ff @(posedge clk) begin
    if (multiplied) begin
      wiped_i     <= WIPED_W'(product_ic) + WIPED_W'(product_qs);
      wiped_q     <= WIPED_W'(product_qc) - WIPED_W'(product_is);
      wiped_marks <= multiplied_marks;
    end
  end

  // Five-sample sums
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  logic summed_last;

  always_ff @(posedge clk) begin
    if (wiped) begin
      sum_i       <= (wiped_marks.group_first ? '0 : sum_i) + SUM_W'(wiped_i);
      sum_q       <= (wiped_marks.group_first ? '0 : sum_q) + SUM_W'(wiped_q);
      summed_last <= wiped_marks.capture_last;
    end
  end

  // Rounding: the half of the table's gain and the shift together
  logic signed [ROUND_W-1:0] round_i;
  logic signed [ROUND_W-1:0] round_q;
  logic [ROUND_W-1:0] half;

  assign half = ROUND_W'(1) << (4'(shift) + 4'(TABLE_GAIN_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (summed) begin
      round_i      <= ROUND_W'(sum_i) + $signed(half);
      round_q      <= ROUND_W'(sum_q) + $signed(half);
      rounded_last <= summed_last;
    end
  end

  // Shift and saturation
  function automatic logic [SAMPLE_W-1:0] saturate(input logic signed [ROUND_W-1:0] value,
                                                   input logic [2:0] amount);
    logic signed [ROUND_W-1:0] shifted;
    shifted = value >>> (4'(amount) + 4'(TABLE_GAIN_SHIFT));
    if (shifted > SAMPLE_MAX) begin
      shifted = SAMPLE_MAX;
    end else if (shifted < SAMPLE_MIN) begin
      shifted = SAMPLE_MIN;
    end
    return shifted[SAMPLE_W-1:0];
  endfunction

  logic [CAPTURE_WORD_W-1:0] buffer;

  always_ff @(posedge clk) begin
    if (rounded) begin
      buffer[8*lane+:8] <= {saturate(round_i, shift), saturate(round_q, shift)};
    end
  end

  // Replay
  logic read_en;
  logic [WORD_ADDR_W-1:0] read_addr;
  logic [CAPTURE_WORD_W-1:0] read_data;

  bk_snap_replay #(
      .iq_t(iq_t)
  ) u_replay (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .hold_next         (capturing_next),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .read_en           (read_en),
      .read_addr         (read_addr),
      .read_data         (read_data),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_start      (replay_start),
      .replay_sample     (replay_sample),
      .busy              (replay_busy),
      .busy_next         (replay_busy_next)
  );

  // Capture RAM, 2,048 words of 32 samples
  bk_ram_1rw #(
      .WIDTH(CAPTURE_WORD_W),
      .DEPTH(CAPTURE_WORDS)
  ) u_capture (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .en   (store || read_en),
      .we   (store),
      .addr (store ? word_addr : read_addr),
      .wdata(buffer),
      .rdata(read_data)
  );

`ifndef SYNTHESIS
  property p_one_user;
    @(posedge clk) disable iff (!unit_rst_n) !(store && read_en);
  endproperty
  a_one_user :
  assert property (p_one_user);

  property p_capture_length;
    @(posedge clk) disable iff (!unit_rst_n)
        capture_req_valid |-> capture_req_length != '0 && 32'(capture_req_length) <= CAPTURE_SAMPLES;
  endproperty
  a_capture_length :
  assert property (p_capture_length);

  property p_capture_alone;
    @(posedge clk) disable iff (!unit_rst_n) capture_req_valid && capture_req_ready |-> !segment_valid;
  endproperty
  a_capture_alone :
  assert property (p_capture_alone);

  property p_capture_held;
    @(posedge clk) disable iff (!unit_rst_n)
        capture_req_valid && !capture_req_ready |=> capture_req_valid &&
        $stable(
        capture_req_stream
    ) && $stable(
        capture_req_shift
    ) && $stable(
        capture_req_length
    ) && $stable(
        capture_req_freq
    );
  endproperty
  a_capture_held :
  assert property (p_capture_held);

  // The registered busy and segment ready stand for the flags they are formed from
  property p_busy_registered;
    @(posedge clk) disable iff (!unit_rst_n) busy == (capturing || replay_busy);
  endproperty
  a_busy_registered :
  assert property (p_busy_registered);

  property p_capturing_next;
    @(posedge clk) disable iff (!unit_rst_n) capturing == $past(
        capturing_next
    );
  endproperty
  a_capturing_next :
  assert property (p_capturing_next);

  property p_segment_not_while_capturing;
    @(posedge clk) disable iff (!unit_rst_n) segment_ready |-> !capturing;
  endproperty
  a_segment_not_while_capturing :
  assert property (p_segment_not_while_capturing);

  // The high half of the NCO add needs the cycle after each frame start
  property p_frame_spacing;
    @(posedge clk) disable iff (!unit_rst_n) frame_start |=> !frame_start;
  endproperty
  a_frame_spacing :
  assert property (p_frame_spacing);

  // Every group of five ends in one decimated sample, and the last one in a store
  property p_group_sum;
    @(posedge clk) disable iff (!unit_rst_n) wiped && wiped_marks.group_last |=> summed;
  endproperty
  a_group_sum :
  assert property (p_group_sum);

  property p_last_stored;
    @(posedge clk) disable iff (!unit_rst_n) rounded && rounded_last |=> store ##1 capture_done;
  endproperty
  a_last_stored :
  assert property (p_last_stored);

  // The pipeline drains before a replay may read the RAM
  property p_no_read_while_capturing;
    @(posedge clk) disable iff (!unit_rst_n) capturing |-> !read_en;
  endproperty
  a_no_read_while_capturing :
  assert property (p_no_read_while_capturing);

  // The wiped sum stays inside its register
  property p_sum_range;
    @(posedge clk) disable iff (!unit_rst_n) summed |-> sum_i <= 12'sd1760 && sum_i >= -12'sd1760 &&
        sum_q <= 12'sd1760 && sum_q >= -12'sd1760;
  endproperty
  a_sum_range :
  assert property (p_sum_range);
`endif

endmodule
