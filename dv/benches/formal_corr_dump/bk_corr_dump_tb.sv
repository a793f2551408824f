// Four lane dump FIFOs and the arbiter, wired as in bk_corr, with 16-bit dumps
module bk_corr_dump_tb #(
    parameter int unsigned LANES = 4,
    parameter int unsigned DEPTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [LANES-1:0]       push,
    input  logic [LANES-1:0][15:0] push_data,
    output logic [LANES-1:0]       full,
    output logic                   dump_valid,
    input  logic                   dump_ready,
    output logic [     15:0]       dump
);

  typedef logic [15:0] dump_t;

  logic  [LANES-1:0] not_empty;
  logic  [LANES-1:0] pop;
  dump_t [LANES-1:0] pop_data;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bk_corr_dump_fifo #(
        .DEPTH (DEPTH),
        .dump_t(dump_t)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push[l]),
        .push_data(push_data[l]),
        .full     (full[l]),
        .not_empty(not_empty[l]),
        .pop      (pop[l]),
        .pop_data (pop_data[l])
    );
  end

  bk_corr_dump_arb #(
      .LANES (LANES),
      .dump_t(dump_t)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .not_empty (not_empty),
      .pop       (pop),
      .pop_data  (pop_data),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump      (dump)
  );

endmodule
