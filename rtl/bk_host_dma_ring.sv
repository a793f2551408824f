// One DMA ring with its issue and write indices, bursts in flight, error stop and drop count
//
// The issue index runs ahead of the write index by the bursts in flight, and the full test uses it
// so that no burst can land on a record software has not read. Responses of one ring arrive in
// issue order (one AXI ID per ring), so a count of stale bursts, the oldest ones in flight, is all
// we need to tell which responses must not advance the write index.
module bk_host_dma_ring
  import bk_pkg::*;
#(
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned MAX_OUTSTANDING = 4,
    localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [  AXI_ADDR_W-1:0] base,
    input logic [RING_INDEX_W-1:0] size,
    input logic [RING_INDEX_W-1:0] read_index,
    input logic                    enable,
    input logic                    error_clear,

    input logic issue,
    input logic take_drop,
    input logic response,
    input logic response_error,

    output logic                    settled,
    output logic                    must_drop,
    output logic [  AXI_ADDR_W-1:0] burst_addr,
    output logic [RING_INDEX_W-1:0] write_index,
    output logic [     COUNT_W-1:0] outstanding,
    output logic                    error,
    output logic [            31:0] drop_count,
    output logic                    advanced,
    output logic                    dropped
);

  localparam int unsigned RECORD_SHIFT = 6;

  logic enable_q;
  logic settle_q;
  logic clear_pending;
  logic [RING_INDEX_W-1:0] issue_index;
  logic [RING_INDEX_W-1:0] issue_next;
  logic [COUNT_W-1:0] stale;

  logic rising;
  logic error_set;
  logic error_restart;
  logic advance;
  logic response_drop;
  logic [COUNT_W-1:0] outstanding_next;
  logic [COUNT_W-1:0] stale_next;
  logic clear_now;

  function automatic logic [RING_INDEX_W-1:0] wrap_next(input logic [RING_INDEX_W-1:0] index,
                                                        input logic [RING_INDEX_W-1:0] limit);
    logic [RING_INDEX_W:0] bumped;
    bumped = {1'b0, index} + 1'b1;
    return bumped >= {1'b0, limit} ? '0 : bumped[RING_INDEX_W-1:0];
  endfunction

  // Events of this cycle
  assign rising = enable && !enable_q;
  assign error_set = response && response_error;
  assign error_restart = error && error_clear && !error_set;
  // A response that acts in the cycle ENABLE rises belongs to the run that the rise ends, so it
  // drops like the bursts still in flight rather than stepping an index that is being cleared
  assign advance = response && !response_error && stale == '0 && !rising;
  assign response_drop = response && (response_error || stale != '0 || rising);
  assign outstanding_next = outstanding + COUNT_W'(issue) - COUNT_W'(response);

  // A new error or a re-enable makes every burst still in flight stale
  always_comb begin
    if (error_set || rising) begin
      stale_next = outstanding_next;
    end else if (response && stale != '0) begin
      stale_next = stale - 1'b1;
    end else begin
      stale_next = stale;
    end
  end

  assign clear_now = (rising || clear_pending) && stale_next == '0;

  // Decision inputs for the arbiter
  assign settled   = !settle_q && !rising;
  assign must_drop = !enable || error || size < RING_INDEX_W'(2) || issue_next == read_index;

  // Indices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      settle_q      <= 1'b0;
      clear_pending <= 1'b0;
      issue_index   <= '0;
      issue_next    <= '0;
      write_index   <= '0;
      outstanding   <= '0;
      stale         <= '0;
      error         <= 1'b0;
      burst_addr    <= '0;
    end else begin
      enable_q      <= enable;
      settle_q      <= rising || error_restart || issue;
      clear_pending <= (rising || clear_pending) && stale_next != '0;
      outstanding   <= outstanding_next;
      stale         <= stale_next;
      error         <= error_set || (error && !error_clear);

      if (rising) begin
        issue_index <= '0;
      end else if (error_restart) begin
        issue_index <= clear_pending ? '0 : write_index;
      end else if (issue) begin
        issue_index <= issue_next;
      end

      // Both follow the issue index a cycle late, and settle_q keeps the arbiter off them meanwhile
      issue_next <= wrap_next(issue_index, size);
      burst_addr <= base + (AXI_ADDR_W'(issue_index) << RECORD_SHIFT);

      if (clear_now) begin
        write_index <= '0;
      end else if (advance) begin
        write_index <= wrap_next(write_index, size);
      end
    end
  end

  // Drops and pulses
  // Both sums are formed from the count alone, so the late drop flags, which come through the
  // enable and the arbiter, only select one.
  logic [31:0] drop_plus_one;
  logic [31:0] drop_plus_two;

  assign drop_plus_one = drop_count + 32'd1;
  assign drop_plus_two = drop_count + 32'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count <= '0;
      advanced   <= 1'b0;
      dropped    <= 1'b0;
    end else begin
      if (take_drop && response_drop) begin
        drop_count <= drop_plus_two;
      end else if (take_drop || response_drop) begin
        drop_count <= drop_plus_one;
      end
      advanced <= advance;
      dropped  <= take_drop || response_drop;
    end
  end

`ifndef SYNTHESIS
  property p_outstanding_bounded;
    @(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MAX_OUTSTANDING;
  endproperty
  a_outstanding_bounded :
  assert property (p_outstanding_bounded);

  property p_stale_within_outstanding;
    @(posedge clk) disable iff (!rst_n) stale <= outstanding;
  endproperty
  a_stale_within_outstanding :
  assert property (p_stale_within_outstanding);

  property p_response_expected;
    @(posedge clk) disable iff (!rst_n) response |-> outstanding != '0;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_no_issue_when_stopped;
    @(posedge clk) disable iff (!rst_n) issue |-> enable && !error && settled;
  endproperty
  a_no_issue_when_stopped :
  assert property (p_no_issue_when_stopped);

  property p_not_issue_and_drop;
    @(posedge clk) disable iff (!rst_n) !(issue && take_drop);
  endproperty
  a_not_issue_and_drop :
  assert property (p_not_issue_and_drop);

  property p_issue_room;
    @(posedge clk) disable iff (!rst_n) issue |-> 32'(outstanding) < MAX_OUTSTANDING;
  endproperty
  a_issue_room :
  assert property (p_issue_room);

  // While enabled and settled the issue index stays a legal slot of the ring
  property p_issue_index_in_range;
    @(posedge clk) disable iff (!rst_n)
        enable_q && enable && !settle_q && size >= RING_INDEX_W'(2) |-> issue_index < size;
  endproperty
  a_issue_index_in_range :
  assert property (p_issue_index_in_range);
`endif

endmodule
