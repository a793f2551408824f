// Slot config staging, commit checks and commit status of the host window 0x00800
module bk_host_slot
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    localparam int unsigned WORD_W = 9,
    localparam int unsigned REASON_W = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              write_en,
    input  logic         [        WORD_W-1:0] word,
    input  logic         [   AXIL_DATA_W-1:0] write_data,
    output logic         [   AXIL_DATA_W-1:0] read_data,
    output logic         [      REASON_W-1:0] commit_check,
    input  logic                              commit_refused,
    input  logic         [      REASON_W-1:0] refused_reason,
    output bk_slot_cfg_t                      first_cfg,
    output bk_slot_cfg_t                      second_cfg,
    output logic         [SAMPLE_INDEX_W-1:0] apply_index,
    output logic         [        SLOT_W-1:0] status_index
);

  localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane;
  localparam logic [CODE_RATE_W-1:0] MAX_CODE_RATE = 32'hC000_0000;
  localparam int unsigned MAX_PERIODS = 20;
  localparam int unsigned MAX_SPACING = 16;

  localparam logic [WORD_W-1:0] W_APPLY_LO = 9'h010;
  localparam logic [WORD_W-1:0] W_APPLY_HI = 9'h011;
  localparam logic [WORD_W-1:0] W_COMMIT_STATUS = 9'h013;
  localparam logic [WORD_W-1:0] W_STATUS_INDEX = 9'h020;

  typedef enum logic [REASON_W-1:0] {
    REASON_NONE        = 3'd0,
    REASON_SLOT        = 3'd1,
    REASON_ODD_PAIR    = 3'd2,
    REASON_PAIR_ROLE   = 3'd3,
    REASON_SINGLE_ROLE = 3'd4,
    REASON_RANGE       = 3'd5
  } commit_reason_e;

  logic commit_error;
  commit_reason_e commit_reason;

  // Staged config words
  function automatic logic [31:0] cfg_read(input bk_slot_cfg_t cfg, input logic [2:0] index);
    logic [31:0] data;
    data = '0;
    case (index)
      3'd0: begin
        data[1:0]   = cfg.role;
        data[4]     = cfg.antenna;
        data[5]     = cfg.band;
        data[8]     = cfg.code_src;
        data[15:12] = cfg.code_index;
        data[29:16] = cfg.code_length;
      end
      3'd1: begin
        data[13:0]  = cfg.lfsr1_init;
        data[29:16] = cfg.lfsr2_init;
      end
      3'd2: begin
        data[0]     = cfg.boc;
        data[4]     = cfg.sec_enable;
        data[10:8]  = cfg.sec_index;
        data[20:16] = cfg.periods;
        data[28:24] = cfg.spacing;
      end
      3'd3: begin
        data[2:0] = cfg.pull_in_set;
        data[6:4] = cfg.track_set;
      end
      3'd4: data = $unsigned(cfg.carr_freq);
      3'd5: data = cfg.code_rate;
      3'd6: data = $unsigned(cfg.rel_freq);
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic bk_slot_cfg_t cfg_write(input bk_slot_cfg_t cfg, input logic [2:0] index,
                                             input logic [31:0] data);
    bk_slot_cfg_t next;
    next = cfg;
    case (index)
      3'd0: begin
        next.role        = bk_role_e'(data[1:0]);
        next.antenna     = data[4];
        next.band        = data[5];
        next.code_src    = bk_code_src_e'(data[8]);
        next.code_index  = data[15:12];
        next.code_length = data[29:16];
      end
      3'd1: begin
        next.lfsr1_init = data[13:0];
        next.lfsr2_init = data[29:16];
      end
      3'd2: begin
        next.boc        = data[0];
        next.sec_enable = data[4];
        next.sec_index  = data[10:8];
        next.periods    = data[20:16];
        next.spacing    = data[28:24];
      end
      3'd3: begin
        next.pull_in_set = data[2:0];
        next.track_set   = data[6:4];
      end
      3'd4: next.carr_freq = $signed(data);
      3'd5: next.code_rate = data;
      3'd6: next.rel_freq = $signed(data);
      default: next = cfg;
    endcase
    return next;
  endfunction

  // Commit checks, lowest reason first
  logic [SLOT_W-1:0] commit_slot;
  logic commit_pair;
  logic commit_runs;
  logic commit_pair_roles_bad;
  logic commit_single_role_bad;
  logic commit_range_bad;
  commit_reason_e commit_reason_comb;

  assign commit_slot = write_data[SLOT_W-1:0];
  assign commit_pair = write_data[8];
  assign commit_runs = first_cfg.role == ROLE_SINGLE || first_cfg.role == ROLE_MASTER;
  assign commit_pair_roles_bad = first_cfg.role != ROLE_MASTER || second_cfg.role != ROLE_SLAVE;
  assign commit_single_role_bad = first_cfg.role == ROLE_MASTER || first_cfg.role == ROLE_SLAVE;
  assign commit_range_bad = first_cfg.periods == '0 ||
      first_cfg.periods > PERIODS_W'(MAX_PERIODS) || first_cfg.spacing == '0 ||
      first_cfg.spacing > SPACING_W'(MAX_SPACING) || first_cfg.code_rate > MAX_CODE_RATE ||
      first_cfg.code_length == '0 || (first_cfg.code_src == CODE_SRC_MEMORY &&
      (first_cfg.code_index >= TAP_INDEX_W'(MEM_CODES) ||
       first_cfg.code_length > CHIP_W'(MEM_CODE_CHIPS)));

  always_comb begin
    if ({1'b0, commit_slot} + (SLOT_W + 1)'(commit_pair) >= (SLOT_W + 1)'(SLOTS)) begin
      commit_reason_comb = REASON_SLOT;
    end else if (commit_pair && commit_slot[0]) begin
      commit_reason_comb = REASON_ODD_PAIR;
    end else if (commit_pair && commit_pair_roles_bad) begin
      commit_reason_comb = REASON_PAIR_ROLE;
    end else if (!commit_pair && commit_single_role_bad) begin
      commit_reason_comb = REASON_SINGLE_ROLE;
    end else if (commit_runs && commit_range_bad) begin
      commit_reason_comb = REASON_RANGE;
    end else begin
      commit_reason_comb = REASON_NONE;
    end
  end

  assign commit_check = commit_reason_comb;

  // Read mux
  always_comb begin
    read_data = '0;
    if (word[WORD_W-1:4] == '0) begin
      read_data = cfg_read(word[3] ? second_cfg : first_cfg, word[2:0]);
    end else begin
      case (word)
        W_APPLY_LO: read_data = apply_index[31:0];
        W_APPLY_HI: read_data[15:0] = apply_index[47:32];
        W_COMMIT_STATUS: begin
          read_data[0] = commit_error;
          read_data[10:8] = commit_reason;
        end
        W_STATUS_INDEX: read_data[SLOT_W-1:0] = status_index;
        default: read_data = '0;
      endcase
    end
  end

  // Staging, commit status and status index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cfg     <= '0;
      second_cfg    <= '0;
      apply_index   <= '0;
      commit_error  <= 1'b0;
      commit_reason <= REASON_NONE;
      status_index  <= '0;
    end else begin
      if (write_en) begin
        if (word[8:3] == 6'd0) begin
          first_cfg <= cfg_write(first_cfg, word[2:0], write_data);
        end
        if (word[8:3] == 6'd1) begin
          second_cfg <= cfg_write(second_cfg, word[2:0], write_data);
        end
        case (word)
          W_APPLY_LO: apply_index[31:0] <= write_data;
          W_APPLY_HI: apply_index[47:32] <= write_data[15:0];
          W_STATUS_INDEX: status_index <= write_data[SLOT_W-1:0];
          default: ;
        endcase
      end
      if (commit_refused) begin
        commit_error  <= 1'b1;
        commit_reason <= commit_reason_e'(refused_reason);
      end else if (write_en && word == W_COMMIT_STATUS && write_data[0]) begin
        commit_error <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_refused_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n) commit_refused |-> refused_reason != '0);

  a_status_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) status_index < SLOT_W'(SLOTS));
`endif

endmodule
