// Status table and its epoch copy, with one shared read port and the chain tail as the only writer
//
// Both RAMs are read at one address in the same cycle, so every reader gets the live entry and the
// copy together and can pick the status as of the last epoch without a race against the tail. Reads
// are granted one per cycle in a fixed order and answered in the next cycle, tagged with the reader.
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

    output logic             rsp_valid,
    output bk_reader_e       rsp_reader,
    output bk_status_entry_t rsp_live,
    output logic             rsp_live_ok,
    output logic             rsp_live_bad,
    output bk_status_entry_t rsp_epoch,
    output logic             rsp_epoch_ok,
    output logic             rsp_epoch_bad,

    input logic                      epoch_valid,
    input logic [SAMPLE_INDEX_W-1:0] epoch_sample,
    input logic                      epoch_previous_valid,
    input logic [SAMPLE_INDEX_W-1:0] epoch_previous,

    input logic                          write_valid,
    input logic             [SLOT_W-1:0] write_slot,
    input bk_status_entry_t              write_entry,
    input logic                          write_copy,
    input bk_status_entry_t              write_copy_entry,
    input logic                          write_copy_known,

    output logic [SLOTS-1:0] known
);

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  typedef struct packed {
    logic parity;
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
  logic live_known_q;
  logic copy_known_q;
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

  always_comb begin
    live_write.entry  = write_entry;
    live_write.parity = ^write_entry;
    copy_write.entry  = write_copy_entry;
    copy_write.parity = ^write_copy_entry;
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

  // Written flags, sampled with the read so they match the RAM data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known      <= '0;
      copy_known <= '0;
    end else if (write_valid) begin
      known[write_slot[SLOT_INDEX_W-1:0]] <= 1'b1;
      if (write_copy) begin
        copy_known[write_slot[SLOT_INDEX_W-1:0]] <= write_copy_known;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid    <= 1'b0;
      rsp_reader   <= READER_TAIL;
      live_known_q <= 1'b0;
      copy_known_q <= 1'b0;
    end else begin
      rsp_valid <= read_any;
      for (int r = NUM_READERS - 1; r >= 0; r--) begin
        if (read_req[r]) begin
          rsp_reader <= bk_reader_e'(r);
        end
      end
      if (read_any) begin
        live_known_q <= 32'(granted_index) < SLOTS ? known[granted_index] : 1'b0;
        copy_known_q <= 32'(granted_index) < SLOTS ? copy_known[granted_index] : 1'b0;
      end
    end
  end

  // Parity and the as-of-epoch pick
  assign live_ok = live_known_q && (^live_word) == 1'b0;
  assign copy_ok = copy_known_q && (^copy_word) == 1'b0;
  assign rsp_live = live_ok ? live_word.entry : '0;
  assign rsp_live_ok = live_ok;
  assign rsp_live_bad = live_known_q && !live_ok;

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
      rsp_epoch_bad = copy_known_q && !copy_ok;
    end else begin
      rsp_epoch = live_shown;
      rsp_epoch_ok = live_ok;
      rsp_epoch_bad = rsp_live_bad;
    end
  end

`ifndef SYNTHESIS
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

  property p_write_slot_in_range;
    @(posedge clk) disable iff (!rst_n) write_valid |-> 32'(write_slot) < SLOTS;
  endproperty
  a_write_slot_in_range :
  assert property (p_write_slot_in_range);
`endif

endmodule
