// Shared gain multiplier of the loop filters
//
// A gain holds a 16-bit signed mantissa and a 6-bit exponent S. We multiply the mantissa by
// a 32-bit signed input and return the term round(m * x * 2^(16 - S)) in 2^-32 output LSBs, five
// cycles later. The 16 x 32 product is built from eight 8 x 8 byte products and a carry-save tree,
// and the alignment shift is split into a byte step and a bit step. The rounding bit comes out
// beside the shifted term and the adder that takes the term adds it as a carry, which saves a 64-bit
// increment here.
module bk_loop_mac
  import bk_pkg::*;
#(
    parameter  int unsigned TAG_W  = 4,
    localparam int unsigned TERM_W = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic        [      21:0] in_gain,
    input  logic signed [      31:0] in_operand,
    input  logic        [ TAG_W-1:0] in_tag,
    output logic                     out_valid,
    output logic signed [TERM_W-1:0] out_term,
    output logic                     out_round,
    output logic        [ TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned HALF_PRODUCT_W = PRODUCT_W / 2;

  logic                    stage_valid[STAGES];
  logic        [TAG_W-1:0] stage_tag  [STAGES];

  // Word fields
  logic signed [     15:0] mantissa;
  logic        [      5:0] exponent;

  assign mantissa = in_gain[15:0];
  assign exponent = in_gain[21:16];

  // Byte products
  logic        [15:0] low_byte_product [4];
  logic signed [16:0] high_byte_product[4];
  logic        [ 5:0] exponent1;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 3; k++) begin
      low_byte_product[k]  <= mantissa[7:0] * in_operand[8*k+:8];
      high_byte_product[k] <= $signed(mantissa[15:8]) * $signed({1'b0, in_operand[8*k+:8]});
    end
    // The top byte is signed, so its low product is signed too and still fits 16 bits
    low_byte_product[3]  <= $signed({1'b0, mantissa[7:0]}) * $signed(in_operand[31:24]);
    high_byte_product[3] <= $signed(mantissa[15:8]) * $signed(in_operand[31:24]);
    exponent1            <= exponent;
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
  logic [               5:0] exponent2;

  always_ff @(posedge clk) begin
    product_low   <= low_sum[HALF_PRODUCT_W-1:0];
    product_carry <= low_sum[HALF_PRODUCT_W];
    high_save     <= level4[0][PRODUCT_W-1:HALF_PRODUCT_W];
    high_carry    <= level4[1][PRODUCT_W-1:HALF_PRODUCT_W];
    exponent2     <= exponent1;
  end

  // High half
  logic signed [PRODUCT_W-1:0] product;
  logic        [          5:0] exponent3;

  always_ff @(posedge clk) begin
    product   <= {high_save + high_carry + HALF_PRODUCT_W'(product_carry), product_low};
    exponent3 <= exponent2;
  end

  // Byte part of the alignment; the bit just below the cut is kept for the rounding
  logic signed [TERM_W-1:0] scaled;
  logic signed [TERM_W-1:0] coarse;
  logic                     coarse_round;
  logic        [       2:0] fine_exponent;

  assign scaled = {product, 16'b0};

  always_ff @(posedge clk) begin
    coarse        <= scaled >>> {exponent3[5:3], 3'b000};
    coarse_round  <= exponent3[5:3] != '0 && scaled[{exponent3[5:3], 3'b000}-6'd1];
    fine_exponent <= exponent3[2:0];
  end

  // Bit part and rounding bit
  always_ff @(posedge clk) begin
    out_term  <= coarse >>> fine_exponent;
    out_round <= fine_exponent != '0 ? coarse[{3'b000, fine_exponent}-6'd1] : coarse_round;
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
        {in_gain, in_operand}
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
`endif

endmodule
