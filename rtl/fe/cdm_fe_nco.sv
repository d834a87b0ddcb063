// =============================================================================
// cdm_fe_nco.sv : baseband NCO frequency shifter
// =============================================================================

module cdm_fe_nco
  import cdm_pkg::*;
  import cdm_fe_coef_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  cplx_t                        i_data,
    input  mode_e                        i_mode,
    input  logic signed [NCO_WORD_W-1:0] i_word,
    input  logic                         i_update,
    output logic                         o_valid,
    output cplx_t                        o_data
);

  localparam int unsigned PHASE_W = 32;
  localparam int unsigned INDEX_W = $clog2(4 * NCO_QUARTER);
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  // 2*pi in 2^-12, so the offset below reads in radians times 2^23
  localparam logic signed [SAMPLE_W-1:0] TWO_PI = 16'sd25736;
  localparam int unsigned RADIAN_SHIFT = 15;
  localparam int unsigned SLOPE_SHIFT = 23;
  localparam int unsigned OUT_SHIFT = 15;
  localparam int signed OUT_MAX = 2 ** (SAMPLE_W - 1) - 1;

  nco_step_e                   step_r;
  logic        [  PHASE_W-1:0] increment_r;
  logic        [  PHASE_W-1:0] phase_r;
  cplx_t                       sample_r;
  logic        [  INDEX_W-1:0] index_r;
  logic        [  INDEX_W-3:0] sine_offset_r;
  logic        [  INDEX_W-3:0] cosine_offset_r;
  logic                        sine_peak_r;
  logic                        cosine_peak_r;
  logic                        sine_negative_r;
  logic                        cosine_negative_r;
  sample_t                     sine_table_r;
  sample_t                     cosine_table_r;
  logic signed [ SAMPLE_W-1:0] base_sine_r;
  logic signed [ SAMPLE_W-1:0] base_cosine_r;
  logic signed [ SAMPLE_W-1:0] correction_r;
  logic signed [   SAMPLE_W:0] sine_sum_r;
  logic signed [   SAMPLE_W:0] cosine_sum_r;
  logic signed [ SAMPLE_W-1:0] sine_r;
  logic signed [ SAMPLE_W-1:0] cosine_r;
  logic signed [ SAMPLE_W-1:0] operand_a_r;
  logic signed [ SAMPLE_W-1:0] operand_b_r;
  logic signed [PRODUCT_W-1:0] product_r;
  logic signed [PRODUCT_W-1:0] acc_re_r;
  logic signed [PRODUCT_W-1:0] acc_im_r;
  logic signed [ SAMPLE_W-1:0] slope_rounded;

  // Quarter-table offset of an index, mirrored in the second and fourth
  // quadrants. The mirror of offset 0 is the last entry, which is flagged as
  // the peak so that the table index keeps to 8 bits.
  function automatic logic [INDEX_W-3:0] fold(input logic [INDEX_W-3:0] low, input logic mirror);
    return mirror ? -low : low;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] round_off(
      input logic signed [PRODUCT_W-1:0] value);
    return (value + PRODUCT_W'(2 ** (OUT_SHIFT - 1))) >>> OUT_SHIFT;
  endfunction

  // ---------------------------------------------------------------------------
  // Phase increment
  // ---------------------------------------------------------------------------
  // word * 2^16 / Nu per baseband sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      increment_r <= '0;
    end else if (i_update) begin
      increment_r <= (i_mode == MODE_8K) ? PHASE_W'(i_word) <<< 3 : PHASE_W'(i_word) <<< 5;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  // Each operand pair is registered in the step before its multiply, so no
  // select sits in front of the multiplier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      operand_a_r <= '0;
      operand_b_r <= '0;
    end else begin
      unique case (step_r)
        NCO_STEP_IDLE: begin
          operand_a_r <= phase_r[PHASE_W-INDEX_W-1-:SAMPLE_W];
          operand_b_r <= TWO_PI;
        end
        NCO_STEP_RADIAN: begin
          operand_a_r <= base_cosine_r;
          operand_b_r <= SAMPLE_W'(product_r >>> RADIAN_SHIFT);
        end
        NCO_STEP_SLOPE_C: begin
          operand_a_r <= base_sine_r;
        end
        NCO_STEP_COSINE: begin
          operand_a_r <= sample_r.re;
          operand_b_r <= saturate(LIMIT_W'(sine_sum_r), OUT_MAX);
        end
        NCO_STEP_LIMIT_C: begin
          operand_b_r <= saturate(LIMIT_W'(cosine_sum_r), OUT_MAX);
        end
        NCO_STEP_MIX_RC: begin
          operand_a_r <= sample_r.im;
          operand_b_r <= sine_r;
        end
        NCO_STEP_MIX_IS: begin
          operand_b_r <= cosine_r;
        end
        default: begin
          operand_a_r <= operand_a_r;
          operand_b_r <= operand_b_r;
        end
      endcase
    end
  end

  assign slope_rounded = SAMPLE_W'((product_r + PRODUCT_W'(2 ** (SLOPE_SHIFT - 1))) >>> SLOPE_SHIFT);

  // ---------------------------------------------------------------------------
  // Sample sequence
  // ---------------------------------------------------------------------------
  // The table index is the phase rounded to 1024 steps. The residue, as a
  // signed offset, corrects sine and cosine to first order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r            <= NCO_STEP_IDLE;
      phase_r           <= '0;
      sample_r          <= '0;
      index_r           <= '0;
      sine_offset_r     <= '0;
      cosine_offset_r   <= '0;
      sine_peak_r       <= 1'b0;
      cosine_peak_r     <= 1'b0;
      sine_negative_r   <= 1'b0;
      cosine_negative_r <= 1'b0;
      sine_table_r      <= '0;
      cosine_table_r    <= '0;
      base_sine_r       <= '0;
      base_cosine_r     <= '0;
      correction_r      <= '0;
      sine_sum_r        <= '0;
      cosine_sum_r      <= '0;
      sine_r            <= '0;
      cosine_r          <= '0;
      product_r         <= '0;
      acc_re_r          <= '0;
      acc_im_r          <= '0;
      o_valid           <= 1'b0;
      o_data            <= '0;
    end else begin
      o_valid   <= 1'b0;
      product_r <= operand_a_r * operand_b_r;
      unique case (step_r)
        NCO_STEP_IDLE: begin
          if (i_valid) begin
            sample_r <= i_data;
            index_r  <= phase_r[PHASE_W-1-:INDEX_W] + INDEX_W'(phase_r[PHASE_W-INDEX_W-1]);
            step_r   <= NCO_STEP_FOLD;
          end
        end
        // The cosine index is a quarter turn ahead, one quadrant on
        NCO_STEP_FOLD: begin
          sine_offset_r     <= fold(index_r[INDEX_W-3:0], index_r[INDEX_W-2]);
          sine_peak_r       <= index_r[INDEX_W-2] && index_r[INDEX_W-3:0] == '0;
          cosine_peak_r     <= !index_r[INDEX_W-2] && index_r[INDEX_W-3:0] == '0;
          sine_negative_r   <= index_r[INDEX_W-1];
          cosine_offset_r   <= fold(index_r[INDEX_W-3:0], !index_r[INDEX_W-2]);
          cosine_negative_r <= index_r[INDEX_W-1] ^ index_r[INDEX_W-2];
          step_r            <= NCO_STEP_TABLE;
        end
        NCO_STEP_TABLE: begin
          sine_table_r <= sine_peak_r ? NCO_SINE[NCO_QUARTER] : NCO_SINE[{1'b0, sine_offset_r}];
          cosine_table_r <= cosine_peak_r ? NCO_SINE[NCO_QUARTER] : NCO_SINE[{1'b0, cosine_offset_r}];
          step_r <= NCO_STEP_ANGLE;
        end
        NCO_STEP_ANGLE: begin
          base_sine_r   <= sine_negative_r ? -sine_table_r : sine_table_r;
          base_cosine_r <= cosine_negative_r ? -cosine_table_r : cosine_table_r;
          step_r        <= NCO_STEP_RADIAN;
        end
        NCO_STEP_RADIAN:  step_r <= NCO_STEP_SLOPE_C;
        NCO_STEP_SLOPE_C: step_r <= NCO_STEP_SLOPE_S;
        NCO_STEP_SLOPE_S: begin
          correction_r <= slope_rounded;
          step_r       <= NCO_STEP_SINE;
        end
        NCO_STEP_SINE: begin
          sine_sum_r   <= (SAMPLE_W + 1)'(base_sine_r) + (SAMPLE_W + 1)'(correction_r);
          correction_r <= slope_rounded;
          step_r       <= NCO_STEP_COSINE;
        end
        NCO_STEP_COSINE: begin
          cosine_sum_r <= (SAMPLE_W + 1)'(base_cosine_r) - (SAMPLE_W + 1)'(correction_r);
          sine_r       <= saturate(LIMIT_W'(sine_sum_r), OUT_MAX);
          step_r       <= NCO_STEP_LIMIT_C;
        end
        NCO_STEP_LIMIT_C: begin
          cosine_r <= saturate(LIMIT_W'(cosine_sum_r), OUT_MAX);
          step_r   <= NCO_STEP_MIX_RC;
        end
        NCO_STEP_MIX_RC: begin
          acc_im_r <= product_r;
          step_r   <= NCO_STEP_MIX_IS;
        end
        NCO_STEP_MIX_IS: begin
          acc_re_r <= product_r;
          step_r   <= NCO_STEP_MIX_IC;
        end
        NCO_STEP_MIX_IC: begin
          acc_re_r <= acc_re_r - product_r;
          step_r   <= NCO_STEP_SUM_IM;
        end
        NCO_STEP_SUM_IM: begin
          acc_im_r <= acc_im_r + product_r;
          acc_re_r <= round_off(acc_re_r);
          step_r   <= NCO_STEP_ROUND_IM;
        end
        NCO_STEP_ROUND_IM: begin
          acc_im_r <= round_off(acc_im_r);
          step_r   <= NCO_STEP_OUTPUT;
        end
        NCO_STEP_OUTPUT: begin
          o_valid   <= 1'b1;
          o_data.re <= saturate(acc_re_r, OUT_MAX);
          o_data.im <= saturate(acc_im_r, OUT_MAX);
          phase_r   <= phase_r + increment_r;
          step_r    <= NCO_STEP_IDLE;
        end
        default:          step_r <= NCO_STEP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> step_r == NCO_STEP_IDLE)
  else $error("cdm_fe_nco: input arrived during the sample sequence");
`endif

endmodule
