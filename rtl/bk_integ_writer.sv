// Update writer: checks each loop update's generation against the slot's current one, then offers it
//
// Updates wait in a two-entry queue. The oldest one looks up its slot on the correlator's status
// port when the tail leaves it free, and in the next cycle it is either dropped (another generation)
// or offered until bk_corr takes it.
module bk_integ_writer
  import bk_pkg::*;
#(
    parameter type update_t = bk_update_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    in_valid,
    input  update_t in_update,
    output logic    room,

    output logic              lookup_valid,
    output logic              lookup_next,
    input  logic              lookup_grant,
    output logic [SLOT_W-1:0] lookup_slot,
    input  logic [ GEN_W-1:0] current_generation,

    output logic    update_valid,
    input  logic    update_ready,
    output update_t update,

    output logic [31:0] discard_count
);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_LOOKUP,
    WRITE_CHECK,
    WRITE_OFFER
  } write_e;

  update_t [1:0] queue;
  logic [1:0] level;
  logic pop;
  write_e state;
  logic match;

  assign room = level != 2'd2;
  assign update = queue[0];
  assign lookup_valid = state == WRITE_LOOKUP;
  assign lookup_next = (state == WRITE_IDLE && level != '0) || (lookup_valid && !lookup_grant);
  assign lookup_slot = queue[0].slot;
  assign match = current_generation == queue[0].generation;

  assign pop = (state == WRITE_CHECK && !match) || (update_valid && update_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue <= '0;
      level <= '0;
    end else begin
      case ({
        in_valid, pop
      })
        2'b10: begin
          queue[level[0]] <= in_update;
          level <= level + 2'd1;
        end
        2'b01: begin
          queue[0] <= queue[1];
          level <= level - 2'd1;
        end
        2'b11: begin
          if (level == 2'd1) begin
            queue[0] <= in_update;
          end else begin
            queue[0] <= queue[1];
            queue[1] <= in_update;
          end
        end
        default: ;
      endcase
    end
  end

  // The offer's valid is a register beside the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= (state == WRITE_CHECK && match) || (update_valid && !update_ready);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WRITE_IDLE;
      discard_count <= '0;
    end else begin
      case (state)
        WRITE_IDLE: begin
          if (level != '0) begin
            state <= WRITE_LOOKUP;
          end
        end
        WRITE_LOOKUP: begin
          if (lookup_grant) begin
            state <= WRITE_CHECK;
          end
        end
        WRITE_CHECK: begin
          if (match) begin
            state <= WRITE_OFFER;
          end else begin
            state <= WRITE_IDLE;
            discard_count <= discard_count + 32'd1;
          end
        end
        WRITE_OFFER: begin
          if (update_ready) begin
            state <= WRITE_IDLE;
          end
        end
        default: state <= WRITE_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  property p_lookup_next;
    @(posedge clk) disable iff (!rst_n) lookup_next |=> lookup_valid && lookup_slot == $past(
        lookup_slot
    );
  endproperty
  a_lookup_next :
  assert property (p_lookup_next);

  property p_no_lookup_unless_next;
    @(posedge clk) disable iff (!rst_n) !lookup_next |=> !lookup_valid;
  endproperty
  a_no_lookup_unless_next :
  assert property (p_no_lookup_unless_next);

  property p_offer_state;
    @(posedge clk) disable iff (!rst_n) update_valid == (state == WRITE_OFFER);
  endproperty
  a_offer_state :
  assert property (p_offer_state);

  property p_in_has_room;
    @(posedge clk) disable iff (!rst_n) in_valid |-> room;
  endproperty
  a_in_has_room :
  assert property (p_in_has_room);

  // Only an update of the slot's current generation is offered
  property p_offer_current_generation;
    @(posedge clk) disable iff (!rst_n) state == WRITE_CHECK && match |=> update_valid &&
        update.generation == $past(
        current_generation
    );
  endproperty
  a_offer_current_generation :
  assert property (p_offer_current_generation);

  property p_update_held;
    @(posedge clk) disable iff (!rst_n) update_valid && !update_ready |=> update_valid && $stable(
        update
    );
  endproperty
  a_update_held :
  assert property (p_update_held);
`endif

endmodule
