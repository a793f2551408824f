// Tiles a 1R1W RAM out of the ASAP7 fakeregfile macros
//
// We pick the macro kind that covers the array in the least macro area and tile it like the one-port
// RAM. The macros have a bit write mask, which we hold at all ones. A read and a write of one address
// in the same cycle are taken to return the old data, as the wrapper promises.
//
// The kit's fakeregfile_128x64 is left out. Its M4 rails end 24 nm behind the pin column, against
// 72 nm in the two kinds below, and the router left spacing violations at its clock pins in every
// unit that used it, so 128-word tables are built from two 64x64 macros instead.
module bk_ram_1r1w_macros #(
    parameter  int unsigned WIDTH  = 168,
    parameter  int unsigned DEPTH  = 28,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Macro kinds: depth, width and LEF area in units of 0.001 um2
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } kind_t;

  localparam int unsigned NUM_KINDS = 2;
  localparam kind_t KINDS[NUM_KINDS] = '{'{32, 46, 102144}, '{64, 64, 234080}};

  // The tiling is chosen at elaboration, so no simulation runs these lines
  /* verilator coverage_off */
  function automatic int unsigned tiles(input int unsigned macro_depth,
                                        input int unsigned macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  function automatic int unsigned best_kind();
    longint unsigned best_area = 0;
    int unsigned best_count = 0;
    int unsigned best = 0;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      int unsigned count = tiles(KINDS[k].depth, KINDS[k].width);
      longint unsigned area = longint'(count) * KINDS[k].area;
      if (k == 0 || area < best_area || (area == best_area && count < best_count)) begin
        best_area = area;
        best_count = count;
        best = k;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_DEPTH = KINDS[KIND].depth;
  localparam int unsigned MACRO_WIDTH = KINDS[KIND].width;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned LOCAL_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

  logic [LOCAL_W-1:0] read_local;
  logic [LOCAL_W-1:0] write_local;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row_q;
  logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
  logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROW_SLOTS];

  assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata);

  if (ADDR_W > LOCAL_W) begin : g_rows
    assign read_local = raddr[LOCAL_W-1:0];
    assign write_local = waddr[LOCAL_W-1:0];
    assign read_row = ROW_W'(raddr[ADDR_W-1:LOCAL_W]);
    assign write_row = ROW_W'(waddr[ADDR_W-1:LOCAL_W]);
  end else begin : g_one_row
    assign read_local = LOCAL_W'(raddr);
    assign write_local = LOCAL_W'(waddr);
    assign read_row = '0;
    assign write_row = '0;
  end

  always_ff @(posedge clk) begin
    if (re) begin
      read_row_q <= read_row;
    end
  end

  assign rdata = row_rdata[read_row_q][WIDTH-1:0];

  // Rows past the end read as zero so an out-of-range row select stays defined
  for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_row_pad
    assign row_rdata[r] = '0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_re;
    logic row_we;
    assign row_re = re && read_row == ROW_W'(r);
    assign row_we = we && write_row == ROW_W'(r);

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_rdata;

      assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

      case (KIND)
        0: begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (read_local),
              .rdata_out(tile_rdata),
              .wen_in   (row_we),
              .waddr_in (write_local),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
        default:
        begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (read_local),
              .rdata_out(tile_rdata),
              .wen_in   (row_we),
              .waddr_in (write_local),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      endcase
    end
  end

endmodule
