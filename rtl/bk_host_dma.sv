// DMA engine writing three record rings through the 64-bit AXI4 master, write channels only
//
// A round-robin arbiter picks one waiting record at a time and decides, a cycle ahead of taking it,
// whether it is dropped or written. A written record becomes one 8-beat INCR burst whose address and
// first data beat are offered in the same cycle, and up to four bursts wait for their responses.
// Responses are captured in a register and applied a cycle later to the ring named by BID.
module bk_host_dma
  import bk_pkg::*;
#(
    parameter type record_t = bk_record_t,
    parameter type event_t = bk_event_t,
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned MAX_OUTSTANDING = 4,
    localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    input  logic    [NUM_RINGS-1:0] record_valid,
    output logic    [NUM_RINGS-1:0] record_ready,
    input  record_t [NUM_RINGS-1:0] record,

    input  logic [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base,
    input  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size,
    input  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    input  logic [NUM_RINGS-1:0]                   ring_enable,
    input  logic [NUM_RINGS-1:0]                   ring_error_clear,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index,
    output logic [NUM_RINGS-1:0]                   ring_error,
    output logic [NUM_RINGS-1:0][            31:0] ring_drop_count,
    output logic [NUM_RINGS-1:0]                   ring_advanced,
    output logic [NUM_RINGS-1:0]                   ring_dropped,
    input  logic [          3:0]                   dma_awcache,
    input  logic [          2:0]                   dma_awprot,
    output logic [          2:0]                   dma_outstanding,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_out,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [           7:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned RING_W = 2;
  localparam int unsigned BEATS = 8;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam logic [7:0] BURST_LEN = 8'(BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Ring state
  logic [NUM_RINGS-1:0] ring_settled;
  logic [NUM_RINGS-1:0] ring_must_drop;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_burst_addr;
  logic [NUM_RINGS-1:0][COUNT_W-1:0] ring_outstanding;
  logic [NUM_RINGS-1:0] ring_issue;
  logic [NUM_RINGS-1:0] ring_take_drop;
  logic [NUM_RINGS-1:0] ring_response;

  // Arbitration and take
  logic [NUM_RINGS-1:0] candidate;
  logic [NUM_RINGS-1:0] grant;
  logic [NUM_RINGS-1:0] grant_q;
  logic [NUM_RINGS-1:0] grant_write_q;
  logic grant_drop_q;
  logic [NUM_RINGS-1:0] last_grant;
  logic [RING_W-1:0] grant_ring;
  logic [COUNT_W-1:0] outstanding;
  logic engine_idle;
  logic take;
  logic take_drop;
  logic take_issue;
  record_t taken_record;
  logic [AXI_ADDR_W-1:0] taken_addr;

  // Bursts
  logic [BEAT_W-1:0] beat;
  logic [$bits(record_t)-1:0] beat_data;

  // Responses
  logic response_q;
  logic [AXI_ID_W-1:0] response_id_q;
  logic response_error_q;

  // Drop events
  logic [NUM_RINGS-1:0] event_held;
  logic [NUM_RINGS-1:0][SAMPLE_INDEX_W-1:0] event_index;
  logic [NUM_RINGS-1:0] event_ring;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    bk_host_dma_ring u_ring (
        .clk           (clk),
        .rst_n         (unit_rst_n),
        .base          (ring_base[r]),
        .size          (ring_size[r]),
        .read_index    (ring_read_index[r]),
        .enable        (ring_enable[r]),
        .error_clear   (ring_error_clear[r]),
        .issue         (ring_issue[r]),
        .take_drop     (ring_take_drop[r]),
        .response      (ring_response[r]),
        .response_error(response_error_q),
        .settled       (ring_settled[r]),
        .must_drop     (ring_must_drop[r]),
        .burst_addr    (ring_burst_addr[r]),
        .write_index   (ring_write_index[r]),
        .outstanding   (ring_outstanding[r]),
        .error         (ring_error[r]),
        .drop_count    (ring_drop_count[r]),
        .advanced      (ring_advanced[r]),
        .dropped       (ring_dropped[r])
    );

    // grant_q is one-hot, so a ring's issue needs only its own enable and error
    assign ring_issue[r] = grant_q[r] && !grant_drop_q && ring_enable[r] && !ring_error[r];
    assign ring_take_drop[r] = take_drop && grant_q[r];
    assign ring_response[r] = response_q && response_id_q == AXI_ID_W'(r) &&
        ring_outstanding[r] != '0;
  end

  // Decision, with one grant in flight at a time
  assign engine_idle = !m_axi_awvalid && !m_axi_wvalid && outstanding < COUNT_W'(MAX_OUTSTANDING);

  always_comb begin
    candidate = '0;
    if (grant_q == '0) begin
      candidate = record_valid & ring_settled & (ring_must_drop | {NUM_RINGS{engine_idle}});
    end
  end

  // Rings after the last one granted come first, then the lowest
  always_comb begin
    logic [NUM_RINGS-1:0] after_last;
    logic [NUM_RINGS-1:0] preferred;
    after_last = '0;
    for (int unsigned r = 1; r < NUM_RINGS; r++) begin
      after_last[r] = after_last[r-1] | last_grant[r-1];
    end
    preferred = candidate & after_last;
    if (preferred != '0) begin
      grant = preferred & (~preferred + 1'b1);
    end else begin
      grant = candidate & (~candidate + 1'b1);
    end
  end

  // The record and address are picked by grant_write_q, which holds only grants to write, so the
  // wide select has flops of its own and stays off the take and drop decisions.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      grant_q       <= '0;
      grant_write_q <= '0;
      grant_drop_q  <= 1'b0;
      last_grant    <= NUM_RINGS'(1) << (NUM_RINGS - 1);
    end else begin
      grant_q       <= grant;
      grant_write_q <= grant & ~ring_must_drop;
      grant_drop_q  <= |(grant & ring_must_drop);
      if (grant != '0) begin
        last_grant <= grant;
      end
    end
  end

  // Take
  // A ring that was stopped since the decision turns the write into a drop.
  assign record_ready = grant_q;
  assign take = grant_q != '0;
  assign take_drop = take && (grant_drop_q || (grant_q & (~ring_enable | ring_error)) != '0);
  assign take_issue = take && !take_drop;

  // Each ring's record is registered as it arrives. A grant follows a cycle in which the record
  // was offered and not taken, and its producer holds it until it is taken, so the registered copy
  // is the record at the port whenever it is taken. The ports then end at plain flops.
  record_t [NUM_RINGS-1:0] record_held;

  always_ff @(posedge clk) begin
    record_held <= record;
  end

  always_comb begin
    taken_record = '0;
    taken_addr   = '0;
    grant_ring   = '0;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (grant_write_q[r]) begin
        taken_record = taken_record | record_held[r];
        taken_addr   = taken_addr | ring_burst_addr[r];
        grant_ring   = grant_ring | RING_W'(r);
      end
    end
  end

  // Address and data of the burst, offered together
  assign m_axi_awlen   = BURST_LEN;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_wstrb   = '1;
  assign m_axi_wdata   = beat_data[AXI_DATA_W-1:0];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid    <= '0;
      m_axi_awaddr  <= '0;
      m_axi_awcache <= '0;
      m_axi_awprot  <= '0;
      m_axi_wvalid  <= 1'b0;
      m_axi_wlast   <= 1'b0;
      beat          <= '0;
    end else begin
      if (take_issue) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awid    <= AXI_ID_W'(grant_ring);
        m_axi_awaddr  <= taken_addr;
        m_axi_awcache <= dma_awcache;
        m_axi_awprot  <= dma_awprot;
        m_axi_wvalid  <= 1'b1;
        m_axi_wlast   <= 1'b0;
        beat          <= '0;
      end else begin
        if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
        end
        if (m_axi_wvalid && m_axi_wready) begin
          beat        <= beat + 1'b1;
          m_axi_wlast <= beat == BEAT_W'(BEATS - 2);
          if (beat == BEAT_W'(BEATS - 1)) begin
            m_axi_wvalid <= 1'b0;
          end
        end
      end
    end
  end

  // Beat data shifts down a word per beat and needs no reset, as wvalid guards it
  always_ff @(posedge clk) begin
    if (take_issue) begin
      beat_data <= taken_record;
    end else if (m_axi_wvalid && m_axi_wready) begin
      beat_data <= beat_data >> AXI_DATA_W;
    end
  end

  // Responses
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      m_axi_bready     <= 1'b0;
      response_q       <= 1'b0;
      response_id_q    <= '0;
      response_error_q <= 1'b0;
    end else begin
      m_axi_bready     <= 1'b1;
      response_q       <= m_axi_bvalid && m_axi_bready;
      response_id_q    <= m_axi_bid;
      response_error_q <= m_axi_bresp == RESP_SLVERR || m_axi_bresp == RESP_DECERR;
    end
  end

  // Bursts in flight over all rings, from take to applied response
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(take_issue) - COUNT_W'(ring_response != '0);
    end
  end

  assign dma_outstanding = outstanding;

  // Drop events, one held per ring
  // A drop while its ring's event still waits adds no event. The presented event and its ring are
  // registers, formed a cycle ahead for both answers of the queue's ready, so the event port comes
  // from flops and an event stays as presented until it is taken.
  function automatic logic [NUM_RINGS-1:0] lowest_ring(input logic [NUM_RINGS-1:0] held);
    lowest_ring = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (held[r]) begin
        lowest_ring = '0;
        lowest_ring[r] = 1'b1;
      end
    end
  endfunction

  function automatic event_t ring_event(input logic [NUM_RINGS-1:0] ring,
                                        input logic [NUM_RINGS-1:0][SAMPLE_INDEX_W-1:0] index);
    ring_event = '0;
    ring_event.kind = EV_RING_DROP;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (ring[r]) begin
        ring_event.detail = EVENT_DETAIL_W'(r);
        ring_event.index  = index[r];
      end
    end
  endfunction

  logic [NUM_RINGS-1:0] new_drop;
  logic [NUM_RINGS-1:0][SAMPLE_INDEX_W-1:0] index_next;
  logic [NUM_RINGS-1:0] held_if_taken;
  logic [NUM_RINGS-1:0] held_if_waiting;
  logic [NUM_RINGS-1:0] ring_if_taken;
  logic [NUM_RINGS-1:0] ring_if_waiting;

  assign new_drop = ~event_held & ring_dropped;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      index_next[r] = new_drop[r] ? sample_index : event_index[r];
    end
  end

  assign held_if_taken   = (event_held & ~event_ring) | new_drop;
  assign held_if_waiting = event_held | new_drop;
  assign ring_if_taken   = lowest_ring(held_if_taken);
  assign ring_if_waiting = event_valid ? event_ring : lowest_ring(held_if_waiting);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      event_held  <= '0;
      event_ring  <= '0;
      event_valid <= 1'b0;
      event_index <= '0;
    end else begin
      event_held  <= event_valid && event_ready ? held_if_taken : held_if_waiting;
      event_ring  <= event_valid && event_ready ? ring_if_taken : ring_if_waiting;
      event_valid <= event_valid && event_ready ? held_if_taken != '0 : held_if_waiting != '0;
      event_index <= index_next;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid && event_ready) begin
      event_out <= ring_event(ring_if_taken, index_next);
    end else if (!event_valid) begin
      event_out <= ring_event(ring_if_waiting, index_next);
    end
  end


`ifndef SYNTHESIS
  // AXI handshakes hold valid and payload until ready
  property p_aw_held;
    @(posedge clk) disable iff (!unit_rst_n)
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        {m_axi_awid, m_axi_awaddr, m_axi_awcache, m_axi_awprot}
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held);

  property p_wlast_on_last_beat;
    @(posedge clk) disable iff (!unit_rst_n) m_axi_wlast == (beat == BEAT_W'(BEATS - 1));
  endproperty
  a_wlast_on_last_beat :
  assert property (p_wlast_on_last_beat);

  property p_w_held;
    @(posedge clk) disable iff (!unit_rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wlast}
    );
  endproperty
  a_w_held :
  assert property (p_w_held);

  // The first beat of a burst is offered with its address, never ahead of it
  property p_w_with_aw;
    @(posedge clk) disable iff (!unit_rst_n) $rose(
        m_axi_wvalid
    ) |-> $rose(
        m_axi_awvalid
    );
  endproperty
  a_w_with_aw :
  assert property (p_w_with_aw);

  property p_aw_with_w;
    @(posedge clk) disable iff (!unit_rst_n) $rose(
        m_axi_awvalid
    ) |-> $rose(
        m_axi_wvalid
    ) && beat == '0;
  endproperty
  a_aw_with_w :
  assert property (p_aw_with_w);

  property p_new_burst_when_idle;
    @(posedge clk) disable iff (!unit_rst_n) take_issue |-> !m_axi_awvalid && !m_axi_wvalid;
  endproperty
  a_new_burst_when_idle :
  assert property (p_new_burst_when_idle);

  property p_burst_in_4k;
    @(posedge clk) disable iff (!unit_rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == '0;
  endproperty
  a_burst_in_4k :
  assert property (p_burst_in_4k);

  // Outstanding count
  property p_outstanding_bounded;
    @(posedge clk) disable iff (!unit_rst_n) 32'(outstanding) <= MAX_OUTSTANDING;
  endproperty
  a_outstanding_bounded :
  assert property (p_outstanding_bounded);

  property p_outstanding_sum;
    @(posedge clk) disable iff (!unit_rst_n)
        32'(outstanding) == 32'(ring_outstanding[0]) + 32'(ring_outstanding[1]) +
        32'(ring_outstanding[2]);
  endproperty
  a_outstanding_sum :
  assert property (p_outstanding_sum);

  property p_response_for_burst;
    @(posedge clk) disable iff (!unit_rst_n)
        response_q |-> 32'(response_id_q) < NUM_RINGS && ring_response != '0;
  endproperty
  a_response_for_burst :
  assert property (p_response_for_burst);

  // Producers hold valid and record until ready
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_record_checks
    property p_record_held;
      @(posedge clk) disable iff (!unit_rst_n)
          record_valid[r] && !record_ready[r] |=> record_valid[r] && $stable(
          record[r]
      );
    endproperty
    a_record_held :
    assert property (p_record_held);

    property p_ready_with_valid;
      @(posedge clk) disable iff (!unit_rst_n) record_ready[r] |-> record_valid[r];
    endproperty
    a_ready_with_valid :
    assert property (p_ready_with_valid);

    property p_taken_record_registered;
      @(posedge clk) disable iff (!unit_rst_n) grant_q[r] |-> record_held[r] == record[r];
    endproperty
    a_taken_record_registered :
    assert property (p_taken_record_registered);
  end

  property p_take_by_ring;
    @(posedge clk) disable iff (!unit_rst_n)
        ring_issue == (take_issue ? grant_q : '0) && ring_take_drop == (take_drop ? grant_q : '0);
  endproperty
  a_take_by_ring :
  assert property (p_take_by_ring);

  property p_write_grant;
    @(posedge clk) disable iff (!unit_rst_n) grant_write_q == (grant_drop_q ? '0 : grant_q);
  endproperty
  a_write_grant :
  assert property (p_write_grant);

  property p_one_grant;
    @(posedge clk) disable iff (!unit_rst_n) $onehot0(
        grant_q
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_event_held;
    @(posedge clk) disable iff (!unit_rst_n) event_valid && !event_ready |=> event_valid && $stable(
        event_out
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

  property p_event_ring_held;
    @(posedge clk) disable iff (!unit_rst_n) event_valid == (event_ring != '0) && $onehot0(
        event_ring
    ) && (event_ring & ~event_held) == '0;
  endproperty
  a_event_ring_held :
  assert property (p_event_ring_held);
`endif

endmodule
