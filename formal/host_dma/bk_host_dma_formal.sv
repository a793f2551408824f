// Formal harness of the DMA engine's ring ordering with an abstract AXI4 memory
module bk_host_dma_formal
  import bk_pkg::*;
#(
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned MAX_SIZE = 4,
    localparam int unsigned SLOT_INDEX_W = 2,
    localparam int unsigned MAX_OUTSTANDING = 4,
    localparam int unsigned QUEUE_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_RINGS-1:0] record_valid,
    input logic [NUM_RINGS-1:0][127:0] record_word,
    input logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    input logic [NUM_RINGS-1:0] ring_enable,
    input logic [NUM_RINGS-1:0] ring_error_clear,
    input logic event_ready,

    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid
);

  typedef logic [127:0] record_t;

  // Base and size only change while a ring is disabled, so here they are fixed for the whole run
  logic [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size;

  always_ff @(posedge clk) begin
    ring_base <= ring_base;
    ring_size <= ring_size;
  end

  logic [NUM_RINGS-1:0] record_ready;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index;
  logic [NUM_RINGS-1:0] ring_error;
  logic [NUM_RINGS-1:0][31:0] ring_drop_count;
  logic [NUM_RINGS-1:0] ring_advanced;
  logic [NUM_RINGS-1:0] ring_dropped;
  logic [2:0] dma_outstanding;
  logic event_valid;
  bk_event_t event_out;

  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;

  bk_host_dma #(
      .record_t(record_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample_index    ('0),
      .record_valid    (record_valid),
      .record_ready    (record_ready),
      .record          (record_word),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_read_index (ring_read_index),
      .ring_enable     (ring_enable),
      .ring_error_clear(ring_error_clear),
      .ring_write_index(ring_write_index),
      .ring_error      (ring_error),
      .ring_drop_count (ring_drop_count),
      .ring_advanced   (ring_advanced),
      .ring_dropped    (ring_dropped),
      .dma_awcache     ('0),
      .dma_awprot      ('0),
      .dma_outstanding (dma_outstanding),
      .event_valid     (event_valid),
      .event_ready     (event_ready),
      .event_out       (event_out),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Ring settings
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_settings
    always_comb begin
      assume (ring_base[r][5:0] == '0);
      assume ({1'b0, ring_base[r]} + ((AXI_ADDR_W + 1)'(ring_size[r]) << 6) <=
              (AXI_ADDR_W + 1)'(1) << AXI_ADDR_W);
      assume (ring_size[r] <= RING_INDEX_W'(MAX_SIZE));
    end
  end

  // Software reads only records published in the ring's current run and moves its read index over
  // them. It may set the read index anywhere while the ring is disabled, and the register block
  // clears it when ENABLE rises, which starts a new run.
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] read_index_before;
  logic [NUM_RINGS-1:0][  SLOT_INDEX_W:0] unread;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_software
    logic [RING_INDEX_W-1:0] read_moved;

    assign read_moved = ring_read_index[r] >= read_index_before[r] ?
        ring_read_index[r] - read_index_before[r] :
        ring_read_index[r] + ring_size[r] - read_index_before[r];

    always_ff @(posedge clk) begin
      read_index_before[r] <= ring_read_index[r];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unread[r] <= '0;
      end else if (!ring_enable[r] && read_moved != '0 || g_books[r].enable_rise) begin
        unread[r] <= '0;
      end else begin
        unread[r] <= unread[r] + (SLOT_INDEX_W + 1)'(ring_advanced[r]) -
            (SLOT_INDEX_W + 1)'(read_moved);
      end
    end

    always_comb begin
      assume (ring_size[r] == '0 || ring_read_index[r] < ring_size[r]);
      if (started && rst_n && g_books[r].enable_rise) begin
        assume (ring_read_index[r] == '0);
      end else if (started && rst_n && ring_enable[r]) begin
        assume (read_moved <= RING_INDEX_W'(unread[r]));
      end
    end
  end

  // Producers hold their record until it is taken
  logic [NUM_RINGS-1:0] record_waiting;
  logic [NUM_RINGS-1:0][127:0] record_before;

  always_ff @(posedge clk) begin
    record_waiting <= record_valid & ~record_ready & {NUM_RINGS{rst_n}};
    record_before  <= record_word;
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_producer
    always_comb begin
      if (started && rst_n && record_waiting[r]) begin
        assume (record_valid[r] && record_word[r] == record_before[r]);
      end
    end
  end

  // Bus events
  logic awvalid_before;
  logic aw_offer;
  logic aw_handshake;
  logic w_last_handshake;
  logic b_handshake;
  logic b_okay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_before <= 1'b0;
    end else begin
      awvalid_before <= m_axi_awvalid;
    end
  end

  assign aw_offer = m_axi_awvalid && !awvalid_before;
  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_last_handshake = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_handshake = m_axi_bvalid && m_axi_bready;
  assign b_okay = !m_axi_bresp[1];

  // Memory: a burst is complete once its address and last beat are taken
  logic address_taken;
  logic data_taken;
  logic [AXI_ID_W-1:0] burst_id;
  logic [AXI_ID_W-1:0] current_id;
  logic burst_complete;
  logic address_done;
  logic data_done;
  logic [NUM_RINGS-1:0][QUEUE_W-1:0] completed;
  logic response_held;
  logic [AXI_ID_W-1:0] response_id;
  logic [1:0] response_resp;

  assign current_id = aw_offer ? m_axi_awid : burst_id;
  assign burst_complete = address_done && data_done;
  assign address_done = address_taken || aw_handshake;
  assign data_done = data_taken || w_last_handshake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_taken <= 1'b0;
      data_taken    <= 1'b0;
      burst_id      <= '0;
      completed     <= '0;
      response_held <= 1'b0;
      response_id   <= '0;
      response_resp <= '0;
    end else begin
      if (aw_offer) begin
        burst_id <= m_axi_awid;
      end
      if (burst_complete) begin
        address_taken <= 1'b0;
        data_taken    <= 1'b0;
      end else begin
        address_taken <= address_done;
        data_taken    <= data_done;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        completed[r] <= completed[r] + QUEUE_W'(burst_complete && AXI_ID_W'(r) == current_id) -
            QUEUE_W'(b_handshake && AXI_ID_W'(r) == m_axi_bid);
      end
      response_held <= m_axi_bvalid && !m_axi_bready;
      response_id   <= m_axi_bid;
      response_resp <= m_axi_bresp;
    end
  end

  // Responses only for completed bursts, held until taken
  always_comb begin
    if (m_axi_bvalid) begin
      assume (32'(m_axi_bid) < NUM_RINGS && completed[m_axi_bid[1:0]] != '0);
    end
    if (response_held) begin
      assume (m_axi_bvalid && m_axi_bid == response_id && m_axi_bresp == response_resp);
    end
  end

  // Bursts on the bus, per ring in issue order: the slot written and whether it is current
  logic [NUM_RINGS-1:0][MAX_OUTSTANDING-1:0][SLOT_INDEX_W-1:0] queue_slot;
  logic [NUM_RINGS-1:0][MAX_OUTSTANDING-1:0] queue_current;
  logic [NUM_RINGS-1:0][QUEUE_W-1:0] queue_count;
  logic [NUM_RINGS-1:0] enable_before;
  logic [NUM_RINGS-1:0] error_before;
  logic [NUM_RINGS-1:0] response_here;
  logic [NUM_RINGS-1:0] response_advances;
  logic [NUM_RINGS-1:0] response_acting;
  logic [NUM_RINGS-1:0] acting_error;
  logic [NUM_RINGS-1:0] acting_advances;
  logic [NUM_RINGS-1:0] acting_current;
  logic [NUM_RINGS-1:0] run_ends;
  logic [NUM_RINGS-1:0] run_ended_before;
  logic [NUM_RINGS-1:0] advance_due;
  logic [NUM_RINGS-1:0] settle_due;
  logic [NUM_RINGS-1:0][31:0] drop_count_before;
  logic [NUM_RINGS-1:0][SLOT_INDEX_W-1:0] acting_slot;
  logic [NUM_RINGS-1:0][SLOT_INDEX_W-1:0] advance_slot;
  logic [NUM_RINGS-1:0] rearmed;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] write_index_before;
  logic [AXI_ADDR_W-1:0] offset;
  logic [SLOT_INDEX_W-1:0] offer_slot;
  logic [QUEUE_W:0] in_flight;

  assign offset = m_axi_awaddr - ring_base[m_axi_awid[1:0]];
  assign offer_slot = offset[6+:SLOT_INDEX_W];

  always_comb begin
    in_flight = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      in_flight = in_flight + (QUEUE_W + 1)'(queue_count[r]);
    end
  end

  function automatic logic [SLOT_INDEX_W-1:0] slot_after(input logic [RING_INDEX_W-1:0] first,
                                                         input logic [3:0] steps,
                                                         input logic [RING_INDEX_W-1:0] size);
    logic [RING_INDEX_W-1:0] slot;
    slot = first + RING_INDEX_W'(steps);
    for (int i = 0; i < 6; i++) begin
      if (size != '0 && slot >= size) begin
        slot = slot - size;
      end
    end
    return slot[SLOT_INDEX_W-1:0];
  endfunction

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_books
    logic offer_here;
    logic enable_rise;
    logic [MAX_OUTSTANDING-1:0][SLOT_INDEX_W-1:0] next_slot;
    logic [MAX_OUTSTANDING-1:0] next_current;
    logic [QUEUE_W-1:0] next_count;

    // A response acts in the cycle after its handshake. The run of a ring ends when ENABLE rises or
    // an error response acts, and every burst then in flight, up to one taken in that cycle, is
    // stale: its response acts without moving the write index. So does a response that acts in the
    // cycle where ENABLE rises.
    assign enable_rise = ring_enable[r] && !enable_before[r];
    assign offer_here = aw_offer && m_axi_awid == AXI_ID_W'(r);
    assign response_here[r] = b_handshake && m_axi_bid == AXI_ID_W'(r);
    assign run_ends[r] = enable_rise || (response_acting[r] && acting_error[r]);
    assign response_advances[r] = response_here[r] && queue_current[r][0] && b_okay && !run_ends[r];

    // Oldest first: a response removes the head, an offer joins at the tail
    always_comb begin
      next_slot    = queue_slot[r];
      next_current = queue_current[r];
      next_count   = queue_count[r];
      if (response_here[r]) begin
        for (int i = 0; i < MAX_OUTSTANDING - 1; i++) begin
          next_slot[i]    = next_slot[i+1];
          next_current[i] = next_current[i+1];
        end
        next_current[MAX_OUTSTANDING-1] = 1'b0;
        next_count = next_count - 1'b1;
      end
      if (offer_here) begin
        next_slot[next_count[1:0]]    = offer_slot;
        next_current[next_count[1:0]] = !run_ended_before[r];
        next_count = next_count + 1'b1;
      end
      if (run_ends[r]) begin
        next_current = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_slot[r]         <= '0;
        queue_current[r]      <= '0;
        queue_count[r]        <= '0;
        enable_before[r]      <= 1'b0;
        error_before[r]       <= 1'b0;
        response_acting[r]    <= 1'b0;
        acting_error[r]       <= 1'b0;
        acting_advances[r]    <= 1'b0;
        acting_current[r]     <= 1'b0;
        run_ended_before[r]   <= 1'b0;
        advance_due[r]        <= 1'b0;
        settle_due[r]         <= 1'b0;
        drop_count_before[r]  <= '0;
        acting_slot[r]        <= '0;
        advance_slot[r]       <= '0;
        rearmed[r]            <= 1'b0;
        write_index_before[r] <= '0;
      end else begin
        queue_slot[r]    <= next_slot;
        queue_current[r] <= next_current;
        queue_count[r]   <= next_count;

        enable_before[r] <= ring_enable[r];
        error_before[r] <= ring_error[r];
        response_acting[r] <= response_here[r];
        acting_error[r] <= !b_okay;
        acting_advances[r] <= response_advances[r];
        acting_current[r] <= response_here[r] && queue_current[r][0] && !run_ends[r];
        run_ended_before[r] <= run_ends[r];
        advance_due[r] <= acting_advances[r] && !enable_rise;
        settle_due[r] <= response_acting[r];
        drop_count_before[r] <= ring_drop_count[r];
        write_index_before[r] <= ring_write_index[r];

        acting_slot[r] <= queue_slot[r][0];
        advance_slot[r] <= acting_slot[r];

        if (enable_rise) begin
          rearmed[r] <= 1'b1;
        end else if (!ring_advanced[r] && ring_write_index[r] != write_index_before[r]) begin
          rearmed[r] <= 1'b0;
        end
      end
    end

    // Every response that acts is counted once, as a step or as a drop
    a_response_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        !settle_due[r] || ring_advanced[r] || ring_drop_count[r] != drop_count_before[r]);

    // The write index steps by one over the slot its response wrote, at the time the specification
    // gives
    a_advance_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_advanced[r] || ring_write_index[r] ==
        (write_index_before[r] + 1'b1 >= ring_size[r] ? '0 : write_index_before[r] + 1'b1));

    a_advance_over_own_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_advanced[r] || write_index_before[r] == RING_INDEX_W'(advance_slot[r]));

    a_advance_per_response :
    assert property (@(posedge clk) disable iff (!rst_n) ring_advanced[r] == advance_due[r]);

    // Otherwise it only goes back to 0 after ENABLE rises
    a_no_other_move :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_advanced[r] || ring_write_index[r] == write_index_before[r] ||
        (ring_write_index[r] == '0 && rearmed[r]));

    a_write_index_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_size[r] < RING_INDEX_W'(2) || ring_write_index[r] < ring_size[r]);

    // Bursts land in their ring and never start on a stopped one
    a_burst_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offer_here || (m_axi_awaddr >= ring_base[r] &&
        offset < (AXI_ADDR_W'(ring_size[r]) << 6) && offset[5:0] == '0));

    a_no_burst_when_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offer_here || (enable_before[r] && !error_before[r]));

    // Exclusive ownership: no burst lands on a published record that software has not read
    logic [RING_INDEX_W-1:0] behind_write;
    logic [SLOT_INDEX_W+1:0] software_owned;

    assign behind_write = ring_write_index[r] >= RING_INDEX_W'(offer_slot) ?
        ring_write_index[r] - RING_INDEX_W'(offer_slot) :
        ring_write_index[r] + ring_size[r] - RING_INDEX_W'(offer_slot);
    assign software_owned = (SLOT_INDEX_W + 2)'(unread[r]) + (SLOT_INDEX_W + 2)'(ring_advanced[r]);

    a_no_burst_on_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offer_here || behind_write == '0 || behind_write > RING_INDEX_W'(software_owned));

    // Induction lemmas: the books against the engine's own ring state. PDR does not close this
    // proof in reasonable time, and with these the whole set is 6-inductive.
    logic [RING_INDEX_W-1:0] engine_write_index;
    logic [RING_INDEX_W-1:0] engine_issue_index;
    logic [RING_INDEX_W-1:0] engine_issue_next;
    logic [AXI_ADDR_W-1:0] engine_burst_addr;
    logic [2:0] engine_outstanding;
    logic [2:0] engine_stale;
    logic engine_clear_pending;
    logic engine_error;
    logic engine_settling;
    logic [QUEUE_W-1:0] stale_entries;
    logic [RING_INDEX_W-1:0] run_base;
    logic [3:0] acting_offset;
    logic [3:0] current_in_flight;
    logic [3:0] queued_current;
    logic [RING_INDEX_W-1:0] issue_after;
    logic [AXI_ADDR_W-1:0] issue_address;

    assign engine_write_index = dut.g_ring[r].u_ring.write_index;
    assign engine_issue_index = dut.g_ring[r].u_ring.issue_index;
    assign engine_issue_next = dut.g_ring[r].u_ring.issue_next;
    assign engine_burst_addr = dut.g_ring[r].u_ring.burst_addr;
    assign engine_outstanding = dut.g_ring[r].u_ring.outstanding;
    assign engine_stale = dut.g_ring[r].u_ring.stale;
    assign engine_clear_pending = dut.g_ring[r].u_ring.clear_pending;
    assign engine_error = dut.g_ring[r].u_ring.error;
    assign engine_settling = dut.g_ring[r].u_ring.settle_q || !dut.g_ring[r].u_ring.enable_q;
    assign issue_address = ring_base[r] + (AXI_ADDR_W'(engine_issue_index) << 6);
    assign issue_after = engine_issue_index + 1'b1 >= ring_size[r] ? '0 : engine_issue_index + 1'b1;

    always_comb begin
      stale_entries = '0;
      for (int i = 0; i < MAX_OUTSTANDING; i++) begin
        stale_entries = stale_entries + QUEUE_W'(i < 32'(queue_count[r]) && !queue_current[r][i]);
      end
    end

    // Current bursts write consecutive slots from the write index, or from 0 while a restart
    // waits for its stale bursts
    assign run_base = engine_clear_pending ? '0 : engine_write_index;
    assign acting_offset = 4'(response_acting[r] && acting_current[r]);
    assign queued_current = 4'(queue_count[r]) - 4'(stale_entries);
    assign current_in_flight = queued_current + acting_offset +
        4'(offer_here && !run_ended_before[r]);

    l_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_outstanding == queue_count[r] + QUEUE_W'(offer_here) + QUEUE_W'(response_acting[r]));

    l_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        dut.ring_response[r] == response_acting[r] &&
        (!response_acting[r] || dut.response_error_q == acting_error[r]));

    l_stale :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_stale == stale_entries + QUEUE_W'(response_acting[r] && !acting_current[r]) +
        QUEUE_W'(offer_here && run_ended_before[r]));

    l_stale_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!queue_current[r][0] || queue_current[r][1] || queue_count[r] <= 3'd1) &&
        (!queue_current[r][1] || queue_current[r][2] || queue_count[r] <= 3'd2) &&
        (!queue_current[r][2] || queue_current[r][3] || queue_count[r] <= 3'd3) &&
        (queue_current[r] >> queue_count[r]) == '0 && queue_count[r] <= 3'd4);

    for (genvar i = 0; i < MAX_OUTSTANDING; i++) begin : g_slot
      l_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(32'(queue_count[r]) > i && queue_current[r][i]) || queue_slot[r][i] ==
          slot_after(
          run_base, 4'(i) - 4'(stale_entries) + acting_offset, ring_size[r]
      ));
    end

    l_offer_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(offer_here && !run_ended_before[r]) ||
        offer_slot == slot_after(
        run_base, queued_current + acting_offset, ring_size[r]
    ));

    l_acting_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(response_acting[r] && acting_current[r]) ||
        (!engine_clear_pending && engine_write_index == RING_INDEX_W'(acting_slot[r])));

    l_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_error || (response_acting[r] && acting_error[r]) ||
        engine_issue_index[SLOT_INDEX_W-1:0] == slot_after(
        run_base, current_in_flight, ring_size[r]
    ));

    l_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_settling || (engine_burst_addr == issue_address &&
        engine_issue_next == issue_after));

    l_indices_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        (engine_issue_index == '0 || engine_issue_index < ring_size[r]) &&
        (engine_write_index == '0 || engine_write_index < ring_size[r]));

    l_clear_rearmed :
    assert property (@(posedge clk) disable iff (!rst_n) !engine_clear_pending || rearmed[r]);

    l_small_ring_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_size[r] >= RING_INDEX_W'(2) || engine_outstanding == '0);

    l_stopped_all_stale :
    assert property (@(posedge clk) disable iff (!rst_n)
        !engine_error || (queue_current[r] == '0 && !(offer_here && !run_ended_before[r]) &&
        !(response_acting[r] && acting_current[r])));

    l_completed :
    assert property (@(posedge clk) disable iff (!rst_n)
        completed[r] <= queue_count[r] && completed[r] == queue_count[r] -
        QUEUE_W'((m_axi_awvalid || m_axi_wvalid) && !aw_offer && m_axi_awid == AXI_ID_W'(r)));

    // Software's read index sits the published records behind the write index, and there is room
    // for every current burst besides them
    l_read_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_size[r] < RING_INDEX_W'(2) || !ring_enable[r] || !enable_before[r] ||
        engine_clear_pending || engine_write_index == RING_INDEX_W'(
        slot_after(
        read_index_before[r], 4'(software_owned), ring_size[r]
    )));

    l_restart_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !engine_clear_pending || (unread[r] == '0 &&
        (!ring_enable[r] || !enable_before[r] || read_index_before[r] == '0)));

    l_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_size[r] < RING_INDEX_W'(2) ||
        RING_INDEX_W'(current_in_flight) + RING_INDEX_W'(software_owned) < ring_size[r]);

    // Reachability
    c_advance_with_others_in_flight :
    cover property (@(posedge clk) disable iff (!rst_n) ring_advanced[r] && in_flight >= 3'd2);

    c_restart_with_stale :
    cover property (@(posedge clk) disable iff (!rst_n)
        ring_enable[r] && !enable_before[r] && queue_count[r] > QUEUE_W'(1));
  end

  // At most four bursts are outstanding, and one at a time on the address and data channels
  a_outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= (QUEUE_W + 1)'(MAX_OUTSTANDING) && 32'(dma_outstanding) <= MAX_OUTSTANDING);

  a_one_burst_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aw_offer || (!address_taken && !data_taken));

  // Induction lemmas: the memory's view of the burst on the bus
  l_bus_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      address_taken == (!m_axi_awvalid && m_axi_wvalid) &&
      data_taken == (m_axi_awvalid && !m_axi_wvalid) &&
      (!(m_axi_awvalid || m_axi_wvalid) || aw_offer || burst_id == m_axi_awid) &&
      (!(m_axi_awvalid || m_axi_wvalid) || 32'(m_axi_awid) < NUM_RINGS));

  l_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(dut.outstanding) == 32'(dut.g_ring[0].u_ring.outstanding) +
      32'(dut.g_ring[1].u_ring.outstanding) + 32'(dut.g_ring[2].u_ring.outstanding));

  // Induction lemmas: the flops that repeat the beat count and the grant
  l_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dut.m_axi_wlast == (dut.beat == 3'd7));

  l_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.grant_write_q == (dut.grant_drop_q ? 3'd0 : dut.grant_q));

  c_responses_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_handshake && m_axi_bid == 4'd2 && queue_count[0] != '0 && queue_count[1] != '0);

endmodule
