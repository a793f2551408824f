// Reset from unknown state: bk_top (a netlist) leaves reset with every control output known
module bk_reset_x_tb;
  import bk_pkg::*;

  localparam realtime CORE_HALF = 0.8728ns;
  localparam realtime FE_HALF = 24.438ns;
  localparam int unsigned RESET_CYCLES = 64;
  localparam int unsigned WATCH_CYCLES = 2000;

  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_rst_n = 1'b0;

  always #(CORE_HALF) clk = ~clk;
  always #(FE_HALF) fe_clk = ~fe_clk;

  // Ports
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [7:0] m_axi_awlen;
  logic [7:0] m_axi_wstrb;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awsize;
  logic [2:0] m_axi_awprot;
  logic [1:0] m_axi_awburst;
  logic [1:0] s_axil_bresp;
  logic [1:0] s_axil_rresp;
  logic m_axi_awlock;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic m_axi_awvalid;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic irq;

  bk_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_valid      (1'b0),
      .fe_data       (32'd0),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq)
  );

  // Control outputs
  logic [9:0] control;
  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    irq
  };

  int unsigned unknown_cycles;
  int unsigned checked_cycles;

  initial begin
    unknown_cycles = 0;
    checked_cycles = 0;

    // Both resets are asserted from time zero, with every register and macro word unknown
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    fe_rst_n = 1'b1;

    // The reset synchronizers take a few cycles, after which no control output may be unknown
    repeat (8) @(posedge clk);
    repeat (WATCH_CYCLES) begin
      @(negedge clk);
      checked_cycles++;
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          $display("unknown control output at %0t: %b", $realtime, control);
        end
      end
    end

    $display("reset_x: %0d cycles checked, %0d with an unknown control output", checked_cycles,
             unknown_cycles);
    if (checked_cycles != WATCH_CYCLES || unknown_cycles != 0) begin
      $error("reset_x: FAIL");
    end else begin
      $display("reset_x: PASS");
    end
    $finish;
  end

endmodule
