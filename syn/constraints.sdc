# Banksia-GNSS timing constraints (units: ps)

# Clocks
create_clock -name clk -period 1745.6 [get_ports clk]
create_clock -name fe_clk -period 48876 [get_ports fe_clk]

# Every crossing between the two goes through bk_async_fifo or bk_sync, so no path between them is timed
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks fe_clk]

# Port groups
set core_inputs [get_ports {
  rst_n
  s_axil_awaddr* s_axil_awprot* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid s_axil_bready
  s_axil_araddr* s_axil_arprot* s_axil_arvalid s_axil_rready
  m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid
}]
set core_outputs [get_ports {
  irq
  s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready s_axil_rdata* s_axil_rresp*
  s_axil_rvalid
  m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awlock m_axi_awcache*
  m_axi_awprot* m_axi_awvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready
}]
set fe_inputs [get_ports {fe_rst_n fe_valid fe_data*}]

# Port delays
set_input_delay -clock clk -max 500 $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set_output_delay -clock clk -max 500 $core_outputs
set_output_delay -clock clk -min 50 $core_outputs
set_input_delay -clock fe_clk -max 12000 $fe_inputs
set_input_delay -clock fe_clk -min 1000 $fe_inputs

# The reset ports reach only the reset synchronizers in bk_top, whose first stage is allowed to go
# metastable, so their release is not timed from the port
set_false_path -from [get_ports {rst_n fe_rst_n}]
