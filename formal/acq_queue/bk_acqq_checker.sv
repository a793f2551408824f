// Simulation form of the job queue proof, bound into bk_acqq
module bk_acqq_checker
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type commit_t = bk_commit_t,
    parameter type restart_t = bk_restart_t,
    parameter type reacq_t = bk_reacq_t,
    parameter type record_t = bk_record_t,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_valid,
    input logic                  job_ready,
    input acq_job_t              job,
    input logic     [       3:0] job_queue_level,
    input logic                  reacq_valid,
    input logic                  reacq_ready,
    input reacq_t                reacq,
    input logic                  commit_taken,
    input commit_t               commit,
    input logic                  restart_written_valid,
    input logic     [SLOT_W-1:0] restart_written_slot,
    input logic                  restart_written_pair,
    input logic     [ GEN_W-1:0] restart_written_generation,
    input logic                  restart_valid,
    input logic                  restart_ready,
    input restart_t              restart,
    input logic                  record_valid,
    input logic                  record_ready,
    input record_t               record,
    input logic                  software_start,
    input acq_job_t              software_head,
    input logic                  reacq_start,
    input logic     [SLOT_W-1:0] reacq_start_slot,
    input logic                  request_pending
);

  localparam int unsigned DEPTH = CFG.job_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = INDEX_W + 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  logic push;
  logic request;
  logic handoff;
  logic record_taken;
  logic any_start;
  logic released;
  logic live;

  assign push = job_valid && job_ready;
  assign request = reacq_valid && reacq_ready;
  assign handoff = restart_valid && restart_ready;
  assign record_taken = record_valid && record_ready;
  assign any_start = software_start || reacq_start;

  function automatic logic restarts(input logic [SLOT_W-1:0] slot);
    return restart_written_valid && (restart_written_slot == slot ||
        (restart_written_pair && restart_written_slot + 1'b1 == slot));
  endfunction

  function automatic logic touches(input logic [SLOT_W-1:0] slot);
    return (commit_taken && (commit.slot == slot || (commit.pair && commit.slot + 1'b1 == slot))) ||
        restarts(slot);
  endfunction

  // Software jobs in push order, each with its cancel bit
  acq_job_t queued[DEPTH];
  logic [DEPTH-1:0] queued_touched;
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [LEVEL_W-1:0] occupancy;

  // The unit leaves reset one edge after rst_n rises, through its reset stage, and takes jobs from
  // the edge after that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
      live <= 1'b0;
      head <= '0;
      tail <= '0;
      occupancy <= '0;
      queued_touched <= '0;
    end else begin
      released <= 1'b1;
      live <= released;
      occupancy <= occupancy + LEVEL_W'(push) - LEVEL_W'(software_start);
      for (int e = 0; e < DEPTH; e++) begin
        if (queued[e].target_valid && touches(queued[e].target_slot)) begin
          queued_touched[e] <= 1'b1;
        end
      end
      if (push) begin
        tail <= tail + 1'b1;
        queued_touched[tail] <= 1'b0;
      end
      if (software_start) begin
        head <= head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queued[tail] <= job;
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
      generation[restart_written_slot[SLOT_INDEX_W-1:0]] <= restart_written_generation;
    end
  end

  always_comb begin
    present_generation = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(reacq.slot) == s) begin
        present_generation = generation[s];
      end
    end
    if (restart_written_valid && restart_written_slot == reacq.slot) begin
      present_generation = restart_written_generation;
    end
  end

  assign request_current = reacq.generation == present_generation;

  // Reacquisition requests, one bit per slot. A request whose generation is not the slot's present
  // one is dropped.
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

  // The running job
  logic running;
  logic running_target_valid;
  logic [SLOT_W-1:0] running_target;
  logic running_touched;
  logic running_handed;
  logic last_reacq;
  logic [31:0] jobs_started;
  logic [31:0] records;
  logic [31:0] handoffs;
  logic [31:0] cancels_seen;
  logic [31:0] alternations;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      running_target_valid <= 1'b0;
      running_target <= '0;
      running_touched <= 1'b0;
      running_handed <= 1'b0;
      last_reacq <= 1'b0;
      jobs_started <= '0;
      records <= '0;
      handoffs <= '0;
      cancels_seen <= '0;
      alternations <= '0;
    end else begin
      jobs_started <= jobs_started + 32'(any_start);
      records <= records + 32'(record_taken);
      handoffs <= handoffs + 32'(handoff);
      cancels_seen <= cancels_seen + 32'(record_taken && record.word0[55]);
      alternations <= alternations + 32'(any_start && occupancy != '0 && request_pending);
      if (any_start) begin
        running <= 1'b1;
        running_handed <= 1'b0;
        last_reacq <= reacq_start;
        if (reacq_start) begin
          running_target_valid <= 1'b1;
          running_target <= reacq_start_slot;
          running_touched <= owed_touched[reacq_start_slot[SLOT_INDEX_W-1:0]] || touches(
              reacq_start_slot
          );
        end else begin
          running_target_valid <= software_head.target_valid;
          running_target <= software_head.target_slot;
          running_touched <= software_head.target_valid && (queued_touched[head] || touches(
              software_head.target_slot
          ));
        end
      end else if (record_taken) begin
        running <= 1'b0;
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

  // Software jobs start once each, in push order, with their contents
  a_software_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      software_start |-> occupancy != '0 && software_head == queued[head]);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_queue_level) == 32'(occupancy));

  a_push_while_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_ready == (live && occupancy != LEVEL_W'(DEPTH)));

  // A reacquisition job starts only for a slot that asked
  a_reacq_only_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_start |-> 32'(reacq_start_slot) < SLOTS && owed[reacq_start_slot[SLOT_INDEX_W-1:0]]);

  // One job at a time, each with one record
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) any_start |-> !running);

  a_record_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_started == records + 32'(running));

  // When both kinds wait, the kind that did not run last goes
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_start && occupancy != '0 && request_pending |-> reacq_start == !last_reacq);

  // A cancelled handoff never reaches a lane, and the record says which jobs were cancelled
  a_no_cancelled_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && restart_valid |-> !running_touched);

  a_handoff_to_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && restart_valid |-> running_target_valid && restart.slot == running_target);

  a_cancel_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && record_valid |-> record.word0[55] == (running_target_valid && running_touched));

  a_not_handed_and_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> !(record.word0[54] && record.word0[55]));

  a_handoff_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && record_valid && record.word0[54] |-> running_target_valid && !running_touched);

endmodule
