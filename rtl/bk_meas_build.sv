// Record building of one epoch, with a band-check pass and then one record per active slot
//
// The first pass reads every slave's relative phase from the snapshot buffer and sends it to the
// between-band check, closed by an end marker, leaving out slaves marked restarted. Once the
// verdict is back, the second pass walks the slots in order and asks the status port for each
// active one. Each response reads that slot's snapshot, and two cycles later the record enters a
// small output FIFO. Requests are only made with room reserved in the FIFO, because responses
// cannot be held back.
module bk_meas_build
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type snapshot_t = bk_snapshot_t,
    parameter type record_t = bk_record_t,
    parameter type status_t = bk_meas_status_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE,
    localparam int unsigned OFFSET_W = SLOTS_PER_LANE > 1 ? $clog2(SLOTS_PER_LANE) : 1,
    localparam int unsigned MAP_INDEX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic                      taken,
    input logic                      start,
    input logic [SAMPLE_INDEX_W-1:0] epoch,
    input logic [         SLOTS-1:0] active_map,
    input logic [         SLOTS-1:0] slave_map,

    output logic                     snap_read,
    output logic      [  LANE_W-1:0] snap_lane,
    output logic      [OFFSET_W-1:0] snap_offset,
    input  snapshot_t                snap_data,

    output logic                          band_valid,
    input  logic                          band_ready,
    output logic        [     SLOT_W-1:0] band_slot,
    output logic signed [REL_PHASE_W-1:0] band_phase,
    output logic                          band_end,
    input  logic                          verdict_valid,
    input  logic        [      SLOTS-1:0] verdict_slip,

    output logic                 status_req_valid,
    input  logic                 status_req_ready,
    output logic    [SLOT_W-1:0] status_req_slot,
    input  logic                 status_rsp_valid,
    input  status_t              status_rsp,

    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    output logic pending,
    output logic building,
    output logic record_built
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_PHASES,
    BUILD_PHASE_END,
    BUILD_PHASE_CLOSE,
    BUILD_VERDICT,
    BUILD_RECORDS,
    BUILD_DRAIN
  } build_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [LANE_W-1:0] lane;
    logic [OFFSET_W-1:0] offset;
    logic band_slip;
  } tag_t;

  // {carry, sum} of two HALF_W-bit words with the carries from a parallel prefix (Kogge-Stone).
  // Synthesis builds these sums as ripple adders, which came close to the clock.
  function automatic logic [HALF_W:0] prefix_add(input logic [HALF_W-1:0] a,
                                                 input logic [HALF_W-1:0] b, input logic carry_in);
    logic [HALF_W-1:0] generate_bits;
    logic [HALF_W-1:0] propagate_bits;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    // Downward within a level, so each node reads its partner from the level before
    for (int unsigned distance = 1; distance < HALF_W; distance = distance * 2) begin
      for (int unsigned k = HALF_W - 1; k >= distance; k--) begin
        generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-distance]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-distance];
      end
    end
    return {generate_bits[HALF_W-1], a ^ b ^ {generate_bits[HALF_W-2:0], carry_in}};
  endfunction

  build_state_e state;

  // Slot walk
  logic [SLOT_W-1:0] scan_slot;
  logic [MAP_INDEX_W-1:0] map_index;
  logic [2**MAP_INDEX_W-1:0] active_padded;
  logic [2**MAP_INDEX_W-1:0] slave_padded;
  logic [2**MAP_INDEX_W-1:0] verdict_padded;
  logic [LANE_W-1:0] scan_lane;
  logic [OFFSET_W-1:0] scan_offset;
  logic scan_last;
  logic scan_step;
  logic scan_reset;

  // Band pass
  logic phase_read;
  logic phase_pending;
  logic [SLOT_W-1:0] phase_slot;
  logic band_free;
  logic load_end;

  // Record pass
  logic [SLOTS-1:0] verdict_q;
  logic request_load;
  logic [FILL_W-1:0] reserved;
  tag_t request_tag;
  tag_t [DEPTH-1:0] tags;
  logic [PTR_W-1:0] tag_write;
  logic [PTR_W-1:0] tag_read;
  tag_t tag_head;

  // Record pipeline
  logic first_valid;
  status_t first_status;
  logic [SLOT_W-1:0] first_slot;
  logic first_band_slip;
  logic second_valid;
  status_t second_status;
  logic [SLOT_W-1:0] second_slot;
  logic second_band_slip;
  snapshot_t second_snap;
  logic [HALF_W:0] lock_low;
  logic [HALF_W-1:0] lock_high;
  record_t built;

  // Output FIFO
  record_t [DEPTH-1:0] entries;
  logic [PTR_W-1:0] entry_write;
  logic [PTR_W-1:0] entry_read;
  logic [FILL_W-1:0] fill;
  logic record_taken;

  assign building = state != BUILD_IDLE;
  assign scan_last = scan_slot == SLOT_W'(SLOTS - 1);
  assign map_index = scan_slot[MAP_INDEX_W-1:0];
  assign band_free = !band_valid || band_ready;
  assign record_taken = record_valid && record_ready;

  // Maps padded to a power of two, so the walk index never reads past them
  always_comb begin
    active_padded = '0;
    slave_padded = '0;
    verdict_padded = '0;
    active_padded[SLOTS-1:0] = active_map;
    slave_padded[SLOTS-1:0] = slave_map;
    verdict_padded[SLOTS-1:0] = verdict_q;
  end

  // Pass control
  always_comb begin
    phase_read = 1'b0;
    request_load = 1'b0;
    scan_step = 1'b0;
    load_end = 1'b0;
    case (state)
      BUILD_PHASES: begin
        phase_read = slave_padded[map_index] && !phase_pending && band_free;
        scan_step  = !slave_padded[map_index] || phase_read;
      end
      BUILD_PHASE_END: load_end = !phase_pending && band_free;
      BUILD_RECORDS: begin
        request_load = active_padded[map_index] && (!status_req_valid || status_req_ready) &&
            reserved < FILL_W'(DEPTH);
        scan_step = !active_padded[map_index] || request_load;
      end
      default: ;
    endcase
  end

  assign scan_reset = start || (state == BUILD_VERDICT && verdict_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= BUILD_IDLE;
      pending   <= 1'b0;
      verdict_q <= '0;
    end else begin
      if (taken) begin
        pending <= 1'b1;
      end
      case (state)
        BUILD_IDLE: begin
          if (start) begin
            state <= BUILD_PHASES;
          end
        end
        BUILD_PHASES: begin
          if (scan_step && scan_last) begin
            state <= BUILD_PHASE_END;
          end
        end
        BUILD_PHASE_END: begin
          if (load_end) begin
            state <= BUILD_PHASE_CLOSE;
          end
        end
        BUILD_PHASE_CLOSE: begin
          if (band_valid && band_ready) begin
            state <= BUILD_VERDICT;
          end
        end
        BUILD_VERDICT: begin
          if (verdict_valid) begin
            verdict_q <= verdict_slip;
            state <= BUILD_RECORDS;
          end
        end
        BUILD_RECORDS: begin
          if (scan_step && scan_last) begin
            state <= BUILD_DRAIN;
          end
        end
        BUILD_DRAIN: begin
          if (!status_req_valid && reserved == '0) begin
            state   <= BUILD_IDLE;
            pending <= 1'b0;
          end
        end
        default: state <= BUILD_IDLE;
      endcase
    end
  end

  // Slot walk, lane and offset kept beside the slot so nothing divides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_slot   <= '0;
      scan_lane   <= '0;
      scan_offset <= '0;
    end else if (scan_reset) begin
      scan_slot   <= '0;
      scan_lane   <= '0;
      scan_offset <= '0;
    end else if (scan_step && !scan_last) begin
      scan_slot <= scan_slot + 1'b1;
      if (scan_offset == OFFSET_W'(SLOTS_PER_LANE - 1)) begin
        scan_offset <= '0;
        scan_lane   <= scan_lane + 1'b1;
      end else begin
        scan_offset <= scan_offset + 1'b1;
      end
    end
  end

  // Band check stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_pending <= 1'b0;
      phase_slot    <= '0;
      band_valid    <= 1'b0;
      band_slot     <= '0;
      band_phase    <= '0;
      band_end      <= 1'b0;
    end else begin
      phase_pending <= phase_read;
      if (phase_read) begin
        phase_slot <= scan_slot;
      end
      if (phase_pending && !snap_data.restarted) begin
        band_valid <= 1'b1;
        band_slot  <= phase_slot;
        band_phase <= snap_data.rel_phase;
        band_end   <= 1'b0;
      end else if (load_end) begin
        band_valid <= 1'b1;
        band_slot  <= '0;
        band_phase <= '0;
        band_end   <= 1'b1;
      end else if (band_ready) begin
        band_valid <= 1'b0;
      end
    end
  end

  // Status requests
  always_comb begin
    request_tag.slot = scan_slot;
    request_tag.lane = scan_lane;
    request_tag.offset = scan_offset;
    request_tag.band_slip = verdict_padded[map_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_req_valid <= 1'b0;
      status_req_slot  <= '0;
      reserved         <= '0;
      tag_write        <= '0;
      tag_read         <= '0;
      tags             <= '0;
    end else begin
      if (request_load) begin
        status_req_valid <= 1'b1;
        status_req_slot  <= scan_slot;
        tags[tag_write]  <= request_tag;
        tag_write        <= tag_write + 1'b1;
      end else if (status_req_ready) begin
        status_req_valid <= 1'b0;
      end
      if (status_rsp_valid) begin
        tag_read <= tag_read + 1'b1;
      end
      reserved <= reserved + FILL_W'(request_load) - FILL_W'(record_taken);
    end
  end

  assign tag_head = tags[tag_read];

  // Snapshot reads, at the walk in the band pass and at each response in the record pass
  // Responses come only in the record pass and its drain, so the pass picks the address and the
  // response only enables the read. Picked by the response, the address put status_rsp_valid on
  // every address pin of the banks.
  logic record_pass;

  assign record_pass = state == BUILD_RECORDS || state == BUILD_DRAIN;
  assign snap_read   = phase_read || status_rsp_valid;
  assign snap_lane   = record_pass ? tag_head.lane : scan_lane;
  assign snap_offset = record_pass ? tag_head.offset : scan_offset;

  // The top bit of lock_low is the borrow of the low half, as in a plain subtraction
  logic [  HALF_W:0] low_sum;
  logic [  HALF_W:0] difference_low;
  logic [HALF_W-1:0] high_sum;

  assign low_sum = prefix_add(epoch[HALF_W-1:0], ~first_status.lock_start[HALF_W-1:0], 1'b1);
  assign difference_low = {!low_sum[HALF_W], low_sum[HALF_W-1:0]};
  assign high_sum = HALF_W'(prefix_add(
      epoch[SAMPLE_INDEX_W-1:HALF_W],
      ~second_status.lock_start[SAMPLE_INDEX_W-1:HALF_W],
      !lock_low[HALF_W]
  ));
  assign lock_high = high_sum;

  // Record pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid      <= 1'b0;
      first_status     <= '0;
      first_slot       <= '0;
      first_band_slip  <= 1'b0;
      second_valid     <= 1'b0;
      second_status    <= '0;
      second_slot      <= '0;
      second_band_slip <= 1'b0;
      second_snap      <= '0;
      lock_low         <= '0;
    end else begin
      // The first stage loads in every cycle and counts only with first_valid, which keeps
      // status_rsp_valid off its enables
      first_valid     <= status_rsp_valid;
      second_valid    <= first_valid;
      first_status    <= status_rsp;
      first_slot      <= tag_head.slot;
      first_band_slip <= tag_head.band_slip;
      if (first_valid) begin
        second_status    <= first_status;
        second_slot      <= first_slot;
        second_band_slip <= first_band_slip;
        second_snap      <= snap_data;
        lock_low         <= difference_low;
      end
    end
  end

  always_comb begin
    built = '0;
    built.word0[SAMPLE_INDEX_W-1:0] = epoch;
    built.word0[54:48] = second_slot;
    built.word0[57:56] = second_snap.role;
    built.word1[31:0] = second_snap.chip_frac;
    built.word1[45:32] = second_snap.chip;
    built.word2 = second_snap.carr_phase;
    built.word3[31:0] = second_snap.carr_freq;
    built.word3[63:32] = second_snap.code_rate;
    if (second_snap.role == ROLE_SLAVE) begin
      built.word4 = {
        {(64 - REL_PHASE_W) {second_snap.rel_phase[REL_PHASE_W-1]}}, second_snap.rel_phase
      };
    end
    built.word5[15:0]  = second_status.cn0;
    built.word5[63:32] = second_status.slip_count;
    if (second_status.locked) begin
      built.word6[SAMPLE_INDEX_W-1:0] = {lock_high, lock_low[HALF_W-1:0]};
    end
    built.word7[0] = second_status.valid && !second_snap.restarted;
    built.word7[1] = second_status.slip || second_band_slip ||
        (second_snap.role == ROLE_SLAVE && second_snap.restarted);
    built.word7[2] = second_status.phase_lock;
    built.word7[3] = second_status.bit_sync;
    built.word7[4] = second_status.sec_sync;
    built.word7[10:8] = second_status.state;
    built.word7[15:12] = second_status.generation;
  end

  assign record_built = second_valid;

  // Output FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_write <= '0;
      entry_read  <= '0;
      fill        <= '0;
    end else begin
      if (second_valid) begin
        entry_write <= entry_write + 1'b1;
      end
      if (record_taken) begin
        entry_read <= entry_read + 1'b1;
      end
      fill <= fill + FILL_W'(second_valid) - FILL_W'(record_taken);
    end
  end

  // Entries need no reset, as fill guards them
  always_ff @(posedge clk) begin
    if (second_valid) begin
      entries[entry_write] <= built;
    end
  end

  // Head of the FIFO, registered so that the record port comes from a flop. It follows the entry
  // that the read pointer will name after this cycle, or the record written there now. Both the
  // entry at the pointer and the one behind it are formed, and the ready only picks between them.
  logic [PTR_W-1:0] read_behind;
  record_t record_stay;
  record_t record_advance;

  assign read_behind = entry_read + 1'b1;
  assign record_stay = second_valid && entry_write == entry_read ? built : entries[entry_read];
  assign record_advance = second_valid && entry_write == read_behind ? built : entries[read_behind];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record <= '0;
    end else begin
      record <= record_taken ? record_advance : record_stay;
    end
  end

  assign record_valid = fill != '0;

`ifndef SYNTHESIS
  property p_band_held;
    @(posedge clk) disable iff (!rst_n) band_valid && !band_ready |=> band_valid && $stable(
        {band_slot, band_phase, band_end}
    );
  endproperty
  a_band_held :
  assert property (p_band_held);

  // A restarted slave is left out and leaves the port idle for the next read
  property p_restarted_skipped;
    @(posedge clk) disable iff (!rst_n) phase_pending && snap_data.restarted |=> !band_valid;
  endproperty
  a_restarted_skipped :
  assert property (p_restarted_skipped);

  property p_status_req_held;
    @(posedge clk) disable iff (!rst_n)
        status_req_valid && !status_req_ready |=> status_req_valid && $stable(
        status_req_slot
    );
  endproperty
  a_status_req_held :
  assert property (p_status_req_held);

  property p_record_held;
    @(posedge clk) disable iff (!rst_n) record_valid && !record_ready |=> record_valid && $stable(
        record
    );
  endproperty
  a_record_held :
  assert property (p_record_held);

  // Responses only for requests taken, and records in slot order within an epoch
  logic [FILL_W-1:0] asked;
  logic [SLOT_W-1:0] last_slot;
  logic any_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked      <= '0;
      last_slot  <= '0;
      any_record <= 1'b0;
    end else begin
      asked <= asked + FILL_W'(status_req_valid && status_req_ready) - FILL_W'(status_rsp_valid);
      if (start) begin
        any_record <= 1'b0;
      end else if (second_valid) begin
        any_record <= 1'b1;
        last_slot  <= second_slot;
      end
    end
  end

  property p_response_expected;
    @(posedge clk) disable iff (!rst_n) status_rsp_valid |-> asked != '0;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_records_in_slot_order;
    @(posedge clk) disable iff (!rst_n) second_valid && any_record |-> second_slot > last_slot;
  endproperty
  a_records_in_slot_order :
  assert property (p_records_in_slot_order);

  // The buffer holds the slot that was asked for
  property p_snapshot_matches_slot;
    @(posedge clk) disable iff (!rst_n) second_valid |-> second_snap.slot == second_slot;
  endproperty
  a_snapshot_matches_slot :
  assert property (p_snapshot_matches_slot);

  property p_reserved_bounded;
    @(posedge clk) disable iff (!rst_n) 32'(reserved) <= DEPTH && fill <= reserved;
  endproperty
  a_reserved_bounded :
  assert property (p_reserved_bounded);

  property p_verdict_expected;
    @(posedge clk) disable iff (!rst_n) verdict_valid |-> state == BUILD_VERDICT;
  endproperty
  a_verdict_expected :
  assert property (p_verdict_expected);

  property p_start_when_idle;
    @(posedge clk) disable iff (!rst_n) start |-> state == BUILD_IDLE && pending;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

`endif

endmodule
