// Simulation form of the DMA ring ordering proof, bound into bk_host_dma
module bk_host_dma_checker
  import bk_pkg::*;
#(
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned MAX_OUTSTANDING = 4,
    localparam int unsigned QUEUE_W = 3
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [ NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base,
    input logic [ NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size,
    input logic [ NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    input logic [ NUM_RINGS-1:0]                   ring_enable,
    input logic [ NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index,
    input logic [ NUM_RINGS-1:0]                   ring_error,
    input logic [ NUM_RINGS-1:0]                   ring_advanced,
    input logic [ NUM_RINGS-1:0][            31:0] ring_drop_count,
    input logic [           2:0]                   dma_outstanding,
    input logic [  AXI_ID_W-1:0]                   m_axi_awid,
    input logic [AXI_ADDR_W-1:0]                   m_axi_awaddr,
    input logic                                    m_axi_awvalid,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wlast,
    input logic                                    m_axi_wvalid,
    input logic                                    m_axi_wready,
    input logic [  AXI_ID_W-1:0]                   m_axi_bid,
    input logic [           1:0]                   m_axi_bresp,
    input logic                                    m_axi_bvalid,
    input logic                                    m_axi_bready
);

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
    end
  end

  // The memory and software rules that the proof assumes are checked here, so a bench that breaks
  // them fails instead of passing by luck.
  m_response_for_completed :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> 32'(m_axi_bid) < NUM_RINGS && completed[m_axi_bid[1:0]] != '0);

  m_response_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Bursts on the bus, per ring in issue order
  logic [NUM_RINGS-1:0][MAX_OUTSTANDING-1:0][RING_INDEX_W-1:0] queue_slot;
  logic [NUM_RINGS-1:0][MAX_OUTSTANDING-1:0] queue_current;
  logic [NUM_RINGS-1:0][QUEUE_W-1:0] queue_count;
  logic [NUM_RINGS-1:0] enable_before;
  logic [NUM_RINGS-1:0] error_before;
  logic [NUM_RINGS-1:0] enable_rise;
  logic [NUM_RINGS-1:0] offer_here;
  logic [NUM_RINGS-1:0] response_here;
  logic [NUM_RINGS-1:0] response_advances;
  logic [NUM_RINGS-1:0] response_acting;
  logic [NUM_RINGS-1:0] acting_error;
  logic [NUM_RINGS-1:0] acting_advances;
  logic [NUM_RINGS-1:0] run_ends;
  logic [NUM_RINGS-1:0] run_ended_before;
  logic [NUM_RINGS-1:0] advance_due;
  logic [NUM_RINGS-1:0] settle_due;
  logic [NUM_RINGS-1:0][31:0] drop_count_before;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] acting_slot;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] advance_slot;
  logic [NUM_RINGS-1:0] rearmed;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] write_index_before;
  logic [AXI_ADDR_W-1:0] offset;
  logic [RING_INDEX_W-1:0] offer_slot;
  logic [QUEUE_W:0] in_flight;

  assign offset = m_axi_awaddr - ring_base[m_axi_awid[1:0]];
  assign offer_slot = offset[6+:RING_INDEX_W];

  always_comb begin
    in_flight = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      in_flight = in_flight + (QUEUE_W + 1)'(queue_count[r]);
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_books
    assign enable_rise[r] = ring_enable[r] && !enable_before[r];
    assign offer_here[r] = aw_offer && m_axi_awid == AXI_ID_W'(r);
    assign response_here[r] = b_handshake && m_axi_bid == AXI_ID_W'(r);
    assign run_ends[r] = enable_rise[r] || (response_acting[r] && acting_error[r]);
    assign response_advances[r] = response_here[r] && queue_current[r][0] && b_okay && !run_ends[r];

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
        run_ended_before[r]   <= 1'b0;
        advance_due[r]        <= 1'b0;
        settle_due[r]         <= 1'b0;
        drop_count_before[r]  <= '0;
        acting_slot[r]        <= '0;
        advance_slot[r]       <= '0;
        rearmed[r]            <= 1'b0;
        write_index_before[r] <= '0;
      end else begin
        logic [MAX_OUTSTANDING-1:0][RING_INDEX_W-1:0] slots;
        logic [MAX_OUTSTANDING-1:0] current;
        logic [QUEUE_W-1:0] count;
        slots   = queue_slot[r];
        current = queue_current[r];
        count   = queue_count[r];
        if (response_here[r]) begin
          for (int i = 0; i < MAX_OUTSTANDING - 1; i++) begin
            slots[i]   = slots[i+1];
            current[i] = current[i+1];
          end
          current[MAX_OUTSTANDING-1] = 1'b0;
          count = count - 1'b1;
        end
        if (offer_here[r]) begin
          slots[count[1:0]] = offer_slot;
          current[count[1:0]] = !run_ended_before[r];
          count = count + 1'b1;
        end
        if (run_ends[r]) begin
          current = '0;
        end
        queue_slot[r]    <= slots;
        queue_current[r] <= current;
        queue_count[r]   <= count;

        enable_before[r] <= ring_enable[r];
        error_before[r] <= ring_error[r];
        response_acting[r] <= response_here[r];
        acting_error[r] <= !b_okay;
        acting_advances[r] <= response_advances[r];
        run_ended_before[r] <= run_ends[r];
        advance_due[r] <= acting_advances[r] && !enable_rise[r];
        settle_due[r] <= response_acting[r];
        drop_count_before[r] <= ring_drop_count[r];
        acting_slot[r] <= queue_slot[r][0];
        advance_slot[r] <= acting_slot[r];
        write_index_before[r] <= ring_write_index[r];

        if (enable_rise[r]) begin
          rearmed[r] <= 1'b1;
        end else if (!ring_advanced[r] && ring_write_index[r] != write_index_before[r]) begin
          rearmed[r] <= 1'b0;
        end
      end
    end

    // Software reads only published records of the current run, and the register block clears
    // the read index when ENABLE rises
    logic [RING_INDEX_W-1:0] read_index_before;
    logic [  RING_INDEX_W:0] unread;
    logic [RING_INDEX_W-1:0] read_moved;

    assign read_moved = ring_read_index[r] >= read_index_before ?
        ring_read_index[r] - read_index_before :
        ring_read_index[r] + ring_size[r] - read_index_before;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_index_before <= '0;
        unread            <= '0;
      end else begin
        read_index_before <= ring_read_index[r];
        if (!ring_enable[r] && read_moved != '0 || enable_rise[r]) begin
          unread <= '0;
        end else begin
          unread <= unread + (RING_INDEX_W + 1)'(ring_advanced[r]) -
              (RING_INDEX_W + 1)'(read_moved);
        end
      end
    end

    m_software_reads_published :
    assume property (@(posedge clk) disable iff (!rst_n)
        ring_enable[r] && enable_before[r] |-> (RING_INDEX_W + 1)'(read_moved) <= unread);

    m_read_index_cleared :
    assume property (@(posedge clk) disable iff (!rst_n)
        enable_rise[r] |-> ring_read_index[r] == '0);

    // Every response that acts is counted once, as a step or as a drop
    a_response_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        settle_due[r] |-> ring_advanced[r] || ring_drop_count[r] != drop_count_before[r]);

    // The write index steps by one over the slot its response wrote, at the time the specification
    // gives
    a_advance_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_advanced[r] |-> ring_write_index[r] ==
        (write_index_before[r] + 1'b1 >= ring_size[r] ? '0 : write_index_before[r] + 1'b1));

    a_advance_over_own_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_advanced[r] |-> write_index_before[r] == advance_slot[r]);

    a_advance_per_response :
    assert property (@(posedge clk) disable iff (!rst_n) ring_advanced[r] == advance_due[r]);

    // Otherwise it only goes back to 0 after ENABLE rises
    a_no_other_move :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_advanced[r] && ring_write_index[r] != write_index_before[r] |->
        ring_write_index[r] == '0 && rearmed[r]);

    a_write_index_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_size[r] >= RING_INDEX_W'(2) |-> ring_write_index[r] < ring_size[r]);

    // Exclusive ownership: no burst lands on a published record that software has not read
    logic [RING_INDEX_W-1:0] behind_write;
    logic [RING_INDEX_W+1:0] software_owned;

    assign behind_write = ring_write_index[r] >= offer_slot ? ring_write_index[r] - offer_slot :
        ring_write_index[r] + ring_size[r] - offer_slot;
    assign software_owned = (RING_INDEX_W + 2)'(unread) + (RING_INDEX_W + 2)'(ring_advanced[r]);

    a_no_burst_on_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_here[r] |-> behind_write == '0 || (RING_INDEX_W + 2)'(behind_write) > software_owned);

    // Bursts land in their ring and never start on a stopped one
    a_burst_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_here[r] |-> m_axi_awaddr >= ring_base[r] &&
        offset < (AXI_ADDR_W'(ring_size[r]) << 6) && offset[5:0] == '0);

    a_no_burst_when_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_here[r] |-> enable_before[r] && !error_before[r]);
  end

  // At most four bursts are outstanding, and one at a time on the address and data channels
  a_outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= (QUEUE_W + 1)'(MAX_OUTSTANDING) && 32'(dma_outstanding) <= MAX_OUTSTANDING);

  a_one_burst_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n) aw_offer |-> !address_taken && !data_taken);

endmodule
