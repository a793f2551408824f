// Bench top of the acquisition path: bk_acqq with bk_snap and bk_acq, a frame source and a code source
module bk_acqq_tb
  import bk_pkg::*;
#(
    // Cycles between the integrity tail's generation read and its request offer
    parameter int unsigned READ_LEAD = 4,
    localparam bk_cfg_t CFG = BK_CFG_TEST,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS),
    localparam int unsigned LOG_DEPTH = 256,
    localparam int unsigned LOG_W = $clog2(LOG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic                           job_valid,
    output logic                           job_ready,
    input  logic [$bits(bk_acq_job_t)-1:0] job,
    output logic [                    3:0] job_queue_level,
    output logic                           job_queue_full,
    output logic                           acq_busy,
    output logic                           capture_valid,
    output logic                           capture_reacq,
    output logic [                    1:0] capture_stream,

    input  logic                           reacq_valid,
    output logic                           reacq_ready,
    input  logic [  $bits(bk_reacq_t)-1:0] reacq,
    input  logic [              SLOTS-1:0] lost_map,
    input  logic [$bits(bk_acq_job_t)-1:0] reacq_settings,

    input logic                          commit_taken,
    input logic [$bits(bk_commit_t)-1:0] commit,

    input logic [              31:0] sample_seed,
    input logic                      blank_enable,
    input logic [MEM_CODE_CHIPS-1:0] code_table,
    input logic [              15:0] copy_cycles,
    input logic [               2:0] stall,

    output logic [SAMPLE_INDEX_W-1:0] sample_index,
    output logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    output logic [              31:0] cycle,
    output logic                      acq_done,
    output logic [              31:0] job_count,
    output logic [              31:0] handoff_count,
    output logic [              31:0] cancel_count,

    output logic restart_valid,
    output logic restart_ready,
    output logic restart_hold,
    output logic restart_written_valid,
    output logic [SLOT_W-1:0] restart_written_slot,
    output logic [GEN_W-1:0] restart_written_generation,
    output logic event_valid,
    output logic event_ready,
    output logic record_valid,
    output logic record_ready,
    output logic capture_req_valid,
    output logic capture_req_ready,
    output logic segment_valid,
    output logic segment_ready,
    output logic replay_valid,
    output logic search_valid,
    output logic search_ready,
    output logic bin_valid,
    output logic result_rsp_valid,
    output logic snap_busy,
    output logic acq_chain_busy,

    output logic [LOG_W-1:0] push_count,
    output logic [LOG_W-1:0] reacq_count,
    output logic [LOG_W-1:0] capture_count,
    output logic [LOG_W-1:0] done_count,
    output logic [LOG_W-1:0] search_count,
    output logic [      9:0] bin_count,
    output logic [LOG_W-1:0] restart_count,
    output logic [LOG_W-1:0] event_count,
    output logic [LOG_W-1:0] record_count,
    output logic [      7:0] protocol_errors,
    output logic [     31:0] protocol_cycle,
    output logic [      5:0] queue_seen
);

  bk_acq_job_t job_in;
  bk_acq_job_t settings;
  bk_reacq_t reacq_in;
  bk_commit_t commit_in;
  bk_restart_t restart;
  bk_event_t event_out;
  bk_record_t record;
  bk_frame_t frame;
  logic frame_start;

  assign job_in = bk_acq_job_t'(job);
  assign settings = bk_acq_job_t'(reacq_settings);
  assign commit_in = bk_commit_t'(commit);

  // Cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1;
  end

  // Frames, with samples that a hash of the sample index gives
  function automatic logic [31:0] mix(input logic [31:0] index, input logic [31:0] seed);
    logic [31:0] x;
    x = index * 32'h9E37_79B1 + seed;
    x = x ^ (x >> 16);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x;
  endfunction

  logic [31:0] hash_now;

  assign hash_now = mix(sample_index[31:0], sample_seed);
  assign frame_start = frame_cycle == '0;
  assign frame.index = sample_index;
  assign frame.blank = blank_enable && hash_now[8:3] == 6'd0;
  assign frame.blanked = blank_enable && hash_now[14:9] == 6'd1;
  assign frame.stream = mix(hash_now, sample_seed ^ 32'h5bd1_e995);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle  <= '0;
      sample_index <= '0;
    end else if (frame_cycle == FRAME_CYCLE_W'(CFG.frame_cycles - 1)) begin
      frame_cycle  <= '0;
      sample_index <= sample_index + 1;
    end else begin
      frame_cycle <= frame_cycle + 1;
    end
  end

  // Ready pattern for the three outputs of bk_acqq, each stalled when its bit of `stall` is set
  logic [31:0] stall_hash;

  assign stall_hash = mix(cycle, 32'h2545_f491);
  assign restart_ready = !stall[0] || stall_hash[1:0] == 2'd0;
  assign event_ready = !stall[1] || stall_hash[4:3] == 2'd0;
  assign record_ready = !stall[2] || stall_hash[7:6] == 2'd0;

  // Stand-in for the correlator's generations, as if every restart applied before the next one
  // A commit notice with start is a restart written in that cycle, and a handoff taken in cycle K
  // waits in the port entry in K + 1 and is written in K + 2. Either steps the slot's generation and
  // is noticed one cycle after its write. A commit written in the cycle of a handoff's write is
  // noticed one cycle later still.
  if (READ_LEAD < 1) begin : g_bad_lead
    $error("READ_LEAD must be at least 1, got %0d", READ_LEAD);
  end

  logic [SLOTS-1:0][GEN_W-1:0] generation;
  logic [READ_LEAD:1][SLOTS-1:0][GEN_W-1:0] generation_read;
  logic handoff_parked;
  logic [SLOT_W-1:0] handoff_parked_slot;
  logic handoff_write;
  logic [SLOT_W-1:0] handoff_write_slot;
  logic start_waiting;
  logic [SLOT_W-1:0] start_waiting_slot;
  logic start_waiting_pair;
  logic start_write;
  logic [SLOT_W-1:0] start_write_slot;
  logic start_write_pair;
  logic restart_written_pair;

  always_comb begin
    start_write = start_waiting || (commit_taken && commit_in.start);
    start_write_slot = start_waiting ? start_waiting_slot : commit_in.slot;
    start_write_pair = start_waiting ? start_waiting_pair : commit_in.pair;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
      generation_read <= '0;
      handoff_parked <= 1'b0;
      handoff_parked_slot <= '0;
      handoff_write <= 1'b0;
      handoff_write_slot <= '0;
      start_waiting <= 1'b0;
      start_waiting_slot <= '0;
      start_waiting_pair <= 1'b0;
      restart_written_valid <= 1'b0;
      restart_written_slot <= '0;
      restart_written_pair <= 1'b0;
      restart_written_generation <= '0;
    end else begin
      handoff_parked <= restart_valid && restart_ready;
      handoff_parked_slot <= restart.slot;
      handoff_write <= handoff_parked;
      handoff_write_slot <= handoff_parked_slot;
      generation_read[1] <= generation;
      for (int k = 2; k <= READ_LEAD; k++) begin
        generation_read[k] <= generation_read[k-1];
      end
      restart_written_valid <= handoff_write || start_write;
      start_waiting <= 1'b0;
      if (handoff_write) begin
        generation[handoff_write_slot[SLOT_INDEX_W-1:0]] <= generation[handoff_write_slot[SLOT_INDEX_W-1:0]] + 1'b1;
        restart_written_slot <= handoff_write_slot;
        restart_written_pair <= 1'b0;
        restart_written_generation <= generation[handoff_write_slot[SLOT_INDEX_W-1:0]] + 1'b1;
        if (commit_taken && commit_in.start) begin
          start_waiting <= 1'b1;
          start_waiting_slot <= commit_in.slot;
          start_waiting_pair <= commit_in.pair;
        end
      end else if (start_write) begin
        generation[start_write_slot[SLOT_INDEX_W-1:0]] <= generation[start_write_slot[SLOT_INDEX_W-1:0]] + 1'b1;
        restart_written_slot <= start_write_slot;
        restart_written_pair <= start_write_pair;
        restart_written_generation <= generation[start_write_slot[SLOT_INDEX_W-1:0]] + 1'b1;
      end
      if (start_waiting && commit_taken && commit_in.start) begin
        start_waiting <= 1'b1;
        start_waiting_slot <= commit_in.slot;
        start_waiting_pair <= commit_in.pair;
      end
    end
  end

  // Requests carry the generation their slot had READ_LEAD cycles before, as the tail reads it
  always_comb begin
    reacq_in = bk_reacq_t'(reacq);
    reacq_in.generation = generation_read[READ_LEAD][reacq_in.slot[SLOT_INDEX_W-1:0]];
  end

  // Units
  logic [1:0] capture_req_stream;
  logic [2:0] capture_req_shift;
  logic [16:0] capture_req_length;
  logic [31:0] capture_req_freq;
  logic capture_done;
  logic [SAMPLE_INDEX_W-1:0] capture_index;
  bk_acq_job_t search_job;
  logic [31:0] search_coherent;
  logic [31:0] search_total;
  logic search_cyclic;
  logic bin_last;
  bk_acq_bin_t bin_result;
  logic [15:0] segment_start;
  logic [31:0] segment_length;
  logic [31:0] segment_freq;
  logic [15:0] segment_min_cycles;
  logic replay_first;
  bk_iq_t replay_sample;
  bk_acq_bin_t result_rsp;

  bk_acqq #(
      .CFG(CFG)
  ) u_acqq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sample_index              (sample_index),
      .job_valid                 (job_valid),
      .job_ready                 (job_ready),
      .job                       (job_in),
      .job_queue_level           (job_queue_level),
      .job_queue_full            (job_queue_full),
      .acq_busy                  (acq_busy),
      .capture_valid             (capture_valid),
      .capture_reacq             (capture_reacq),
      .capture_stream            (capture_stream),
      .reacq_valid               (reacq_valid),
      .reacq_ready               (reacq_ready),
      .reacq                     (reacq_in),
      .lost_map                  (lost_map),
      .reacq_settings            (settings),
      .commit_taken              (commit_taken),
      .commit                    (commit_in),
      .restart_written_valid     (restart_written_valid),
      .restart_written_slot      (restart_written_slot),
      .restart_written_pair      (restart_written_pair),
      .restart_written_generation(restart_written_generation),
      .setback_valid             ('0),
      .setback_slot              ('0),
      .setback_generation        ('0),
      .restart_valid             (restart_valid),
      .restart_ready             (restart_ready),
      .restart                   (restart),
      .restart_hold              (restart_hold),
      .event_valid               (event_valid),
      .event_ready               (event_ready),
      .event_out                 (event_out),
      .record_valid              (record_valid),
      .record_ready              (record_ready),
      .record                    (record),
      .acq_done                  (acq_done),
      .job_count                 (job_count),
      .handoff_count             (handoff_count),
      .cancel_count              (cancel_count),
      .capture_req_valid         (capture_req_valid),
      .capture_req_ready         (capture_req_ready),
      .capture_req_stream        (capture_req_stream),
      .capture_req_shift         (capture_req_shift),
      .capture_req_length        (capture_req_length),
      .capture_req_freq          (capture_req_freq),
      .capture_done              (capture_done),
      .capture_index             (capture_index),
      .search_valid              (search_valid),
      .search_ready              (search_ready),
      .search_job                (search_job),
      .search_coherent           (search_coherent),
      .search_total              (search_total),
      .search_cyclic             (search_cyclic),
      .bin_valid                 (bin_valid),
      .bin_last                  (bin_last),
      .bin_result                (bin_result)
  );

  logic acq_code_restart;

  bk_snap u_snap (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .frame             (frame),
      .capture_req_valid (capture_req_valid),
      .capture_req_ready (capture_req_ready),
      .capture_req_stream(capture_req_stream),
      .capture_req_shift (capture_req_shift),
      .capture_req_length(capture_req_length),
      .capture_req_freq  (capture_req_freq),
      .capture_done      (capture_done),
      .capture_index     (capture_index),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_start      (acq_code_restart),
      .replay_sample     (replay_sample),
      .busy              (snap_busy)
  );

  logic acq_copy_start;
  logic [LANE_W-1:0] acq_copy_lane;
  logic [TAP_INDEX_W-1:0] acq_copy_code;
  logic acq_copy_busy;
  bk_code_src_e acq_code_src;
  logic [TAP_INDEX_W-1:0] acq_code_index;
  logic [CHIP_W-1:0] acq_code_length;
  logic [LFSR_W-1:0] acq_lfsr1_init;
  logic [LFSR_W-1:0] acq_lfsr2_init;
  logic acq_code_advance;
  logic acq_code_chip;

  bk_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_valid      (search_valid),
      .search_ready      (search_ready),
      .search_job        (search_job),
      .search_coherent   (search_coherent),
      .search_total      (search_total),
      .search_cyclic     (search_cyclic),
      .busy              (acq_chain_busy),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_sample     (replay_sample),
      .acq_copy_start    (acq_copy_start),
      .acq_copy_lane     (acq_copy_lane),
      .acq_copy_code     (acq_copy_code),
      .acq_copy_busy     (acq_copy_busy),
      .acq_copy_error    (1'b0),
      .acq_code_src      (acq_code_src),
      .acq_code_index    (acq_code_index),
      .acq_code_length   (acq_code_length),
      .acq_lfsr1_init    (acq_lfsr1_init),
      .acq_lfsr2_init    (acq_lfsr2_init),
      .acq_code_advance  (acq_code_advance),
      .acq_code_chip     (acq_code_chip),
      .bin_valid         (bin_valid),
      .bin_last          (bin_last),
      .bin_result        (bin_result),
      .result_req_valid  (1'b0),
      .result_req_bin    (6'd0),
      .result_rsp_valid  (result_rsp_valid),
      .result_rsp        (result_rsp)
  );

  // Code source
  logic [11:0] chip_number;
  logic [11:0] chip_next;
  logic [15:0] copy_left;

  always_comb begin
    chip_next = chip_number;
    if (acq_code_restart) chip_next = '0;
    else if (acq_code_advance)
      chip_next = {2'b0, chip_number} + 14'd1 >= acq_code_length ? '0 : chip_number + 12'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_number <= '0;
      acq_code_chip <= 1'b0;
      copy_left <= '0;
      acq_copy_busy <= 1'b0;
    end else begin
      chip_number   <= chip_next;
      acq_code_chip <= code_table[chip_next];
      if (acq_copy_start) begin
        copy_left <= copy_cycles;
        acq_copy_busy <= 1'b1;
      end else if (copy_left > 1) begin
        copy_left <= copy_left - 1;
      end else begin
        copy_left <= '0;
        acq_copy_busy <= 1'b0;
      end
    end
  end

  // Requests must hold with their data until taken. reacq_ready may be low only in and just after reset.
  logic [1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 1;
  end

  logic [5:1] held;
  logic [5:1] offered;
  logic [5:1] taken;
  logic [$bits(bk_restart_t)-1:0] held_restart;
  logic [$bits(bk_event_t)-1:0] held_event;
  logic [$bits(bk_record_t)-1:0] held_record;
  logic [53:0] held_capture;
  logic [$bits(bk_acq_job_t)+64:0] held_search;

  assign offered = {search_valid, capture_req_valid, record_valid, event_valid, restart_valid};
  assign taken = {
    search_valid && search_ready,
    capture_req_valid && capture_req_ready,
    record_valid && record_ready,
    event_valid && event_ready,
    restart_valid && restart_ready
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      held_restart <= '0;
      held_event <= '0;
      held_record <= '0;
      held_capture <= '0;
      held_search <= '0;
      protocol_errors <= '0;
      protocol_cycle <= '0;
      queue_seen <= '0;
    end else begin
      if (protocol_errors == '0 && since_reset == 2'd3 && (job_ready != (job_queue_level < 4'd8)
          || job_queue_full != (job_queue_level == 4'd8))) begin
        protocol_cycle <= cycle;
        queue_seen <= {job_ready, job_queue_full, job_queue_level};
      end
      held <= offered & ~taken;
      held_restart <= restart;
      held_event <= event_out;
      held_record <= record;
      held_capture <= {capture_req_freq, capture_req_stream, capture_req_shift, capture_req_length};
      held_search <= {search_job, search_coherent, search_total, search_cyclic};
      if (held[1] && (!restart_valid || held_restart != restart)) protocol_errors[1] <= 1'b1;
      if (held[2] && (!event_valid || held_event != event_out)) protocol_errors[2] <= 1'b1;
      if (held[3] && (!record_valid || held_record != record)) protocol_errors[3] <= 1'b1;
      if (held[4] && (!capture_req_valid
          || held_capture != {capture_req_freq, capture_req_stream, capture_req_shift, capture_req_length}))
        protocol_errors[4] <= 1'b1;
      if (held[5] && (!search_valid
          || held_search != {search_job, search_coherent, search_total, search_cyclic}))
        protocol_errors[5] <= 1'b1;
      if (since_reset == 2'd3
          && (job_ready != (job_queue_level < 4'd8) || job_queue_full != (job_queue_level == 4'd8)))
        protocol_errors[6] <= 1'b1;
      if (acq_done != (record_valid && !held[3])) protocol_errors[0] <= 1'b1;
      if (since_reset == 2'd3 && !reacq_ready) protocol_errors[7] <= 1'b1;
    end
  end

  // Logs read by the test
  logic [31:0] log_push_cycle[LOG_DEPTH];
  logic [31:0] log_reacq_cycle[LOG_DEPTH];
  logic [31:0] log_capture_cycle[LOG_DEPTH];
  logic [SAMPLE_INDEX_W-1:0] log_capture_sample[LOG_DEPTH];
  logic [53:0] log_capture_request[LOG_DEPTH];
  logic [31:0] log_done_cycle[LOG_DEPTH];
  logic [SAMPLE_INDEX_W-1:0] log_done_index[LOG_DEPTH];
  logic [31:0] log_search_cycle[LOG_DEPTH];
  logic [$bits(bk_acq_job_t)-1:0] log_search_job[LOG_DEPTH];
  logic [64:0] log_search_shape[LOG_DEPTH];
  logic [$bits(bk_acq_bin_t)-1:0] log_bin[1024];
  logic log_bin_last[1024];
  logic [SAMPLE_INDEX_W-1:0] log_bin_sample[1024];
  logic [31:0] log_restart_cycle[LOG_DEPTH];
  logic [$bits(bk_restart_t)-1:0] log_restart[LOG_DEPTH];
  logic [31:0] log_event_cycle[LOG_DEPTH];
  logic [$bits(bk_event_t)-1:0] log_event[LOG_DEPTH];
  logic [SAMPLE_INDEX_W-1:0] log_event_offered[LOG_DEPTH];
  logic [31:0] log_record_cycle[LOG_DEPTH];
  logic [$bits(bk_record_t)-1:0] log_record[LOG_DEPTH];
  logic [3:0] log_record_capture[LOG_DEPTH];
  logic [SAMPLE_INDEX_W-1:0] event_offer_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count <= '0;
      reacq_count <= '0;
      capture_count <= '0;
      done_count <= '0;
      search_count <= '0;
      bin_count <= '0;
      restart_count <= '0;
      event_count <= '0;
      record_count <= '0;
      event_offer_index <= '0;
    end else begin
      if (job_valid && job_ready) begin
        log_push_cycle[push_count] <= cycle;
        push_count <= push_count + 1;
      end
      if (reacq_valid && reacq_ready) begin
        log_reacq_cycle[reacq_count] <= cycle;
        reacq_count <= reacq_count + 1;
      end
      if (capture_req_valid && capture_req_ready) begin
        log_capture_cycle[capture_count] <= cycle;
        log_capture_sample[capture_count] <= sample_index;
        log_capture_request[capture_count] <= {
          capture_req_freq, capture_req_stream, capture_req_shift, capture_req_length
        };
        capture_count <= capture_count + 1;
      end
      if (capture_done) begin
        log_done_cycle[done_count] <= cycle;
        log_done_index[done_count] <= capture_index;
        done_count <= done_count + 1;
      end
      if (search_valid && search_ready) begin
        log_search_cycle[search_count] <= cycle;
        log_search_job[search_count] <= search_job;
        log_search_shape[search_count] <= {search_coherent, search_total, search_cyclic};
        search_count <= search_count + 1;
      end
      if (bin_valid) begin
        log_bin[bin_count] <= bin_result;
        log_bin_last[bin_count] <= bin_last;
        log_bin_sample[bin_count] <= sample_index;
        bin_count <= bin_count + 1;
      end
      if (restart_valid && restart_ready) begin
        log_restart_cycle[restart_count] <= cycle;
        log_restart[restart_count] <= restart;
        restart_count <= restart_count + 1;
      end
      if (event_valid && !held[2]) event_offer_index <= sample_index;
      if (event_valid && event_ready) begin
        log_event_cycle[event_count] <= cycle;
        log_event[event_count] <= event_out;
        log_event_offered[event_count] <= held[2] ? event_offer_index : sample_index;
        event_count <= event_count + 1;
      end
      if (record_valid && record_ready) begin
        log_record_cycle[record_count] <= cycle;
        log_record[record_count] <= record;
        log_record_capture[record_count] <= {capture_valid, capture_reacq, capture_stream};
        record_count <= record_count + 1;
      end
    end
  end

endmodule
