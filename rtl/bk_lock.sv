// Lock detector: PLI, C/N0, frequency lock, bit and secondary-code sync, navigation symbols
//
// The head pushes each job's context here when bk_loop takes the job, and we pair it with the loop
// result when that comes out. A job runs as one or two parts (master or single, then its slave a cycle
// later) through the lock pipeline, and the finished lock result waits in one of two job entries
// until the integrity tail takes it. Symbols go to the navigation packet builder.
module bk_lock
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type ctx_t = bk_ctx_t,
    parameter type loop_out_t = bk_loop_out_t,
    parameter type result_t = bk_lock_result_t,
    parameter type record_t = bk_record_t,
    parameter type sec_entry_t = bk_sec_entry_t
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    input ctx_t ctx,

    input  logic      loop_valid,
    output logic      loop_ready,
    input  loop_out_t loop_out,

    output logic    result_valid,
    input  logic    result_ready,
    output result_t result,

    input logic       [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds,
    input sec_entry_t [    NUM_SEC_ENTRIES-1:0]       sec_table,

    output logic    nav_valid,
    input  logic    nav_ready,
    output record_t nav_packet,

    output logic [31:0] nav_drop_count,
    output logic [31:0] parity_count
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_PTR_W = $clog2(CTX_DEPTH);
  localparam int unsigned ENTRIES = 2;

  // Threshold words, registered at the port because they feed deep compares in the pipeline. A
  // write takes effect one cycle later, which software cannot tell from a write a cycle later.
  bk_limits_t limits;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      limits <= unpack_limits('0);
    end else begin
      limits <= unpack_limits(thresholds[8:0]);
    end
  end

  // Words 9 to 15 are reserved, and the loop output fields below are used by no lock step
  logic unused_inputs;
  assign unused_inputs = ^{thresholds[15:9], loop_out.role, loop_out.index, loop_out.code_disc,
                           loop_out.prompt_angle};

  // Context queue, in step with the jobs held by bk_loop
  ctx_t ctx_queue[CTX_DEPTH];
  logic [CTX_PTR_W-1:0] ctx_head;
  logic [CTX_PTR_W-1:0] ctx_tail;
  logic [CTX_PTR_W:0] ctx_level;
  ctx_t job_ctx;
  logic take;
  logic pop;
  logic [CTX_PTR_W:0] ctx_level_next;

  assign ctx_level_next = ctx_level + (CTX_PTR_W + 1)'(ctx_valid) - (CTX_PTR_W + 1)'(take);

  assign job_ctx = ctx_queue[ctx_head];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      ctx_head  <= '0;
      ctx_tail  <= '0;
      ctx_level <= '0;
    end else begin
      if (ctx_valid) begin
        ctx_tail <= ctx_tail + 1'b1;
      end
      if (take) begin
        ctx_head <= ctx_head + 1'b1;
      end
      ctx_level <= ctx_level_next;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      ctx_queue[ctx_tail] <= ctx;
    end
  end

  // Job entries
  result_t [ENTRIES-1:0] entry;
  logic [ENTRIES-1:0] entry_busy;
  logic [ENTRIES-1:0] master_done;
  logic [ENTRIES-1:0] slave_done;
  logic alloc;
  logic out_tag;
  logic slave_issue;
  bk_lock_part_t slave_part;
  logic issue_valid;
  bk_lock_part_t issue;
  logic entry_complete;

  logic done_valid;
  logic done_tag;
  logic done_slave;
  bk_part_result_t done_result;
  logic done_freq_lock;
  logic done_bit_sync;
  logic done_sec_sync;
  logic done_sync;
  logic [PERIODS_W-1:0] done_epoch_adjust;
  logic [SEC_LEN_W-1:0] done_sec_adjust;
  logic row_error;
  logic word_valid;
  logic [SLOT_W-1:0] word_slot;
  logic [2:0] word_index;
  logic [63:0] word_data;
  logic close_valid;
  logic [SLOT_W-1:0] close_slot;
  logic [SLOT_W-1:0] close_slot_ahead;
  logic [5:0] close_count;
  logic [SAMPLE_INDEX_W-1:0] close_index;
  logic [7:0] close_dumps;
  logic close_bit_sync;
  logic close_sec_sync;

  // Loop ready, a register
  // It is loaded with the room of the next cycle: a queued context, a free entry at the next
  // allocation and no slave part to issue. A ready formed from ctx_level after the register reached
  // the port too early for hold at BC.
  logic [ENTRIES-1:0] entry_busy_next;
  logic alloc_next;
  logic loop_room;

  always_comb begin
    entry_busy_next = entry_busy;
    if (take) begin
      entry_busy_next[alloc] = 1'b1;
    end
    if (pop) begin
      entry_busy_next[out_tag] = 1'b0;
    end
  end

  assign alloc_next = alloc ^ take;
  assign loop_room = ctx_level_next != '0 && !entry_busy_next[alloc_next] && !(take && job_ctx.pair);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      loop_ready <= 1'b0;
    end else begin
      loop_ready <= loop_room;
    end
  end

  assign take = loop_valid && loop_ready;

  // Parts of the taken job
  always_comb begin
    bk_lock_part_t master;
    master = '0;
    master.tag = alloc;
    master.slave = 1'b0;
    master.slot = job_ctx.slot;
    master.restart = job_ctx.master_restart;
    master.head_state = job_ctx.master_state;
    master.mag = loop_out.prompt_mag;
    master.disc = loop_out.carr_disc;
    master.freq_disc = loop_out.freq_disc;
    master.prompt_i = job_ctx.prompt_i;
    master.periods = job_ctx.periods;
    master.samples = job_ctx.samples;
    master.degraded = job_ctx.degraded;
    master.sec_count = job_ctx.sec_count;
    master.sec_enable = job_ctx.sec_enable;
    master.sec_index = job_ctx.sec_index;
    master.cfg_periods = job_ctx.cfg_periods;
    master.index = job_ctx.index;
    issue = slave_issue ? slave_part : master;
    issue_valid = take || slave_issue;
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      slave_issue <= 1'b0;
      slave_part  <= '0;
    end else begin
      slave_issue <= take && job_ctx.pair;
      if (take) begin
        slave_part            <= issue;
        slave_part.slave      <= 1'b1;
        slave_part.slot       <= job_ctx.slot + SLOT_W'(1);
        slave_part.restart    <= job_ctx.slave_restart;
        slave_part.head_state <= job_ctx.slave_state;
        slave_part.pli_hold   <= job_ctx.slave_pli_hold;
        slave_part.mag        <= loop_out.slave_mag;
        slave_part.disc       <= loop_out.rel_disc;
        slave_part.freq_disc  <= '0;
        slave_part.sec_enable <= 1'b0;
      end
    end
  end

  bk_lock_part #(
      .CFG        (CFG),
      .sec_entry_t(sec_entry_t)
  ) u_part (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .limits           (limits),
      .sec_table        (sec_table),
      .done_valid       (done_valid),
      .done_tag         (done_tag),
      .done_slave       (done_slave),
      .done_result      (done_result),
      .done_freq_lock   (done_freq_lock),
      .done_bit_sync    (done_bit_sync),
      .done_sec_sync    (done_sec_sync),
      .done_sync        (done_sync),
      .done_epoch_adjust(done_epoch_adjust),
      .done_sec_adjust  (done_sec_adjust),
      .row_error        (row_error),
      .word_valid       (word_valid),
      .word_slot        (word_slot),
      .word_index       (word_index),
      .word_data        (word_data),
      .close_valid      (close_valid),
      .close_slot       (close_slot),
      .close_slot_ahead (close_slot_ahead),
      .close_count      (close_count),
      .close_index      (close_index),
      .close_dumps      (close_dumps),
      .close_bit_sync   (close_bit_sync),
      .close_sec_sync   (close_sec_sync)
  );

  // Entry fill and hand-over
  assign entry_complete = entry_busy[out_tag] && master_done[out_tag] &&
      (slave_done[out_tag] || !entry[out_tag].ctx.pair);

  // Registered head of the entries
  // The result port shows entry[out_tag] from registers of its own, which take the same writes as
  // the entries, so the wide select by out_tag ends at a register instead of the port. The head is
  // built from the entries alone and nothing inside reads it back, so its register drives only the
  // port and is placed near the pins.
  logic head_tag;
  logic head_new;
  logic head_master_done;
  logic head_slave_done;
  logic head_complete;
  result_t head_next;

  assign pop = result_valid && result_ready;
  assign head_tag = out_tag ^ pop;
  assign head_new = take && alloc == head_tag;

  always_comb begin
    head_master_done = !head_new && master_done[head_tag];
    head_slave_done  = !head_new && slave_done[head_tag];
    if (done_valid && done_tag == head_tag) begin
      if (done_slave) begin
        head_slave_done = 1'b1;
      end else begin
        head_master_done = 1'b1;
      end
    end
    head_complete = (head_new || entry_busy[head_tag]) && head_master_done &&
        (head_slave_done || !(head_new ? job_ctx.pair : entry[head_tag].ctx.pair));
  end

  always_comb begin
    head_next = entry[head_tag];
    if (head_new) begin
      head_next.ctx              = job_ctx;
      head_next.carr_freq        = loop_out.carr_freq;
      head_next.code_rate        = loop_out.code_rate;
      head_next.rel_freq         = loop_out.rel_freq;
      head_next.rel_phase_step   = loop_out.rel_phase_step;
      head_next.rel_disc         = loop_out.rel_disc;
      head_next.loop_state_error = loop_out.state_error;
      head_next.slave            = '0;
    end
    if (done_valid && done_tag == head_tag) begin
      if (done_slave) begin
        head_next.slave = done_result;
      end else begin
        head_next.master       = done_result;
        head_next.freq_lock    = done_freq_lock;
        head_next.bit_sync     = done_bit_sync;
        head_next.sec_sync     = done_sec_sync;
        head_next.sync         = done_sync;
        head_next.epoch_adjust = done_epoch_adjust;
        head_next.sec_adjust   = done_sec_adjust;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= head_complete;
    end
  end

  // The head's data needs no reset, as result_valid guards it
  always_ff @(posedge clk) begin
    result <= head_next;
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      entry_busy  <= '0;
      master_done <= '0;
      slave_done  <= '0;
      alloc       <= 1'b0;
      out_tag     <= 1'b0;
    end else begin
      if (take) begin
        entry_busy[alloc]  <= 1'b1;
        master_done[alloc] <= 1'b0;
        slave_done[alloc]  <= 1'b0;
        alloc              <= !alloc;
      end
      if (done_valid) begin
        if (done_slave) begin
          slave_done[done_tag] <= 1'b1;
        end else begin
          master_done[done_tag] <= 1'b1;
        end
      end
      if (result_valid && result_ready) begin
        entry_busy[out_tag] <= 1'b0;
        out_tag             <= !out_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entry[alloc].ctx              <= job_ctx;
      entry[alloc].carr_freq        <= loop_out.carr_freq;
      entry[alloc].code_rate        <= loop_out.code_rate;
      entry[alloc].rel_freq         <= loop_out.rel_freq;
      entry[alloc].rel_phase_step   <= loop_out.rel_phase_step;
      entry[alloc].rel_disc         <= loop_out.rel_disc;
      entry[alloc].loop_state_error <= loop_out.state_error;
      entry[alloc].slave            <= '0;
    end
    if (done_valid) begin
      if (done_slave) begin
        entry[done_tag].slave <= done_result;
      end else begin
        entry[done_tag].master       <= done_result;
        entry[done_tag].freq_lock    <= done_freq_lock;
        entry[done_tag].bit_sync     <= done_bit_sync;
        entry[done_tag].sec_sync     <= done_sec_sync;
        entry[done_tag].sync         <= done_sync;
        entry[done_tag].epoch_adjust <= done_epoch_adjust;
        entry[done_tag].sec_adjust   <= done_sec_adjust;
      end
    end
  end

  // Navigation packets
  bk_lock_nav #(
      .CFG     (CFG),
      .record_t(record_t)
  ) u_nav (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .word_valid      (word_valid),
      .word_slot       (word_slot),
      .word_index      (word_index),
      .word_data       (word_data),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_slot_ahead(close_slot_ahead),
      .close_count     (close_count),
      .close_index     (close_index),
      .close_dumps     (close_dumps),
      .close_bit_sync  (close_bit_sync),
      .close_sec_sync  (close_sec_sync),
      .nav_valid       (nav_valid),
      .nav_ready       (nav_ready),
      .nav_packet      (nav_packet),
      .drop_count      (nav_drop_count)
  );

  // Row parity count
  // The count plus one is formed apart from the row error, which arrives late from the parity tree
  // and then only picks. keep stops synthesis from folding the error into the carry chain.
  (* keep *) logic [31:0] parity_count_next;

  assign parity_count_next = parity_count + 32'd1;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      parity_count <= '0;
    end else if (row_error) begin
      parity_count <= parity_count_next;
    end
  end

`ifndef SYNTHESIS
  // bk_loop never holds more than four jobs, so contexts never overflow
  property p_ctx_no_overflow;
    @(posedge clk) disable iff (!unit_rst_n) ctx_valid |-> ctx_level < (CTX_PTR_W + 1)'(CTX_DEPTH) || take;
  endproperty
  a_ctx_no_overflow :
  assert property (p_ctx_no_overflow);

  property p_result_matches_context;
    @(posedge clk) disable iff (!unit_rst_n) take |-> loop_out.slot == job_ctx.slot &&
        loop_out.generation == job_ctx.generation;
  endproperty
  a_result_matches_context :
  assert property (p_result_matches_context);

  property p_loop_ready_is_room;
    @(posedge clk) disable iff (!unit_rst_n) loop_ready == (ctx_level != '0 &&
        !entry_busy[alloc] && !slave_issue);
  endproperty
  a_loop_ready_is_room :
  assert property (p_loop_ready_is_room);

  // The registered head equals the entry that out_tag names
  property p_head_valid;
    @(posedge clk) disable iff (!unit_rst_n) result_valid == entry_complete;
  endproperty
  a_head_valid :
  assert property (p_head_valid);

  property p_head_is_entry;
    @(posedge clk) disable iff (!unit_rst_n) result_valid |-> result == entry[out_tag];
  endproperty
  a_head_is_entry :
  assert property (p_head_is_entry);

  property p_result_held;
    @(posedge clk) disable iff (!unit_rst_n) result_valid && !result_ready |=> result_valid && $stable(
        result
    );
  endproperty
  a_result_held :
  assert property (p_result_held);

  property p_done_into_busy_entry;
    @(posedge clk) disable iff (!unit_rst_n) done_valid |-> entry_busy[done_tag];
  endproperty
  a_done_into_busy_entry :
  assert property (p_done_into_busy_entry);
`endif

endmodule
