// Chain head: takes a dump, reads the slot's status, picks the loop modes and offers the job to bk_loop
//
// One job is prepared while the one before it waits for bk_loop's 16-cycle grid. Preparing means two
// status reads (the slot and, for a pair, its slave), which may wait behind the tail's reads. When
// bk_loop takes the job its context is pushed into the lock detector in the next cycle.
module bk_integ_head
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter type dump_t = bk_dump_t,
    parameter type ctx_t  = bk_ctx_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  dump_valid,
    output logic  dump_ready,
    input  dump_t dump,

    output logic          [SLOT_W-1:0] lookup_slot,
    input  bk_chain_cfg_t              lookup_cfg,
    input  logic                       lookup_master_parity,
    input  logic                       lookup_slave_parity,
    input  logic                       lookup_band_slip,
    output logic                       flags_take,

    output logic                          read_req,
    output logic             [SLOT_W-1:0] read_slot,
    input  logic                          read_grant,
    input  logic                          rsp_valid,
    input  bk_reader_e                    rsp_reader,
    input  bk_status_entry_t              rsp_live,
    input  logic                          rsp_live_ok,
    input  logic                          rsp_live_bad,

    output logic                           loop_job_valid,
    input  logic                           loop_job_ready,
    output dump_t                          loop_job_dump,
    output bk_loop_mode_e                  loop_job_mode,
    output bk_loop_mode_e                  loop_job_rel_mode,
    output logic          [COEF_SET_W-1:0] loop_job_pull_in_set,
    output logic          [COEF_SET_W-1:0] loop_job_track_set,

    output logic ctx_valid,
    output ctx_t ctx
);

  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_READ_MASTER,
    PREP_READ_SLAVE,
    PREP_WAIT,
    PREP_DONE
  } prep_e;

  prep_e prep_state;
  dump_t prep_dump;
  bk_chain_cfg_t prep_cfg;
  logic prep_pair;
  logic prep_master_parity;
  logic prep_slave_parity;
  logic prep_band_slip;
  logic [1:0] responses;
  // Only these fields of the entries decide the head's choices
  typedef struct packed {
    bk_role_e role;
    logic [2:0] state;
    logic [GEN_W-1:0] generation;
    logic seed_due;
    logic seed_skip;
  } head_view_t;

  head_view_t master_entry;
  logic master_known;
  logic master_bad;
  head_view_t slave_entry;
  logic slave_known;
  logic slave_bad;
  head_view_t response_view;

  assign response_view = '{
          role: rsp_live.role,
          state: rsp_live.state,
          generation: rsp_live.generation,
          seed_due: rsp_live.seed_due,
          seed_skip: rsp_live.seed_skip
      };
  logic take;
  logic prep_busy;
  logic offer_free;
  logic move;

  ctx_t next_ctx;
  bk_loop_mode_e next_mode;
  bk_loop_mode_e next_rel_mode;

  assign dump_ready = rst_n && !prep_busy;
  assign take = dump_valid && dump_ready;
  assign lookup_slot = dump.slot;
  assign flags_take = take;

  assign read_req = prep_state == PREP_READ_MASTER || prep_state == PREP_READ_SLAVE;
  assign read_slot = prep_state == PREP_READ_SLAVE ? prep_dump.slot + SLOT_W'(1) : prep_dump.slot;

  // A taken job stays in the offer registers for one more cycle, because they also drive the
  // context pushed into bk_lock in that cycle. bk_loop takes at most one job in 16 cycles.
  assign offer_free = !loop_job_valid;
  assign move = prep_state == PREP_DONE && offer_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state         <= PREP_IDLE;
      prep_busy          <= 1'b0;
      prep_dump          <= '0;
      prep_cfg           <= '0;
      prep_pair          <= 1'b0;
      prep_master_parity <= 1'b0;
      prep_slave_parity  <= 1'b0;
      prep_band_slip     <= 1'b0;
      responses          <= '0;
      master_entry       <= '0;
      master_known       <= 1'b0;
      master_bad         <= 1'b0;
      slave_entry        <= '0;
      slave_known        <= 1'b0;
      slave_bad          <= 1'b0;
    end else begin
      if (rsp_valid && rsp_reader == READER_HEAD) begin
        responses <= responses + 2'd1;
        if (responses == '0) begin
          master_entry <= response_view;
          master_known <= rsp_live_ok;
          master_bad   <= rsp_live_bad;
        end else begin
          slave_entry <= response_view;
          slave_known <= rsp_live_ok;
          slave_bad   <= rsp_live_bad;
        end
      end
      // The dump is loaded in every idle cycle, so the wide load does not wait for the valid. A
      // flop of its own says that the head is out of idle, and drives that load and the ready.
      if (!prep_busy) begin
        prep_dump          <= dump;
        prep_cfg           <= lookup_cfg;
        prep_pair          <= dump.role == ROLE_MASTER;
        prep_master_parity <= lookup_master_parity;
        prep_slave_parity  <= dump.role == ROLE_MASTER && lookup_slave_parity;
        prep_band_slip     <= dump.role == ROLE_MASTER && lookup_band_slip;
        responses          <= '0;
        slave_entry        <= '0;
        slave_known        <= 1'b0;
        slave_bad          <= 1'b0;
      end
      prep_busy <= !((prep_state == PREP_IDLE && !take) || move);
      case (prep_state)
        PREP_IDLE: begin
          if (take) begin
            prep_state <= PREP_READ_MASTER;
          end
        end
        PREP_READ_MASTER: begin
          if (read_grant) begin
            prep_state <= prep_pair ? PREP_READ_SLAVE : PREP_WAIT;
          end
        end
        PREP_READ_SLAVE: begin
          if (read_grant) begin
            prep_state <= PREP_WAIT;
          end
        end
        PREP_WAIT: begin
          if (responses == (prep_pair ? 2'd2 : 2'd1)) begin
            prep_state <= PREP_DONE;
          end
        end
        PREP_DONE: begin
          if (move) begin
            prep_state <= PREP_IDLE;
          end
        end
        default: prep_state <= PREP_IDLE;
      endcase
    end
  end

  // Restarts, states at the head and loop modes
  always_comb begin
    logic master_restart;
    logic slave_restart;
    logic [2:0] master_state;
    logic [2:0] slave_state;

    master_restart = prep_dump.restarted || !master_known || master_entry.role == ROLE_SLAVE ||
        master_entry.generation != prep_dump.generation;
    slave_restart = prep_pair && (master_restart || prep_dump.slave_restarted || !slave_known ||
        slave_entry.role != ROLE_SLAVE || slave_entry.generation != prep_dump.generation);
    master_state = master_restart ? CH_PULL_IN : master_entry.state;
    slave_state = slave_restart || !prep_pair ? SL_WAIT_MASTER : slave_entry.state;

    case (master_state)
      CH_TRACK: next_mode = LOOP_TRACK;
      CH_DEGRADED, CH_LOST: next_mode = LOOP_COAST;
      default: next_mode = LOOP_PULL_IN;
    endcase

    if (!prep_pair || slave_restart) begin
      next_rel_mode = LOOP_COAST;
    end else begin
      case (slave_state)
        SL_SEED:  next_rel_mode = slave_entry.seed_due ? LOOP_SEED : LOOP_TRACK;
        SL_TRACK: next_rel_mode = LOOP_TRACK;
        default:  next_rel_mode = LOOP_COAST;
      endcase
    end

    next_ctx = '0;
    next_ctx.slot = prep_dump.slot;
    next_ctx.pair = prep_pair;
    next_ctx.generation = prep_dump.generation;
    next_ctx.index = prep_dump.index;
    next_ctx.periods = prep_dump.periods;
    next_ctx.samples = prep_dump.samples;
    next_ctx.degraded = prep_dump.degraded;
    next_ctx.prompt_i = prep_dump.prompt_i;
    next_ctx.sec_count = prep_dump.sec_count;
    next_ctx.carr_freq = prep_dump.carr_freq;
    next_ctx.code_rate = prep_dump.code_rate;
    next_ctx.cfg_periods = prep_cfg.periods == '0 ? PERIODS_W'(1) : prep_cfg.periods;
    next_ctx.sec_enable = prep_cfg.sec_enable;
    next_ctx.sec_index = prep_cfg.sec_index;
    next_ctx.mode = next_mode;
    next_ctx.rel_mode = next_rel_mode;
    next_ctx.master_restart = master_restart;
    next_ctx.slave_restart = slave_restart;
    next_ctx.master_state = master_state;
    next_ctx.slave_state = slave_state;
    next_ctx.master_parity = prep_master_parity;
    next_ctx.slave_parity = prep_slave_parity;
    next_ctx.band_slip = prep_band_slip;
    next_ctx.slave_pli_hold = prep_pair && (slave_state == SL_WAIT_MASTER ||
        (slave_state == SL_SEED && (slave_entry.seed_due || slave_entry.seed_skip)));
    next_ctx.master_entry_bad = master_bad;
    next_ctx.slave_entry_bad = prep_pair && slave_bad;
  end

  // Job offered to bk_loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_job_valid       <= 1'b0;
      loop_job_dump        <= '0;
      loop_job_mode        <= LOOP_PULL_IN;
      loop_job_rel_mode    <= LOOP_COAST;
      loop_job_pull_in_set <= '0;
      loop_job_track_set   <= '0;
      ctx                  <= '0;
    end else if (move) begin
      loop_job_valid       <= 1'b1;
      loop_job_dump        <= prep_dump;
      loop_job_mode        <= next_mode;
      loop_job_rel_mode    <= next_rel_mode;
      loop_job_pull_in_set <= prep_cfg.pull_in_set;
      loop_job_track_set   <= prep_cfg.track_set;
      ctx                  <= next_ctx;
    end else if (loop_job_ready) begin
      loop_job_valid <= 1'b0;
    end
  end

  // Context push, one cycle after bk_loop takes the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
    end else begin
      ctx_valid <= loop_job_valid && loop_job_ready;
    end
  end

  // Status fields the head does not use
  logic unused_fields;
  assign unused_fields = ^{rsp_live, master_entry.seed_due, master_entry.seed_skip};

`ifndef SYNTHESIS
  property p_job_held;
    @(posedge clk) disable iff (!rst_n) loop_job_valid && !loop_job_ready |=> loop_job_valid &&
        $stable(
        loop_job_dump
    ) && $stable(
        ctx
    );
  endproperty
  a_job_held :
  assert property (p_job_held);

  property p_dump_role;
    @(posedge clk) disable iff (!rst_n) take |-> dump.role == ROLE_SINGLE || dump.role == ROLE_MASTER;
  endproperty
  a_dump_role :
  assert property (p_dump_role);

  // Only a pair dump has a slave part to mark
  property p_slave_mark_paired;
    @(posedge clk) disable iff (!rst_n) take && dump.role != ROLE_MASTER |-> !dump.slave_restarted;
  endproperty
  a_slave_mark_paired :
  assert property (p_slave_mark_paired);

  property p_ctx_follows_take;
    @(posedge clk) disable iff (!rst_n) loop_job_valid && loop_job_ready |=> ctx_valid &&
        !loop_job_valid && $stable(
        ctx
    );
  endproperty
  a_ctx_follows_take :
  assert property (p_ctx_follows_take);

  property p_busy_copy;
    @(posedge clk) disable iff (!rst_n) prep_busy == (prep_state != PREP_IDLE);
  endproperty
  a_busy_copy :
  assert property (p_busy_copy);

  property p_responses_bounded;
    @(posedge clk) disable iff (!rst_n) responses <= 2'd2;
  endproperty
  a_responses_bounded :
  assert property (p_responses_bounded);
`endif

endmodule
