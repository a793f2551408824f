// Proof properties of the job queue, bound into every instance for simulation
bind bk_acqq bk_acqq_checker #(
    .CFG(CFG)
) u_formal_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .job_valid                 (job_valid),
    .job_ready                 (job_ready),
    .job                       (job),
    .job_queue_level           (job_queue_level),
    .reacq_valid               (reacq_valid),
    .reacq_ready               (reacq_ready),
    .reacq                     (reacq),
    .commit_taken              (commit_taken),
    .commit                    (commit),
    .restart_written_valid     (restart_written_valid),
    .restart_written_slot      (restart_written_slot),
    .restart_written_pair      (restart_written_pair),
    .restart_written_generation(restart_written_generation),
    .restart_valid             (restart_valid),
    .restart_ready             (restart_ready),
    .restart                   (restart),
    .record_valid              (record_valid),
    .record_ready              (record_ready),
    .record                    (record),
    .software_start            (fifo_pop),
    .software_head             (fifo_job),
    .reacq_start               (request_take),
    .reacq_start_slot          (request_slot),
    .request_pending           (request_pending)
);
