// Dual-clock FIFO with Gray-coded pointers
//
// Each side keeps a binary and a Gray pointer one bit wider than the address and sees the other
// side's Gray pointer through bk_sync. Either reset clears both sides. The write side takes the read
// reset at once, while the read side takes the write reset through a synchronizer on rd_clk, so the
// logic behind rd_empty, rd_level and rd_data sees the read side clear on a clock edge. A write reset
// alone must therefore stay low for at least two rd_clk edges. Read data shows the oldest entry while
// rd_empty is low, and writes into a full FIFO and reads of an empty one are ignored.
module bk_async_fifo #(
    parameter int unsigned WIDTH = 33,
    parameter int unsigned DEPTH_LOG2 = 4,
    localparam int unsigned DEPTH = 2 ** DEPTH_LOG2,
    localparam int unsigned PTR_W = DEPTH_LOG2 + 1
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_en,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_full,
    output logic [PTR_W-1:0] wr_level,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_en,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_empty,
    output logic [PTR_W-1:0] rd_level
);

  if (DEPTH_LOG2 < 1 || WIDTH * DEPTH > 4096) begin : g_bad_size
    $error("bk_async_fifo holds 2 to 4,096 bits in flops, got %0d x %0d", DEPTH, WIDTH);
  end

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  localparam int unsigned WRITE_PTR_STAGES = 3;

  logic wr_side_rst_n;
  logic rd_side_rst_n;
  logic rd_own_rst_n;
  logic wr_run_rd;

  logic [WIDTH-1:0] mem[DEPTH];

  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] rd_gray_synced;
  logic wr_accept;

  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] wr_gray_synced;
  logic rd_accept;

  // Side resets
  bk_reset_sync u_wr_reset_sync (
      .clk      (wr_clk),
      .rst_n_in (wr_rst_n && rd_rst_n),
      .rst_n_out(wr_side_rst_n)
  );

  bk_reset_sync u_rd_reset_sync (
      .clk      (rd_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(rd_own_rst_n)
  );

  // The write reset reaches the read side as a synchronized level that falls on an rd_clk edge
  bk_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_wr_reset_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_rst_n),
      .q    (wr_run_rd)
  );

  assign rd_side_rst_n = rd_own_rst_n && wr_run_rd;

  // Write side
  assign wr_level = wr_bin_q - from_gray(rd_gray_synced);
  assign wr_full = wr_level == PTR_W'(DEPTH);
  // Writes are gated in reset too, because the read side can still take old entries for two rd_clk
  // edges after a write reset falls.
  assign wr_accept = wr_en && !wr_full && wr_side_rst_n;
  assign wr_bin_next = wr_bin_q + PTR_W'(wr_accept);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= to_gray(wr_bin_next);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_accept) begin
      mem[wr_bin_q[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  bk_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_synced)
  );

  // Read side
  assign rd_level = from_gray(wr_gray_synced) - rd_bin_q;
  assign rd_empty = wr_gray_synced == rd_gray_q;
  assign rd_accept = rd_en && !rd_empty;
  assign rd_bin_next = rd_bin_q + PTR_W'(rd_accept);
  assign rd_data = mem[rd_bin_q[DEPTH_LOG2-1:0]];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= to_gray(rd_bin_next);
    end
  end

  // One stage more than the write reset's path to this side. A write reset clears the write pointer
  // at once, and the extra stage keeps a pointer caught in that jump from reaching the read logic
  // before the read side is itself in reset, even when the reset synchronizer resolves an edge late.
  bk_sync #(
      .WIDTH (PTR_W),
      .STAGES(WRITE_PTR_STAGES)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_synced)
  );

`ifndef SYNTHESIS
  // Checks also follow the raw resets, because a side's synchronizer flops hold random values until
  // the first clock edge when both resets are low from power-up.
  logic wr_checks_off;
  logic rd_checks_off;

  assign wr_checks_off = !(wr_side_rst_n && wr_rst_n && rd_rst_n);
  assign rd_checks_off = !(rd_side_rst_n && wr_rst_n && rd_rst_n);

  property p_full_write_ignored;
    @(posedge wr_clk) disable iff (wr_checks_off) wr_en && wr_full |=> wr_bin_q == $past(
        wr_bin_q
    );
  endproperty
  a_full_write_ignored :
  assert property (p_full_write_ignored);

  property p_empty_read_ignored;
    @(posedge rd_clk) disable iff (rd_checks_off) rd_en && rd_empty |=> rd_bin_q == $past(
        rd_bin_q
    );
  endproperty
  a_empty_read_ignored :
  assert property (p_empty_read_ignored);

  property p_write_level_bounded;
    @(posedge wr_clk) disable iff (wr_checks_off) wr_level <= PTR_W'(DEPTH);
  endproperty
  a_write_level_bounded :
  assert property (p_write_level_bounded);

  property p_read_level_bounded;
    @(posedge rd_clk) disable iff (rd_checks_off) rd_level <= PTR_W'(DEPTH);
  endproperty
  a_read_level_bounded :
  assert property (p_read_level_bounded);

  property p_empty_matches_level;
    @(posedge rd_clk) disable iff (rd_checks_off) rd_empty == (rd_level == '0);
  endproperty
  a_empty_matches_level :
  assert property (p_empty_matches_level);

  property p_write_reset_reaches_read_side;
    @(posedge rd_clk) disable iff (!rd_rst_n) !wr_rst_n |=> ##1 rd_empty && rd_level == '0;
  endproperty
  a_write_reset_reaches_read_side :
  assert property (p_write_reset_reaches_read_side);

  property p_write_gray_one_step;
    @(posedge wr_clk) disable iff (wr_checks_off) $onehot0(
        wr_gray_q ^ $past(wr_gray_q)
    );
  endproperty
  a_write_gray_one_step :
  assert property (p_write_gray_one_step);

  property p_read_gray_one_step;
    @(posedge rd_clk) disable iff (rd_checks_off) $onehot0(
        rd_gray_q ^ $past(rd_gray_q)
    );
  endproperty
  a_read_gray_one_step :
  assert property (p_read_gray_one_step);
`endif

endmodule
