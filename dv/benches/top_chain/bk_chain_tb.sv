// Chain harness: bk_top with the stream player and a log of the correlator's chain ports
module bk_chain_tb #(
    parameter int unsigned SLOTS_PER_LANE = 4,
    parameter string LOG_FILE = "chain.log"
) (
    input  logic        clk,
    input  logic        fe_clk,
    input  logic        rst_n,
    input  logic        fe_rst_n,
    input  logic        player_start,
    input  logic        log_flush,
    output logic        player_busy,
    output logic [31:0] player_lines,
    output logic [63:0] cycle,
    output logic [47:0] frame_index,

    input  logic [19:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [19:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic [ 3:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 3:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,

    output logic irq,

    // Handoff decision and commits taken, for tests that place commits around the decision
    output logic restart_hold,
    output logic commit_taken
);

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus and design
  logic        fe_valid;
  logic [31:0] fe_data;

  bk_player player (
      .fe_clk    (fe_clk),
      .start     (player_start),
      .fe_valid  (fe_valid),
      .fe_data   (fe_data),
      .busy      (player_busy),
      .line_count(player_lines)
  );

  bk_top #(
      .SLOTS_PER_LANE(SLOTS_PER_LANE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_valid      (fe_valid),
      .fe_data       (fe_data),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq)
  );

  assign restart_hold = dut.u_corr.restart_hold;
  assign commit_taken = dut.u_corr.commit_valid && dut.u_corr.commit_ready;

  // Correlator ports of the chain
  bk_pkg::bk_frame_t   corr_frame;
  bk_pkg::bk_dump_t    corr_dump;
  bk_pkg::bk_update_t  corr_update;
  bk_pkg::bk_restart_t corr_restart;
  bk_pkg::bk_commit_t  corr_commit;

  assign corr_frame = dut.u_corr.frame;
  assign corr_dump = dut.u_corr.dump;
  assign corr_update = dut.u_corr.update;
  assign corr_restart = dut.u_corr.u_config.handoff_q;
  assign corr_commit = dut.u_corr.u_config.commit_q;
  assign frame_index = corr_frame.index;

  // Log
  // One line per frame (S) and per transfer: F frame discontinuity, C commit, R restart, D dump,
  // U update. Commits and restarts wait in the correlator's port entries, so they are logged when
  // written, with the cycle before the write, in which they left the entry.
  int log_handle;
  logic frame_seen;
  logic [47:0] last_index;

  initial begin
    log_handle = $fopen(LOG_FILE, "w");
    if (log_handle == 0) $fatal(1, "bk_chain_tb: cannot open %s", LOG_FILE);
  end

  always @(posedge log_flush) $fflush(log_handle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seen <= 1'b0;
      last_index <= '0;
    end else if (dut.u_corr.frame_start) begin
      frame_seen <= 1'b1;
      last_index <= corr_frame.index;
      if (!frame_seen || corr_frame.index != last_index + 48'd1) begin
        $fwrite(log_handle, "F %0d %0d\n", cycle, corr_frame.index);
      end
      $fwrite(log_handle, "S %0d %0d %h\n", corr_frame.index,
              corr_frame.blank || corr_frame.blanked, corr_frame.stream);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_corr.u_config.commit_write) begin
        $fwrite(log_handle, "C %0d %0d %0d %0d %0d\n", cycle - 1, corr_commit.slot,
                corr_commit.pair, corr_commit.start, corr_commit.apply_index);
      end
      if (dut.u_corr.u_config.handoff_write) begin
        $fwrite(log_handle, "R %0d %0d %0d %0d %0d\n", cycle - 1, corr_restart.slot,
                corr_restart.apply_index, corr_restart.carr_freq, corr_restart.code_rate);
      end
      if (dut.u_corr.dump_valid && dut.u_corr.dump_ready) begin
        $fwrite(
            log_handle,
            "D %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            cycle, corr_dump.slot, corr_dump.role, corr_dump.generation, corr_dump.restarted,
            corr_dump.slave_restarted, corr_dump.index, corr_dump.periods, corr_dump.samples,
            corr_dump.degraded, corr_dump.early_i, corr_dump.early_q, corr_dump.prompt_i,
            corr_dump.prompt_q, corr_dump.late_i, corr_dump.late_q, corr_dump.slave_i,
            corr_dump.slave_q, corr_dump.carr_freq, corr_dump.code_rate, corr_dump.rel_freq,
            corr_dump.sec_count, corr_dump.sec_sync, corr_dump.full_periods);
      end
      if (dut.u_corr.update_valid && dut.u_corr.update_ready) begin
        $fwrite(log_handle, "U %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                corr_frame.index, corr_update.slot, corr_update.generation,
                corr_update.apply_index, corr_update.carr_freq, corr_update.code_rate,
                corr_update.rel_freq, corr_update.rel_phase_step, corr_update.epoch_adjust,
                corr_update.sec_adjust, corr_update.sec_sync, corr_update.full_periods);
      end
    end
  end

  final $fclose(log_handle);

endmodule
