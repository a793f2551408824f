// Global control and status, ingress, interrupt, event, counter and epoch registers
//
// These sit in the window 0x00000 to 0x003FF. The word is decoded into one-hot selects as the bus
// engine loads it, so the read value, mapping and refusal of the decode cycle and the writes of the
// execute cycle all start from flops. The block also keeps the sticky interrupt bits and drives the
// level interrupt.
module bk_host_regs_global
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type event_t = bk_event_t,
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned UNIT_COUNTERS = 12,
    localparam int unsigned NUM_COUNTERS = 16,
    localparam int unsigned WINDOW_W = 24,
    localparam int unsigned HIST_ADDR_W = 7,
    localparam int unsigned FE_IRQ_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [            7:0] global_word,
    input  logic [            7:0] next_word,
    input  logic                   word_load,
    input  logic                   op_write,
    input  logic [AXIL_DATA_W-1:0] write_data,
    input  logic                   decode_read,
    input  logic                   write_en,
    output logic                   mapped,
    output logic [AXIL_DATA_W-1:0] read_data,
    output logic                   refuse,

    output logic                      core_enable,
    output logic [               3:0] dc_shift,
    input  logic                      primed,
    input  logic [SAMPLE_INDEX_W-1:0] sample_index,
    input  logic [              31:0] underflow_count,
    input  logic [              31:0] overflow_count,
    input  logic [              31:0] gap_count,

    output logic                            gap_event_off,
    output logic                            blank_event_off,
    output logic [   NUM_STREAMS-1:0][ 7:0] blank_threshold,
    output logic [   NUM_STREAMS-1:0][ 7:0] blank_hold,
    output logic [      WINDOW_W-1:0]       window_length,
    output logic                            window_restart,
    input  logic [   NUM_STREAMS-1:0][31:0] blank_count,
    input  logic [              31:0]       gap_run_count,
    input  logic [              31:0]       blank_run_count,
    input  logic [              15:0]       window_sequence,
    input  logic                            window_valid,
    input  logic [SAMPLE_INDEX_W-1:0]       window_end,
    input  logic [              31:0]       stuck_status,
    input  logic [              31:0]       stuck_level,
    output logic [   HIST_ADDR_W-1:0]       hist_read_bin,
    output logic                            hist_word,
    input  logic [FE_IRQ_SOURCES-1:0]       fe_irq,

    input  logic                 event_pushed,
    input  logic                 event_dropped,
    input  logic [NUM_RINGS-1:0] ring_advanced,
    input  logic [NUM_RINGS-1:0] ring_dropped,
    input  logic [NUM_RINGS-1:0] ring_error,
    input  logic                 acq_done,
    input  logic                 epoch_taken,
    input  logic                 epoch_skipped,
    input  logic                 commit_taken,
    input  logic                 commit_refused,
    input  logic                 push_taken,
    input  logic                 push_refused,
    input  logic                 job_queue_full,
    input  logic                 acq_busy,
    output logic                 irq,

    input  logic   event_valid,
    input  event_t event_head,
    output logic   event_pop,

    input logic [UNIT_COUNTERS-1:0][31:0] unit_counters,

    output logic [SAMPLE_INDEX_W-1:0] epoch_next,
    output logic [              31:0] epoch_period,
    output logic                      epoch_enable,
    input  logic [SAMPLE_INDEX_W-1:0] epoch_last
);

  localparam logic [31:0] ID_VALUE = 32'h424B_4753;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {
    4'(CFG.lanes), 12'(CFG.num_pe), 8'(CFG.frame_cycles), 8'(CFG.slots_per_lane)
  };
  localparam logic [31:0] EPOCH_PERIOD_RESET = 32'd20460;

  // Global window words
  localparam logic [6:0] W_ID = 7'h00;
  localparam logic [6:0] W_VERSION = 7'h01;
  localparam logic [6:0] W_BUILD = 7'h02;
  localparam logic [6:0] W_CONTROL = 7'h03;
  localparam logic [6:0] W_STATUS = 7'h04;
  localparam logic [6:0] W_SCRATCH = 7'h05;
  localparam logic [6:0] W_SAMPLE_LO = 7'h08;
  localparam logic [6:0] W_SAMPLE_HI = 7'h09;
  localparam logic [6:0] W_INGRESS_CTRL = 7'h10;
  localparam logic [6:0] W_BLANK_CTRL = 7'h11;
  localparam logic [6:0] W_INGRESS_WINDOW = 7'h12;
  localparam logic [6:0] W_STUCK_STATUS = 7'h13;
  localparam logic [6:0] W_UNDERFLOW = 7'h14;
  localparam logic [6:0] W_OVERFLOW = 7'h15;
  localparam logic [6:0] W_GAP = 7'h16;
  localparam logic [6:0] W_BLANK_HOLD = 7'h17;
  localparam logic [6:0] W_WINDOW_STATUS = 7'h18;
  localparam logic [6:0] W_WINDOW_END_LO = 7'h19;
  localparam logic [6:0] W_WINDOW_END_HI = 7'h1A;
  localparam logic [6:0] W_STUCK_LEVEL = 7'h1B;
  localparam logic [6:0] W_BLANK_COUNT = 7'h1C;
  localparam logic [6:0] W_IRQ_STATUS = 7'h20;
  localparam logic [6:0] W_IRQ_ENABLE = 7'h21;
  localparam logic [6:0] W_IRQ_PENDING = 7'h22;
  localparam logic [6:0] W_GAP_RUN = 7'h24;
  localparam logic [6:0] W_BLANK_RUN = 7'h25;
  localparam logic [6:0] W_EVENT0 = 7'h28;
  localparam logic [6:0] W_EVENT1 = 7'h29;
  localparam logic [6:0] W_EVENT2 = 7'h2A;
  localparam logic [6:0] W_EVENT3 = 7'h2B;
  localparam logic [6:0] W_EVENT_POP = 7'h2C;
  localparam logic [6:0] W_COUNTER = 7'h30;
  localparam logic [6:0] W_EPOCH_NEXT_LO = 7'h40;
  localparam logic [6:0] W_EPOCH_NEXT_HI = 7'h41;
  localparam logic [6:0] W_EPOCH_PERIOD = 7'h42;
  localparam logic [6:0] W_EPOCH_CTRL = 7'h43;
  localparam logic [6:0] W_EPOCH_LAST_LO = 7'h44;
  localparam logic [6:0] W_EPOCH_LAST_HI = 7'h45;

  // Interrupt bits
  localparam int unsigned IRQ_EVENT = 0;
  localparam int unsigned IRQ_EVENT_DROP = 1;
  localparam int unsigned IRQ_MEAS_RECORD = 2;
  localparam int unsigned IRQ_ACQ_DONE = 5;
  localparam int unsigned IRQ_EPOCH = 6;
  localparam int unsigned IRQ_EPOCH_SKIP = 7;
  localparam int unsigned IRQ_RING_DROP = 8;
  localparam int unsigned IRQ_COMMIT_ERROR = 9;
  localparam int unsigned IRQ_PUSH_ERROR = 10;
  localparam int unsigned IRQ_FE_FIRST = 11;
  localparam int unsigned IRQ_STICKY_W = 16;
  localparam int unsigned IRQ_RING_ERROR = 16;
  localparam int unsigned IRQ_FE_WINDOW = 19;
  localparam logic [31:0] IRQ_MASK = 32'h000F_FFFF;

  logic [31:0] scratch;
  logic [15:0] sample_hi;
  logic [15:0] epoch_last_hi;
  logic [15:0] window_end_hi;
  logic [IRQ_STICKY_W-1:0] irq_sticky;
  logic [IRQ_STICKY_W-1:0] irq_set;
  logic irq_window;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [3:0][31:0] host_counters;
  logic [NUM_COUNTERS-1:0][31:0] counter_words;

  // Word selects
  // Words 0x00 to 0x45 get one select each, the counters and blank counts included, and the
  // histogram half of the window one more.
  localparam int unsigned DECODED_WORDS = 70;

  function automatic logic [DECODED_WORDS-1:0] mapped_words();
    logic [DECODED_WORDS-1:0] mask;
    mask = '0;
    mask[W_ID] = 1'b1;
    mask[W_VERSION] = 1'b1;
    mask[W_BUILD] = 1'b1;
    mask[W_CONTROL] = 1'b1;
    mask[W_STATUS] = 1'b1;
    mask[W_SCRATCH] = 1'b1;
    mask[W_SAMPLE_LO] = 1'b1;
    mask[W_SAMPLE_HI] = 1'b1;
    mask[W_INGRESS_CTRL] = 1'b1;
    mask[W_BLANK_CTRL] = 1'b1;
    mask[W_INGRESS_WINDOW] = 1'b1;
    mask[W_STUCK_STATUS] = 1'b1;
    mask[W_UNDERFLOW] = 1'b1;
    mask[W_OVERFLOW] = 1'b1;
    mask[W_GAP] = 1'b1;
    mask[W_BLANK_HOLD] = 1'b1;
    mask[W_WINDOW_STATUS] = 1'b1;
    mask[W_WINDOW_END_LO] = 1'b1;
    mask[W_WINDOW_END_HI] = 1'b1;
    mask[W_STUCK_LEVEL] = 1'b1;
    mask[W_BLANK_COUNT+:NUM_STREAMS] = '1;
    mask[W_IRQ_STATUS] = 1'b1;
    mask[W_IRQ_ENABLE] = 1'b1;
    mask[W_IRQ_PENDING] = 1'b1;
    mask[W_GAP_RUN] = 1'b1;
    mask[W_BLANK_RUN] = 1'b1;
    mask[W_EVENT0] = 1'b1;
    mask[W_EVENT1] = 1'b1;
    mask[W_EVENT2] = 1'b1;
    mask[W_EVENT3] = 1'b1;
    mask[W_EVENT_POP] = 1'b1;
    mask[W_COUNTER+:NUM_COUNTERS] = '1;
    mask[W_EPOCH_NEXT_LO] = 1'b1;
    mask[W_EPOCH_NEXT_HI] = 1'b1;
    mask[W_EPOCH_PERIOD] = 1'b1;
    mask[W_EPOCH_CTRL] = 1'b1;
    mask[W_EPOCH_LAST_LO] = 1'b1;
    mask[W_EPOCH_LAST_HI] = 1'b1;
    return mask;
  endfunction

  localparam logic [DECODED_WORDS-1:0] MAPPED_WORDS = mapped_words();

  function automatic logic [DECODED_WORDS-1:0] word_select(input logic [7:0] word);
    logic [DECODED_WORDS-1:0] decoded;
    for (int unsigned w = 0; w < DECODED_WORDS; w++) begin
      decoded[w] = word == 8'(w);
    end
    return decoded;
  endfunction

  logic [DECODED_WORDS-1:0] word_hit;
  logic [DECODED_WORDS-1:0][31:0] word_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_hit  <= word_select('0);
      hist_word <= 1'b0;
    end else if (word_load) begin
      word_hit  <= word_select(next_word);
      hist_word <= next_word[7];
    end
  end

  // The bin follows only the histogram words, so it stays a flop of its own rather than a copy of
  // the held address, which fans out across the register groups.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_read_bin <= '0;
    end else if (word_load && next_word[7]) begin
      hist_read_bin <= next_word[HIST_ADDR_W-1:0];
    end
  end

  // Read value of the held word
  always_comb begin
    word_value = '0;
    word_value[W_ID] = ID_VALUE;
    word_value[W_VERSION] = VERSION_VALUE;
    word_value[W_BUILD] = BUILD_VALUE;
    word_value[W_CONTROL][0] = core_enable;
    word_value[W_STATUS][3:0] = {job_queue_full, acq_busy, event_valid, primed};
    word_value[W_SCRATCH] = scratch;
    word_value[W_SAMPLE_LO] = sample_index[31:0];
    word_value[W_SAMPLE_HI][15:0] = sample_hi;
    word_value[W_INGRESS_CTRL][3:0] = dc_shift;
    word_value[W_INGRESS_CTRL][8] = gap_event_off;
    word_value[W_INGRESS_CTRL][9] = blank_event_off;
    word_value[W_BLANK_CTRL] = blank_threshold;
    word_value[W_INGRESS_WINDOW][WINDOW_W-1:0] = window_length;
    word_value[W_STUCK_STATUS] = stuck_status;
    word_value[W_UNDERFLOW] = underflow_count;
    word_value[W_OVERFLOW] = overflow_count;
    word_value[W_GAP] = gap_count;
    word_value[W_BLANK_HOLD] = blank_hold;
    word_value[W_WINDOW_STATUS][16:0] = {window_valid, window_sequence};
    word_value[W_WINDOW_END_LO] = window_end[31:0];
    word_value[W_WINDOW_END_HI][15:0] = window_end_hi;
    word_value[W_STUCK_LEVEL] = stuck_level;
    word_value[W_BLANK_COUNT+:NUM_STREAMS] = blank_count;
    word_value[W_IRQ_STATUS] = irq_status;
    word_value[W_IRQ_ENABLE] = irq_enable;
    word_value[W_IRQ_PENDING] = irq_status & irq_enable;
    word_value[W_GAP_RUN] = gap_run_count;
    word_value[W_BLANK_RUN] = blank_run_count;
    word_value[W_EVENT0][31] = event_valid;
    word_value[W_EVENT0][14:8] = event_valid ? event_head.slot : '0;
    word_value[W_EVENT0][3:0] = event_valid ? event_head.kind : '0;
    word_value[W_EVENT1][EVENT_DETAIL_W-1:0] = event_valid ? event_head.detail : '0;
    word_value[W_EVENT2] = event_valid ? event_head.index[31:0] : '0;
    word_value[W_EVENT3][15:0] = event_valid ? event_head.index[47:32] : '0;
    word_value[W_COUNTER+:NUM_COUNTERS] = counter_words;
    word_value[W_EPOCH_NEXT_LO] = epoch_next[31:0];
    word_value[W_EPOCH_NEXT_HI][15:0] = epoch_next[47:32];
    word_value[W_EPOCH_PERIOD] = epoch_period;
    word_value[W_EPOCH_CTRL][0] = epoch_enable;
    word_value[W_EPOCH_LAST_LO] = epoch_last[31:0];
    word_value[W_EPOCH_LAST_HI][15:0] = epoch_last_hi;
  end

  // The selects are one-hot, so the read is an AND-OR rather than a priority chain. A histogram
  // bin reads 0 here, as its count arrives registered a cycle later and the bus engine takes it
  // then.
  always_comb begin
    read_data = '0;
    for (int unsigned w = 0; w < DECODED_WORDS; w++) begin
      read_data = read_data | (word_hit[w] ? word_value[w] : '0);
    end
  end

  assign mapped = hist_word || (word_hit & MAPPED_WORDS) != '0;
  assign refuse = op_write && word_hit[W_EPOCH_PERIOD] && write_data < MIN_EPOCH_SAMPLES;

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_enable     <= 1'b0;
      scratch         <= '0;
      dc_shift        <= '0;
      gap_event_off   <= 1'b0;
      blank_event_off <= 1'b0;
      blank_threshold <= '0;
      blank_hold      <= '0;
      window_length   <= '0;
      irq_enable      <= '0;
      epoch_next      <= '0;
      epoch_period    <= EPOCH_PERIOD_RESET;
      epoch_enable    <= 1'b0;
      sample_hi       <= '0;
      epoch_last_hi   <= '0;
      window_end_hi   <= '0;
    end else begin
      if (decode_read && word_hit[W_SAMPLE_LO]) begin
        sample_hi <= sample_index[47:32];
      end
      if (decode_read && word_hit[W_EPOCH_LAST_LO]) begin
        epoch_last_hi <= epoch_last[47:32];
      end
      if (decode_read && word_hit[W_WINDOW_END_LO]) begin
        window_end_hi <= window_end[47:32];
      end
      if (write_en && word_hit[W_CONTROL]) begin
        core_enable <= write_data[0];
      end
      if (write_en && word_hit[W_SCRATCH]) begin
        scratch <= write_data;
      end
      if (write_en && word_hit[W_INGRESS_CTRL]) begin
        dc_shift        <= write_data[3:0];
        gap_event_off   <= write_data[8];
        blank_event_off <= write_data[9];
      end
      if (write_en && word_hit[W_BLANK_CTRL]) begin
        blank_threshold <= write_data;
      end
      if (write_en && word_hit[W_BLANK_HOLD]) begin
        blank_hold <= write_data;
      end
      if (write_en && word_hit[W_INGRESS_WINDOW]) begin
        window_length <= write_data[WINDOW_W-1:0];
      end
      if (write_en && word_hit[W_IRQ_ENABLE]) begin
        irq_enable <= write_data & IRQ_MASK;
      end
      if (write_en && word_hit[W_EPOCH_NEXT_LO]) begin
        epoch_next[31:0] <= write_data;
      end
      if (write_en && word_hit[W_EPOCH_NEXT_HI]) begin
        epoch_next[47:32] <= write_data[15:0];
      end
      if (write_en && word_hit[W_EPOCH_PERIOD]) begin
        epoch_period <= write_data;
      end
      if (write_en && word_hit[W_EPOCH_CTRL]) begin
        epoch_enable <= write_data[0];
      end
    end
  end

  // Event pop and window restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pop      <= 1'b0;
      window_restart <= 1'b0;
    end else begin
      event_pop      <= write_en && word_hit[W_EVENT_POP] && event_valid;
      window_restart <= write_en && word_hit[W_INGRESS_WINDOW];
    end
  end

  // Interrupts
  assign irq_set[IRQ_EVENT] = event_pushed;
  assign irq_set[IRQ_EVENT_DROP] = event_dropped;
  assign irq_set[IRQ_MEAS_RECORD+:NUM_RINGS] = ring_advanced;
  assign irq_set[IRQ_ACQ_DONE] = acq_done;
  assign irq_set[IRQ_EPOCH] = epoch_taken;
  assign irq_set[IRQ_EPOCH_SKIP] = epoch_skipped;
  assign irq_set[IRQ_RING_DROP] = |ring_dropped;
  assign irq_set[IRQ_COMMIT_ERROR] = commit_refused;
  assign irq_set[IRQ_PUSH_ERROR] = push_refused;
  assign irq_set[IRQ_FE_FIRST+:FE_IRQ_SOURCES-1] = fe_irq[FE_IRQ_SOURCES-2:0];

  always_comb begin
    irq_status = '0;
    irq_status[IRQ_STICKY_W-1:0] = irq_sticky;
    irq_status[IRQ_RING_ERROR+:NUM_RINGS] = ring_error;
    irq_status[IRQ_FE_WINDOW] = irq_window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sticky <= '0;
      irq_window <= 1'b0;
      irq        <= 1'b0;
    end else begin
      if (write_en && word_hit[W_IRQ_STATUS]) begin
        irq_sticky <= (irq_sticky & ~write_data[IRQ_STICKY_W-1:0]) | irq_set;
        irq_window <= (irq_window && !write_data[IRQ_FE_WINDOW]) || fe_irq[FE_IRQ_SOURCES-1];
      end else begin
        irq_sticky <= irq_sticky | irq_set;
        irq_window <= irq_window || fe_irq[FE_IRQ_SOURCES-1];
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // Counter window, the host's own four last
  assign counter_words = {host_counters, unit_counters};

  // Host-side counters: commits, refused commits, pushes, refused pushes
  // Each counts one cycle after its event. The handshakes come from other units late in the cycle,
  // and synthesis folds an enable into the carry chain of the increment.
  logic [3:0] host_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_counted  <= '0;
      host_counters <= '0;
    end else begin
      host_counted <= {
        irq_set[IRQ_PUSH_ERROR], push_taken, irq_set[IRQ_COMMIT_ERROR], commit_taken
      };
      for (int unsigned c = 0; c < 4; c++) begin
        if (host_counted[c]) begin
          host_counters[c] <= host_counters[c] + 32'd1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_selects_of_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_hit == word_select(global_word));
  a_hist_of_word :
  assert property (@(posedge clk) disable iff (!rst_n) hist_word == global_word[7]);
  a_bin_of_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hist_word || hist_read_bin == global_word[HIST_ADDR_W-1:0]);

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_valid);

  a_irq_follows_pending :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable)));

  a_enable_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_enable & ~IRQ_MASK) == '0);
`endif

endmodule
