// =============================================================================
// cdm_fe_dc.sv : ADC DC removal
// =============================================================================

module cdm_fe_dc
  import cdm_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_valid,
    input  logic signed [   ADC_W-1:0] i_data,
    input  logic        [         3:0] i_shift,
    output logic                       o_valid,
    output logic signed [SAMPLE_W-1:0] o_data
);

  // Estimate in ADC LSBs with FRAC_W fraction bits, output with OUT_FRAC_W
  localparam int unsigned FRAC_W = 18;
  localparam int unsigned OUT_FRAC_W = 3;
  localparam int unsigned ACC_W = ADC_W + FRAC_W + 1;
  localparam int signed OUT_MAX = 2 ** (ADC_W + OUT_FRAC_W - 1) - 1;
  localparam int unsigned DROP_W = FRAC_W - OUT_FRAC_W;
  localparam int unsigned ROUND_W = ACC_W - DROP_W;
  localparam logic signed [SAMPLE_W-1:0] OUT_LIMIT = SAMPLE_W'(OUT_MAX);

  logic signed [  ACC_W-1:0] estimate_r;
  logic signed [  ACC_W-1:0] diff_r;
  logic                      diff_valid_r;
  logic signed [  ACC_W-1:0] step_r;
  logic                      step_valid_r;
  logic signed [ROUND_W-1:0] rounded_r;
  logic                      rounded_valid_r;

  // ---------------------------------------------------------------------------
  // Difference against the running estimate
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      diff_r       <= '0;
      diff_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= i_valid;
      if (i_valid) begin
        diff_r <= (ACC_W'(i_data) <<< FRAC_W) - estimate_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate step and rounding
  // ---------------------------------------------------------------------------
  // The step is shifted in one stage and added in the next, which still
  // updates the estimate long before the next ADC strobe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r          <= '0;
      step_valid_r    <= 1'b0;
      rounded_r       <= '0;
      rounded_valid_r <= 1'b0;
    end else begin
      step_valid_r    <= diff_valid_r;
      rounded_valid_r <= diff_valid_r;
      if (diff_valid_r) begin
        step_r    <= diff_r >>> i_shift;
        rounded_r <= ROUND_W'((diff_r + ACC_W'(2 ** (DROP_W - 1))) >>> DROP_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      estimate_r <= '0;
    end else if (step_valid_r) begin
      estimate_r <= estimate_r + step_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Output limit
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_data  <= '0;
    end else begin
      o_valid <= rounded_valid_r;
      if (rounded_valid_r) begin
        o_data <= saturate(LIMIT_W'(rounded_r), OUT_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_output_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_data <= OUT_LIMIT && o_data >= -OUT_LIMIT))
  else $error("cdm_fe_dc: output out of range");

  // The estimate must be updated before the next difference reads it
  a_strobe_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |=> !i_valid ##1 !i_valid)
  else $error("cdm_fe_dc: ADC strobes closer than 3 clocks");
`endif

endmodule
