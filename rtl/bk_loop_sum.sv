// Four-input wide sum with a shift and a clamp, over three stages
//
// The operands are 68 or 72 bits wide, so we reduce them to two with carry-save adders and add those
// in six chunks of 12 bits, the upper five for either incoming carry, and pick the chunks in the next
// stage. The two carry-in bits ride in the free low bits of the carry vectors, which is where the
// multiplier's rounding bits go. The last stage drops SHIFT low bits and clamps to the range.
// Each stage loads only with its valid, so the result holds until the next sum arrives.
module bk_loop_sum
  import bk_pkg::*;
#(
    parameter  int unsigned             SUM_W      = 68,
    parameter  int unsigned             OUT_W      = 64,
    parameter  int unsigned             SHIFT      = 0,
    parameter  logic signed [SUM_W-1:0] MIN_VALUE  = '0,
    parameter  logic signed [SUM_W-1:0] MAX_VALUE  = '0,
    localparam int unsigned             NUM_CHUNKS = 6,
    localparam int unsigned             CHUNK_W    = (SUM_W + NUM_CHUNKS - 1) / NUM_CHUNKS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [SUM_W-1:0] in_a,
    input  logic signed [SUM_W-1:0] in_b,
    input  logic signed [SUM_W-1:0] in_c,
    input  logic signed [SUM_W-1:0] in_d,
    input  logic        [      1:0] in_carry,
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out_value
);

  // Carry-save reduction
  logic [SUM_W-1:0] save1;
  logic [SUM_W-1:0] carry1;
  logic [SUM_W-1:0] save2;
  logic [SUM_W-1:0] carry2;

  assign save1 = in_a ^ in_b ^ in_c;
  assign carry1 = {((in_a & in_b) | (in_a & in_c) | (in_b & in_c)) << 1} | SUM_W'(in_carry[0]);
  assign save2 = save1 ^ carry1 ^ in_d;
  assign carry2 = {((save1 & carry1) | (save1 & in_d) | (carry1 & in_d)) << 1} | SUM_W'(in_carry[1]);

  // The top chunk may be narrower, so both vectors are padded to whole chunks
  localparam int unsigned PADDED_W = NUM_CHUNKS * CHUNK_W;

  if ((NUM_CHUNKS - 1) * CHUNK_W >= SUM_W) begin : g_width_check
    $error("bk_loop_sum: SUM_W %0d leaves the top chunk empty", SUM_W);
  end

  logic [PADDED_W-1:0] save_padded;
  logic [PADDED_W-1:0] carry_padded;

  assign save_padded  = PADDED_W'(save2);
  assign carry_padded = PADDED_W'(carry2);

  // Chunk sums, the upper ones for either incoming carry
  logic [CHUNK_W:0] low_chunk;
  logic [CHUNK_W:0] upper_chunk     [NUM_CHUNKS-1][2];
  logic [CHUNK_W:0] low_chunk_held;
  logic [CHUNK_W:0] upper_chunk_held[NUM_CHUNKS-1][2];
  logic             valid1;

  assign low_chunk = (CHUNK_W + 1)'(save_padded[CHUNK_W-1:0])
                   + (CHUNK_W + 1)'(carry_padded[CHUNK_W-1:0]);

  always_comb begin
    for (int unsigned chunk = 1; chunk < NUM_CHUNKS; chunk++) begin
      for (int unsigned carry_in = 0; carry_in < 2; carry_in++) begin
        upper_chunk[chunk-1][carry_in] = (CHUNK_W + 1)'(save_padded[chunk*CHUNK_W+:CHUNK_W])
                                       + (CHUNK_W + 1)'(carry_padded[chunk*CHUNK_W+:CHUNK_W])
                                       + (CHUNK_W + 1)'(carry_in);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_chunk_held   <= low_chunk;
      upper_chunk_held <= upper_chunk;
    end
  end

  // Carry selection
  logic signed [   SUM_W-1:0] total;
  // The padding above SUM_W is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [PADDED_W-1:0] selected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       valid2;

  // One process walks the chunks, so the simulator sees no loop through a carry vector
  always_comb begin
    logic carry_into;
    selected[CHUNK_W-1:0] = low_chunk_held[CHUNK_W-1:0];
    carry_into = low_chunk_held[CHUNK_W];
    for (int unsigned chunk = 1; chunk < NUM_CHUNKS; chunk++) begin
      selected[chunk*CHUNK_W+:CHUNK_W] = upper_chunk_held[chunk-1][carry_into][CHUNK_W-1:0];
      carry_into = upper_chunk_held[chunk-1][carry_into][CHUNK_W];
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      total <= selected[SUM_W-1:0];
    end
  end

  // Shift and clamp
  logic signed [SUM_W-1:0] scaled;
  logic signed [OUT_W-1:0] clamped;

  assign scaled = total >>> SHIFT;

  always_comb begin
    if (scaled > MAX_VALUE) begin
      clamped = OUT_W'(MAX_VALUE);
    end else if (scaled < MIN_VALUE) begin
      clamped = OUT_W'(MIN_VALUE);
    end else begin
      clamped = OUT_W'(scaled);
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      out_value <= clamped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1    <= 1'b0;
      valid2    <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid1    <= in_valid;
      valid2    <= valid1;
      out_valid <= valid2;
    end
  end

`ifndef SYNTHESIS
  property p_input_known;
    @(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
        {in_a, in_b, in_c, in_d}
    );
  endproperty
  a_input_known :
  assert property (p_input_known);

  // The chunked sum must equal the exact sum of the inputs, so no use may wrap its sign
  localparam int unsigned EXACT_W = SUM_W + 3;

  logic signed [EXACT_W-1:0] exact_sum[2];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exact_sum[0] <= EXACT_W'(in_a) + EXACT_W'(in_b) + EXACT_W'(in_c) + EXACT_W'(in_d)
                    + EXACT_W'(in_carry[0]) + EXACT_W'(in_carry[1]);
    end
    if (valid1) begin
      exact_sum[1] <= exact_sum[0];
    end
  end

  property p_no_wrap;
    @(posedge clk) disable iff (!rst_n) valid2 |-> EXACT_W'(total) == exact_sum[1];
  endproperty
  a_no_wrap :
  assert property (p_no_wrap);
`endif

endmodule
