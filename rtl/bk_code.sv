// Code unit: the four lane code RAMs, their port arbitration and the acquisition code source
//
// Each lane reads its RAM in S5 of a visit that needs a new chip, and that read always wins. The host
// and the acquisition copy share the remaining cycles of each RAM and take turns when both wait for
// the same lane. Parity is written with every host write and checked on every read.
module bk_code
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type code_req_t = bk_code_req_t,
    parameter type code_rsp_t = bk_code_rsp_t,
    parameter type tap_entry_t = bk_tap_entry_t,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  tap_entry_t   [NUM_TAP_ENTRIES-1:0]                      tap_table,
    // Lane reads
    input  logic         [          LANES-1:0]                      lane_read,
    input  logic         [          LANES-1:0][    CODE_ADDR_W-1:0] lane_addr,
    output logic         [          LANES-1:0][CODE_WORD_CHIPS-1:0] lane_chips,
    output logic         [          LANES-1:0]                      lane_parity_error,
    // Host access
    input  logic                                                    code_req_valid,
    output logic                                                    code_req_ready,
    input  code_req_t                                               code_req,
    output logic                                                    code_rsp_valid,
    output code_rsp_t                                               code_rsp,
    // Acquisition source
    input  logic                                                    acq_copy_start,
    input  logic         [         LANE_W-1:0]                      acq_copy_lane,
    input  logic         [    TAP_INDEX_W-1:0]                      acq_copy_code,
    output logic                                                    acq_copy_busy,
    output logic                                                    acq_copy_error,
    input  bk_code_src_e                                            acq_code_src,
    input  logic         [    TAP_INDEX_W-1:0]                      acq_code_index,
    input  logic         [         CHIP_W-1:0]                      acq_code_length,
    input  logic         [         LFSR_W-1:0]                      acq_lfsr1_init,
    input  logic         [         LFSR_W-1:0]                      acq_lfsr2_init,
    input  logic                                                    acq_code_restart,
    input  logic                                                    acq_code_advance,
    output logic                                                    acq_code_chip
);

  // Acquisition copy engine
  logic copy_request;
  logic [LANE_W-1:0] copy_lane;
  logic [CODE_ADDR_W-1:0] copy_addr;
  logic copy_grant;
  logic [CODE_WORD_CHIPS-1:0] copy_chips;
  logic copy_parity_error;

  bk_code_acq #(
      .tap_entry_t(tap_entry_t)
  ) u_acq (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_table        (tap_table),
      .copy_start       (acq_copy_start),
      .copy_lane        (acq_copy_lane),
      .copy_code        (acq_copy_code),
      .copy_busy        (acq_copy_busy),
      .copy_error       (acq_copy_error),
      .read_request     (copy_request),
      .read_lane        (copy_lane),
      .read_addr        (copy_addr),
      .read_grant       (copy_grant),
      .read_chips       (copy_chips),
      .read_parity_error(copy_parity_error),
      .code_src         (acq_code_src),
      .code_index       (acq_code_index),
      .code_length      (acq_code_length),
      .lfsr1_init       (acq_lfsr1_init),
      .lfsr2_init       (acq_lfsr2_init),
      .code_restart     (acq_code_restart),
      .code_advance     (acq_code_advance),
      .code_chip        (acq_code_chip)
  );

  // Host port, a held entry and a skid entry
  // The ready is a register that is high while the skid entry will be free, so a request offered
  // while the held one waits for its RAM is taken at once and moves up when the held one is served.
  // Arbitration only ever sees the held entry.
  logic host_take;
  logic host_held;
  logic host_write;
  logic [LANE_W-1:0] host_lane_held;
  logic [CODE_ADDR_W-1:0] host_addr;
  logic [CODE_RAM_W-1:0] host_word;
  logic host_done;
  logic host_free;
  logic skid_valid;
  logic skid_next;
  code_req_t skid_req;

  assign host_take = code_req_valid && code_req_ready;
  assign host_free = !host_held || host_done;
  assign skid_next = skid_valid ? !host_done : host_take && !host_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_req_ready <= 1'b0;
      skid_valid <= 1'b0;
      skid_req <= '0;
      host_held <= 1'b0;
      host_write <= 1'b0;
      host_lane_held <= '0;
      host_addr <= '0;
      host_word <= '0;
    end else begin
      code_req_ready <= !skid_next;
      skid_valid <= skid_next;
      if (code_req_valid && code_req_ready) begin
        if (host_free) begin
          host_held <= 1'b1;
          host_write <= code_req.write;
          host_lane_held <= code_req.lane;
          host_addr <= code_req.addr;
          host_word <= {code_parity(code_req.wdata), code_req.wdata};
        end else begin
          skid_req <= code_req;
        end
      end else if (skid_valid && host_free) begin
        host_held <= 1'b1;
        host_write <= skid_req.write;
        host_lane_held <= skid_req.lane;
        host_addr <= skid_req.addr;
        host_word <= {code_parity(skid_req.wdata), skid_req.wdata};
      end else if (host_done) begin
        host_held <= 1'b0;
      end
    end
  end

  // Port arbitration per lane
  logic host_mapped;
  logic [LANES-1:0] host_wants;
  logic [LANES-1:0] copy_wants;
  logic [LANES-1:0] host_go;
  logic [LANES-1:0] copy_go;
  logic [LANES-1:0] host_served_last;

  assign host_mapped = 32'(host_addr) < CODE_WORDS_PER_LANE;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      host_wants[l] = host_held && host_lane_held == LANE_W'(l);
      copy_wants[l] = copy_request && copy_lane == LANE_W'(l);
      host_go[l] = !lane_read[l] && host_wants[l] && (!copy_wants[l] || !host_served_last[l]);
      copy_go[l] = !lane_read[l] && copy_wants[l] && (!host_wants[l] || host_served_last[l]);
    end
  end

  assign host_done  = |host_go;
  assign copy_grant = |copy_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_served_last <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (host_go[l]) begin
          host_served_last[l] <= 1'b1;
        end else if (copy_go[l]) begin
          host_served_last[l] <= 1'b0;
        end
      end
    end
  end

  // RAMs
  logic [LANES-1:0] ram_en;
  logic [LANES-1:0] ram_we;
  logic [LANES-1:0][CODE_ADDR_W-1:0] ram_addr;
  logic [LANES-1:0][CODE_RAM_W-1:0] ram_rdata;
  logic [LANES-1:0] ram_parity_error;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_comb begin
      ram_en[l] = lane_read[l] || (host_go[l] && host_mapped) || copy_go[l];
      ram_we[l] = host_go[l] && host_mapped && host_write && !lane_read[l];
      if (lane_read[l]) begin
        ram_addr[l] = lane_addr[l];
      end else if (host_go[l]) begin
        ram_addr[l] = host_addr;
      end else begin
        ram_addr[l] = copy_addr;
      end
    end

    bk_ram_1rw #(
        .WIDTH(CODE_RAM_W),
        .DEPTH(CODE_WORDS_PER_LANE)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en[l]),
        .we   (ram_we[l]),
        .addr (ram_addr[l]),
        .wdata(host_word),
        .rdata(ram_rdata[l])
    );

    assign ram_parity_error[l] = code_parity(
        ram_rdata[l][CODE_WORD_CHIPS-1:0]
    ) != ram_rdata[l][CODE_RAM_W-1:CODE_WORD_CHIPS];
    assign lane_chips[l] = ram_rdata[l][CODE_WORD_CHIPS-1:0];

    // The lane's parity flag is registered here and read by the lane in S7, one cycle after the
    // chips, because the parity tree behind the macro read is too late to cross into the lanes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_parity_error[l] <= 1'b0;
      end else begin
        lane_parity_error[l] <= ram_parity_error[l];
      end
    end
  end

  // Copy returns
  logic [LANE_W-1:0] copy_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_lane_q <= '0;
    end else if (copy_grant) begin
      copy_lane_q <= copy_lane;
    end
  end

  assign copy_chips = ram_rdata[copy_lane_q][CODE_WORD_CHIPS-1:0];
  assign copy_parity_error = ram_parity_error[copy_lane_q];

  // Host responses, two cycles after the access
  logic host_taken;
  logic host_read;
  logic [LANE_W-1:0] host_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_taken <= 1'b0;
      host_read <= 1'b0;
      host_lane <= '0;
      code_rsp_valid <= 1'b0;
    end else begin
      host_taken <= host_done;
      host_read <= host_done && !host_write && host_mapped;
      host_lane <= host_lane_held;
      code_rsp_valid <= host_taken;
    end
  end

  // The response word has no reset, because a flop with one is too slow for the port. The register
  // block reads it only while code_rsp_valid is high.
  always_ff @(posedge clk) begin
    if (host_taken) begin
      code_rsp.rdata <= host_read ? ram_rdata[host_lane][CODE_WORD_CHIPS-1:0] : '0;
      code_rsp.parity_error <= host_read && ram_parity_error[host_lane];
    end
  end

`ifndef SYNTHESIS
  property p_lane_has_priority;
    @(posedge clk) disable iff (!rst_n) |(lane_read & (host_go | copy_go)) == 1'b0;
  endproperty
  a_lane_has_priority :
  assert property (p_lane_has_priority);

  property p_one_user_per_ram;
    @(posedge clk) disable iff (!rst_n) (host_go & copy_go) == '0;
  endproperty
  a_one_user_per_ram :
  assert property (p_one_user_per_ram);

  property p_request_stable;
    @(posedge clk) disable iff (!rst_n) code_req_valid && !code_req_ready |=> code_req_valid && $stable(
        code_req
    );
  endproperty
  a_request_stable :
  assume property (p_request_stable);

  // Host entries: nothing dropped or duplicated, in order, and held still while they wait
  int unsigned host_accepted;
  int unsigned host_served;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_accepted <= 0;
      host_served   <= 0;
    end else begin
      host_accepted <= host_accepted + 32'(host_take);
      host_served   <= host_served + 32'(host_done);
    end
  end

  property p_host_entries;
    @(posedge clk) disable iff (!rst_n)
        host_accepted - host_served == 32'(host_held) + 32'(skid_valid);
  endproperty
  a_host_entries :
  assert property (p_host_entries);

  property p_skid_behind_held;
    @(posedge clk) disable iff (!rst_n) skid_valid |-> host_held && !code_req_ready;
  endproperty
  a_skid_behind_held :
  assert property (p_skid_behind_held);

  property p_held_stable;
    @(posedge clk) disable iff (!rst_n) host_held && !host_done |=> host_held && $stable(
        {host_write, host_lane_held, host_addr, host_word}
    );
  endproperty
  a_held_stable :
  assert property (p_held_stable);

  property p_skid_stable;
    @(posedge clk) disable iff (!rst_n) skid_valid && !host_done |=> skid_valid && $stable(
        skid_req
    );
  endproperty
  a_skid_stable :
  assert property (p_skid_stable);

  property p_skid_moves_up;
    @(posedge clk) disable iff (!rst_n)
        skid_valid && host_done |=> host_held && host_write == $past(
        skid_req.write
    ) && host_lane_held == $past(
        skid_req.lane
    ) && host_addr == $past(
        skid_req.addr
    );
  endproperty
  a_skid_moves_up :
  assert property (p_skid_moves_up);

  property p_response_follows;
    @(posedge clk) disable iff (!rst_n) host_done |-> ##2 code_rsp_valid;
  endproperty
  a_response_follows :
  assert property (p_response_follows);
`endif

endmodule
