// Simulation form of the async FIFO proof, bound into bk_async_fifo
module bk_async_fifo_checker #(
    parameter int unsigned WIDTH = 33,
    parameter int unsigned DEPTH_LOG2 = 4,
    localparam int unsigned DEPTH = 2 ** DEPTH_LOG2,
    localparam int unsigned PTR_W = DEPTH_LOG2 + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_full,
    input logic [PTR_W-1:0] wr_level,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_empty,
    input logic [PTR_W-1:0] rd_level
);

  // Checks start at the first reset
  logic both_rst_n;
  logic reset_seen = 1'b0;

  assign both_rst_n = wr_rst_n && rd_rst_n;

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= reset_seen;
    end
  end

  // Port liveness
  logic [1:0] write_edges;
  logic [1:0] read_edges;
  logic write_live;
  logic read_live;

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

  // First read clock edge of the run
  // When the read side's reset synchronizer powers up low, Verilator sees no falling edge on it, so
  // the read flops keep their random start values until they take the reset branch at the first
  // rd_clk edge, and rd_empty is sampled at that same edge. We leave that one edge out of the quiet
  // check, because the reset is level-sensitive in silicon and the proof covers it.
  logic read_clocked = 1'b0;

  always_ff @(posedge rd_clk) begin
    read_clocked <= 1'b1;
  end

  // Transfer counts and every written entry
  logic write_accept;
  logic read_accept;
  logic [PTR_W-1:0] write_count;
  logic [PTR_W-1:0] read_count;
  logic [PTR_W-1:0] occupancy;
  logic [WIDTH-1:0] written[2*DEPTH];
  int unsigned reads_checked;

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

  always_ff @(posedge wr_clk) begin
    if (write_accept) begin
      written[write_count] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_count <= '0;
    end else if (read_accept) begin
      read_count <= read_count + 1'b1;
    end
  end

  // Reads checked, for the bench to see that the properties were exercised
  always_ff @(posedge rd_clk) begin
    if (!reset_seen) begin
      reads_checked <= 0;
    end else if (read_accept) begin
      reads_checked <= reads_checked + 1;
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

  // Order, loss and duplication
  a_read_in_order :
  assert property (@(posedge rd_clk) disable iff (!reset_seen)
      read_accept |-> rd_data == written[read_count]);

  // Neither port goes past the entries it holds
  a_no_read_of_empty :
  assert property (@(posedge rd_clk) disable iff (!reset_seen) read_accept |-> occupancy != '0);

  a_no_write_into_full :
  assert property (@(posedge wr_clk) disable iff (!reset_seen)
      write_accept |-> occupancy < PTR_W'(DEPTH));

  a_occupancy_bounded :
  assert property (@(posedge rd_clk) disable iff (!reset_seen) occupancy <= PTR_W'(DEPTH));

  // Levels are conservative
  a_read_level_conservative :
  assert property (@(posedge rd_clk) disable iff (!reset_seen) read_live |-> rd_level <= occupancy);

  a_write_level_conservative :
  assert property (@(posedge wr_clk) disable iff (!reset_seen)
      write_live |-> wr_level >= occupancy);

  // Every transfer reaches the reader within three of its edges and the writer within two
  a_write_seen_by_reader :
  assert property (@(posedge rd_clk) disable iff (!reset_seen)
      read_live_edges == 2'd3 |-> rd_level >= write_count_oldest - read_count);

  a_read_seen_by_writer :
  assert property (@(posedge wr_clk) disable iff (!reset_seen)
      write_live_edges == 2'd2 |-> wr_level <= write_count - read_count_old);

  // A port in reset offers nothing
  a_read_side_quiet_in_reset :
  assert property (@(posedge rd_clk) disable iff (!reset_seen)
      read_clocked && read_side_held |-> rd_empty);

endmodule
