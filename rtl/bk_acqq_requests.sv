// Reacquisition requests: one bit per slot, the slot configs they need, and the next slot to serve
//
// A request sets its slot's bit and stores its carrier and code words. A copy of each slot's code
// and stream settings is written from every commit, so a job can be built without asking the
// correlator. The next slot is the first pending one after the last served, found from registered
// bits one cycle later, so the queue checks the bit again in the cycle it takes the slot. A request
// whose generation is no longer the slot's is dropped, because a restart written after the
// integrity tail read the generation has already answered the loss. A generation set back by the
// correlator moves the copy and nothing else.
module bk_acqq_requests
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type commit_t = bk_commit_t,
    parameter type reacq_t = bk_reacq_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS = LANES * CFG.slots_per_lane,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input  logic               reacq_valid,
    output logic               reacq_ready,
    input  reacq_t             reacq,
    input  logic   [SLOTS-1:0] lost_map,

    input logic                             commit_taken,
    // Only the slot fields and the first config's code and stream settings are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t                          commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             restart_seen,
    input logic    [SLOT_W-1:0]             restart_slot,
    input logic                             restart_pair,
    input logic    [ GEN_W-1:0]             restart_generation,
    input logic    [ LANES-1:0]             setback_seen,
    input logic    [ LANES-1:0][SLOT_W-1:0] setback_slot,
    input logic    [ LANES-1:0][ GEN_W-1:0] setback_generation,

    output logic              pending,
    output logic [SLOT_W-1:0] pending_slot,
    input  logic              take,

    output logic                           taken_cancel,
    output logic         [CARR_FREQ_W-1:0] taken_carr_freq,
    output logic         [CODE_RATE_W-1:0] taken_code_rate,
    output bk_slot_cfg_t                   taken_config
);

  localparam int unsigned REQUEST_W = CARR_FREQ_W + CODE_RATE_W;

  // Fields of a slot config kept for reacquisition
  typedef struct packed {
    logic antenna;
    logic band;
    bk_code_src_e code_src;
    logic [TAP_INDEX_W-1:0] code_index;
    logic [CHIP_W-1:0] code_length;
    logic [LFSR_W-1:0] lfsr1_init;
    logic [LFSR_W-1:0] lfsr2_init;
  } kept_t;

  localparam int unsigned KEPT_W = $bits(kept_t);

  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign reacq_ready = alive;

  // Commits and restarts seen this cycle
  logic [SLOTS-1:0] touch_commit;
  logic [SLOTS-1:0] touch_restart;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      touch_commit[s] = commit_taken &&
          (32'(commit.slot) == s || (commit.pair && 32'(commit.slot) + 1 == s));
      touch_restart[s] = restart_seen &&
          (32'(restart_slot) == s || (restart_pair && 32'(restart_slot) + 1 == s));
    end
  end

  // Generation of every slot as the correlator has it, with the step of this cycle
  logic [SLOTS-1:0][GEN_W-1:0] generation;
  logic [GEN_W-1:0] present_generation;
  logic request_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int l = 0; l < LANES; l++) begin
          if (setback_seen[l] && 32'(setback_slot[l]) == s) begin
            generation[s] <= setback_generation[l];
          end
        end
        if (restart_seen && 32'(restart_slot) == s) begin
          generation[s] <= restart_generation;
        end
      end
    end
  end

  always_comb begin
    present_generation = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(reacq.slot) == s) begin
        present_generation = generation[s];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (setback_seen[l] && setback_slot[l] == reacq.slot) begin
        present_generation = setback_generation[l];
      end
    end
    if (restart_seen && restart_slot == reacq.slot) begin
      present_generation = restart_generation;
    end
  end

  assign request_stale = reacq.generation != present_generation;

  // Request and cancel bits
  logic request_accepted;
  logic [SLOTS-1:0] requested;
  logic [SLOTS-1:0] cancelled;
  logic [SLOTS-1:0] arriving;
  logic [SLOTS-1:0] leaving;
  logic take_ok;
  logic [SLOT_INDEX_W-1:0] pending_index;

  assign request_accepted = reacq_valid && reacq_ready && 32'(reacq.slot) < SLOTS && !request_stale;

  always_comb begin
    arriving = '0;
    leaving  = '0;
    if (request_accepted) begin
      arriving[reacq.slot[SLOT_INDEX_W-1:0]] = 1'b1;
    end
    if (take_ok) begin
      leaving[pending_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested <= '0;
      cancelled <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (arriving[s]) begin
          requested[s] <= 1'b1;
          cancelled[s] <= 1'b0;
        end else begin
          if (touch_restart[s] || leaving[s]) begin
            requested[s] <= 1'b0;
          end
          if (touch_commit[s] || touch_restart[s]) begin
            cancelled[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Next slot to serve, first pending after the last served
  // The slots after the last one served are kept as a mask, so the search compares no slot numbers
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] after_last;
  logic found;
  logic [SLOT_W-1:0] found_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting    <= '0;
      after_last <= '0;
    end else begin
      waiting <= requested & lost_map & ~leaving;
      if (take_ok) begin
        for (int s = 0; s < SLOTS; s++) begin
          after_last[s] <= 32'(s) > 32'(pending_slot);
        end
      end
    end
  end

  always_comb begin
    logic found_after;
    logic [SLOT_W-1:0] slot_after;
    logic found_any;
    logic [SLOT_W-1:0] slot_any;
    found_after = 1'b0;
    slot_after  = '0;
    found_any   = 1'b0;
    slot_any    = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (waiting[s]) begin
        found_any = 1'b1;
        slot_any  = SLOT_W'(s);
        if (after_last[s]) begin
          found_after = 1'b1;
          slot_after  = SLOT_W'(s);
        end
      end
    end
    found = found_any;
    found_slot = found_after ? slot_after : slot_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_slot <= '0;
    end else begin
      pending_slot <= found_slot;
    end
  end

  logic found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
    end else begin
      found_q <= found && !take_ok;
    end
  end

  // Per-slot bits padded to a power of two, so the slot index never reads past the end
  localparam int unsigned PADDED = 2 ** SLOT_INDEX_W;

  logic [PADDED-1:0] requested_padded;
  logic [PADDED-1:0] lost_padded;
  logic [PADDED-1:0] cancel_padded;
  logic [ SLOTS-1:0] cancel_now;

  assign requested_padded = PADDED'(requested);
  assign lost_padded = PADDED'(lost_map);
  assign cancel_now = cancelled | touch_commit | touch_restart;
  assign cancel_padded = PADDED'(cancel_now);
  assign pending_index = pending_slot[SLOT_INDEX_W-1:0];
  assign pending = found_q && requested_padded[pending_index] && lost_padded[pending_index];
  assign take_ok = take && pending;

  // Request words and slot configs
  kept_t commit_kept;
  kept_t read_kept;
  logic [REQUEST_W-1:0] read_request;

  assign commit_kept = '{
          antenna: commit.first.antenna,
          band: commit.first.band,
          code_src: commit.first.code_src,
          code_index: commit.first.code_index,
          code_length: commit.first.code_length,
          lfsr1_init: commit.first.lfsr1_init,
          lfsr2_init: commit.first.lfsr2_init
      };

  bk_ram_1r1w #(
      .WIDTH(REQUEST_W),
      .DEPTH(SLOTS)
  ) u_request_words (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (take_ok),
      .raddr(pending_index),
      .rdata(read_request),
      .we   (request_accepted),
      .waddr(reacq.slot[SLOT_INDEX_W-1:0]),
      .wdata({reacq.carr_freq, reacq.code_rate})
  );

  bk_ram_1r1w #(
      .WIDTH(KEPT_W),
      .DEPTH(SLOTS)
  ) u_configs (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (take_ok),
      .raddr(pending_index),
      .rdata(read_kept),
      .we   (commit_taken && 32'(commit.slot) < SLOTS),
      .waddr(commit.slot[SLOT_INDEX_W-1:0]),
      .wdata(commit_kept)
  );

  // The cancel bit of the slot taken, with anything seen in the cycle of the take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_cancel <= 1'b0;
    end else if (take_ok) begin
      taken_cancel <= cancel_padded[pending_index];
    end
  end

  assign {taken_carr_freq, taken_code_rate} = read_request;

  always_comb begin
    taken_config             = '0;
    taken_config.antenna     = read_kept.antenna;
    taken_config.band        = read_kept.band;
    taken_config.code_src    = read_kept.code_src;
    taken_config.code_index  = read_kept.code_index;
    taken_config.code_length = read_kept.code_length;
    taken_config.lfsr1_init  = read_kept.lfsr1_init;
    taken_config.lfsr2_init  = read_kept.lfsr2_init;
  end

`ifndef SYNTHESIS
  property p_take_pending;
    @(posedge clk) disable iff (!rst_n) take |-> pending;
  endproperty
  a_take_pending :
  assert property (p_take_pending);

  property p_request_slot;
    @(posedge clk) disable iff (!rst_n) reacq_valid |-> 32'(reacq.slot) < SLOTS;
  endproperty
  a_request_slot :
  assert property (p_request_slot);

  property p_restart_slot;
    @(posedge clk) disable iff (!rst_n) restart_seen |-> 32'(restart_slot) < SLOTS;
  endproperty
  a_restart_slot :
  assert property (p_restart_slot);

  for (genvar l = 0; l < LANES; l++) begin : g_setback
    property p_setback_slot;
      @(posedge clk) disable iff (!rst_n) setback_seen[l] |-> 32'(setback_slot[l]) < SLOTS &&
          !(restart_seen && restart_slot == setback_slot[l]);
    endproperty
    a_setback_slot :
    assert property (p_setback_slot);
  end

  property p_reacq_held;
    @(posedge clk) disable iff (!rst_n) reacq_valid && !reacq_ready |=> reacq_valid && $stable(
        reacq
    );
  endproperty
  a_reacq_held :
  assert property (p_reacq_held);
`endif

endmodule
