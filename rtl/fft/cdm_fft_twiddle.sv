// =============================================================================
// cdm_fft_twiddle.sv : twiddle lookup from the eighth-wave table
// =============================================================================

module cdm_fft_twiddle
  import cdm_fft_pkg::*;
(
    input  logic                i_clk,
    input  logic [TW_EXP_W-1:0] i_exponent,
    output tw_t                 o_twiddle
);

  localparam int unsigned OCTANT_SIZE = 1 << (TW_INDEX_W - 1);

  // ---------------------------------------------------------------------------
  // Fold to the first octant
  // ---------------------------------------------------------------------------
  logic [           1:0] quadrant_r;
  logic                  swap_r;
  logic [TW_INDEX_W-1:0] index_r;
  logic [TW_INDEX_W-1:0] residue;

  assign residue = i_exponent[TW_INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    quadrant_r <= i_exponent[TW_EXP_W-1-:2];
    swap_r <= (32'(residue) > OCTANT_SIZE);
    index_r <= (32'(residue) > OCTANT_SIZE) ? TW_INDEX_W'(2 * OCTANT_SIZE - 32'(residue)) : residue;
  end

  // ---------------------------------------------------------------------------
  // Table and quadrant
  // ---------------------------------------------------------------------------
  tw_t table_value;
  tw_t octant_value;
  tw_t twiddle_nxt;
  tw_t twiddle_r;

  cdm_fft_twiddle_rom u_rom (
      .i_index(index_r),
      .o_value(table_value)
  );

  always_comb begin
    octant_value.cos = swap_r ? table_value.sin : table_value.cos;
    octant_value.sin = swap_r ? table_value.cos : table_value.sin;
    unique case (quadrant_r)
      2'd0: twiddle_nxt = octant_value;
      2'd1: twiddle_nxt = '{cos: -octant_value.sin, sin: octant_value.cos};
      2'd2: twiddle_nxt = '{cos: -octant_value.cos, sin: -octant_value.sin};
      default: twiddle_nxt = '{cos: octant_value.sin, sin: -octant_value.cos};
    endcase
  end

  always_ff @(posedge i_clk) begin
    twiddle_r <= twiddle_nxt;
  end

  assign o_twiddle = twiddle_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // checked one clock after a load, since the register has no reset
  property p_index_in_table;
    @(posedge i_clk) !$isunknown(
        i_exponent
    ) |=> (32'(index_r) <= OCTANT_SIZE);
  endproperty
  a_index_in_table :
  assert property (p_index_in_table)
  else $error("cdm_fft_twiddle: table index past the first octant");
`endif

endmodule
