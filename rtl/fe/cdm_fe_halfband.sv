// =============================================================================
// cdm_fe_halfband.sv : half-band decimator to 128/7 MHz
// =============================================================================

module cdm_fe_halfband
  import cdm_pkg::*;
  import cdm_fe_coef_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_flush,
    input  logic  i_valid,
    input  logic  i_odd,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  localparam int unsigned TAPS = 2 * HB_PAIRS;
  localparam int unsigned COEF_FRAC_W = 16;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned STEP_W = $clog2(HB_PAIRS + 1);
  localparam int unsigned ROUND_W = ACC_W - COEF_FRAC_W;
  localparam int signed OUT_MAX = 2 ** (SAMPLE_W - 2) - 1;

  sample_t                    odd_line_r      [    TAPS];
  sample_t                    even_line_r     [HB_PAIRS];
  sample_t                    centre_r;
  logic        [  STEP_W-1:0] step_r;
  logic signed [SAMPLE_W-1:0] pre_r;
  logic signed [SAMPLE_W-1:0] coef_r;
  logic                       pre_valid_r;
  logic                       pre_first_r;
  logic                       pre_last_r;
  logic signed [   ACC_W-1:0] product_r;
  logic                       product_valid_r;
  logic                       product_first_r;
  logic                       product_last_r;
  logic signed [   ACC_W-1:0] acc_r;
  logic                       acc_done_r;
  logic signed [ ROUND_W-1:0] rounded_r;
  logic                       rounded_valid_r;
  logic                       odd_write;
  logic                       even_write;
  logic                       round_up;
  sample_t                    pair_sum;
  sample_t                    pair_coef;

  assign odd_write  = i_valid && i_odd;
  assign even_write = i_valid && !i_odd;
  assign round_up   = even_line_r[HB_PAIRS-1][1] & even_line_r[HB_PAIRS-1][0];

  // Pair p + 1 of the sequence, selected by comparison with each pair so that
  // no read passes the delay line or the table
  always_comb begin
    pair_sum  = '0;
    pair_coef = '0;
    for (int pair = 0; pair < HB_PAIRS; pair++) begin
      if (step_r == STEP_W'(pair + 1)) begin
        pair_sum  = odd_line_r[pair] + odd_line_r[TAPS-1-pair];
        pair_coef = HB_COEF[pair];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  // Odd inputs carry the quadrature branch and feed the taps. Even inputs
  // carry the in-phase branch and meet only the centre tap of 1/2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      odd_line_r  <= '{default: '0};
      even_line_r <= '{default: '0};
      centre_r    <= '0;
    end else begin
      if (odd_write) begin
        odd_line_r[0] <= i_data.im;
        for (int i = 1; i < TAPS; i++) begin
          odd_line_r[i] <= odd_line_r[i-1];
        end
        // Halve with round-half-even, which leaves no DC bias
        centre_r <= (even_line_r[HB_PAIRS-1] >>> 1) + SAMPLE_W'($signed({1'b0, round_up}));
      end
      if (even_write) begin
        even_line_r[0] <= i_data.re;
        for (int i = 1; i < HB_PAIRS; i++) begin
          even_line_r[i] <= even_line_r[i-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap sequencer and pre-add
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r      <= '0;
      pre_r       <= '0;
      coef_r      <= '0;
      pre_valid_r <= 1'b0;
      pre_first_r <= 1'b0;
      pre_last_r  <= 1'b0;
    end else begin
      pre_valid_r <= 1'b0;
      pre_first_r <= 1'b0;
      pre_last_r  <= 1'b0;
      if (odd_write) begin
        step_r <= STEP_W'(1);
      end else if (step_r != '0) begin
        pre_r       <= pair_sum;
        coef_r      <= pair_coef;
        pre_valid_r <= 1'b1;
        pre_first_r <= (step_r == STEP_W'(1));
        pre_last_r  <= (step_r == STEP_W'(HB_PAIRS));
        step_r      <= (step_r == STEP_W'(HB_PAIRS)) ? '0 : step_r + STEP_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply and accumulate
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_r       <= '0;
      product_valid_r <= 1'b0;
      product_first_r <= 1'b0;
      product_last_r  <= 1'b0;
      acc_r           <= '0;
      acc_done_r      <= 1'b0;
    end else begin
      product_valid_r <= pre_valid_r;
      product_first_r <= pre_first_r;
      product_last_r  <= pre_last_r;
      if (pre_valid_r) begin
        product_r <= pre_r * coef_r;
      end
      acc_done_r <= product_valid_r && product_last_r;
      if (product_valid_r) begin
        acc_r <= (product_first_r ? '0 : acc_r) + product_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and output limit
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rounded_r       <= '0;
      rounded_valid_r <= 1'b0;
    end else begin
      rounded_valid_r <= acc_done_r;
      if (acc_done_r) begin
        rounded_r <= ROUND_W'((acc_r + ACC_W'(2 ** (COEF_FRAC_W - 1))) >>> COEF_FRAC_W);
      end
    end
  end

  // centre_r changes only on an odd input, at least 18 clocks apart, so it
  // still belongs to this output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_data  <= '0;
    end else begin
      o_valid <= rounded_valid_r;
      if (rounded_valid_r) begin
        o_data.re <= centre_r;
        o_data.im <= saturate(LIMIT_W'(rounded_r), OUT_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) odd_write |-> step_r == '0)
  else $error("cdm_fe_halfband: input arrived during a tap sequence");

`endif

endmodule
