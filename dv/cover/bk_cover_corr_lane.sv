// Test plan cover points of a tracking lane: roles, modes, integrations and commits at the dump
module bk_cover_corr_lane
  import bk_pkg::*;
  import bk_corr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input visit_t       r4,
    input visit_t       r6,
    input logic         dump_here6,
    input logic         own_apply6,
    input logic         pair_apply6,
    input entry_write_t entry_write
);

  logic visit;
  logic shadow_write_here;

  assign visit = r4.valid && (r4.run_code || r4.run_slave);
  assign shadow_write_here = r6.valid && 32'(entry_write.shadow_addr) == 32'(r6.offset) / 2 &&
      (r6.offset[0] ? entry_write.shadow_odd_we : entry_write.shadow_even_we);

  // Roles
  c_role_single :
  cover property (@(posedge clk) disable iff (!rst_n) visit && r4.run_code && r4.role == ROLE_SINGLE);

  c_role_master :
  cover property (@(posedge clk) disable iff (!rst_n) visit && r4.run_code && r4.role == ROLE_MASTER);

  c_role_slave :
  cover property (@(posedge clk) disable iff (!rst_n) visit && r4.run_slave);

  // Modes
  c_memory_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit && r4.run_code && r4.cfg.code_src == CODE_SRC_MEMORY);

  c_gold_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit && r4.run_code && r4.cfg.code_src == CODE_SRC_GOLD);

  c_boc :
  cover property (@(posedge clk) disable iff (!rst_n) visit && r4.run_code && r4.cfg.boc);

  c_secondary_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit && r4.run_code && r4.cfg.sec_enable && r4.st.sec_sync);

  // Integrations
  c_periods_1 :
  cover property (@(posedge clk) disable iff (!rst_n) visit && r4.run_code && r4.cfg.periods == 1);

  c_periods_2_to_19 :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit && r4.run_code && r4.cfg.periods > 1 && r4.cfg.periods < 20);

  c_periods_20 :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit && r4.run_code && r4.cfg.periods == 20 && r4.st.full_periods);

  // Commits applied at the dump, and a shadow written in the cycle its slot dumps
  c_commit_at_dump :
  cover property (@(posedge clk) disable iff (!rst_n) r6.valid && own_apply6);

  c_pair_commit_at_dump :
  cover property (@(posedge clk) disable iff (!rst_n) r6.valid && pair_apply6 && dump_here6);

  c_shadow_write_on_dump :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_write_here && dump_here6);

endmodule

bind bk_corr_lane bk_cover_corr_lane u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .r4         (r4),
    .r6         (r6),
    .dump_here6 (dump_here6),
    .own_apply6 (u_end.own_apply6),
    .pair_apply6(u_end.pair_apply6),
    .entry_write(entry_write)
);
