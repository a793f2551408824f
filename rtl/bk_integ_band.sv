// Between-band check: compares the epoch-to-epoch phase changes of partnered slaves on two bands
//
// bk_meas streams every active slave's relative phase into the current bank of a phase RAM, then an
// end marker. We then walk the partner entries in order. A checked entry reads both slaves' current
// and previous phases and their status as of the epoch, and if both are clean it multiplies the band-0
// change by the wavelength ratio, one 16 x 8 partial product at a time, and compares it with the
// band-1 change. After the walk the banks swap and the verdict goes back to bk_meas.
module bk_integ_band
  import bk_pkg::*;
  import bk_integ_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane,
    localparam int unsigned PAIRS = SLOTS / 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                          band_valid,
    output logic                          band_ready,
    input  logic        [     SLOT_W-1:0] band_slot,
    input  logic signed [REL_PHASE_W-1:0] band_phase,
    input  logic                          band_end,

    output logic             verdict_valid,
    output logic [SLOTS-1:0] verdict_slip,

    output logic              flag_valid,
    output logic [SLOT_W-1:0] flag_first,
    output logic [SLOT_W-1:0] flag_second,

    output logic                          read_req,
    output logic             [SLOT_W-1:0] read_slot,
    input  logic                          read_grant,
    input  logic                          rsp_valid,
    input  bk_reader_e                    rsp_reader,
    input  bk_status_entry_t              rsp_epoch,
    input  logic                          rsp_epoch_ok,

    input logic [PAIRS-1:0] slave_band,
    input logic [31:0] band_ratio,
    input logic [31:0] band_tol,
    input logic [NUM_PARTNERS-1:0] partner_enable,
    input logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair
);

  localparam int unsigned PAIR_INDEX_W = PAIRS > 1 ? $clog2(PAIRS) : 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned RAM_DEPTH = 2 * PAIRS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned PRODUCTS = 8;

  typedef enum logic [3:0] {
    BAND_COLLECT,
    BAND_ENTRY,
    BAND_READ,
    BAND_STATUS_FIRST,
    BAND_STATUS_SECOND,
    BAND_STATUS_WAIT,
    BAND_DIFF,
    BAND_SELECT,
    BAND_PRODUCT,
    BAND_SHIFT,
    BAND_ADD_LOW,
    BAND_ADD_HIGH,
    BAND_COMPARE,
    BAND_FLAG,
    BAND_NEXT,
    BAND_FINISH
  } band_e;

  band_e state;
  logic bank;
  logic [1:0][PAIRS-1:0] seen;
  logic [PAIRS-1:0] ok_previous;
  logic [PAIRS-1:0] ok_current;
  logic [PAIR_W-1:0] entry;
  logic [PAIR_W-1:0] partner;
  logic [PAIR_INDEX_W-1:0] entry_index;
  logic [PAIR_INDEX_W-1:0] partner_index;

  assign entry_index   = entry[PAIR_INDEX_W-1:0];
  assign partner_index = partner[PAIR_INDEX_W-1:0];
  logic entry_checked;

  // Phase RAM: bank b, pair p at b * PAIRS + p
  logic ram_re;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic signed [REL_PHASE_W-1:0] ram_rdata;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [1:0] read_step;
  logic [1:0] capture_step;
  logic capture_valid;
  logic signed [REL_PHASE_W-1:0] first_now;
  logic signed [REL_PHASE_W-1:0] second_now;
  logic signed [REL_PHASE_W-1:0] first_before;
  logic signed [REL_PHASE_W-1:0] second_before;
  logic [1:0] status_count;
  logic first_ok;
  logic second_ok;

  function automatic logic [RAM_ADDR_W-1:0] phase_address(input logic bank_select,
                                                          input logic [PAIR_INDEX_W-1:0] pair);
    return RAM_ADDR_W'(bank_select ? PAIRS : 0) + RAM_ADDR_W'(pair);
  endfunction

  assign band_ready = rst_n && state == BAND_COLLECT;
  assign ram_we = band_valid && band_ready && !band_end;
  assign ram_waddr = phase_address(bank, band_slot[PAIR_INDEX_W:1]);

  // RAM enables are gated with reset, because the pipeline flops hold random values until the
  // first clock edge of a reset that starts low, and the RAM checks every access.
  always_comb begin
    ram_re = rst_n && state == BAND_READ;
    case (read_step)
      2'd0: ram_raddr = phase_address(bank, entry_index);
      2'd1: ram_raddr = phase_address(bank, partner_index);
      2'd2: ram_raddr = phase_address(!bank, entry_index);
      default: ram_raddr = phase_address(!bank, partner_index);
    endcase
  end

  bk_ram_1r1w #(
      .WIDTH(REL_PHASE_W),
      .DEPTH(RAM_DEPTH)
  ) u_phase_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(band_phase)
  );

  // Entry decode. The partner table is 56 entries at every size, so the walk guards its reads.
  logic entry_enabled;

  assign partner = 32'(entry) < NUM_PARTNERS ? partner_pair[entry] : '0;
  assign entry_enabled = 32'(entry) < NUM_PARTNERS ? partner_enable[entry] : 1'b0;
  assign entry_checked = entry_enabled && 32'(partner) < PAIRS && entry < partner;

  // Slaves of the entry, as full slot numbers and as indices into per-slot vectors
  logic [SLOT_W-1:0] first_slave;
  logic [SLOT_W-1:0] second_slave;
  logic [SLOT_INDEX_W-1:0] first_slot;
  logic [SLOT_INDEX_W-1:0] second_slot;

  assign first_slave  = {entry, 1'b1};
  assign second_slave = {partner, 1'b1};
  assign first_slot   = first_slave[SLOT_INDEX_W-1:0];
  assign second_slot  = second_slave[SLOT_INDEX_W-1:0];

  // History of both pairs, read only for a checked entry, whose pairs are below PAIRS
  logic first_history;
  logic second_history;
  logic first_band;
  logic second_band;

  always_comb begin
    first_history  = 1'b0;
    second_history = 1'b0;
    first_band     = 1'b0;
    second_band    = 1'b0;
    if (32'(entry_index) < PAIRS) begin
      first_history = ok_previous[entry_index] && seen[0][entry_index] && seen[1][entry_index];
    end
    if (32'(partner_index) < PAIRS) begin
      second_history = ok_previous[partner_index] && seen[0][partner_index] &&
          seen[1][partner_index];
    end
    if (32'(entry_index) < PAIRS) begin
      first_band = slave_band[entry_index];
    end
    if (32'(partner_index) < PAIRS) begin
      second_band = slave_band[partner_index];
    end
  end

  assign read_req  = state == BAND_STATUS_FIRST || state == BAND_STATUS_SECOND;
  assign read_slot = state == BAND_STATUS_SECOND ? second_slave : first_slave;

  // Changes, product and comparison
  logic signed [REL_PHASE_W-1:0] first_change;
  logic signed [REL_PHASE_W-1:0] second_change;
  logic compare;
  logic negative;
  logic [31:0] magnitude;
  logic signed [31:0] band_one;
  logic [2:0] product_index;
  logic [23:0] partial;
  logic [15:0] chunk;
  logic [7:0] ratio_byte;
  logic [63:0] addend;
  logic [63:0] product;
  logic low_carry;
  logic signed [35:0] difference;
  logic flagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= BAND_COLLECT;
      bank          <= 1'b0;
      seen          <= '0;
      ok_previous   <= '0;
      ok_current    <= '0;
      entry         <= '0;
      read_step     <= '0;
      capture_step  <= '0;
      capture_valid <= 1'b0;
      first_now     <= '0;
      second_now    <= '0;
      first_before  <= '0;
      second_before <= '0;
      status_count  <= '0;
      first_ok      <= 1'b0;
      second_ok     <= 1'b0;
      first_change  <= '0;
      second_change <= '0;
      compare       <= 1'b0;
      negative      <= 1'b0;
      magnitude     <= '0;
      band_one      <= '0;
      product_index <= '0;
      partial       <= '0;
      chunk         <= '0;
      ratio_byte    <= '0;
      addend        <= '0;
      product       <= '0;
      low_carry     <= 1'b0;
      difference    <= '0;
      flagged       <= 1'b0;
      verdict_slip  <= '0;
    end else begin
      capture_valid <= ram_re;
      capture_step  <= read_step;
      if (capture_valid) begin
        case (capture_step)
          2'd0: first_now <= ram_rdata;
          2'd1: second_now <= ram_rdata;
          2'd2: first_before <= ram_rdata;
          default: second_before <= ram_rdata;
        endcase
      end
      if (rsp_valid && rsp_reader == READER_BAND) begin
        status_count <= status_count + 2'd1;
        if (status_count == '0) begin
          first_ok <= rsp_epoch_ok && rsp_epoch.valid && !rsp_epoch.dirty;
        end else begin
          second_ok <= rsp_epoch_ok && rsp_epoch.valid && !rsp_epoch.dirty;
        end
      end

      case (state)
        BAND_COLLECT: begin
          if (ram_we) begin
            seen[bank][band_slot[PAIR_INDEX_W:1]] <= 1'b1;
          end
          if (band_valid && band_end) begin
            entry        <= '0;
            ok_current   <= '0;
            verdict_slip <= '0;
            state        <= BAND_ENTRY;
          end
        end
        BAND_ENTRY: begin
          read_step    <= '0;
          status_count <= '0;
          flagged      <= 1'b0;
          state        <= entry_checked ? BAND_READ : BAND_NEXT;
        end
        BAND_READ: begin
          read_step <= read_step + 2'd1;
          if (read_step == 2'd3) begin
            state <= BAND_STATUS_FIRST;
          end
        end
        BAND_STATUS_FIRST: begin
          if (read_grant) begin
            state <= BAND_STATUS_SECOND;
          end
        end
        BAND_STATUS_SECOND: begin
          if (read_grant) begin
            state <= BAND_STATUS_WAIT;
          end
        end
        BAND_STATUS_WAIT: begin
          if (status_count == 2'd2 || (rsp_valid && rsp_reader == READER_BAND)) begin
            state <= BAND_DIFF;
          end
        end
        BAND_DIFF: begin
          first_change <= first_now - first_before;
          second_change <= second_now - second_before;
          ok_current[entry_index] <= first_ok;
          ok_current[partner_index] <= second_ok;
          compare <= first_ok && second_ok && first_history && second_history &&
              first_band != second_band &&
              band_ratio != '0;
          state <= BAND_SELECT;
        end
        // Both magnitudes are formed from the registered changes and the band picks one after
        // the negation, because the band lookup is as deep as the negation itself
        BAND_SELECT: begin
          logic signed [31:0] first_zero;
          logic signed [31:0] second_zero;
          logic [31:0] first_magnitude;
          logic [31:0] second_magnitude;
          first_zero = first_change[REL_PHASE_W-1:16];
          second_zero = second_change[REL_PHASE_W-1:16];
          first_magnitude = first_zero < 0 ? unsigned'(-first_zero) : unsigned'(first_zero);
          second_magnitude = second_zero < 0 ? unsigned'(-second_zero) : unsigned'(second_zero);
          if (first_band) begin
            band_one  <= first_zero;
            negative  <= second_zero < 0;
            magnitude <= second_magnitude;
            chunk     <= second_magnitude[15:0];
          end else begin
            band_one  <= second_zero;
            negative  <= first_zero < 0;
            magnitude <= first_magnitude;
            chunk     <= first_magnitude[15:0];
          end
          ratio_byte <= band_ratio[7:0];
          product <= '0;
          product_index <= '0;
          state <= compare ? BAND_PRODUCT : BAND_NEXT;
        end
        // The operands of each product are picked in the cycle before it, so that the multiplier
        // starts from registers
        BAND_PRODUCT: begin
          partial <= chunk * ratio_byte;
          state   <= BAND_SHIFT;
        end
        // The shifted partial is registered before the low add, which missed the clock with the
        // shift in front of it
        BAND_SHIFT: begin
          addend <= {40'b0, partial} << (16 * product_index[2] + 8 * product_index[1:0]);
          state  <= BAND_ADD_LOW;
        end
        BAND_ADD_LOW: begin
          logic [32:0] low_sum;
          low_sum = {1'b0, product[31:0]} + {1'b0, addend[31:0]};
          product[31:0] <= low_sum[31:0];
          low_carry <= low_sum[32];
          state <= BAND_ADD_HIGH;
        end
        BAND_ADD_HIGH: begin
          logic [2:0] next_index;
          next_index = product_index + 3'd1;
          product[63:32] <= product[63:32] + addend[63:32] + 32'(low_carry);
          product_index <= next_index;
          chunk <= next_index[2] ? magnitude[31:16] : magnitude[15:0];
          ratio_byte <= band_ratio[8*next_index[1:0]+:8];
          state <= product_index == 3'(PRODUCTS - 1) ? BAND_COMPARE : BAND_PRODUCT;
        end
        BAND_COMPARE: begin
          logic signed [35:0] expected;
          expected = negative ? -$signed({2'b0, product[63:30]}) : $signed({2'b0, product[63:30]});
          difference <= 36'(band_one) - expected;
          state <= BAND_FLAG;
        end
        BAND_FLAG: begin
          logic [35:0] size;
          size = difference < 0 ? unsigned'(-difference) : unsigned'(difference);
          if (size > {4'b0, band_tol}) begin
            flagged <= 1'b1;
            verdict_slip[first_slot] <= 1'b1;
            verdict_slip[second_slot] <= 1'b1;
          end
          state <= BAND_NEXT;
        end
        BAND_NEXT: begin
          flagged <= 1'b0;
          if (32'(entry) == PAIRS - 1) begin
            state <= BAND_FINISH;
          end else begin
            entry <= entry + 1'b1;
            state <= BAND_ENTRY;
          end
        end
        BAND_FINISH: begin
          bank <= !bank;
          seen[!bank] <= '0;
          ok_previous <= ok_current;
          state <= BAND_COLLECT;
        end
        default: state <= BAND_COLLECT;
      endcase
    end
  end

  assign verdict_valid = state == BAND_FINISH;
  assign flag_valid = state == BAND_NEXT && flagged;
  assign flag_first = first_slave;
  assign flag_second = second_slave;

  logic unused_epoch_fields;
  assign unused_epoch_fields = ^{rsp_epoch, band_slot[0], product[29:0], first_change[15:0],
                                 second_change[15:0]};

`ifndef SYNTHESIS
  property p_verdict_after_end;
    @(posedge clk) disable iff (!rst_n) verdict_valid |-> state == BAND_FINISH;
  endproperty
  a_verdict_after_end :
  assert property (p_verdict_after_end);

  property p_phases_from_slaves;
    @(posedge clk) disable iff (!rst_n) ram_we |-> band_slot[0] && 32'(band_slot) < SLOTS;
  endproperty
  a_phases_from_slaves :
  assert property (p_phases_from_slaves);

  property p_status_pair;
    @(posedge clk) disable iff (!rst_n) state == BAND_DIFF |-> status_count == 2'd2 ||
        (rsp_valid && rsp_reader == READER_BAND);
  endproperty
  a_status_pair :
  assert property (p_status_pair);

  property p_checked_pairs_in_range;
    @(posedge clk) disable iff (!rst_n) state == BAND_DIFF |-> 32'(entry) < PAIRS &&
        32'(partner) < PAIRS;
  endproperty
  a_checked_pairs_in_range :
  assert property (p_checked_pairs_in_range);
`endif

endmodule
