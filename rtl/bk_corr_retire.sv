// S9 of a lane visit: dump into the lane FIFO, state write-back and the epoch snapshot
//
// A single or a master dumping alone pushes its dump here. A master with a slave parks its part in
// the pair register, and the slave, one cycle later, pushes the pair dump with its own prompt. The
// state written back is the visit's new state, or zeros for a slot that is OFF or idle.
module bk_corr_retire
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter int unsigned SLOTS_PER_LANE = 28,
    parameter int unsigned LANE = 0,
    parameter type dump_t = bk_dump_t,
    parameter type snapshot_t = bk_snapshot_t,
    localparam int unsigned ADDR_W = $clog2(SLOTS_PER_LANE),
    localparam int unsigned STATE_W = $bits(slot_state_t) + 1,
    localparam int unsigned KEPT_PARTS = ($bits(slot_state_t) + PARITY_PART_W - 1) / PARITY_PART_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // The visit in S9
    // The last stage holds the whole visit, and synthesis drops the bits that are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  visit_t                           r9,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             r8_valid,
    input  logic                             r8_run_slave,
    input  logic        [        SLOT_W-1:0] r8_offset,
    input  dump_info_t                       r9_dump,
    input  end_info_t                        r9_end,
    input  logic        [    KEPT_PARTS-1:0] r9_kept_parts,
    input  accs_t                            r9_acc,
    input  logic        [  CARR_PHASE_W-1:0] r9_slave_phase,
    input  logic        [        CHIP_W-1:0] r9_master_chip,
    input  logic        [   CHIP_FRAC_W-1:0] r9_master_chip_frac,
    input  logic signed [   CARR_FREQ_W-1:0] r9_master_carr_freq,
    input  logic        [   CODE_RATE_W-1:0] r9_master_code_rate,
    // Dump FIFO pop side
    output logic                             fifo_not_empty,
    input  logic                             fifo_pop,
    output dump_t                            fifo_data,
    output logic                             overrun,
    output logic        [        SLOT_W-1:0] overrun_slot,
    output logic        [SAMPLE_INDEX_W-1:0] overrun_index,
    // State write-back
    output logic                             state_we,
    output logic        [        ADDR_W-1:0] state_waddr,
    output logic        [       STATE_W-1:0] state_wdata,
    // Snapshot
    output logic                             snapshot_valid,
    output snapshot_t                        snapshot
);

  localparam int unsigned SLOT_BASE = LANE * SLOTS_PER_LANE;

  function automatic logic [SLOT_W-1:0] global_slot(input logic [SLOT_W-1:0] offset);
    return SLOT_W'(SLOT_BASE + 32'(offset));
  endfunction

  // Dumps
  dump_t record9;
  dump_t pair_hold;
  logic pair_parked;
  logic pair_orphan;
  logic park9;
  logic push9;
  logic fifo_full;
  slot_state_t write9;

  // A slave that leaves SLAVE at once in its master's dump visit (its own commit ahead of its restart,
  // or a parity reload) does not run. The parked part then goes out alone as a single, so no dump is lost.
  assign pair_orphan = r9.valid && pair_parked && !r9.run_slave;

  always_comb begin
    record9 = '0;
    record9.slot = global_slot(r9.offset);
    record9.role = r9.pair ? ROLE_MASTER : ROLE_SINGLE;
    record9.generation = r9.st.generation;
    record9.index = r9.index;
    record9.periods = r9_dump.periods;
    record9.samples = r9_dump.samples;
    record9.degraded = r9.st.degraded;
    record9.restarted = r9.st.restarted;
    record9.early_i = r9_acc.early_i;
    record9.early_q = r9_acc.early_q;
    record9.prompt_i = r9_acc.prompt_i;
    record9.prompt_q = r9_acc.prompt_q;
    record9.late_i = r9_acc.late_i;
    record9.late_q = r9_acc.late_q;
    record9.carr_freq = r9.st.carr_freq;
    record9.code_rate = r9.st.code_rate;
    record9.sec_count = r9_dump.sec_used;
    record9.sec_sync = r9.st.sec_sync;
    record9.full_periods = r9.st.full_periods;
    if (r9.run_slave) begin
      record9 = pair_hold;
      record9.slave_i = r9_acc.prompt_i;
      record9.slave_q = r9_acc.prompt_q;
      record9.rel_freq = r9.st.rel_freq;
      record9.degraded = pair_hold.degraded || r9.st.degraded;
      record9.slave_restarted = r9.st.restarted;
    end else if (pair_orphan) begin
      record9 = pair_hold;
      record9.role = ROLE_SINGLE;
    end
  end

  assign park9 = r9.valid && r9.run_code && r9.pair && r9_dump.dump;
  assign push9 = pair_orphan ||
      (r9.valid && r9_dump.dump && (r9.run_slave || (r9.run_code && !r9.pair)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_hold   <= '0;
      pair_parked <= 1'b0;
    end else begin
      pair_parked <= park9;
      if (park9) begin
        pair_hold <= record9;
      end
    end
  end

  bk_corr_dump_fifo #(
      .DEPTH (SLOTS_PER_LANE),
      .dump_t(dump_t)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push9),
      .push_data(record9),
      .full     (fifo_full),
      .not_empty(fifo_not_empty),
      .pop      (fifo_pop),
      .pop_data (fifo_data)
  );

  assign overrun = push9 && fifo_full;
  assign overrun_index = r9.index;

  // The overrun slot is the next cycle's dump slot, formed while that visit is in S8, so the port
  // leaves from a register and not from the pair select behind the widely loaded r9 offset
  logic hold_next;
  logic [SLOT_W-1:0] hold_slot_next;

  assign hold_next = r8_run_slave || (r8_valid && park9);
  assign hold_slot_next = park9 ? record9.slot : pair_hold.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_slot <= global_slot('0);
    end else begin
      overrun_slot <= hold_next ? hold_slot_next : global_slot(r8_offset);
    end
  end
  // State written back
  always_comb begin
    write9 = r9.st;
    write9.acc = r9_acc;
    if (r9_dump.dump) begin
      write9.acc = '0;
      write9.degraded = 1'b0;
      write9.restarted = 1'b0;
    end
    if (!r9.run_code && !r9.run_slave && !r9.hold) begin
      write9 = '0;
    end
    if (r9_end.zero) begin
      write9 = '0;
    end else if (r9_end.slave_init) begin
      write9 = '0;
      write9.rel_freq = r9_end.rel_freq;
      write9.restarted = 1'b1;
    end
  end

  // The parity of the word written back starts from the parities of its kept fields, which S8
  // formed, and is then picked the way write9 is, so the wide selects do not precede a parity tree
  logic parity9;

  always_comb begin
    parity9 = ^r9_kept_parts;
    if (!r9_dump.dump) begin
      parity9 = parity9 ^ (^r9_acc) ^ r9.st.degraded ^ r9.st.restarted;
    end
    if (!r9.run_code && !r9.run_slave && !r9.hold) begin
      parity9 = 1'b0;
    end
    if (r9_end.zero) begin
      parity9 = 1'b0;
    end else if (r9_end.slave_init) begin
      parity9 = ~(^r9_end.rel_freq);
    end
  end

  assign state_we = r9.valid;
  assign state_waddr = ADDR_W'(r9.offset);
  assign state_wdata = {parity9, write9};

  // Snapshots leave through a register
  snapshot_t snapshot_next;

  always_comb begin
    snapshot_next = '0;
    snapshot_next.slot = global_slot(r9.offset);
    snapshot_next.role = r9.role;
    snapshot_next.restarted = r9.st.restarted && !r9_dump.dump;
    if (r9.run_code) begin
      snapshot_next.chip = r9.st.chip;
      snapshot_next.chip_frac = r9.st.chip_frac;
      snapshot_next.carr_phase = r9.st.carr_phase;
      snapshot_next.carr_freq = r9.st.carr_freq;
      snapshot_next.code_rate = r9.st.code_rate;
    end else if (r9.run_slave) begin
      snapshot_next.chip = r9_master_chip;
      snapshot_next.chip_frac = r9_master_chip_frac;
      snapshot_next.carr_phase = r9_slave_phase;
      snapshot_next.carr_freq = r9_master_carr_freq;
      snapshot_next.code_rate = r9_master_code_rate;
      snapshot_next.rel_phase = r9.st.rel_phase;
    end else if (r9.hold) begin
      snapshot_next.rel_phase = r9.st.rel_phase;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_valid <= 1'b0;
      snapshot <= '0;
    end else begin
      snapshot_valid <= r9.valid && r9.snap;
      if (r9.valid && r9.snap) begin
        snapshot <= snapshot_next;
      end
    end
  end

`ifndef SYNTHESIS
  property p_write_parity;
    @(posedge clk) disable iff (!rst_n) r9.valid |-> parity9 == ^write9;
  endproperty
  a_write_parity :
  assert property (p_write_parity);

  property p_overrun_slot_is_dump_slot;
    @(posedge clk) disable iff (!rst_n) overrun_slot == record9.slot;
  endproperty
  a_overrun_slot_is_dump_slot :
  assert property (p_overrun_slot_is_dump_slot);

  // A pair dump always finds the master's part held one cycle earlier
  property p_pair_dump_held;
    @(posedge clk) disable iff (!rst_n) push9 && (r9.run_slave || pair_orphan) |->
        pair_hold.index == r9.index && pair_hold.slot == global_slot(
        r9.offset - 1'b1
    );
  endproperty
  a_pair_dump_held :
  assert property (p_pair_dump_held);

  property p_parked_dump_leaves;
    @(posedge clk) disable iff (!rst_n) r9.valid && r9.run_code && r9.pair && r9_dump.dump |=>
        push9 && ((r9.run_slave && r9_dump.dump) || pair_orphan);
  endproperty
  a_parked_dump_leaves :
  assert property (p_parked_dump_leaves);

  // The odd slot cannot dump in the visit it leaves SLAVE, so it never pushes beside the orphan
  property p_orphan_alone;
    @(posedge clk) disable iff (!rst_n) pair_orphan |-> !r9_dump.dump;
  endproperty
  a_orphan_alone :
  assert property (p_orphan_alone);

  // Restart mark: a restart visit never dumps, so its set never meets a dump's clear
  property p_restart_no_dump;
    @(posedge clk) disable iff (!rst_n) r9.valid && r9.fill |-> !r9_dump.dump;
  endproperty
  a_restart_no_dump :
  assert property (p_restart_no_dump);

  // A marked master always has a marked slave in its pair dump
  property p_pair_mark;
    @(posedge clk) disable iff (!rst_n) push9 && r9.run_slave && pair_hold.restarted |->
        r9.st.restarted;
  endproperty
  a_pair_mark :
  assert property (p_pair_mark);
`endif

endmodule
