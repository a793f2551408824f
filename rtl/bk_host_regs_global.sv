// Global control and status, ingress, interrupt, event, counter and epoch registers
//
// These sit in the window 0x00000 to 0x003FF. The read value, mapping and refusal of the held word
// are combinational for the bus engine's decode cycle, and writes land in its execute cycle. The
// block also keeps the sticky interrupt bits and drives the level interrupt.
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
  localparam logic [7:0] W_ID = 8'h00;
  localparam logic [7:0] W_VERSION = 8'h01;
  localparam logic [7:0] W_BUILD = 8'h02;
  localparam logic [7:0] W_CONTROL = 8'h03;
  localparam logic [7:0] W_STATUS = 8'h04;
  localparam logic [7:0] W_SCRATCH = 8'h05;
  localparam logic [7:0] W_SAMPLE_LO = 8'h08;
  localparam logic [7:0] W_SAMPLE_HI = 8'h09;
  localparam logic [7:0] W_INGRESS_CTRL = 8'h10;
  localparam logic [7:0] W_BLANK_CTRL = 8'h11;
  localparam logic [7:0] W_INGRESS_WINDOW = 8'h12;
  localparam logic [7:0] W_STUCK_STATUS = 8'h13;
  localparam logic [7:0] W_UNDERFLOW = 8'h14;
  localparam logic [7:0] W_OVERFLOW = 8'h15;
  localparam logic [7:0] W_GAP = 8'h16;
  localparam logic [7:0] W_BLANK_HOLD = 8'h17;
  localparam logic [7:0] W_WINDOW_STATUS = 8'h18;
  localparam logic [7:0] W_WINDOW_END_LO = 8'h19;
  localparam logic [7:0] W_WINDOW_END_HI = 8'h1A;
  localparam logic [7:0] W_STUCK_LEVEL = 8'h1B;
  localparam logic [7:0] W_BLANK_COUNT = 8'h1C;
  localparam logic [7:0] W_IRQ_STATUS = 8'h20;
  localparam logic [7:0] W_IRQ_ENABLE = 8'h21;
  localparam logic [7:0] W_IRQ_PENDING = 8'h22;
  localparam logic [7:0] W_GAP_RUN = 8'h24;
  localparam logic [7:0] W_BLANK_RUN = 8'h25;
  localparam logic [7:0] W_EVENT0 = 8'h28;
  localparam logic [7:0] W_EVENT1 = 8'h29;
  localparam logic [7:0] W_EVENT2 = 8'h2A;
  localparam logic [7:0] W_EVENT3 = 8'h2B;
  localparam logic [7:0] W_EVENT_POP = 8'h2C;
  localparam logic [7:0] W_COUNTER = 8'h30;
  localparam logic [7:0] W_EPOCH_NEXT_LO = 8'h40;
  localparam logic [7:0] W_EPOCH_NEXT_HI = 8'h41;
  localparam logic [7:0] W_EPOCH_PERIOD = 8'h42;
  localparam logic [7:0] W_EPOCH_CTRL = 8'h43;
  localparam logic [7:0] W_EPOCH_LAST_LO = 8'h44;
  localparam logic [7:0] W_EPOCH_LAST_HI = 8'h45;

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

  assign hist_read_bin = global_word[HIST_ADDR_W-1:0];
  assign hist_word = global_word[7];

  // Read value of the held word
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    refuse = 1'b0;
    case (global_word)
      W_ID: read_data = ID_VALUE;
      W_VERSION: read_data = VERSION_VALUE;
      W_BUILD: read_data = BUILD_VALUE;
      W_CONTROL: read_data[0] = core_enable;
      W_STATUS: read_data[3:0] = {job_queue_full, acq_busy, event_valid, primed};
      W_SCRATCH: read_data = scratch;
      W_SAMPLE_LO: read_data = sample_index[31:0];
      W_SAMPLE_HI: read_data[15:0] = sample_hi;
      W_INGRESS_CTRL: begin
        read_data[3:0] = dc_shift;
        read_data[8]   = gap_event_off;
        read_data[9]   = blank_event_off;
      end
      W_BLANK_CTRL: read_data = blank_threshold;
      W_INGRESS_WINDOW: read_data[WINDOW_W-1:0] = window_length;
      W_STUCK_STATUS: read_data = stuck_status;
      W_UNDERFLOW: read_data = underflow_count;
      W_OVERFLOW: read_data = overflow_count;
      W_GAP: read_data = gap_count;
      W_BLANK_HOLD: read_data = blank_hold;
      W_WINDOW_STATUS: read_data[16:0] = {window_valid, window_sequence};
      W_WINDOW_END_LO: read_data = window_end[31:0];
      W_WINDOW_END_HI: read_data[15:0] = window_end_hi;
      W_STUCK_LEVEL: read_data = stuck_level;
      W_IRQ_STATUS: read_data = irq_status;
      W_IRQ_ENABLE: read_data = irq_enable;
      W_IRQ_PENDING: read_data = irq_status & irq_enable;
      W_GAP_RUN: read_data = gap_run_count;
      W_BLANK_RUN: read_data = blank_run_count;
      W_EVENT0: begin
        read_data[31]   = event_valid;
        read_data[14:8] = event_valid ? event_head.slot : '0;
        read_data[3:0]  = event_valid ? event_head.kind : '0;
      end
      W_EVENT1: read_data[EVENT_DETAIL_W-1:0] = event_valid ? event_head.detail : '0;
      W_EVENT2: read_data = event_valid ? event_head.index[31:0] : '0;
      W_EVENT3: read_data[15:0] = event_valid ? event_head.index[47:32] : '0;
      W_EVENT_POP: read_data = '0;
      W_EPOCH_NEXT_LO: read_data = epoch_next[31:0];
      W_EPOCH_NEXT_HI: read_data[15:0] = epoch_next[47:32];
      W_EPOCH_PERIOD: begin
        read_data = epoch_period;
        refuse = op_write && write_data < MIN_EPOCH_SAMPLES;
      end
      W_EPOCH_CTRL: read_data[0] = epoch_enable;
      W_EPOCH_LAST_LO: read_data = epoch_last[31:0];
      W_EPOCH_LAST_HI: read_data[15:0] = epoch_last_hi;
      default: begin
        if (global_word[7:4] == W_COUNTER[7:4]) begin
          read_data = counter_words[global_word[3:0]];
        end else if (global_word[7:2] == W_BLANK_COUNT[7:2]) begin
          read_data = blank_count[global_word[1:0]];
        end else if (global_word[7]) begin
          // The bin's count arrives registered a cycle later, and the bus engine takes it then
          read_data = '0;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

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
      if (decode_read) begin
        if (global_word == W_SAMPLE_LO) begin
          sample_hi <= sample_index[47:32];
        end
        if (global_word == W_EPOCH_LAST_LO) begin
          epoch_last_hi <= epoch_last[47:32];
        end
        if (global_word == W_WINDOW_END_LO) begin
          window_end_hi <= window_end[47:32];
        end
      end
      if (write_en) begin
        case (global_word)
          W_CONTROL:        core_enable <= write_data[0];
          W_SCRATCH:        scratch <= write_data;
          W_INGRESS_CTRL: begin
            dc_shift        <= write_data[3:0];
            gap_event_off   <= write_data[8];
            blank_event_off <= write_data[9];
          end
          W_BLANK_CTRL:     blank_threshold <= write_data;
          W_BLANK_HOLD:     blank_hold <= write_data;
          W_INGRESS_WINDOW: window_length <= write_data[WINDOW_W-1:0];
          W_IRQ_ENABLE:     irq_enable <= write_data & IRQ_MASK;
          W_EPOCH_NEXT_LO:  epoch_next[31:0] <= write_data;
          W_EPOCH_NEXT_HI:  epoch_next[47:32] <= write_data[15:0];
          W_EPOCH_PERIOD:   epoch_period <= write_data;
          W_EPOCH_CTRL:     epoch_enable <= write_data[0];
          default:          ;
        endcase
      end
    end
  end

  // Event pop and window restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pop      <= 1'b0;
      window_restart <= 1'b0;
    end else begin
      event_pop      <= write_en && global_word == W_EVENT_POP && event_valid;
      window_restart <= write_en && global_word == W_INGRESS_WINDOW;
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
      if (write_en && global_word == W_IRQ_STATUS) begin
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
  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_valid);

  a_irq_follows_pending :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable)));

  a_enable_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_enable & ~IRQ_MASK) == '0);
`endif

endmodule
