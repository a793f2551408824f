// Chain tail: closes each bin and holds the result register file
//
// A token that ends a pass in the middle of a bin is kept for the head, which starts the next pass
// with it. A token that ends a bin gets its last check: the first two and the last two powers of
// the bin never folded into the runner-up, so they join it here if they lie far enough from the
// best, counted around the period for a cyclic job. The closed bin goes to the file and to the
// queue in the same cycle.
module bk_acq_results
  import bk_acq_pkg::*;
#(
    parameter type acq_bin_t = bk_pkg::bk_acq_bin_t,
    localparam int unsigned RESULT_BINS = MAX_BINS,
    localparam int unsigned RESULT_BIN_W = $clog2(RESULT_BINS)
) (
    input logic clk,
    input logic rst_n,

    input logic [HYP_W-1:0] hyp_start,
    input logic [HYP_W-1:0] hyp_count,
    input logic             cyclic,

    input logic   token_valid,
    input token_t token,
    input pass_t  pass,

    output logic   carry_valid,
    output token_t carry_token,

    output logic     bin_valid,
    output logic     bin_last,
    output acq_bin_t bin_result,

    input  logic                        result_req_valid,
    input  logic     [RESULT_BIN_W-1:0] result_req_bin,
    output logic                        result_rsp_valid,
    output acq_bin_t                    result_rsp
);

  localparam int unsigned CANDIDATES = 5;
  localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES + 1);
  localparam int unsigned CANDIDATE_SLOTS = 2 ** CANDIDATE_W;
  localparam logic [HYP_W-1:0] NEAR = 2;
  localparam logic [HYP_W-1:0] NO_HYP = '1;
  localparam int unsigned ENTRY_W = $bits(acq_bin_t);

  typedef enum logic [1:0] {
    CLOSE_IDLE     = 2'd0,
    CLOSE_DISTANCE = 2'd1,
    CLOSE_FAR      = 2'd2,
    CLOSE_PICK     = 2'd3
  } close_e;

  // Tokens from the chain
  // A closing bin needs the powers and hypotheses of its token and the bin of its pass
  /* verilator lint_off UNUSEDSIGNAL */
  token_t closing;
  pass_t closing_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  close_e state;
  logic [CANDIDATE_W-1:0] pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid <= 1'b0;
    end else if (token_valid && !pass.bin_last) begin
      carry_valid <= 1'b1;
    end else if (token_valid) begin
      carry_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid) begin
      carry_token  <= token;
      closing      <= token;
      closing_pass <= pass;
    end
  end

  // Candidates in the order that keeps the lowest hypothesis on a tie
  // Padded to a power of two, so the pick index never reads past the end
  logic [CANDIDATE_SLOTS-1:0][POWER_W-1:0] candidate_power;
  logic [CANDIDATE_SLOTS-1:0][HYP_W-1:0] candidate_hyp;
  logic [CANDIDATE_SLOTS-1:0] candidate_present;

  always_comb begin
    candidate_power = '0;
    candidate_hyp = '0;
    candidate_present = '0;
    candidate_power[0] = closing.first0;
    candidate_hyp[0] = '0;
    candidate_present[0] = 1'b1;
    candidate_power[1] = closing.first1;
    candidate_hyp[1] = HYP_W'(1);
    candidate_present[1] = hyp_count >= HYP_W'(2);
    candidate_power[2] = closing.second;
    candidate_hyp[2] = closing.second_hyp;
    candidate_present[2] = closing.second_valid;
    candidate_power[3] = closing.last2;
    candidate_hyp[3] = hyp_count - HYP_W'(2);
    candidate_present[3] = hyp_count >= HYP_W'(4);
    candidate_power[4] = closing.last1;
    candidate_hyp[4] = hyp_count - HYP_W'(1);
    candidate_present[4] = hyp_count >= HYP_W'(3);
  end

  // Distances from the best, linear then around the period
  // The job's hypotheses are added here too, so the closed bin leaves from registers alone.
  logic [CANDIDATE_SLOTS-1:0][HYP_W-1:0] distance;
  logic [CANDIDATE_SLOTS-1:0] far;
  logic [CANDIDATE_SLOTS-1:0][HYP_W-1:0] candidate_job_hyp;
  logic [HYP_W-1:0] best_job_hyp;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDIDATE_SLOTS; c++) begin
      if (state == CLOSE_DISTANCE) begin
        distance[c] <= candidate_hyp[c] >= closing.best_hyp ?
            candidate_hyp[c] - closing.best_hyp : closing.best_hyp - candidate_hyp[c];
        candidate_job_hyp[c] <= hyp_start + candidate_hyp[c];
      end
      if (state == CLOSE_FAR) begin
        far[c] <= candidate_present[c] && distance[c] > NEAR &&
            (!cyclic || hyp_count - distance[c] > NEAR);
      end
    end
    if (state == CLOSE_DISTANCE) begin
      best_job_hyp <= hyp_start + closing.best_hyp;
    end
  end

  // Runner-up, one candidate per cycle
  // The candidate's power is picked a cycle ahead, so the pick's fan-out is not in front of the
  // compare
  logic runner_valid;
  logic [POWER_W-1:0] runner_power;
  logic [HYP_W-1:0] runner_hyp;
  logic [CANDIDATE_W-1:0] pick_next;
  logic [POWER_W-1:0] pick_power;

  assign pick_next = state == CLOSE_FAR ? '0 : pick + 1'b1;

  always_ff @(posedge clk) begin
    pick_power <= candidate_power[pick_next];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= CLOSE_IDLE;
      pick      <= '0;
      bin_valid <= 1'b0;
    end else begin
      bin_valid <= 1'b0;
      case (state)
        CLOSE_IDLE: begin
          if (token_valid && pass.bin_last) begin
            state <= CLOSE_DISTANCE;
          end
        end
        CLOSE_DISTANCE: state <= CLOSE_FAR;
        CLOSE_FAR: begin
          state <= CLOSE_PICK;
          pick  <= '0;
        end
        default: begin
          pick <= pick + 1'b1;
          if (pick == CANDIDATE_W'(CANDIDATES - 1)) begin
            state     <= CLOSE_IDLE;
            bin_valid <= 1'b1;
          end
        end
      endcase
    end
  end

  // A bin with no runner-up reports it as NO_HYP with zero power
  always_ff @(posedge clk) begin
    if (state == CLOSE_FAR) begin
      runner_valid <= 1'b0;
      runner_power <= '0;
      runner_hyp   <= NO_HYP;
    end else if (state == CLOSE_PICK && far[pick] &&
                 (!runner_valid || pick_power > runner_power)) begin
      runner_valid <= 1'b1;
      runner_power <= pick_power;
      runner_hyp   <= candidate_job_hyp[pick];
    end
  end

  // Closed bin
  always_comb begin
    bin_result = '0;
    bin_result.bin = closing_pass.bin;
    bin_result.best_hyp = best_job_hyp;
    bin_result.best_power = closing.best;
    bin_result.second_hyp = runner_hyp;
    bin_result.second_power = runner_power;
  end

  assign bin_last = closing_pass.job_last;

  // Result register file
  // Entries are RAM words, so a flag per bin makes an entry read as zeros until it is written. The
  // flag is sampled with the read, so a read that meets the first write of its bin returns zeros.
  logic [RESULT_BINS-1:0] written;
  logic read_pending;
  logic read_written;
  logic [ENTRY_W-1:0] read_word;

  bk_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RESULT_BINS)
  ) u_file (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (result_req_valid),
      .raddr(result_req_bin),
      .rdata(read_word),
      .we   (bin_valid),
      .waddr(bin_result.bin[RESULT_BIN_W-1:0]),
      .wdata(bin_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written          <= '0;
      read_pending     <= 1'b0;
      read_written     <= 1'b0;
      result_rsp_valid <= 1'b0;
    end else begin
      read_pending     <= result_req_valid;
      read_written     <= written[result_req_bin];
      result_rsp_valid <= read_pending;
      if (bin_valid) begin
        written[bin_result.bin[RESULT_BIN_W-1:0]] <= 1'b1;
      end
    end
  end

  // The response register has no reset, which makes its flop faster. It is read only while
  // result_rsp_valid is high.
  always_ff @(posedge clk) begin
    if (read_pending) begin
      result_rsp <= read_written ? acq_bin_t'(read_word) : '0;
    end
  end

`ifndef SYNTHESIS
  property p_token_not_while_closing;
    @(posedge clk) disable iff (!rst_n) token_valid |-> state == CLOSE_IDLE;
  endproperty
  a_token_not_while_closing :
  assert property (p_token_not_while_closing);

  property p_bin_in_range;
    @(posedge clk) disable iff (!rst_n) bin_valid |-> 32'(bin_result.bin) < RESULT_BINS;
  endproperty
  a_bin_in_range :
  assert property (p_bin_in_range);

  property p_pick_power;
    @(posedge clk) disable iff (!rst_n) state == CLOSE_PICK |-> pick_power == candidate_power[pick];
  endproperty
  a_pick_power :
  assert property (p_pick_power);

  property p_runner_far_from_best;
    @(posedge clk) disable iff (!rst_n)
        bin_valid && bin_result.second_hyp != NO_HYP |-> bin_result.second_hyp != bin_result.best_hyp;
  endproperty
  a_runner_far_from_best :
  assert property (p_runner_far_from_best);

  property p_runner_not_above_best;
    @(posedge clk) disable iff (!rst_n) bin_valid |-> bin_result.second_power <= bin_result.best_power;
  endproperty
  a_runner_not_above_best :
  assert property (p_runner_not_above_best);
`endif

endmodule
