// Formal harness of bk_async_fifo with both clocks and both resets free
module bk_async_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH_LOG2 = 2,
    localparam int unsigned DEPTH = 2 ** DEPTH_LOG2,
    localparam int unsigned PTR_W = DEPTH_LOG2 + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic             pick
);

  logic             wr_full;
  logic [PTR_W-1:0] wr_level;
  logic [WIDTH-1:0] rd_data;
  logic             rd_empty;
  logic [PTR_W-1:0] rd_level;

  bk_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_data),
      .rd_empty(rd_empty),
      .rd_level(rd_level)
  );

  // Checks start at the first reset, as the state before it is arbitrary
  logic both_rst_n;
  logic reset_seen = 1'b0;
  logic [1:0] write_edges;
  logic [1:0] read_edges;
  logic write_live;
  logic read_live;

  assign both_rst_n = wr_rst_n && rd_rst_n;

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= reset_seen;
    end
  end

  // Port liveness

  assign write_live = write_edges == 2'd2;
  assign read_live  = read_edges == 2'd2;

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      write_edges <= '0;
    end else if (!write_live) begin
      write_edges <= write_edges + 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_edges <= '0;
    end else if (!read_live) begin
      read_edges <= read_edges + 1'b1;
    end
  end

  // Transfer counts
  logic write_accept;
  logic read_accept;
  logic [PTR_W-1:0] write_count;
  logic [PTR_W-1:0] read_count;
  logic [PTR_W-1:0] occupancy;

  assign write_accept = write_live && wr_en && !wr_full;
  assign read_accept = read_live && rd_en && !rd_empty;
  assign occupancy = write_count - read_count;

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      write_count <= '0;
    end else if (write_accept) begin
      write_count <= write_count + 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_count <= '0;
    end else if (read_accept) begin
      read_count <= read_count + 1'b1;
    end
  end

  // Followed entry
  logic tracked;
  logic [PTR_W-1:0] tracked_index;
  logic [WIDTH-1:0] tracked_data;
  logic tracked_read;
  logic tracked_due;

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      tracked       <= 1'b0;
      tracked_index <= '0;
      tracked_data  <= '0;
    end else if (write_accept && pick && !tracked) begin
      tracked       <= 1'b1;
      tracked_index <= write_count;
      tracked_data  <= wr_data;
    end
  end

  assign tracked_due = tracked && !tracked_read && read_count == tracked_index;

  always_ff @(posedge rd_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      tracked_read <= 1'b0;
    end else if (read_accept && tracked_due) begin
      tracked_read <= 1'b1;
    end
  end

  // Each side's view of the other count, three read edges or two write edges ago
  logic [PTR_W-1:0] write_count_seen;
  logic [PTR_W-1:0] write_count_old;
  logic [PTR_W-1:0] write_count_oldest;
  logic [PTR_W-1:0] read_count_seen;
  logic [PTR_W-1:0] read_count_old;
  logic [1:0] read_live_edges;
  logic [1:0] write_live_edges;

  always_ff @(posedge rd_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      write_count_seen   <= '0;
      write_count_old    <= '0;
      write_count_oldest <= '0;
      read_live_edges    <= '0;
    end else begin
      write_count_seen   <= write_count;
      write_count_old    <= write_count_seen;
      write_count_oldest <= write_count_old;
      if (read_live && read_live_edges != 2'd3) begin
        read_live_edges <= read_live_edges + 1'b1;
      end
    end
  end

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_count_seen  <= '0;
      read_count_old   <= '0;
      write_live_edges <= '0;
    end else begin
      read_count_seen <= read_count;
      read_count_old  <= read_count_seen;
      if (write_live && write_live_edges != 2'd2) begin
        write_live_edges <= write_live_edges + 1'b1;
      end
    end
  end

  // Read side held in reset
  // A read reset holds it at once. A write reset alone reaches it through a synchronizer on rd_clk,
  // so it is held from the second rd_clk edge that samples wr_rst_n low.
  logic [1:0] write_low_edges = '0;
  logic read_side_held = 1'b0;

  always_ff @(posedge rd_clk) begin
    if (wr_rst_n) begin
      write_low_edges <= '0;
    end else if (write_low_edges != 2'd2) begin
      write_low_edges <= write_low_edges + 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_side_held <= 1'b1;
    end else if (!wr_rst_n && write_low_edges == 2'd1) begin
      read_side_held <= 1'b1;
    end else if (read_live) begin
      read_side_held <= 1'b0;
    end
  end

  // A write reset alone stays low until the read side has taken it
  a_write_reset_long_enough :
  assume property (@(posedge wr_rst_n) write_low_edges == 2'd2);

  // Order, loss and duplication
  a_read_in_order :
  assert property (@(posedge rd_clk)
      !reset_seen || !(read_accept && tracked_due) || rd_data == tracked_data);

  // Neither port goes past the entries it holds
  a_no_read_of_empty :
  assert property (@(posedge rd_clk) !reset_seen || !read_accept || occupancy != '0);

  a_no_write_into_full :
  assert property (@(posedge wr_clk) !reset_seen || !write_accept || occupancy < PTR_W'(DEPTH));

  a_occupancy_bounded :
  assert property (@(posedge rd_clk) !reset_seen || occupancy <= PTR_W'(DEPTH));

  // Levels are conservative: the reader never sees more than is there, the writer never less
  a_read_level_conservative :
  assert property (@(posedge rd_clk) !reset_seen || !read_live || rd_level <= occupancy);

  a_write_level_conservative :
  assert property (@(posedge wr_clk) !reset_seen || !write_live || wr_level >= occupancy);

  // Every transfer reaches the reader within three of its edges and the writer within two
  a_write_seen_by_reader :
  assert property (@(posedge rd_clk)
      !reset_seen || read_live_edges != 2'd3 || rd_level >= write_count_oldest - read_count);

  a_read_seen_by_writer :
  assert property (@(posedge wr_clk)
      !reset_seen || write_live_edges != 2'd2 || wr_level <= write_count - read_count_old);

  // A port in reset offers nothing
  a_read_side_quiet_in_reset :
  assert property (@(posedge rd_clk) !reset_seen || !read_side_held || rd_empty);

  // Reachability, including a tracked read after each side's reset alone
  logic write_reset_alone_n;
  logic read_reset_alone_n;
  logic write_reset_alone_seen = 1'b0;
  logic read_reset_alone_seen = 1'b0;

  assign write_reset_alone_n = !(reset_seen && !wr_rst_n && rd_rst_n);
  assign read_reset_alone_n  = !(reset_seen && !rd_rst_n && wr_rst_n);

  always_ff @(posedge wr_clk or negedge write_reset_alone_n) begin
    if (!write_reset_alone_n) begin
      write_reset_alone_seen <= 1'b1;
    end else begin
      write_reset_alone_seen <= write_reset_alone_seen;
    end
  end

  always_ff @(posedge rd_clk or negedge read_reset_alone_n) begin
    if (!read_reset_alone_n) begin
      read_reset_alone_seen <= 1'b1;
    end else begin
      read_reset_alone_seen <= read_reset_alone_seen;
    end
  end

  c_tracked_read_when_full :
  cover property (@(posedge rd_clk)
      reset_seen && read_accept && tracked_due && occupancy == PTR_W'(DEPTH));

  c_tracked_read_after_write_reset :
  cover property (@(posedge rd_clk)
      write_reset_alone_seen && both_rst_n && read_accept && tracked_due);

  c_tracked_read_after_read_reset :
  cover property (@(posedge rd_clk)
      read_reset_alone_seen && both_rst_n && read_accept && tracked_due);

  c_write_while_reader_in_reset :
  cover property (@(posedge wr_clk) reset_seen && write_accept && !read_live);

endmodule
