// Ingress window: amplitude histograms and stuck-bit check
//
// Every frame loads one raw sample per stream. Each of the eight components has its own bank of 16
// counters, and the bin of the frame's value is read in cycle 0 and written back incremented in
// cycle 1, so no counter needs an adder of its own. In the same frames we collect which fe_data bits
// were seen at 1 and at 0. After the window's last frame the counts are copied into the published
// bank in one cycle and the stuck bits are settled, which keeps every host read of a window whole.
module bk_fe_window
  import bk_pkg::*;
#(
    parameter type event_t = bk_event_t,
    localparam int unsigned WINDOW_W = 24,
    localparam int unsigned COUNT_W = 24,
    localparam int unsigned BINS = 16,
    localparam int unsigned BIN_W = 4,
    localparam int unsigned COMPONENTS = 2 * NUM_STREAMS,
    localparam int unsigned READ_ADDR_W = 7,
    localparam int unsigned FE_BITS = NUM_STREAMS * $bits(bk_iq_t),
    localparam int unsigned SEQUENCE_W = 16,
    localparam int unsigned STUCK_MIN_ENTRIES = 64
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic                        entry_blank,
    input  bk_iq_t [   NUM_STREAMS-1:0] entry_stream,
    input  logic   [   NUM_STREAMS-1:0] blanked,
    input  logic   [SAMPLE_INDEX_W-1:0] index,
    input  logic   [      WINDOW_W-1:0] window_length,
    input  logic                        window_restart,
    input  logic   [   READ_ADDR_W-1:0] read_bin,
    output logic   [       COUNT_W-1:0] read_count,
    output logic   [    SEQUENCE_W-1:0] window_sequence,
    output logic                        valid,
    output logic   [SAMPLE_INDEX_W-1:0] end_index,
    output logic   [       FE_BITS-1:0] stuck_status,
    output logic   [       FE_BITS-1:0] stuck_level,
    output logic                        window_pulse,
    output logic                        stuck_pulse,
    output logic                        event_valid,
    output event_t                      window_event
);

  localparam int unsigned ENTRIES_W = $clog2(STUCK_MIN_ENTRIES) + 1;
  localparam int unsigned BIT_NUMBER_W = $clog2(FE_BITS);
  localparam int unsigned NEW_STUCK_BIT = 16;
  localparam int unsigned STUCK_BIT_LSB = 17;

  // Frame values of the eight components, I of stream s at 2s + 1 and Q at 2s as on the port
  logic [COMPONENTS-1:0][BIN_W-1:0] frame_value;
  logic [COMPONENTS-1:0] frame_counted;
  logic [FE_BITS-1:0] frame_word;

  logic [WINDOW_W-1:0] position;
  logic [WINDOW_W-1:0] last_position;
  logic at_last;

  logic [COMPONENTS-1:0][BIN_W-1:0] bin_q;
  logic [COMPONENTS-1:0] count_en_q;
  logic [COMPONENTS-1:0] write_en_q;
  logic [COMPONENTS-1:0][COUNT_W-1:0] read_q;
  logic [COMPONENTS-1:0][BINS-1:0][COUNT_W-1:0] counting;
  logic [COMPONENTS-1:0][BINS-1:0][COUNT_W-1:0] published;

  logic [FE_BITS-1:0] seen_one;
  logic [FE_BITS-1:0] seen_zero;
  logic [FE_BITS-1:0] last_word;
  logic [ENTRIES_W-1:0] entries;

  logic end_q;
  logic settle_q;
  logic publish_q;
  logic enough_q;
  logic [FE_BITS-1:0] stuck_next;
  logic [FE_BITS-1:0] newly_stuck;
  logic [BIT_NUMBER_W-1:0] lowest_new;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_frame
    assign frame_value[2*s+1]   = BIN_W'(entry_stream[s].i) ^ BIN_W'(1 << (BIN_W - 1));
    assign frame_value[2*s]     = BIN_W'(entry_stream[s].q) ^ BIN_W'(1 << (BIN_W - 1));
    assign frame_counted[2*s+1] = !entry_blank && !blanked[s];
    assign frame_counted[2*s]   = !entry_blank && !blanked[s];
  end
  assign frame_word = entry_stream;

  // Window position
  // The host's restart pulse comes with the new length, and a frame loaded in the pulse's cycle or
  // later is in the new window. last_position still holds the old length in that cycle, so a frame
  // loaded with the pulse ends its window only if the new length is 1. The restart flop, a cycle
  // later, abandons the window ends in flight and clears the histogram banks.
  logic restart;
  logic first_is_last;
  logic loaded_end;
  logic first_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= 1'b0;
    end else begin
      restart <= window_restart;
    end
  end

  assign at_last = window_length != '0 && position == last_position;
  assign first_is_last = window_length == WINDOW_W'(1);
  assign loaded_end = window_restart ? first_is_last : at_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_position <= '0;
      position      <= '0;
      end_q         <= 1'b0;
      first_end_q   <= 1'b0;
    end else begin
      last_position <= window_length - 1'b1;
      end_q         <= 1'b0;
      first_end_q   <= 1'b0;
      if (load && window_length != '0) begin
        if (loaded_end) begin
          position    <= '0;
          end_q       <= 1'b1;
          first_end_q <= window_restart;
        end else if (window_restart) begin
          position <= WINDOW_W'(1);
        end else begin
          position <= position + 1'b1;
        end
      end else if (window_restart) begin
        position <= '0;
      end
    end
  end

  // Counting, read in cycle 0 and written back in cycle 1
  // A frame loaded with the restart pulse reads its bin while the bank clears, so it reads 0.
  logic [COMPONENTS-1:0] clear_bank;
  logic [COMPONENTS-1:0] publish_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q      <= '0;
      count_en_q <= '0;
      write_en_q <= '0;
      read_q     <= '0;
    end else begin
      count_en_q <= '0;
      if (load && window_length != '0) begin
        bin_q      <= frame_value;
        count_en_q <= frame_counted;
      end
      write_en_q <= count_en_q;
      for (int c = 0; c < COMPONENTS; c++) begin
        read_q[c] <= clear_bank[c] ? '0 : counting[c][bin_q[c]];
      end
    end
  end

  // Bank clears and copies
  // Each bank has its own clear and copy flops, loaded a cycle early with what restart || publish_q
  // and publish_q && !restart will be, so the 6,144 bank flops hang off flops of their own rather
  // than off the restart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_bank   <= '0;
      publish_bank <= '0;
    end else begin
      clear_bank   <= {COMPONENTS{window_restart || (settle_q && !restart)}};
      publish_bank <= {COMPONENTS{settle_q && !restart && !window_restart}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= '0;
    end else begin
      for (int c = 0; c < COMPONENTS; c++) begin
        if (clear_bank[c]) begin
          counting[c] <= '0;
        end else if (write_en_q[c]) begin
          counting[c][bin_q[c]] <= read_q[c] + 1'b1;
        end
      end
    end
  end

  // Bits seen over the window's non-blank entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_one  <= '0;
      seen_zero <= '0;
      last_word <= '0;
      entries   <= '0;
    end else if (window_restart && load && !entry_blank && window_length != '0) begin
      seen_one  <= frame_word;
      seen_zero <= ~frame_word;
      last_word <= frame_word;
      entries   <= ENTRIES_W'(1);
    end else if (window_restart || publish_q) begin
      seen_one  <= '0;
      seen_zero <= '0;
      entries   <= '0;
    end else if (load && !entry_blank && window_length != '0) begin
      seen_one  <= seen_one | frame_word;
      seen_zero <= seen_zero | ~frame_word;
      last_word <= frame_word;
      if (entries != ENTRIES_W'(STUCK_MIN_ENTRIES)) begin
        entries <= entries + 1'b1;
      end
    end
  end

  // Window end: settle the stuck bits, then publish
  always_comb begin
    lowest_new = '0;
    for (int b = FE_BITS - 1; b >= 0; b--) begin
      if (newly_stuck[b]) begin
        lowest_new = BIT_NUMBER_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q    <= 1'b0;
      publish_q   <= 1'b0;
      enough_q    <= 1'b0;
      stuck_next  <= '0;
      newly_stuck <= '0;
    end else begin
      settle_q  <= end_q && (!restart || first_end_q);
      publish_q <= settle_q && !restart;
      if (settle_q) begin
        enough_q <= entries == ENTRIES_W'(STUCK_MIN_ENTRIES);
        stuck_next <= ~(seen_one & seen_zero);
        newly_stuck <= entries == ENTRIES_W'(STUCK_MIN_ENTRIES) ?
            ~(seen_one & seen_zero) & ~stuck_status : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      published <= '0;
    end else begin
      for (int c = 0; c < COMPONENTS; c++) begin
        if (publish_bank[c]) begin
          published[c] <= counting[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sequence <= '0;
      valid           <= 1'b0;
      end_index       <= '0;
      stuck_status    <= '0;
      stuck_level     <= '0;
      window_pulse    <= 1'b0;
      stuck_pulse     <= 1'b0;
      event_valid     <= 1'b0;
      window_event    <= '0;
    end else begin
      window_pulse <= 1'b0;
      stuck_pulse  <= 1'b0;
      event_valid  <= 1'b0;
      if (publish_q && !restart) begin
        window_sequence                                  <= window_sequence + 1'b1;
        valid                                            <= 1'b1;
        end_index                                        <= index;
        window_pulse                                     <= 1'b1;
        stuck_pulse                                      <= newly_stuck != '0;
        event_valid                                      <= 1'b1;
        window_event                                     <= '0;
        window_event.kind                                <= EV_FE_WINDOW;
        window_event.index                               <= index;
        window_event.detail[SEQUENCE_W-1:0]              <= window_sequence + 1'b1;
        window_event.detail[NEW_STUCK_BIT]               <= newly_stuck != '0;
        window_event.detail[STUCK_BIT_LSB+:BIT_NUMBER_W] <= lowest_new;
        if (enough_q) begin
          stuck_status <= stuck_next;
          stuck_level  <= last_word;
        end
      end
    end
  end

  // Host read of the published bank, bin address {stream, Q, bin} as in the register map
  logic [1:0] read_stream;
  logic read_q_component;
  logic [BIN_W-1:0] read_index;

  assign read_stream = read_bin[READ_ADDR_W-1-:2];
  assign read_q_component = read_bin[BIN_W];
  assign read_index = read_bin[BIN_W-1:0];
  assign read_count = published[{read_stream, !read_q_component}][read_index];

`ifndef SYNTHESIS
  property p_window_wraps;
    @(posedge clk) disable iff (!rst_n) load && window_length != '0 && loaded_end |=> position == '0;
  endproperty
  a_window_wraps :
  assert property (p_window_wraps);

  property p_restart_load_first;
    @(posedge clk) disable iff (!rst_n)
      load && window_restart && window_length > WINDOW_W'(1) |=> position == WINDOW_W'(1) && !end_q;
  endproperty
  a_restart_load_first :
  assert property (p_restart_load_first);

  property p_restart_clears_position;
    @(posedge clk) disable iff (!rst_n) window_restart && !load |=> position == '0;
  endproperty
  a_restart_clears_position :
  assert property (p_restart_clears_position);

  property p_publish_after_load;
    @(posedge clk) disable iff (!rst_n) publish_q |-> $past(
        load, 3
    );
  endproperty
  a_publish_after_load :
  assert property (p_publish_after_load);

  property p_no_load_while_publishing;
    @(posedge clk) disable iff (!rst_n) (end_q || settle_q || publish_q) |-> !load;
  endproperty
  a_no_load_while_publishing :
  assert property (p_no_load_while_publishing);

  property p_sequence_steps;
    @(posedge clk) disable iff (!rst_n) $changed(
        window_sequence
    ) |-> window_pulse;
  endproperty
  a_sequence_steps :
  assert property (p_sequence_steps);

  property p_published_stable;
    @(posedge clk) disable iff (!rst_n) !(publish_q && !restart) |=> $stable(
        published
    );
  endproperty
  a_published_stable :
  assert property (p_published_stable);

  for (genvar c = 0; c < COMPONENTS; c++) begin : g_bank_checks
    property p_clear_bank;
      @(posedge clk) disable iff (!rst_n) clear_bank[c] == (restart || publish_q);
    endproperty
    a_clear_bank :
    assert property (p_clear_bank);

    property p_publish_bank;
      @(posedge clk) disable iff (!rst_n) publish_bank[c] == (publish_q && !restart);
    endproperty
    a_publish_bank :
    assert property (p_publish_bank);
  end

  property p_write_after_read;
    @(posedge clk) disable iff (!rst_n) write_en_q != '0 |-> $past(
        count_en_q
    ) == write_en_q;
  endproperty
  a_write_after_read :
  assert property (p_write_after_read);
`endif

endmodule
