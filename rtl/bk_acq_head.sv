// Head of the acquisition chain: pass plan, code stream and token launch
//
// For each search the head copies a memory code if the job needs one, then asks the replay for one
// segment per pass, bin by bin. As a segment streams back it restarts the acquisition code source
// on the first sample and turns the code NCO's carries into chip advances, so code sample n meets
// replay sample n at PE 0. The pass-end mark starts a timer that launches the token when PE 0's
// power is final, either fresh for a new bin or carried over from the previous pass.
module bk_acq_head
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type iq_t = bk_iq_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                    search_valid,
    output logic                    search_ready,
    input  acq_job_t                search_job,
    input  logic     [LENGTH_W-1:0] search_coherent,
    input  logic     [LENGTH_W-1:0] search_total,
    input  logic                    search_cyclic,
    output logic                    busy,

    output logic                      segment_valid,
    input  logic                      segment_ready,
    output logic [CAPTURE_ADDR_W-1:0] segment_start,
    output logic [      LENGTH_W-1:0] segment_length,
    output logic [   CARR_FREQ_W-1:0] segment_freq,
    output logic [  MIN_CYCLES_W-1:0] segment_min_cycles,

    input logic replay_valid,
    input logic replay_first,
    input iq_t  replay_sample,

    output logic                           acq_copy_start,
    output logic         [     LANE_W-1:0] acq_copy_lane,
    output logic         [TAP_INDEX_W-1:0] acq_copy_code,
    input  logic                           acq_copy_busy,
    output bk_code_src_e                   acq_code_src,
    output logic         [TAP_INDEX_W-1:0] acq_code_index,
    output logic         [     CHIP_W-1:0] acq_code_length,
    output logic         [     LFSR_W-1:0] acq_lfsr1_init,
    output logic         [     LFSR_W-1:0] acq_lfsr2_init,
    output logic                           acq_code_advance,
    input  logic                           acq_code_chip,

    output iq_t   chain_sample,
    output code_t chain_code,

    output logic   launch_valid,
    output token_t launch_token,
    output pass_t  launch_pass,
    input  token_t carry_token,

    input logic bin_done,
    input logic job_done,

    output logic [HYP_W-1:0] hyp_start,
    output logic [HYP_W-1:0] hyp_count,
    output logic             cyclic
);

  localparam int unsigned NUM_PE = CFG.num_pe;
  localparam int unsigned MIN_SPACING = 3 * NUM_PE + NUM_PE / GROUP_PES + 24;
  localparam int unsigned PASS_QUEUE_DEPTH = 8;
  localparam int unsigned PASS_QUEUE_W = $clog2(PASS_QUEUE_DEPTH);
  localparam int unsigned TIMER_W = $clog2(TOKEN_READ_DELAY + 1);
  localparam logic [HYP_W-1:0] PASS_HYPS = HYP_W'(NUM_PE);
  localparam logic [CAPTURE_ADDR_W-1:0] PASS_STRIDE = CAPTURE_ADDR_W'(2 * NUM_PE);

  typedef enum logic [2:0] {
    HEAD_IDLE        = 3'd0,
    HEAD_COPY_START  = 3'd1,
    HEAD_COPY_SETTLE = 3'd2,
    HEAD_COPY_WAIT   = 3'd3,
    HEAD_PLAN        = 3'd4,
    HEAD_LENGTH      = 3'd5,
    HEAD_OFFER       = 3'd6,
    HEAD_DRAIN       = 3'd7
  } head_e;

  head_e state;
  head_e state_next;
  // The head reads the code, hypothesis and frequency fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  acq_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LENGTH_W-1:0] coherent_length;
  logic [LENGTH_W-1:0] total_length;
  logic coherent_single;

  always_ff @(posedge clk) begin
    if (search_valid && search_ready) begin
      job             <= search_job;
      coherent_length <= search_coherent;
      total_length    <= search_total;
      coherent_single <= search_coherent == LENGTH_W'(1);
      cyclic          <= search_cyclic;
    end
  end

  assign hyp_start = job.hyp_start;
  assign hyp_count = job.hyp_count;

  // Code source settings, steady through a search
  assign acq_copy_lane = job.code_lane;
  assign acq_copy_code = job.code_index;
  assign acq_code_src = job.code_src;
  assign acq_code_index = job.code_index;
  assign acq_code_length = job.code_length;
  assign acq_lfsr1_init = job.lfsr1_init;
  assign acq_lfsr2_init = job.lfsr2_init;

  // 32-bit sums with the carries from a parallel prefix (Kogge-Stone), the carry out on top.
  // Synthesis builds the frequency and code phase sums as ripple adders, and those missed the clock.
  localparam int unsigned WORD_W = 32;

  function automatic logic [WORD_W:0] prefix_add(input logic [WORD_W-1:0] a,
                                                 input logic [WORD_W-1:0] b, input logic carry_in);
    logic [WORD_W-1:0] generate_bits;
    logic [WORD_W-1:0] propagate_bits;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    // Downward within a level, so each node reads its partner from the level before
    for (int unsigned distance = 1; distance < WORD_W; distance = distance * 2) begin
      for (int unsigned k = WORD_W - 1; k >= distance; k--) begin
        generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-distance]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-distance];
      end
    end
    return {generate_bits[WORD_W-1], a ^ b ^ {generate_bits[WORD_W-2:0], carry_in}};
  endfunction

  // Pass plan
  logic [BIN_W-1:0] plan_bin;
  logic [HYP_W-1:0] plan_left;
  logic [CAPTURE_ADDR_W-1:0] plan_address;
  logic [CARR_FREQ_W-1:0] plan_freq;
  logic plan_bin_first;
  logic plan_bin_last;
  logic plan_job_last;
  logic [HYP_W-1:0] plan_active;
  logic [LENGTH_W-1:0] plan_extension;
  logic [HYP_W-1:0] next_left;
  logic [CAPTURE_ADDR_W-1:0] next_address;
  logic [CARR_FREQ_W-1:0] next_freq;

  logic queue_full;
  logic queue_push;
  pass_t queue_in;

  assign segment_valid = state == HEAD_OFFER && !queue_full;
  assign segment_min_cycles = MIN_CYCLES_W'(MIN_SPACING);
  assign queue_push = segment_valid && segment_ready;

  assign queue_in.bin = plan_bin;
  assign queue_in.bin_first = plan_bin_first;
  assign queue_in.bin_last = plan_bin_last;
  assign queue_in.job_last = plan_job_last;
  assign queue_in.active = plan_active;

  always_comb begin
    state_next = state;
    case (state)
      HEAD_IDLE: begin
        if (search_valid && search_ready) begin
          state_next = search_job.code_src == CODE_SRC_MEMORY ? HEAD_COPY_START : HEAD_PLAN;
        end
      end
      HEAD_COPY_START: state_next = HEAD_COPY_SETTLE;
      HEAD_COPY_SETTLE: state_next = HEAD_COPY_WAIT;
      HEAD_COPY_WAIT: begin
        if (!acq_copy_busy) begin
          state_next = HEAD_PLAN;
        end
      end
      HEAD_PLAN: state_next = HEAD_LENGTH;
      HEAD_LENGTH: state_next = HEAD_OFFER;
      HEAD_OFFER: begin
        if (queue_push) begin
          state_next = plan_job_last ? HEAD_DRAIN : HEAD_PLAN;
        end
      end
      HEAD_DRAIN: begin
        if (job_done) begin
          state_next = HEAD_IDLE;
        end
      end
      default: state_next = HEAD_IDLE;
    endcase
  end

  // The ports that follow the state are registers loaded from the next state, so they leave flops
  // rather than a decode behind the state's fan-out. No job is taken in the first cycle after
  // reset, as before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= HEAD_IDLE;
      search_ready   <= 1'b0;
      busy           <= 1'b0;
      acq_copy_start <= 1'b0;
    end else begin
      state          <= state_next;
      search_ready   <= state_next == HEAD_IDLE;
      busy           <= state_next != HEAD_IDLE;
      acq_copy_start <= state_next == HEAD_COPY_START;
    end
  end

  // The plan walks bins and passes. HEAD_PLAN sizes the pass and HEAD_LENGTH adds the code length,
  // because the compare, select and add did not fit one cycle; HEAD_OFFER then offers the segment.
  // The pass extension and the plan's next values are summed every cycle from the plan, which
  // holds still for at least a cycle before each is read, so the push from the replay's ready
  // only loads registers and the state decode does not fan out to them.
  always_ff @(posedge clk) begin
    plan_extension <= plan_left > PASS_HYPS ? LENGTH_W'(2 * (NUM_PE - 1)) :
        LENGTH_W'({plan_left - 1'b1, 1'b0});
    next_left <= plan_left - PASS_HYPS;
    next_address <= plan_address + PASS_STRIDE;
    next_freq <= WORD_W'(prefix_add(plan_freq, job.bin_step, 1'b0));
  end

  always_ff @(posedge clk) begin
    if (search_valid && search_ready) begin
      plan_bin       <= '0;
      plan_left      <= search_job.hyp_count;
      plan_address   <= CAPTURE_ADDR_W'({search_job.hyp_start, 1'b0});
      plan_freq      <= WORD_W'(prefix_add(search_job.center_freq, ~search_job.capture_freq, 1'b1));
      plan_bin_first <= 1'b1;
    end else if (state == HEAD_PLAN) begin
      plan_active   <= plan_left > PASS_HYPS ? PASS_HYPS : plan_left;
      plan_bin_last <= plan_left <= PASS_HYPS;
      plan_job_last <= plan_left <= PASS_HYPS && plan_bin == BIN_W'(job.bin_count - 1'b1);
      segment_start <= plan_address;
      segment_freq  <= WORD_W'(prefix_add(plan_freq << 2, plan_freq, 1'b0));
    end else if (state == HEAD_LENGTH) begin
      segment_length <= total_length + plan_extension;
    end else if (queue_push) begin
      if (plan_bin_last) begin
        plan_bin       <= plan_bin + 1'b1;
        plan_left      <= job.hyp_count;
        plan_address   <= CAPTURE_ADDR_W'({job.hyp_start, 1'b0});
        plan_freq      <= next_freq;
        plan_bin_first <= 1'b1;
      end else begin
        plan_left      <= next_left;
        plan_address   <= next_address;
        plan_bin_first <= 1'b0;
      end
    end
  end

  // Passes waiting for their token
  pass_t queue[PASS_QUEUE_DEPTH];
  logic [PASS_QUEUE_W-1:0] queue_write;
  logic [PASS_QUEUE_W-1:0] queue_read;
  logic [PASS_QUEUE_W:0] queue_level;
  logic queue_pop;

  assign queue_full = queue_level == (PASS_QUEUE_W + 1)'(PASS_QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_write] <= queue_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_level <= '0;
    end else begin
      if (queue_push) begin
        queue_write <= queue_write + 1'b1;
      end
      if (queue_pop) begin
        queue_read <= queue_read + 1'b1;
      end
      queue_level <= queue_level + (PASS_QUEUE_W + 1)'(queue_push) - (PASS_QUEUE_W + 1)'(queue_pop);
    end
  end

  // Code stream
  // The NCO runs one sample ahead, so each advance comes from a register and the source steps in
  // time for the next sample.
  logic stream_start;
  logic code_valid;
  logic code_coherent_end;
  logic code_pass_end;
  logic [LENGTH_W-1:0] code_left;
  logic [LENGTH_W-1:0] coherent_left;
  logic [CODE_RATE_W-1:0] code_phase;
  logic code_carry;
  logic [CODE_RATE_W:0] code_phase_sum;
  iq_t sample_q;

  assign stream_start = replay_valid && replay_first;
  assign acq_code_advance = code_valid && code_carry;
  assign code_phase_sum = prefix_add(code_phase, job.code_rate, 1'b0);

  always_ff @(posedge clk) begin
    sample_q <= replay_valid ? replay_sample : '0;
    if (stream_start) begin
      code_left     <= total_length - 1'b1;
      coherent_left <= coherent_length - 1'b1;
      code_phase    <= job.code_rate;
      code_carry    <= 1'b0;
    end else if (code_valid) begin
      code_left     <= code_left - 1'b1;
      coherent_left <= coherent_left == '0 ? coherent_length - 1'b1 : coherent_left - 1'b1;
      code_phase    <= code_phase_sum[CODE_RATE_W-1:0];
      code_carry    <= code_phase_sum[CODE_RATE_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid        <= 1'b0;
      code_coherent_end <= 1'b0;
      code_pass_end     <= 1'b0;
    end else if (stream_start) begin
      code_valid        <= 1'b1;
      code_coherent_end <= coherent_length == LENGTH_W'(1);
      code_pass_end     <= total_length == LENGTH_W'(1);
    end else if (code_valid) begin
      code_valid <= code_left != '0;
      code_coherent_end <= code_left != '0 && (coherent_left == LENGTH_W'(1) ||
          (coherent_left == '0 && coherent_single));
      code_pass_end <= code_left == LENGTH_W'(1);
    end
  end

  assign chain_sample = sample_q;
  assign chain_code.valid = code_valid;
  assign chain_code.chip = acq_code_chip;
  assign chain_code.coherent_end = code_valid && code_coherent_end;
  assign chain_code.pass_end = code_valid && code_pass_end;

  // Token launch, when PE 0 holds its final power
  logic [TIMER_W-1:0] timer;
  token_t carry_copy;
  pass_t launch_next;

  assign launch_next = queue[queue_read];
  assign queue_pop   = timer == TIMER_W'(1);

  always_ff @(posedge clk) begin
    carry_copy <= carry_token;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer        <= '0;
      launch_valid <= 1'b0;
      launch_pass  <= '0;
    end else begin
      launch_valid <= queue_pop;
      if (chain_code.pass_end) begin
        timer <= TIMER_W'(TOKEN_READ_DELAY);
      end else if (timer != '0) begin
        timer <= timer - 1'b1;
      end
      if (queue_pop) begin
        launch_pass <= launch_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      launch_token      <= launch_next.bin_first ? '0 : carry_copy;
      launch_token.left <= launch_next.active;
    end
  end

`ifndef SYNTHESIS
  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  property p_state_ports;
    @(posedge clk) disable iff (!rst_n)
      search_ready == (alive && state == HEAD_IDLE) && busy == (state != HEAD_IDLE)
      && acq_copy_start == (state == HEAD_COPY_START);
  endproperty
  a_state_ports :
  assert property (p_state_ports);

  property p_segment_held;
    @(posedge clk) disable iff (!rst_n)
        segment_valid && !segment_ready |=> segment_valid && $stable(
        segment_start
    ) && $stable(
        segment_length
    ) && $stable(
        segment_freq
    );
  endproperty
  a_segment_held :
  assert property (p_segment_held);

  // The wipe word of bin b is 5 x (f_b - capture word), as the capture was already wiped
  property p_segment_word;
    @(posedge clk) disable iff (!rst_n) state == HEAD_PLAN |=>
        segment_freq == CARR_FREQ_W'(5 * (job.center_freq + $past(
        plan_bin
    ) * job.bin_step - job.capture_freq));
  endproperty
  a_segment_word :
  assert property (p_segment_word);

  property p_pop_has_pass;
    @(posedge clk) disable iff (!rst_n) queue_pop |-> queue_level != '0;
  endproperty
  a_pop_has_pass :
  assert property (p_pop_has_pass);

  // A pass ends only after the token of the one before has been launched
  property p_timer_idle_at_pass_end;
    @(posedge clk) disable iff (!rst_n) chain_code.pass_end |-> timer == '0;
  endproperty
  a_timer_idle_at_pass_end :
  assert property (p_timer_idle_at_pass_end);

  property p_replay_inside_search;
    @(posedge clk) disable iff (!rst_n) replay_valid |-> busy;
  endproperty
  a_replay_inside_search :
  assert property (p_replay_inside_search);

  property p_bin_done_inside_search;
    @(posedge clk) disable iff (!rst_n) bin_done |-> state == HEAD_OFFER || state == HEAD_PLAN ||
        state == HEAD_LENGTH || state == HEAD_DRAIN;
  endproperty
  a_bin_done_inside_search :
  assert property (p_bin_done_inside_search);
`endif

endmodule
