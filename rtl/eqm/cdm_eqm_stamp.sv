// =============================================================================
// cdm_eqm_stamp.sv : frame index of the equalized stream
// =============================================================================

module cdm_eqm_stamp
  import cdm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_beat,
    input  logic       i_first,
    input  desc_t      i_desc,
    input  frame_ref_t i_frame_ref,
    output desc_t      o_desc
);

  localparam int unsigned SUM_W = SEQ_W + 1;

  // ---------------------------------------------------------------------------
  // Reference of the symbol
  // ---------------------------------------------------------------------------
  // The reference is taken on the first cell, so one symbol never sees two.
  frame_ref_t held_r;
  frame_ref_t reference;

  assign reference = (i_beat && i_first) ? i_frame_ref : held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= '0;
    end else if (i_beat && i_first) begin
      held_r <= i_frame_ref;
    end
  end

  // ---------------------------------------------------------------------------
  // Index modulo 68
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] distance;
  logic [SUM_W-1:0] position;
  // verilator lint_off UNUSEDSIGNAL
  // The index is below 68 after the reduction.
  logic [SUM_W-1:0] reduced;
  // verilator lint_on UNUSEDSIGNAL

  assign distance = i_desc.seq - reference.seq;
  assign position = SUM_W'(reference.idx) + SUM_W'(distance);

  always_comb begin
    if (position >= SUM_W'(4 * SYMBOLS_PER_FRAME)) begin
      reduced = position - SUM_W'(4 * SYMBOLS_PER_FRAME);
    end else if (position >= SUM_W'(3 * SYMBOLS_PER_FRAME)) begin
      reduced = position - SUM_W'(3 * SYMBOLS_PER_FRAME);
    end else if (position >= SUM_W'(2 * SYMBOLS_PER_FRAME)) begin
      reduced = position - SUM_W'(2 * SYMBOLS_PER_FRAME);
    end else if (position >= SUM_W'(SYMBOLS_PER_FRAME)) begin
      reduced = position - SUM_W'(SYMBOLS_PER_FRAME);
    end else begin
      reduced = position;
    end
  end

  always_ff @(posedge i_clk) begin
    o_desc <= i_desc;
    if (reference.valid) begin
      o_desc.sym_idx    <= SYM_IDX_W'(reduced);
      o_desc.frame_sync <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_reference_index;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_frame_ref.valid |-> 32'(i_frame_ref.idx) < SYMBOLS_PER_FRAME;
  endproperty
  a_reference_index :
  assert property (p_reference_index)
  else $error("cdm_eqm_stamp: frame reference index past the frame");
`endif

endmodule
