// =============================================================================
// cdm_eqm_hold.sv : one-beat hold that marks the last cell of a kind
// =============================================================================

module cdm_eqm_hold
  import cdm_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_beat,
    input  logic              i_sym_first,
    input  logic              i_sym_last,
    input  logic              i_kind,
    input  logic  [WIDTH-1:0] i_payload,
    input  desc_t             i_desc,
    output logic              o_valid,
    output logic              o_first,
    output logic              o_last,
    output logic  [WIDTH-1:0] o_payload,
    output desc_t             o_desc
);

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  // A cell of the kind is held until the next cell of the kind (last low) or
  // the end of its symbol (last high). When the symbol's last beat is itself
  // of the kind and a held cell leaves on that beat, the last cell follows
  // one carrier slot later.
  localparam int unsigned TIMER_W = 6;

  logic                held_r;
  logic                held_nxt;
  logic                held_first_r;
  logic  [  WIDTH-1:0] held_payload_r;
  desc_t               held_desc_r;
  logic                seen_r;
  logic  [TIMER_W-1:0] timer_r;
  logic  [TIMER_W-1:0] timer_nxt;
  logic                emit;
  logic                emit_last;
  logic                emit_input;
  logic                load;
  logic                first_new;

  assign first_new = i_sym_first || !seen_r;

  always_comb begin
    emit       = 1'b0;
    emit_last  = 1'b0;
    emit_input = 1'b0;
    load       = 1'b0;
    held_nxt   = held_r;
    timer_nxt  = (timer_r != '0) ? timer_r - 1'b1 : '0;

    // held cell closes its symbol
    if (held_r && (timer_r == TIMER_W'(1) || (i_beat && i_sym_first))) begin
      emit      = 1'b1;
      emit_last = 1'b1;
      held_nxt  = 1'b0;
      timer_nxt = '0;
    end

    if (i_beat && i_kind) begin
      if (held_r && !emit) begin
        emit = 1'b1;
      end
      if (!i_sym_last) begin
        load     = 1'b1;
        held_nxt = 1'b1;
      end else if (emit) begin
        load      = 1'b1;
        held_nxt  = 1'b1;
        timer_nxt = TIMER_W'(CARRIER_SLOT);
      end else begin
        emit       = 1'b1;
        emit_last  = 1'b1;
        emit_input = 1'b1;
      end
    end else if (i_beat && i_sym_last && held_r && !emit) begin
      emit      = 1'b1;
      emit_last = 1'b1;
      held_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r  <= 1'b0;
      seen_r  <= 1'b0;
      timer_r <= '0;
      o_valid <= 1'b0;
    end else begin
      held_r  <= held_nxt;
      timer_r <= timer_nxt;
      o_valid <= emit;
      if (i_beat) begin
        seen_r <= i_kind || (seen_r && !i_sym_first);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_first   <= emit_input ? first_new : held_first_r;
      o_last    <= emit_last;
      o_payload <= emit_input ? i_payload : held_payload_r;
      o_desc    <= emit_input ? i_desc : held_desc_r;
    end
    if (load) begin
      held_first_r   <= first_new;
      held_payload_r <= i_payload;
      held_desc_r    <= i_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_output_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |=> !o_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_output_spacing :
  assert property (p_output_spacing)
  else $error("cdm_eqm_hold: cells closer than one carrier slot");
`endif

endmodule
