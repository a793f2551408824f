// Test plan cover points of the channel and slave state machines, one per transition
module bk_cover_integ_tail
  import bk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       master_job,
    input logic       slave_job,
    input logic [2:0] master_from,
    input logic [2:0] master_to,
    input logic [2:0] slave_from,
    input logic [2:0] slave_to
);

  function automatic logic master_moves(input bk_ch_state_e from, input bk_ch_state_e to);
    return master_job && master_from == 3'(from) && master_to == 3'(to);
  endfunction

  function automatic logic slave_moves(input bk_slave_state_e from, input bk_slave_state_e to);
    return slave_job && slave_from == 3'(from) && slave_to == 3'(to);
  endfunction

  // Master and single
  c_master_off_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_OFF, CH_PULL_IN));

  c_master_pull_in_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_PULL_IN, CH_PULL_IN));

  c_master_pull_in_track :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_PULL_IN, CH_TRACK));

  c_master_pull_in_lost :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_PULL_IN, CH_LOST));

  c_master_track_track :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_TRACK, CH_TRACK));

  c_master_track_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_TRACK, CH_DEGRADED));

  c_master_track_lost :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_TRACK, CH_LOST));

  c_master_track_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_TRACK, CH_PULL_IN));

  c_master_degraded_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_DEGRADED, CH_DEGRADED));

  c_master_degraded_track :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_DEGRADED, CH_TRACK));

  c_master_degraded_lost :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_DEGRADED, CH_LOST));

  c_master_degraded_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_DEGRADED, CH_PULL_IN));

  c_master_lost_lost :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_LOST, CH_LOST));

  c_master_lost_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) master_moves(CH_LOST, CH_PULL_IN));

  // Slave
  c_slave_wait_wait :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_WAIT_MASTER, SL_WAIT_MASTER));

  c_slave_wait_seed :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_WAIT_MASTER, SL_SEED));

  c_slave_seed_seed :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_SEED, SL_SEED));

  c_slave_seed_track :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_SEED, SL_TRACK));

  c_slave_seed_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_SEED, SL_DEGRADED));

  c_slave_seed_wait :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_SEED, SL_WAIT_MASTER));

  c_slave_track_track :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_TRACK, SL_TRACK));

  c_slave_track_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_TRACK, SL_DEGRADED));

  c_slave_track_seed :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_TRACK, SL_SEED));

  c_slave_track_wait :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_TRACK, SL_WAIT_MASTER));

  c_slave_degraded_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_DEGRADED, SL_DEGRADED));

  c_slave_degraded_seed :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_DEGRADED, SL_SEED));

  c_slave_degraded_lost :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_DEGRADED, SL_LOST));

  c_slave_degraded_wait :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_DEGRADED, SL_WAIT_MASTER));

  c_slave_lost_lost :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_LOST, SL_LOST));

  c_slave_lost_seed :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_LOST, SL_SEED));

  c_slave_lost_wait :
  cover property (@(posedge clk) disable iff (!rst_n) slave_moves(SL_LOST, SL_WAIT_MASTER));

endmodule

bind bk_integ_tail bk_cover_integ_tail u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .master_job (state == TAIL_MASTER),
    .slave_job  (state == TAIL_SLAVE && ctx.pair),
    .master_from(master_old.state),
    .master_to  (master_step.state),
    .slave_from (slave_old.state),
    .slave_to   (slave_step.state)
);
