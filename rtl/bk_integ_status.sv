// Status table and its epoch copy, with one shared read port and the chain tail as the only writer
//
// Both RAMs are read at one address in the same cycle, so every reader gets the live entry and the
// copy together and can pick the status as of the last epoch without a race against the tail. Reads
// are granted one per cycle in a fixed order and answered in the next cycle, tagged with the reader.
// The between-band check takes only a clean flag as of the epoch, one cycle after its response.
module bk_integ_status
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_READERS-1:0]             read_req,
    input  logic [NUM_READERS-1:0][SLOT_W-1:0] read_slot,
    output logic [NUM_READERS-1:0]             read_grant,

    output logic                                   rsp_valid,
    output bk_reader_e                             rsp_reader,
    output bk_status_entry_t                       rsp_live,
    output logic                                   rsp_live_ok,
    output logic                                   rsp_live_bad,
    output logic             [STATUS_PARITY_W-1:0] rsp_live_parity,
    output bk_status_entry_t                       rsp_epoch,
    output logic                                   rsp_epoch_ok,
    output logic                                   rsp_epoch_bad,

    output logic       epoch_clean_valid,
    output bk_reader_e epoch_clean_reader,
    output logic       epoch_clean,

    input logic                      epoch_valid,
    input logic [SAMPLE_INDEX_W-1:0] epoch_sample,
    input logic                      epoch_previous_valid,
    input logic [SAMPLE_INDEX_W-1:0] epoch_previous,

    input logic                                   write_valid,
    input logic             [         SLOT_W-1:0] write_slot,
    input bk_status_entry_t                       write_entry,
    input logic             [STATUS_PARITY_W-1:0] write_parity,
    input logic                                   write_copy,
    input bk_status_entry_t                       write_copy_entry,
    input logic             [STATUS_PARITY_W-1:0] write_copy_parity,
    input logic                                   write_copy_known,

    output logic [SLOTS-1:0] known
);

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  typedef struct packed {
    logic [STATUS_PARITY_W-1:0] parity;
    bk_status_entry_t entry;
  } stored_t;

  logic [SLOTS-1:0] copy_known;
  logic [SLOT_W-1:0] granted_slot;
  logic [SLOT_INDEX_W-1:0] granted_index;
  logic read_any;
  stored_t live_word;
  stored_t copy_word;
  stored_t live_write;
  stored_t copy_write;
  logic live_written;
  logic copy_written;
  logic live_ok;
  logic copy_ok;

  // Fixed priority grant
  always_comb begin
    read_grant   = '0;
    granted_slot = '0;
    for (int r = NUM_READERS - 1; r >= 0; r--) begin
      if (read_req[r] && rst_n) begin
        read_grant   = NUM_READERS'(1) << r;
        granted_slot = read_slot[r];
      end
    end
  end

  assign read_any = rst_n && read_req != '0;

  // Slot numbers are wider than the test build needs
  logic unused_slot_bits;
  assign unused_slot_bits = ^granted_slot;
  assign granted_index = granted_slot[SLOT_INDEX_W-1:0];

  // The tail brings each word's parity, formed a state ahead
  always_comb begin
    live_write.entry  = write_entry;
    live_write.parity = write_parity;
    copy_write.entry  = write_copy_entry;
    copy_write.parity = write_copy_parity;
  end

  // RAM enables are gated with reset, because the pipeline flops hold random values until the
  // first clock edge of a reset that starts low, and the RAM checks every access.
  bk_ram_1r1w #(
      .WIDTH($bits(stored_t)),
      .DEPTH(SLOTS)
  ) u_live_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_any),
      .raddr(granted_slot[SLOT_INDEX_W-1:0]),
      .rdata(live_word),
      .we   (write_valid && rst_n),
      .waddr(write_slot[SLOT_INDEX_W-1:0]),
      .wdata(live_write)
  );

  bk_ram_1r1w #(
      .WIDTH($bits(stored_t)),
      .DEPTH(SLOTS)
  ) u_copy_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_any),
      .raddr(granted_slot[SLOT_INDEX_W-1:0]),
      .rdata(copy_word),
      .we   (write_valid && write_copy && rst_n),
      .waddr(write_slot[SLOT_INDEX_W-1:0]),
      .wdata(copy_write)
  );

  // Written flags
  logic [SLOT_INDEX_W-1:0] write_index;

  assign write_index = write_slot[SLOT_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known      <= '0;
      copy_known <= '0;
    end else if (write_valid) begin
      known[write_index] <= 1'b1;
      if (write_copy) begin
        copy_known[write_index] <= write_copy_known;
      end
    end
  end

  // The flags must match the RAM data as read. They are looked up in the response cycle from the
  // registered index, which keeps the lookup off the grant path, and a write to the read slot in
  // the read cycle is undone with the old flag that was registered with the read.
  logic [SLOT_INDEX_W-1:0] read_index;
  logic live_hit;
  logic live_old;
  logic copy_hit;
  logic copy_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid  <= 1'b0;
      rsp_reader <= READER_TAIL;
      read_index <= '0;
      live_hit   <= 1'b0;
      live_old   <= 1'b0;
      copy_hit   <= 1'b0;
      copy_old   <= 1'b0;
    end else begin
      rsp_valid <= read_any;
      for (int r = NUM_READERS - 1; r >= 0; r--) begin
        if (read_req[r]) begin
          rsp_reader <= bk_reader_e'(r);
        end
      end
      if (read_any) begin
        read_index <= granted_index;
        live_hit   <= write_valid && write_index == granted_index;
        live_old   <= 32'(write_index) < SLOTS ? known[write_index] : 1'b0;
        copy_hit   <= write_valid && write_copy && write_index == granted_index;
        copy_old   <= 32'(write_index) < SLOTS ? copy_known[write_index] : 1'b0;
      end
    end
  end

  always_comb begin
    live_written = live_old;
    copy_written = copy_old;
    if (!live_hit) begin
      live_written = 32'(read_index) < SLOTS ? known[read_index] : 1'b0;
    end
    if (!copy_hit) begin
      copy_written = 32'(read_index) < SLOTS ? copy_known[read_index] : 1'b0;
    end
  end

  // Parity and the as-of-epoch pick
  assign live_ok = live_written && status_parity(live_word.entry) == live_word.parity;
  assign copy_ok = copy_written && status_parity(copy_word.entry) == copy_word.parity;
  assign rsp_live = live_ok ? live_word.entry : '0;
  assign rsp_live_ok = live_ok;
  assign rsp_live_bad = live_written && !live_ok;
  assign rsp_live_parity = live_ok ? live_word.parity : '0;

  // An entry last written at or before the previous epoch had no job in this epoch's interval,
  // so its slip and dirty flags belong to an older one and read as 0. Both words are tested
  // before the pick, which keeps the compare beside the parity tree.
  always_comb begin
    logic use_copy;
    logic live_stale;
    logic copy_stale;
    bk_status_entry_t live_shown;
    bk_status_entry_t copy_shown;
    use_copy = epoch_valid && live_ok && !at_or_before(live_word.entry.stamp, epoch_sample);
    live_stale = epoch_previous_valid && at_or_before(live_word.entry.stamp, epoch_previous);
    copy_stale = epoch_previous_valid && at_or_before(copy_word.entry.stamp, epoch_previous);

    live_shown = rsp_live;
    live_shown.slip = rsp_live.slip && !live_stale;
    live_shown.dirty = rsp_live.dirty && !live_stale;
    copy_shown = copy_ok ? copy_word.entry : '0;
    copy_shown.slip = copy_shown.slip && !copy_stale;
    copy_shown.dirty = copy_shown.dirty && !copy_stale;

    if (use_copy) begin
      rsp_epoch = copy_shown;
      rsp_epoch_ok = copy_ok;
      rsp_epoch_bad = copy_written && !copy_ok;
    end else begin
      rsp_epoch = live_shown;
      rsp_epoch_ok = live_ok;
      rsp_epoch_bad = rsp_live_bad;
    end
  end

  // Clean status as of the epoch (valid and not dirty), one cycle after the response, for the
  // between-band check. The halves of the stamp compares and the parity checks are registered
  // from the read data, and the pick follows from the registers.
  typedef struct packed {
    logic epoch_valid;
    logic previous_valid;
    logic live_ok;
    logic live_valid;
    logic live_dirty;
    bk_order_parts_t live_epoch;
    bk_order_parts_t live_previous;
    logic copy_ok;
    logic copy_valid;
    logic copy_dirty;
    bk_order_parts_t copy_previous;
  } clean_parts_t;

  clean_parts_t clean_parts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_clean_valid <= 1'b0;
      epoch_clean_reader <= READER_TAIL;
      clean_parts <= '0;
    end else begin
      epoch_clean_valid  <= rsp_valid;
      epoch_clean_reader <= rsp_reader;
      if (rsp_valid) begin
        clean_parts.epoch_valid    <= epoch_valid;
        clean_parts.previous_valid <= epoch_previous_valid;
        clean_parts.live_ok        <= live_ok;
        clean_parts.live_valid     <= live_word.entry.valid;
        clean_parts.live_dirty     <= live_word.entry.dirty;
        clean_parts.live_epoch     <= order_parts(live_word.entry.stamp, epoch_sample);
        clean_parts.live_previous  <= order_parts(live_word.entry.stamp, epoch_previous);
        clean_parts.copy_ok        <= copy_ok;
        clean_parts.copy_valid     <= copy_word.entry.valid;
        clean_parts.copy_dirty     <= copy_word.entry.dirty;
        clean_parts.copy_previous  <= order_parts(copy_word.entry.stamp, epoch_previous);
      end
    end
  end

  always_comb begin
    logic use_copy;
    logic live_stale;
    logic copy_stale;
    use_copy = clean_parts.epoch_valid && clean_parts.live_ok &&
        !parts_at_or_before(clean_parts.live_epoch);
    live_stale = clean_parts.previous_valid && parts_at_or_before(clean_parts.live_previous);
    copy_stale = clean_parts.previous_valid && parts_at_or_before(clean_parts.copy_previous);
    if (use_copy) begin
      epoch_clean = clean_parts.copy_ok && clean_parts.copy_valid &&
          !(clean_parts.copy_dirty && !copy_stale);
    end else begin
      epoch_clean = clean_parts.live_ok && clean_parts.live_valid &&
          !(clean_parts.live_dirty && !live_stale);
    end
  end

`ifndef SYNTHESIS
  // The clean flag matches the status as of the epoch of the response before it
  property p_epoch_clean;
    @(posedge clk) disable iff (!rst_n) rsp_valid |=> epoch_clean == $past(
        rsp_epoch_ok && rsp_epoch.valid && !rsp_epoch.dirty
    );
  endproperty
  a_epoch_clean :
  assert property (p_epoch_clean);

  // The flags of a response are those of the read cycle
  logic known_at_grant;
  logic copy_known_at_grant;

  assign known_at_grant = 32'(granted_index) < SLOTS ? known[granted_index] : 1'b0;
  assign copy_known_at_grant = 32'(granted_index) < SLOTS ? copy_known[granted_index] : 1'b0;

  property p_written_as_read;
    @(posedge clk) disable iff (!rst_n) read_any |=> live_written == $past(
        known_at_grant
    ) && copy_written == $past(
        copy_known_at_grant
    );
  endproperty
  a_written_as_read :
  assert property (p_written_as_read);

  property p_one_grant;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        read_grant
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_granted_when_asked;
    @(posedge clk) disable iff (!rst_n) read_any |-> read_grant != '0;
  endproperty
  a_granted_when_asked :
  assert property (p_granted_when_asked);

  // The tail reads first, so its fixed schedule never waits
  property p_tail_never_waits;
    @(posedge clk) disable iff (!rst_n) read_req[READER_TAIL] |-> read_grant[READER_TAIL];
  endproperty
  a_tail_never_waits :
  assert property (p_tail_never_waits);

  property p_write_parity;
    @(posedge clk) disable iff (!rst_n) write_valid |-> write_parity == status_parity(
        write_entry
    ) && (!write_copy || write_copy_parity == status_parity(
        write_copy_entry
    ));
  endproperty
  a_write_parity :
  assert property (p_write_parity);

  property p_write_slot_in_range;
    @(posedge clk) disable iff (!rst_n) write_valid |-> 32'(write_slot) < SLOTS;
  endproperty
  a_write_slot_in_range :
  assert property (p_write_slot_in_range);
`endif

endmodule
