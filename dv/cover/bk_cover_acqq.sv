// Test plan cover points of the acquisition job queue: job kinds, choices and outcomes
module bk_cover_acqq (
    input logic    clk,
    input logic    rst_n,
    input logic    software_start,
    input logic    reacq_start,
    input logic    software_waiting,
    input logic    request_pending,
    input logic    last_was_reacq,
    input logic    queue_full,
    input logic    handoff,
    input logic    job_reacq,
    input logic    record_valid,
    input logic    record_ready,
    input logic [63:0] record_word,
    input logic    restart_hold,
    input logic    commit_taken,
    input logic    request_taken,
    input logic [bk_pkg::SLOT_W-1:0] request_slot,
    input logic    restart_notice,
    input logic [bk_pkg::SLOT_W-1:0] restart_notice_slot
);

  logic record_taken;

  assign record_taken = record_valid && record_ready;

  c_software_job :
  cover property (@(posedge clk) disable iff (!rst_n) software_start);

  c_reacq_job :
  cover property (@(posedge clk) disable iff (!rst_n) reacq_start);

  c_both_waiting_reacq_goes :
  cover property (@(posedge clk) disable iff (!rst_n)
      reacq_start && software_waiting && !last_was_reacq);

  c_both_waiting_software_goes :
  cover property (@(posedge clk) disable iff (!rst_n)
      software_start && request_pending && last_was_reacq);

  c_job_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  c_software_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && !job_reacq);

  c_reacq_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && job_reacq);

  c_passed_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_taken && record_word[53] && record_word[55]);

  c_failed :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && !record_word[53]);

  c_failed_reacq :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_taken && !record_word[53] && record_word[52]);

  c_no_target :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && !record_word[63]);

  c_reused :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_word[50]);

  c_recaptured :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_word[51]);

  // A commit notice in the decision's own cycle, the last one that can cancel the handoff
  c_notice_in_decision :
  cover property (@(posedge clk) disable iff (!rst_n) restart_hold && !$past(
      restart_hold
  ) && commit_taken);

  c_request_meets_restart_notice :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_taken && restart_notice && request_slot == restart_notice_slot);

endmodule

bind bk_acqq bk_cover_acqq u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .software_start     (fifo_pop),
    .reacq_start        (request_take),
    .software_waiting   (fifo_valid),
    .request_pending    (request_pending),
    .last_was_reacq     (last_was_reacq),
    .queue_full         (job_queue_full),
    .handoff            (restart_valid && restart_ready),
    .job_reacq          (job_reacq),
    .record_valid       (record_valid),
    .record_ready       (record_ready),
    .record_word        (record.word0),
    .restart_hold       (restart_hold),
    .commit_taken       (commit_taken),
    .request_taken      (reacq_valid && reacq_ready),
    .request_slot       (reacq.slot),
    .restart_notice     (restart_written_valid),
    .restart_notice_slot(restart_written_slot)
);
