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
  // Each slot compares the request's generation with its own present one, so the restart notice
  // from the correlator passes no slot mux before the request bits.
  logic [SLOTS-1:0][GEN_W-1:0] generation;
  logic [SLOTS-1:0][GEN_W-1:0] present_generation;
  logic [SLOTS-1:0] request_here;
  logic [SLOTS-1:0] fresh;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      present_generation[s] = generation[s];
      for (int l = 0; l < LANES; l++) begin
        if (setback_seen[l] && 32'(setback_slot[l]) == s) begin
          present_generation[s] = setback_generation[l];
        end
      end
      if (restart_seen && 32'(restart_slot) == s) begin
        present_generation[s] = restart_generation;
      end
      request_here[s] = reacq_valid && reacq_ready && 32'(reacq.slot) == s;
      fresh[s] = present_generation[s] == reacq.generation;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
    end else begin
      generation <= present_generation;
    end
  end

  // Request and cancel bits
  logic request_accepted;
  logic [SLOTS-1:0] requested;
  logic [SLOTS-1:0] cancelled;
  logic [SLOTS-1:0] arriving;
  logic [SLOTS-1:0] leaving;
  logic take_ok;
  logic [SLOTS-1:0] pending_onehot;
  logic [SLOT_INDEX_W-1:0] pending_index;

  assign arriving = request_here & fresh;

  // The macro's write enable makes the same test for the request's slot alone, so it waits for no
  // OR over the slots
  localparam int unsigned SLOTS_PADDED = 2 ** SLOT_INDEX_W;

  logic [SLOTS_PADDED-1:0][GEN_W-1:0] generation_padded;
  logic request_in_range;
  logic request_fresh;

  assign generation_padded = (SLOTS_PADDED * GEN_W)'(generation);
  assign request_in_range  = 32'(reacq.slot) < SLOTS;

  always_comb begin
    request_fresh = generation_padded[reacq.slot[SLOT_INDEX_W-1:0]] == reacq.generation;
    for (int l = 0; l < LANES; l++) begin
      if (setback_seen[l] && setback_slot[l] == reacq.slot) begin
        request_fresh = setback_generation[l] == reacq.generation;
      end
    end
    if (restart_seen && restart_slot == reacq.slot) begin
      request_fresh = restart_generation == reacq.generation;
    end
  end

  assign request_accepted = reacq_valid && reacq_ready && request_in_range && request_fresh;
  assign leaving = take_ok ? pending_onehot : '0;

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
  // The slots after the last one served are kept as a mask, and each group of slots also keeps
  // whether any of them waits, so the search picks a group and then a slot in it. The pick is kept
  // one-hot beside its number, so the take decodes no slot number.
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (SLOTS + GROUP - 1) / GROUP;
  localparam int unsigned PADDED = GROUPS * GROUP;

  logic [PADDED-1:0] waiting;
  logic [PADDED-1:0] after_last;
  logic [GROUPS-1:0] group_waiting;
  logic [GROUPS-1:0] group_after;

  // Next bits and group flags, formed both with and without a take so the take only selects
  logic [PADDED-1:0] live;
  logic [PADDED-1:0] live_untaken;
  logic [PADDED-1:0] after_pending;
  logic [GROUPS-1:0] group_waiting_kept;
  logic [GROUPS-1:0] group_waiting_taken;
  logic [GROUPS-1:0] group_after_kept;
  logic [GROUPS-1:0] group_after_taken;

  always_comb begin
    live = PADDED'(requested & lost_map);
    live_untaken = live & ~PADDED'(pending_onehot);
    after_pending = '0;
    for (int s = 0; s < SLOTS; s++) begin
      after_pending[s] = 32'(s) > 32'(pending_slot);
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_waiting_kept[g] = |live[g*GROUP+:GROUP];
      group_waiting_taken[g] = |live_untaken[g*GROUP+:GROUP];
      group_after_kept[g] = |(live[g*GROUP+:GROUP] & after_last[g*GROUP+:GROUP]);
      group_after_taken[g] = |(live_untaken[g*GROUP+:GROUP] & after_pending[g*GROUP+:GROUP]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting       <= '0;
      after_last    <= '0;
      group_waiting <= '0;
      group_after   <= '0;
    end else if (take_ok) begin
      waiting       <= live_untaken;
      after_last    <= after_pending;
      group_waiting <= group_waiting_taken;
      group_after   <= group_after_taken;
    end else begin
      waiting       <= live;
      group_waiting <= group_waiting_kept;
      group_after   <= group_after_kept;
    end
  end

  // Lowest group, then the lowest slot in it
  logic found;
  logic found_after;
  logic [GROUPS-1:0] group_pick;
  logic [PADDED-1:0] candidates;
  logic [GROUP-1:0] picked_bits;
  logic [GROUP-1:0] bit_pick;
  logic [PADDED-1:0] found_onehot;
  logic [SLOT_W-1:0] found_slot;
  logic found_q;

  always_comb begin
    logic [GROUPS-1:0] groups;
    logic group_seen;
    logic bit_seen;
    found = |group_waiting;
    found_after = |group_after;
    groups = found_after ? group_after : group_waiting;
    candidates = found_after ? waiting & after_last : waiting;

    group_pick = '0;
    group_seen = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      group_pick[g] = groups[g] && !group_seen;
      group_seen = group_seen || groups[g];
    end

    picked_bits = '0;
    for (int g = 0; g < GROUPS; g++) begin
      picked_bits = picked_bits | (group_pick[g] ? candidates[g*GROUP+:GROUP] : '0);
    end

    bit_pick = '0;
    bit_seen = 1'b0;
    for (int i = 0; i < GROUP; i++) begin
      bit_pick[i] = picked_bits[i] && !bit_seen;
      bit_seen = bit_seen || picked_bits[i];
    end

    found_slot = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        found_onehot[g*GROUP+i] = group_pick[g] && bit_pick[i];
      end
      if (group_pick[g]) begin
        found_slot = found_slot | SLOT_W'(g * GROUP);
      end
    end
    for (int i = 0; i < GROUP; i++) begin
      if (bit_pick[i]) begin
        found_slot = found_slot | SLOT_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_slot   <= '0;
      pending_onehot <= '0;
      found_q        <= 1'b0;
    end else begin
      pending_slot   <= found_slot;
      pending_onehot <= found_onehot[SLOTS-1:0];
      found_q        <= found && !take_ok;
    end
  end

  logic [SLOTS-1:0] cancel_now;

  assign cancel_now = cancelled | touch_commit | touch_restart;
  assign pending_index = pending_slot[SLOT_INDEX_W-1:0];
  assign pending = found_q && |(pending_onehot & requested & lost_map);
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
      taken_cancel <= |(pending_onehot & cancel_now);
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

  // The write enable and the request bits take the same request
  property p_accept_matches_bits;
    @(posedge clk) disable iff (!rst_n) request_accepted == |arriving;
  endproperty
  a_accept_matches_bits :
  assert property (p_accept_matches_bits);

  property p_reacq_held;
    @(posedge clk) disable iff (!rst_n) reacq_valid && !reacq_ready |=> reacq_valid && $stable(
        reacq
    );
  endproperty
  a_reacq_held :
  assert property (p_reacq_held);
`endif

endmodule
