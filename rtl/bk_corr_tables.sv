// Per-slot tables of one lane: state, active config, the shadow copies, update and restart entries
module bk_corr_tables
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter  bk_cfg_t     CFG            = BK_CFG_PRODUCT,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned ADDR_W         = $clog2(SLOTS_PER_LANE),
    localparam int unsigned PAIR_ADDR_W    = SLOTS_PER_LANE > 2 ? $clog2(SLOTS_PER_LANE / 2) : 1,
    localparam int unsigned STATE_W        = $bits(slot_state_t) + 1,
    localparam int unsigned CONFIG_W       = $bits(bk_slot_cfg_t) + 1,
    localparam int unsigned UPDATE_W       = $bits(update_entry_t) + 1,
    localparam int unsigned RESTART_W      = $bits(restart_entry_t) + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         read,
    input  logic         [   SLOT_W-1:0] read_offset,
    input  entry_write_t                 entry_write,
    input  logic                         state_we,
    input  logic         [   ADDR_W-1:0] state_waddr,
    input  logic         [  STATE_W-1:0] state_wdata,
    input  logic                         config_we,
    input  logic         [   ADDR_W-1:0] config_waddr,
    input  logic         [ CONFIG_W-1:0] config_wdata,
    output logic         [  STATE_W-1:0] state_rdata,
    output logic         [ CONFIG_W-1:0] config_rdata,
    output logic         [ CONFIG_W-1:0] shadow_even_rdata,
    output logic         [ CONFIG_W-1:0] shadow_odd_rdata,
    output logic         [ CONFIG_W-1:0] shadow_pair_rdata,
    output logic         [ UPDATE_W-1:0] update_rdata,
    output logic         [RESTART_W-1:0] restart_rdata
);

  logic [ADDR_W-1:0] addr;

  assign addr = ADDR_W'(read_offset);

  bk_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(SLOTS_PER_LANE)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read),
      .raddr(addr),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  bk_ram_1r1w #(
      .WIDTH(CONFIG_W),
      .DEPTH(SLOTS_PER_LANE)
  ) u_config (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read),
      .raddr(addr),
      .rdata(config_rdata),
      .we   (config_we),
      .waddr(config_waddr),
      .wdata(config_wdata)
  );

  // Shadow copies: each slot's own commit, and the second config of a pair commit. The pair copy is
  // read for the master, which applies it, and again for the slave, whose parity reload takes it.
  logic [PAIR_ADDR_W-1:0] pair_addr;
  logic [PAIR_ADDR_W-1:0] shadow_waddr;
  logic [CONFIG_W-1:0] own_shadow_wdata;
  logic [CONFIG_W-1:0] pair_shadow_wdata;

  assign pair_addr = PAIR_ADDR_W'(read_offset >> 1);
  assign shadow_waddr = PAIR_ADDR_W'(entry_write.shadow_addr);
  assign own_shadow_wdata = {^entry_write.own_shadow, entry_write.own_shadow};
  assign pair_shadow_wdata = {^entry_write.pair_shadow, entry_write.pair_shadow};

  bk_ram_1r1w #(
      .WIDTH(CONFIG_W),
      .DEPTH(SLOTS_PER_LANE / 2)
  ) u_shadow_even (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read && !read_offset[0]),
      .raddr(pair_addr),
      .rdata(shadow_even_rdata),
      .we   (entry_write.shadow_even_we),
      .waddr(shadow_waddr),
      .wdata(own_shadow_wdata)
  );

  bk_ram_1r1w #(
      .WIDTH(CONFIG_W),
      .DEPTH(SLOTS_PER_LANE / 2)
  ) u_shadow_odd (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read && read_offset[0]),
      .raddr(pair_addr),
      .rdata(shadow_odd_rdata),
      .we   (entry_write.shadow_odd_we),
      .waddr(shadow_waddr),
      .wdata(own_shadow_wdata)
  );

  bk_ram_1r1w #(
      .WIDTH(CONFIG_W),
      .DEPTH(SLOTS_PER_LANE / 2)
  ) u_shadow_pair (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read),
      .raddr(pair_addr),
      .rdata(shadow_pair_rdata),
      .we   (entry_write.pair_shadow_we),
      .waddr(shadow_waddr),
      .wdata(pair_shadow_wdata)
  );

  bk_ram_1r1w #(
      .WIDTH(UPDATE_W),
      .DEPTH(SLOTS_PER_LANE)
  ) u_update (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read),
      .raddr(addr),
      .rdata(update_rdata),
      .we   (entry_write.update_we),
      .waddr(ADDR_W'(entry_write.update_offset)),
      .wdata({^entry_write.update, entry_write.update})
  );

  bk_ram_1r1w #(
      .WIDTH(RESTART_W),
      .DEPTH(SLOTS_PER_LANE)
  ) u_restart (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read),
      .raddr(addr),
      .rdata(restart_rdata),
      .we   (entry_write.restart_we),
      .waddr(ADDR_W'(entry_write.restart_offset)),
      .wdata({entry_write.restart_parity, entry_write.restart})
  );

`ifndef SYNTHESIS
  // A commit writes the own copy of one slot only, and a pair's second config goes beside its
  // master's first
  property p_one_own_copy;
    @(posedge clk) disable iff (!rst_n) !(entry_write.shadow_even_we && entry_write.shadow_odd_we);
  endproperty
  a_one_own_copy :
  assert property (p_one_own_copy);

  property p_restart_parity;
    @(posedge clk) disable iff (!rst_n) entry_write.restart_we |->
        entry_write.restart_parity == ^entry_write.restart;
  endproperty
  a_restart_parity :
  assert property (p_restart_parity);

  property p_pair_beside_master;
    @(posedge clk) disable iff (!rst_n) entry_write.pair_shadow_we |-> entry_write.shadow_even_we;
  endproperty
  a_pair_beside_master :
  assert property (p_pair_beside_master);
`endif

endmodule
