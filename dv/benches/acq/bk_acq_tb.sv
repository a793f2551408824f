// Bench top of bk_acq: a replay source standing in for bk_snap and a code source for bk_corr's
package bk_acq_tb_pkg;
  import bk_pkg::*;

  function automatic bk_cfg_t with_pe(int unsigned count);
    bk_cfg_t cfg;
    cfg = BK_CFG_TEST;
    cfg.num_pe = count;
    return cfg;
  endfunction
endpackage

module bk_acq_tb
  import bk_pkg::*;
  import bk_acq_tb_pkg::*;
#(
    parameter int unsigned NUM_PE = 16,
    localparam bk_cfg_t CFG = with_pe(NUM_PE),
    localparam int unsigned LOG_DEPTH = 1024,
    localparam int unsigned LOG_W = $clog2(LOG_DEPTH),
    localparam int unsigned CAPTURE_SAMPLES = 65536
) (
    input logic clk,
    input logic rst_n,

    input  logic                           search_valid,
    output logic                           search_ready,
    input  logic [$bits(bk_acq_job_t)-1:0] search_job,
    input  logic [                   31:0] search_coherent,
    input  logic [                   31:0] search_total,
    input  logic                           search_cyclic,
    output logic                           busy,

    output logic                           bin_valid,
    output logic                           bin_last,
    output logic [$bits(bk_acq_bin_t)-1:0] bin_result,
    input  logic                           result_req_valid,
    input  logic [                    5:0] result_req_bin,
    output logic                           result_rsp_valid,
    output logic [$bits(bk_acq_bin_t)-1:0] result_rsp,

    input logic [MEM_CODE_CHIPS-1:0] code_table,
    input logic [              15:0] copy_cycles,
    input logic [               7:0] segment_gap,

    output logic                   segment_valid,
    output logic                   segment_ready,
    output logic                   replay_valid,
    output logic                   replay_first,
    output logic [           31:0] cycle,
    output logic [           15:0] pe_count,
    output logic [      LOG_W-1:0] segment_count,
    output logic [      LOG_W-1:0] bin_count,
    output logic                   code_during_copy,
    output logic                   segment_dropped,
    output logic                   copy_seen,
    output logic [     LANE_W-1:0] copy_lane,
    output logic [TAP_INDEX_W-1:0] copy_code,
    output logic                   code_src,
    output logic [TAP_INDEX_W-1:0] code_index,
    output logic [     CHIP_W-1:0] code_length,
    output logic [     LFSR_W-1:0] lfsr1_init,
    output logic [     LFSR_W-1:0] lfsr2_init
);

  bk_acq_job_t job;
  bk_acq_bin_t result;
  bk_acq_bin_t response;
  bk_iq_t replay_sample;

  logic [15:0] segment_start;
  logic [31:0] segment_length;
  logic [31:0] segment_freq;
  logic [15:0] segment_min_cycles;

  logic acq_copy_start;
  logic [LANE_W-1:0] acq_copy_lane;
  logic [TAP_INDEX_W-1:0] acq_copy_code;
  logic acq_copy_busy;
  bk_code_src_e acq_code_src;
  logic [TAP_INDEX_W-1:0] acq_code_index;
  logic [CHIP_W-1:0] acq_code_length;
  logic [LFSR_W-1:0] acq_lfsr1_init;
  logic [LFSR_W-1:0] acq_lfsr2_init;
  logic acq_code_restart;
  logic acq_code_advance;
  logic acq_code_chip;

  assign job = bk_acq_job_t'(search_job);
  assign pe_count = 16'(NUM_PE);
  assign bin_result = result;
  assign result_rsp = response;
  assign code_src = acq_code_src;
  assign code_index = acq_code_index;
  assign code_length = acq_code_length;
  assign lfsr1_init = acq_lfsr1_init;
  assign lfsr2_init = acq_lfsr2_init;

  bk_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_valid      (search_valid),
      .search_ready      (search_ready),
      .search_job        (job),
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
      .acq_copy_error    (1'b0),
      .acq_code_src      (acq_code_src),
      .acq_code_index    (acq_code_index),
      .acq_code_length   (acq_code_length),
      .acq_lfsr1_init    (acq_lfsr1_init),
      .acq_lfsr2_init    (acq_lfsr2_init),
      .acq_code_advance  (acq_code_advance),
      .acq_code_chip     (acq_code_chip),
      .bin_valid         (bin_valid),
      .bin_last          (bin_last),
      .bin_result        (result),
      .result_req_valid  (result_req_valid),
      .result_req_bin    (result_req_bin),
      .result_rsp_valid  (result_rsp_valid),
      .result_rsp        (response)
  );

  // Cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1;
  end

  // Code source
  logic [11:0] chip_number;
  logic [11:0] chip_next;
  logic [15:0] copy_left;

  always_comb begin
    chip_next = chip_number;
    if (acq_code_restart) chip_next = '0;
    else if (acq_code_advance)
      chip_next = {2'b0, chip_number} + 14'd1 >= acq_code_length ? '0 : chip_number + 12'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_number <= '0;
      acq_code_chip <= 1'b0;
      copy_left <= '0;
      acq_copy_busy <= 1'b0;
      code_during_copy <= 1'b0;
      copy_seen <= 1'b0;
      copy_lane <= '0;
      copy_code <= '0;
    end else begin
      chip_number   <= chip_next;
      acq_code_chip <= code_table[chip_next];
      if (acq_copy_start) begin
        copy_left <= copy_cycles;
        acq_copy_busy <= 1'b1;
        copy_seen <= 1'b1;
        copy_lane <= acq_copy_lane;
        copy_code <= acq_copy_code;
      end else if (copy_left > 1) begin
        copy_left <= copy_left - 1;
      end else begin
        copy_left <= '0;
        acq_copy_busy <= 1'b0;
      end
      if (acq_copy_busy && (acq_code_restart || acq_code_advance)) code_during_copy <= 1'b1;
    end
  end

  // Replay source
  logic [ 7:0] capture_mem  [CAPTURE_SAMPLES];

  logic        waiting;
  logic [15:0] wait_start;
  logic [31:0] wait_length;
  logic [31:0] wait_freq;
  logic [15:0] wait_min;
  logic        sending;
  logic [15:0] send_address;
  logic [31:0] send_left;
  logic [31:0] send_freq;
  logic [31:0] send_phase;
  logic [31:0] since_first;
  logic [ 7:0] idle;
  logic        launch;

  assign segment_ready = rst_n && !waiting;
  assign launch = waiting && !sending && since_first + 1 >= 32'(wait_min) && idle >= segment_gap;

  function automatic logic signed [3:0] wiped(
      input logic signed [3:0] a, input logic signed [3:0] b, input logic signed [2:0] c,
      input logic signed [2:0] s, input logic minus);
    logic signed [7:0] sum;
    sum = minus ? 8'(a) * 8'(c) - 8'(b) * 8'(s) : 8'(a) * 8'(c) + 8'(b) * 8'(s);
    sum = sum + 8'sd2;
    return 4'(sum >>> 2);
  endfunction

  logic signed [2:0] cos_table[8];
  logic signed [2:0] sin_table[8];
  assign cos_table = '{3'sd2, 3'sd1, -3'sd1, -3'sd2, -3'sd2, -3'sd1, 3'sd1, 3'sd2};
  assign sin_table = '{3'sd1, 3'sd2, 3'sd2, 3'sd1, -3'sd1, -3'sd2, -3'sd2, -3'sd1};

  logic [31:0] phase_now;
  logic [15:0] address_now;
  logic [7:0] stored;
  logic signed [3:0] raw_i;
  logic signed [3:0] raw_q;
  logic [2:0] step;

  assign phase_now = launch ? 32'd0 : send_phase;
  assign address_now = launch ? wait_start : send_address;
  assign stored = capture_mem[address_now];
  assign raw_i = stored[7:4];
  assign raw_q = stored[3:0];
  assign step = phase_now[31:29];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      wait_start <= '0;
      wait_length <= '0;
      wait_freq <= '0;
      wait_min <= '0;
      sending <= 1'b0;
      send_address <= '0;
      send_left <= '0;
      send_freq <= '0;
      send_phase <= '0;
      since_first <= 32'hFFFF;
      idle <= 8'hFF;
      replay_valid <= 1'b0;
      replay_first <= 1'b0;
      acq_code_restart <= 1'b0;
      replay_sample <= '0;
      segment_count <= '0;
    end else begin
      replay_valid <= 1'b0;
      replay_first <= 1'b0;
      acq_code_restart <= 1'b0;
      since_first <= since_first == 32'hFFFF_FFFF ? since_first : since_first + 1;
      idle <= sending ? 8'd0 : (idle == 8'hFF ? idle : idle + 1);

      if (launch || sending) begin
        replay_valid <= 1'b1;
        replay_first <= launch;
        acq_code_restart <= launch;
        replay_sample.i <= wiped(raw_i, raw_q, cos_table[step], sin_table[step], 1'b0);
        replay_sample.q <= wiped(raw_q, raw_i, cos_table[step], sin_table[step], 1'b1);
      end

      if (launch) begin
        sending <= wait_length > 1;
        send_address <= wait_start + 16'd1;
        send_left <= wait_length - 1;
        send_freq <= wait_freq;
        send_phase <= wait_freq;
        since_first <= '0;
        waiting <= 1'b0;
      end else if (sending) begin
        send_address <= send_address + 16'd1;
        send_left <= send_left - 1;
        send_phase <= send_phase + send_freq;
        if (send_left == 1) sending <= 1'b0;
      end

      if (segment_valid && segment_ready) begin
        waiting <= 1'b1;
        wait_start <= segment_start;
        wait_length <= segment_length;
        wait_freq <= segment_freq;
        wait_min <= segment_min_cycles;
        segment_count <= segment_count + 1;
      end
    end
  end

  // A segment request must hold with its fields until it is taken
  logic held_valid;
  logic [95:0] held_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_fields <= '0;
      segment_dropped <= 1'b0;
    end else begin
      held_valid  <= segment_valid && !segment_ready;
      held_fields <= {segment_start, segment_length, segment_freq, segment_min_cycles};
      if (held_valid && (!segment_valid
          || held_fields != {segment_start, segment_length, segment_freq, segment_min_cycles}))
        segment_dropped <= 1'b1;
    end
  end

  // Logs read by the test after each search
  logic [15:0] log_segment_start[LOG_DEPTH];
  logic [31:0] log_segment_length[LOG_DEPTH];
  logic [31:0] log_segment_freq[LOG_DEPTH];
  logic [15:0] log_segment_min[LOG_DEPTH];
  logic [31:0] log_first_cycle[LOG_DEPTH];
  logic [31:0] log_last_cycle[LOG_DEPTH];
  logic [31:0] log_taken_cycle[LOG_DEPTH];
  logic [$bits(bk_acq_bin_t)-1:0] log_bin[LOG_DEPTH];
  logic log_bin_last[LOG_DEPTH];
  logic [31:0] log_bin_cycle[LOG_DEPTH];
  logic [LOG_W-1:0] sent_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_count  <= '0;
      sent_count <= '0;
    end else begin
      if (segment_valid && segment_ready) begin
        log_segment_start[segment_count] <= segment_start;
        log_segment_length[segment_count] <= segment_length;
        log_segment_freq[segment_count] <= segment_freq;
        log_segment_min[segment_count] <= segment_min_cycles;
        log_taken_cycle[segment_count] <= cycle;
      end
      if (launch) log_first_cycle[sent_count] <= cycle + 1;
      if ((launch && wait_length == 1) || (!launch && sending && send_left == 1)) begin
        log_last_cycle[sent_count] <= cycle + 1;
        sent_count <= sent_count + 1;
      end
      if (bin_valid) begin
        log_bin[bin_count] <= result;
        log_bin_last[bin_count] <= bin_last;
        log_bin_cycle[bin_count] <= cycle;
        bin_count <= bin_count + 1;
      end
    end
  end

endmodule
