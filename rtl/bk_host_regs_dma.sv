// DMA ring and DMA control registers of the window 0x00400
module bk_host_regs_dma
  import bk_pkg::*;
#(
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned RING_SELECT_W = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [            5:0] dma_word,
    input  logic                   op_write,
    input  logic [AXIL_DATA_W-1:0] write_data,
    input  logic                   write_en,
    output logic                   mapped,
    output logic [AXIL_DATA_W-1:0] read_data,
    output logic                   refuse,

    output logic [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    output logic [NUM_RINGS-1:0]                   ring_enable,
    output logic [NUM_RINGS-1:0]                   ring_error_clear,
    input  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index,
    input  logic [NUM_RINGS-1:0]                   ring_error,
    input  logic [NUM_RINGS-1:0][            31:0] ring_drop_count,
    output logic [          3:0]                   dma_awcache,
    output logic [          2:0]                   dma_awprot,
    input  logic [          2:0]                   dma_outstanding
);

  localparam logic [3:0] AWCACHE_RESET = 4'h3;

  // DMA window words
  localparam logic [5:0] W_DMA_CTRL = 6'h18;
  localparam logic [5:0] W_DMA_STATUS = 6'h19;
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_WRITE_INDEX = 3'd3;
  localparam logic [2:0] RING_READ_INDEX = 3'd4;
  localparam logic [2:0] RING_CTRL = 3'd5;
  localparam logic [2:0] RING_STATUS = 3'd6;
  localparam logic [2:0] RING_DROP_COUNT = 3'd7;

  logic [RING_SELECT_W-1:0] ring_select;
  logic [2:0] ring_field;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-7:0] ring_base_q;
  logic [NUM_RINGS-1:0] ring_full;
  logic [2**RING_SELECT_W-1:0][AXIL_DATA_W-1:0] ring_reads;
  logic [2**RING_SELECT_W-1:0] ring_refusals;

  assign ring_select = dma_word[4:3];
  assign ring_field  = dma_word[2:0];

  // Read value of the held word
  always_comb begin
    mapped = 1'b0;
    read_data = '0;
    refuse = 1'b0;
    if (dma_word == W_DMA_CTRL) begin
      mapped = 1'b1;
      read_data[6:0] = {dma_awprot, dma_awcache};
    end else if (dma_word == W_DMA_STATUS) begin
      mapped = 1'b1;
      read_data[2:0] = dma_outstanding;
    end else if (dma_word[5] == 1'b0 && ring_select != 2'd3) begin
      mapped = 1'b1;
      read_data = ring_reads[ring_select];
      refuse = op_write && ring_refusals[ring_select];
    end
  end

  // DMA registers
  // Ring select 3 reads a zero entry, so the decode never indexes past the last ring, where
  // simulation and the netlist would disagree.
  assign ring_reads[2**RING_SELECT_W-1:NUM_RINGS] = '0;
  assign ring_refusals[2**RING_SELECT_W-1:NUM_RINGS] = '0;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic select;
    logic [RING_INDEX_W-1:0] next_write;
    logic [AXIL_DATA_W-1:0] read_value;
    logic write_refused;

    assign select = write_en && dma_word[5] == 1'b0 && ring_select == 2'($unsigned(r));
    assign next_write = ring_write_index[r] + 1'b1 == ring_size[r] ? '0 :
        ring_write_index[r] + 1'b1;
    assign ring_full[r] = ring_size[r] <= RING_INDEX_W'(1'b1) || next_write == ring_read_index[r];
    assign ring_base[r] = {ring_base_q[r], 6'b0};

    // Read value and write refusal of each field
    always_comb begin
      read_value    = '0;
      write_refused = 1'b0;
      case (ring_field)
        RING_BASE_LO: begin
          read_value    = {ring_base_q[r][25:0], 6'b0};
          write_refused = ring_enable[r];
        end
        RING_BASE_HI: begin
          read_value[7:0] = ring_base_q[r][33:26];
          write_refused   = ring_enable[r];
        end
        RING_SIZE: begin
          read_value[RING_INDEX_W-1:0] = ring_size[r];
          write_refused                = ring_enable[r];
        end
        RING_WRITE_INDEX: read_value[RING_INDEX_W-1:0] = ring_write_index[r];
        RING_READ_INDEX: begin
          read_value[RING_INDEX_W-1:0] = ring_read_index[r];
          write_refused                = write_data[RING_INDEX_W-1:0] >= ring_size[r];
        end
        RING_CTRL:        read_value[0] = ring_enable[r];
        RING_STATUS:      read_value[1:0] = {ring_full[r], ring_error[r]};
        RING_DROP_COUNT:  read_value = ring_drop_count[r];
        default:          ;
      endcase
    end

    assign ring_reads[r] = read_value;
    assign ring_refusals[r] = write_refused;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_base_q[r]      <= '0;
        ring_size[r]        <= '0;
        ring_read_index[r]  <= '0;
        ring_enable[r]      <= 1'b0;
        ring_error_clear[r] <= 1'b0;
      end else begin
        ring_error_clear[r] <= select && ring_field == RING_STATUS && write_data[0];
        if (select) begin
          case (ring_field)
            RING_BASE_LO: ring_base_q[r][25:0] <= write_data[31:6];
            RING_BASE_HI: ring_base_q[r][33:26] <= write_data[7:0];
            RING_SIZE: ring_size[r] <= write_data[RING_INDEX_W-1:0];
            RING_READ_INDEX: ring_read_index[r] <= write_data[RING_INDEX_W-1:0];
            RING_CTRL: begin
              ring_enable[r] <= write_data[0];
              if (write_data[0] && !ring_enable[r]) begin
                ring_read_index[r] <= '0;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_awcache <= AWCACHE_RESET;
      dma_awprot  <= '0;
    end else if (write_en && dma_word == W_DMA_CTRL) begin
      dma_awcache <= write_data[3:0];
      dma_awprot  <= write_data[6:4];
    end
  end

`ifndef SYNTHESIS
  a_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ring_base[0][5:0] == '0 &&
      ring_base[1][5:0] == '0 && ring_base[2][5:0] == '0);

  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ring_error_clear != '0 |=>
      ring_error_clear == '0 || $past(
      write_en
  ));
`endif

endmodule
