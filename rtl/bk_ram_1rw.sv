// One-port RAM: flops up to 4,096 bits, PDK macros above that in synthesis
//
// Read data appears in the cycle after en && !we and holds until the next access. After a write it is
// undefined, because the macros do not promise to hold it, so the model returns X there.
module bk_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    // Cycles after the owner's reset ends in which the controls may still be unknown. Owners drive
    // them from reset flops or gate them with the reset, and the margin covers an owner whose logic
    // leaves reset a few cycles after rst_n, behind a reset stage or a short pipeline.
    parameter int unsigned SETTLE_CYCLES = 8,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,  // for the checks only
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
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
    bk_ram_1rw_macros #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macros (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
`ifdef SYNTHESIS
        if (!we) begin
          rdata <= mem[addr];
        end
`else
        rdata <= we ? 'x : mem[addr];
`endif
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
    if (!$isunknown(en)) begin
      checks_armed <= 1'b1;
    end
  end

  property p_addr_in_range;
    @(posedge clk) checks_armed && en |-> 32'(addr) < DEPTH;
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);

  // Controls that must be known, once a check has started
  logic controls_known;

  assign controls_known = !$isunknown(en) && (!en || !$isunknown({we, addr}));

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
