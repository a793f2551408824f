// Capture and replay of one decimated stream
//
// A capture sums five frames of the chosen stream, rounds and saturates the sum to 4 bits with
// the job's shift, and packs 32 such samples into each word of the capture RAM. A replay reads
// the same RAM back in segments. The two never run together, so they share the RAM's one port.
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
    output iq_t  replay_sample,
    output logic busy
);

  localparam int unsigned WORD_ADDR_W = $clog2(CAPTURE_WORDS);
  localparam int unsigned WORD_LANE_W = $clog2(CAPTURE_WORD_SAMPLES);
  localparam int unsigned SUM_W = 7;
  localparam int unsigned ROUND_W = 8;
  localparam int unsigned DECIMATION = 5;
  localparam logic signed [ROUND_W-1:0] SAMPLE_MAX = 7;
  localparam logic signed [ROUND_W-1:0] SAMPLE_MIN = -8;

  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Capture control
  logic armed;
  logic taking;
  logic capturing;
  logic [1:0] stream;
  logic [2:0] shift;
  logic [16:0] left;
  logic [2:0] phase;
  logic decimate;
  logic store;
  logic store_last;
  logic [WORD_LANE_W-1:0] lane;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic replay_busy;

  assign capturing = armed || taking || decimate || store;
  assign capture_req_ready = alive && !capturing && !replay_busy && !segment_valid;
  assign busy = capturing || replay_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed        <= 1'b0;
      taking       <= 1'b0;
      decimate     <= 1'b0;
      store        <= 1'b0;
      store_last   <= 1'b0;
      capture_done <= 1'b0;
      phase        <= '0;
      lane         <= '0;
      word_addr    <= '0;
      left         <= '0;
    end else begin
      capture_done <= store && store_last;
      decimate     <= 1'b0;
      store        <= 1'b0;
      if (capture_req_valid && capture_req_ready) begin
        armed     <= 1'b1;
        phase     <= '0;
        lane      <= '0;
        word_addr <= '0;
        left      <= capture_req_length;
      end else if (frame_start && (armed || taking)) begin
        armed    <= 1'b0;
        taking   <= 1'b1;
        decimate <= phase == 3'(DECIMATION - 1);
        phase    <= phase == 3'(DECIMATION - 1) ? '0 : phase + 1'b1;
      end
      if (decimate) begin
        lane       <= lane + 1'b1;
        left       <= left - 1'b1;
        store      <= lane == '1 || left == 17'd1;
        store_last <= left == 17'd1;
        if (left == 17'd1) begin
          taking <= 1'b0;
        end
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

  // Five-sample sums
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  iq_t input_sample;

  assign input_sample = frame.blank || frame.blanked ? '0 : frame.stream[stream];

  always_ff @(posedge clk) begin
    if (frame_start && (armed || taking)) begin
      sum_i <= (phase == '0 ? '0 : sum_i) + SUM_W'(input_sample.i);
      sum_q <= (phase == '0 ? '0 : sum_q) + SUM_W'(input_sample.q);
    end
  end

  // Rounding and saturation
  function automatic logic [SAMPLE_W-1:0] round_sample(input logic signed [SUM_W-1:0] sum,
                                                       input logic [2:0] amount);
    logic signed [ROUND_W-1:0] widened;
    logic signed [ROUND_W-1:0] shifted;
    widened = ROUND_W'(sum);
    if (amount != '0) begin
      widened = widened + (ROUND_W'(1) <<< (amount - 1'b1));
    end
    shifted = widened >>> amount;
    if (shifted > SAMPLE_MAX) begin
      shifted = SAMPLE_MAX;
    end else if (shifted < SAMPLE_MIN) begin
      shifted = SAMPLE_MIN;
    end
    return shifted[SAMPLE_W-1:0];
  endfunction

  logic [CAPTURE_WORD_W-1:0] buffer;

  always_ff @(posedge clk) begin
    if (decimate) begin
      buffer[8*lane+:8] <= {round_sample(sum_i, shift), round_sample(sum_q, shift)};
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
      .rst_n             (rst_n),
      .hold              (capturing),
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
      .replay_sample     (replay_sample),
      .busy              (replay_busy)
  );

  // Capture RAM, 2,048 words of 32 samples
  bk_ram_1rw #(
      .WIDTH(CAPTURE_WORD_W),
      .DEPTH(CAPTURE_WORDS)
  ) u_capture (
      .clk  (clk),
      .en   (store || read_en),
      .we   (store),
      .addr (store ? word_addr : read_addr),
      .wdata(buffer),
      .rdata(read_data)
  );

`ifndef SYNTHESIS
  property p_one_user;
    @(posedge clk) disable iff (!rst_n) !(store && read_en);
  endproperty
  a_one_user :
  assert property (p_one_user);

  property p_capture_length;
    @(posedge clk) disable iff (!rst_n)
        capture_req_valid |-> capture_req_length != '0 && 32'(capture_req_length) <= CAPTURE_SAMPLES;
  endproperty
  a_capture_length :
  assert property (p_capture_length);

  // The pipeline needs three cycles between frames
  property p_frame_spacing;
    @(posedge clk) disable iff (!rst_n) frame_start |=> !frame_start ##1 !frame_start;
  endproperty
  a_frame_spacing :
  assert property (p_frame_spacing);

  property p_capture_held;
    @(posedge clk) disable iff (!rst_n)
        capture_req_valid && !capture_req_ready |=> capture_req_valid &&
        $stable(
        capture_req_stream
    ) && $stable(
        capture_req_shift
    ) && $stable(
        capture_req_length
    );
  endproperty
  a_capture_held :
  assert property (p_capture_held);
`endif

endmodule
