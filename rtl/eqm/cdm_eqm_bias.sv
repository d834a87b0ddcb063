// =============================================================================
// cdm_eqm_bias.sv : decision bias lookup of a raw MER
// =============================================================================

module cdm_eqm_bias
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_enable,
    input  const_e                     i_constellation,
    input  logic signed [MER_DB_W-1:0] i_raw,
    output logic        [  BIAS_W-1:0] o_bias
);

  // Raw values outside the table take its first or last bin
  localparam logic signed [MER_DB_W-1:0] RAW_LOW = MER_DB_W'(BIAS_FIRST_BIN << BIAS_BIN_DROP);
  localparam logic signed [MER_DB_W-1:0] RAW_HIGH = MER_DB_W'(
      ((BIAS_LAST_BIN + 1) << BIAS_BIN_DROP) - 1
  );

  // ---------------------------------------------------------------------------
  // Bin and lookup
  // ---------------------------------------------------------------------------
  logic [BIAS_BIN_W-1:0] bin;

  always_comb begin
    if (i_raw < RAW_LOW) begin
      bin = BIAS_BIN_W'(BIAS_FIRST_BIN);
    end else if (i_raw > RAW_HIGH) begin
      bin = BIAS_BIN_W'(BIAS_LAST_BIN);
    end else begin
      bin = i_raw[BIAS_BIN_DROP+:BIAS_BIN_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_enable) begin
      o_bias <= '0;
    end else begin
      case (i_constellation)
        CONST_16QAM: o_bias <= bias_16qam(bin);
        CONST_64QAM: o_bias <= bias_64qam(bin);
        default:     o_bias <= bias_qpsk(bin);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_bin_range;
    @(posedge i_clk) !$isunknown(
        i_raw
    ) |-> bin >= BIAS_BIN_W'(BIAS_FIRST_BIN);
  endproperty
  a_bin_range :
  assert property (p_bin_range)
  else $error("cdm_eqm_bias: bin below the table");
`endif

endmodule
