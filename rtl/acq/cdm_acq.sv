// =============================================================================
// cdm_acq.sv : acquisition, cyclic-prefix correlator and integer search
// =============================================================================

module cdm_acq
  import cdm_pkg::*;
  import cdm_acq_pkg::*;
#(
    parameter int unsigned IN_SHIFT = 6
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_bb_valid,
    input  cplx_t                        i_bb_data,
    input  logic                         i_start,
    input  mode_e                        i_mode,
    input  guard_e                       i_guard,
    input  logic                         i_auto_mode,
    input  logic        [           7:0] i_acq_edge_frac,
    input  logic        [           3:0] i_acq_confirm,
    input  logic        [           7:0] i_acq_margin,
    input  logic        [           3:0] i_acq_avg_log2,
    input  logic        [           7:0] i_int_ratio,
    input  logic        [           3:0] i_read_log2,
    input  logic        [FFT_ADDR_W-1:0] i_win_shift,
    input  logic                         i_int_start,
    input  logic                         i_bin_valid,
    input  bin_beat_t                    i_bin,
    input  desc_t                        i_bin_desc,
    output logic                         o_timing_valid,
    output logic        [BB_COUNT_W-1:0] o_timing_count,
    output mode_e                        o_timing_mode,
    output guard_e                       o_timing_guard,
    output logic signed [NCO_WORD_W-1:0] o_frac_word,
    output logic                         o_int_valid,
    output logic signed [NCO_WORD_W-1:0] o_int_word,
    output acq_status_t                  o_status,
    output centroid_t                    o_centroid
);

  // ---------------------------------------------------------------------------
  // Run enable
  // ---------------------------------------------------------------------------
  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  logic                         corr_valid;
  logic        [     HYP_W-1:0] corr_hyp;
  logic signed [   GAMMA_W-1:0] corr_re;
  logic signed [   GAMMA_W-1:0] corr_im;
  logic        [     SUM_W-1:0] corr_energy;
  logic        [BB_COUNT_W-1:0] corr_count;
  logic                         corr_live;

  cdm_acq_corr #(
      .IN_SHIFT(IN_SHIFT)
  ) u_corr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_enable  (running_r),
      .i_bb_valid(i_bb_valid),
      .i_bb_data (i_bb_data),
      .o_valid   (corr_valid),
      .o_hyp     (corr_hyp),
      .o_gamma_re(corr_re),
      .o_gamma_im(corr_im),
      .o_energy  (corr_energy),
      .o_count   (corr_count),
      .o_live    (corr_live)
  );

  // ---------------------------------------------------------------------------
  // Shared vectoring CORDIC
  // ---------------------------------------------------------------------------
  // The correlator has priority. The phasor angle for the fractional offset
  // waits for a clock without a window sum.
  localparam int unsigned TAG_W = $bits(vector_tag_t);

  logic                      angle_req;
  logic                      angle_grant;
  logic signed [GAMMA_W-1:0] phasor_re;
  logic signed [GAMMA_W-1:0] phasor_im;
  vector_tag_t               issue_tag;
  vector_tag_t               result_tag;
  logic                      result_valid;
  logic signed [  MAG_W-1:0] result_mag;
  logic signed [ANGLE_W-1:0] result_angle;

  assign angle_grant = angle_req && !corr_valid;

  always_comb begin
    issue_tag.angle  = !corr_valid;
    issue_tag.live   = corr_live;
    issue_tag.hyp    = corr_hyp;
    issue_tag.energy = corr_energy;
    issue_tag.count  = corr_count;
    issue_tag.re     = corr_re;
    issue_tag.im     = corr_im;
  end

  cdm_cordic #(
      .DATA_W (GAMMA_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (GAMMA_W),
      .TAG_W  (TAG_W)
  ) u_vector (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (corr_valid || angle_grant),
      .i_vector(1'b1),
      .i_x     (corr_valid ? corr_re : phasor_re),
      .i_y     (corr_valid ? corr_im : phasor_im),
      .i_angle ('0),
      .i_tag   (issue_tag),
      .o_valid (result_valid),
      .o_x     (result_mag),
      // verilator lint_off PINCONNECTEMPTY
      // Vectoring leaves y near zero.
      .o_y     (),
      // verilator lint_on PINCONNECTEMPTY
      .o_angle (result_angle),
      .o_tag   (result_tag)
  );

  // ---------------------------------------------------------------------------
  // Normalized metric
  // ---------------------------------------------------------------------------
  // metric = log2(2 |gamma| / energy), zero for a perfect repetition. The
  // window correlation was scaled down by 2^GAMMA_SHIFT before the CORDIC.
  localparam int unsigned LOG_DELAY = 4;

  logic        [LOG_W-1:0] log_mag;
  logic        [LOG_W-1:0] log_energy;
  logic                    metric_valid_r[LOG_DELAY];
  vector_tag_t             metric_tag_r  [LOG_DELAY];
  logic                    metric_zero_r [LOG_DELAY];

  cdm_acq_log2 #(
      .IN_W(MAG_W)
  ) u_log_mag (
      .i_clk  (i_clk),
      .i_value($unsigned(result_mag)),
      .o_log  (log_mag)
  );

  cdm_acq_log2 #(
      .IN_W(SUM_W)
  ) u_log_energy (
      .i_clk  (i_clk),
      .i_value(result_tag.energy),
      .o_log  (log_energy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int stage = 0; stage < LOG_DELAY; stage++) begin
        metric_valid_r[stage] <= 1'b0;
      end
    end else begin
      metric_valid_r[0] <= result_valid && !result_tag.angle && result_tag.live;
      for (int stage = 1; stage < LOG_DELAY; stage++) begin
        metric_valid_r[stage] <= metric_valid_r[stage-1];
      end
    end
    metric_tag_r[0]  <= result_tag;
    metric_zero_r[0] <= (result_mag == '0) || (result_tag.energy == '0);
    for (int stage = 1; stage < LOG_DELAY; stage++) begin
      metric_tag_r[stage]  <= metric_tag_r[stage-1];
      metric_zero_r[stage] <= metric_zero_r[stage-1];
    end
  end

  logic                       hyp_valid_r;
  // The energy and routing fields of the tag end at the metric.
  // verilator lint_off UNUSEDSIGNAL
  vector_tag_t                hyp_tag_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [METRIC_W-1:0] hyp_metric_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hyp_valid_r <= 1'b0;
    end else begin
      hyp_valid_r <= metric_valid_r[LOG_DELAY-1];
    end
    hyp_tag_r <= metric_tag_r[LOG_DELAY-1];
    if (metric_zero_r[LOG_DELAY-1]) begin
      hyp_metric_r <= METRIC_MIN;
    end else begin
      hyp_metric_r <= METRIC_W'(log_mag) - METRIC_W'(log_energy) +
                      METRIC_W'((GAMMA_SHIFT + 1) << LOG_FRAC_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Hypotheses and decision
  // ---------------------------------------------------------------------------
  logic found;
  logic mode_change;

  cdm_acq_hyp u_hyp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_valid        (hyp_valid_r),
      .i_hyp          (hyp_tag_r.hyp),
      .i_metric       (hyp_metric_r),
      .i_gamma_re     (hyp_tag_r.re),
      .i_gamma_im     (hyp_tag_r.im),
      .i_count        (hyp_tag_r.count),
      .i_mode         (i_mode),
      .i_guard        (i_guard),
      .i_auto_mode    (i_auto_mode),
      .i_acq_edge_frac(i_acq_edge_frac),
      .i_acq_confirm  (i_acq_confirm),
      .i_acq_margin   (i_acq_margin),
      .i_acq_avg_log2 (i_acq_avg_log2),
      .o_angle_req    (angle_req),
      .i_angle_grant  (angle_grant),
      .o_phasor_re    (phasor_re),
      .o_phasor_im    (phasor_im),
      .i_angle_valid  (result_valid && result_tag.angle),
      .i_angle        (result_angle),
      .o_timing_valid (o_timing_valid),
      .o_timing_count (o_timing_count),
      .o_timing_mode  (o_timing_mode),
      .o_timing_guard (o_timing_guard),
      .o_frac_word    (o_frac_word),
      .o_found        (found),
      .o_mode_change  (mode_change)
  );

  // ---------------------------------------------------------------------------
  // Centroid of the locked hypothesis
  // ---------------------------------------------------------------------------
  cdm_acq_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_log2        (i_read_log2),
      .i_timing_valid(o_timing_valid),
      .i_timing_count(o_timing_count),
      .i_timing_mode (o_timing_mode),
      .i_timing_guard(o_timing_guard),
      .i_win_shift   (i_win_shift),
      .i_valid       (corr_valid && corr_live),
      .i_hyp         (corr_hyp),
      .i_re          (corr_re),
      .i_count       (corr_count),
      .o_centroid    (o_centroid)
  );

  // ---------------------------------------------------------------------------
  // Integer search
  // ---------------------------------------------------------------------------
  logic              int_done;
  logic              int_fail;
  logic signed [4:0] int_offset;

  cdm_acq_int u_int (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_int_start (i_int_start),
      .i_int_ratio (i_int_ratio),
      .i_bin_valid (i_bin_valid),
      .i_bin       (i_bin),
      .i_bin_desc  (i_bin_desc),
      .o_int_valid (o_int_valid),
      .o_int_word  (o_int_word),
      .o_int_done  (int_done),
      .o_int_fail  (int_fail),
      .o_int_offset(int_offset)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    o_status.found       = found;
    o_status.mode        = o_timing_mode;
    o_status.guard       = o_timing_guard;
    o_status.int_done    = int_done;
    o_status.int_offset  = int_offset;
    o_status.int_fail    = int_fail;
    o_status.mode_change = mode_change;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_angle_grant_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) angle_grant |-> !corr_valid;
  endproperty
  a_angle_grant_free :
  assert property (p_angle_grant_free)
  else $error("cdm_acq: angle request issued over a window sum");

  property p_timing_after_found;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_timing_valid |=> found;
  endproperty
  a_timing_after_found :
  assert property (p_timing_after_found)
  else $error("cdm_acq: timing reported without a decision");
`endif

endmodule
