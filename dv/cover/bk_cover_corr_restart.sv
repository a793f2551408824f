// Test plan cover points of the correlator's restart inputs: the step limit and the handoff hold
module bk_cover_corr_restart
  import bk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       commit_valid,
    input logic       commit_ready,
    input bk_commit_t commit,
    input logic       restart_valid,
    input logic       restart_ready,
    input logic       restart_hold
);

  logic start_waits;
  logic handoff_waits;

  // The visit hold lasts at most 7 cycles, so a longer wait with nothing else up is the step limit
  assign start_waits = commit_valid && commit.start && !commit_ready && !restart_valid && !restart_hold;
  assign handoff_waits = restart_valid && !restart_ready;

  c_start_held_by_step :
  cover property (@(posedge clk) disable iff (!rst_n) start_waits [* 16]);

  c_handoff_held_by_step :
  cover property (@(posedge clk) disable iff (!rst_n) handoff_waits [* 16]);

  // A commit taken while the job queue holds its decision waits in the port buffer
  c_commit_held_by_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_ready && restart_hold && !restart_valid);

endmodule

bind bk_corr bk_cover_corr_restart u_cover_restart (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_valid (commit_valid),
    .commit_ready (commit_ready),
    .commit       (commit),
    .restart_valid(restart_valid),
    .restart_ready(restart_ready),
    .restart_hold (restart_hold)
);
