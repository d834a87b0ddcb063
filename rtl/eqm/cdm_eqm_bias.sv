// =============================================================================
// cdm_eqm_bias.sv : decision bias lookup of a raw MER bin
// =============================================================================

module cdm_eqm_bias
  import cdm_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_enable,
    input  logic                    i_valid,
    input  const_e                  i_constellation,
    input  logic   [BIAS_BIN_W-1:0] i_bin,
    output logic   [    BIAS_W-1:0] o_bias
);

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_enable) begin
      o_bias <= '0;
    end else begin
      case (i_constellation)
        CONST_16QAM: o_bias <= bias_16qam(i_bin);
        CONST_64QAM: o_bias <= bias_64qam(i_bin);
        default:     o_bias <= bias_qpsk(i_bin);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The bin register has no reset, so only bins that come with a result are
  // checked
  property p_bin_range;
    @(posedge i_clk) i_valid |-> i_bin >= BIAS_BIN_W'(BIAS_FIRST_BIN);
  endproperty
  a_bin_range :
  assert property (p_bin_range)
  else $error("cdm_eqm_bias: bin below the table");
`endif

endmodule
