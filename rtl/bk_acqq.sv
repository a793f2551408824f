// Acquisition job queue: picks jobs, captures, searches, tests and hands off
//
// Software jobs wait in a FIFO and reacquisition requests as one bit per slot; when both kinds
// wait they start alternately. A job captures or reuses the last capture, runs the search, keeps
// the winner over the bins as they arrive and tests it by multiplication. A passing job with a
// target writes a restart unless a commit or restart to that slot has cancelled it, then reports
// through its events and one result record. Commits and restarts are seen through the
// correlator's notices, and the handoff is decided in a cycle of its own while the correlator
// holds back commits, so the decision sees only registers.
module bk_acqq
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type acq_bin_t = bk_acq_bin_t,
    parameter type commit_t = bk_commit_t,
    parameter type restart_t = bk_restart_t,
    parameter type reacq_t = bk_reacq_t,
    parameter type event_t = bk_event_t,
    parameter type record_t = bk_record_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS = LANES * CFG.slots_per_lane
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    input  logic           job_valid,
    output logic           job_ready,
    input  acq_job_t       job,
    output logic     [3:0] job_queue_level,
    output logic           job_queue_full,
    output logic           acq_busy,
    output logic           capture_valid,
    output logic           capture_reacq,
    output logic     [1:0] capture_stream,

    input  logic                 reacq_valid,
    output logic                 reacq_ready,
    input  reacq_t               reacq,
    input  logic     [SLOTS-1:0] lost_map,
    input  acq_job_t             reacq_settings,

    input logic    commit_taken,
    input commit_t commit,

    input logic              restart_written_valid,
    input logic [SLOT_W-1:0] restart_written_slot,
    input logic              restart_written_pair,
    input logic [ GEN_W-1:0] restart_written_generation,

    input logic [LANES-1:0]             setback_valid,
    input logic [LANES-1:0][SLOT_W-1:0] setback_slot,
    input logic [LANES-1:0][ GEN_W-1:0] setback_generation,

    output logic     restart_valid,
    input  logic     restart_ready,
    output restart_t restart,
    output logic     restart_hold,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_out,

    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    output logic        acq_done,
    output logic [31:0] job_count,
    output logic [31:0] handoff_count,
    output logic [31:0] cancel_count,

    output logic                      capture_req_valid,
    input  logic                      capture_req_ready,
    output logic [               1:0] capture_req_stream,
    output logic [               2:0] capture_req_shift,
    output logic [              16:0] capture_req_length,
    output logic [   CARR_FREQ_W-1:0] capture_req_freq,
    input  logic                      capture_done,
    input  logic [SAMPLE_INDEX_W-1:0] capture_index,

    output logic                    search_valid,
    input  logic                    search_ready,
    output acq_job_t                search_job,
    output logic     [LENGTH_W-1:0] search_coherent,
    output logic     [LENGTH_W-1:0] search_total,
    output logic                    search_cyclic,

    input logic     bin_valid,
    input logic     bin_last,
    input acq_bin_t bin_result
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned LEVEL_W = $clog2(CFG.job_depth + 1);
  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned HALF_W = PRODUCT_W / 2;
  localparam int unsigned TEST_STEPS = 6;

  if (CFG.job_depth != 8) begin : g_bad_depth
    $error("The job queue level port is 4 bits, for 8 jobs; got %0d", CFG.job_depth);
  end

  typedef enum logic [3:0] {
    QUEUE_IDLE     = 4'd0,
    QUEUE_TAKE     = 4'd1,
    QUEUE_BUILD    = 4'd2,
    QUEUE_CAPTURE  = 4'd3,
    QUEUE_CAPTURED = 4'd4,
    QUEUE_SEARCH   = 4'd5,
    QUEUE_BINS     = 4'd6,
    QUEUE_TEST     = 4'd7,
    QUEUE_HANDOFF  = 4'd8,
    QUEUE_COMPUTE  = 4'd13,
    QUEUE_DECIDE   = 4'd14,
    QUEUE_RESTART  = 4'd9,
    QUEUE_EVENT    = 4'd10,
    QUEUE_DONE     = 4'd11,
    QUEUE_RECORD   = 4'd12
  } queue_e;

  queue_e state;

  // Software jobs
  logic fifo_pop;
  logic fifo_valid;
  acq_job_t fifo_job;
  logic fifo_cancel;
  logic [LEVEL_W-1:0] fifo_level;

  bk_acqq_fifo #(
      .CFG      (CFG),
      .acq_job_t(acq_job_t),
      .commit_t (commit_t)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .push_valid  (job_valid),
      .push_ready  (job_ready),
      .push_job    (job),
      .pop         (fifo_pop),
      .head_valid  (fifo_valid),
      .head_job    (fifo_job),
      .head_cancel (fifo_cancel),
      .commit_taken(commit_taken),
      .commit      (commit),
      .restart_seen(restart_written_valid),
      .restart_slot(restart_written_slot),
      .restart_pair(restart_written_pair),
      .level       (fifo_level),
      .full        (job_queue_full)
  );

  assign job_queue_level = 4'(fifo_level);

  // Reacquisition requests
  logic request_pending;
  logic [SLOT_W-1:0] request_slot;
  logic request_take;
  logic request_cancel;
  logic [CARR_FREQ_W-1:0] request_carr_freq;
  logic [CODE_RATE_W-1:0] request_code_rate;
  bk_slot_cfg_t request_config;

  bk_acqq_requests #(
      .CFG     (CFG),
      .commit_t(commit_t),
      .reacq_t (reacq_t)
  ) u_requests (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .reacq_valid       (reacq_valid),
      .reacq_ready       (reacq_ready),
      .reacq             (reacq),
      .lost_map          (lost_map),
      .commit_taken      (commit_taken),
      .commit            (commit),
      .restart_seen      (restart_written_valid),
      .restart_slot      (restart_written_slot),
      .restart_pair      (restart_written_pair),
      .restart_generation(restart_written_generation),
      .setback_seen      (setback_valid),
      .setback_slot      (setback_slot),
      .setback_generation(setback_generation),
      .pending           (request_pending),
      .pending_slot      (request_slot),
      .take              (request_take),
      .taken_cancel      (request_cancel),
      .taken_carr_freq   (request_carr_freq),
      .taken_code_rate   (request_code_rate),
      .taken_config      (request_config)
  );

  // Choosing the next job
  logic last_was_reacq;
  logic choose_reacq;
  logic job_reacq;
  logic [SLOT_W-1:0] job_slot;
  logic [15:0] job_number;
  logic started;
  logic cancel;
  logic reuse_used;

  // The correlator may hold a handoff's restart in its port buffer after taking it, so the next job
  // waits for the restart's notice. A request that the restart answers is then cleared before a job
  // can take it. While the restart waits, the only restart the correlator can write is this one.
  logic restart_unwritten;
  logic take_allowed;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      restart_unwritten <= 1'b0;
    end else if (restart_valid && restart_ready) begin
      restart_unwritten <= 1'b1;
    end else if (restart_written_valid) begin
      restart_unwritten <= 1'b0;
    end
  end

  assign take_allowed = state == QUEUE_IDLE && !restart_unwritten;
  assign choose_reacq = request_pending && (!fifo_valid || !last_was_reacq);
  assign request_take = take_allowed && choose_reacq;
  assign fifo_pop = take_allowed && fifo_valid && !choose_reacq;

  // Effective job
  logic build_done;
  acq_job_t built_job;
  logic [LENGTH_W-1:0] built_coherent;
  logic [LENGTH_W-1:0] built_total;
  logic [16:0] built_capture_length;
  logic built_cyclic;
  logic [PERIOD_FRACTION_W-1:0] built_excess;
  acq_job_t software_job;

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      software_job <= fifo_job;
    end
  end

  bk_acqq_build #(
      .CFG      (CFG),
      .acq_job_t(acq_job_t)
  ) u_build (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .start          (state == QUEUE_TAKE),
      .reacq          (job_reacq),
      .software_job   (software_job),
      .settings       (reacq_settings),
      .slot           (job_slot),
      .carr_freq      (request_carr_freq),
      .code_rate      (request_code_rate),
      .slot_config    (request_config),
      .done           (build_done),
      .job            (built_job),
      .coherent_length(built_coherent),
      .total_length   (built_total),
      .capture_length (built_capture_length),
      .cyclic         (built_cyclic),
      .period_excess  (built_excess)
  );

  // Last capture
  logic [16:0] capture_length;
  logic [SAMPLE_INDEX_W-1:0] capture_first;
  logic [CARR_FREQ_W-1:0] capture_freq;
  logic reuse;
  logic recaptured;
  logic [SAMPLE_INDEX_W-1:0] first_sample;

  assign reuse = built_job.reuse && !built_job.reacq && capture_valid && !capture_reacq &&
      capture_stream == built_job.stream && capture_length >= built_capture_length;

  assign capture_req_stream = built_job.stream;
  assign capture_req_shift = built_job.shift;
  assign capture_req_length = built_capture_length;
  assign capture_req_freq = built_job.capture_freq;

  // The capture word is read only after a capture has loaded it, so its flops take no reset and
  // reach the search port sooner.
  always_ff @(posedge clk) begin
    if (state == QUEUE_CAPTURED && capture_done) begin
      capture_freq <= built_job.capture_freq;
    end
  end

  // The search runs on the last capture, its own or the one it reuses, so its replay words are
  // taken against that capture's word.
  always_comb begin
    search_job              = built_job;
    search_job.capture_freq = capture_freq;
  end

  assign search_coherent = built_coherent;
  assign search_total = built_total;
  assign search_cyclic = built_cyclic;

  // Winner over the bins
  // The next bin's frequency is kept as two halves and the carry that the high half has yet to
  // take, so a bin's step is two 16-bit adds side by side. The winner's word is made whole in the
  // cycle after it is taken.
  logic winner_valid;
  acq_bin_t winner;
  logic [15:0] freq_low;
  logic [15:0] freq_high;
  logic freq_carry;
  logic [15:0] winner_low;
  logic [15:0] winner_high;
  logic winner_carry;
  logic [CARR_FREQ_W-1:0] winner_freq;
  logic [SAMPLE_INDEX_W-1:0] finish;

  always_ff @(posedge clk) begin
    if (state == QUEUE_SEARCH) begin
      winner_valid <= 1'b0;
      freq_low     <= built_job.center_freq[15:0];
      freq_high    <= built_job.center_freq[31:16];
      freq_carry   <= 1'b0;
    end else if (state == QUEUE_BINS && bin_valid) begin
      {freq_carry, freq_low} <= {1'b0, freq_low} + {1'b0, built_job.bin_step[15:0]};
      freq_high <= freq_high + built_job.bin_step[31:16] + 16'(freq_carry);
      if (!winner_valid || bin_result.best_power > winner.best_power) begin
        winner_valid <= 1'b1;
        winner       <= bin_result;
        winner_low   <= freq_low;
        winner_high  <= freq_high;
        winner_carry <= freq_carry;
      end
      if (bin_last) begin
        finish <= sample_index;
      end
    end
    winner_freq <= {winner_high + 16'(winner_carry), winner_low};
  end

  // Threshold and ratio tests: W >= threshold and W x 256 >= ratio x R
  // The product is built from eight 8 x 8 parts, joined into four 16 x 8 parts and added in 24-bit
  // halves, and the last step compares and decides. Byte products leave time in the first step for
  // the wide fan-out of the ratio and of the runner-up's power.
  logic [TEST_STEPS-1:0] test_step;
  logic [1:0][15:0] test_ratio;
  logic [3:0][1:0][15:0] byte_part;
  logic [3:0][HALF_W-1:0] part;
  logic [31:0] product_low;
  logic [31:0] product_high;
  logic [HALF_W:0] sum_low;
  logic [PRODUCT_W-1:0] product;
  logic [PRODUCT_W-1:0] scaled_winner;
  logic threshold_met;
  logic passed;

  assign scaled_winner = {8'b0, winner.best_power, 8'b0};

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      test_step <= '0;
    end else begin
      test_step <= {test_step[TEST_STEPS-2:0], state == QUEUE_BINS && bin_valid && bin_last};
    end
  end

  // Each copy of the ratio feeds two multipliers. Synthesis joins registers that are equal from
  // reset on, so the second copy loads only during the bins.
  always_ff @(posedge clk) begin
    test_ratio[0] <= built_job.ratio;
    if (state == QUEUE_BINS) begin
      test_ratio[1] <= built_job.ratio;
    end
    for (int p = 0; p < 4; p++) begin
      for (int h = 0; h < 2; h++) begin
        byte_part[p][h] <= 16'(test_ratio[p/2][8*h+:8]) * 16'(winner.second_power[8*p+:8]);
      end
      part[p] <= HALF_W'(byte_part[p][0]) + (HALF_W'(byte_part[p][1]) << 8);
    end
    product_low <= 32'(part[0]) + (32'(part[1]) << 8);
    product_high <= 32'(part[2]) + (32'(part[3]) << 8);
    sum_low <= (HALF_W + 1)'(product_low[HALF_W-1:0]) + (HALF_W + 1)'({product_high[7:0], 16'b0});
    product <= {
      HALF_W'(product_low[31:HALF_W]) + product_high[31:8] + HALF_W'(sum_low[HALF_W]),
      sum_low[HALF_W-1:0]
    };
    threshold_met <= winner.best_power >= built_job.threshold;
    if (test_step[TEST_STEPS-1]) begin
      passed <= threshold_met && (scaled_winner[PRODUCT_W-1:HALF_W] > product[PRODUCT_W-1:HALF_W] ||
          scaled_winner[PRODUCT_W-1:HALF_W] == product[PRODUCT_W-1:HALF_W] &&
          scaled_winner[HALF_W-1:0] >= product[HALF_W-1:0]);
    end
  end

  // Handoff words
  logic handoff_start;
  logic handoff_done;
  logic [SAMPLE_INDEX_W-1:0] apply_index;
  logic [CODE_RATE_W-1:0] lane_rate;
  logic handing_off;
  logic handed_off;

  assign handing_off   = passed && built_job.target_valid && !cancel;
  assign handoff_start = state == QUEUE_HANDOFF && handing_off;

  bk_acqq_handoff u_handoff (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .start        (handoff_start),
      .first_sample (first_sample),
      .hypothesis   (winner.best_hyp),
      .period       (built_job.period_samples),
      .period_excess(built_excess),
      .finish       (finish),
      .code_rate    (built_job.code_rate),
      .done         (handoff_done),
      .apply_index  (apply_index),
      .lane_rate    (lane_rate)
  );


  always_comb begin
    restart             = '0;
    restart.slot        = built_job.target_slot;
    restart.apply_index = apply_index;
    restart.carr_freq   = winner_freq;
    restart.code_rate   = lane_rate;
  end

  // Commits and restarts that cancel the running job's handoff
  // The built job is not ready until the build ends, so the target comes from where the job was
  // taken.
  logic target_valid;
  logic [SLOT_W-1:0] target_slot;
  logic touch;

  assign target_valid = job_reacq || software_job.target_valid;
  assign target_slot = job_reacq ? job_slot : software_job.target_slot;
  assign touch = target_valid && ((commit_taken && (commit.slot == target_slot ||
      (commit.pair && commit.slot + 1'b1 == target_slot))) ||
      (restart_written_valid && (restart_written_slot == target_slot ||
      (restart_written_pair && restart_written_slot + 1'b1 == target_slot))));

  // Events: the handoff or its cancel, then done
  bk_event_type_e event_kind;
  logic event_passed;

  always_comb begin
    event_out            = '0;
    event_out.kind       = event_kind;
    event_out.slot       = built_job.target_valid ? built_job.target_slot : '0;
    event_out.detail     = EVENT_DETAIL_W'(job_number);
    event_out.detail[16] = event_passed;
    event_out.index      = finish;
  end

  // Record
  logic [SAMPLE_INDEX_W-1:0] recorded_index;

  always_comb begin
    record              = '0;
    record.word0[47:0]  = first_sample;
    record.word0[49:48] = built_job.stream;
    record.word0[50]    = reuse_used;
    record.word0[51]    = recaptured;
    record.word0[52]    = built_job.reacq;
    record.word0[53]    = passed;
    record.word0[54]    = handed_off;
    record.word0[55]    = built_job.target_valid && cancel;
    record.word0[62:56] = built_job.target_slot;
    record.word0[63]    = built_job.target_valid;
    record.word1[47:0]  = finish;
    record.word1[54:48] = built_job.bin_count;
    record.word2[15:0]  = winner.best_hyp;
    record.word2[22:16] = winner.bin;
    record.word2[63:32] = winner.best_power;
    record.word3[15:0]  = winner.second_hyp;
    record.word3[63:32] = winner.second_power;
    record.word4[31:0]  = winner_freq;
    record.word4[63:32] = built_job.code_rate;
    record.word5[47:0]  = recorded_index;
    record.word6[15:0]  = job_number;
  end


  // Apply index of a handoff that was written, zero for every other job
  always_ff @(posedge clk) begin
    if (state == QUEUE_IDLE) begin
      recorded_index <= '0;
    end else if (state == QUEUE_RESTART && restart_ready) begin
      recorded_index <= apply_index;
    end
  end

  // Job sequence
  // The valid, busy and hold ports and the event kind are registers that change with the state,
  // so no state decode lies between their flops and the ports.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      state             <= QUEUE_IDLE;
      last_was_reacq    <= 1'b0;
      job_reacq         <= 1'b0;
      job_slot          <= '0;
      job_number        <= '0;
      started           <= 1'b0;
      cancel            <= 1'b0;
      reuse_used        <= 1'b0;
      recaptured        <= 1'b0;
      handed_off        <= 1'b0;
      acq_busy          <= 1'b0;
      capture_req_valid <= 1'b0;
      search_valid      <= 1'b0;
      restart_hold      <= 1'b0;
      restart_valid     <= 1'b0;
      event_valid       <= 1'b0;
      record_valid      <= 1'b0;
      event_kind        <= EV_ACQ_DONE;
      event_passed      <= 1'b0;
      capture_valid     <= 1'b0;
      capture_reacq     <= 1'b0;
      capture_stream    <= '0;
      capture_length    <= '0;
      capture_first     <= '0;
      first_sample      <= '0;
      acq_done          <= 1'b0;
      job_count         <= '0;
      handoff_count     <= '0;
      cancel_count      <= '0;
    end else begin
      acq_done <= 1'b0;

      if (state != QUEUE_IDLE && !restart_valid && !handed_off && touch) begin
        cancel <= 1'b1;
      end

      case (state)
        QUEUE_IDLE: begin
          if (request_take || fifo_pop) begin
            state          <= QUEUE_TAKE;
            last_was_reacq <= request_take;
            job_reacq      <= request_take;
            job_slot       <= request_slot;
            cancel         <= fifo_pop && fifo_cancel;
            handed_off     <= 1'b0;
            acq_busy       <= 1'b1;
            event_passed   <= 1'b0;
          end
        end

        // The job number steps in the cycle after the take, off the take's path. Only the event and
        // the record show it.
        QUEUE_TAKE: begin
          state   <= QUEUE_BUILD;
          started <= 1'b1;
          if (started) begin
            job_number <= job_number + 1'b1;
          end
          if (job_reacq) begin
            cancel <= request_cancel || touch;
          end
        end

        QUEUE_BUILD: begin
          if (build_done) begin
            reuse_used <= reuse;
            recaptured <= built_job.reuse && !built_job.reacq && !reuse;
            if (reuse) begin
              first_sample <= capture_first;
              state        <= QUEUE_SEARCH;
              search_valid <= 1'b1;
            end else begin
              capture_valid     <= 1'b0;
              state             <= QUEUE_CAPTURE;
              capture_req_valid <= 1'b1;
            end
          end
        end

        QUEUE_CAPTURE: begin
          if (capture_req_ready) begin
            state             <= QUEUE_CAPTURED;
            capture_req_valid <= 1'b0;
          end
        end

        QUEUE_CAPTURED: begin
          if (capture_done) begin
            capture_valid  <= 1'b1;
            capture_reacq  <= built_job.reacq;
            capture_stream <= built_job.stream;
            capture_length <= built_capture_length;
            capture_first  <= capture_index;
            first_sample   <= capture_index;
            state          <= QUEUE_SEARCH;
            search_valid   <= 1'b1;
          end
        end

        QUEUE_SEARCH: begin
          if (search_ready) begin
            state        <= QUEUE_BINS;
            search_valid <= 1'b0;
          end
        end

        QUEUE_BINS: begin
          if (bin_valid && bin_last) begin
            state <= QUEUE_TEST;
          end
        end

        QUEUE_TEST: begin
          if (test_step[TEST_STEPS-1]) begin
            state <= QUEUE_HANDOFF;
          end
        end

        QUEUE_HANDOFF: begin
          if (handing_off) begin
            state <= QUEUE_COMPUTE;
          end else if (passed && built_job.target_valid) begin
            state       <= QUEUE_EVENT;
            event_valid <= 1'b1;
            event_kind  <= EV_HANDOFF_CANCEL;
          end else begin
            state        <= QUEUE_DONE;
            event_valid  <= 1'b1;
            event_kind   <= EV_ACQ_DONE;
            event_passed <= passed;
          end
        end

        QUEUE_COMPUTE: begin
          if (handoff_done) begin
            state        <= QUEUE_DECIDE;
            restart_hold <= 1'b1;
          end
        end

        // The correlator takes no commit from here until the restart is taken, so a notice that
        // misses this decision belongs to a commit written after the restart.
        QUEUE_DECIDE: begin
          if (cancel || touch) begin
            state        <= QUEUE_EVENT;
            restart_hold <= 1'b0;
            event_valid  <= 1'b1;
            event_kind   <= EV_HANDOFF_CANCEL;
          end else begin
            state         <= QUEUE_RESTART;
            restart_valid <= 1'b1;
          end
        end

        QUEUE_RESTART: begin
          if (restart_ready) begin
            handed_off    <= 1'b1;
            handoff_count <= handoff_count + 1'b1;
            state         <= QUEUE_EVENT;
            restart_hold  <= 1'b0;
            restart_valid <= 1'b0;
            event_valid   <= 1'b1;
            event_kind    <= EV_HANDOFF;
          end
        end

        QUEUE_EVENT: begin
          if (event_ready) begin
            state        <= QUEUE_DONE;
            event_kind   <= EV_ACQ_DONE;
            event_passed <= passed;
            if (!handed_off) begin
              cancel_count <= cancel_count + 1'b1;
            end
          end
        end

        QUEUE_DONE: begin
          if (event_ready) begin
            state        <= QUEUE_RECORD;
            event_valid  <= 1'b0;
            record_valid <= 1'b1;
            acq_done     <= 1'b1;
            job_count    <= job_count + 1'b1;
          end
        end

        QUEUE_RECORD: begin
          if (record_ready) begin
            state        <= QUEUE_IDLE;
            acq_busy     <= 1'b0;
            record_valid <= 1'b0;
          end
        end

        default: begin
          state             <= QUEUE_IDLE;
          acq_busy          <= 1'b0;
          capture_req_valid <= 1'b0;
          search_valid      <= 1'b0;
          restart_hold      <= 1'b0;
          restart_valid     <= 1'b0;
          event_valid       <= 1'b0;
          record_valid      <= 1'b0;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  property p_restart_held;
    @(posedge clk) disable iff (!unit_rst_n) restart_valid && !restart_ready |=> restart_valid &&
        $stable(
        restart
    );
  endproperty
  a_restart_held :
  assert property (p_restart_held);

  property p_event_held;
    @(posedge clk) disable iff (!unit_rst_n) event_valid && !event_ready |=> event_valid && $stable(
        event_out.kind
    ) && $stable(
        event_out.detail
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

  property p_record_held;
    @(posedge clk) disable iff (!unit_rst_n) record_valid && !record_ready |=> record_valid && $stable(
        record
    );
  endproperty
  a_record_held :
  assert property (p_record_held);

  property p_capture_held;
    @(posedge clk) disable iff (!unit_rst_n) capture_req_valid && !capture_req_ready |=>
        capture_req_valid && $stable(
        capture_req_length
    ) && $stable(
        capture_req_freq
    );
  endproperty
  a_capture_held :
  assert property (p_capture_held);

  // A job that captured searches against its own capture word
  property p_search_capture_freq;
    @(posedge clk) disable iff (!unit_rst_n) search_valid && !reuse_used |->
        search_job.capture_freq == built_job.capture_freq;
  endproperty
  a_search_capture_freq :
  assert property (p_search_capture_freq);

  // A software job is taken only if one waits, and the queue never loses one
  property p_pop_only_waiting;
    @(posedge clk) disable iff (!unit_rst_n) fifo_pop |-> fifo_valid;
  endproperty
  a_pop_only_waiting :
  assert property (p_pop_only_waiting);

  // Bins come in order inside a search
  property p_bins_only_searching;
    @(posedge clk) disable iff (!unit_rst_n) bin_valid |-> state == QUEUE_BINS;
  endproperty
  a_bins_only_searching :
  assert property (p_bins_only_searching);

  property p_winner_never_falls;
    @(posedge clk) disable iff (!unit_rst_n) state == QUEUE_BINS && winner_valid && $past(
        winner_valid
    ) && $past(
        state
    ) == QUEUE_BINS |-> winner.best_power >= $past(
        winner.best_power
    );
  endproperty
  a_winner_never_falls :
  assert property (p_winner_never_falls);

  // A job is never both handed off and cancelled, and a touch seen by the decision stops the restart
  property p_handed_or_cancelled;
    @(posedge clk) disable iff (!unit_rst_n) record_valid |-> !(record.word0[54] && record.word0[55]);
  endproperty
  a_handed_or_cancelled :
  assert property (p_handed_or_cancelled);

  property p_decision_sees_touch;
    @(posedge clk) disable iff (!unit_rst_n) state == QUEUE_DECIDE && (cancel || touch) |=>
        !restart_valid;
  endproperty
  a_decision_sees_touch :
  assert property (p_decision_sees_touch);

  property p_hold_covers_offer;
    @(posedge clk) disable iff (!unit_rst_n) restart_valid |-> restart_hold && $past(
        restart_hold
    );
  endproperty
  a_hold_covers_offer :
  assert property (p_hold_covers_offer);

  // When both kinds wait, the kind that did not run last goes
  property p_alternate;
    @(posedge clk) disable iff (!unit_rst_n) take_allowed && request_pending && fifo_valid |->
        request_take == !last_was_reacq;
  endproperty
  a_alternate :
  assert property (p_alternate);

  // The split bin frequency steps as the whole word would
  logic [CARR_FREQ_W-1:0] bin_freq_check;
  logic [CARR_FREQ_W-1:0] winner_freq_check;

  always_ff @(posedge clk) begin
    if (state == QUEUE_SEARCH) begin
      bin_freq_check <= built_job.center_freq;
    end else if (state == QUEUE_BINS && bin_valid) begin
      bin_freq_check <= bin_freq_check + built_job.bin_step;
      if (!winner_valid || bin_result.best_power > winner.best_power) begin
        winner_freq_check <= bin_freq_check;
      end
    end
  end

  property p_bin_freq;
    @(posedge clk) disable iff (!unit_rst_n) state == QUEUE_BINS |->
        {freq_high + 16'(freq_carry), freq_low} == bin_freq_check;
  endproperty
  a_bin_freq :
  assert property (p_bin_freq);

  property p_winner_freq;
    @(posedge clk) disable iff (!unit_rst_n) state == QUEUE_HANDOFF |-> winner_freq == winner_freq_check;
  endproperty
  a_winner_freq :
  assert property (p_winner_freq);

  // The staged test decides as the whole product would
  property p_passed_exact;
    @(posedge clk) disable iff (!unit_rst_n) state == QUEUE_HANDOFF |-> passed == (
        winner.best_power >= built_job.threshold &&
        PRODUCT_W'({winner.best_power, 8'b0}) >=
        PRODUCT_W'(built_job.ratio) * PRODUCT_W'(winner.second_power));
  endproperty
  a_passed_exact :
  assert property (p_passed_exact);

  // The registered port flags follow the state as their decodes would
  property p_flags_follow_state;
    @(posedge clk) disable iff (!unit_rst_n) acq_busy == (state != QUEUE_IDLE) &&
        capture_req_valid == (state == QUEUE_CAPTURE) && search_valid == (state == QUEUE_SEARCH) &&
        restart_hold == (state == QUEUE_DECIDE || state == QUEUE_RESTART) &&
        restart_valid == (state == QUEUE_RESTART) &&
        event_valid == (state == QUEUE_EVENT || state == QUEUE_DONE) &&
        record_valid == (state == QUEUE_RECORD);
  endproperty
  a_flags_follow_state :
  assert property (p_flags_follow_state);

  property p_event_kind;
    @(posedge clk) disable iff (!unit_rst_n) event_valid |-> event_out.kind == (
        state == QUEUE_DONE ? EV_ACQ_DONE : handed_off ? EV_HANDOFF : EV_HANDOFF_CANCEL) &&
        event_out.detail[16] == (state == QUEUE_DONE && passed);
  endproperty
  a_event_kind :
  assert property (p_event_kind);

  property p_recorded_index;
    @(posedge clk) disable iff (!unit_rst_n) record_valid |->
        record.word5[47:0] == (handed_off ? apply_index : '0);
  endproperty
  a_recorded_index :
  assert property (p_recorded_index);
`endif

endmodule
