// Unit testbench wrapper for bk_fe with the frame split into plain ports

module bk_fe_tb #(
    parameter int unsigned FRAME_CYCLES = 16
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  fe_clk,
    input  logic                                                  fe_rst_n,
    input  logic                                                  fe_valid,
    input  logic [bk_pkg::NUM_STREAMS*$bits(bk_pkg::bk_iq_t)-1:0] fe_data,
    input  logic [                                           3:0] dc_shift,
    output logic                                                  frame_start,
    output logic [                     bk_pkg::FRAME_CYCLE_W-1:0] frame_cycle,
    output logic [                    bk_pkg::SAMPLE_INDEX_W-1:0] frame_index,
    output logic                                                  frame_blank,
    output logic                                                  frame_blanked,
    output logic [bk_pkg::NUM_STREAMS*$bits(bk_pkg::bk_iq_t)-1:0] frame_stream,
    output logic                                                  underflow_pulse,
    output logic                                                  overflow_pulse,
    output logic [                                          31:0] underflow_count,
    output logic [                                          31:0] overflow_count,
    output logic [                                          31:0] gap_count,
    output logic                                                  primed
);

  localparam bk_pkg::bk_cfg_t CFG = FRAME_CYCLES == bk_pkg::BK_CFG_PRODUCT.frame_cycles ?
      bk_pkg::BK_CFG_PRODUCT : bk_pkg::BK_CFG_TEST;

  bk_pkg::bk_frame_t frame;

  bk_fe #(
      .CFG(CFG)
  ) u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .fe_valid       (fe_valid),
      .fe_data        (fe_data),
      .dc_shift       (dc_shift),
      .frame_start    (frame_start),
      .frame_cycle    (frame_cycle),
      .frame          (frame),
      .underflow_pulse(underflow_pulse),
      .overflow_pulse (overflow_pulse),
      .underflow_count(underflow_count),
      .overflow_count (overflow_count),
      .gap_count      (gap_count),
      .primed         (primed)
  );

  assign frame_index   = frame.index;
  assign frame_blank   = frame.blank;
  assign frame_blanked = frame.blanked;
  assign frame_stream  = frame.stream;

`ifndef SYNTHESIS
  initial begin
    if (FRAME_CYCLES != CFG.frame_cycles) begin
      $error("bk_fe_tb: no build has %0d frame cycles", FRAME_CYCLES);
    end
  end
`endif

endmodule
