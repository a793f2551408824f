// Token stage for one group of PEs
//
// The token arrives in the cycle its first PE's power is final, takes one power every three cycles
// (read, compare, update) and leaves for the next group three cycles after its last read. Once the
// pass has no PEs left, the token moves one group per cycle.
module bk_acq_token
  import bk_acq_pkg::*;
#(
    parameter int unsigned PES = GROUP_PES
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic   [PES-1:0][POWER_W-1:0] power,
    input  logic                          token_in_valid,
    input  token_t                        token_in,
    output logic                          token_out_valid,
    output token_t                        token_out
);

  localparam int unsigned INDEX_W = PES > 1 ? $clog2(PES) : 1;
  localparam logic [HYP_W-1:0] FAR_AFTER = 5;
  localparam logic [HYP_W-1:0] FIRST_FOLD = 4;

  typedef enum logic [1:0] {
    PHASE_READ    = 2'd0,
    PHASE_COMPARE = 2'd1,
    PHASE_UPDATE  = 2'd2
  } phase_e;

  token_t token;
  logic active;
  phase_e phase;
  logic [INDEX_W-1:0] index;
  logic [POWER_W-1:0] result;
  logic new_best;
  logic back_larger;
  logic second_larger;
  logic fold;
  logic far_after;
  logic leave;
  logic update_now;

  // Control
  // update_now is the update phase of an active token, registered so that the token's enables
  // start from one flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active          <= 1'b0;
      phase           <= PHASE_READ;
      index           <= '0;
      token_out_valid <= 1'b0;
      update_now      <= 1'b0;
    end else begin
      token_out_valid <= 1'b0;
      update_now      <= !token_in_valid && active && phase == PHASE_COMPARE;
      if (token_in_valid) begin
        if (token_in.left == '0) begin
          token_out_valid <= 1'b1;
          active          <= 1'b0;
        end else begin
          active <= 1'b1;
          phase  <= PHASE_COMPARE;
          index  <= '0;
        end
      end else if (active) begin
        case (phase)
          PHASE_READ: phase <= PHASE_COMPARE;
          PHASE_COMPARE: phase <= PHASE_UPDATE;
          default: begin
            phase <= PHASE_READ;
            index <= index + 1'b1;
            if (leave) begin
              active          <= 1'b0;
              token_out_valid <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign leave = token.left == HYP_W'(1) || index == INDEX_W'(PES - 1);

  // Read
  always_ff @(posedge clk) begin
    if (token_in_valid) begin
      result <= power[0];
    end else if (active && phase == PHASE_READ) begin
      result <= power[index];
    end
  end

  // Compare
  always_ff @(posedge clk) begin
    if (active && phase == PHASE_COMPARE) begin
      new_best      <= !token.best_valid || result > token.best;
      back_larger   <= !token.back_valid || token.last2 > token.back;
      second_larger <= !token.second_valid || token.last2 > token.second;
      fold          <= token.count >= FIRST_FOLD;
      far_after     <= token.count - token.best_hyp >= FAR_AFTER;
    end
  end

  // Update
  always_ff @(posedge clk) begin
    if (token_in_valid) begin
      token <= token_in;
    end else if (update_now) begin
      if (fold && back_larger) begin
        token.back_valid <= 1'b1;
        token.back       <= token.last2;
        token.back_hyp   <= token.count - HYP_W'(2);
      end
      if (new_best) begin
        token.best_valid   <= 1'b1;
        token.best         <= result;
        token.best_hyp     <= token.count;
        token.second_valid <= token.back_valid;
        token.second       <= token.back;
        token.second_hyp   <= token.back_hyp;
      end else if (fold && far_after && second_larger) begin
        token.second_valid <= 1'b1;
        token.second       <= token.last2;
        token.second_hyp   <= token.count - HYP_W'(2);
      end
      token.last2 <= token.last1;
      token.last1 <= result;
      if (token.count == HYP_W'(0)) begin
        token.first0 <= result;
      end
      if (token.count == HYP_W'(1)) begin
        token.first1 <= result;
      end
      token.count <= token.count + 1'b1;
      token.left  <= token.left - 1'b1;
    end
  end

  assign token_out = token;

`ifndef SYNTHESIS
  property p_update_now;
    @(posedge clk) disable iff (!rst_n) update_now == (active && phase == PHASE_UPDATE);
  endproperty
  a_update_now :
  assert property (p_update_now);

  // One token per group, and a new one only after the last has left
  property p_one_token;
    @(posedge clk) disable iff (!rst_n) token_in_valid |-> !active;
  endproperty
  a_one_token :
  assert property (p_one_token);

  // The best of a bin never decreases
  property p_best_rises;
    @(posedge clk) disable iff (!rst_n)
        active && phase == PHASE_UPDATE && token.best_valid |=> token.best >= $past(
        token.best
    );
  endproperty
  a_best_rises :
  assert property (p_best_rises);

  // PEs are read in order, three cycles apart
  property p_read_order;
    @(posedge clk) disable iff (!rst_n) active && phase == PHASE_READ |-> $past(
        phase, 3
    ) == PHASE_READ || $past(
        token_in_valid, 3
    );
  endproperty
  a_read_order :
  assert property (p_read_order);
`endif

endmodule
