// Integrity manager: chain head and tail, update writer, status table, between-band check, events
//
// The head picks each job's loop modes from the slot's status before bk_loop runs, and the tail
// gives the job its verdict after bk_lock, writing the status table, which nothing else writes.
// Parity reports and between-band slips only set per-slot pending flags for the next job. Around the
// chain sit the status readback for the host and bk_meas, the per-slot late counters and the event
// queue that every unit reports into.
module bk_integ
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type dump_t = bk_dump_t,
    parameter type loop_out_t = bk_loop_out_t,
    parameter type update_t = bk_update_t,
    parameter type event_t = bk_event_t,
    parameter type commit_t = bk_commit_t,
    parameter type meas_status_t = bk_meas_status_t,
    parameter type slot_status_t = bk_slot_status_t,
    parameter type reacq_t = bk_reacq_t,
    parameter type ctx_t = bk_ctx_t,
    parameter type result_t = bk_lock_result_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    // Chain
    input  logic  dump_valid,
    output logic  dump_ready,
    input  dump_t dump,

    output logic                           loop_job_valid,
    input  logic                           loop_job_ready,
    output dump_t                          loop_job_dump,
    output bk_loop_mode_e                  loop_job_mode,
    output bk_loop_mode_e                  loop_job_rel_mode,
    output logic          [COEF_SET_W-1:0] loop_job_pull_in_set,
    output logic          [COEF_SET_W-1:0] loop_job_track_set,

    output logic ctx_valid,
    output ctx_t ctx,

    input  logic    lock_valid,
    output logic    lock_ready,
    input  result_t lock_result,

    output logic              loop_wb_valid,
    output logic [SLOT_W-1:0] loop_wb_slot,
    output logic              loop_wb_accept,

    output logic    update_valid,
    input  logic    update_ready,
    output update_t update,

    // Correlator status and parity
    output logic     [SLOT_W-1:0] corr_status_slot,
    input  bk_role_e              corr_status_role,
    input  logic     [ GEN_W-1:0] corr_status_generation,
    input  logic                  corr_status_config_pending,
    input  logic                  corr_status_restart_pending,

    input logic [LANES-1:0]             state_error_valid,
    input logic [LANES-1:0][SLOT_W-1:0] state_error_slot,

    input logic    commit_taken,
    input commit_t commit,

    // Reacquisition
    output logic               reacq_valid,
    input  logic               reacq_ready,
    output reacq_t             reacq,
    input  logic   [     31:0] reacq_delay,
    output logic   [SLOTS-1:0] lost_map,

    // Measurement
    input logic                      epoch_taken,
    input logic [SAMPLE_INDEX_W-1:0] epoch_last,

    input  logic                          band_valid,
    output logic                          band_ready,
    input  logic        [     SLOT_W-1:0] band_slot,
    input  logic signed [REL_PHASE_W-1:0] band_phase,
    input  logic                          band_end,
    output logic                          verdict_valid,
    output logic        [      SLOTS-1:0] verdict_slip,

    input  logic                      meas_status_req_valid,
    output logic                      meas_status_req_ready,
    input  logic         [SLOT_W-1:0] meas_status_req_slot,
    output logic                      meas_status_rsp_valid,
    output meas_status_t              meas_status_rsp,

    input logic [            31:0]             band_ratio,
    input logic [NUM_PARTNERS-1:0]             partner_enable,
    input logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair,

    // Host
    input logic [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds,

    input  logic                      host_status_req_valid,
    input  logic         [SLOT_W-1:0] host_status_req_slot,
    output logic                      host_status_rsp_valid,
    output slot_status_t              host_status_rsp,

    // Events
    input  logic   fe_underflow,
    input  logic   fe_overflow,
    input  logic   fe_event_valid,
    output logic   fe_event_ready,
    input  event_t fe_event,
    input  logic   corr_event_valid,
    output logic   corr_event_ready,
    input  event_t corr_event,
    input  logic   acq_event_valid,
    output logic   acq_event_ready,
    input  event_t acq_event,
    input  logic   meas_event_valid,
    output logic   meas_event_ready,
    input  event_t meas_event,
    input  logic   dma_event_valid,
    output logic   dma_event_ready,
    input  event_t dma_event,

    output logic   event_valid,
    output event_t event_head,
    input  logic   event_pop,
    output logic   event_pushed,
    output logic   event_dropped,

    // Counters
    output logic [31:0] event_drop_count,
    output logic [31:0] slip_count,
    output logic [31:0] parity_count,
    output logic [31:0] discard_count
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  // Threshold words, band ratio and band partners, registered at the port because they feed deep
  // compares and products. A write takes effect one cycle later, which software cannot tell from a
  // write a cycle later.
  bk_limits_t limits;
  logic [31:0] band_ratio_q;
  logic [NUM_PARTNERS-1:0] partner_enable_q;
  logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      limits           <= unpack_limits('0);
      band_ratio_q     <= '0;
      partner_enable_q <= '0;
      partner_pair_q   <= '0;
    end else begin
      limits           <= unpack_limits(thresholds[8:0]);
      band_ratio_q     <= band_ratio;
      partner_enable_q <= partner_enable;
      partner_pair_q   <= partner_pair;
    end
  end

  // Epochs of the status copies: the latest and the one before it, which bound the interval
  // that the slip and dirty flags describe
  logic epoch_valid;
  logic [SAMPLE_INDEX_W-1:0] epoch_sample;
  logic epoch_previous_valid;
  logic [SAMPLE_INDEX_W-1:0] epoch_previous;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      epoch_valid          <= 1'b0;
      epoch_sample         <= '0;
      epoch_previous_valid <= 1'b0;
      epoch_previous       <= '0;
    end else if (epoch_taken) begin
      epoch_valid          <= 1'b1;
      epoch_sample         <= epoch_last;
      epoch_previous_valid <= epoch_valid;
      epoch_previous       <= epoch_sample;
    end
  end

  // Chain copies of the slot configs. A single or master runs on the first config of a commit to
  // its own slot, and a slave on the second config of its pair's commit, so the two are kept apart
  // as the lanes keep them, and of a slave's config the chain needs only the band.
  localparam int unsigned PAIRS = SLOTS / 2;
  localparam int unsigned PAIR_INDEX_W = PAIRS > 1 ? $clog2(PAIRS) : 1;

  bk_chain_cfg_t [SLOTS-1:0] chain_cfg;
  logic [PAIRS-1:0] slave_band;
  bk_chain_cfg_t first_fields;
  logic [PAIR_INDEX_W-1:0] commit_pair_index;

  assign first_fields = '{
          periods: commit.first.periods,
          sec_enable: commit.first.sec_enable,
          sec_index: commit.first.sec_index,
          pull_in_set: commit.first.pull_in_set,
          track_set: commit.first.track_set
      };
  assign commit_pair_index = commit.slot[SLOT_INDEX_W-1:1];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      chain_cfg  <= '0;
      slave_band <= '0;
    end else if (commit_taken && 32'(commit.slot) < SLOTS) begin
      chain_cfg[commit.slot[SLOT_INDEX_W-1:0]] <= first_fields;
      if (commit.pair && 32'(commit.slot) + 1 < SLOTS) begin
        slave_band[commit_pair_index] <= commit.second.band;
      end
    end
  end

  // Pending flags, set by reports and taken by the head; a set in the taking cycle wins
  logic [SLOTS-1:0] parity_pending;
  logic [SLOTS-1:0] band_pending;
  logic [SLOTS-1:0] parity_set;
  logic [SLOTS-1:0] band_set;
  logic [SLOTS-1:0] flags_clear;
  logic flags_take;
  logic [SLOT_W-1:0] lookup_slot;
  logic [SLOT_W-1:0] lookup_next;
  logic lookup_next_in_range;
  bk_chain_cfg_t lookup_cfg;
  logic band_flag_valid;
  logic [SLOT_W-1:0] band_flag_first;
  logic [SLOT_W-1:0] band_flag_second;

  assign lookup_next = lookup_slot + SLOT_W'(1);
  assign lookup_next_in_range = 32'(lookup_next) < SLOTS;

  // Per-slot tables are read only at slots below SLOTS
  logic [SLOT_INDEX_W-1:0] lookup_index;
  logic [SLOT_INDEX_W-1:0] lookup_next_index;
  logic lookup_master_parity;
  logic lookup_slave_parity;
  logic lookup_band_slip;

  assign lookup_index = lookup_slot[SLOT_INDEX_W-1:0];
  assign lookup_next_index = lookup_next[SLOT_INDEX_W-1:0];
  assign lookup_cfg = 32'(lookup_index) < SLOTS ? chain_cfg[lookup_index] : '0;
  assign lookup_master_parity = 32'(lookup_index) < SLOTS ? parity_pending[lookup_index] : 1'b0;
  assign lookup_slave_parity = lookup_next_in_range &&
      (32'(lookup_next_index) < SLOTS ? parity_pending[lookup_next_index] : 1'b0);
  assign lookup_band_slip = lookup_next_in_range &&
      (32'(lookup_next_index) < SLOTS ? band_pending[lookup_next_index] : 1'b0);

  always_comb begin
    parity_set = '0;
    for (int l = 0; l < LANES; l++) begin
      if (state_error_valid[l] && 32'(state_error_slot[l]) < SLOTS) begin
        parity_set[state_error_slot[l][SLOT_INDEX_W-1:0]] = 1'b1;
      end
    end
    band_set = '0;
    if (band_flag_valid) begin
      band_set[band_flag_first[SLOT_INDEX_W-1:0]]  = 1'b1;
      band_set[band_flag_second[SLOT_INDEX_W-1:0]] = 1'b1;
    end
    flags_clear = '0;
    if (flags_take) begin
      flags_clear[lookup_slot[SLOT_INDEX_W-1:0]] = 1'b1;
      if (dump.role == ROLE_MASTER && lookup_next_in_range) begin
        flags_clear[lookup_next[SLOT_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      parity_pending <= '0;
      band_pending   <= '0;
    end else begin
      parity_pending <= (parity_pending & ~flags_clear) | parity_set;
      band_pending   <= (band_pending & ~flags_clear) | band_set;
    end
  end

  // Status table
  logic [NUM_READERS-1:0] read_req;
  logic [NUM_READERS-1:0][SLOT_W-1:0] read_slot;
  logic [NUM_READERS-1:0] read_grant;
  logic rsp_valid;
  bk_reader_e rsp_reader;
  bk_status_entry_t rsp_live;
  logic rsp_live_ok;
  logic rsp_live_bad;
  logic [STATUS_PARITY_W-1:0] rsp_live_parity;
  bk_status_entry_t rsp_epoch;
  logic rsp_epoch_ok;
  logic rsp_epoch_bad;
  logic epoch_clean_valid;
  bk_reader_e epoch_clean_reader;
  logic epoch_clean;
  logic write_valid;
  logic [SLOT_W-1:0] write_slot;
  bk_status_entry_t write_entry;
  logic [STATUS_PARITY_W-1:0] write_parity;
  logic write_copy;
  bk_status_entry_t write_copy_entry;
  logic [STATUS_PARITY_W-1:0] write_copy_parity;
  logic write_copy_known;
  logic [SLOTS-1:0] status_known;

  bk_integ_status #(
      .CFG(CFG)
  ) u_status (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .read_req            (read_req),
      .read_slot           (read_slot),
      .read_grant          (read_grant),
      .rsp_valid           (rsp_valid),
      .rsp_reader          (rsp_reader),
      .rsp_live            (rsp_live),
      .rsp_live_ok         (rsp_live_ok),
      .rsp_live_bad        (rsp_live_bad),
      .rsp_live_parity     (rsp_live_parity),
      .rsp_epoch           (rsp_epoch),
      .rsp_epoch_ok        (rsp_epoch_ok),
      .rsp_epoch_bad       (rsp_epoch_bad),
      .epoch_clean_valid   (epoch_clean_valid),
      .epoch_clean_reader  (epoch_clean_reader),
      .epoch_clean         (epoch_clean),
      .epoch_valid         (epoch_valid),
      .epoch_sample        (epoch_sample),
      .epoch_previous_valid(epoch_previous_valid),
      .epoch_previous      (epoch_previous),
      .write_valid         (write_valid),
      .write_slot          (write_slot),
      .write_entry         (write_entry),
      .write_parity        (write_parity),
      .write_copy          (write_copy),
      .write_copy_entry    (write_copy_entry),
      .write_copy_parity   (write_copy_parity),
      .write_copy_known    (write_copy_known),
      .known               (status_known)
  );

  // Head
  bk_integ_head #(
      .dump_t(dump_t),
      .ctx_t (ctx_t)
  ) u_head (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .dump_valid          (dump_valid),
      .dump_ready          (dump_ready),
      .dump                (dump),
      .lookup_slot         (lookup_slot),
      .lookup_cfg          (lookup_cfg),
      .lookup_master_parity(lookup_master_parity),
      .lookup_slave_parity (lookup_slave_parity),
      .lookup_band_slip    (lookup_band_slip),
      .flags_take          (flags_take),
      .read_req            (read_req[READER_HEAD]),
      .read_slot           (read_slot[READER_HEAD]),
      .read_grant          (read_grant[READER_HEAD]),
      .rsp_valid           (rsp_valid),
      .rsp_reader          (rsp_reader),
      .rsp_live            (rsp_live),
      .rsp_live_ok         (rsp_live_ok),
      .rsp_live_bad        (rsp_live_bad),
      .loop_job_valid      (loop_job_valid),
      .loop_job_ready      (loop_job_ready),
      .loop_job_dump       (loop_job_dump),
      .loop_job_mode       (loop_job_mode),
      .loop_job_rel_mode   (loop_job_rel_mode),
      .loop_job_pull_in_set(loop_job_pull_in_set),
      .loop_job_track_set  (loop_job_track_set),
      .ctx_valid           (ctx_valid),
      .ctx                 (ctx)
  );

  // Tail
  logic tail_update_valid;
  update_t tail_update;
  logic writer_room;
  logic chain_event_valid;
  logic chain_event_ready;
  event_t chain_event;
  logic lost_valid;
  logic [SLOT_W-1:0] lost_slot;
  logic lost_value;
  logic [1:0] tail_parity_added;
  logic tail_lookup;
  logic tail_lookup_next;
  logic [SLOT_W-1:0] tail_lookup_slot;

  bk_integ_tail #(
      .result_t(result_t),
      .update_t(update_t),
      .event_t (event_t),
      .reacq_t (reacq_t)
  ) u_tail (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .lock_valid          (lock_valid),
      .lock_ready          (lock_ready),
      .lock_result         (lock_result),
      .limits              (limits),
      .reacq_delay         (reacq_delay),
      .epoch_valid         (epoch_valid),
      .epoch_sample        (epoch_sample),
      .epoch_previous_valid(epoch_previous_valid),
      .epoch_previous      (epoch_previous),
      .read_req            (read_req[READER_TAIL]),
      .read_slot           (read_slot[READER_TAIL]),
      .rsp_valid           (rsp_valid),
      .rsp_reader          (rsp_reader),
      .rsp_live            (rsp_live),
      .rsp_live_ok         (rsp_live_ok),
      .rsp_live_parity     (rsp_live_parity),
      .write_valid         (write_valid),
      .write_slot          (write_slot),
      .write_entry         (write_entry),
      .write_parity        (write_parity),
      .write_copy          (write_copy),
      .write_copy_entry    (write_copy_entry),
      .write_copy_parity   (write_copy_parity),
      .write_copy_known    (write_copy_known),
      .generation_lookup   (tail_lookup),
      .lookup_next         (tail_lookup_next),
      .generation_slot     (tail_lookup_slot),
      .current_generation  (corr_status_generation),
      .loop_wb_valid       (loop_wb_valid),
      .loop_wb_slot        (loop_wb_slot),
      .loop_wb_accept      (loop_wb_accept),
      .update_valid        (tail_update_valid),
      .update              (tail_update),
      .update_room         (writer_room),
      .event_valid         (chain_event_valid),
      .event_ready         (chain_event_ready),
      .event_out           (chain_event),
      .reacq_valid         (reacq_valid),
      .reacq_ready         (reacq_ready),
      .reacq               (reacq),
      .lost_valid          (lost_valid),
      .lost_slot           (lost_slot),
      .lost_value          (lost_value),
      .slip_count          (slip_count),
      .parity_added        (tail_parity_added)
  );

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      lost_map <= '0;
    end else if (lost_valid) begin
      lost_map[lost_slot[SLOT_INDEX_W-1:0]] <= lost_value;
    end
  end

  // Update writer, on the correlator's status port after the tail
  logic writer_lookup;
  logic writer_lookup_next;
  logic [SLOT_W-1:0] writer_slot;

  bk_integ_writer #(
      .update_t(update_t)
  ) u_writer (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .in_valid          (tail_update_valid),
      .in_update         (tail_update),
      .room              (writer_room),
      .lookup_valid      (writer_lookup),
      .lookup_next       (writer_lookup_next),
      .lookup_grant      (!tail_lookup),
      .lookup_slot       (writer_slot),
      .current_generation(corr_status_generation),
      .update_valid      (update_valid),
      .update_ready      (update_ready),
      .update            (update),
      .discard_count     (discard_count)
  );

  // Between-band check
  bk_integ_band #(
      .CFG(CFG)
  ) u_band (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .band_valid    (band_valid),
      .band_ready    (band_ready),
      .band_slot     (band_slot),
      .band_phase    (band_phase),
      .band_end      (band_end),
      .verdict_valid (verdict_valid),
      .verdict_slip  (verdict_slip),
      .flag_valid    (band_flag_valid),
      .flag_first    (band_flag_first),
      .flag_second   (band_flag_second),
      .read_req      (read_req[READER_BAND]),
      .read_slot     (read_slot[READER_BAND]),
      .read_grant    (read_grant[READER_BAND]),
      .clean_valid   (epoch_clean_valid),
      .clean_reader  (epoch_clean_reader),
      .clean         (epoch_clean),
      .slave_band    (slave_band),
      .band_ratio    (band_ratio_q),
      .band_tol      (limits.band_tol),
      .partner_enable(partner_enable_q),
      .partner_pair  (partner_pair_q)
  );

  // Status as of the epoch for bk_meas
  logic read_parity_bad;
  logic read_parity_counted;

  // A request is taken into a register of its own, and the status table reads it from there. The
  // ready is a register that is high while that one is free.
  logic meas_held;
  logic meas_held_next;
  logic [SLOT_W-1:0] meas_held_slot;
  logic meas_take;

  assign meas_take = meas_status_req_valid && meas_status_req_ready;
  assign meas_held_next = meas_take || (meas_held && !read_grant[READER_MEAS]);
  assign read_req[READER_MEAS] = meas_held;
  assign read_slot[READER_MEAS] = meas_held_slot;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      meas_held             <= 1'b0;
      meas_held_slot        <= '0;
      meas_status_req_ready <= 1'b0;
    end else begin
      meas_held             <= meas_held_next;
      meas_status_req_ready <= !meas_held_next;
      if (meas_take) begin
        meas_held_slot <= meas_status_req_slot;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      meas_status_rsp_valid <= 1'b0;
      meas_status_rsp       <= '0;
    end else begin
      meas_status_rsp_valid <= rsp_valid && rsp_reader == READER_MEAS;
      if (rsp_valid && rsp_reader == READER_MEAS) begin
        meas_status_rsp.state      <= rsp_epoch.state;
        meas_status_rsp.generation <= rsp_epoch.generation;
        meas_status_rsp.valid      <= rsp_epoch.valid;
        meas_status_rsp.phase_lock <= rsp_epoch.phase_lock;
        meas_status_rsp.bit_sync   <= rsp_epoch.bit_sync;
        meas_status_rsp.sec_sync   <= rsp_epoch.sec_sync;
        meas_status_rsp.slip       <= rsp_epoch.slip;
        meas_status_rsp.cn0        <= rsp_epoch.cn0;
        meas_status_rsp.slip_count <= rsp_epoch.slip_count;
        meas_status_rsp.locked     <= rsp_epoch.locked;
        meas_status_rsp.lock_start <= rsp_epoch.lock_start;
      end
    end
  end

  // A failed read check is held two cycles, because the parity tree behind the RAM leaves no time
  // for the carry chain, and the tail sends its checks a cycle after the write. The total then
  // moves in the same cycle as the sum of a read count and a tail count would.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      read_parity_bad     <= 1'b0;
      read_parity_counted <= 1'b0;
      parity_count        <= '0;
    end else begin
      read_parity_bad     <= rsp_valid && rsp_reader == READER_MEAS && rsp_epoch_bad;
      read_parity_counted <= read_parity_bad;
      parity_count        <= parity_count + 32'(tail_parity_added) + 32'(read_parity_counted);
    end
  end

  // Per-slot late counts
  logic late_valid;
  logic [SLOT_W-1:0] late_slot;
  logic [SLOTS-1:0][31:0] late_counts;

  // The count follows its event one cycle later. The slot's count is picked as the event comes
  // in, and the increment and the write take the next cycle, so the 112-way select and the adder
  // are in different cycles. An event for the slot that is being counted takes the new count.
  logic late_counted;
  logic [SLOT_INDEX_W-1:0] late_index;
  logic [31:0] late_value;
  logic [SLOT_INDEX_W-1:0] late_slot_index;
  logic [31:0] late_value_next;

  assign late_slot_index = late_slot[SLOT_INDEX_W-1:0];

  always_comb begin
    if (late_counted && late_index == late_slot_index) begin
      late_value_next = late_value + 32'd1;
    end else begin
      late_value_next = 32'(late_slot_index) < SLOTS ? late_counts[late_slot_index] : '0;
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      late_counted <= 1'b0;
      late_index   <= '0;
      late_value   <= '0;
    end else begin
      late_counted <= late_valid && 32'(late_slot) < SLOTS;
      late_index   <= late_slot_index;
      late_value   <= late_value_next;
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      late_counts <= '0;
    end else if (late_counted) begin
      late_counts[late_index] <= late_value + 32'd1;
    end
  end

  // Host status readback: the live entry and the correlator's words for the slot
  logic host_busy;
  logic [SLOT_W-1:0] host_slot;
  logic [SLOT_INDEX_W-1:0] host_index;

  assign host_index = host_slot[SLOT_INDEX_W-1:0];
  logic host_entry_asked;
  logic host_entry_done;
  logic host_corr_asked;
  logic host_corr_done;
  logic host_corr_sample;
  bk_status_entry_t host_entry;
  logic host_entry_ok;
  bk_role_e host_role;
  logic [GEN_W-1:0] host_generation;
  logic host_config_pending;
  logic host_restart_pending;
  logic [31:0] host_late_count;

  assign read_req[READER_HOST]  = host_busy && !host_entry_asked;
  assign read_slot[READER_HOST] = host_slot;

  // The status port's slot is a register, loaded from the lookups of the next cycle, which the
  // tail and the writer know a cycle ahead. The tail goes first, then the writer, then the host.
  logic [SLOT_W-1:0] host_slot_next;

  assign host_slot_next = host_status_req_valid && !host_busy ? host_status_req_slot : host_slot;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      corr_status_slot <= '0;
    end else if (tail_lookup_next) begin
      corr_status_slot <= tail_lookup_slot;
    end else if (writer_lookup_next) begin
      corr_status_slot <= writer_slot;
    end else begin
      corr_status_slot <= host_slot_next;
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      host_busy        <= 1'b0;
      host_slot        <= '0;
      host_entry_asked <= 1'b0;
      host_entry_done  <= 1'b0;
      host_corr_asked  <= 1'b0;
      host_corr_done   <= 1'b0;
      host_corr_sample <= 1'b0;
      host_entry       <= '0;
      host_entry_ok    <= 1'b0;
    end else begin
      host_corr_sample <= host_busy && !host_corr_asked && !writer_lookup && !tail_lookup;
      if (host_status_req_valid && !host_busy) begin
        host_busy        <= 1'b1;
        host_slot        <= host_status_req_slot;
        host_entry_asked <= 1'b0;
        host_entry_done  <= 1'b0;
        host_corr_asked  <= 1'b0;
        host_corr_done   <= 1'b0;
      end else if (host_busy) begin
        if (read_grant[READER_HOST]) begin
          host_entry_asked <= 1'b1;
        end
        if (rsp_valid && rsp_reader == READER_HOST) begin
          host_entry      <= rsp_live;
          host_entry_ok   <= rsp_live_ok;
          host_entry_done <= 1'b1;
        end
        if (!host_corr_asked && !writer_lookup && !tail_lookup) begin
          host_corr_asked <= 1'b1;
        end
        if (host_corr_sample) begin
          host_corr_done <= 1'b1;
        end
        if (host_status_rsp_valid) begin
          host_busy <= 1'b0;
        end
      end
    end
  end

  // The response's words are read only while its valid is high, so their registers have no reset,
  // which makes them faster flops. The slot's late count is registered ahead of the response, so
  // that the 112-way select does not reach the port.
  always_ff @(posedge clk) begin
    host_late_count <= 32'(host_index) < SLOTS ? late_counts[host_index] : '0;
    if (host_busy && host_corr_sample) begin
      host_role            <= corr_status_role;
      host_generation      <= corr_status_generation;
      host_config_pending  <= corr_status_config_pending;
      host_restart_pending <= corr_status_restart_pending;
    end
  end

  // The response's valid is a register, loaded with the cycle in which both halves are in
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      host_status_rsp_valid <= 1'b0;
    end else begin
      host_status_rsp_valid <= host_busy && !host_status_rsp_valid &&
          (host_entry_done || (rsp_valid && rsp_reader == READER_HOST)) &&
          (host_corr_done || host_corr_sample);
    end
  end

  // Role and usable gating of the entry
  // The gating is applied to the values that the entry, its check and the role take at the next
  // edge and registered, so the response leaves from flops and shows the same word in every cycle
  // as gating the registers themselves would.
  bk_status_entry_t host_entry_next;
  logic host_entry_ok_next;
  bk_role_e host_role_next;
  slot_status_t host_gated_next;
  slot_status_t host_gated;

  always_comb begin
    logic usable;
    logic shown;
    host_entry_next = host_entry;
    host_entry_ok_next = host_entry_ok;
    host_role_next = host_role;
    if (host_busy && rsp_valid && rsp_reader == READER_HOST) begin
      host_entry_next = rsp_live;
      host_entry_ok_next = rsp_live_ok;
    end
    if (host_busy && host_corr_sample) begin
      host_role_next = corr_status_role;
    end

    usable = host_entry_ok_next &&
        (host_role_next == ROLE_SLAVE) == (host_entry_next.role == ROLE_SLAVE);
    shown = usable && host_role_next != ROLE_OFF;
    host_gated_next = '0;
    host_gated_next.state = shown ? host_entry_next.state : '0;
    host_gated_next.valid = shown && host_entry_next.valid;
    host_gated_next.phase_lock = shown && host_entry_next.phase_lock;
    host_gated_next.bit_sync = shown && host_entry_next.bit_sync;
    host_gated_next.sec_sync = shown && host_entry_next.sec_sync;
    host_gated_next.freq_lock = shown && host_entry_next.freq_lock;
    host_gated_next.cn0 = usable ? host_entry_next.cn0 : '0;
    host_gated_next.slip_count = usable ? host_entry_next.slip_count : '0;
  end

  always_ff @(posedge clk) begin
    host_gated <= host_gated_next;
  end

  always_comb begin
    host_status_rsp = host_gated;
    host_status_rsp.role = host_role;
    host_status_rsp.generation = host_generation;
    host_status_rsp.config_pending = host_config_pending;
    host_status_rsp.restart_pending = host_restart_pending;
    host_status_rsp.late_count = host_late_count;
  end

  // Event queue
  logic queue_pushed;
  logic queue_dropped;

  bk_integ_events #(
      .CFG    (CFG),
      .event_t(event_t)
  ) u_events (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .sample_index (sample_index),
      .fe_underflow (fe_underflow),
      .fe_overflow  (fe_overflow),
      .fe_valid     (fe_event_valid),
      .fe_ready     (fe_event_ready),
      .fe_event     (fe_event),
      .corr_valid   (corr_event_valid),
      .corr_ready   (corr_event_ready),
      .corr_event   (corr_event),
      .chain_valid  (chain_event_valid),
      .chain_ready  (chain_event_ready),
      .chain_event  (chain_event),
      .acq_valid    (acq_event_valid),
      .acq_ready    (acq_event_ready),
      .acq_event    (acq_event),
      .meas_valid   (meas_event_valid),
      .meas_ready   (meas_event_ready),
      .meas_event   (meas_event),
      .dma_valid    (dma_event_valid),
      .dma_ready    (dma_event_ready),
      .dma_event    (dma_event),
      .event_valid  (event_valid),
      .event_head   (event_head),
      .event_pop    (event_pop),
      .event_pushed (queue_pushed),
      .event_dropped(queue_dropped),
      .late_valid   (late_valid),
      .late_slot    (late_slot),
      .drop_count   (event_drop_count)
  );

  // The push and drop flags reach the host's interrupt bits one cycle late. The queue's grant
  // comes late in the cycle, so they are registered here instead of crossing to the host.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      event_pushed  <= 1'b0;
      event_dropped <= 1'b0;
    end else begin
      event_pushed  <= queue_pushed;
      event_dropped <= queue_dropped;
    end
  end

  // Fields and inputs used by no integrity step
  logic unused_inputs;
  assign unused_inputs = ^{
    thresholds[15:9],
    status_known,
    rsp_epoch,
    rsp_epoch_ok,
    read_grant[READER_TAIL],
    commit.start,
    commit.apply_index,
    commit.first,
    commit.second,
    host_entry_next,
    band_flag_first,
    band_flag_second
  };

`ifndef SYNTHESIS
  property p_host_status_one_request;
    @(posedge clk) disable iff (!unit_rst_n) host_status_req_valid |-> !host_busy;
  endproperty
  a_host_status_one_request :
  assert property (p_host_status_one_request);

  property p_host_status_done;
    @(posedge clk) disable iff (!unit_rst_n) host_status_rsp_valid == (host_busy &&
        host_entry_done && host_corr_done);
  endproperty
  a_host_status_done :
  assert property (p_host_status_done);

  property p_meas_ready_when_free;
    @(posedge clk) disable iff (!unit_rst_n) meas_status_req_ready |-> !meas_held;
  endproperty
  a_meas_ready_when_free :
  assert property (p_meas_ready_when_free);

  property p_meas_request_held;
    @(posedge clk) disable iff (!unit_rst_n) meas_held && !read_grant[READER_MEAS] |=> meas_held &&
        $stable(
        meas_held_slot
    );
  endproperty
  a_meas_request_held :
  assert property (p_meas_request_held);

  property p_meas_answered_after_grant;
    @(posedge clk) disable iff (!unit_rst_n) read_grant[READER_MEAS] |=> ##1 meas_status_rsp_valid;
  endproperty
  a_meas_answered_after_grant :
  assert property (p_meas_answered_after_grant);

  property p_dump_held;
    @(posedge clk) disable iff (!unit_rst_n) dump_valid && !dump_ready |=> dump_valid;
  endproperty
  a_dump_held :
  assert property (p_dump_held);

  property p_status_slot;
    @(posedge clk) disable iff (!unit_rst_n) corr_status_slot == (tail_lookup ? tail_lookup_slot :
        writer_lookup ? writer_slot : host_slot);
  endproperty
  a_status_slot :
  assert property (p_status_slot);

  property p_late_value;
    @(posedge clk) disable iff (!unit_rst_n) late_counted |-> late_value == late_counts[late_index];
  endproperty
  a_late_value :
  assert property (p_late_value);

  property p_lost_map_masters;
    @(posedge clk) disable iff (!unit_rst_n) lost_valid && lost_value |-> 32'(lost_slot) < SLOTS;
  endproperty
  a_lost_map_masters :
  assert property (p_lost_map_masters);
`endif

endmodule
