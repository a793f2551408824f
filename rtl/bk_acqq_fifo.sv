// Software job FIFO with a handoff cancel flag per entry
module bk_acqq_fifo
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type commit_t = bk_commit_t,
    localparam int unsigned DEPTH = CFG.job_depth,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic     push_valid,
    output logic     push_ready,
    input  acq_job_t push_job,

    input  logic     pop,
    output logic     head_valid,
    output acq_job_t head_job,
    output logic     head_cancel,

    input logic                 commit_taken,
    // Only the slot fields of a commit matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t              commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 restart_seen,
    input logic    [SLOT_W-1:0] restart_slot,
    input logic                 restart_pair,

    output logic [LEVEL_W-1:0] level,
    output logic               full
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  if (DEPTH != 2 ** INDEX_W) begin : g_bad_depth
    $error("bk_acqq_fifo needs a power-of-two depth, got %0d", DEPTH);
  end

  logic alive;
  acq_job_t jobs[DEPTH];
  logic [DEPTH-1:0] cancel;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic push;
  logic [DEPTH-1:0] touched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // The level never passes the depth, so its top bit alone says full
  assign full = level[LEVEL_W-1];
  assign push_ready = alive && !full;
  assign push = push_valid && push_ready;
  assign head_valid = level != '0;
  assign head_job = jobs[read_index];

  // A commit to the target or its pair slot, or a restart written to it
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      touched[e] = jobs[e].target_valid && ((commit_taken && (jobs[e].target_slot == commit.slot ||
          (commit.pair && jobs[e].target_slot == commit.slot + 1'b1))) ||
          (restart_seen && (jobs[e].target_slot == restart_slot ||
          (restart_pair && jobs[e].target_slot == restart_slot + 1'b1))));
    end
  end

  assign head_cancel = cancel[read_index] || touched[read_index];

  always_ff @(posedge clk) begin
    if (push) begin
      jobs[write_index] <= push_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel      <= '0;
      write_index <= '0;
      read_index  <= '0;
      level       <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (push && write_index == INDEX_W'(e)) begin
          cancel[e] <= 1'b0;
        end else if (touched[e]) begin
          cancel[e] <= 1'b1;
        end
      end
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push_valid && full |-> !push_ready;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_pop_nonempty;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty
  a_pop_nonempty :
  assert property (p_pop_nonempty);

  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH;
  endproperty
  a_level_bound :
  assert property (p_level_bound);

  property p_push_held;
    @(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid && $stable(
        push_job
    );
  endproperty
  a_push_held :
  assert property (p_push_held);
`endif

endmodule
