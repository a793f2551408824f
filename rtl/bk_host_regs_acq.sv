// Acquisition job staging, push, status and reacquisition settings of the window 0x00500
module bk_host_regs_acq
  import bk_pkg::*;
#(
    parameter type acq_job_t = bk_acq_job_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [            5:0] acq_word,
    input  logic                   op_write,
    input  logic [AXIL_DATA_W-1:0] write_data,
    input  logic                   write_en,
    input  logic                   push_refused,
    output logic                   mapped,
    output logic [AXIL_DATA_W-1:0] read_data,
    output logic                   refuse,
    output logic                   push_word,
    output logic                   push_request,

    output acq_job_t        staged_job,
    input  logic            job_queue_full,
    input  logic     [ 3:0] job_queue_level,
    input  logic            acq_busy,
    input  logic            capture_valid,
    input  logic            capture_reacq,
    input  logic     [ 1:0] capture_stream,
    output logic     [31:0] reacq_delay,
    output acq_job_t        reacq_settings
);

  localparam logic [31:0] REACQ_DELAY_RESET = 32'd204600;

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
  localparam logic [5:0] W_JOB_CAPTURE_FREQ = 6'h0D;
  localparam logic [5:0] W_JOB_PUSH = 6'h10;
  localparam logic [5:0] W_ACQ_STATUS = 6'h11;
  localparam logic [5:0] W_REACQ_DELAY = 6'h12;
  localparam logic [5:0] W_REACQ_BIN_STEP = 6'h13;
  localparam logic [5:0] W_REACQ_BINS = 6'h14;
  localparam logic [5:0] W_REACQ_INTEGRATION = 6'h15;
  localparam logic [5:0] W_REACQ_THRESHOLD = 6'h16;
  localparam logic [5:0] W_REACQ_RATIO = 6'h17;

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
      W_JOB_CODE_LENGTH:  next.code_length = data[CHIP_W-1:0];
      W_JOB_LFSR: begin
        next.lfsr1_init = data[13:0];
        next.lfsr2_init = data[29:16];
      end
      W_JOB_PERIOD:       next.period_samples = data[15:0];
      W_JOB_CODE_RATE:    next.code_rate = data;
      W_JOB_CENTER_FREQ:  next.center_freq = $signed(data);
      W_JOB_BIN_STEP:     next.bin_step = $signed(data);
      W_JOB_BINS:         next.bin_count = data[6:0];
      W_JOB_HYP: begin
        next.hyp_start = data[15:0];
        next.hyp_count = data[31:16];
      end
      W_JOB_INTEGRATION: begin
        next.coherent    = data[7:0];
        next.noncoherent = data[15:8];
        next.shift       = data[18:16];
      end
      W_JOB_THRESHOLD:    next.threshold = data;
      W_JOB_RATIO:        next.ratio = data[15:0];
      W_JOB_TARGET: begin
        next.target_slot  = data[SLOT_W-1:0];
        next.target_valid = data[31];
      end
      W_JOB_CAPTURE_FREQ: next.capture_freq = $signed(data);
      default:            next = staged;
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
      W_JOB_CODE_LENGTH:  data[CHIP_W-1:0] = staged.code_length;
      W_JOB_LFSR: begin
        data[13:0]  = staged.lfsr1_init;
        data[29:16] = staged.lfsr2_init;
      end
      W_JOB_PERIOD:       data[15:0] = staged.period_samples;
      W_JOB_CODE_RATE:    data = staged.code_rate;
      W_JOB_CENTER_FREQ:  data = $unsigned(staged.center_freq);
      W_JOB_BIN_STEP:     data = $unsigned(staged.bin_step);
      W_JOB_BINS:         data[6:0] = staged.bin_count;
      W_JOB_HYP:          data = {staged.hyp_count, staged.hyp_start};
      W_JOB_INTEGRATION: begin
        data[7:0]   = staged.coherent;
        data[15:8]  = staged.noncoherent;
        data[18:16] = staged.shift;
      end
      W_JOB_THRESHOLD:    data = staged.threshold;
      W_JOB_RATIO:        data[15:0] = staged.ratio;
      W_JOB_TARGET: begin
        data[SLOT_W-1:0] = staged.target_slot;
        data[31]         = staged.target_valid;
      end
      W_JOB_CAPTURE_FREQ: data = $unsigned(staged.capture_freq);
      default:            data = '0;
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

  logic push_error;

  assign push_word = acq_word == W_JOB_PUSH;
  assign push_request = push_word && op_write && !job_queue_full;

  // Read value of the held word
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    refuse = 1'b0;
    if (acq_word <= W_JOB_CAPTURE_FREQ) begin
      read_data = job_read(staged_job, acq_word);
    end else if (push_word) begin
      refuse = op_write && job_queue_full;
    end else if (acq_word == W_ACQ_STATUS) begin
      read_data[3:0] = job_queue_level;
      read_data[8] = acq_busy;
      read_data[9] = job_queue_full;
      read_data[16] = push_error;
      read_data[24] = capture_valid;
      read_data[25] = capture_reacq;
      read_data[27:26] = capture_stream;
    end else if (acq_word == W_REACQ_DELAY) begin
      read_data = reacq_delay;
    end else if (acq_word >= W_REACQ_BIN_STEP && acq_word <= W_REACQ_RATIO) begin
      read_data = job_read(reacq_settings, staging_word(acq_word));
    end else begin
      mapped = 1'b0;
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
      if (write_en) begin
        if (acq_word <= W_JOB_CAPTURE_FREQ) begin
          staged_job <= job_write(staged_job, acq_word, write_data);
        end
        if (acq_word == W_REACQ_DELAY) begin
          reacq_delay <= write_data;
        end
        if (acq_word >= W_REACQ_BIN_STEP && acq_word <= W_REACQ_RATIO) begin
          reacq_settings <= job_write(reacq_settings, staging_word(acq_word), write_data);
        end
      end
      if (push_refused) begin
        push_error <= 1'b1;
      end else if (write_en && acq_word == W_ACQ_STATUS && write_data[16]) begin
        push_error <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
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

  a_push_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) push_refused |=> push_error);

  property p_capture_freq_staged;
    @(posedge clk) disable iff (!rst_n) write_en && acq_word == W_JOB_CAPTURE_FREQ |=>
        staged_job.capture_freq == $past(
        write_data
    );
  endproperty
  a_capture_freq_staged :
  assert property (p_capture_freq_staged);
`endif

endmodule
