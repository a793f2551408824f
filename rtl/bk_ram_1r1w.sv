// Two-port RAM with one read and one write port: flops up to 4,096 bits, PDK macros above that in synthesis
//
// Read data appears in the cycle after re and holds until the next read. A read and a write of one
// address in the same cycle return the old data.
module bk_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32,
    // Cycles after the owner's reset ends in which the controls may still be unknown. Owners drive
    // them from reset flops or gate them with the reset, and the margin covers an owner whose logic
    // leaves reset a few cycles after rst_n, behind a reset stage or a short pipeline.
    parameter int unsigned SETTLE_CYCLES = 8,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,  // for the checks only
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACRO_VIEW = 1'b1;
`elsif BK_RAM_MACROS
  localparam bit MACRO_VIEW = 1'b1;
`else
  localparam bit MACRO_VIEW = 1'b0;
`endif

  localparam bit USE_MACROS = MACRO_VIEW && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  if (USE_MACROS) begin : g_macros
    bk_ram_1r1w_macros #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macros (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

`ifndef SYNTHESIS
`ifndef BK_RAM_MACROS
  // Backdoor for parity tests
  task automatic flip_bit(input int unsigned addr_index, input int unsigned bit_index);
    if (addr_index >= DEPTH || bit_index >= WIDTH) begin
      $error("flip_bit(%0d, %0d) is outside a %0dx%0d RAM", addr_index, bit_index, DEPTH, WIDTH);
    end else begin
      g_flops.mem[addr_index][bit_index] = ~g_flops.mem[addr_index][bit_index];
    end
  endtask
`endif

  // The checks below start at the first edge with known controls, which is the owner's reset at
  // the latest, and from then on an unknown control fails. A RAM whose controls never become known
  // would not start them, so a_controls_known_after_reset also counts from the end of the reset.
  logic checks_armed;

  initial checks_armed = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown({re, we})) begin
      checks_armed <= 1'b1;
    end
  end

  property p_read_addr_in_range;
    @(posedge clk) checks_armed && re |-> 32'(raddr) < DEPTH;
  endproperty
  a_read_addr_in_range :
  assert property (p_read_addr_in_range);

  property p_write_addr_in_range;
    @(posedge clk) checks_armed && we |-> 32'(waddr) < DEPTH;
  endproperty
  a_write_addr_in_range :
  assert property (p_write_addr_in_range);

  // Controls that must be known, once a check has started
  logic controls_known;

  assign controls_known = !$isunknown(
      {re, we}
  ) && (!re || !$isunknown(
      raddr
  )) && (!we || !$isunknown(
      waddr
  ));

  property p_controls_known;
    @(posedge clk) checks_armed |-> controls_known;
  endproperty
  a_controls_known :
  assert property (p_controls_known);

  // Cycles since the end of the owner's reset, counted only once a reset has been seen, because a
  // bench may run the clock before its first reset
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 2);

  logic                reset_seen;
  logic [SETTLE_W-1:0] cycles_after_reset;

  initial begin
    reset_seen = 1'b0;
    cycles_after_reset = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      cycles_after_reset <= '0;
    end else if (reset_seen && 32'(cycles_after_reset) < SETTLE_CYCLES) begin
      cycles_after_reset <= cycles_after_reset + SETTLE_W'(1);
    end
  end

  property p_controls_known_after_reset;
    @(posedge clk) disable iff (!rst_n)
    reset_seen && 32'(cycles_after_reset) >= SETTLE_CYCLES |-> controls_known;
  endproperty
  a_controls_known_after_reset :
  assert property (p_controls_known_after_reset);
`endif

endmodule
