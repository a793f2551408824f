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

    output logic                    read_req,
    output logic       [SLOT_W-1:0] read_slot,
    input  logic                    read_grant,
    input  logic                    clean_valid,
    input  bk_reader_e              clean_reader,
    input  logic                    clean,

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
  localparam int unsigned CHANGE_SPLIT = 24;

  typedef enum logic [4:0] {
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
    BAND_ADD,
    BAND_COMPARE,
    BAND_COMPARE_HIGH,
    BAND_MAGNITUDE,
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

  // The collect state has a flop of its own, which drives the ready
  logic collecting;

  assign band_ready = rst_n && collecting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collecting <= 1'b1;
    end else begin
      collecting <= (state == BAND_COLLECT && !(band_valid && band_ready && band_end)) ||
          state == BAND_FINISH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
    end else begin
      verdict_valid <= state == BAND_NEXT && 32'(entry) == PAIRS - 1;
    end
  end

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
  // The partner is looked up as the walk moves to the entry and kept in a register, because it
  // addresses the status table.
  logic entry_enabled;
  logic [PAIR_W-1:0] next_entry;
  logic [PAIR_W-1:0] next_partner;

  assign next_entry = state == BAND_COLLECT ? '0 : entry + 1'b1;
  assign next_partner = 32'(next_entry) < NUM_PARTNERS ? partner_pair[next_entry] : '0;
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
  logic [CHANGE_SPLIT:0] first_low;
  logic [CHANGE_SPLIT:0] second_low;
  logic signed [REL_PHASE_W-1:0] first_change;
  logic signed [REL_PHASE_W-1:0] second_change;
  logic compare;
  logic negative;
  logic [31:0] magnitude;
  logic signed [31:0] band_one;
  logic [2:0] product_index;
  logic [19:0] partial_low;
  logic [19:0] partial_high;
  logic [15:0] chunk;
  logic [7:0] ratio_byte;
  logic [63:0] addend;
  logic [63:0] product;
  logic [1:0] add_step;
  logic add_carry;
  logic [18:0] difference_low;
  logic signed [35:0] difference;
  logic [35:0] deviation;
  logic flagged;

  // Terms of the comparison. A negative band-0 change adds the expected change and a positive
  // one subtracts it.
  logic [35:0] band_one_wide;
  logic [35:0] expected_term;

  assign band_one_wide = 36'(band_one);
  assign expected_term = negative ? {2'b0, product[63:30]} : ~{2'b0, product[63:30]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= BAND_COLLECT;
      bank           <= 1'b0;
      seen           <= '0;
      ok_previous    <= '0;
      ok_current     <= '0;
      entry          <= '0;
      partner        <= '0;
      read_step      <= '0;
      capture_step   <= '0;
      capture_valid  <= 1'b0;
      first_now      <= '0;
      second_now     <= '0;
      first_before   <= '0;
      second_before  <= '0;
      status_count   <= '0;
      first_ok       <= 1'b0;
      second_ok      <= 1'b0;
      first_low      <= '0;
      second_low     <= '0;
      first_change   <= '0;
      second_change  <= '0;
      compare        <= 1'b0;
      negative       <= 1'b0;
      magnitude      <= '0;
      band_one       <= '0;
      product_index  <= '0;
      partial_low    <= '0;
      partial_high   <= '0;
      chunk          <= '0;
      ratio_byte     <= '0;
      addend         <= '0;
      product        <= '0;
      add_step       <= '0;
      add_carry      <= 1'b0;
      difference_low <= '0;
      difference     <= '0;
      deviation      <= '0;
      flagged        <= 1'b0;
      verdict_slip   <= '0;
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
      if (clean_valid && clean_reader == READER_BAND) begin
        status_count <= status_count + 2'd1;
        if (status_count == '0) begin
          first_ok <= clean;
        end else begin
          second_ok <= clean;
        end
      end

      case (state)
        BAND_COLLECT: begin
          if (ram_we) begin
            seen[bank][band_slot[PAIR_INDEX_W:1]] <= 1'b1;
          end
          if (band_valid && band_end) begin
            entry        <= '0;
            partner      <= next_partner;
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
        // The low halves of the changes are formed while the status flags come in, and the high
        // halves take their borrows in the next state
        BAND_STATUS_WAIT: begin
          first_low <= {1'b0, first_now[CHANGE_SPLIT-1:0]} - {1'b0, first_before[CHANGE_SPLIT-1:0]};
          second_low <= {1'b0, second_now[CHANGE_SPLIT-1:0]} -
              {1'b0, second_before[CHANGE_SPLIT-1:0]};
          if (status_count == 2'd2 ||
              (clean_valid && clean_reader == READER_BAND && status_count == 2'd1)) begin
            state <= BAND_DIFF;
          end
        end
        BAND_DIFF: begin
          first_change <= {
            first_now[REL_PHASE_W-1:CHANGE_SPLIT] - first_before[REL_PHASE_W-1:CHANGE_SPLIT] -
                (REL_PHASE_W - CHANGE_SPLIT)'(first_low[CHANGE_SPLIT]),
            first_low[CHANGE_SPLIT-1:0]
          };
          second_change <= {
            second_now[REL_PHASE_W-1:CHANGE_SPLIT] - second_before[REL_PHASE_W-1:CHANGE_SPLIT] -
                (REL_PHASE_W - CHANGE_SPLIT)'(second_low[CHANGE_SPLIT]),
            second_low[CHANGE_SPLIT-1:0]
          };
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
        // The operands of each product are picked in the cycle before it, so that the multipliers
        // start from registers. The ratio byte is taken as two nibbles, which keeps each multiplier
        // two adder rows deep, and the halves are joined in the next state.
        BAND_PRODUCT: begin
          partial_low  <= chunk * ratio_byte[3:0];
          partial_high <= chunk * ratio_byte[7:4];
          state        <= BAND_SHIFT;
        end
        // The shifted partial is registered before the add, which missed the clock with the
        // shift in front of it
        BAND_SHIFT: begin
          logic [23:0] partial;
          partial = {partial_high, 4'b0} + 24'(partial_low);
          addend    <= {40'b0, partial} << (16 * product_index[2] + 8 * product_index[1:0]);
          add_step  <= '0;
          add_carry <= 1'b0;
          state     <= BAND_ADD;
        end
        // The 64-bit add takes four steps of 16 bits. The product and the addend rotate down by
        // 16 bits a step, so every step adds the low words and the product is whole again after
        // the fourth.
        BAND_ADD: begin
          logic [16:0] step_sum;
          logic [ 2:0] next_index;
          step_sum   = {1'b0, product[15:0]} + {1'b0, addend[15:0]} + 17'(add_carry);
          next_index = product_index + 3'd1;
          product <= {step_sum[15:0], product[63:16]};
          addend <= {16'b0, addend[63:16]};
          add_carry <= step_sum[16];
          add_step <= add_step + 2'd1;
          if (add_step == 2'd3) begin
            product_index <= next_index;
            chunk <= next_index[2] ? magnitude[31:16] : magnitude[15:0];
            ratio_byte <= band_ratio[8*next_index[1:0]+:8];
            state <= product_index == 3'(PRODUCTS - 1) ? BAND_COMPARE : BAND_PRODUCT;
          end
        end
        // The band-1 change less the expected one, as a sum with the expected change or its
        // complement, in two halves of 18 bits
        BAND_COMPARE: begin
          difference_low <= {1'b0, band_one_wide[17:0]} + {1'b0, expected_term[17:0]} +
              19'(!negative);
          state <= BAND_COMPARE_HIGH;
        end
        BAND_COMPARE_HIGH: begin
          difference <= {
            band_one_wide[35:18] + expected_term[35:18] + 18'(difference_low[18]),
            difference_low[17:0]
          };
          state <= BAND_MAGNITUDE;
        end
        BAND_MAGNITUDE: begin
          deviation <= difference < 0 ? unsigned'(-difference) : unsigned'(difference);
          state <= BAND_FLAG;
        end
        BAND_FLAG: begin
          if (deviation > {4'b0, band_tol}) begin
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
            entry   <= next_entry;
            partner <= next_partner;
            state   <= BAND_ENTRY;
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

  assign flag_valid  = state == BAND_NEXT && flagged;
  assign flag_first  = first_slave;
  assign flag_second = second_slave;

  logic unused_fields;
  assign unused_fields = ^{band_slot[0], product[29:0], first_change[15:0], second_change[15:0]};

`ifndef SYNTHESIS
  property p_verdict_after_end;
    @(posedge clk) disable iff (!rst_n) verdict_valid == (state == BAND_FINISH);
  endproperty
  a_verdict_after_end :
  assert property (p_verdict_after_end);

  property p_collect_copy;
    @(posedge clk) disable iff (!rst_n) collecting == (state == BAND_COLLECT);
  endproperty
  a_collect_copy :
  assert property (p_collect_copy);

  property p_phases_from_slaves;
    @(posedge clk) disable iff (!rst_n) ram_we |-> band_slot[0] && 32'(band_slot) < SLOTS;
  endproperty
  a_phases_from_slaves :
  assert property (p_phases_from_slaves);

  property p_status_pair;
    @(posedge clk) disable iff (!rst_n) state == BAND_DIFF |-> status_count == 2'd2;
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
