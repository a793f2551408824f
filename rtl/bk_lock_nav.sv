// Navigation symbol buffers and packet builder of the lock detector
//
// Each slot has two banks of six 64-bit words in the symbol RAM. The lock pipeline fills the open
// bank one word at a time and closes it into a small packet queue, which also flips the slot's bank.
// The builder reads a closed bank word by word and presents the 64-byte packet to the DMA engine.
module bk_lock_nav
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type record_t = bk_record_t,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane
) (
    input logic clk,
    input logic rst_n,

    input logic              word_valid,
    input logic [SLOT_W-1:0] word_slot,
    input logic [       2:0] word_index,
    input logic [      63:0] word_data,

    input logic                      close_valid,
    input logic [        SLOT_W-1:0] close_slot,
    input logic [        SLOT_W-1:0] close_slot_ahead,
    input logic [               5:0] close_count,
    input logic [SAMPLE_INDEX_W-1:0] close_index,
    input logic [               7:0] close_dumps,
    input logic                      close_bit_sync,
    input logic                      close_sec_sync,

    output logic    nav_valid,
    input  logic    nav_ready,
    output record_t nav_packet,

    output logic [31:0] drop_count
);

  localparam int unsigned WORDS_PER_SLOT = 2 * PACKET_WORDS;
  localparam int unsigned DEPTH = SLOTS * WORDS_PER_SLOT;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic [5:0] count;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [15:0] number;
    logic [7:0] dumps;
    logic bit_sync;
    logic sec_sync;
  } packet_t;

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_READ,
    BUILD_OFFER
  } build_e;

  logic [SLOTS-1:0] bank;
  logic [SLOTS-1:0][15:0] number;
  packet_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_head;
  logic [QUEUE_PTR_W-1:0] queue_tail;
  logic [QUEUE_PTR_W:0] queue_level;
  logic queue_push;
  logic queue_pop;

  build_e build_state;
  packet_t building;
  logic [2:0] read_word;
  logic read_pending;
  logic [2:0] pending_word;
  logic [PACKET_WORDS-1:0][63:0] symbols;
  logic ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [ADDR_W-1:0] read_address;
  logic [63:0] ram_rdata;
  logic write_pending;
  logic [ADDR_W-1:0] write_address;
  logic [63:0] write_data;
  logic [SLOT_W-1:0] write_slot;
  logic write_bank;
  logic [2:0] write_word;
  logic bypass_hit;
  logic [63:0] bypass_data;

  function automatic logic [ADDR_W-1:0] word_address(
      input logic [SLOT_W-1:0] slot, input logic bank_select, input logic [2:0] word);
    logic [ADDR_W+3:0] base;
    base = ({(ADDR_W + 4 - SLOT_W)'(0), slot} << 3) + ({(ADDR_W + 4 - SLOT_W)'(0), slot} << 2);
    return ADDR_W'(base + (bank_select ? (ADDR_W + 4)'(PACKET_WORDS) : '0) + (ADDR_W + 4)'(word));
  endfunction

  // Symbol RAM writes, one cycle late
  // The address sum would otherwise drive every macro in the cycle it is formed. The bank is taken
  // in the request cycle, before a close in that cycle flips it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
    end else begin
      write_pending <= word_valid;
    end
  end

  // Bank and packet number of the slots in hand
  logic word_bank;
  logic close_bank;
  logic [15:0] close_number;

  assign word_bank = 32'(word_slot) < SLOTS ? bank[word_slot[SLOT_INDEX_W-1:0]] : 1'b0;

  // The bank and number of a close are read a cycle ahead, from the slot one stage before the
  // close, to keep the slot select off the path into the number registers. A close of that same
  // slot in the cycle of the read hands on its own new values instead.
  logic ahead_hit;

  assign ahead_hit = close_valid && 32'(close_slot) < SLOTS && close_slot == close_slot_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_bank   <= 1'b0;
      close_number <= '0;
    end else if (ahead_hit) begin
      close_bank   <= !close_bank;
      close_number <= close_number + 16'd1;
    end else begin
      close_bank <= 32'(close_slot_ahead) < SLOTS ? bank[close_slot_ahead[SLOT_INDEX_W-1:0]] : 1'b0;
      close_number <= 32'(close_slot_ahead) < SLOTS ? number[close_slot_ahead[SLOT_INDEX_W-1:0]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      write_address <= word_address(word_slot, word_bank, word_index);
      write_data    <= word_data;
      write_slot    <= word_slot;
      write_bank    <= word_bank;
      write_word    <= word_index;
    end
  end

  // Symbol RAM
  // RAM enables are gated with reset, because the pipeline flops hold random values until the
  // first clock edge of a reset that starts low, and the RAM checks every access.
  bk_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(DEPTH)
  ) u_symbol_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (write_pending && rst_n),
      .waddr(write_address),
      .wdata(write_data)
  );

  // Packet close: number and bank move on whether the packet is queued or dropped
  assign queue_push = close_valid && queue_level != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank       <= '0;
      number     <= '0;
      drop_count <= '0;
    end else if (close_valid) begin
      bank[close_slot[SLOT_INDEX_W-1:0]]   <= !close_bank;
      number[close_slot[SLOT_INDEX_W-1:0]] <= close_number + 16'd1;
      if (!queue_push) begin
        drop_count <= drop_count + 32'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_level <= '0;
    end else begin
      if (queue_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_level <= queue_level + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= '{
          slot: close_slot,
          bank: close_bank,
          count: close_count,
          index: close_index,
          number: close_number,
          dumps: close_dumps,
          bit_sync: close_bit_sync,
          sec_sync: close_sec_sync
      };
    end
  end

  // A read of the word whose write is still pending gets the pending data, as an unregistered write
  // would have given. Only a bank refilled before the builder read it can meet this.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_hit <= 1'b0;
    end else begin
      bypass_hit <= ram_re && write_pending && write_slot == building.slot &&
          write_bank == building.bank && write_word == read_word;
    end
  end

  always_ff @(posedge clk) begin
    if (write_pending) begin
      bypass_data <= write_data;
    end
  end

  // Builder
  assign queue_pop = build_state == BUILD_IDLE && queue_level != '0;
  assign ram_re = rst_n && build_state == BUILD_READ && read_word < 3'(PACKET_WORDS);
  // The read address is a register that counts up from the bank's first word, because the address
  // sum would otherwise reach every macro in the cycle it is formed
  assign ram_raddr = read_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state  <= BUILD_IDLE;
      building     <= '0;
      read_word    <= '0;
      read_address <= '0;
      read_pending <= 1'b0;
      pending_word <= '0;
      symbols      <= '0;
    end else begin
      read_pending <= ram_re;
      pending_word <= read_word;
      if (read_pending) begin
        // Words past the last symbol hold old data, so they are sent as zeros
        symbols[pending_word] <= {3'b0, pending_word} < (building.count + 6'd7) >> 3 ?
            (bypass_hit ? bypass_data : ram_rdata) : '0;
      end
      case (build_state)
        BUILD_IDLE: begin
          if (queue_pop) begin
            building     <= queue[queue_head];
            read_word    <= '0;
            read_address <= word_address(queue[queue_head].slot, queue[queue_head].bank, 3'd0);
            build_state  <= BUILD_READ;
          end
        end
        BUILD_READ: begin
          if (read_word < 3'(PACKET_WORDS)) begin
            read_word    <= read_word + 3'd1;
            read_address <= read_address + ADDR_W'(1);
          end else if (!read_pending) begin
            build_state <= BUILD_OFFER;
          end
        end
        BUILD_OFFER: begin
          if (nav_ready) begin
            build_state <= BUILD_IDLE;
          end
        end
        default: build_state <= BUILD_IDLE;
      endcase
    end
  end

  // Packet words
  always_comb begin
    logic [7:0][63:0] words;
    words = '0;
    words[0][SAMPLE_INDEX_W-1:0] = building.index;
    words[0][54:48] = building.slot;
    words[0][63:56] = 8'(building.count);
    words[1][15:0] = building.number;
    words[1][23:16] = building.dumps;
    words[1][24] = building.bit_sync;
    words[1][25] = building.sec_sync;
    for (int w = 0; w < PACKET_WORDS; w++) begin
      words[2+w] = symbols[w];
    end
    nav_packet = record_t'(words);
  end

  assign nav_valid = build_state == BUILD_OFFER;

`ifndef SYNTHESIS
  property p_close_read_ahead;
    @(posedge clk) disable iff (!rst_n) close_valid |->
        close_bank == (32'(close_slot) < SLOTS ? bank[close_slot[SLOT_INDEX_W-1:0]] : 1'b0) &&
        close_number == (32'(close_slot) < SLOTS ? number[close_slot[SLOT_INDEX_W-1:0]] : '0);
  endproperty
  a_close_read_ahead :
  assert property (p_close_read_ahead);

  property p_offer_held;
    @(posedge clk) disable iff (!rst_n) nav_valid && !nav_ready |=> nav_valid && $stable(
        nav_packet
    );
  endproperty
  a_offer_held :
  assert property (p_offer_held);

  property p_queue_bounded;
    @(posedge clk) disable iff (!rst_n) queue_level <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  endproperty
  a_queue_bounded :
  assert property (p_queue_bounded);

  property p_close_count;
    @(posedge clk) disable iff (!rst_n) close_valid |-> close_count != '0 && close_count <= 6'(
        PACKET_SYMBOLS);
  endproperty
  a_close_count :
  assert property (p_close_count);

  // A full queue drops and counts, never overwrites
  property p_full_drops;
    @(posedge clk) disable iff (!rst_n) close_valid && queue_level == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH)
        |=> drop_count == $past(
        drop_count
    ) + 32'd1;
  endproperty
  a_full_drops :
  assert property (p_full_drops);
`endif

endmodule
