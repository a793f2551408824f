// Shared gain multiplier of the loop filters
//
// A gain holds a 16-bit signed mantissa m and a signed 7-bit exponent S from -8 to 63. We multiply
// the mantissa by a 32-bit signed input x, which arrives as the Booth digits of its bytes, and
// return the term round(m * x * 2^(16 - S)) in 2^-32 output LSBs, five cycles later. The 16 x 32
// product is built from eight 8 x 8 byte products and a carry-save tree, placed 24 bits up in a
// 72-bit word and shifted right by S + 8 in a byte step and a bit step. The rounding bit comes out
// beside the shifted term and the adder that takes the term adds it as a carry, which saves a 72-bit
// increment here.
module bk_loop_mac
  import bk_pkg::*;
#(
    parameter  int unsigned TAG_W  = 4,
    localparam int unsigned TERM_W = 72,
    localparam int unsigned DIGITS = 5
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic        [      22:0]                  in_gain,
    input  logic        [       3:0][DIGITS-1:0][2:0] in_digits,
    input  logic        [ TAG_W-1:0]                  in_tag,
    output logic                                      out_valid,
    output logic signed [TERM_W-1:0]                  out_term,
    output logic                                      out_round,
    output logic        [ TAG_W-1:0]                  out_tag
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned HALF_PRODUCT_W = PRODUCT_W / 2;

  logic                    stage_valid       [STAGES];
  logic        [TAG_W-1:0] stage_tag         [STAGES];

  // Word fields
  logic signed [     15:0] mantissa;
  logic                    reserved_exponent;
  logic        [      6:0] shift;

  assign mantissa = in_gain[15:0];

  // The right shift is S + 8, from 0 to 71. Codes below -8 are reserved and act as -8.
  assign reserved_exponent = in_gain[22] && in_gain[21:19] != 3'b111;
  assign shift = reserved_exponent ? '0 : {in_gain[22:19] + 4'd1, in_gain[18:16]};

  // Byte products
  // Each operand byte comes as five radix-4 Booth digits, recoded and registered before this
  // stage, each digit as its negate, double and single selects. Left to synthesis, the mantissa
  // was recoded here instead, and with the fan-out of its bits to all four bytes the products
  // missed the clock.
  localparam int unsigned BYTE_PRODUCT_W = 18;

  function automatic logic signed [BYTE_PRODUCT_W-1:0] booth_product(
      input logic [DIGITS-1:0][2:0] digits, input logic signed [8:0] factor);
    logic signed [BYTE_PRODUCT_W-1:0] row;
    logic signed [BYTE_PRODUCT_W-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < DIGITS; j++) begin
      row = digits[j][0] ? BYTE_PRODUCT_W'(factor)
          : digits[j][1] ? BYTE_PRODUCT_W'(factor) <<< 1 : '0;
      if (digits[j][2]) begin
        row = ~row;
      end
      sum = sum + (row <<< (2 * j)) + (BYTE_PRODUCT_W'(digits[j][2]) << (2 * j));
    end
    return sum;
  endfunction

  logic        [15:0] low_byte_product [4];
  logic signed [16:0] high_byte_product[4];
  logic        [ 6:0] shift1;
  logic        [ 8:0] low_factor;
  logic signed [ 8:0] high_factor;

  assign low_factor  = {1'b0, mantissa[7:0]};
  assign high_factor = {mantissa[15], mantissa[15:8]};

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 4; k++) begin
      low_byte_product[k]  <= 16'(booth_product(in_digits[k], low_factor));
      high_byte_product[k] <= 17'(booth_product(in_digits[k], high_factor));
    end
    shift1 <= shift;
  end

  // Carry-save tree of the eight byte products, then the low half of the carry propagation
  typedef logic [PRODUCT_W-1:0] word_t;

  function automatic word_t sum_bits(input word_t a, input word_t b, input word_t c);
    return a ^ b ^ c;
  endfunction

  function automatic word_t carry_bits(input word_t a, input word_t b, input word_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  word_t byte_term[8];
  word_t level1[4];
  word_t level2[4];
  word_t level3[3];
  word_t level4[2];
  logic [HALF_PRODUCT_W:0] low_sum;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      if (k == 3) begin
        byte_term[2*k] = word_t'($signed(low_byte_product[k])) << (8 * k);
      end else begin
        byte_term[2*k] = word_t'(low_byte_product[k]) << (8 * k);
      end
      byte_term[2*k+1] = word_t'(high_byte_product[k]) << (8 * k + 8);
    end
    level1[0] = sum_bits(byte_term[0], byte_term[1], byte_term[2]);
    level1[1] = carry_bits(byte_term[0], byte_term[1], byte_term[2]);
    level1[2] = sum_bits(byte_term[3], byte_term[4], byte_term[5]);
    level1[3] = carry_bits(byte_term[3], byte_term[4], byte_term[5]);
    level2[0] = sum_bits(level1[0], level1[1], level1[2]);
    level2[1] = carry_bits(level1[0], level1[1], level1[2]);
    level2[2] = sum_bits(level1[3], byte_term[6], byte_term[7]);
    level2[3] = carry_bits(level1[3], byte_term[6], byte_term[7]);
    level3[0] = sum_bits(level2[0], level2[1], level2[2]);
    level3[1] = carry_bits(level2[0], level2[1], level2[2]);
    level3[2] = level2[3];
    level4[0] = sum_bits(level3[0], level3[1], level3[2]);
    level4[1] = carry_bits(level3[0], level3[1], level3[2]);
  end

  assign low_sum = (HALF_PRODUCT_W + 1)'(level4[0][HALF_PRODUCT_W-1:0])
                 + (HALF_PRODUCT_W + 1)'(level4[1][HALF_PRODUCT_W-1:0]);

  logic [HALF_PRODUCT_W-1:0] product_low;
  logic                      product_carry;
  logic [HALF_PRODUCT_W-1:0] high_save;
  logic [HALF_PRODUCT_W-1:0] high_carry;
  logic [               6:0] shift2;

  always_ff @(posedge clk) begin
    product_low   <= low_sum[HALF_PRODUCT_W-1:0];
    product_carry <= low_sum[HALF_PRODUCT_W];
    high_save     <= level4[0][PRODUCT_W-1:HALF_PRODUCT_W];
    high_carry    <= level4[1][PRODUCT_W-1:HALF_PRODUCT_W];
    shift2        <= shift1;
  end

  // High half
  logic signed [PRODUCT_W-1:0] product;
  logic        [          6:0] shift3;

  always_ff @(posedge clk) begin
    product <= {high_save + high_carry + HALF_PRODUCT_W'(product_carry), product_low};
    shift3  <= shift2;
  end

  // Byte part of the alignment; the bit just below the cut is kept for the rounding
  logic signed [TERM_W-1:0] scaled;
  logic signed [TERM_W-1:0] coarse;
  logic                     coarse_round;
  logic        [       2:0] fine_shift;
  logic        [      15:0] cut_bits;
  logic        [       7:0] coarse_low;

  assign scaled = {product, 24'b0};

  // Bit k is the one just below a cut of k bytes. Bits 9 and up stay clear, so the select below
  // never reads past the word.
  always_comb begin
    cut_bits = '0;
    for (int unsigned k = 1; k <= 8; k++) begin
      cut_bits[k] = scaled[8*k-1];
    end
  end

  always_ff @(posedge clk) begin
    coarse       <= scaled >>> {shift3[6:3], 3'b000};
    coarse_round <= cut_bits[shift3[6:3]];
    fine_shift   <= shift3[2:0];
  end

  // Bit part and rounding bit
  assign coarse_low = coarse[7:0];

  always_ff @(posedge clk) begin
    out_term  <= coarse >>> fine_shift;
    out_round <= fine_shift != '0 ? coarse_low[fine_shift-3'd1] : coarse_round;
  end

  // Valid and tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '{default: 1'b0};
      out_valid   <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
      out_valid <= stage_valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= in_tag;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      stage_tag[stage] <= stage_tag[stage-1];
    end
    out_tag <= stage_tag[STAGES-1];
  end

`ifndef SYNTHESIS
  property p_input_known;
    @(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
        {in_gain, in_digits}
    );
  endproperty
  a_input_known :
  assert property (p_input_known);

  // |m * x| is at most 2^46, reached only by the two most negative operands
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_LIMIT = PRODUCT_W'(1) <<< (PRODUCT_W - 2);

  property p_product_range;
    @(posedge clk) disable iff (!rst_n)
      stage_valid[2] |-> product <= PRODUCT_LIMIT && product >= -PRODUCT_LIMIT;
  endproperty
  a_product_range :
  assert property (p_product_range);

  // The term is the product moved by 24 - shift, and the rounding bit is the one shifted out last
  localparam logic [6:0] PLACE = 7'd24;

  logic signed [TERM_W-1:0] expected_term [2];
  logic                     expected_round[2];

  always_ff @(posedge clk) begin
    if (shift3 <= PLACE) begin
      expected_term[0]  <= TERM_W'(product) <<< (PLACE - shift3);
      expected_round[0] <= 1'b0;
    end else begin
      expected_term[0]  <= TERM_W'(product) >>> (shift3 - PLACE);
      expected_round[0] <= product[6'(shift3-PLACE-7'd1)];
    end
    expected_term[1]  <= expected_term[0];
    expected_round[1] <= expected_round[0];
  end

  property p_term_exact;
    @(posedge clk) disable iff (!rst_n)
      out_valid |-> out_term == expected_term[1] && out_round == expected_round[1];
  endproperty
  a_term_exact :
  assert property (p_term_exact);

  // |m * x| <= 2^46 moved up by at most 24 bits
  localparam logic signed [TERM_W-1:0] TERM_LIMIT = TERM_W'(1) <<< (TERM_W - 2);

  property p_term_range;
    @(posedge clk) disable iff (!rst_n)
      out_valid |-> out_term <= TERM_LIMIT && out_term >= -TERM_LIMIT;
  endproperty
  a_term_range :
  assert property (p_term_range);

  property p_shift_range;
    @(posedge clk) disable iff (!rst_n) stage_valid[0] |-> shift1 <= 7'd71;
  endproperty
  a_shift_range :
  assert property (p_shift_range);
`endif

endmodule
