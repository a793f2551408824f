// Tiles a one-port RAM out of the ASAP7 fakeram macros
//
// We pick the macro kind that covers the array in the least macro area, then place rows of macros
// for depth and columns for width. The read row is registered one-hot, so the macro outputs are
// picked by an AND-OR in the cycle after the read with no row decode in the way.
module bk_ram_1rw_macros #(
    parameter  int unsigned WIDTH  = 34,
    parameter  int unsigned DEPTH  = 1792,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro kinds: depth, width and LEF area in units of 0.001 um2
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } kind_t;

  localparam int unsigned NUM_KINDS = 15;
  localparam kind_t KINDS[NUM_KINDS] = '{
      '{256, 34, 375060},
      '{256, 32, 351120},
      '{256, 256, 2793000},
      '{2048, 39, 3386978},
      '{128, 64, 361152},
      '{64, 256, 1556100},
      '{64, 21, 61712},
      '{64, 25, 78660},
      '{64, 28, 87780},
      '{256, 128, 1404480},
      '{256, 64, 702240},
      '{32, 46, 68096},
      '{512, 8, 175560},
      '{64, 20, 59584},
      '{64, 22, 65968}
  };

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

  logic [         LOCAL_W-1:0] local_addr;
  logic [           ROW_W-1:0] row;
  logic [            ROWS-1:0] row_select;
  logic [            ROWS-1:0] read_select_q;
  logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
  logic [COLS*MACRO_WIDTH-1:0] row_rdata      [ROWS];
  logic [COLS*MACRO_WIDTH-1:0] selected_rdata;

  assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata);

  if (ADDR_W > LOCAL_W) begin : g_rows
    assign local_addr = addr[LOCAL_W-1:0];
    assign row = ROW_W'(addr[ADDR_W-1:LOCAL_W]);
  end else begin : g_one_row
    assign local_addr = LOCAL_W'(addr);
    assign row = '0;
  end

  // Read row select
  // A row past the end sets no select bit, so its read gives zero.
  for (genvar r = 0; r < ROWS; r++) begin : g_select
    assign row_select[r] = row == ROW_W'(r);
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_select_q <= row_select;
    end
  end

  always_comb begin
    selected_rdata = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      selected_rdata |= row_rdata[r] & {(COLS * MACRO_WIDTH) {read_select_q[r]}};
    end
  end

  assign rdata = selected_rdata[WIDTH-1:0];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;
    assign row_en = en && row_select[r];

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_rdata;

      assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

      case (KIND)
        0: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        1: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        2: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        3: begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        5: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        6: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        7: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        8: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        9: begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        10: begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        11: begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        12: begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        13: begin : g_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        default:
        begin : g_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(local_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      endcase
    end
  end

endmodule
