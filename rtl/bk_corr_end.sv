// End of a visit in S6: the pair's and the slot's own commits at a dump, and the flag and config writes
//
// A slave takes its pair's config in the cycle after its master decided it, and its own commit only
// at a dump of the pair, which it learns from the master one stage ahead. A commit whose shadow
// fails its parity check turns the slot OFF instead, and the config leaves with its parity bit.
module bk_corr_end
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter  bk_cfg_t     CFG            = BK_CFG_PRODUCT,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned ADDR_W         = $clog2(SLOTS_PER_LANE),
    localparam int unsigned CONFIG_W       = $bits(bk_slot_cfg_t) + 1
) (
    input  visit_t                         r6,
    input  logic         [REL_PHASE_W-1:0] rel_phase6,
    // Stage registers come whole, and only their dump bits and the master's place are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dump_info_t                     r6_dump,
    input  visit_t                         r7,
    input  dump_info_t                     r7_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    output visit_t                         visit6,
    output end_info_t                      end6,
    output logic                           dump_here6,
    output logic                           end_shadow_bad6,
    output flag_update_t                   flag_update,
    output logic                           config_we,
    output logic         [     ADDR_W-1:0] config_waddr,
    output logic         [   CONFIG_W-1:0] config_wdata
);

  logic r6_from_master;
  logic own_apply6;
  logic pair_apply6;
  bk_slot_cfg_t end_cfg6;
  bk_role_e end_role6;
  logic end_run6;

  assign r6_from_master = r6.offset[0] && r7.valid && r7.offset == r6.offset - 1'b1;
  assign dump_here6 = r6.run_slave ? r6_from_master && r7_dump.dump : r6_dump.dump;

  always_comb begin
    visit6 = r6;
    end6 = '0;
    end_cfg6 = r6.cfg;
    end_role6 = r6.role;
    end_run6 = r6.run;
    end_shadow_bad6 = 1'b0;
    pair_apply6 = r6_from_master && r7.pair_end;
    own_apply6 = r6.own_end && dump_here6;
    visit6.pair_end = 1'b0;

    if (r6.run_slave) begin
      visit6.st.rel_phase = rel_phase6;
    end

    // The pair's config first, then the slot's own
    if (pair_apply6) begin
      if (r6.pair_shadow_bad) begin
        end_shadow_bad6 = 1'b1;
        end_cfg6.role   = ROLE_OFF;
      end else begin
        end_cfg6 = r6.pair_shadow;
      end
    end
    if (own_apply6) begin
      if (r6.own_shadow_bad) begin
        end_shadow_bad6 = 1'b1;
        end_cfg6.role   = ROLE_OFF;
      end else begin
        end_cfg6 = r6.own_shadow;
        visit6.pair_end = r6.pair_pending;
      end
    end

    if (pair_apply6 || own_apply6) begin
      end_role6 = end_cfg6.role;
      end6.rel_freq = end_cfg6.rel_freq;
      unique case (end_cfg6.role)
        ROLE_OFF: begin
          end_run6  = 1'b0;
          end6.zero = 1'b1;
        end
        ROLE_SLAVE: begin
          end_run6 = 1'b0;
          end6.slave_init = r6.role != ROLE_SLAVE;
        end
        default: begin
          if (r6.role == ROLE_OFF || r6.role == ROLE_SLAVE) begin
            end_run6  = 1'b0;
            end6.zero = 1'b1;
          end
        end
      endcase
    end
    if (end_role6 == ROLE_OFF) begin
      end_cfg6 = '0;
    end
  end

  // Flags and active config leave in S6
  assign flag_update.valid = r6.valid;
  assign flag_update.offset = r6.offset;
  assign flag_update.clear_pending = r6.clear_pending || own_apply6;
  assign flag_update.clear_restart = r6.clear_restart;
  assign flag_update.record_update = r6.record_update;
  assign flag_update.role = end_role6;
  assign flag_update.run = end_run6;
  assign flag_update.set_back = r6.set_back;
  assign flag_update.generation = r6.st.generation;

  assign config_we = r6.valid;
  assign config_waddr = ADDR_W'(r6.offset);
  assign config_wdata = {^end_cfg6, end_cfg6};

endmodule
