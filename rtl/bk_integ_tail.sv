// Chain tail: channel state machines, verdict, status write, events and reacquisition requests
//
// A job takes eight cycles on a fixed schedule: two status reads, the long index compares, the master
// step, the slave step (which needs the master's new state), and then the writes, the loop write-back,
// the update and the events. The tail has the first claim on the status read port, so the schedule
// never slips. A lock result is taken whenever the tail is idle, and the job waits in its register
// until the event list, the writer and the reacquisition request have room for everything it may
// produce.
module bk_integ_tail
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter type result_t = bk_lock_result_t,
    parameter type update_t = bk_update_t,
    parameter type event_t  = bk_event_t,
    parameter type reacq_t  = bk_reacq_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    lock_valid,
    output logic    lock_ready,
    input  result_t lock_result,

    input bk_limits_t                      limits,
    input logic       [              31:0] reacq_delay,
    input logic                            epoch_valid,
    input logic       [SAMPLE_INDEX_W-1:0] epoch_sample,
    input logic                            epoch_previous_valid,
    input logic       [SAMPLE_INDEX_W-1:0] epoch_previous,

    output logic                                   read_req,
    output logic             [         SLOT_W-1:0] read_slot,
    input  logic                                   rsp_valid,
    input  bk_reader_e                             rsp_reader,
    input  bk_status_entry_t                       rsp_live,
    input  logic                                   rsp_live_ok,
    input  logic             [STATUS_PARITY_W-1:0] rsp_live_parity,

    output logic                                   write_valid,
    output logic             [         SLOT_W-1:0] write_slot,
    output bk_status_entry_t                       write_entry,
    output logic             [STATUS_PARITY_W-1:0] write_parity,
    output logic                                   write_copy,
    output bk_status_entry_t                       write_copy_entry,
    output logic             [STATUS_PARITY_W-1:0] write_copy_parity,
    output logic                                   write_copy_known,

    output logic              generation_lookup,
    output logic              lookup_next,
    output logic [SLOT_W-1:0] generation_slot,
    input  logic [ GEN_W-1:0] current_generation,

    output logic              loop_wb_valid,
    output logic [SLOT_W-1:0] loop_wb_slot,
    output logic              loop_wb_accept,

    output logic    update_valid,
    output update_t update,
    input  logic    update_room,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_out,

    output logic   reacq_valid,
    input  logic   reacq_ready,
    output reacq_t reacq,

    output logic              lost_valid,
    output logic [SLOT_W-1:0] lost_slot,
    output logic              lost_value,

    output logic [31:0] slip_count,
    output logic [ 1:0] parity_added
);

  typedef enum logic [3:0] {
    TAIL_IDLE,
    TAIL_HOLD,
    TAIL_READ_MASTER,
    TAIL_READ_SLAVE,
    TAIL_COMPARE,
    TAIL_MASTER,
    TAIL_SLAVE,
    TAIL_WRITE_MASTER,
    TAIL_WRITE_SLAVE
  } tail_e;

  typedef struct packed {
    logic [2:0] state;
    logic event_due;
    logic [3:0] reason;
    logic [7:0] good;
    logic [7:0] bad;
    logic [15:0] dwell;
    logic seed_due;
    logic seed_skip;
    logic slip;
    logic [1:0] slip_cause;
  } step_t;

  localparam logic [3:0] REASON_NONE = 4'd0;
  localparam logic [3:0] REASON_RESTART = 4'd2;
  localparam logic [3:0] REASON_LOSS = 4'd3;
  localparam logic [3:0] REASON_INNOVATION = 4'd4;
  localparam logic [3:0] REASON_POWER = 4'd5;
  localparam logic [3:0] REASON_MASTER_LOST = 4'd6;
  localparam logic [3:0] REASON_PARITY = 4'd7;
  localparam logic [3:0] REASON_LOCK_TEST = 4'd9;
  localparam logic [1:0] CAUSE_INNOVATION = 2'd0;
  localparam logic [1:0] CAUSE_LOCK_DROP = 2'd1;
  localparam logic [1:0] CAUSE_BAND = 2'd2;
  localparam logic [1:0] CAUSE_RESEED = 2'd3;

  tail_e state;
  result_t job;
  bk_ctx_t ctx;
  bk_status_entry_t master_old;
  logic master_known;
  logic [STATUS_PARITY_W-1:0] master_old_parity;
  bk_status_entry_t slave_old;
  logic slave_known;
  logic [STATUS_PARITY_W-1:0] slave_old_parity;
  logic after_epoch;
  logic master_stamp_before;
  logic slave_stamp_before;
  logic [16:0] elapsed_low;
  logic [16:0] elapsed_middle;
  logic [16:0] elapsed_middle_borrowed;
  logic [15:0] elapsed_high;
  logic [15:0] elapsed_high_borrowed;
  logic [31:0] reacq_delay_held;
  logic [3:0] reacq_parts;
  logic reacq_due;
  logic restart_written;
  logic [GEN_W-1:0] read_generation;
  step_t master_step;
  step_t slave_step;
  logic accepted;
  logic innovation;
  logic relock;
  bk_status_entry_t master_new;
  bk_status_entry_t slave_new;
  logic master_copy;
  logic slave_copy;
  logic [1:0] slips;
  logic [31:0] slave_count_one;
  logic [31:0] slave_count_two;
  logic reacq_request;
  logic master_tracking;
  logic master_lost;
  step_t master_done;
  logic accepted_done;
  step_t slave_done;

  logic [EVENTS_PER_JOB-1:0] events_pending;
  event_t [EVENTS_PER_JOB-1:0] events;
  logic take;
  logic start_free;
  logic idle_next;

  assign ctx = job.ctx;
  assign take = lock_valid && lock_ready;

  // The job starts only while its reacquisition request can be held, so the tail never waits
  // after its reads. The start condition stays off the ready, which is a register.
  assign start_free = events_pending == '0 && update_room && (!reacq_valid || reacq_ready);
  assign idle_next = (state == TAIL_IDLE && !take) || state == TAIL_WRITE_SLAVE ||
      (state == TAIL_WRITE_MASTER && !ctx.pair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_ready <= 1'b0;
    end else begin
      lock_ready <= idle_next;
    end
  end

  assign generation_lookup = state == TAIL_COMPARE;
  assign lookup_next = state == TAIL_READ_SLAVE;
  assign generation_slot = ctx.slot;
  assign read_req = state == TAIL_READ_MASTER || (state == TAIL_READ_SLAVE && ctx.pair);
  assign read_slot = state == TAIL_READ_SLAVE ? ctx.slot + SLOT_W'(1) : ctx.slot;

  function automatic logic [7:0] bump(input logic [7:0] count);
    return count == 8'hFF ? count : count + 8'd1;
  endfunction

  function automatic logic [16:0] magnitude16(input logic signed [15:0] value);
    return value < 0 ? -{value[15], value} : {value[15], value};
  endfunction

  // Master or single
  always_comb begin
    step_t s;
    logic good;
    logic [2:0] old_state;
    logic [16:0] dwell_next;
    old_state = master_old.state;
    s = '0;
    s.state = old_state;
    s.good = master_old.good;
    s.bad = master_old.bad;
    s.dwell = master_old.dwell;
    s.reason = REASON_NONE;
    // power_ok passes noise while the power test waits or its means have learnt noise, so the
    // phase lock must hold too
    good = !ctx.degraded && job.master.power_ok && job.master.phase_lock;
    dwell_next = {1'b0, master_old.dwell} + 17'd1;
    if (ctx.master_restart) begin
      s.state = CH_PULL_IN;
      s.reason = REASON_RESTART;
      s.event_due = 1'b1;
    end else if (ctx.master_parity) begin
      if (old_state != CH_LOST) begin
        s.state  = CH_LOST;
        s.reason = REASON_PARITY;
      end
    end else begin
      case (old_state)
        CH_PULL_IN: begin
          if (job.master.phase_lock && job.freq_lock &&
              (ctx.cfg_periods == PERIODS_W'(1) || job.sync)) begin
            s.state  = CH_TRACK;
            s.reason = REASON_LOCK_TEST;
          end else if (limits.pull_in_dumps != '0 && dwell_next >= {1'b0, limits.pull_in_dumps}) begin
            s.state  = CH_LOST;
            s.reason = REASON_LOSS;
          end else begin
            s.dwell = dwell_next[16] ? 16'hFFFF : dwell_next[15:0];
          end
        end
        CH_TRACK: begin
          if (ctx.degraded) begin
            s.state  = CH_DEGRADED;
            s.reason = REASON_PARITY;
          end else if (job.master.power_drop) begin
            s.state  = CH_DEGRADED;
            s.reason = REASON_POWER;
          end else if (job.master.pli_drop) begin
            s.state  = CH_DEGRADED;
            s.reason = REASON_LOSS;
          end
        end
        CH_DEGRADED: begin
          if (good) begin
            s.good = bump(master_old.good);
            s.bad  = '0;
            if (s.good >= limits.recover_dumps) begin
              s.state  = CH_TRACK;
              s.reason = REASON_LOCK_TEST;
            end
          end else begin
            s.bad  = bump(master_old.bad);
            s.good = '0;
            if (s.bad >= limits.loss_dumps) begin
              s.state  = CH_LOST;
              s.reason = REASON_LOSS;
            end
          end
        end
        default: ;
      endcase
    end
    if (s.state != old_state || ctx.master_restart) begin
      s.event_due = 1'b1;
      s.good = '0;
      s.bad = s.state == CH_DEGRADED ? 8'd1 : 8'd0;
      s.dwell = '0;
    end
    master_step = s;
  end

  // Verdict
  always_comb begin
    logic master_reject;
    logic slave_reject;
    logic goes_lost;
    innovation = magnitude16(job.rel_disc) > {1'b0, limits.innov};
    relock = magnitude16(job.rel_disc) <= {1'b0, limits.relock};
    master_reject = ctx.degraded ||
        (ctx.mode == LOOP_TRACK && (job.master.power_drop || job.master.pli_drop));
    slave_reject = ctx.pair && ((ctx.rel_mode == LOOP_TRACK &&
        (innovation || job.slave.power_drop || job.slave.pli_drop)) ||
        (ctx.rel_mode == LOOP_SEED && job.slave.power_drop));
    goes_lost = master_step.state == CH_LOST && master_old.state != CH_LOST;
    accepted = ctx.mode != LOOP_COAST && !goes_lost && !master_reject && !slave_reject;
  end

  // Slave, after the master's new state is known

  always_comb begin
    step_t s;
    logic good;
    logic reseed;
    logic [2:0] old_state;
    old_state = slave_old.state;
    reseed = 1'b0;
    s = '0;
    s.state = old_state;
    s.good = slave_old.good;
    s.bad = slave_old.bad;
    s.seed_due = slave_old.seed_due;
    s.seed_skip = slave_old.seed_skip;
    s.reason = REASON_NONE;
    // A slave comes back through SEED and its relative-phase lock test, and its PLI average is
    // frozen in DEGRADED and LOST, so a good dump here needs only power_ok
    good = !ctx.degraded && job.slave.power_ok;
    if (ctx.slave_restart) begin
      s.state = SL_WAIT_MASTER;
      s.reason = REASON_RESTART;
      s.event_due = 1'b1;
    end else if (master_done.state != CH_TRACK) begin
      if (old_state != SL_WAIT_MASTER) begin
        s.state  = SL_WAIT_MASTER;
        s.reason = REASON_MASTER_LOST;
      end
    end else if (ctx.slave_parity) begin
      s.state  = SL_SEED;
      s.reason = REASON_PARITY;
      reseed   = 1'b1;
    end else begin
      case (old_state)
        SL_WAIT_MASTER: begin
          if (good) begin
            s.state = SL_SEED;
          end
        end
        SL_SEED: begin
          if (slave_old.seed_due) begin
            if (ctx.rel_mode == LOOP_SEED && accepted_done) begin
              s.seed_due = 1'b0;
              s.seed_skip = 1'b1;
              s.slip = 1'b1;
              s.slip_cause = CAUSE_RESEED;
            end
          end else if (slave_old.seed_skip) begin
            s.seed_skip = 1'b0;
          end else if (ctx.degraded) begin
            s.state  = SL_DEGRADED;
            s.reason = REASON_PARITY;
          end else if (job.slave.power_drop) begin
            s.state  = SL_DEGRADED;
            s.reason = REASON_POWER;
          end else if (innovation) begin
            s.seed_due = 1'b1;
            s.good = '0;
          end else if (relock) begin
            s.good = bump(slave_old.good);
            if (s.good >= limits.lock_dumps) begin
              s.state  = SL_TRACK;
              s.reason = REASON_LOCK_TEST;
            end
          end else begin
            s.good = '0;
          end
        end
        SL_TRACK: begin
          if (ctx.degraded) begin
            s.state  = SL_DEGRADED;
            s.reason = REASON_PARITY;
          end else if (innovation) begin
            s.state = SL_DEGRADED;
            s.reason = REASON_INNOVATION;
            s.slip = 1'b1;
            s.slip_cause = CAUSE_INNOVATION;
          end else if (job.slave.power_drop) begin
            s.state = SL_DEGRADED;
            s.reason = REASON_POWER;
            s.slip = 1'b1;
            s.slip_cause = CAUSE_LOCK_DROP;
          end else if (job.slave.pli_drop) begin
            s.state = SL_DEGRADED;
            s.reason = REASON_LOSS;
            s.slip = 1'b1;
            s.slip_cause = CAUSE_LOCK_DROP;
          end
        end
        SL_DEGRADED, SL_LOST: begin
          if (good) begin
            s.good = bump(slave_old.good);
            s.bad  = '0;
            if (s.good >= limits.recover_dumps) begin
              s.state = SL_SEED;
            end
          end else begin
            s.bad  = bump(slave_old.bad);
            s.good = '0;
            if (old_state == SL_DEGRADED && s.bad >= limits.loss_dumps) begin
              s.state  = SL_LOST;
              s.reason = REASON_LOSS;
            end
          end
        end
        default: ;
      endcase
    end
    // A parity re-seed of a slave already in SEED restarts the seed, so it counts as a change
    if (s.state != old_state || ctx.slave_restart || reseed) begin
      s.event_due = 1'b1;
      s.good = '0;
      s.bad = s.state == SL_DEGRADED ? 8'd1 : 8'd0;
      s.seed_due = s.state == SL_SEED;
      s.seed_skip = 1'b0;
    end
    slave_step = s;
  end

  // Epoch intervals of the job and its entries
  //
  // Each stamp test is split over two states: the halves of its compare are registered in the
  // state that reads the stamp, and joined in the next one.
  logic epoch_valid_held;
  logic epoch_previous_valid_held;
  bk_order_parts_t index_epoch_parts;
  bk_order_parts_t index_previous_parts;
  bk_order_parts_t master_epoch_parts;
  bk_order_parts_t master_previous_parts;
  bk_order_parts_t slave_epoch_parts;
  bk_order_parts_t slave_previous_parts;
  logic after_previous;
  logic master_stamp_before_previous;
  logic slave_stamp_before_previous;
  logic master_fresh;
  logic slave_fresh;

  assign slave_stamp_before = parts_at_or_before(slave_epoch_parts);
  assign slave_stamp_before_previous = parts_at_or_before(slave_previous_parts);
  assign master_copy = after_epoch && (!master_known || master_stamp_before);
  assign slave_copy = after_epoch && (!slave_known || slave_stamp_before);

  // A job starts the interval flags afresh when its dump lies in a later epoch interval than the
  // entry's stamp. The dump can lie before the latest epoch when that epoch was taken while the
  // job was in the chain, and then belongs to the interval ending there.
  assign master_fresh = master_copy ||
      (!after_epoch && after_previous && master_stamp_before_previous);
  assign slave_fresh = slave_copy ||
      (!after_epoch && after_previous && slave_stamp_before_previous);

  // New entries, copies and the slips of the job

  always_comb begin
    logic master_valid;
    logic slave_valid;
    logic master_was_valid;
    logic slave_was_valid;
    logic band;
    logic seed_step;
    bk_status_entry_t base;

    master_valid = master_tracking;
    slave_valid = ctx.pair && slave_done.state == SL_TRACK && master_tracking;
    band = ctx.pair && ctx.band_slip;
    slips = 2'(band) + 2'(slave_done.slip);
    seed_step = ctx.rel_mode == LOOP_SEED && accepted_done;

    base = master_old;
    master_was_valid = !ctx.master_restart && base.valid;
    master_new = base;
    master_new.role = ctx.pair ? ROLE_MASTER : ROLE_SINGLE;
    master_new.state = master_done.state;
    master_new.generation = ctx.generation;
    master_new.valid = master_valid;
    master_new.phase_lock = job.master.phase_lock;
    master_new.freq_lock = job.freq_lock;
    master_new.bit_sync = job.bit_sync;
    master_new.sec_sync = job.sec_sync;
    master_new.cn0 = job.master.cn0;
    master_new.slip = master_fresh ? 1'b0 : base.slip;
    master_new.dirty = (master_fresh ? 1'b0 : base.dirty) || !master_valid;
    master_new.locked = master_valid;
    master_new.lock_start = master_valid && !master_was_valid ? ctx.index : base.lock_start;
    master_new.stamp = ctx.index;
    master_new.good = master_done.good;
    master_new.bad = master_done.bad;
    master_new.dwell = master_done.dwell;
    master_new.seed_due = 1'b0;
    master_new.seed_skip = 1'b0;
    if (reacq_request) begin
      master_new.reacq_index = ctx.index;
    end else if (ctx.master_restart) begin
      master_new.reacq_index = '0;
    end

    base = slave_old;
    slave_was_valid = !ctx.slave_restart && base.valid;
    slave_new = base;
    slave_new.role = ROLE_SLAVE;
    slave_new.state = slave_done.state;
    slave_new.generation = ctx.generation;
    slave_new.valid = slave_valid;
    slave_new.phase_lock = job.slave.phase_lock;
    slave_new.freq_lock = 1'b0;
    slave_new.bit_sync = 1'b0;
    slave_new.sec_sync = 1'b0;
    slave_new.cn0 = job.slave.cn0;
    case (slips)
      2'd0: slave_new.slip_count = base.slip_count;
      2'd1: slave_new.slip_count = slave_count_one;
      default: slave_new.slip_count = slave_count_two;
    endcase
    slave_new.slip = (slave_fresh ? 1'b0 : base.slip) || slave_done.slip;
    slave_new.dirty = (slave_fresh ? 1'b0 : base.dirty) || !slave_valid || slips != '0 || seed_step;
    slave_new.locked = slave_valid;
    slave_new.lock_start = slave_valid && (!slave_was_valid || slips != '0) ? ctx.index :
        base.lock_start;
    slave_new.stamp = ctx.index;
    slave_new.good = slave_done.good;
    slave_new.bad = slave_done.bad;
    slave_new.dwell = '0;
    slave_new.seed_due = slave_done.seed_due;
    slave_new.seed_skip = slave_done.seed_skip;
    slave_new.reacq_index = '0;
  end

  // Reacquisition, asked again after the delay while LOST
  //
  // A job whose generation is no longer the slot's current one comes after a restart was written
  // (a passing handoff or a host start). That restart answers the loss, and a request now would
  // start a second job whose handoff restarts the slot again during its pull-in, so none is made.
  assign reacq_due = reacq_parts[3] || reacq_parts[2] || (reacq_parts[1] && reacq_parts[0]);
  assign reacq_request = master_lost && !restart_written &&
      (master_old.state != CH_LOST || reacq_due);

  // Schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state                        <= TAIL_IDLE;
      job                          <= '0;
      master_old                   <= '0;
      master_known                 <= 1'b0;
      slave_old                    <= '0;
      slave_known                  <= 1'b0;
      master_old_parity            <= '0;
      slave_old_parity             <= '0;
      epoch_valid_held             <= 1'b0;
      epoch_previous_valid_held    <= 1'b0;
      index_epoch_parts            <= '0;
      index_previous_parts         <= '0;
      master_epoch_parts           <= '0;
      master_previous_parts        <= '0;
      slave_epoch_parts            <= '0;
      slave_previous_parts         <= '0;
      after_epoch                  <= 1'b0;
      after_previous               <= 1'b0;
      master_stamp_before          <= 1'b0;
      master_stamp_before_previous <= 1'b0;
      elapsed_low                  <= '0;
      elapsed_middle               <= '0;
      elapsed_middle_borrowed      <= '0;
      elapsed_high                 <= '0;
      elapsed_high_borrowed        <= '0;
      reacq_delay_held             <= '0;
      reacq_parts                  <= '0;
      restart_written              <= 1'b0;
      read_generation              <= '0;
      master_done                  <= '0;
      master_tracking              <= 1'b0;
      master_lost                  <= 1'b0;
      accepted_done                <= 1'b0;
      slave_done                   <= '0;
    end else begin
      if (rsp_valid && rsp_reader == READER_TAIL) begin
        if (state == TAIL_READ_SLAVE) begin
          master_old        <= rsp_live;
          master_known      <= rsp_live_ok;
          master_old_parity <= rsp_live_parity;
        end else begin
          slave_old        <= rsp_live;
          slave_known      <= rsp_live_ok;
          slave_old_parity <= rsp_live_parity;
        end
      end
      case (state)
        TAIL_IDLE: begin
          if (take) begin
            job   <= lock_result;
            state <= start_free ? TAIL_READ_MASTER : TAIL_HOLD;
          end
        end
        TAIL_HOLD: begin
          if (start_free) begin
            state <= TAIL_READ_MASTER;
          end
        end
        TAIL_READ_MASTER:  state <= TAIL_READ_SLAVE;
        TAIL_READ_SLAVE: begin
          if (!ctx.pair) begin
            slave_old        <= '0;
            slave_known      <= 1'b0;
            slave_old_parity <= '0;
          end
          state <= TAIL_COMPARE;
        end
        TAIL_COMPARE: begin
          epoch_valid_held <= epoch_valid;
          epoch_previous_valid_held <= epoch_previous_valid;
          index_epoch_parts <= order_parts(ctx.index, epoch_sample);
          index_previous_parts <= order_parts(ctx.index, epoch_previous);
          master_epoch_parts <= order_parts(master_old.stamp, epoch_sample);
          master_previous_parts <= order_parts(master_old.stamp, epoch_previous);
          // Samples since the last request, modulo 2^48, in 16-bit parts, each upper part
          // also with a borrow taken
          elapsed_low <= {1'b0, ctx.index[15:0]} - {1'b0, master_old.reacq_index[15:0]};
          elapsed_middle <= {1'b0, ctx.index[31:16]} - {1'b0, master_old.reacq_index[31:16]};
          elapsed_middle_borrowed <= {1'b0, ctx.index[31:16]} +
              {1'b1, ~master_old.reacq_index[31:16]};
          elapsed_high <= ctx.index[47:32] - master_old.reacq_index[47:32];
          elapsed_high_borrowed <= ctx.index[47:32] + ~master_old.reacq_index[47:32];
          reacq_delay_held <= reacq_delay;
          state <= TAIL_MASTER;
        end
        // The reacquisition test is first read in TAIL_SLAVE, so its subtraction and the halves of
        // its compare take a state each
        TAIL_MASTER: begin
          logic [16:0] middle;
          logic [15:0] high;
          middle = elapsed_low[16] ? elapsed_middle_borrowed : elapsed_middle;
          high   = middle[16] ? elapsed_high_borrowed : elapsed_high;
          reacq_parts <= {
            high != '0,
            middle[15:0] > reacq_delay_held[31:16],
            middle[15:0] == reacq_delay_held[31:16],
            elapsed_low[15:0] >= reacq_delay_held[15:0]
          };
          after_epoch <= epoch_valid_held && !parts_at_or_before(index_epoch_parts);
          after_previous <= epoch_previous_valid_held && !parts_at_or_before(index_previous_parts);
          master_stamp_before <= parts_at_or_before(master_epoch_parts);
          master_stamp_before_previous <= parts_at_or_before(master_previous_parts);
          slave_epoch_parts <= order_parts(slave_old.stamp, epoch_sample);
          slave_previous_parts <= order_parts(slave_old.stamp, epoch_previous);
          restart_written <= current_generation != ctx.generation;
          read_generation <= current_generation;
          // The two states that the new entry and the request depend on are kept decoded
          master_done <= master_step;
          master_tracking <= master_step.state == CH_TRACK;
          master_lost <= master_step.state == CH_LOST;
          accepted_done <= accepted;
          state <= TAIL_SLAVE;
        end
        TAIL_SLAVE: begin
          slave_done <= slave_step;
          state <= TAIL_WRITE_MASTER;
        end
        TAIL_WRITE_MASTER: state <= ctx.pair ? TAIL_WRITE_SLAVE : TAIL_IDLE;
        TAIL_WRITE_SLAVE:  state <= TAIL_IDLE;
        default:           state <= TAIL_IDLE;
      endcase
    end
  end

  // Status writes
  //
  // The write controls are registered in the state before each write, so the per-slot flags
  // behind them decode a register. Each new entry's parity is also formed a state ahead, and an
  // epoch copy takes the parity that its entry was read with.
  logic write_slave;
  logic [STATUS_PARITY_W-1:0] master_new_parity;
  logic [STATUS_PARITY_W-1:0] slave_new_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid       <= 1'b0;
      write_slave       <= 1'b0;
      write_slot        <= '0;
      write_copy        <= 1'b0;
      write_copy_known  <= 1'b0;
      lost_value        <= 1'b0;
      master_new_parity <= '0;
      slave_new_parity  <= '0;
    end else begin
      write_valid <= state == TAIL_SLAVE || (state == TAIL_WRITE_MASTER && ctx.pair);
      write_slave <= state == TAIL_WRITE_MASTER;
      if (state == TAIL_SLAVE) begin
        write_slot        <= ctx.slot;
        write_copy        <= master_copy;
        write_copy_known  <= master_known;
        lost_value        <= master_lost;
        master_new_parity <= status_parity(master_new);
      end else begin
        write_slot       <= ctx.slot + SLOT_W'(1);
        write_copy       <= slave_copy;
        write_copy_known <= slave_known;
        lost_value       <= 1'b0;
      end
      if (state == TAIL_WRITE_MASTER) begin
        slave_new_parity <= status_parity(slave_new);
      end
    end
  end

  assign write_entry = write_slave ? slave_new : master_new;
  assign write_parity = write_slave ? slave_new_parity : master_new_parity;
  assign write_copy_entry = write_slave ? slave_old : master_old;
  assign write_copy_parity = write_slave ? slave_old_parity : master_old_parity;

  // Loop write-back and the update
  //
  // The write-back's slot is a copy of the job's, so the port has a register of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_wb_valid <= 1'b0;
      loop_wb_slot  <= '0;
    end else begin
      loop_wb_valid <= state == TAIL_SLAVE;
      if (take) begin
        loop_wb_slot <= lock_result.ctx.slot;
      end
    end
  end

  assign loop_wb_accept = accepted_done;

  // The update's apply index is summed in the slave step, ahead of the write
  logic [SAMPLE_INDEX_W-1:0] apply_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_index <= '0;
    end else if (state == TAIL_SLAVE) begin
      apply_index <= ctx.index + SAMPLE_INDEX_W'(UPDATE_DELAY);
    end
  end

  always_comb begin
    logic full;
    full = master_done.state == CH_TRACK;
    update_valid = state == TAIL_WRITE_MASTER && accepted_done;
    update = '0;
    update.slot = ctx.slot;
    update.generation = ctx.generation;
    update.apply_index = apply_index;
    update.seq = 1'b0;
    update.carr_freq = job.carr_freq;
    update.code_rate = job.code_rate;
    update.rel_freq = job.rel_freq;
    update.rel_phase_step = job.rel_phase_step;
    update.full_periods = full;
    update.epoch_adjust = full ? job.epoch_adjust : '0;
    update.sec_sync = job.sec_sync;
    update.sec_adjust = job.sec_adjust;
  end

  assign lost_valid = write_valid;
  assign lost_slot  = write_slot;

  // Events of the job, queued in order and offered one at a time
  always_comb begin
    event_t e;
    logic [SLOT_W-1:0] slave_slot;
    slave_slot = ctx.slot + SLOT_W'(1);
    for (int i = 0; i < EVENTS_PER_JOB; i++) begin
      events[i] = '0;
      events[i].index = ctx.index;
    end
    e = events[0];
    e.kind = EV_STATE_PARITY;
    e.slot = ctx.slot;
    events[0] = e;
    e.slot = slave_slot;
    events[1] = e;
    e.kind = EV_STATE;
    e.slot = ctx.slot;
    e.detail = '0;
    e.detail[2:0] = master_done.state;
    e.detail[6:4] = master_old.state;
    e.detail[11:8] = master_done.reason;
    events[2] = e;
    e.kind = EV_SLIP;
    e.slot = slave_slot;
    e.detail = '0;
    e.detail[1:0] = CAUSE_BAND;
    events[3] = e;
    e.detail[1:0] = slave_done.slip_cause;
    events[4] = e;
    e.kind = EV_STATE;
    e.detail = '0;
    e.detail[2:0] = slave_done.state;
    e.detail[6:4] = slave_old.state;
    e.detail[11:8] = slave_done.reason;
    events[5] = e;
  end

  logic [EVENTS_PER_JOB-1:0] events_due;
  assign events_due = {
    ctx.pair && slave_done.event_due,
    ctx.pair && slave_done.slip,
    ctx.pair && ctx.band_slip,
    master_done.event_due,
    ctx.pair && (ctx.slave_entry_bad || job.slave.row_bad),
    ctx.master_entry_bad || job.master.row_bad || job.loop_state_error
  };

  event_t [EVENTS_PER_JOB-1:0] events_held;
  logic [$clog2(EVENTS_PER_JOB)-1:0] first_pending;

  always_comb begin
    first_pending = '0;
    for (int i = EVENTS_PER_JOB - 1; i >= 0; i--) begin
      if (events_pending[i]) first_pending = ($clog2(EVENTS_PER_JOB))'(i);
    end
  end

  assign event_valid = events_pending != '0;
  assign event_out   = 32'(first_pending) < EVENTS_PER_JOB ? events_held[first_pending] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_pending <= '0;
      events_held    <= '0;
    end else if (state == TAIL_WRITE_MASTER) begin
      events_pending <= events_due;
      events_held    <= events;
    end else if (event_valid && event_ready) begin
      events_pending[first_pending] <= 1'b0;
    end
  end

  // Reacquisition request, held until taken
  // It carries the generation read four cycles before the offer, so the queue can drop a request
  // that a restart written since then has already answered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacq_valid <= 1'b0;
      reacq       <= '0;
    end else if (state == TAIL_WRITE_MASTER && reacq_request) begin
      reacq_valid      <= 1'b1;
      reacq.slot       <= ctx.slot;
      reacq.index      <= ctx.index;
      reacq.carr_freq  <= ctx.carr_freq;
      reacq.code_rate  <= ctx.code_rate;
      reacq.generation <= read_generation;
    end else if (reacq_ready) begin
      reacq_valid <= 1'b0;
    end
  end

  // Counters
  //
  // The slave's slip counts one and two higher are formed in TAIL_SLAVE, and its new entry picks
  // one by the job's slips. The failed checks of a job leave as a count one cycle after its
  // write, and the unit adds them to its total.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_count_one <= '0;
      slave_count_two <= '0;
    end else if (state == TAIL_SLAVE) begin
      slave_count_one <= slave_old.slip_count + 32'd1;
      slave_count_two <= slave_old.slip_count + 32'd2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count   <= '0;
      parity_added <= '0;
    end else begin
      if (state == TAIL_WRITE_MASTER) begin
        slip_count <= slip_count + 32'(ctx.pair ? slips : 2'd0);
      end
      parity_added <= state == TAIL_WRITE_MASTER ? 2'(ctx.master_entry_bad) +
          2'(ctx.pair && ctx.slave_entry_bad) + 2'(job.loop_state_error) : 2'd0;
    end
  end

  // Context fields and thresholds used before the tail
  logic unused_fields;
  assign unused_fields = ^{
    ctx.prompt_i,
    ctx.periods,
    ctx.samples,
    ctx.sec_count,
    ctx.sec_enable,
    ctx.sec_index,
    ctx.master_state,
    ctx.slave_state,
    ctx.slave_pli_hold,
    limits,
    master_done.seed_due,
    master_done.seed_skip,
    master_done.slip,
    master_done.slip_cause,
    slave_done.dwell
  };

`ifndef SYNTHESIS
  property p_ready_when_idle;
    @(posedge clk) disable iff (!rst_n) lock_ready |-> state == TAIL_IDLE;
  endproperty
  a_ready_when_idle :
  assert property (p_ready_when_idle);

  property p_start_has_room;
    @(posedge clk) disable iff (!rst_n) state == TAIL_READ_MASTER |-> events_pending == '0 &&
        !reacq_valid;
  endproperty
  a_start_has_room :
  assert property (p_start_has_room);

  property p_write_back_in_write;
    @(posedge clk) disable iff (!rst_n) loop_wb_valid == (state == TAIL_WRITE_MASTER);
  endproperty
  a_write_back_in_write :
  assert property (p_write_back_in_write);

  property p_update_only_accepted;
    @(posedge clk) disable iff (!rst_n) update_valid |-> loop_wb_valid && loop_wb_accept;
  endproperty
  a_update_only_accepted :
  assert property (p_update_only_accepted);

  // No update leaves a DEGRADED or LOST master
  property p_no_update_when_coasting;
    @(posedge clk) disable iff (!rst_n) update_valid |-> master_done.state == CH_PULL_IN ||
        master_done.state == CH_TRACK;
  endproperty
  a_no_update_when_coasting :
  assert property (p_no_update_when_coasting);

  property p_apply_index;
    @(posedge clk) disable iff (!rst_n) update_valid |-> apply_index == ctx.index + SAMPLE_INDEX_W'(
        UPDATE_DELAY
    );
  endproperty
  a_apply_index :
  assert property (p_apply_index);

  property p_master_decoded;
    @(posedge clk) disable iff (!rst_n) master_tracking == (master_done.state == CH_TRACK) &&
        master_lost == (master_done.state == CH_LOST);
  endproperty
  a_master_decoded :
  assert property (p_master_decoded);

  property p_valid_slave_has_tracking_master;
    @(posedge clk) disable iff (!rst_n) state == TAIL_WRITE_SLAVE && write_entry.valid |->
        master_done.state == CH_TRACK;
  endproperty
  a_valid_slave_has_tracking_master :
  assert property (p_valid_slave_has_tracking_master);

  property p_reacq_held;
    @(posedge clk) disable iff (!rst_n) reacq_valid && !reacq_ready |=> reacq_valid && $stable(
        reacq
    );
  endproperty
  a_reacq_held :
  assert property (p_reacq_held);

  property p_event_held;
    @(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> event_valid && $stable(
        event_out
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

  // The tail is the status table's only writer and writes only the slots of its own job
  property p_writes_own_job;
    @(posedge clk) disable iff (!rst_n) write_valid |-> write_slot == ctx.slot ||
        (ctx.pair && write_slot == ctx.slot + SLOT_W'(1));
  endproperty
  a_writes_own_job :
  assert property (p_writes_own_job);

  property p_tail_reads_answered;
    @(posedge clk) disable iff (!rst_n) read_req |=> rsp_valid && rsp_reader == READER_TAIL;
  endproperty
  a_tail_reads_answered :
  assert property (p_tail_reads_answered);
`endif

endmodule
