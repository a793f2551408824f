// Host register block
//
// An AXI4-Lite slave takes one write and one read at a time; when both are waiting the write goes
// first. Each access runs through decode, execute and, for resources owned by other units (commit,
// job push, code RAM, slot status, acquisition results), a wait for that unit before the response.
// The block holds the staging areas, tables and ring registers and drives the level interrupt.
module bk_host_regs
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type commit_t = bk_commit_t,
    parameter type code_req_t = bk_code_req_t,
    parameter type code_rsp_t = bk_code_rsp_t,
    parameter type event_t = bk_event_t,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type acq_bin_t = bk_acq_bin_t,
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned UNIT_COUNTERS = 12,
    localparam int unsigned NUM_COUNTERS = 16,
    localparam int unsigned RING_SELECT_W = 2,
    localparam int unsigned NUM_PARTNERS = MAX_SLOTS / 2,
    localparam int unsigned PAIR_W = SLOT_W - 1,
    localparam int unsigned RESULT_BIN_W = 6,
    localparam int unsigned SLOT_STATUS_W = 96,
    localparam int unsigned WINDOW_W = 24,
    localparam int unsigned HIST_ADDR_W = 7,
    localparam int unsigned HIST_COUNT_W = 24,
    localparam int unsigned FE_IRQ_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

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
    input  logic [              15:0]       window_sequence,
    input  logic                            window_valid,
    input  logic [SAMPLE_INDEX_W-1:0]       window_end,
    input  logic [              31:0]       stuck_status,
    input  logic [              31:0]       stuck_level,
    output logic [   HIST_ADDR_W-1:0]       hist_read_bin,
    input  logic [  HIST_COUNT_W-1:0]       hist_read_data,
    input  logic [FE_IRQ_SOURCES-1:0]       fe_irq,

    input  logic                 event_pushed,
    input  logic                 event_dropped,
    input  logic [NUM_RINGS-1:0] ring_advanced,
    input  logic [NUM_RINGS-1:0] ring_dropped,
    input  logic                 acq_done,
    input  logic                 epoch_taken,
    input  logic                 epoch_skipped,
    output logic                 irq,

    input  logic   event_valid,
    input  event_t event_head,
    output logic   event_pop,

    input logic [UNIT_COUNTERS-1:0][31:0] unit_counters,

    output logic [SAMPLE_INDEX_W-1:0] epoch_next,
    output logic [              31:0] epoch_period,
    output logic                      epoch_enable,
    input  logic [SAMPLE_INDEX_W-1:0] epoch_last,

    output logic    commit_valid,
    input  logic    commit_ready,
    output commit_t commit,

    output logic                     status_req_valid,
    output logic [       SLOT_W-1:0] status_req_slot,
    input  logic                     status_rsp_valid,
    input  logic [SLOT_STATUS_W-1:0] status_rsp,

    output logic      code_req_valid,
    input  logic      code_req_ready,
    output code_req_t code_req,
    input  logic      code_rsp_valid,
    input  code_rsp_t code_rsp,

    output tap_entry_t [NUM_TAP_ENTRIES-1:0] tap_table,
    output sec_entry_t [NUM_SEC_ENTRIES-1:0] sec_table,
    output logic [NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets,
    output logic [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds,
    output logic [31:0] band_ratio,
    output logic [NUM_PARTNERS-1:0] partner_enable,
    output logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair,

    output logic [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    output logic [NUM_RINGS-1:0]                   ring_enable,
    output logic [NUM_RINGS-1:0]                   ring_error_clear,
    input  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index,
    input  logic [NUM_RINGS-1:0]                   ring_error,
    input  logic [NUM_RINGS-1:0][            31:0] ring_drop_count,
    output logic [          3:0]                   dma_awcache,
    output logic [          2:0]                   dma_awprot,
    input  logic [          2:0]                   dma_outstanding,

    output logic                        job_valid,
    input  logic                        job_ready,
    output acq_job_t                    job,
    input  logic                        job_queue_full,
    input  logic     [             3:0] job_queue_level,
    input  logic                        acq_busy,
    input  logic                        capture_valid,
    input  logic                        capture_reacq,
    input  logic     [             1:0] capture_stream,
    output logic     [            31:0] reacq_delay,
    output acq_job_t                    reacq_settings,
    output logic                        result_req_valid,
    output logic     [RESULT_BIN_W-1:0] result_req_bin,
    input  logic                        result_rsp_valid,
    input  acq_bin_t                    result_rsp
);

  localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane;
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [31:0] ID_VALUE = 32'h424B_4753;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {
    4'(CFG.lanes), 12'(CFG.num_pe), 8'(CFG.frame_cycles), 8'(CFG.slots_per_lane)
  };
  localparam logic [31:0] EPOCH_PERIOD_RESET = 32'd20460;
  localparam logic [31:0] REACQ_DELAY_RESET = 32'd204600;
  localparam logic [3:0] AWCACHE_RESET = 4'h3;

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

  // DMA window words
  localparam logic [5:0] W_DMA_CTRL = 6'h18;
  localparam logic [5:0] W_DMA_STATUS = 6'h19;
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_WRITE_INDEX = 3'd3;
  localparam logic [2:0] RING_READ_INDEX = 3'd4;
  localparam logic [2:0] RING_CTRL = 3'd5;
  localparam logic [2:0] RING_STATUS = 3'd6;
  localparam logic [2:0] RING_DROP_COUNT = 3'd7;

  // Acquisition window words
  localparam logic [5:0] W_JOB_SOURCE = 6'h00;
  localparam logic [5:0] W_JOB_CODE_LENGTH = 6'h01;
  localparam logic [5:0] W_JOB_LFSR = 6'h02;
  localparam logic [5:0] W_JOB_PERIOD = 6'h03;
  localparam logic [5:0] W_JOB_CODE_RATE = 6'h04;
  localparam logic [5:0] W_JOB_CENTER_FREQ = 6'h05;
  localparam logic [5:0] W_JOB_BIN_STEP = 6'h06;
  localparam logic [5:0] W_JOB_BINS = 6'h07;
  localparam logic [5:0] W_JOB_HYP = 6'h08;
  localparam logic [5:0] W_JOB_INTEGRATION = 6'h09;
  localparam logic [5:0] W_JOB_THRESHOLD = 6'h0A;
  localparam logic [5:0] W_JOB_RATIO = 6'h0B;
  localparam logic [5:0] W_JOB_TARGET = 6'h0C;
  localparam logic [5:0] W_JOB_PUSH = 6'h10;
  localparam logic [5:0] W_ACQ_STATUS = 6'h11;
  localparam logic [5:0] W_REACQ_DELAY = 6'h12;
  localparam logic [5:0] W_REACQ_BIN_STEP = 6'h13;
  localparam logic [5:0] W_REACQ_BINS = 6'h14;
  localparam logic [5:0] W_REACQ_INTEGRATION = 6'h15;
  localparam logic [5:0] W_REACQ_THRESHOLD = 6'h16;
  localparam logic [5:0] W_REACQ_RATIO = 6'h17;

  // Slot window words
  localparam logic [8:0] W_APPLY_LO = 9'h010;
  localparam logic [8:0] W_APPLY_HI = 9'h011;
  localparam logic [8:0] W_COMMIT = 9'h012;
  localparam logic [8:0] W_COMMIT_STATUS = 9'h013;
  localparam logic [8:0] W_STATUS_INDEX = 9'h020;
  localparam logic [8:0] W_STATUS_STATE = 9'h021;
  localparam logic [8:0] W_STATUS_CN0 = 9'h022;
  localparam logic [8:0] W_STATUS_SLIPS = 9'h023;
  localparam logic [8:0] W_STATUS_LATE = 9'h024;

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

  localparam logic [2:0] REASON_NONE = 3'd0;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_DECODE,
    ACCESS_EXECUTE,
    ACCESS_WAIT,
    ACCESS_RESPOND
  } access_state_e;

  typedef enum logic [2:0] {
    REMOTE_NONE,
    REMOTE_COMMIT,
    REMOTE_PUSH,
    REMOTE_CODE,
    REMOTE_STATUS,
    REMOTE_RESULT
  } remote_e;

  typedef struct packed {
    bk_role_e role;
    logic [2:0] state;
    logic [GEN_W-1:0] generation;
    logic phase_lock;
    logic valid;
    logic bit_sync;
    logic sec_sync;
    logic freq_lock;
    logic config_pending;
    logic restart_pending;
    logic [15:0] cn0;
    logic [31:0] slip_count;
    logic [31:0] late_count;
  } slot_status_t;

  // Staged job words
  function automatic acq_job_t job_write(input acq_job_t staged, input logic [5:0] word,
                                         input logic [31:0] data);
    acq_job_t next;
    next = staged;
    case (word)
      W_JOB_SOURCE: begin
        next.stream     = data[1:0];
        next.reuse      = data[4];
        next.code_src   = bk_code_src_e'(data[8]);
        next.code_lane  = data[13:12];
        next.code_index = data[19:16];
      end
      W_JOB_CODE_LENGTH: next.code_length = data[CHIP_W-1:0];
      W_JOB_LFSR: begin
        next.lfsr1_init = data[13:0];
        next.lfsr2_init = data[29:16];
      end
      W_JOB_PERIOD:      next.period_samples = data[15:0];
      W_JOB_CODE_RATE:   next.code_rate = data;
      W_JOB_CENTER_FREQ: next.center_freq = $signed(data);
      W_JOB_BIN_STEP:    next.bin_step = $signed(data);
      W_JOB_BINS:        next.bin_count = data[6:0];
      W_JOB_HYP: begin
        next.hyp_start = data[15:0];
        next.hyp_count = data[31:16];
      end
      W_JOB_INTEGRATION: begin
        next.coherent    = data[7:0];
        next.noncoherent = data[15:8];
        next.shift       = data[18:16];
      end
      W_JOB_THRESHOLD:   next.threshold = data;
      W_JOB_RATIO:       next.ratio = data[15:0];
      W_JOB_TARGET: begin
        next.target_slot  = data[SLOT_W-1:0];
        next.target_valid = data[31];
      end
      default:           next = staged;
    endcase
    return next;
  endfunction

  // The reacq flag is set by the job queue and has no register.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] job_read(input acq_job_t staged, input logic [5:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      W_JOB_SOURCE: begin
        data[1:0]   = staged.stream;
        data[4]     = staged.reuse;
        data[8]     = staged.code_src;
        data[13:12] = staged.code_lane;
        data[19:16] = staged.code_index;
      end
      W_JOB_CODE_LENGTH: data[CHIP_W-1:0] = staged.code_length;
      W_JOB_LFSR: begin
        data[13:0]  = staged.lfsr1_init;
        data[29:16] = staged.lfsr2_init;
      end
      W_JOB_PERIOD:      data[15:0] = staged.period_samples;
      W_JOB_CODE_RATE:   data = staged.code_rate;
      W_JOB_CENTER_FREQ: data = $unsigned(staged.center_freq);
      W_JOB_BIN_STEP:    data = $unsigned(staged.bin_step);
      W_JOB_BINS:        data[6:0] = staged.bin_count;
      W_JOB_HYP:         data = {staged.hyp_count, staged.hyp_start};
      W_JOB_INTEGRATION: begin
        data[7:0]   = staged.coherent;
        data[15:8]  = staged.noncoherent;
        data[18:16] = staged.shift;
      end
      W_JOB_THRESHOLD:   data = staged.threshold;
      W_JOB_RATIO:       data[15:0] = staged.ratio;
      W_JOB_TARGET: begin
        data[SLOT_W-1:0] = staged.target_slot;
        data[31]         = staged.target_valid;
      end
      default:           data = '0;
    endcase
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reacquisition settings words in the layout of the job staging words they mirror
  function automatic logic [5:0] staging_word(input logic [5:0] word);
    case (word)
      W_REACQ_BIN_STEP:    return W_JOB_BIN_STEP;
      W_REACQ_BINS:        return W_JOB_BINS;
      W_REACQ_INTEGRATION: return W_JOB_INTEGRATION;
      W_REACQ_THRESHOLD:   return W_JOB_THRESHOLD;
      W_REACQ_RATIO:       return W_JOB_RATIO;
      default:             return W_JOB_PUSH;
    endcase
  endfunction

  // Channel holding registers
  logic bus_ready;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [WORD_ADDR_W-1:0] aw_addr;
  logic [WORD_ADDR_W-1:0] ar_addr;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [3:0] w_strb;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_done;
  logic r_done;

  // Access engine
  access_state_e state;
  logic op_write;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic strobe_full;
  logic [1:0] resp;
  logic [AXIL_DATA_W-1:0] read_word;
  remote_e remote;

  // Decode, combinational from word_addr and registered at the end of ACCESS_DECODE
  logic in_global;
  logic in_dma;
  logic in_acq;
  logic in_slot;
  logic in_tables;
  logic in_results;
  logic in_code;
  logic [7:0] global_word;
  logic [5:0] dma_word;
  logic [RING_SELECT_W-1:0] ring_select;
  logic [2:0] ring_field;
  logic [5:0] acq_word;
  logic [8:0] slot_word;
  logic [1:0] code_lane;
  logic [CODE_ADDR_W-1:0] code_word;
  logic [RESULT_BIN_W-1:0] result_bin;
  logic [1:0] result_field;

  logic mapped_comb;
  logic [AXIL_DATA_W-1:0] local_read_comb;
  logic refuse_comb;
  remote_e remote_comb;
  logic [2:0] reason_comb;

  logic mapped_q;
  logic [AXIL_DATA_W-1:0] local_read_q;
  logic refuse_q;
  remote_e remote_q;
  logic [2:0] reason_q;

  logic write_exec;
  logic tables_hit;
  logic [AXIL_DATA_W-1:0] tables_read;

  // Registers
  logic [31:0] scratch;
  logic [15:0] sample_hi;
  logic [15:0] epoch_last_hi;
  logic [15:0] window_end_hi;
  logic [IRQ_STICKY_W-1:0] irq_sticky;
  logic irq_window;
  logic [IRQ_STICKY_W-1:0] irq_set;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-7:0] ring_base_q;
  logic [NUM_RINGS-1:0] ring_full;
  logic [3:0][31:0] host_counters;
  logic [NUM_COUNTERS-1:0][31:0] counter_words;
  logic [2**RING_SELECT_W-1:0][AXIL_DATA_W-1:0] ring_reads;
  logic [2**RING_SELECT_W-1:0] ring_refusals;
  bk_slot_cfg_t first_cfg;
  bk_slot_cfg_t second_cfg;
  logic [SAMPLE_INDEX_W-1:0] apply_index;
  logic [SLOT_W-1:0] status_index;
  logic [AXIL_DATA_W-1:0] slot_read;
  logic [2:0] commit_check;
  acq_job_t staged_job;
  logic push_error;
  slot_status_t status_word;

  assign status_word = slot_status_t'(status_rsp);

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // AXI4-Lite channels
  assign s_axil_awready = bus_ready && !aw_held;
  assign s_axil_wready = bus_ready && !w_held;
  assign s_axil_arready = bus_ready && !ar_held;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign s_axil_bvalid = state == ACCESS_RESPOND && op_write;
  assign s_axil_rvalid = state == ACCESS_RESPOND && !op_write;
  assign s_axil_bresp = resp;
  assign s_axil_rresp = resp;
  assign s_axil_rdata = read_word;
  assign b_done = s_axil_bvalid && s_axil_bready;
  assign r_done = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_ready <= 1'b0;
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      ar_held   <= 1'b0;
      aw_addr   <= '0;
      ar_addr   <= '0;
      w_data    <= '0;
      w_strb    <= '0;
    end else begin
      bus_ready <= 1'b1;
      if (aw_take) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end else if (b_done) begin
        aw_held <= 1'b0;
      end
      if (w_take) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end else if (b_done) begin
        w_held <= 1'b0;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_addr <= s_axil_araddr[AXIL_ADDR_W-1:2];
      end else if (r_done) begin
        ar_held <= 1'b0;
      end
    end
  end

  // Address decode
  assign in_global = word_addr[WORD_ADDR_W-1:8] == '0;
  assign in_dma = word_addr[WORD_ADDR_W-1:6] == 12'h004;
  assign in_acq = word_addr[WORD_ADDR_W-1:6] == 12'h005;
  assign in_slot = word_addr[WORD_ADDR_W-1:9] == 9'h001;
  assign in_tables = word_addr[WORD_ADDR_W-1:10] == 8'h01;
  assign in_results = word_addr[WORD_ADDR_W-1:8] == 10'h008;
  assign in_code = word_addr[WORD_ADDR_W-1:13] == 5'b00010;
  assign global_word = word_addr[7:0];
  assign dma_word = word_addr[5:0];
  assign ring_select = dma_word[4:3];
  assign ring_field = dma_word[2:0];
  assign acq_word = word_addr[5:0];
  assign slot_word = word_addr[8:0];
  assign code_lane = word_addr[12:11];
  assign code_word = word_addr[10:0];
  assign result_bin = word_addr[7:2];
  assign hist_read_bin = global_word[HIST_ADDR_W-1:0];
  assign result_field = word_addr[1:0];

  bk_host_slot #(
      .CFG(CFG)
  ) u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_en      (write_exec && in_slot),
      .word          (slot_word),
      .write_data    (write_data),
      .read_data     (slot_read),
      .commit_check  (commit_check),
      .commit_refused(irq_set[IRQ_COMMIT_ERROR]),
      .refused_reason(reason_q),
      .first_cfg     (first_cfg),
      .second_cfg    (second_cfg),
      .apply_index   (apply_index),
      .status_index  (status_index)
  );

  bk_host_tables #(
      .tap_entry_t(tap_entry_t),
      .sec_entry_t(sec_entry_t)
  ) u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_en      (write_exec && in_tables),
      .write_word    (word_addr[9:0]),
      .write_data    (write_data),
      .read_word     (word_addr[9:0]),
      .read_data     (tables_read),
      .read_hit      (tables_hit),
      .tap_table     (tap_table),
      .sec_table     (sec_table),
      .coef_sets     (coef_sets),
      .thresholds    (thresholds),
      .band_ratio    (band_ratio),
      .partner_enable(partner_enable),
      .partner_pair  (partner_pair)
  );

  always_comb begin
    mapped_comb = 1'b0;
    local_read_comb = '0;
    refuse_comb = 1'b0;
    remote_comb = REMOTE_NONE;
    reason_comb = REASON_NONE;

    if (in_global) begin
      mapped_comb = 1'b1;
      case (global_word)
        W_ID: local_read_comb = ID_VALUE;
        W_VERSION: local_read_comb = VERSION_VALUE;
        W_BUILD: local_read_comb = BUILD_VALUE;
        W_CONTROL: local_read_comb[0] = core_enable;
        W_STATUS: local_read_comb[3:0] = {job_queue_full, acq_busy, event_valid, primed};
        W_SCRATCH: local_read_comb = scratch;
        W_SAMPLE_LO: local_read_comb = sample_index[31:0];
        W_SAMPLE_HI: local_read_comb[15:0] = sample_hi;
        W_INGRESS_CTRL: begin
          local_read_comb[3:0] = dc_shift;
          local_read_comb[8]   = gap_event_off;
          local_read_comb[9]   = blank_event_off;
        end
        W_BLANK_CTRL: local_read_comb = blank_threshold;
        W_INGRESS_WINDOW: local_read_comb[WINDOW_W-1:0] = window_length;
        W_STUCK_STATUS: local_read_comb = stuck_status;
        W_UNDERFLOW: local_read_comb = underflow_count;
        W_OVERFLOW: local_read_comb = overflow_count;
        W_GAP: local_read_comb = gap_count;
        W_BLANK_HOLD: local_read_comb = blank_hold;
        W_WINDOW_STATUS: local_read_comb[16:0] = {window_valid, window_sequence};
        W_WINDOW_END_LO: local_read_comb = window_end[31:0];
        W_WINDOW_END_HI: local_read_comb[15:0] = window_end_hi;
        W_STUCK_LEVEL: local_read_comb = stuck_level;
        W_IRQ_STATUS: local_read_comb = irq_status;
        W_IRQ_ENABLE: local_read_comb = irq_enable;
        W_IRQ_PENDING: local_read_comb = irq_status & irq_enable;
        W_EVENT0: begin
          local_read_comb[31]   = event_valid;
          local_read_comb[14:8] = event_valid ? event_head.slot : '0;
          local_read_comb[3:0]  = event_valid ? event_head.kind : '0;
        end
        W_EVENT1: local_read_comb[EVENT_DETAIL_W-1:0] = event_valid ? event_head.detail : '0;
        W_EVENT2: local_read_comb = event_valid ? event_head.index[31:0] : '0;
        W_EVENT3: local_read_comb[15:0] = event_valid ? event_head.index[47:32] : '0;
        W_EVENT_POP: local_read_comb = '0;
        W_EPOCH_NEXT_LO: local_read_comb = epoch_next[31:0];
        W_EPOCH_NEXT_HI: local_read_comb[15:0] = epoch_next[47:32];
        W_EPOCH_PERIOD: begin
          local_read_comb = epoch_period;
          refuse_comb = op_write && write_data < MIN_EPOCH_SAMPLES;
        end
        W_EPOCH_CTRL: local_read_comb[0] = epoch_enable;
        W_EPOCH_LAST_LO: local_read_comb = epoch_last[31:0];
        W_EPOCH_LAST_HI: local_read_comb[15:0] = epoch_last_hi;
        default: begin
          if (global_word[7:4] == W_COUNTER[7:4]) begin
            local_read_comb = counter_words[global_word[3:0]];
          end else if (global_word[7:2] == W_BLANK_COUNT[7:2]) begin
            local_read_comb = blank_count[global_word[1:0]];
          end else if (global_word[7]) begin
            local_read_comb[HIST_COUNT_W-1:0] = hist_read_data;
          end else begin
            mapped_comb = 1'b0;
          end
        end
      endcase
    end

    if (in_dma) begin
      if (dma_word == W_DMA_CTRL) begin
        mapped_comb = 1'b1;
        local_read_comb[6:0] = {dma_awprot, dma_awcache};
      end else if (dma_word == W_DMA_STATUS) begin
        mapped_comb = 1'b1;
        local_read_comb[2:0] = dma_outstanding;
      end else if (dma_word[5] == 1'b0 && ring_select != 2'd3) begin
        mapped_comb = 1'b1;
        local_read_comb = ring_reads[ring_select];
        refuse_comb = op_write && ring_refusals[ring_select];
      end
    end

    if (in_acq) begin
      mapped_comb = 1'b1;
      if (acq_word <= W_JOB_TARGET) begin
        local_read_comb = job_read(staged_job, acq_word);
      end else if (acq_word == W_JOB_PUSH) begin
        refuse_comb = op_write && job_queue_full;
        remote_comb = op_write && !job_queue_full ? REMOTE_PUSH : REMOTE_NONE;
      end else if (acq_word == W_ACQ_STATUS) begin
        local_read_comb[3:0] = job_queue_level;
        local_read_comb[8] = acq_busy;
        local_read_comb[9] = job_queue_full;
        local_read_comb[16] = push_error;
        local_read_comb[24] = capture_valid;
        local_read_comb[25] = capture_reacq;
        local_read_comb[27:26] = capture_stream;
      end else if (acq_word == W_REACQ_DELAY) begin
        local_read_comb = reacq_delay;
      end else if (acq_word >= W_REACQ_BIN_STEP && acq_word <= W_REACQ_RATIO) begin
        local_read_comb = job_read(reacq_settings, staging_word(acq_word));
      end else begin
        mapped_comb = 1'b0;
      end
    end

    if (in_slot) begin
      mapped_comb = 1'b1;
      local_read_comb = slot_read;
      if (slot_word[8:4] != 5'd0) begin
        case (slot_word)
          W_APPLY_LO, W_APPLY_HI, W_COMMIT_STATUS: ;
          W_COMMIT: begin
            reason_comb = commit_check;
            refuse_comb = op_write && reason_comb != REASON_NONE;
            remote_comb = op_write && reason_comb == REASON_NONE ? REMOTE_COMMIT : REMOTE_NONE;
          end
          W_STATUS_INDEX: begin
            refuse_comb = op_write && write_data >= SLOTS;
          end
          W_STATUS_STATE, W_STATUS_CN0, W_STATUS_SLIPS, W_STATUS_LATE: begin
            remote_comb = op_write ? REMOTE_NONE : REMOTE_STATUS;
          end
          default: mapped_comb = 1'b0;
        endcase
      end
    end

    if (in_tables) begin
      mapped_comb = tables_hit;
      local_read_comb = tables_read;
    end

    if (in_results) begin
      mapped_comb = 1'b1;
      remote_comb = op_write ? REMOTE_NONE : REMOTE_RESULT;
    end

    if (in_code) begin
      mapped_comb = code_word < CODE_ADDR_W'(CODE_WORDS_PER_LANE);
      remote_comb = mapped_comb ? REMOTE_CODE : REMOTE_NONE;
    end

    if (!mapped_comb || (op_write && !strobe_full)) begin
      remote_comb = REMOTE_NONE;
    end
  end

  // Access sequencing
  assign write_exec = state == ACCESS_EXECUTE && op_write && mapped_q && strobe_full && !refuse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ACCESS_IDLE;
      op_write     <= 1'b0;
      word_addr    <= '0;
      write_data   <= '0;
      strobe_full  <= 1'b0;
      resp         <= RESP_OKAY;
      read_word    <= '0;
      remote       <= REMOTE_NONE;
      mapped_q     <= 1'b0;
      local_read_q <= '0;
      refuse_q     <= 1'b0;
      remote_q     <= REMOTE_NONE;
      reason_q     <= REASON_NONE;
    end else begin
      case (state)
        ACCESS_IDLE: begin
          if (aw_held && w_held) begin
            state       <= ACCESS_DECODE;
            op_write    <= 1'b1;
            word_addr   <= aw_addr;
            write_data  <= w_data;
            strobe_full <= &w_strb;
          end else if (ar_held) begin
            state       <= ACCESS_DECODE;
            op_write    <= 1'b0;
            word_addr   <= ar_addr;
            strobe_full <= 1'b1;
          end
        end

        ACCESS_DECODE: begin
          state        <= ACCESS_EXECUTE;
          mapped_q     <= mapped_comb;
          local_read_q <= local_read_comb;
          refuse_q     <= refuse_comb;
          remote_q     <= remote_comb;
          reason_q     <= reason_comb;
        end

        ACCESS_EXECUTE: begin
          read_word <= '0;
          if (!mapped_q || !strobe_full || (op_write && refuse_q)) begin
            resp  <= RESP_SLVERR;
            state <= ACCESS_RESPOND;
          end else if (remote_q != REMOTE_NONE) begin
            resp   <= RESP_OKAY;
            remote <= remote_q;
            state  <= ACCESS_WAIT;
          end else begin
            resp      <= RESP_OKAY;
            read_word <= op_write ? '0 : local_read_q;
            state     <= ACCESS_RESPOND;
          end
        end

        ACCESS_WAIT: begin
          case (remote)
            REMOTE_COMMIT: begin
              if (commit_ready) begin
                state <= ACCESS_RESPOND;
              end
            end
            REMOTE_PUSH: begin
              if (job_ready) begin
                state <= ACCESS_RESPOND;
              end
            end
            REMOTE_CODE: begin
              if (code_rsp_valid) begin
                state     <= ACCESS_RESPOND;
                read_word <= op_write ? '0 : code_rsp.rdata;
                resp      <= !op_write && code_rsp.parity_error ? RESP_SLVERR : RESP_OKAY;
              end
            end
            REMOTE_STATUS: begin
              if (status_rsp_valid) begin
                state     <= ACCESS_RESPOND;
                read_word <= '0;
                case (slot_word)
                  W_STATUS_STATE: begin
                    read_word[1:0]  <= status_word.role;
                    read_word[6:4]  <= status_word.state;
                    read_word[11:8] <= status_word.generation;
                    read_word[16]   <= status_word.phase_lock;
                    read_word[17]   <= status_word.valid;
                    read_word[18]   <= status_word.bit_sync;
                    read_word[19]   <= status_word.sec_sync;
                    read_word[20]   <= status_word.freq_lock;
                    read_word[24]   <= status_word.config_pending;
                    read_word[25]   <= status_word.restart_pending;
                  end
                  W_STATUS_CN0: read_word[15:0] <= status_word.cn0;
                  W_STATUS_SLIPS: read_word <= status_word.slip_count;
                  default: read_word <= status_word.late_count;
                endcase
              end
            end
            REMOTE_RESULT: begin
              if (result_rsp_valid) begin
                state     <= ACCESS_RESPOND;
                read_word <= '0;
                case (result_field)
                  2'd0: begin
                    read_word[15:0]  <= result_rsp.best_hyp;
                    read_word[22:16] <= result_rsp.bin;
                  end
                  2'd1: read_word <= result_rsp.best_power;
                  2'd2: read_word[15:0] <= result_rsp.second_hyp;
                  default: read_word <= result_rsp.second_power;
                endcase
              end
            end
            REMOTE_NONE: state <= ACCESS_RESPOND;
            default: state <= ACCESS_RESPOND;
          endcase
        end

        ACCESS_RESPOND: begin
          if (b_done || r_done) begin
            state  <= ACCESS_IDLE;
            remote <= REMOTE_NONE;
          end
        end

        default: state <= ACCESS_IDLE;
      endcase
    end
  end

  // Requests to other units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid     <= 1'b0;
      commit           <= '0;
      job_valid        <= 1'b0;
      job              <= '0;
      code_req_valid   <= 1'b0;
      code_req         <= '0;
      status_req_valid <= 1'b0;
      status_req_slot  <= '0;
      result_req_valid <= 1'b0;
      result_req_bin   <= '0;
    end else begin
      status_req_valid <= 1'b0;
      result_req_valid <= 1'b0;
      if (commit_valid && commit_ready) begin
        commit_valid <= 1'b0;
      end
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end
      if (code_req_valid && code_req_ready) begin
        code_req_valid <= 1'b0;
      end
      if (state == ACCESS_EXECUTE && mapped_q && strobe_full && !(op_write && refuse_q)) begin
        case (remote_q)
          REMOTE_COMMIT: begin
            commit_valid       <= 1'b1;
            commit.slot        <= write_data[SLOT_W-1:0];
            commit.pair        <= write_data[8];
            commit.start       <= write_data[9];
            commit.apply_index <= apply_index;
            commit.first       <= first_cfg;
            commit.second      <= second_cfg;
          end
          REMOTE_PUSH: begin
            job_valid <= 1'b1;
            job       <= staged_job;
            job.reacq <= 1'b0;
          end
          REMOTE_CODE: begin
            code_req_valid <= 1'b1;
            code_req.write <= op_write;
            code_req.lane  <= code_lane;
            code_req.addr  <= code_word;
            code_req.wdata <= op_write ? write_data : '0;
          end
          REMOTE_STATUS: begin
            status_req_valid <= 1'b1;
            status_req_slot  <= status_index;
          end
          REMOTE_RESULT: begin
            result_req_valid <= 1'b1;
            result_req_bin   <= result_bin;
          end
          REMOTE_NONE: ;
          default: ;
        endcase
      end
    end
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
      if (state == ACCESS_DECODE && !op_write && in_global) begin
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
      if (write_exec && in_global) begin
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
      event_pop      <= write_exec && in_global && global_word == W_EVENT_POP && event_valid;
      window_restart <= write_exec && in_global && global_word == W_INGRESS_WINDOW;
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
  assign irq_set[IRQ_COMMIT_ERROR] = state == ACCESS_EXECUTE && op_write && mapped_q &&
      strobe_full && refuse_q && in_slot && slot_word == W_COMMIT;
  assign irq_set[IRQ_PUSH_ERROR] = state == ACCESS_EXECUTE && op_write && mapped_q &&
      strobe_full && refuse_q && in_acq && acq_word == W_JOB_PUSH;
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
      if (write_exec && in_global && global_word == W_IRQ_STATUS) begin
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_counters <= '0;
    end else begin
      if (commit_valid && commit_ready) begin
        host_counters[0] <= host_counters[0] + 32'd1;
      end
      if (irq_set[IRQ_COMMIT_ERROR]) begin
        host_counters[1] <= host_counters[1] + 32'd1;
      end
      if (job_valid && job_ready) begin
        host_counters[2] <= host_counters[2] + 32'd1;
      end
      if (irq_set[IRQ_PUSH_ERROR]) begin
        host_counters[3] <= host_counters[3] + 32'd1;
      end
    end
  end

  // DMA registers
  // Ring select 3 reads a zero entry, so the decode never indexes past the last ring, where
  // simulation and the netlist would disagree.
  assign ring_reads[2**RING_SELECT_W-1:NUM_RINGS] = '0;
  assign ring_refusals[2**RING_SELECT_W-1:NUM_RINGS] = '0;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic select;
    logic [RING_INDEX_W-1:0] next_write;
    logic [AXIL_DATA_W-1:0] read_value;
    logic write_refused;

    assign select = write_exec && in_dma && dma_word[5] == 1'b0 && ring_select == 2'($unsigned(r));
    assign next_write = ring_write_index[r] + 1'b1 == ring_size[r] ? '0 :
        ring_write_index[r] + 1'b1;
    assign ring_full[r] = ring_size[r] <= RING_INDEX_W'(1'b1) || next_write == ring_read_index[r];
    assign ring_base[r] = {ring_base_q[r], 6'b0};

    // Read value and write refusal of each field
    always_comb begin
      read_value    = '0;
      write_refused = 1'b0;
      case (ring_field)
        RING_BASE_LO: begin
          read_value    = {ring_base_q[r][25:0], 6'b0};
          write_refused = ring_enable[r];
        end
        RING_BASE_HI: begin
          read_value[7:0] = ring_base_q[r][33:26];
          write_refused   = ring_enable[r];
        end
        RING_SIZE: begin
          read_value[RING_INDEX_W-1:0] = ring_size[r];
          write_refused                = ring_enable[r];
        end
        RING_WRITE_INDEX: read_value[RING_INDEX_W-1:0] = ring_write_index[r];
        RING_READ_INDEX: begin
          read_value[RING_INDEX_W-1:0] = ring_read_index[r];
          write_refused                = write_data >= 32'(ring_size[r]);
        end
        RING_CTRL:        read_value[0] = ring_enable[r];
        RING_STATUS:      read_value[1:0] = {ring_full[r], ring_error[r]};
        RING_DROP_COUNT:  read_value = ring_drop_count[r];
        default:          ;
      endcase
    end

    assign ring_reads[r] = read_value;
    assign ring_refusals[r] = write_refused;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_base_q[r]      <= '0;
        ring_size[r]        <= '0;
        ring_read_index[r]  <= '0;
        ring_enable[r]      <= 1'b0;
        ring_error_clear[r] <= 1'b0;
      end else begin
        ring_error_clear[r] <= select && ring_field == RING_STATUS && write_data[0];
        if (select) begin
          case (ring_field)
            RING_BASE_LO: ring_base_q[r][25:0] <= write_data[31:6];
            RING_BASE_HI: ring_base_q[r][33:26] <= write_data[7:0];
            RING_SIZE: ring_size[r] <= write_data[RING_INDEX_W-1:0];
            RING_READ_INDEX: ring_read_index[r] <= write_data[RING_INDEX_W-1:0];
            RING_CTRL: begin
              ring_enable[r] <= write_data[0];
              if (write_data[0] && !ring_enable[r]) begin
                ring_read_index[r] <= '0;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_awcache <= AWCACHE_RESET;
      dma_awprot  <= '0;
    end else if (write_exec && in_dma && dma_word == W_DMA_CTRL) begin
      dma_awcache <= write_data[3:0];
      dma_awprot  <= write_data[6:4];
    end
  end

  // Acquisition registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_job     <= '0;
      push_error     <= 1'b0;
      reacq_delay    <= REACQ_DELAY_RESET;
      reacq_settings <= '0;
    end else begin
      if (write_exec && in_acq) begin
        if (acq_word <= W_JOB_TARGET) begin
          staged_job <= job_write(staged_job, acq_word, write_data);
        end
        if (acq_word == W_REACQ_DELAY) begin
          reacq_delay <= write_data;
        end
        if (acq_word >= W_REACQ_BIN_STEP && acq_word <= W_REACQ_RATIO) begin
          reacq_settings <= job_write(reacq_settings, staging_word(acq_word), write_data);
        end
      end
      if (irq_set[IRQ_PUSH_ERROR]) begin
        push_error <= 1'b1;
      end else if (write_exec && in_acq && acq_word == W_ACQ_STATUS && write_data[16]) begin
        push_error <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // AXI4-Lite master side: valid held and payload stable until ready
  property p_valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_stable(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  a_awvalid_held :
  assert property (p_valid_held(s_axil_awvalid, s_axil_awready));
  a_wvalid_held :
  assert property (p_valid_held(s_axil_wvalid, s_axil_wready));
  a_arvalid_held :
  assert property (p_valid_held(s_axil_arvalid, s_axil_arready));
  a_awaddr_stable :
  assert property (p_payload_stable(s_axil_awvalid, s_axil_awready, 64'(s_axil_awaddr)));
  a_wdata_stable :
  assert property (p_payload_stable(
      s_axil_wvalid, s_axil_wready, 64'({s_axil_wstrb, s_axil_wdata})
  ));
  a_araddr_stable :
  assert property (p_payload_stable(s_axil_arvalid, s_axil_arready, 64'(s_axil_araddr)));

  // Slave side: responses held and stable until taken
  a_bvalid_held :
  assert property (p_valid_held(s_axil_bvalid, s_axil_bready));
  a_rvalid_held :
  assert property (p_valid_held(s_axil_rvalid, s_axil_rready));
  a_bresp_stable :
  assert property (p_payload_stable(s_axil_bvalid, s_axil_bready, 64'(s_axil_bresp)));
  a_rdata_stable :
  assert property (p_payload_stable(
      s_axil_rvalid, s_axil_rready, 64'({s_axil_rresp, s_axil_rdata})
  ));

  // One outstanding transfer per channel
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held |-> !s_axil_awready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_held |-> !s_axil_arready);
  a_bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_held && w_held);
  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_held);
  a_not_both_responses :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid));

  // Requests to other units
  a_commit_held :
  assert property (p_valid_held(commit_valid, commit_ready));
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && !commit_ready |=> $stable(
      commit
  ));
  a_job_held :
  assert property (p_valid_held(job_valid, job_ready));
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(job));
  a_code_held :
  assert property (p_valid_held(code_req_valid, code_req_ready));
  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_req_valid && !code_req_ready |=> $stable(
      code_req
  ));
  a_code_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_CODE);
  a_status_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_STATUS);
  a_result_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_RESULT);
  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_valid);

  // Fields that no reacquisition settings register sets stay 0
  function automatic acq_job_t settings_mask();
    acq_job_t mask;
    mask             = '0;
    mask.bin_step    = '1;
    mask.bin_count   = '1;
    mask.coherent    = '1;
    mask.noncoherent = '1;
    mask.shift       = '1;
    mask.threshold   = '1;
    mask.ratio       = '1;
    return mask;
  endfunction

  a_reacq_settings_fields :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_settings & ~settings_mask()) == '0);
`endif

endmodule
