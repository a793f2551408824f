// Formal harness of the acquisition job queue with four slots
module bk_acqq_formal
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    localparam int unsigned SLOTS   = 4,
    localparam int unsigned DEPTH   = 8,
    localparam int unsigned LEVEL_W = 4,
    localparam int unsigned COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    input logic        job_valid,
    input bk_acq_job_t job,

    input logic                    reacq_valid,
    input bk_reacq_t               reacq,
    input logic        [SLOTS-1:0] lost_map,
    input bk_acq_job_t             reacq_settings,

    input logic       commit_taken,
    input bk_commit_t commit,

    input logic [GEN_W-1:0] restart_written_generation,

    input logic restart_ready,
    input logic handoff_leave,
    input logic event_ready,
    input logic record_ready,

    input logic                             capture_req_ready,
    input logic                             capture_done,
    input logic        [SAMPLE_INDEX_W-1:0] capture_index,
    input logic                             search_ready,
    input logic                             bin_valid,
    input logic                             bin_last,
    input bk_acq_bin_t                      bin_result,

    input logic pick
);

  localparam bk_cfg_t CFG = '{
      lanes: 1,
      slots_per_lane: SLOTS,
      frame_cycles: 16,
      num_pe: 16,
      event_depth: 4,
      job_depth: DEPTH
  };

  logic job_ready;
  logic [3:0] job_queue_level;
  logic job_queue_full;
  logic acq_busy;
  logic capture_valid;
  logic capture_reacq;
  logic [1:0] capture_stream;
  logic reacq_ready;
  logic restart_valid;
  bk_restart_t restart;
  logic restart_hold;
  logic restart_written_valid;
  logic [SLOT_W-1:0] restart_written_slot;
  logic restart_written_pair;
  logic event_valid;
  bk_event_t event_out;
  logic record_valid;
  bk_record_t record;
  logic acq_done;
  logic [31:0] job_count;
  logic [31:0] handoff_count;
  logic [31:0] cancel_count;
  logic capture_req_valid;
  logic [1:0] capture_req_stream;
  logic [2:0] capture_req_shift;
  logic [16:0] capture_req_length;
  logic search_valid;
  bk_acq_job_t search_job;
  logic [LENGTH_W-1:0] search_coherent;
  logic [LENGTH_W-1:0] search_total;
  logic search_cyclic;

  bk_acqq #(
      .CFG(CFG)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sample_index              (sample_index),
      .job_valid                 (job_valid),
      .job_ready                 (job_ready),
      .job                       (job),
      .job_queue_level           (job_queue_level),
      .job_queue_full            (job_queue_full),
      .acq_busy                  (acq_busy),
      .capture_valid             (capture_valid),
      .capture_reacq             (capture_reacq),
      .capture_stream            (capture_stream),
      .reacq_valid               (reacq_valid),
      .reacq_ready               (reacq_ready),
      .reacq                     (reacq),
      .lost_map                  (lost_map),
      .reacq_settings            (reacq_settings),
      .commit_taken              (commit_taken),
      .commit                    (commit),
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

  // Job starts as the queue makes them
  logic software_start;
  logic reacq_start;
  logic [SLOT_W-1:0] reacq_start_slot;
  bk_acq_job_t software_head;

  assign software_start = dut.fifo_pop;
  assign reacq_start = dut.request_take;
  assign reacq_start_slot = dut.request_slot;
  assign software_head = dut.fifo_job;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Transfers
  logic push;
  logic request;
  logic handoff;
  logic record_taken;

  assign push = job_valid && job_ready;
  assign request = reacq_valid && reacq_ready;
  assign handoff = restart_valid && restart_ready;
  assign record_taken = record_valid && record_ready;

  // Offers are held until taken, and carry slots of this size
  logic job_held;
  logic reacq_held;
  bk_acq_job_t job_before;
  bk_reacq_t reacq_before;

  always_ff @(posedge clk) begin
    job_held <= rst_n && job_valid && !job_ready;
    reacq_held <= rst_n && reacq_valid && !reacq_ready;
    job_before <= job;
    reacq_before <= reacq;
  end

  always_comb begin
    if (started && rst_n && job_held) begin
      assume (job_valid && job == job_before);
    end
    if (started && rst_n && reacq_held) begin
      assume (reacq_valid && reacq == reacq_before);
    end
    assume (32'(reacq.slot) < SLOTS);
    assume (32'(job.target_slot) < SLOTS);
    assume (32'(commit.slot) < SLOTS);
    assume (!commit.pair || !commit.slot[0]);
  end

  // The correlator takes a handoff's restart into its port entry, from which it leaves in any later
  // cycle (handoff_leave) to be written in the next, and its restart_ready is low while the entry is
  // full. No commit is written after a cycle of restart_hold or of a waiting handoff, so no commit
  // notice follows one. Restart notices come a cycle after the commit notice of a start and a cycle
  // after a handoff is written, with any generation.
  logic hold_before;
  logic start_before;
  logic [SLOT_W-1:0] start_before_slot;
  logic start_before_pair;
  logic handoff_waiting;
  logic waiting_before;
  logic [SLOT_W-1:0] handoff_waiting_slot;
  logic handoff_write;
  logic [SLOT_W-1:0] handoff_write_slot;
  logic handoff_notice;
  logic [SLOT_W-1:0] handoff_notice_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_before <= 1'b0;
      start_before <= 1'b0;
      start_before_slot <= '0;
      start_before_pair <= 1'b0;
      handoff_waiting <= 1'b0;
      waiting_before <= 1'b0;
      handoff_waiting_slot <= '0;
      handoff_write <= 1'b0;
      handoff_write_slot <= '0;
      handoff_notice <= 1'b0;
      handoff_notice_slot <= '0;
    end else begin
      hold_before <= restart_hold;
      start_before <= commit_taken && commit.start;
      start_before_slot <= commit.slot;
      start_before_pair <= commit.pair;
      waiting_before <= handoff_waiting;
      if (restart_valid && restart_ready) begin
        handoff_waiting <= 1'b1;
        handoff_waiting_slot <= restart.slot;
      end else if (handoff_leave) begin
        handoff_waiting <= 1'b0;
      end
      handoff_write <= handoff_waiting && handoff_leave;
      handoff_write_slot <= handoff_waiting_slot;
      handoff_notice <= handoff_write;
      handoff_notice_slot <= handoff_write_slot;
    end
  end

  assign restart_written_valid = start_before || handoff_notice;
  assign restart_written_slot  = handoff_notice ? handoff_notice_slot : start_before_slot;
  assign restart_written_pair  = !handoff_notice && start_before_pair;

  always_comb begin
    assume (!(commit_taken && (hold_before || waiting_before)));
    assume (!(restart_ready && handoff_waiting));
  end

  // Capture and search units answer only what they were asked
  logic capturing;
  logic searching;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing <= 1'b0;
      searching <= 1'b0;
    end else begin
      if (capture_req_valid && capture_req_ready) begin
        capturing <= 1'b1;
      end else if (capture_done) begin
        capturing <= 1'b0;
      end
      if (search_valid && search_ready) begin
        searching <= 1'b1;
      end else if (bin_valid && bin_last) begin
        searching <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (!capture_done || capturing);
    assume (!bin_valid || searching);
  end

  // Touches of a slot: a commit notice or a restart notice of it or its pair slot
  function automatic logic restarts(input logic [SLOT_W-1:0] slot);
    return restart_written_valid && (restart_written_slot == slot ||
        (restart_written_pair && restart_written_slot + 1'b1 == slot));
  endfunction

  function automatic logic touches(input logic [SLOT_W-1:0] slot);
    return (commit_taken && (commit.slot == slot || (commit.pair && commit.slot + 1'b1 == slot))) ||
        restarts(slot);
  endfunction

  // Software books. The unit leaves reset one edge after rst_n rises, through its reset stage, and
  // takes jobs from the edge after that.
  logic released;
  logic live;
  logic [LEVEL_W-1:0] occupancy;
  logic [COUNT_W-1:0] jobs_started;
  logic [COUNT_W-1:0] records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
      live <= 1'b0;
      occupancy <= '0;
      jobs_started <= '0;
      records <= '0;
    end else begin
      released <= 1'b1;
      live <= released;
      occupancy <= occupancy + LEVEL_W'(push) - LEVEL_W'(software_start);
      jobs_started <= jobs_started + COUNT_W'(software_start || reacq_start);
      records <= records + COUNT_W'(record_taken);
    end
  end

  // Followed software job
  logic followed;
  logic followed_started;
  bk_acq_job_t followed_job;
  logic [LEVEL_W-1:0] followed_ahead;
  logic followed_touched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      followed <= 1'b0;
      followed_started <= 1'b0;
      followed_job <= '0;
      followed_ahead <= '0;
      followed_touched <= 1'b0;
    end else if (!followed) begin
      if (push && pick) begin
        followed <= 1'b1;
        followed_job <= job;
        followed_ahead <= occupancy - LEVEL_W'(software_start);
        followed_touched <= 1'b0;
      end
    end else if (!followed_started) begin
      if (followed_job.target_valid && touches(followed_job.target_slot)) begin
        followed_touched <= 1'b1;
      end
      if (software_start) begin
        if (followed_ahead == '0) begin
          followed_started <= 1'b1;
        end else begin
          followed_ahead <= followed_ahead - 1'b1;
        end
      end
    end
  end

  // Generations as the notices give them, and the one a request is compared with
  logic [SLOTS-1:0][GEN_W-1:0] generation;
  logic [GEN_W-1:0] present_generation;
  logic request_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
    end else if (restart_written_valid && 32'(restart_written_slot) < SLOTS) begin
      generation[restart_written_slot[1:0]] <= restart_written_generation;
    end
  end

  assign present_generation = restart_written_valid && restart_written_slot == reacq.slot ?
      restart_written_generation : generation[reacq.slot[1:0]];
  assign request_current = reacq.generation == present_generation;

  // Reacquisition books, one request bit per slot. A request whose generation is not the slot's
  // present one is dropped.
  logic [SLOTS-1:0] owed;
  logic [SLOTS-1:0] owed_touched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      owed_touched <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (request && 32'(reacq.slot) == s && request_current) begin
          owed[s] <= 1'b1;
          owed_touched[s] <= 1'b0;
        end else begin
          if (restarts(SLOT_W'(s)) || (reacq_start && 32'(reacq_start_slot) == s)) begin
            owed[s] <= 1'b0;
          end
          if (touches(SLOT_W'(s))) begin
            owed_touched[s] <= 1'b1;
          end
        end
      end
    end
  end

  // The running job, from its start to its record
  logic running;
  logic running_known;
  logic running_target_valid;
  logic [SLOT_W-1:0] running_target;
  logic running_touched;
  logic running_handed;
  logic last_reacq;
  logic any_start;

  assign any_start = software_start || reacq_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      running_known <= 1'b0;
      running_target_valid <= 1'b0;
      running_target <= '0;
      running_touched <= 1'b0;
      running_handed <= 1'b0;
      last_reacq <= 1'b0;
    end else begin
      if (any_start) begin
        running <= 1'b1;
        running_handed <= 1'b0;
        last_reacq <= reacq_start;
        if (reacq_start) begin
          running_known <= 1'b1;
          running_target_valid <= 1'b1;
          running_target <= reacq_start_slot;
          running_touched <= owed_touched[reacq_start_slot[1:0]] || touches(reacq_start_slot);
        end else begin
          running_known <= followed && !followed_started && followed_ahead == '0;
          running_target_valid <= software_head.target_valid;
          running_target <= software_head.target_slot;
          running_touched <= software_head.target_valid && (followed_touched || touches(
              software_head.target_slot
          ));
        end
      end else if (record_taken) begin
        running <= 1'b0;
        running_known <= 1'b0;
      end else begin
        if (handoff) begin
          running_handed <= 1'b1;
        end
        if (running_target_valid && !running_handed && touches(running_target)) begin
          running_touched <= 1'b1;
        end
      end
    end
  end

  // Induction lemmas for PDR: the queue's generation copy agrees with the books', and every request
  // bit the queue holds is owed
  for (genvar s = 0; s < SLOTS; s++) begin : g_lemmas
    l_generation_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        dut.u_requests.generation[s] == generation[s]);

    l_requested_owed :
    assert property (@(posedge clk) disable iff (!rst_n) !dut.u_requests.requested[s] || owed[s]);
  end

  // Induction lemmas for the queue's sequence: its state is a legal one, a job runs exactly while it
  // is away from idle, the kind run last matches, the handoff stand-in is busy or done only while
  // the handoff is computed, the request search names a real slot, and a restart is offered only
  // after a cycle of restart_hold
  l_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dut.state != 4'd15);

  l_running_state :
  assert property (@(posedge clk) disable iff (!rst_n) running == (dut.state != 4'd0));

  l_last_reacq :
  assert property (@(posedge clk) disable iff (!rst_n) last_reacq == dut.last_was_reacq);

  l_handoff_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.u_handoff.busy || dut.u_handoff.done) ||
      (dut.state == 4'd13 && !(dut.u_handoff.busy && dut.u_handoff.done)));

  l_pending_slot :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dut.u_requests.pending_slot) < SLOTS);

  l_hold_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dut.state != 4'd9 || hold_before) &&
      (!hold_before || dut.state == 4'd9 || dut.state == 4'd10));

  // Software jobs start once each, in push order, with their contents
  a_software_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed && !followed_started && followed_ahead == '0 && software_start) ||
      software_head == followed_job);

  a_software_only_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !software_start || occupancy != '0);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_queue_level == occupancy);

  a_push_while_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_ready == (live && occupancy != LEVEL_W'(DEPTH)));

  // A reacquisition job starts only for a slot that asked, and clears its request
  a_reacq_only_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reacq_start || (32'(reacq_start_slot) < SLOTS && owed[reacq_start_slot[1:0]]));

  // One job at a time, each with one record
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) !any_start || !running);

  a_record_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_started == records + COUNT_W'(running));

  // When both kinds wait, the kind that did not run last goes, a reacquisition job after reset
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(any_start && occupancy != '0 && dut.request_pending) ||
      reacq_start == !last_reacq);

  // A cancelled handoff never reaches a lane, and the record tells which jobs were cancelled
  a_no_cancelled_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(running && running_known && restart_valid) || !running_touched);

  a_handoff_to_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(running && restart_valid) || (running_target_valid && restart.slot == running_target));

  a_cancel_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(running && running_known && record_valid) ||
      record.word0[55] == (running_target_valid && running_touched));

  a_handoff_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(running && record_valid) || !record.word0[54] ||
      (running_target_valid && !(running_known && running_touched)));

  // A commit notice in the decision cycle or before it cancels, none can come while the restart
  // is offered, and no job is both handed off and cancelled
  a_not_handed_and_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !record_valid || !(record.word0[54] && record.word0[55]));

  // Reachability
  c_software_after_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      followed && software_start && followed_ahead == '0 && occupancy == LEVEL_W'(DEPTH));

  c_alternate_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      reacq_start && occupancy != '0 && !last_reacq && records != '0);

  c_cancelled_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      running_known && record_valid && record.word0[55] && record.word0[53]);

  c_handoff_taken :
  cover property (@(posedge clk) disable iff (!rst_n) running_known && handoff);

  c_cancel_during_handoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && running_target_valid && dut.u_handoff.busy && touches(
      running_target
  ));

  c_request_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) request && !request_current);

  c_commit_at_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && dut.state == 4'd14 && commit_taken && touches(
      running_target
  ));

endmodule
