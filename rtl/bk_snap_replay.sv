// Capture replay: segment queue, word reads, sample stream and carrier wipe
//
// A reader walks the capture words of each queued segment and keeps up to three words in flight or
// waiting, so the sample stream never stalls inside a segment, even where a segment ends and the
// next begins in words that give one sample each. The stream side sends one sample per cycle,
// spaces segment starts by their minimum, and wipes each sample with an NCO reset at the segment's
// first sample.
module bk_snap_replay
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter type iq_t = bk_iq_t,
    localparam int unsigned WORD_ADDR_W = $clog2(CAPTURE_WORDS),
    localparam int unsigned WORD_LANE_W = $clog2(CAPTURE_WORD_SAMPLES)
) (
    input logic clk,
    input logic rst_n,
    input logic hold_next,

    input  logic                      segment_valid,
    output logic                      segment_ready,
    input  logic [CAPTURE_ADDR_W-1:0] segment_start,
    input  logic [      LENGTH_W-1:0] segment_length,
    input  logic [   CARR_FREQ_W-1:0] segment_freq,
    input  logic [  MIN_CYCLES_W-1:0] segment_min_cycles,

    output logic                      read_en,
    output logic [   WORD_ADDR_W-1:0] read_addr,
    input  logic [CAPTURE_WORD_W-1:0] read_data,

    output logic replay_valid,
    output logic replay_first,
    output logic replay_start,
    output iq_t  replay_sample,
    output logic busy,
    output logic busy_next
);

  localparam int unsigned SEGMENTS = 2;
  localparam int unsigned WORDS = 3;
  localparam int unsigned WORD_INDEX_W = 2;
  localparam int unsigned LEVEL_W = 2;

  typedef struct packed {
    logic [CAPTURE_ADDR_W-1:0] start;
    logic [LENGTH_W-1:0] length;
    logic [CARR_FREQ_W-1:0] freq;
    logic [MIN_CYCLES_W-1:0] min_cycles;
  } segment_t;

  typedef struct packed {
    logic [WORD_LANE_W-1:0] low;
    logic [WORD_LANE_W-1:0] high;
    logic first;
    logic last;
    logic [CARR_FREQ_W-1:0] freq;
    logic [MIN_CYCLES_W-1:0] min_cycles;
  } word_info_t;

  // Segment queue
  segment_t segments[SEGMENTS];
  logic segment_write;
  logic segment_read;
  logic [1:0] segment_level;
  logic [1:0] segment_level_next;
  logic segment_take;
  segment_t segment_head;

  assign segment_head = segments[segment_read];
  assign segment_level_next = segment_level + 2'(segment_valid && segment_ready) - 2'(segment_take);

  always_ff @(posedge clk) begin
    if (segment_valid && segment_ready) begin
      segments[segment_write] <= '{
          start: segment_start,
          length: segment_length,
          freq: segment_freq,
          min_cycles: segment_min_cycles
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_write <= 1'b0;
      segment_read  <= 1'b0;
      segment_level <= '0;
      segment_ready <= 1'b0;
    end else begin
      if (segment_valid && segment_ready) begin
        segment_write <= !segment_write;
      end
      if (segment_take) begin
        segment_read <= !segment_read;
      end
      segment_level <= segment_level_next;
      segment_ready <= !hold_next && segment_level_next != 2'(SEGMENTS);
    end
  end

  // Word reader
  logic reading;
  logic reading_next;
  logic [CAPTURE_ADDR_W-1:0] read_sample;
  logic [LENGTH_W-1:0] read_left;
  logic read_first;
  logic [CARR_FREQ_W-1:0] read_freq;
  logic [MIN_CYCLES_W-1:0] read_min_cycles;
  logic [LEVEL_W-1:0] reserved;
  logic [LEVEL_W-1:0] reserved_next;
  logic issue;
  logic [WORD_LANE_W-1:0] issue_low;
  logic [WORD_LANE_W:0] issue_room;
  logic issue_last;
  logic [WORD_LANE_W-1:0] issue_high;
  logic pending;
  word_info_t pending_info;
  logic word_pop;

  assign segment_take = !reading && segment_level != '0;
  assign issue = reading && reserved != LEVEL_W'(WORDS);
  assign issue_low = read_sample[WORD_LANE_W-1:0];
  assign issue_room = (WORD_LANE_W + 1)'(CAPTURE_WORD_SAMPLES) - (WORD_LANE_W + 1)'(issue_low);
  assign issue_last = read_left[LENGTH_W-1:WORD_LANE_W+1] == '0 && read_left[WORD_LANE_W:0] <= issue_room;
  assign issue_high = issue_last ? issue_low + WORD_LANE_W'(read_left[WORD_LANE_W:0] - 1'b1) : '1;
  assign read_en = issue;
  assign read_addr = read_sample[CAPTURE_ADDR_W-1:WORD_LANE_W];
  assign reading_next = segment_take || (reading && !(issue && issue_last));
  assign reserved_next = reserved + LEVEL_W'(issue) - LEVEL_W'(word_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading  <= 1'b0;
      pending  <= 1'b0;
      reserved <= '0;
    end else begin
      pending  <= issue;
      reserved <= reserved_next;
      reading  <= reading_next;
    end
  end

  always_ff @(posedge clk) begin
    if (segment_take) begin
      read_sample     <= segment_head.start;
      read_left       <= segment_head.length;
      read_first      <= 1'b1;
      read_freq       <= segment_head.freq;
      read_min_cycles <= segment_head.min_cycles;
    end else if (issue) begin
      read_sample <= read_sample + CAPTURE_ADDR_W'(issue_room);
      read_left   <= read_left - LENGTH_W'(issue_room);
      read_first  <= 1'b0;
    end
    if (issue) begin
      pending_info <= '{
          low: issue_low,
          high: issue_high,
          first: read_first,
          last: issue_last,
          freq: read_freq,
          min_cycles: read_min_cycles
      };
    end
  end

  // Words waiting for the stream
  logic [CAPTURE_WORD_W-1:0] word_data[WORDS];
  word_info_t word_info[WORDS];
  logic [WORD_INDEX_W-1:0] word_write;
  logic [WORD_INDEX_W-1:0] word_read;
  logic [LEVEL_W-1:0] word_level;
  word_info_t head;
  logic [CAPTURE_WORD_W-1:0] head_data;

  function automatic logic [WORD_INDEX_W-1:0] next_word(input logic [WORD_INDEX_W-1:0] index);
    return index == WORD_INDEX_W'(WORDS - 1) ? '0 : index + 1'b1;
  endfunction

  // Three entries behind a 2-bit index, so the unused fourth value is steered to entry 0
  always_comb begin
    case (word_read)
      2'd1: begin
        head      = word_info[1];
        head_data = word_data[1];
      end
      2'd2: begin
        head      = word_info[2];
        head_data = word_data[2];
      end
      default: begin
        head      = word_info[0];
        head_data = word_data[0];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (pending) begin
      word_data[word_write] <= read_data;
      word_info[word_write] <= pending_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_write <= '0;
      word_read  <= '0;
      word_level <= '0;
    end else begin
      if (pending) begin
        word_write <= next_word(word_write);
      end
      if (word_pop) begin
        word_read <= next_word(word_read);
      end
      word_level <= word_level + LEVEL_W'(pending) - LEVEL_W'(word_pop);
    end
  end

  // Sample stream
  logic entry_started;
  logic [WORD_LANE_W-1:0] lane;
  logic [WORD_LANE_W-1:0] lane_now;
  logic in_segment;
  logic in_segment_next;
  logic [MIN_CYCLES_W-1:0] space_left;
  logic segment_opens;
  logic emit;
  logic emit_first;
  logic [CARR_FREQ_W-1:0] wipe_freq;

  assign lane_now = entry_started ? lane : head.low;
  assign segment_opens = head.first && !entry_started;
  assign emit = word_level != '0 && (!segment_opens || space_left == '0);
  assign emit_first = emit && segment_opens;
  assign word_pop = emit && lane_now == head.high;
  assign in_segment_next = emit_first ? !(word_pop && head.last) :
      in_segment && !(emit && word_pop && head.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_started <= 1'b0;
      lane          <= '0;
      in_segment    <= 1'b0;
      space_left    <= '0;
    end else begin
      if (emit) begin
        entry_started <= !word_pop;
        lane          <= lane_now + 1'b1;
      end
      in_segment <= in_segment_next;
      if (emit_first) begin
        space_left <= head.min_cycles == '0 ? '0 : head.min_cycles - 1'b1;
      end else if (space_left != '0) begin
        space_left <= space_left - 1'b1;
      end
    end
  end

  // Selected sample and the phase it is wiped with
  // The phase is kept as two halves and the carry that the high half has yet to take, so a step is
  // two 16-bit adds side by side. The octant adds that carry into the top bits alone.
  localparam int unsigned PHASE_LOW_W = CARR_FREQ_W / 2;
  localparam int unsigned PHASE_HIGH_W = CARR_FREQ_W - PHASE_LOW_W;

  logic sample_valid;
  logic sample_first;
  iq_t sample;
  logic [2:0] sample_octant;
  logic [PHASE_LOW_W-1:0] wipe_low;
  logic [PHASE_HIGH_W-1:0] wipe_high;
  logic wipe_carry;
  logic [2:0] wipe_octant;

  assign wipe_octant = wipe_high[PHASE_HIGH_W-1-:3] +
      3'(wipe_carry && &wipe_high[PHASE_HIGH_W-4:0]);

  always_ff @(posedge clk) begin
    if (emit_first) begin
      wipe_low   <= head.freq[PHASE_LOW_W-1:0];
      wipe_high  <= head.freq[CARR_FREQ_W-1:PHASE_LOW_W];
      wipe_carry <= 1'b0;
      wipe_freq  <= head.freq;
    end else if (emit) begin
      {wipe_carry, wipe_low} <= {1'b0, wipe_low} + {1'b0, wipe_freq[PHASE_LOW_W-1:0]};
      wipe_high <= wipe_high + wipe_freq[CARR_FREQ_W-1:PHASE_LOW_W] + PHASE_HIGH_W'(wipe_carry);
    end
    sample        <= head_data[8*lane_now+:8];
    sample_octant <= emit_first ? 3'd0 : wipe_octant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample_first <= 1'b0;
    end else begin
      sample_valid <= emit;
      sample_first <= emit_first;
    end
  end

  // Wipe, times exp(-j phase) with the 8-entry tables
  localparam logic signed [2:0] COS[8] = '{
      3'sd2,
      3'sd1,
      -3'sd1,
      -3'sd2,
      -3'sd2,
      -3'sd1,
      3'sd1,
      3'sd2
  };
  localparam logic signed [2:0] SIN[8] = '{
      3'sd1,
      3'sd2,
      3'sd2,
      3'sd1,
      -3'sd1,
      -3'sd2,
      -3'sd2,
      -3'sd1
  };
  localparam int unsigned WIPE_W = 7;

  logic signed [WIPE_W-1:0] wiped_i;
  logic signed [WIPE_W-1:0] wiped_q;
  // The rounded values lie in -6 to 6, so their top bits are only sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIPE_W-1:0] rounded_i;
  logic signed [WIPE_W-1:0] rounded_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [WIPE_W-1:0] sample_i;
  logic signed [WIPE_W-1:0] sample_q;
  logic signed [WIPE_W-1:0] cosine;
  logic signed [WIPE_W-1:0] sine;

  assign sample_i = WIPE_W'(sample.i);
  assign sample_q = WIPE_W'(sample.q);
  assign cosine = WIPE_W'(COS[sample_octant]);
  assign sine = WIPE_W'(SIN[sample_octant]);
  assign wiped_i = sample_i * cosine + sample_q * sine;
  assign wiped_q = sample_q * cosine - sample_i * sine;
  assign rounded_i = (wiped_i + WIPE_W'(2)) >>> 2;
  assign rounded_q = (wiped_q + WIPE_W'(2)) >>> 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid <= 1'b0;
      replay_start <= 1'b0;
    end else begin
      replay_valid <= sample_valid;
      replay_start <= sample_valid && sample_first;
    end
  end

  // The first flag is read only beside replay_valid, so like the sample it takes no reset, which
  // gives the port a faster flop.
  always_ff @(posedge clk) begin
    replay_first <= sample_first;
    replay_sample.i <= SAMPLE_W'(rounded_i);
    replay_sample.q <= SAMPLE_W'(rounded_q);
  end

  // Busy now, and in the next cycle for the unit's registered busy
  assign busy = reading || segment_level != '0 || reserved != '0 || in_segment || sample_valid ||
      replay_valid;
  assign busy_next = reading_next || segment_level_next != '0 || reserved_next != '0 ||
      in_segment_next || emit || sample_valid;

`ifndef SYNTHESIS
  property p_segment_held;
    @(posedge clk) disable iff (!rst_n)
        segment_valid && !segment_ready |=> segment_valid && $stable(
        segment_start
    ) && $stable(
        segment_length
    ) && $stable(
        segment_freq
    ) && $stable(
        segment_min_cycles
    );
  endproperty
  a_segment_held :
  assert property (p_segment_held);

  property p_segment_room;
    @(posedge clk) disable iff (!rst_n) segment_valid && segment_ready |-> segment_level != 2'(SEGMENTS);
  endproperty
  a_segment_room :
  assert property (p_segment_room);

  property p_busy_next;
    @(posedge clk) disable iff (!rst_n) busy == $past(
        busy_next
    );
  endproperty
  a_busy_next :
  assert property (p_busy_next);

  // Inside a segment the next word is always there
  property p_no_bubble;
    @(posedge clk) disable iff (!rst_n) in_segment |-> word_level != '0;
  endproperty
  a_no_bubble :
  assert property (p_no_bubble);

  property p_reserved_bound;
    @(posedge clk) disable iff (!rst_n) word_level <= reserved;
  endproperty
  a_reserved_bound :
  assert property (p_reserved_bound);

  // The split phase gives the octant of the whole 32-bit phase
  logic [CARR_FREQ_W-1:0] wipe_phase_check;

  always_ff @(posedge clk) begin
    if (emit_first) begin
      wipe_phase_check <= head.freq;
    end else if (emit) begin
      wipe_phase_check <= wipe_phase_check + wipe_freq;
    end
  end

  property p_wipe_octant;
    @(posedge clk) disable iff (!rst_n) in_segment |-> wipe_octant == wipe_phase_check[CARR_FREQ_W-1-:3];
  endproperty
  a_wipe_octant :
  assert property (p_wipe_octant);

  property p_segment_length;
    @(posedge clk) disable iff (!rst_n) segment_valid |-> segment_length != '0;
  endproperty
  a_segment_length :
  assert property (p_segment_length);
`endif

endmodule
