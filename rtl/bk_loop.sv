// Loop processor: discriminators and loop filters for every dump of the chain
//
// Jobs enter on a 16-cycle grid and each runs the same fixed schedule, so the CORDIC, the gain
// multiplier and the wide adders are shared between jobs without arbitration. A job's fields and
// results live in one of four contexts, which are also the output queue. A slot's loop state is read
// when its job enters and written to the slot's spare copy when the job completes, and the integrity
// verdict on the write-back port decides whether that copy becomes the committed one.
module bk_loop
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type dump_t = bk_dump_t,
    parameter type loop_out_t = bk_loop_out_t
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    job_valid,
    output logic                                                    job_ready,
    input  dump_t                                                   job_dump,
    input  bk_loop_mode_e                                           job_mode,
    input  bk_loop_mode_e                                           job_rel_mode,
    input  logic          [   COEF_SET_W-1:0]                       job_pull_in_set,
    input  logic          [   COEF_SET_W-1:0]                       job_track_set,
    input  logic          [NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets,
    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output loop_out_t                                               out,
    input  logic                                                    wb_valid,
    input  logic          [       SLOT_W-1:0]                       wb_slot,
    input  logic                                                    wb_accept
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned NUM_SLOTS = CFG.lanes * CFG.slots_per_lane;
  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);
  localparam int unsigned SLOT_FLAGS = 2 ** SLOT_INDEX_W;
  localparam int unsigned RAM_DEPTH = 2 * NUM_SLOTS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned GRID = 16;
  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned TERM_W = 72;

  // Schedule steps, counted from the cycle after acceptance
  localparam int unsigned STEP_STATE = 0;
  localparam int unsigned STEP_CHECK = 1;
  localparam int unsigned STEP_RELOAD = 2;
  localparam int unsigned STEP_PROMPT_IN = 1;
  localparam int unsigned STEP_SLAVE_IN = 2;
  localparam int unsigned STEP_EARLY_IN = 3;
  localparam int unsigned STEP_LATE_IN = 4;
  localparam int unsigned STEP_PROMPT_OUT = 20;
  localparam int unsigned STEP_SLAVE_OUT = 21;
  localparam int unsigned STEP_EARLY_OUT = 22;
  localparam int unsigned STEP_LATE_OUT = 23;
  localparam int unsigned STEP_RATIO_OUT = 42;
  localparam int unsigned STEP_ISSUE_PLL_K3 = 21;
  localparam int unsigned STEP_ISSUE_FLL_K2 = 22;
  localparam int unsigned STEP_ISSUE_PLL_K2 = 23;
  localparam int unsigned STEP_ISSUE_FLL_K1 = 24;
  localparam int unsigned STEP_ISSUE_PLL_K1 = 25;
  localparam int unsigned STEP_ISSUE_REL_K2 = 26;
  localparam int unsigned STEP_ISSUE_REL_K1 = 27;
  localparam int unsigned STEP_ISSUE_DLL_K2 = 44;
  localparam int unsigned STEP_ISSUE_DLL_K1 = 45;
  localparam int unsigned STEP_ISSUE_AID = 46;
  localparam int unsigned MAC_LATENCY = 6;
  localparam int unsigned SUM_LATENCY = 3;
  localparam int unsigned STEP_ACC_SUM = 29;
  localparam int unsigned STEP_VEL_SUM = 32;
  localparam int unsigned STEP_CARR_SUM = 35;
  localparam int unsigned STEP_REL_SUM = 33;
  localparam int unsigned STEP_REL_OUT_SUM = 36;
  localparam int unsigned STEP_CODE_SUM = 52;
  localparam int unsigned STEP_RATE_SUM = 55;
  localparam int unsigned STEP_ACC_DONE = STEP_ACC_SUM + SUM_LATENCY;
  localparam int unsigned STEP_VEL_DONE = STEP_VEL_SUM + SUM_LATENCY;
  localparam int unsigned STEP_CARR_DONE = STEP_CARR_SUM + SUM_LATENCY;
  localparam int unsigned STEP_REL_DONE = STEP_REL_SUM + SUM_LATENCY;
  localparam int unsigned STEP_REL_OUT_DONE = STEP_REL_OUT_SUM + SUM_LATENCY;
  localparam int unsigned STEP_FINAL = STEP_RATE_SUM + SUM_LATENCY;
  localparam int unsigned PIPE_LEN = STEP_FINAL + 1;

  // Coefficient words
  localparam int unsigned WORD_PLL_K1 = 0;
  localparam int unsigned WORD_PLL_K2 = 1;
  localparam int unsigned WORD_PLL_K3 = 2;
  localparam int unsigned WORD_FLL_K1 = 3;
  localparam int unsigned WORD_FLL_K2 = 4;
  localparam int unsigned WORD_DLL_K1 = 5;
  localparam int unsigned WORD_DLL_K2 = 6;
  localparam int unsigned WORD_AID = 7;
  localparam int unsigned WORD_REL_K1 = 8;
  localparam int unsigned WORD_REL_K2 = 9;

  // Loop state word, parity on top
  typedef struct packed {
    logic parity;
    logic [GEN_W-1:0] generation;
    logic [15:0] angle;
    logic signed [63:0] rel;
    logic [63:0] code;
    logic signed [63:0] vel;
    logic signed [47:0] acc;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  // Grid and contexts
  logic               running;
  logic [        3:0] phase;
  logic [  CTX_W-1:0] ctx_head;
  logic [  CTX_W-1:0] ctx_tail;
  logic [    CTX_W:0] ctx_count;
  logic               accept;
  logic               pop;
  logic [NUM_CTX-1:0] ctx_done;

  assign accept = job_valid && job_ready;
  assign pop    = out_valid && out_ready;

  // job_ready is registered, set in the last phase of the grid. No job is taken in that phase, so
  // only a result taken then changes the count.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      running   <= 1'b0;
      phase     <= '0;
      job_ready <= 1'b0;
      ctx_head  <= '0;
      ctx_tail  <= '0;
      ctx_count <= '0;
    end else begin
      running   <= 1'b1;
      phase     <= phase + 1'b1;
      job_ready <= phase == '1 && (ctx_count < (CTX_W + 1)'(NUM_CTX) || pop);
      if (accept) begin
        ctx_tail <= ctx_tail + 1'b1;
      end
      if (pop) begin
        ctx_head <= ctx_head + 1'b1;
      end
      ctx_count <= ctx_count + (CTX_W + 1)'(accept) - (CTX_W + 1)'(pop);
    end
  end

  // Schedule pipe
  logic             pipe_valid[PIPE_LEN];
  logic [CTX_W-1:0] pipe_ctx  [PIPE_LEN];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      pipe_valid <= '{default: 1'b0};
    end else begin
      pipe_valid[0] <= accept;
      for (int unsigned step = 1; step < PIPE_LEN; step++) begin
        pipe_valid[step] <= pipe_valid[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_ctx[0] <= ctx_tail;
    for (int unsigned step = 1; step < PIPE_LEN; step++) begin
      pipe_ctx[step] <= pipe_ctx[step-1];
    end
  end

  // Per-slot flags
  logic [  SLOT_FLAGS-1:0] slot_committed;
  logic [  SLOT_FLAGS-1:0] slot_known;
  logic [  SLOT_FLAGS-1:0] slot_chained;
  logic [  SLOT_FLAGS-1:0] slot_fresh;
  logic [SLOT_INDEX_W-1:0] job_slot;
  logic [SLOT_INDEX_W-1:0] verdict_slot;
  logic                    fresh_valid;
  logic [SLOT_INDEX_W-1:0] fresh_slot;
  logic                    fresh_value;

  assign job_slot     = job_dump.slot[SLOT_INDEX_W-1:0];
  assign verdict_slot = wb_slot[SLOT_INDEX_W-1:0];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      slot_committed <= '0;
      slot_known     <= '0;
      slot_chained   <= '0;
      slot_fresh     <= '0;
    end else begin
      if (fresh_valid) begin
        slot_fresh[fresh_slot] <= fresh_value;
      end
      // Each slot decodes the verdict itself, so no slot's flag is selected in front of the write
      for (int unsigned s = 0; s < SLOT_FLAGS; s++) begin
        if (wb_valid && verdict_slot == SLOT_INDEX_W'(s)) begin
          if (wb_accept) begin
            slot_committed[s] <= !slot_committed[s];
            slot_known[s]     <= 1'b1;
            slot_chained[s]   <= 1'b1;
          end else begin
            slot_chained[s] <= 1'b0;
            if (slot_fresh[s]) begin
              slot_known[s] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // State RAM
  logic                    state_re;
  logic   [RAM_ADDR_W-1:0] state_raddr;
  state_t                  state_rdata;
  logic                    state_we;
  logic   [RAM_ADDR_W-1:0] state_waddr;
  state_t                  state_wdata;

  assign state_re    = accept;
  assign state_raddr = {job_slot, slot_committed[job_slot]};

  bk_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(RAM_DEPTH)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .re   (state_re),
      .raddr(state_raddr),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  // Context fields
  logic          [        SLOT_W-1:0] ctx_slot       [NUM_CTX];
  bk_role_e                           ctx_role       [NUM_CTX];
  logic          [         GEN_W-1:0] ctx_generation [NUM_CTX];
  logic                               ctx_restarted  [NUM_CTX];
  logic          [SAMPLE_INDEX_W-1:0] ctx_index      [NUM_CTX];
  logic                               ctx_pair       [NUM_CTX];
  bk_loop_mode_e                      ctx_mode       [NUM_CTX];
  bk_loop_mode_e                      ctx_rel_mode   [NUM_CTX];
  logic          [    COEF_SET_W-1:0] ctx_carr_set   [NUM_CTX];
  logic          [    COEF_SET_W-1:0] ctx_rel_set    [NUM_CTX];
  logic                               ctx_spare      [NUM_CTX];
  logic signed   [   CARR_FREQ_W-1:0] ctx_carr_freq  [NUM_CTX];
  logic          [   CODE_RATE_W-1:0] ctx_code_rate  [NUM_CTX];
  logic signed   [   CARR_FREQ_W-1:0] ctx_rel_freq   [NUM_CTX];
  logic signed   [   CARR_FREQ_W-1:0] ctx_rel_step   [NUM_CTX];
  logic signed   [              47:0] ctx_acc        [NUM_CTX];
  logic signed   [              63:0] ctx_vel        [NUM_CTX];
  logic          [              63:0] ctx_code       [NUM_CTX];
  logic signed   [              63:0] ctx_rel        [NUM_CTX];
  logic          [              15:0] ctx_angle      [NUM_CTX];
  logic                               ctx_chain_ok   [NUM_CTX];
  logic                               ctx_state_error[NUM_CTX];
  logic signed   [              15:0] ctx_carr_disc  [NUM_CTX];
  logic signed   [              15:0] ctx_freq_disc  [NUM_CTX];
  logic signed   [              15:0] ctx_code_disc  [NUM_CTX];
  logic signed   [              15:0] ctx_rel_disc   [NUM_CTX];
  logic          [              31:0] ctx_prompt_mag [NUM_CTX];
  logic          [              31:0] ctx_slave_mag  [NUM_CTX];

  // Flags of the slot at acceptance
  logic                               front_known;
  logic                               front_chained;

  always_ff @(posedge clk) begin
    if (accept) begin
      front_known   <= slot_known[job_slot];
      front_chained <= slot_chained[job_slot];
    end
  end

  // Stored state check
  // The read word goes into the context as it is, and where the check finds it not usable, the
  // initial state goes over it a step later. The parity is taken in 16-bit groups in the read cycle
  // and finished in the check step, because the whole tree behind the RAM's row select misses the
  // clock, and so does the check in front of the select of every context field.
  localparam int unsigned PARITY_GROUP_W = 16;
  localparam int unsigned PARITY_GROUPS = (STATE_W + PARITY_GROUP_W - 1) / PARITY_GROUP_W;

  logic [                       CTX_W-1:0] state_ctx;
  logic [                       CTX_W-1:0] check_ctx;
  logic [PARITY_GROUPS*PARITY_GROUP_W-1:0] read_word;
  logic [               PARITY_GROUPS-1:0] read_parity;
  logic                                    read_generation_ok;
  logic                                    read_parity_ok;
  logic                                    use_stored;
  logic                                    state_error;

  assign state_ctx = pipe_ctx[STEP_STATE];
  assign check_ctx = pipe_ctx[STEP_CHECK];
  assign read_word = (PARITY_GROUPS * PARITY_GROUP_W)'(state_rdata);

  always_ff @(posedge clk) begin
    if (pipe_valid[STEP_STATE]) begin
      for (int unsigned g = 0; g < PARITY_GROUPS; g++) begin
        read_parity[g] <= ^read_word[g*PARITY_GROUP_W+:PARITY_GROUP_W];
      end
      read_generation_ok <= state_rdata.generation == ctx_generation[state_ctx];
    end
  end

  assign read_parity_ok = ^read_parity == 1'b0;
  assign use_stored = front_known && read_parity_ok && read_generation_ok
                   && !ctx_restarted[check_ctx];
  assign state_error = front_known && !read_parity_ok;

  assign fresh_valid = pipe_valid[STEP_CHECK];
  assign fresh_slot = ctx_slot[check_ctx][SLOT_INDEX_W-1:0];
  assign fresh_value = !use_stored;

  logic [NUM_CTX-1:0] ctx_reload;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      ctx_reload <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        ctx_reload[c] <= pipe_valid[STEP_CHECK] && !use_stored && check_ctx == CTX_W'(c);
      end
    end
  end

  // Discriminators
  logic                               result_prompt;
  logic                               result_slave;
  logic                               result_early;
  logic                               result_late;
  logic                               result_ratio;
  logic        [CTX_W-1:0]            result_ctx;
  logic signed [     15:0]            result_angle;
  logic        [     31:0]            result_mag;
  logic signed [     15:0]            prompt_carr_disc;
  logic signed [     15:0]            prompt_freq_disc;
  logic signed [     15:0]            slave_rel_disc;
  logic signed [     15:0]            ratio_code_disc;
  logic signed [     15:0]            carr_error;
  logic signed [     15:0]            freq_error;
  logic signed [     15:0]            code_error;
  logic signed [     15:0]            rel_error;

  // The four vectors of a job leave the normalizer in consecutive steps
  logic        [      3:0][CTX_W-1:0] vector_ctx;

  assign vector_ctx = {
    pipe_ctx[STEP_LATE_IN],
    pipe_ctx[STEP_EARLY_IN],
    pipe_ctx[STEP_SLAVE_IN],
    pipe_ctx[STEP_PROMPT_IN]
  };

  // Previous angle and chain flag of the job whose prompt leaves the CORDIC next, read a step
  // ahead so that the context select is not in front of the angle difference
  logic [15:0] prompt_old_angle;
  logic        prompt_chain_ok;

  always_ff @(posedge clk) begin
    if (pipe_valid[STEP_PROMPT_OUT-1]) begin
      prompt_old_angle <= ctx_angle[pipe_ctx[STEP_PROMPT_OUT-1]];
      prompt_chain_ok  <= ctx_chain_ok[pipe_ctx[STEP_PROMPT_OUT-1]];
    end
  end

  bk_loop_disc u_disc (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .load            (accept),
      .prompt_i        (job_dump.prompt_i),
      .prompt_q        (job_dump.prompt_q),
      .slave_i         (job_dump.slave_i),
      .slave_q         (job_dump.slave_q),
      .early_i         (job_dump.early_i),
      .early_q         (job_dump.early_q),
      .late_i          (job_dump.late_i),
      .late_q          (job_dump.late_q),
      .start           (pipe_valid[STEP_STATE]),
      .prompt_step     (pipe_valid[STEP_PROMPT_IN]),
      .slave_step      (pipe_valid[STEP_SLAVE_IN]),
      .early_step      (pipe_valid[STEP_EARLY_IN]),
      .late_step       (pipe_valid[STEP_LATE_IN]),
      .pair            (ctx_pair[pipe_ctx[STEP_SLAVE_IN]]),
      .vector_ctx      (vector_ctx),
      .result_old_angle(prompt_old_angle),
      .result_chain_ok (prompt_chain_ok),
      .result_prompt   (result_prompt),
      .result_slave    (result_slave),
      .result_early    (result_early),
      .result_late     (result_late),
      .result_ratio    (result_ratio),
      .result_ctx      (result_ctx),
      .result_angle    (result_angle),
      .result_mag      (result_mag),
      .prompt_carr_disc(prompt_carr_disc),
      .prompt_freq_disc(prompt_freq_disc),
      .slave_rel_disc  (slave_rel_disc),
      .ratio_code_disc (ratio_code_disc),
      .carr_error      (carr_error),
      .freq_error      (freq_error),
      .code_error      (code_error),
      .rel_error       (rel_error)
  );

  // Gain issue, one word per step
  localparam int unsigned NUM_ISSUES = 10;
  localparam int unsigned ISSUE_STEP[NUM_ISSUES] = '{
      STEP_ISSUE_PLL_K3,
      STEP_ISSUE_FLL_K2,
      STEP_ISSUE_PLL_K2,
      STEP_ISSUE_FLL_K1,
      STEP_ISSUE_PLL_K1,
      STEP_ISSUE_REL_K2,
      STEP_ISSUE_REL_K1,
      STEP_ISSUE_DLL_K2,
      STEP_ISSUE_DLL_K1,
      STEP_ISSUE_AID
  };
  localparam int unsigned ISSUE_WORD[NUM_ISSUES] = '{
      WORD_PLL_K3,
      WORD_FLL_K2,
      WORD_PLL_K2,
      WORD_FLL_K1,
      WORD_PLL_K1,
      WORD_REL_K2,
      WORD_REL_K1,
      WORD_DLL_K2,
      WORD_DLL_K1,
      WORD_AID
  };

  logic                     gain_issue;
  logic        [       3:0] gain_word;
  logic        [ CTX_W-1:0] gain_ctx;
  logic                     mac_out_valid;
  logic signed [TERM_W-1:0] mac_out_term;
  logic                     mac_out_round;
  logic        [       3:0] mac_out_tag;
  logic signed [      31:0] carr_delta;

  always_comb begin
    gain_issue = 1'b0;
    gain_word  = '0;
    gain_ctx   = '0;
    for (int unsigned issue = 0; issue < NUM_ISSUES; issue++) begin
      if (pipe_valid[ISSUE_STEP[issue]]) begin
        gain_issue = 1'b1;
        gain_word  = 4'(ISSUE_WORD[issue]);
        gain_ctx   = pipe_ctx[ISSUE_STEP[issue]];
      end
    end
  end

  bk_loop_gains u_gains (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .coef_sets   (coef_sets),
      .issue       (gain_issue),
      .issue_word  (gain_word),
      .carrier_set (ctx_carr_set[gain_ctx]),
      .relative_set(ctx_rel_set[gain_ctx]),
      .carr_error  (carr_error),
      .freq_error  (freq_error),
      .code_error  (code_error),
      .rel_error   (rel_error),
      .carr_delta  (carr_delta),
      .term_valid  (mac_out_valid),
      .term_word   (mac_out_tag),
      .term_value  (mac_out_term),
      .term_round  (mac_out_round)
  );

  // Old state, read from its context a cycle ahead so that the context select is off the adder path
  logic signed [47:0] old_acc;
  logic signed [63:0] old_vel;
  logic        [63:0] old_code;
  logic signed [63:0] old_rel;

  always_ff @(posedge clk) begin
    if (pipe_valid[STEP_ACC_SUM-1]) begin
      old_acc <= ctx_acc[pipe_ctx[STEP_ACC_SUM-1]];
    end
    if (pipe_valid[STEP_VEL_SUM-1]) begin
      old_vel <= ctx_vel[pipe_ctx[STEP_VEL_SUM-1]];
    end
    if (pipe_valid[STEP_CODE_SUM-1]) begin
      old_code <= ctx_code[pipe_ctx[STEP_CODE_SUM-1]];
    end
    if (pipe_valid[STEP_REL_SUM-1]) begin
      old_rel <= ctx_rel[pipe_ctx[STEP_REL_SUM-1]];
    end
  end

  // Filters
  logic               acc_done;
  logic               vel_done;
  logic               carr_done;
  logic               delta_done;
  logic               code_done;
  logic               rate_done;
  logic               rel_done;
  logic               rel_out_done;
  logic signed [47:0] acc_next;
  logic signed [63:0] vel_next;
  logic signed [31:0] carr_next;
  logic        [63:0] code_next;
  logic        [31:0] rate_next;
  logic signed [63:0] rel_next;
  logic signed [31:0] rel_freq_next;
  logic signed [31:0] old_carr_freq;

  always_ff @(posedge clk) begin
    if (pipe_valid[STEP_CARR_DONE-1]) begin
      old_carr_freq <= ctx_carr_freq[pipe_ctx[STEP_CARR_DONE-1]];
    end
  end

  bk_loop_filter u_filter (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .term_valid   (mac_out_valid),
      .term_word    (mac_out_tag),
      .term_value   (mac_out_term),
      .term_round   (mac_out_round),
      .acc_start    (pipe_valid[STEP_ACC_SUM]),
      .code_start   (pipe_valid[STEP_CODE_SUM]),
      .rel_start    (pipe_valid[STEP_REL_SUM]),
      .old_acc      (old_acc),
      .old_vel      (old_vel),
      .old_code     (old_code),
      .old_rel      (old_rel),
      .old_carr_freq(old_carr_freq),
      .acc_done     (acc_done),
      .vel_done     (vel_done),
      .carr_done    (carr_done),
      .delta_done   (delta_done),
      .code_done    (code_done),
      .rate_done    (rate_done),
      .rel_done     (rel_done),
      .rel_out_done (rel_out_done),
      .acc_next     (acc_next),
      .vel_next     (vel_next),
      .carr_next    (carr_next),
      .carr_delta   (carr_delta),
      .code_next    (code_next),
      .rate_next    (rate_next),
      .rel_next     (rel_next),
      .rel_freq_next(rel_freq_next)
  );

  // Context writes of the filter results, decoded a step ahead per context
  //
  // Decoded in their own step from the step's context, the enables reached every context field
  // behind the step's valid and missed the clock. A context keeps its job and modes until its
  // result is taken, so the step before gives the same decode.
  logic [CTX_W-1:0] final_ctx;

  assign final_ctx = pipe_ctx[STEP_FINAL];

  logic [NUM_CTX-1:0] acc_ahead;
  logic [NUM_CTX-1:0] vel_ahead;
  logic [NUM_CTX-1:0] carr_ahead;
  logic [NUM_CTX-1:0] rel_ahead;
  logic [NUM_CTX-1:0] rel_out_ahead;
  logic [NUM_CTX-1:0] final_ahead;
  logic [NUM_CTX-1:0] tracking;
  logic [NUM_CTX-1:0] rel_closed;
  logic [NUM_CTX-1:0] rel_seed;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      acc_ahead[c] = pipe_valid[STEP_ACC_DONE-1] && pipe_ctx[STEP_ACC_DONE-1] == CTX_W'(c);
      vel_ahead[c] = pipe_valid[STEP_VEL_DONE-1] && pipe_ctx[STEP_VEL_DONE-1] == CTX_W'(c);
      carr_ahead[c] = pipe_valid[STEP_CARR_DONE-1] && pipe_ctx[STEP_CARR_DONE-1] == CTX_W'(c);
      rel_ahead[c] = pipe_valid[STEP_REL_DONE-1] && pipe_ctx[STEP_REL_DONE-1] == CTX_W'(c);
      rel_out_ahead[c] = pipe_valid[STEP_REL_OUT_DONE-1]
                      && pipe_ctx[STEP_REL_OUT_DONE-1] == CTX_W'(c);
      final_ahead[c] = pipe_valid[STEP_FINAL-1] && pipe_ctx[STEP_FINAL-1] == CTX_W'(c);
      tracking[c] = ctx_mode[c] != LOOP_COAST;
      rel_closed[c] = ctx_pair[c]
                   && (ctx_rel_mode[c] == LOOP_PULL_IN || ctx_rel_mode[c] == LOOP_TRACK);
      rel_seed[c] = ctx_pair[c] && ctx_rel_mode[c] == LOOP_SEED;
    end
  end

  logic [NUM_CTX-1:0] acc_write;
  logic [NUM_CTX-1:0] vel_write;
  logic [NUM_CTX-1:0] carr_write;
  logic [NUM_CTX-1:0] rel_write;
  logic [NUM_CTX-1:0] rel_seed_write;
  logic [NUM_CTX-1:0] rel_freq_write;
  logic [NUM_CTX-1:0] rel_step_write;
  logic [NUM_CTX-1:0] rate_write;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      acc_write      <= '0;
      vel_write      <= '0;
      carr_write     <= '0;
      rel_write      <= '0;
      rel_seed_write <= '0;
      rel_freq_write <= '0;
      rel_step_write <= '0;
      rate_write     <= '0;
    end else begin
      acc_write      <= acc_ahead & tracking;
      vel_write      <= vel_ahead & tracking;
      carr_write     <= carr_ahead & tracking;
      rel_write      <= rel_ahead & rel_closed;
      rel_seed_write <= rel_ahead & rel_seed;
      rel_freq_write <= rel_out_ahead & rel_closed;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        rel_step_write[c] <= rel_out_ahead[c] && rel_seed[c];
      end
      rate_write <= final_ahead & tracking;
    end
  end

  // Context writes
  // The fields of a new job are written into the free context in every cycle with job_ready, job
  // or not, so job_valid stays off the enables of the context fields. Without a job the context
  // stays free and is written again before it is used.
  always_ff @(posedge clk) begin
    if (job_ready) begin
      ctx_slot[ctx_tail]       <= job_dump.slot;
      ctx_role[ctx_tail]       <= job_dump.role;
      ctx_generation[ctx_tail] <= job_dump.generation;
      ctx_restarted[ctx_tail]  <= job_dump.restarted;
      ctx_index[ctx_tail]      <= job_dump.index;
      ctx_pair[ctx_tail]       <= job_dump.role == ROLE_MASTER || job_dump.role == ROLE_SLAVE;
      ctx_mode[ctx_tail]       <= job_mode;
      ctx_rel_mode[ctx_tail]   <= job_rel_mode;
      ctx_carr_set[ctx_tail]   <= job_mode == LOOP_PULL_IN ? job_pull_in_set : job_track_set;
      ctx_rel_set[ctx_tail]    <= job_rel_mode == LOOP_PULL_IN ? job_pull_in_set : job_track_set;
      ctx_spare[ctx_tail]      <= !slot_committed[job_slot];
      ctx_carr_freq[ctx_tail]  <= job_dump.carr_freq;
      ctx_code_rate[ctx_tail]  <= job_dump.code_rate;
      ctx_rel_freq[ctx_tail]   <= job_dump.rel_freq;
      ctx_rel_step[ctx_tail]   <= '0;
      ctx_rel_disc[ctx_tail]   <= '0;
      ctx_slave_mag[ctx_tail]  <= '0;
    end

    // Old state, replaced by the initial state from the dump's NCO words if not usable
    if (pipe_valid[STEP_STATE]) begin
      ctx_acc[state_ctx]   <= state_rdata.acc;
      ctx_vel[state_ctx]   <= state_rdata.vel;
      ctx_code[state_ctx]  <= state_rdata.code;
      ctx_rel[state_ctx]   <= state_rdata.rel;
      ctx_angle[state_ctx] <= state_rdata.angle;
    end
    if (pipe_valid[STEP_CHECK]) begin
      ctx_chain_ok[check_ctx]    <= use_stored && front_chained;
      ctx_state_error[check_ctx] <= state_error;
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (ctx_reload[c]) begin
        ctx_acc[c]  <= '0;
        ctx_vel[c]  <= {ctx_carr_freq[c], 32'b0};
        ctx_code[c] <= {ctx_code_rate[c], 32'b0};
        ctx_rel[c]  <= {ctx_rel_freq[c], 32'b0};
      end
    end

    // Discriminators and magnitudes
    if (result_prompt) begin
      ctx_angle[result_ctx]      <= result_angle;
      ctx_carr_disc[result_ctx]  <= prompt_carr_disc;
      ctx_freq_disc[result_ctx]  <= prompt_freq_disc;
      ctx_prompt_mag[result_ctx] <= result_mag;
    end
    if (result_slave) begin
      ctx_rel_disc[result_ctx]  <= slave_rel_disc;
      ctx_slave_mag[result_ctx] <= result_mag;
    end
    if (result_ratio) begin
      ctx_code_disc[result_ctx] <= ratio_code_disc;
    end

    // Filter results, held in coast
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (acc_write[c]) begin
        ctx_acc[c] <= acc_next;
      end
      if (vel_write[c]) begin
        ctx_vel[c] <= vel_next;
      end
      if (carr_write[c]) begin
        ctx_carr_freq[c] <= carr_next;
      end
      if (rel_write[c]) begin
        ctx_rel[c] <= rel_next;
      end else if (rel_seed_write[c]) begin
        ctx_rel[c] <= {ctx_rel_freq[c], 32'b0};
      end
      if (rel_freq_write[c]) begin
        ctx_rel_freq[c] <= rel_freq_next;
      end
      if (rel_step_write[c]) begin
        ctx_rel_step[c] <= {ctx_rel_disc[c], 16'b0};
      end
      if (rate_write[c]) begin
        ctx_code_rate[c] <= rate_next;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      ctx_done <= '0;
    end else begin
      if (pipe_valid[STEP_FINAL]) begin
        ctx_done[final_ctx] <= 1'b1;
      end
      if (pop) begin
        ctx_done[ctx_head] <= 1'b0;
      end
    end
  end

  // out_valid is the done flag of the next head, registered like the result
  logic [CTX_W-1:0] head_next;

  assign head_next = pop ? ctx_head + 1'b1 : ctx_head;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= ctx_done[head_next] || (pipe_valid[STEP_FINAL] && final_ctx == head_next);
    end
  end

  // New state into the spare copy, written a cycle after the result is ready
  state_t new_state;
  logic   final_coast;

  always_comb begin
    new_state.acc        = ctx_acc[final_ctx];
    new_state.vel        = ctx_vel[final_ctx];
    new_state.code       = final_coast ? ctx_code[final_ctx] : code_next;
    new_state.rel        = ctx_rel[final_ctx];
    new_state.angle      = ctx_angle[final_ctx];
    new_state.generation = ctx_generation[final_ctx];
    new_state.parity     = 1'b0;
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      state_we <= 1'b0;
    end else begin
      state_we <= pipe_valid[STEP_FINAL];
    end
  end

  // The parity of the fields that come straight from a context is taken for every context and
  // selected a step ahead, when those fields are final, so that only the code's parity is left for
  // the last step
  logic [NUM_CTX-1:0] ctx_state_parity;
  logic [NUM_CTX-1:0] ctx_code_parity;
  logic               final_parity;
  logic               final_code_parity;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ctx_state_parity[c] = ^{ctx_acc[c], ctx_vel[c], ctx_rel[c], ctx_angle[c], ctx_generation[c]};
      ctx_code_parity[c]  = ^ctx_code[c];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[STEP_FINAL-1]) begin
      final_parity <= ctx_state_parity[pipe_ctx[STEP_FINAL-1]];
      final_coast <= ctx_mode[pipe_ctx[STEP_FINAL-1]] == LOOP_COAST;
      final_code_parity <= ctx_code_parity[pipe_ctx[STEP_FINAL-1]];
    end
  end

  // Address and data load every cycle and count only with state_we, so the step's valid does not
  // reach their enables
  always_ff @(posedge clk) begin
    state_waddr        <= {ctx_slot[final_ctx][SLOT_INDEX_W-1:0], ctx_spare[final_ctx]};
    state_wdata        <= new_state;
    state_wdata.parity <= final_parity ^ (final_coast ? final_code_parity : ^code_next);
  end

  // Result, a registered copy of the head entry
  //
  // The copy is loaded every cycle from the context that is at the head in the next cycle, so the
  // port is driven from flops. The code rate that the final step writes reaches the context a cycle
  // after the context is marked done, so the copy takes it from the filter directly. Both the head
  // and the entry behind it are read, and out_ready only picks between them.
  function automatic loop_out_t context_entry(input logic [CTX_W-1:0] c);
    loop_out_t entry;
    entry                = '0;
    entry.slot           = ctx_slot[c];
    entry.role           = ctx_role[c];
    entry.generation     = ctx_generation[c];
    entry.index          = ctx_index[c];
    entry.carr_disc      = ctx_carr_disc[c];
    entry.freq_disc      = ctx_freq_disc[c];
    entry.code_disc      = ctx_code_disc[c];
    entry.rel_disc       = ctx_rel_disc[c];
    entry.prompt_mag     = ctx_prompt_mag[c];
    entry.slave_mag      = ctx_slave_mag[c];
    entry.carr_freq      = ctx_carr_freq[c];
    entry.code_rate      = rate_write[c] ? rate_next : ctx_code_rate[c];
    entry.rel_freq       = ctx_rel_freq[c];
    entry.rel_phase_step = ctx_rel_step[c];
    entry.prompt_angle   = ctx_angle[c];
    entry.state_error    = ctx_state_error[c];
    return entry;
  endfunction

  loop_out_t head_entry;
  loop_out_t behind_entry;

  // always_comb, because it follows the context fields that the function reads
  always_comb begin
    head_entry   = context_entry(ctx_head);
    behind_entry = context_entry(ctx_head + 1'b1);
  end

  always_ff @(posedge clk) begin
    out <= pop ? behind_entry : head_entry;
  end

`ifndef SYNTHESIS
  // Handshakes
  property p_out_held;
    @(posedge clk) disable iff (!unit_rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out
    );
  endproperty
  a_out_held :
  assert property (p_out_held);

  property p_ready_on_grid;
    @(posedge clk) disable iff (!unit_rst_n) job_ready |-> phase == '0;
  endproperty
  a_ready_on_grid :
  assert property (p_ready_on_grid);

  property p_one_job_per_grid;
    @(posedge clk) disable iff (!unit_rst_n) accept |=> (!accept) [* GRID - 1];
  endproperty
  a_one_job_per_grid :
  assert property (p_one_job_per_grid);

  property p_job_known;
    @(posedge clk) disable iff (!unit_rst_n) accept |-> !$isunknown(
        {job_dump, job_mode, job_rel_mode, job_pull_in_set, job_track_set}
    );
  endproperty
  a_job_known :
  assert property (p_job_known);

  property p_job_role;
    @(posedge clk) disable iff (!unit_rst_n) accept |-> job_dump.role != ROLE_OFF;
  endproperty
  a_job_role :
  assert property (p_job_role);

  property p_job_slot_range;
    @(posedge clk) disable iff (!unit_rst_n) accept |-> 32'(job_dump.slot) < NUM_SLOTS;
  endproperty
  a_job_slot_range :
  assert property (p_job_slot_range);

  property p_verdict_slot_range;
    @(posedge clk) disable iff (!unit_rst_n) wb_valid |-> 32'(wb_slot) < NUM_SLOTS;
  endproperty
  a_verdict_slot_range :
  assert property (p_verdict_slot_range);

  // The enables decoded a step ahead match the decode of their own step
  function automatic logic [NUM_CTX-1:0] step_write(input logic valid, input logic [CTX_W-1:0] ctx,
                                                    input logic enable);
    return valid && enable ? NUM_CTX'(1) << ctx : '0;
  endfunction

  logic [CTX_W-1:0] rel_ctx;
  logic [CTX_W-1:0] rel_out_ctx;

  assign rel_ctx     = pipe_ctx[STEP_REL_DONE];
  assign rel_out_ctx = pipe_ctx[STEP_REL_OUT_DONE];

  property p_writes_on_step;
    @(posedge clk) disable iff (!unit_rst_n) acc_write == step_write(
        pipe_valid[STEP_ACC_DONE],
        pipe_ctx[STEP_ACC_DONE],
        ctx_mode[pipe_ctx[STEP_ACC_DONE]] != LOOP_COAST
    ) && vel_write == step_write(
        pipe_valid[STEP_VEL_DONE],
        pipe_ctx[STEP_VEL_DONE],
        ctx_mode[pipe_ctx[STEP_VEL_DONE]] != LOOP_COAST
    ) && carr_write == step_write(
        pipe_valid[STEP_CARR_DONE],
        pipe_ctx[STEP_CARR_DONE],
        ctx_mode[pipe_ctx[STEP_CARR_DONE]] != LOOP_COAST
    ) && rel_write == step_write(
        pipe_valid[STEP_REL_DONE],
        rel_ctx,
        ctx_pair[rel_ctx]
          && (ctx_rel_mode[rel_ctx] == LOOP_PULL_IN || ctx_rel_mode[rel_ctx] == LOOP_TRACK)
    ) && rel_seed_write == step_write(
        pipe_valid[STEP_REL_DONE], rel_ctx, ctx_pair[rel_ctx] && ctx_rel_mode[rel_ctx] == LOOP_SEED
    ) && rel_freq_write == step_write(
        pipe_valid[STEP_REL_OUT_DONE],
        rel_out_ctx,
        ctx_pair[rel_out_ctx]
          && (ctx_rel_mode[rel_out_ctx] == LOOP_PULL_IN || ctx_rel_mode[rel_out_ctx] == LOOP_TRACK)
    ) && rel_step_write == step_write(
        pipe_valid[STEP_REL_OUT_DONE],
        rel_out_ctx,
        ctx_pair[rel_out_ctx] && ctx_rel_mode[rel_out_ctx] == LOOP_SEED
    ) && rate_write == step_write(
        pipe_valid[STEP_FINAL], final_ctx, ctx_mode[final_ctx] != LOOP_COAST
    );
  endproperty
  a_writes_on_step :
  assert property (p_writes_on_step);

  property p_reload_step;
    @(posedge clk) disable iff (!unit_rst_n) ctx_reload != '0 |-> $onehot(
        ctx_reload
    ) && pipe_valid[STEP_RELOAD] && ctx_reload[pipe_ctx[STEP_RELOAD]];
  endproperty
  a_reload_step :
  assert property (p_reload_step);

  property p_registered_handshake;
    @(posedge clk) disable iff (!unit_rst_n)
      job_ready == (running && phase == '0 && ctx_count < (CTX_W + 1)'(NUM_CTX))
      && out_valid == ctx_done[ctx_head];
  endproperty
  a_registered_handshake :
  assert property (p_registered_handshake);

  property p_ctx_count;
    @(posedge clk) disable iff (!unit_rst_n) ctx_count <= (CTX_W + 1)'(NUM_CTX);
  endproperty
  a_ctx_count :
  assert property (p_ctx_count);

  property p_done_in_use;
    @(posedge clk) disable iff (!unit_rst_n) out_valid |-> ctx_count != '0;
  endproperty
  a_done_in_use :
  assert property (p_done_in_use);

  // The fixed schedule puts every CORDIC and multiplier result in its step
  property p_prompt_step;
    @(posedge clk) disable iff (!unit_rst_n)
      result_prompt |->
        pipe_valid[STEP_PROMPT_OUT] && pipe_ctx[STEP_PROMPT_OUT] == result_ctx;
  endproperty
  a_prompt_step :
  assert property (p_prompt_step);

  property p_slave_step;
    @(posedge clk) disable iff (!unit_rst_n)
      result_slave |->
        pipe_valid[STEP_SLAVE_OUT] && pipe_ctx[STEP_SLAVE_OUT] == result_ctx;
  endproperty
  a_slave_step :
  assert property (p_slave_step);

  property p_early_step;
    @(posedge clk) disable iff (!unit_rst_n)
      result_early |->
        pipe_valid[STEP_EARLY_OUT] && pipe_ctx[STEP_EARLY_OUT] == result_ctx;
  endproperty
  a_early_step :
  assert property (p_early_step);

  property p_late_step;
    @(posedge clk) disable iff (!unit_rst_n)
      result_late |->
        pipe_valid[STEP_LATE_OUT] && pipe_ctx[STEP_LATE_OUT] == result_ctx;
  endproperty
  a_late_step :
  assert property (p_late_step);

  property p_ratio_step;
    @(posedge clk) disable iff (!unit_rst_n)
      result_ratio |->
        pipe_valid[STEP_RATIO_OUT] && pipe_ctx[STEP_RATIO_OUT] == result_ctx;
  endproperty
  a_ratio_step :
  assert property (p_ratio_step);

  property p_every_ratio_arrives;
    @(posedge clk) disable iff (!unit_rst_n) pipe_valid[STEP_RATIO_OUT] |-> result_ratio;
  endproperty
  a_every_ratio_arrives :
  assert property (p_every_ratio_arrives);

  property p_sums_on_step;
    @(posedge clk) disable iff (!unit_rst_n)
      acc_done == pipe_valid[STEP_ACC_DONE] && vel_done == pipe_valid[STEP_VEL_DONE]
      && carr_done == pipe_valid[STEP_CARR_DONE] && rel_done == pipe_valid[STEP_REL_DONE]
      && rel_out_done == pipe_valid[STEP_REL_OUT_DONE] && code_done == pipe_valid[STEP_RATE_SUM]
      && rate_done == pipe_valid[STEP_FINAL] && delta_done == pipe_valid[STEP_CARR_DONE+3];
  endproperty
  a_sums_on_step :
  assert property (p_sums_on_step);

  property p_aid_step;
    @(posedge clk) disable iff (!unit_rst_n)
      pipe_valid[STEP_CODE_SUM] |-> mac_out_valid && mac_out_tag == 4'(WORD_AID);
  endproperty
  a_aid_step :
  assert property (p_aid_step);

  property p_carr_term_step;
    @(posedge clk) disable iff (!unit_rst_n)
      pipe_valid[STEP_ISSUE_PLL_K3 + MAC_LATENCY] |-> mac_out_valid && mac_out_tag == 4'(WORD_PLL_K3);
  endproperty
  a_carr_term_step :
  assert property (p_carr_term_step);

  // Every job leaves in order, and each verdict belongs to a result already taken
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SAMPLE_INDEX_W-1:0] index;
  } order_t;

  order_t order_queue[$];
  logic [SLOT_FLAGS-1:0] slot_in_flight;
  logic [SLOT_FLAGS-1:0] slot_awaiting_verdict;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      order_queue.delete();
      slot_in_flight        <= '0;
      slot_awaiting_verdict <= '0;
    end else begin
      if (pop) begin
        if (order_queue.size() == 0) begin
          $error("bk_loop: result with no job");
        end else begin
          if (order_queue[0].slot != out.slot || order_queue[0].index != out.index) begin
            $error("bk_loop: result out of order (slot %0d, expected slot %0d)", out.slot,
                   order_queue[0].slot);
          end
          void'(order_queue.pop_front());
        end
        slot_awaiting_verdict[out.slot[SLOT_INDEX_W-1:0]] <= 1'b1;
      end
      if (accept) begin
        order_queue.push_back('{slot: job_dump.slot, index: job_dump.index});
        if (slot_in_flight[job_slot]) begin
          $error("bk_loop: job for slot %0d before the verdict on its previous job", job_dump.slot);
        end
        slot_in_flight[job_slot] <= 1'b1;
      end
      if (wb_valid) begin
        if (!slot_awaiting_verdict[verdict_slot] && !(pop && out.slot == wb_slot)) begin
          $error("bk_loop: verdict for slot %0d with no result taken", wb_slot);
        end
        slot_awaiting_verdict[verdict_slot] <= 1'b0;
        slot_in_flight[verdict_slot]        <= 1'b0;
      end
    end
  end
`endif

endmodule
