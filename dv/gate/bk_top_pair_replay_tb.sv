// Pair test replay: recorded bk_top inputs in, u_corr port traffic out to a trace file
module bk_top_pair_replay_tb;
  import bk_pkg::*;

  // The pair test's clocks, so that a stimulus cycle lands on the same fe_clk phase
  localparam realtime CORE_HALF = 1ns;
  localparam realtime FE_HALF = 16ns;
  localparam int unsigned PROGRESS_CYCLES = 10000;
  localparam int unsigned SETTLE_CYCLES = 8;

  logic clk = 1'b0;
  logic fe_clk = 1'b0;

  always #(CORE_HALF) clk = ~clk;
  always #(FE_HALF) fe_clk = ~fe_clk;

  // Inputs, in the order of a stimulus line
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;
  logic fe_valid = 1'b0;
  logic [31:0] fe_data = '0;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_bready = 1'b0;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_rready = 1'b0;
  logic m_axi_awready = 1'b0;
  logic m_axi_wready = 1'b0;
  logic [AXI_ID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;

  // Outputs
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic irq;

  bk_top dut (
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

  // The netlist has no parameters left, so only the RTL is set to the test size
`ifdef BK_REPLAY_RTL
  defparam dut.SLOTS_PER_LANE = 4;
`endif

  int stimulus_file;
  int trace_file;
  longint unsigned start_index;
  int unsigned samples;
  int unsigned tables_cycle;
  int unsigned end_cycle;
  int unsigned line_count;
  int unsigned lines_read;
  int unsigned cycle;
  int unsigned reset_cycles;

  // Files and header
  initial begin
    string stimulus_path;
    string trace_path;

    if (!$value$plusargs(
            "stimulus=%s", stimulus_path
        ) || !$value$plusargs(
            "trace=%s", trace_path
        )) begin
      $fatal(1, "replay: +stimulus=FILE and +trace=FILE are needed");
    end
    stimulus_file = $fopen(stimulus_path, "r");
    trace_file = $fopen(trace_path, "w");
    if (stimulus_file == 0 || trace_file == 0) begin
      $fatal(1, "replay: cannot open %s or %s", stimulus_path, trace_path);
    end
    if ($fscanf(
            stimulus_file,
            "%d %d %d %d %d",
            start_index,
            samples,
            tables_cycle,
            end_cycle,
            line_count
        ) != 5) begin
      $fatal(1, "replay: no header in %s", stimulus_path);
    end
    $display("replay: start %0d, %0d samples, %0d stimulus lines, ends at cycle %0d", start_index,
             samples, line_count, end_cycle);
  end

  // Stimulus
  // A line holds the inputs from the falling clock edge of its cycle on, as the pair test sampled them
  initial begin
    int unsigned next_cycle;
    int fields;

    // The resets fall before the first clock edge, as in the pair test, because an asynchronous reset
    // acts on its falling edge and not on a level held from time zero
    #(CORE_HALF / 4);
    rst_n = 1'b0;
    fe_rst_n = 1'b0;

    lines_read = 0;
    while (lines_read < line_count) begin
      logic [31:0] value[20];

      fields = $fscanf(
          stimulus_file,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          next_cycle,
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10],
          value[11],
          value[12],
          value[13],
          value[14],
          value[15],
          value[16],
          value[17],
          value[18],
          value[19]
      );
      if (fields != 21) begin
        $fatal(1, "replay: stimulus line %0d has %0d fields", lines_read + 1, fields);
      end
      lines_read++;
      if ($realtime > next_cycle * 2 * CORE_HALF) begin
        $fatal(1, "replay: stimulus line %0d for cycle %0d is out of order", lines_read,
               next_cycle);
      end
      #(next_cycle * 2 * CORE_HALF - $realtime);
      rst_n = value[0][0];
      fe_rst_n = value[1][0];
      fe_valid = value[2][0];
      fe_data = value[3];
      s_axil_awaddr = value[4][AXIL_ADDR_W-1:0];
      s_axil_awprot = value[5][2:0];
      s_axil_awvalid = value[6][0];
      s_axil_wdata = value[7][AXIL_DATA_W-1:0];
      s_axil_wstrb = value[8][3:0];
      s_axil_wvalid = value[9][0];
      s_axil_bready = value[10][0];
      s_axil_araddr = value[11][AXIL_ADDR_W-1:0];
      s_axil_arprot = value[12][2:0];
      s_axil_arvalid = value[13][0];
      s_axil_rready = value[14][0];
      m_axi_awready = value[15][0];
      m_axi_wready = value[16][0];
      m_axi_bid = value[17][AXI_ID_W-1:0];
      m_axi_bresp = value[18][1:0];
      m_axi_bvalid = value[19][0];
    end
  end

  // Trace
  // Every record is taken just after the falling edge, once that cycle's stimulus is applied. An unknown
  // handshake bit after reset goes into the trace as a record that the check refuses.
  bk_commit_t written_commit;
  bk_restart_t restarts_taken[$];
  logic start_noticed = 1'b0;

  initial begin
    cycle = 0;
    reset_cycles = 0;
    forever begin
      @(negedge clk);
      #(CORE_HALF / 10);
      cycle++;
      reset_cycles = rst_n === 1'b1 ? reset_cycles + 1 : 0;

      if (reset_cycles > SETTLE_CYCLES) begin
        if ($isunknown(
                {
                  dut.u_corr.frame_start,
                  dut.u_corr.commit_valid,
                  dut.u_corr.commit_ready,
                  dut.u_corr.restart_valid,
                  dut.u_corr.restart_ready,
                  dut.u_corr.update_valid,
                  dut.u_corr.update_ready,
                  dut.u_corr.code_req_valid,
                  dut.u_corr.code_req_ready,
                  dut.u_corr.dump_valid,
                  dut.u_corr.dump_ready,
                  s_axil_awready,
                  s_axil_wready,
                  s_axil_bvalid,
                  s_axil_arready,
                  s_axil_rvalid
                }
            )) begin
          $fdisplay(trace_file, "%0d unknown_handshake", cycle);
        end
      end

      if (dut.u_corr.frame_start === 1'b1) begin
        $fdisplay(trace_file, "%0d frame %h", cycle, dut.u_corr.frame);
      end
      // Commits and restarts wait in u_corr's port entries, so each is recorded from its written
      // notice with the cycle in which it left the entry. A restart notice comes a cycle after the
      // write, and one that follows a commit with start is that commit's.
      if (dut.u_corr.restart_written_valid === 1'b1 && !start_noticed) begin
        $fdisplay(trace_file, "%0d restart %h", cycle - 2, restarts_taken.pop_front());
      end
      start_noticed = 1'b0;
      if (dut.u_corr.commit_written_valid === 1'b1) begin
        written_commit = dut.u_corr.commit_written;
        $fdisplay(trace_file, "%0d commit %h", cycle - 1, written_commit);
        start_noticed = written_commit.start === 1'b1;
      end
      if (dut.u_corr.restart_valid === 1'b1 && dut.u_corr.restart_ready === 1'b1) begin
        restarts_taken.push_back(dut.u_corr.restart);
      end
      if (dut.u_corr.update_valid === 1'b1 && dut.u_corr.update_ready === 1'b1) begin
        $fdisplay(trace_file, "%0d update %h", cycle, dut.u_corr.update);
      end
      if (dut.u_corr.code_req_valid === 1'b1 && dut.u_corr.code_req_ready === 1'b1) begin
        $fdisplay(trace_file, "%0d code %h", cycle, dut.u_corr.code_req);
      end
      if (dut.u_corr.dump_ready !== 1'b1) begin
        $fdisplay(trace_file, "%0d ready_low", cycle);
      end else if (dut.u_corr.dump_valid === 1'b1) begin
        $fdisplay(trace_file, "%0d dump %h", cycle, dut.u_corr.dump);
      end

      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) begin
        $fdisplay(trace_file, "%0d aw", cycle);
      end
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) begin
        $fdisplay(trace_file, "%0d w", cycle);
      end
      if (s_axil_bvalid === 1'b1 && s_axil_bready === 1'b1) begin
        $fdisplay(trace_file, "%0d b %h", cycle, s_axil_bresp);
      end
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1) begin
        $fdisplay(trace_file, "%0d ar", cycle);
      end
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1) begin
        $fdisplay(trace_file, "%0d r %h", cycle, s_axil_rresp);
      end

      if (cycle == tables_cycle) begin
        $fdisplay(trace_file, "%0d tables %h %h", cycle, dut.u_corr.tap_table,
                  dut.u_corr.sec_table);
      end
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("replay: cycle %0d of %0d", cycle, end_cycle);
        $fflush(trace_file);
      end
      if (cycle == end_cycle) begin
        $fdisplay(trace_file, "%0d end", cycle);
        $fclose(trace_file);
        $display("replay: done at cycle %0d", cycle);
        $finish;
      end
    end
  end

endmodule
