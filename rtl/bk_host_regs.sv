// Host register block
//
// The bus engine holds one access at a time and asks the register groups what the held address
// is: global and ingress registers, DMA rings, acquisition staging, slot staging and the tables.
// Each group answers with mapped, read value and refusal in the decode cycle and takes its write in
// the execute cycle. Accesses to other units (commit, job push, code RAM, slot status, results)
// wait in the engine for that unit.
module bk_host_regs
  import bk_pkg::*;
  import bk_host_regs_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type commit_t = bk_commit_t,
    parameter type code_req_t = bk_code_req_t,
    parameter type code_rsp_t = bk_code_rsp_t,
    parameter type event_t = bk_event_t,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type acq_bin_t = bk_acq_bin_t,
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned NUM_RINGS = 3,
    localparam int unsigned RING_INDEX_W = 16,
    localparam int unsigned UNIT_COUNTERS = 12,
    localparam int unsigned NUM_PARTNERS = MAX_SLOTS / 2,
    localparam int unsigned PAIR_W = SLOT_W - 1,
    localparam int unsigned RESULT_BIN_W = 6,
    localparam int unsigned SLOT_STATUS_W = 96,
    localparam int unsigned WINDOW_W = 24,
    localparam int unsigned HIST_ADDR_W = 7,
    localparam int unsigned HIST_COUNT_W = 24,
    localparam int unsigned FE_IRQ_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic                      core_enable,
    output logic [               3:0] dc_shift,
    input  logic                      primed,
    input  logic [SAMPLE_INDEX_W-1:0] sample_index,
    input  logic [              31:0] underflow_count,
    input  logic [              31:0] overflow_count,
    input  logic [              31:0] gap_count,

    output logic                            gap_event_off,
    output logic                            blank_event_off,
    output logic [   NUM_STREAMS-1:0][ 7:0] blank_threshold,
    output logic [   NUM_STREAMS-1:0][ 7:0] blank_hold,
    output logic [      WINDOW_W-1:0]       window_length,
    output logic                            window_restart,
    input  logic [   NUM_STREAMS-1:0][31:0] blank_count,
    input  logic [              31:0]       gap_run_count,
    input  logic [              31:0]       blank_run_count,
    input  logic [              15:0]       window_sequence,
    input  logic                            window_valid,
    input  logic [SAMPLE_INDEX_W-1:0]       window_end,
    input  logic [              31:0]       stuck_status,
    input  logic [              31:0]       stuck_level,
    output logic [   HIST_ADDR_W-1:0]       hist_read_bin,
    input  logic [  HIST_COUNT_W-1:0]       hist_read_data,
    input  logic [FE_IRQ_SOURCES-1:0]       fe_irq,

    input  logic                 event_pushed,
    input  logic                 event_dropped,
    input  logic [NUM_RINGS-1:0] ring_advanced,
    input  logic [NUM_RINGS-1:0] ring_dropped,
    input  logic                 acq_done,
    input  logic                 epoch_taken,
    input  logic                 epoch_skipped,
    output logic                 irq,

    input  logic   event_valid,
    input  event_t event_head,
    output logic   event_pop,

    input logic [UNIT_COUNTERS-1:0][31:0] unit_counters,

    output logic [SAMPLE_INDEX_W-1:0] epoch_next,
    output logic [              31:0] epoch_period,
    output logic                      epoch_enable,
    input  logic [SAMPLE_INDEX_W-1:0] epoch_last,

    output logic    commit_valid,
    input  logic    commit_ready,
    input  logic    commit_written,
    output commit_t commit,

    output logic                     status_req_valid,
    output logic [       SLOT_W-1:0] status_req_slot,
    input  logic                     status_rsp_valid,
    input  logic [SLOT_STATUS_W-1:0] status_rsp,

    output logic      code_req_valid,
    input  logic      code_req_ready,
    output code_req_t code_req,
    input  logic      code_rsp_valid,
    input  code_rsp_t code_rsp,

    output tap_entry_t [NUM_TAP_ENTRIES-1:0] tap_table,
    output sec_entry_t [NUM_SEC_ENTRIES-1:0] sec_table,
    output logic [NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets,
    output logic [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds,
    output logic [31:0] band_ratio,
    output logic [NUM_PARTNERS-1:0] partner_enable,
    output logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair,

    output logic [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] ring_base,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size,
    output logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index,
    output logic [NUM_RINGS-1:0]                   ring_enable,
    output logic [NUM_RINGS-1:0]                   ring_error_clear,
    input  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index,
    input  logic [NUM_RINGS-1:0]                   ring_error,
    input  logic [NUM_RINGS-1:0][            31:0] ring_drop_count,
    output logic [          3:0]                   dma_awcache,
    output logic [          2:0]                   dma_awprot,
    input  logic [          2:0]                   dma_outstanding,

    output logic                        job_valid,
    input  logic                        job_ready,
    output acq_job_t                    job,
    input  logic                        job_queue_full,
    input  logic     [             3:0] job_queue_level,
    input  logic                        acq_busy,
    input  logic                        capture_valid,
    input  logic                        capture_reacq,
    input  logic     [             1:0] capture_stream,
    output logic     [            31:0] reacq_delay,
    output acq_job_t                    reacq_settings,
    output logic                        result_req_valid,
    output logic     [RESULT_BIN_W-1:0] result_req_bin,
    input  logic                        result_rsp_valid,
    input  acq_bin_t                    result_rsp
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane;

  // Held access
  logic op_write;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic word_load;
  logic [WORD_ADDR_W-1:0] next_word_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic strobe_full;
  logic decode_cycle;
  logic write_exec;
  logic refused_exec;
  logic [REASON_W-1:0] reason_q;

  // Decode
  logic in_global;
  logic in_dma;
  logic in_acq;
  logic in_slot;
  logic in_tables;
  logic in_results;
  logic in_code;
  logic [7:0] global_word;
  logic hist_word;
  logic [5:0] dma_word;
  logic [5:0] acq_word;
  logic [8:0] slot_word;
  logic [CODE_ADDR_W-1:0] code_word;

  logic mapped_comb;
  logic [AXIL_DATA_W-1:0] local_read;
  logic refuse_comb;
  remote_e remote_comb;
  logic [REASON_W-1:0] reason_comb;

  // Answers of the register groups
  logic global_mapped;
  logic [AXIL_DATA_W-1:0] global_read;
  logic global_refuse;
  logic dma_mapped;
  logic [AXIL_DATA_W-1:0] dma_read;
  logic dma_refuse;
  logic acq_mapped;
  logic [AXIL_DATA_W-1:0] acq_read;
  logic acq_refuse;
  logic push_word;
  logic push_request;
  logic tables_hit;
  logic [AXIL_DATA_W-1:0] tables_read;
  logic [AXIL_DATA_W-1:0] slot_read;
  logic [REASON_W-1:0] commit_check;

  logic commit_refused;
  logic push_refused;
  bk_slot_cfg_t first_cfg;
  bk_slot_cfg_t second_cfg;
  logic [SAMPLE_INDEX_W-1:0] apply_index;
  logic [SLOT_W-1:0] status_index;
  acq_job_t staged_job;

  // Windows, decoded from the address as the bus engine loads it
  typedef struct packed {
    logic global_regs;
    logic dma;
    logic acq;
    logic slot;
    logic tables;
    logic results;
    logic code;
  } window_t;

  function automatic window_t window_of(input logic [WORD_ADDR_W-1:6] addr);
    window_t hit;
    hit.global_regs = addr[WORD_ADDR_W-1:8] == '0;
    hit.dma = addr[WORD_ADDR_W-1:6] == 12'h004;
    hit.acq = addr[WORD_ADDR_W-1:6] == 12'h005;
    hit.slot = addr[WORD_ADDR_W-1:9] == 9'h001;
    hit.tables = addr[WORD_ADDR_W-1:10] == 8'h01;
    hit.results = addr[WORD_ADDR_W-1:8] == 10'h008;
    hit.code = addr[WORD_ADDR_W-1:13] == 5'b00010;
    return hit;
  endfunction

  window_t window;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      window <= window_of('0);
    end else if (word_load) begin
      window <= window_of(next_word_addr[WORD_ADDR_W-1:6]);
    end
  end

  assign in_global = window.global_regs;
  assign in_dma = window.dma;
  assign in_acq = window.acq;
  assign in_slot = window.slot;
  assign in_tables = window.tables;
  assign in_results = window.results;
  assign in_code = window.code;
  assign global_word = word_addr[7:0];
  assign dma_word = word_addr[5:0];
  assign acq_word = word_addr[5:0];
  assign slot_word = word_addr[8:0];
  assign code_word = word_addr[10:0];

  assign commit_refused = refused_exec && in_slot && slot_word == W_COMMIT;
  assign push_refused = refused_exec && in_acq && push_word;

  // Bus engine
  bk_host_regs_bus #(
      .commit_t  (commit_t),
      .code_req_t(code_req_t),
      .code_rsp_t(code_rsp_t),
      .acq_job_t (acq_job_t),
      .acq_bin_t (acq_bin_t)
  ) u_bus (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .op_write         (op_write),
      .word_addr        (word_addr),
      .word_load        (word_load),
      .next_word_addr   (next_word_addr),
      .write_data       (write_data),
      .strobe_full      (strobe_full),
      .decode_cycle     (decode_cycle),
      .write_exec       (write_exec),
      .refused_exec     (refused_exec),
      .mapped_comb      (mapped_comb),
      .local_read       (local_read),
      .execute_read     (in_global && hist_word),
      .execute_read_data(AXIL_DATA_W'(hist_read_data)),
      .refuse_comb      (refuse_comb),
      .remote_comb      (remote_comb),
      .reason_comb      (reason_comb),
      .reason_q         (reason_q),
      .commit_valid     (commit_valid),
      .commit_ready     (commit_ready),
      .commit_written   (commit_written),
      .commit           (commit),
      .first_cfg        (first_cfg),
      .second_cfg       (second_cfg),
      .apply_index      (apply_index),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .staged_job       (staged_job),
      .code_req_valid   (code_req_valid),
      .code_req_ready   (code_req_ready),
      .code_req         (code_req),
      .code_rsp_valid   (code_rsp_valid),
      .code_rsp         (code_rsp),
      .status_req_valid (status_req_valid),
      .status_req_slot  (status_req_slot),
      .status_rsp_valid (status_rsp_valid),
      .status_rsp       (status_rsp),
      .status_index     (status_index),
      .result_req_valid (result_req_valid),
      .result_req_bin   (result_req_bin),
      .result_rsp_valid (result_rsp_valid),
      .result_rsp       (result_rsp)
  );

  // Global, ingress, interrupt, event, counter and epoch registers
  bk_host_regs_global #(
      .CFG    (CFG),
      .event_t(event_t)
  ) u_global (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .global_word    (global_word),
      .next_word      (next_word_addr[7:0]),
      .word_load      (word_load),
      .op_write       (op_write),
      .write_data     (write_data),
      .decode_read    (decode_cycle && !op_write && in_global),
      .write_en       (write_exec && in_global),
      .mapped         (global_mapped),
      .read_data      (global_read),
      .refuse         (global_refuse),
      .core_enable    (core_enable),
      .dc_shift       (dc_shift),
      .primed         (primed),
      .sample_index   (sample_index),
      .underflow_count(underflow_count),
      .overflow_count (overflow_count),
      .gap_count      (gap_count),
      .gap_event_off  (gap_event_off),
      .blank_event_off(blank_event_off),
      .blank_threshold(blank_threshold),
      .blank_hold     (blank_hold),
      .window_length  (window_length),
      .window_restart (window_restart),
      .blank_count    (blank_count),
      .gap_run_count  (gap_run_count),
      .blank_run_count(blank_run_count),
      .window_sequence(window_sequence),
      .window_valid   (window_valid),
      .window_end     (window_end),
      .stuck_status   (stuck_status),
      .stuck_level    (stuck_level),
      .hist_read_bin  (hist_read_bin),
      .hist_word      (hist_word),
      .fe_irq         (fe_irq),
      .event_pushed   (event_pushed),
      .event_dropped  (event_dropped),
      .ring_advanced  (ring_advanced),
      .ring_dropped   (ring_dropped),
      .ring_error     (ring_error),
      .acq_done       (acq_done),
      .epoch_taken    (epoch_taken),
      .epoch_skipped  (epoch_skipped),
      .commit_taken   (commit_valid && commit_ready),
      .commit_refused (commit_refused),
      .push_taken     (job_valid && job_ready),
      .push_refused   (push_refused),
      .job_queue_full (job_queue_full),
      .acq_busy       (acq_busy),
      .irq            (irq),
      .event_valid    (event_valid),
      .event_head     (event_head),
      .event_pop      (event_pop),
      .unit_counters  (unit_counters),
      .epoch_next     (epoch_next),
      .epoch_period   (epoch_period),
      .epoch_enable   (epoch_enable),
      .epoch_last     (epoch_last)
  );

  // DMA rings
  bk_host_regs_dma u_dma (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .dma_word        (dma_word),
      .op_write        (op_write),
      .write_data      (write_data),
      .write_en        (write_exec && in_dma),
      .mapped          (dma_mapped),
      .read_data       (dma_read),
      .refuse          (dma_refuse),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_read_index (ring_read_index),
      .ring_enable     (ring_enable),
      .ring_error_clear(ring_error_clear),
      .ring_write_index(ring_write_index),
      .ring_error      (ring_error),
      .ring_drop_count (ring_drop_count),
      .dma_awcache     (dma_awcache),
      .dma_awprot      (dma_awprot),
      .dma_outstanding (dma_outstanding)
  );

  // Acquisition job staging
  bk_host_regs_acq #(
      .acq_job_t(acq_job_t)
  ) u_acq (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .acq_word       (acq_word),
      .op_write       (op_write),
      .write_data     (write_data),
      .write_en       (write_exec && in_acq),
      .push_refused   (push_refused),
      .mapped         (acq_mapped),
      .read_data      (acq_read),
      .refuse         (acq_refuse),
      .push_word      (push_word),
      .push_request   (push_request),
      .staged_job     (staged_job),
      .job_queue_full (job_queue_full),
      .job_queue_level(job_queue_level),
      .acq_busy       (acq_busy),
      .capture_valid  (capture_valid),
      .capture_reacq  (capture_reacq),
      .capture_stream (capture_stream),
      .reacq_delay    (reacq_delay),
      .reacq_settings (reacq_settings)
  );

  // Slot staging and commit checks
  bk_host_slot #(
      .CFG(CFG)
  ) u_slot (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .write_en      (write_exec && in_slot),
      .word          (slot_word),
      .write_data    (write_data),
      .read_data     (slot_read),
      .commit_check  (commit_check),
      .commit_refused(commit_refused),
      .refused_reason(reason_q),
      .first_cfg     (first_cfg),
      .second_cfg    (second_cfg),
      .apply_index   (apply_index),
      .status_index  (status_index)
  );

  // Tables
  bk_host_tables #(
      .tap_entry_t(tap_entry_t),
      .sec_entry_t(sec_entry_t)
  ) u_tables (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .write_en      (write_exec && in_tables),
      .word          (word_addr[9:0]),
      .next_word     (next_word_addr[9:0]),
      .word_load     (word_load),
      .write_data    (write_data),
      .read_data     (tables_read),
      .read_hit      (tables_hit),
      .tap_table     (tap_table),
      .sec_table     (sec_table),
      .coef_sets     (coef_sets),
      .thresholds    (thresholds),
      .band_ratio    (band_ratio),
      .partner_enable(partner_enable),
      .partner_pair  (partner_pair)
  );

  // Read words of the groups, taken in the decode cycle
  // Each group's read word is registered on its own and the group is picked in the execute cycle,
  // because the group muxes and the pick together did not fit the decode cycle.
  logic [AXIL_DATA_W-1:0] global_read_q;
  logic [AXIL_DATA_W-1:0] dma_read_q;
  logic [AXIL_DATA_W-1:0] acq_read_q;
  logic [AXIL_DATA_W-1:0] slot_read_q;
  logic [AXIL_DATA_W-1:0] tables_read_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      global_read_q <= '0;
      dma_read_q    <= '0;
      acq_read_q    <= '0;
      slot_read_q   <= '0;
      tables_read_q <= '0;
    end else if (decode_cycle) begin
      global_read_q <= global_read;
      dma_read_q    <= dma_read;
      acq_read_q    <= acq_read;
      slot_read_q   <= slot_read;
      tables_read_q <= tables_read;
    end
  end

  always_comb begin
    local_read = '0;
    if (in_global) begin
      local_read = global_read_q;
    end
    if (in_dma) begin
      local_read = dma_read_q;
    end
    if (in_acq) begin
      local_read = acq_read_q;
    end
    if (in_slot) begin
      local_read = slot_read_q;
    end
    if (in_tables) begin
      local_read = tables_read_q;
    end
  end

  // Answer of the held address
  always_comb begin
    mapped_comb = 1'b0;
    refuse_comb = 1'b0;
    remote_comb = REMOTE_NONE;
    reason_comb = REASON_NONE;

    if (in_global) begin
      mapped_comb = global_mapped;
      refuse_comb = global_refuse;
    end

    if (in_dma) begin
      mapped_comb = dma_mapped;
      refuse_comb = dma_refuse;
    end

    if (in_acq) begin
      mapped_comb = acq_mapped;
      refuse_comb = acq_refuse;
      remote_comb = push_request ? REMOTE_PUSH : REMOTE_NONE;
    end

    if (in_slot) begin
      mapped_comb = 1'b1;
      if (slot_word[8:4] != 5'd0) begin
        case (slot_word)
          W_APPLY_LO, W_APPLY_HI, W_COMMIT_STATUS: ;
          W_COMMIT: begin
            reason_comb = commit_check;
            refuse_comb = op_write && reason_comb != REASON_NONE;
            remote_comb = op_write && reason_comb == REASON_NONE ? REMOTE_COMMIT : REMOTE_NONE;
          end
          W_STATUS_INDEX: begin
            refuse_comb = op_write && write_data[SLOT_W-1:0] >= SLOT_W'(SLOTS);
          end
          W_STATUS_STATE, W_STATUS_CN0, W_STATUS_SLIPS, W_STATUS_LATE: begin
            remote_comb = op_write ? REMOTE_NONE : REMOTE_STATUS;
          end
          default: mapped_comb = 1'b0;
        endcase
      end
    end

    if (in_tables) begin
      mapped_comb = tables_hit;
    end

    if (in_results) begin
      mapped_comb = 1'b1;
      remote_comb = op_write ? REMOTE_NONE : REMOTE_RESULT;
    end

    if (in_code) begin
      mapped_comb = code_word < CODE_ADDR_W'(CODE_WORDS_PER_LANE);
      remote_comb = mapped_comb ? REMOTE_CODE : REMOTE_NONE;
    end

    if (!mapped_comb || (op_write && !strobe_full)) begin
      remote_comb = REMOTE_NONE;
    end
  end

`ifndef SYNTHESIS
  a_one_window :
  assert property (@(posedge clk) disable iff (!unit_rst_n) $onehot0(
      {in_global, in_dma, in_acq, in_slot, in_tables, in_results, in_code}
  ));

  a_window_of_word :
  assert property (@(posedge clk) disable iff (!unit_rst_n) window == window_of(
      word_addr[WORD_ADDR_W-1:6]
  ));

  a_refusal_counted_once :
  assert property (@(posedge clk) disable iff (!unit_rst_n) !(commit_refused && push_refused));
`endif

endmodule
