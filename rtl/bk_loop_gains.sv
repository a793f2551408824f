// Gain issue for the loop filters: picks a job's coefficient word and input, then multiplies
module bk_loop_gains
  import bk_pkg::*;
#(
    localparam int unsigned TERM_W = 72,
    localparam int unsigned DIGITS = 5
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic        [NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets,
    input  logic                                                  issue,
    input  logic        [              3:0]                       issue_word,
    input  logic        [   COEF_SET_W-1:0]                       carrier_set,
    input  logic        [   COEF_SET_W-1:0]                       relative_set,
    input  logic signed [             15:0]                       carr_error,
    input  logic signed [             15:0]                       freq_error,
    input  logic signed [             15:0]                       code_error,
    input  logic signed [             15:0]                       rel_error,
    input  logic signed [             31:0]                       carr_delta,
    output logic                                                  term_valid,
    output logic        [              3:0]                       term_word,
    output logic signed [       TERM_W-1:0]                       term_value,
    output logic                                                  term_round
);

  // Coefficient words, as numbered in the set
  localparam logic [3:0] WORD_PLL_K1 = 4'd0;
  localparam logic [3:0] WORD_PLL_K2 = 4'd1;
  localparam logic [3:0] WORD_PLL_K3 = 4'd2;
  localparam logic [3:0] WORD_FLL_K1 = 4'd3;
  localparam logic [3:0] WORD_FLL_K2 = 4'd4;
  localparam logic [3:0] WORD_DLL_K1 = 4'd5;
  localparam logic [3:0] WORD_DLL_K2 = 4'd6;
  localparam logic [3:0] WORD_AID = 4'd7;
  localparam logic [3:0] WORD_REL_K1 = 4'd8;
  localparam logic [3:0] WORD_REL_K2 = 4'd9;

  // Word and input
  logic [COEF_SET_W-1:0] set;
  logic signed [31:0] operand;

  assign set = issue_word == WORD_REL_K1 || issue_word == WORD_REL_K2 ? relative_set : carrier_set;

  always_comb begin
    case (issue_word)
      WORD_PLL_K1, WORD_PLL_K2, WORD_PLL_K3: operand = 32'(carr_error);
      WORD_FLL_K1, WORD_FLL_K2:              operand = 32'(freq_error);
      WORD_DLL_K1, WORD_DLL_K2:              operand = 32'(code_error);
      WORD_AID:                              operand = carr_delta;
      default:                               operand = 32'(rel_error);
    endcase
  end

  // Radix-4 Booth digits of each operand byte, as negate, double and single selects. The top byte
  // is signed and the others are not, so each byte gets two more copies of its sign bit or two
  // zeros on top.
  function automatic logic [3:0][DIGITS-1:0][2:0] booth_digits(input logic signed [31:0] value);
    logic [3:0][DIGITS-1:0][2:0] digits;
    logic [10:0] bits;
    for (int unsigned k = 0; k < 4; k++) begin
      bits = {k == 3 ? {2{value[31]}} : 2'b00, value[8*k+:8], 1'b0};
      for (int unsigned j = 0; j < DIGITS; j++) begin
        digits[k][j][2] = bits[2*j+2];
        digits[k][j][1] = bits[2*j+2] ? !bits[2*j+1] && !bits[2*j] : bits[2*j+1] && bits[2*j];
        digits[k][j][0] = bits[2*j+1] ^ bits[2*j];
      end
    end
    return digits;
  endfunction

  logic                         mac_valid;
  logic [22:0]                  mac_gain;
  logic [ 3:0][DIGITS-1:0][2:0] mac_digits;
  logic [ 3:0]                  mac_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid <= 1'b0;
    end else begin
      mac_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    mac_gain   <= coef_sets[set][issue_word][22:0];
    mac_digits <= booth_digits(operand);
    mac_word   <= issue_word;
  end

  bk_loop_mac #(
      .TAG_W(4)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_valid),
      .in_gain  (mac_gain),
      .in_digits(mac_digits),
      .in_tag   (mac_word),
      .out_valid(term_valid),
      .out_term (term_value),
      .out_round(term_round),
      .out_tag  (term_word)
  );

`ifndef SYNTHESIS
  property p_word_in_use;
    @(posedge clk) disable iff (!rst_n) issue |-> issue_word <= WORD_REL_K2;
  endproperty
  a_word_in_use :
  assert property (p_word_in_use);

  property p_issue_known;
    @(posedge clk) disable iff (!rst_n) issue |-> !$isunknown(
        {carrier_set, relative_set, operand}
    );
  endproperty
  a_issue_known :
  assert property (p_issue_known);
`endif

endmodule
