// Both RAM wrappers side by side, with ports that reach their backdoor
module ram_harness #(
    parameter  int unsigned WIDTH_1RW   = 34,
    parameter  int unsigned DEPTH_1RW   = 1792,
    parameter  int unsigned WIDTH_1R1W  = 168,
    parameter  int unsigned DEPTH_1R1W  = 28,
    localparam int unsigned ADDR_1RW_W  = $clog2(DEPTH_1RW),
    localparam int unsigned ADDR_1R1W_W = $clog2(DEPTH_1R1W)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   en,
    input  logic                   we,
    input  logic [ ADDR_1RW_W-1:0] addr,
    input  logic [  WIDTH_1RW-1:0] wdata,
    output logic [  WIDTH_1RW-1:0] rdata,
    input  logic                   re_2p,
    input  logic [ADDR_1R1W_W-1:0] raddr_2p,
    output logic [ WIDTH_1R1W-1:0] rdata_2p,
    input  logic                   we_2p,
    input  logic [ADDR_1R1W_W-1:0] waddr_2p,
    input  logic [ WIDTH_1R1W-1:0] wdata_2p,
    input  logic                   flip_1rw,
    input  logic                   flip_1r1w,
    input  logic [           31:0] flip_addr,
    input  logic [           31:0] flip_bit
);

  bk_ram_1rw #(
      .WIDTH(WIDTH_1RW),
      .DEPTH(DEPTH_1RW)
  ) u_ram_1rw (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  bk_ram_1r1w #(
      .WIDTH(WIDTH_1R1W),
      .DEPTH(DEPTH_1R1W)
  ) u_ram_1r1w (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re_2p),
      .raddr(raddr_2p),
      .rdata(rdata_2p),
      .we   (we_2p),
      .waddr(waddr_2p),
      .wdata(wdata_2p)
  );

`ifndef BK_RAM_MACROS
  // Flips land on the falling edge, away from the RAMs' own writes
  always @(negedge clk) begin
    if (flip_1rw) u_ram_1rw.flip_bit(flip_addr, flip_bit);
    if (flip_1r1w) u_ram_1r1w.flip_bit(flip_addr, flip_bit);
  end
`endif

endmodule
