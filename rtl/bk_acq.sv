// Acquisition search: head, PE chain, token stages and result file
module bk_acq
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter int unsigned NUM_PE = CFG.num_pe,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type acq_bin_t = bk_acq_bin_t,
    parameter type iq_t = bk_iq_t,
    localparam int unsigned RESULT_BIN_W = $clog2(MAX_BINS)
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
    input  logic                           acq_copy_error,
    output bk_code_src_e                   acq_code_src,
    output logic         [TAP_INDEX_W-1:0] acq_code_index,
    output logic         [     CHIP_W-1:0] acq_code_length,
    output logic         [     LFSR_W-1:0] acq_lfsr1_init,
    output logic         [     LFSR_W-1:0] acq_lfsr2_init,
    output logic                           acq_code_advance,
    input  logic                           acq_code_chip,

    output logic     bin_valid,
    output logic     bin_last,
    output acq_bin_t bin_result,

    input  logic                        result_req_valid,
    input  logic     [RESULT_BIN_W-1:0] result_req_bin,
    output logic                        result_rsp_valid,
    output acq_bin_t                    result_rsp
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  // A chain shorter than the build's is laid out alone as a segment of the full one
  localparam bk_cfg_t CHAIN_CFG = '{
      lanes: CFG.lanes,
      slots_per_lane: CFG.slots_per_lane,
      frame_cycles: CFG.frame_cycles,
      num_pe: NUM_PE,
      event_depth: CFG.event_depth,
      job_depth: CFG.job_depth
  };
  localparam int unsigned GROUPS = NUM_PE / GROUP_PES;

  if (NUM_PE % GROUP_PES != 0 || NUM_PE < GROUP_PES) begin : g_bad_size
    $error("bk_acq needs a multiple of %0d PEs, got %0d", GROUP_PES, NUM_PE);
  end

  // The copy error is not reported by the search
  logic unused_copy_error;
  assign unused_copy_error = acq_copy_error;

  // Head
  iq_t chain_sample;
  code_t chain_code;
  logic launch_valid;
  token_t launch_token;
  pass_t launch_pass;
  token_t carry_token;
  logic carry_valid;
  logic [HYP_W-1:0] hyp_start;
  logic [HYP_W-1:0] hyp_count;
  logic cyclic;

  bk_acq_head #(
      .CFG      (CHAIN_CFG),
      .acq_job_t(acq_job_t),
      .iq_t     (iq_t)
  ) u_head (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .search_valid      (search_valid),
      .search_ready      (search_ready),
      .search_job        (search_job),
      .search_coherent   (search_coherent),
      .search_total      (search_total),
      .search_cyclic     (search_cyclic),
      .busy              (busy),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_sample     (replay_sample),
      .acq_copy_start    (acq_copy_start),
      .acq_copy_lane     (acq_copy_lane),
      .acq_copy_code     (acq_copy_code),
      .acq_copy_busy     (acq_copy_busy),
      .acq_code_src      (acq_code_src),
      .acq_code_index    (acq_code_index),
      .acq_code_length   (acq_code_length),
      .acq_lfsr1_init    (acq_lfsr1_init),
      .acq_lfsr2_init    (acq_lfsr2_init),
      .acq_code_advance  (acq_code_advance),
      .acq_code_chip     (acq_code_chip),
      .chain_sample      (chain_sample),
      .chain_code        (chain_code),
      .launch_valid      (launch_valid),
      .launch_token      (launch_token),
      .launch_pass       (launch_pass),
      .carry_token       (carry_token),
      .bin_done          (bin_valid),
      .job_done          (bin_valid && bin_last),
      .hyp_start         (hyp_start),
      .hyp_count         (hyp_count),
      .cyclic            (cyclic)
  );

  // PE chain
  iq_t [NUM_PE:0] sample_link;
  code_t [NUM_PE:0] code_link;
  logic [NUM_PE-1:0][POWER_W-1:0] power;

  assign sample_link[0] = chain_sample;
  assign code_link[0]   = chain_code;

  for (genvar k = 0; k < NUM_PE; k++) begin : g_pe
    bk_acq_pe #(
        .iq_t(iq_t)
    ) u_pe (
        .clk       (clk),
        .rst_n     (unit_rst_n),
        .sample_in (sample_link[k]),
        .code_in   (code_link[k]),
        .sample_out(sample_link[k+1]),
        .code_out  (code_link[k+1]),
        .power     (power[k])
    );
  end

  // The last PE's outputs go nowhere
  logic unused_chain_end;
  assign unused_chain_end = ^{sample_link[NUM_PE], code_link[NUM_PE]};

  // Token stages
  logic   [GROUPS:0] token_valid_link;
  token_t [GROUPS:0] token_link;

  assign token_valid_link[0] = launch_valid;
  assign token_link[0] = launch_token;

  for (genvar g = 0; g < GROUPS; g++) begin : g_token
    bk_acq_token #(
        .PES(GROUP_PES)
    ) u_token (
        .clk            (clk),
        .rst_n          (unit_rst_n),
        .power          (power[g*GROUP_PES+:GROUP_PES]),
        .token_in_valid (token_valid_link[g]),
        .token_in       (token_link[g]),
        .token_out_valid(token_valid_link[g+1]),
        .token_out      (token_link[g+1])
    );
  end

  // Tail and result file
  bk_acq_results #(
      .acq_bin_t(acq_bin_t)
  ) u_results (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .hyp_start       (hyp_start),
      .hyp_count       (hyp_count),
      .cyclic          (cyclic),
      .token_valid     (token_valid_link[GROUPS]),
      .token           (token_link[GROUPS]),
      .pass            (launch_pass),
      .carry_valid     (carry_valid),
      .carry_token     (carry_token),
      .bin_valid       (bin_valid),
      .bin_last        (bin_last),
      .bin_result      (bin_result),
      .result_req_valid(result_req_valid),
      .result_req_bin  (result_req_bin),
      .result_rsp_valid(result_rsp_valid),
      .result_rsp      (result_rsp)
  );

`ifndef SYNTHESIS
  // A carried token reaches the head's copy before a pass in the middle of a bin launches
  property p_carry_ready;
    @(posedge clk) disable iff (!unit_rst_n) launch_valid && !launch_pass.bin_first |-> $past(
        carry_valid, 2
    );
  endproperty
  a_carry_ready :
  assert property (p_carry_ready);

  // The token walks the groups in order, one group at a time
  property p_token_in_order;
    @(posedge clk) disable iff (!unit_rst_n) $onehot0(
        token_valid_link
    );
  endproperty
  a_token_in_order :
  assert property (p_token_in_order);

  property p_search_held;
    @(posedge clk) disable iff (!unit_rst_n) search_valid && !search_ready |=> search_valid && $stable(
        search_job
    );
  endproperty
  a_search_held :
  assert property (p_search_held);
`endif

endmodule
