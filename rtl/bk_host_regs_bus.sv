// Host register bus engine
//
// The AXI4-Lite slave takes one write and one read at a time; when both are waiting the write goes
// first. Each access runs through decode, execute and, for resources owned by other units (commit,
// job push, code RAM, slot status, acquisition results), a wait for that unit before the response.
// The decode itself sits with the registers, which return mapped, read value, refusal and remote
// kind for the address held here. They decode the address as it is loaded here, so their selects
// are flops by the decode cycle. A value that another unit registers from the held address (the
// histogram bins of bk_fe) is taken in the execute cycle instead of the decode cycle.
module bk_host_regs_bus
  import bk_pkg::*;
  import bk_host_regs_pkg::*;
#(
    parameter type commit_t = bk_commit_t,
    parameter type code_req_t = bk_code_req_t,
    parameter type code_rsp_t = bk_code_rsp_t,
    parameter type acq_job_t = bk_acq_job_t,
    parameter type acq_bin_t = bk_acq_bin_t,
    localparam int unsigned RESULT_BIN_W = 6,
    localparam int unsigned SLOT_STATUS_W = 96
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic                      op_write,
    output logic    [WORD_ADDR_W-1:0] word_addr,
    output logic                      word_load,
    output logic    [WORD_ADDR_W-1:0] next_word_addr,
    output logic    [AXIL_DATA_W-1:0] write_data,
    output logic                      strobe_full,
    output logic                      decode_cycle,
    output logic                      write_exec,
    output logic                      refused_exec,
    input  logic                      mapped_comb,
    input  logic    [AXIL_DATA_W-1:0] local_read,
    input  logic                      execute_read,
    input  logic    [AXIL_DATA_W-1:0] execute_read_data,
    input  logic                      refuse_comb,
    input  remote_e                   remote_comb,
    input  logic    [   REASON_W-1:0] reason_comb,
    output logic    [   REASON_W-1:0] reason_q,

    output logic                              commit_valid,
    input  logic                              commit_ready,
    input  logic                              commit_written,
    output commit_t                           commit,
    input  bk_slot_cfg_t                      first_cfg,
    input  bk_slot_cfg_t                      second_cfg,
    input  logic         [SAMPLE_INDEX_W-1:0] apply_index,

    output logic     job_valid,
    input  logic     job_ready,
    output acq_job_t job,
    input  acq_job_t staged_job,

    output logic      code_req_valid,
    input  logic      code_req_ready,
    output code_req_t code_req,
    input  logic      code_rsp_valid,
    input  code_rsp_t code_rsp,

    output logic                     status_req_valid,
    output logic [       SLOT_W-1:0] status_req_slot,
    input  logic                     status_rsp_valid,
    input  logic [SLOT_STATUS_W-1:0] status_rsp,
    input  logic [       SLOT_W-1:0] status_index,

    output logic                        result_req_valid,
    output logic     [RESULT_BIN_W-1:0] result_req_bin,
    input  logic                        result_rsp_valid,
    input  acq_bin_t                    result_rsp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_DECODE,
    ACCESS_EXECUTE,
    ACCESS_WAIT,
    ACCESS_RESPOND
  } access_state_e;

  // Channel holding registers
  logic bus_ready;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [WORD_ADDR_W-1:0] aw_addr;
  logic [WORD_ADDR_W-1:0] ar_addr;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [3:0] w_strb;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic write_start;
  logic b_done;
  logic r_done;

  // Access engine
  access_state_e state;
  logic [1:0] resp;
  logic [AXIL_DATA_W-1:0] read_word;
  remote_e remote;
  logic mapped_q;
  logic refuse_q;
  remote_e remote_q;
  logic execute_error;
  logic remote_done;
  logic respond_start;

  // Fields of the held address that the waits and requests use
  logic [8:0] slot_word;
  logic [1:0] code_lane;
  logic [CODE_ADDR_W-1:0] code_word;
  logic [RESULT_BIN_W-1:0] result_bin;
  logic [1:0] result_field;
  slot_status_t status_word;

  assign slot_word = word_addr[8:0];
  assign code_lane = word_addr[12:11];
  assign code_word = word_addr[10:0];
  assign result_bin = word_addr[7:2];
  assign result_field = word_addr[1:0];
  assign status_word = slot_status_t'(status_rsp);

  assign decode_cycle = state == ACCESS_DECODE;
  assign refused_exec = state == ACCESS_EXECUTE && op_write && mapped_q && strobe_full && refuse_q;

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // AXI4-Lite channels
  assign aw_take = s_axil_awvalid && bus_ready && !aw_held;
  assign w_take = s_axil_wvalid && bus_ready && !w_held;
  assign ar_take = s_axil_arvalid && bus_ready && !ar_held;
  assign s_axil_bresp = resp;
  assign s_axil_rresp = resp;
  assign s_axil_rdata = read_word;
  assign b_done = state == ACCESS_RESPOND && op_write && s_axil_bready;
  assign r_done = state == ACCESS_RESPOND && !op_write && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_ready <= 1'b0;
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      ar_held   <= 1'b0;
      aw_addr   <= '0;
      ar_addr   <= '0;
      w_data    <= '0;
      w_strb    <= '0;
    end else begin
      bus_ready <= 1'b1;
      if (aw_take) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end else if (b_done) begin
        aw_held <= 1'b0;
      end
      if (w_take) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end else if (b_done) begin
        w_held <= 1'b0;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_addr <= s_axil_araddr[AXIL_ADDR_W-1:2];
      end else if (r_done) begin
        ar_held <= 1'b0;
      end
    end
  end

  // Channel readies
  // Each ready is a flop that follows its holding register a cycle ahead, so the port sees no gate.
  // The takes above use the same terms from bus_ready and the holding registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      s_axil_awready <= !aw_take && (!aw_held || b_done);
      s_axil_wready  <= !w_take && (!w_held || b_done);
      s_axil_arready <= !ar_take && (!ar_held || r_done);
    end
  end

  // Access sequencing
  assign write_start = aw_held && w_held;
  assign word_load = state == ACCESS_IDLE && (write_start || ar_held);
  assign next_word_addr = write_start ? aw_addr : ar_addr;
  assign write_exec = state == ACCESS_EXECUTE && op_write && mapped_q && strobe_full && !refuse_q;
  assign execute_error = !mapped_q || !strobe_full || (op_write && refuse_q);

  // The correlator takes a commit into its port entry and may hold it there, so the response
  // waits for the write that follows, the only one while this commit is out.
  always_comb begin
    case (remote)
      REMOTE_COMMIT: remote_done = !commit_valid && commit_written;
      REMOTE_PUSH: remote_done = job_ready;
      REMOTE_CODE: remote_done = code_rsp_valid;
      REMOTE_STATUS: remote_done = status_rsp_valid;
      REMOTE_RESULT: remote_done = result_rsp_valid;
      default: remote_done = 1'b1;
    endcase
  end

  assign respond_start = (state == ACCESS_EXECUTE && (execute_error || remote_q == REMOTE_NONE)) ||
      (state == ACCESS_WAIT && remote_done);

  // Response valids
  // Each valid is its own flop, set with the move to the respond state, because the port
  // leaves no time for a state decode behind the register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else if (respond_start) begin
      s_axil_bvalid <= op_write;
      s_axil_rvalid <= !op_write;
    end else if (b_done || r_done) begin
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ACCESS_IDLE;
      op_write    <= 1'b0;
      word_addr   <= '0;
      write_data  <= '0;
      strobe_full <= 1'b0;
      resp        <= RESP_OKAY;
      read_word   <= '0;
      remote      <= REMOTE_NONE;
      mapped_q    <= 1'b0;
      refuse_q    <= 1'b0;
      remote_q    <= REMOTE_NONE;
      reason_q    <= REASON_NONE;
    end else begin
      case (state)
        ACCESS_IDLE: begin
          if (write_start) begin
            state       <= ACCESS_DECODE;
            op_write    <= 1'b1;
            word_addr   <= next_word_addr;
            write_data  <= w_data;
            strobe_full <= &w_strb;
          end else if (ar_held) begin
            state       <= ACCESS_DECODE;
            op_write    <= 1'b0;
            word_addr   <= next_word_addr;
            strobe_full <= 1'b1;
          end
        end

        ACCESS_DECODE: begin
          state    <= ACCESS_EXECUTE;
          mapped_q <= mapped_comb;
          refuse_q <= refuse_comb;
          remote_q <= remote_comb;
          reason_q <= reason_comb;
        end

        ACCESS_EXECUTE: begin
          read_word <= '0;
          if (execute_error) begin
            resp  <= RESP_SLVERR;
            state <= ACCESS_RESPOND;
          end else if (remote_q != REMOTE_NONE) begin
            resp   <= RESP_OKAY;
            remote <= remote_q;
            state  <= ACCESS_WAIT;
          end else begin
            resp      <= RESP_OKAY;
            read_word <= op_write ? '0 : execute_read ? execute_read_data : local_read;
            state     <= ACCESS_RESPOND;
          end
        end

        ACCESS_WAIT: begin
          if (remote_done) begin
            state <= ACCESS_RESPOND;
          end
          case (remote)
            REMOTE_CODE: begin
              if (code_rsp_valid) begin
                read_word <= op_write ? '0 : code_rsp.rdata;
                resp      <= !op_write && code_rsp.parity_error ? RESP_SLVERR : RESP_OKAY;
              end
            end
            REMOTE_STATUS: begin
              if (status_rsp_valid) begin
                read_word <= '0;
                case (slot_word)
                  W_STATUS_STATE: begin
                    read_word[1:0]  <= status_word.role;
                    read_word[6:4]  <= status_word.state;
                    read_word[11:8] <= status_word.generation;
                    read_word[16]   <= status_word.phase_lock;
                    read_word[17]   <= status_word.valid;
                    read_word[18]   <= status_word.bit_sync;
                    read_word[19]   <= status_word.sec_sync;
                    read_word[20]   <= status_word.freq_lock;
                    read_word[24]   <= status_word.config_pending;
                    read_word[25]   <= status_word.restart_pending;
                  end
                  W_STATUS_CN0: read_word[15:0] <= status_word.cn0;
                  W_STATUS_SLIPS: read_word <= status_word.slip_count;
                  default: read_word <= status_word.late_count;
                endcase
              end
            end
            REMOTE_RESULT: begin
              if (result_rsp_valid) begin
                read_word <= '0;
                case (result_field)
                  2'd0: begin
                    read_word[15:0]  <= result_rsp.best_hyp;
                    read_word[22:16] <= result_rsp.bin;
                  end
                  2'd1: read_word <= result_rsp.best_power;
                  2'd2: read_word[15:0] <= result_rsp.second_hyp;
                  default: read_word <= result_rsp.second_power;
                endcase
              end
            end
            default: ;
          endcase
        end

        ACCESS_RESPOND: begin
          if (b_done || r_done) begin
            state  <= ACCESS_IDLE;
            remote <= REMOTE_NONE;
          end
        end

        default: state <= ACCESS_IDLE;
      endcase
    end
  end

  // Requests to other units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid     <= 1'b0;
      commit           <= '0;
      job_valid        <= 1'b0;
      job              <= '0;
      code_req_valid   <= 1'b0;
      code_req         <= '0;
      status_req_valid <= 1'b0;
      status_req_slot  <= '0;
      result_req_valid <= 1'b0;
      result_req_bin   <= '0;
    end else begin
      status_req_valid <= 1'b0;
      result_req_valid <= 1'b0;
      if (commit_valid && commit_ready) begin
        commit_valid <= 1'b0;
      end
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end
      if (code_req_valid && code_req_ready) begin
        code_req_valid <= 1'b0;
      end
      if (state == ACCESS_EXECUTE && mapped_q && strobe_full && !(op_write && refuse_q)) begin
        case (remote_q)
          REMOTE_COMMIT: begin
            commit_valid       <= 1'b1;
            commit.slot        <= write_data[SLOT_W-1:0];
            commit.pair        <= write_data[8];
            commit.start       <= write_data[9];
            commit.apply_index <= apply_index;
            commit.first       <= first_cfg;
            commit.second      <= second_cfg;
          end
          REMOTE_PUSH: begin
            job_valid <= 1'b1;
            job       <= staged_job;
            job.reacq <= 1'b0;
          end
          REMOTE_CODE: begin
            code_req_valid <= 1'b1;
            code_req.write <= op_write;
            code_req.lane  <= code_lane;
            code_req.addr  <= code_word;
            code_req.wdata <= op_write ? write_data : '0;
          end
          REMOTE_STATUS: begin
            status_req_valid <= 1'b1;
            status_req_slot  <= status_index;
          end
          REMOTE_RESULT: begin
            result_req_valid <= 1'b1;
            result_req_bin   <= result_bin;
          end
          REMOTE_NONE: ;
          default: ;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // AXI4-Lite master side: valid held and payload stable until ready
  property p_valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_stable(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  a_awvalid_held :
  assert property (p_valid_held(s_axil_awvalid, s_axil_awready));
  a_wvalid_held :
  assert property (p_valid_held(s_axil_wvalid, s_axil_wready));
  a_arvalid_held :
  assert property (p_valid_held(s_axil_arvalid, s_axil_arready));
  a_awaddr_stable :
  assert property (p_payload_stable(s_axil_awvalid, s_axil_awready, 64'(s_axil_awaddr)));
  a_wdata_stable :
  assert property (p_payload_stable(
      s_axil_wvalid, s_axil_wready, 64'({s_axil_wstrb, s_axil_wdata})
  ));
  a_araddr_stable :
  assert property (p_payload_stable(s_axil_arvalid, s_axil_arready, 64'(s_axil_araddr)));

  // Slave side: responses held and stable until taken
  a_bvalid_held :
  assert property (p_valid_held(s_axil_bvalid, s_axil_bready));
  a_rvalid_held :
  assert property (p_valid_held(s_axil_rvalid, s_axil_rready));
  a_bresp_stable :
  assert property (p_payload_stable(s_axil_bvalid, s_axil_bready, 64'(s_axil_bresp)));
  a_rdata_stable :
  assert property (p_payload_stable(
      s_axil_rvalid, s_axil_rready, 64'({s_axil_rresp, s_axil_rdata})
  ));

  // One outstanding transfer per channel
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held |-> !s_axil_awready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_held |-> !s_axil_arready);
  a_bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_held && w_held);
  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_held);
  a_readies_follow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready == (bus_ready && !aw_held) && s_axil_wready == (bus_ready && !w_held) &&
      s_axil_arready == (bus_ready && !ar_held));
  a_not_both_responses :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid));
  a_bvalid_in_respond :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid == (state == ACCESS_RESPOND && op_write));
  a_rvalid_in_respond :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid == (state == ACCESS_RESPOND && !op_write));
  a_word_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) word_load |=> word_addr == $past(
      next_word_addr
  ));

  // Requests to other units
  a_commit_held :
  assert property (p_valid_held(commit_valid, commit_ready));
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && !commit_ready |=> $stable(
      commit
  ));
  a_commit_written_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) commit_written |->
      state == ACCESS_WAIT && remote == REMOTE_COMMIT && !commit_valid);
  a_job_held :
  assert property (p_valid_held(job_valid, job_ready));
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(job));
  a_code_held :
  assert property (p_valid_held(code_req_valid, code_req_ready));
  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_req_valid && !code_req_ready |=> $stable(
      code_req
  ));
  a_code_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_CODE);
  a_status_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_STATUS);
  a_result_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_rsp_valid |-> state == ACCESS_WAIT && remote == REMOTE_RESULT);
`endif

endmodule
