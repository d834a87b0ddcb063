// =============================================================================
// cdm_eqm.sv : one-tap equalizer, CSI and measurement
// =============================================================================

module cdm_eqm
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_est_valid,
    input  est_beat_t                    i_est,
    input  desc_t                        i_est_desc,
    input  logic                         i_ir_valid,
    input  ir_beat_t                     i_ir,
    // verilator lint_off UNUSEDSIGNAL
    // Taps are captured whatever symbol requested them.
    input  desc_t                        i_ir_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  frame_ref_t                   i_frame_ref,
    input  logic         [          3:0] i_mer_avg_log2,
    input  logic         [          3:0] i_mer_carrier_log2,
    input  logic                         i_mer_decision_corr,
    input  logic signed  [         15:0] i_mer_corr_qpsk,
    input  logic signed  [         15:0] i_mer_corr_16qam,
    input  logic signed  [         15:0] i_mer_corr_64qam,
    input  set_words_t                   i_est_noise_db,
    input  set_words_t                   i_est_noise_scale,
    input  logic                         i_carrier_arm,
    input  logic                         i_capture_start,
    input  logic         [          1:0] i_capture_kind,
    input  logic         [          7:0] i_capture_stride,
    input  logic         [CARRIER_W-1:0] i_capture_start_carrier,
    input  cfg_req_t                     i_cfg_req,
    output cfg_rsp_t                     o_cfg_rsp,
    output logic                         o_eq_valid,
    output eq_beat_t                     o_eq,
    output desc_t                        o_eq_desc,
    output logic                         o_tps_valid,
    output tps_beat_t                    o_tps,
    output desc_t                        o_tps_desc,
    output meas_status_t                 o_status
);

  // ---------------------------------------------------------------------------
  // Stage plan
  // ---------------------------------------------------------------------------
  // Stage 1 captures the beat and |H| components, stage 2 finds the
  // normalizing shift, |Hn|^2 is ready in 5, the reciprocal returns in 20,
  // and z is ready in 27.
  localparam int unsigned STAGE_NORM = 2;
  localparam int unsigned STAGE_POWER = 5;
  localparam int unsigned STAGE_RECIP = STAGE_POWER + RECIP_DELAY;  // 20
  localparam int unsigned STAGE_CSI = STAGE_NORM + CSI_DELAY;  // 9
  localparam int unsigned STAGE_Z = STAGE_RECIP + 7;  // 27
  localparam int unsigned POWER_BASE = 28;
  localparam int unsigned W_FRAC = MANT_W - 1;
  localparam int unsigned LOW_W = 8;  // low part of W in the split products

  function automatic logic [NORM_W-1:0] norm_shift(input logic [SAMPLE_W-1:0] magnitude);
    logic [NORM_W-1:0] shift;
    shift = NORM_W'(SAMPLE_W - 2);
    for (int bit_index = 0; bit_index < SAMPLE_W - 1; bit_index++) begin
      if (magnitude[bit_index]) begin
        shift = NORM_W'(SAMPLE_W - 2 - bit_index);
      end
    end
    if (magnitude[SAMPLE_W-1]) begin
      shift = '0;
    end
    return shift;
  endfunction

  function automatic logic [SAMPLE_W-1:0] magnitude_of(input logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? SAMPLE_W'(-value) : SAMPLE_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Beat fields along the pipeline
  // ---------------------------------------------------------------------------
  logic     [   STAGE_Z:1] valid_r;
  eq_side_t                side_r    [               1:STAGE_Z];
  cplx_t                   h_r       [            1:STAGE_NORM];
  logic                    zero_r    [      STAGE_NORM:STAGE_Z];
  logic     [  NORM_W-1:0] shift_r   [STAGE_NORM:STAGE_RECIP+1];
  cplx_t                   hn_r      [STAGE_NORM+1:STAGE_RECIP];
  logic     [   CSI_W-1:0] csi_r     [     STAGE_CSI+1:STAGE_Z];
  logic     [   CSI_W-1:0] csi_value;
  logic     [SAMPLE_W-1:0] abs_re_r;
  logic     [SAMPLE_W-1:0] abs_im_r;
  logic     [SAMPLE_W-1:0] large_r;
  logic     [SAMPLE_W-1:0] small_r;
  logic                    data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE_Z-1:1], i_est_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[1].desc      <= i_est_desc;
    side_r[1].first     <= i_est.first;
    side_r[1].last      <= i_est.last;
    side_r[1].cell_type <= i_est.cell_type;
    side_r[1].y         <= i_est.y;
    h_r[1]              <= i_est.h;
    for (int stage = 2; stage <= STAGE_Z; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
    for (int stage = 2; stage <= STAGE_NORM; stage++) begin
      h_r[stage] <= h_r[stage-1];
    end
    shift_r[STAGE_NORM] <= norm_shift(abs_re_r | abs_im_r);
    zero_r[STAGE_NORM]  <= (abs_re_r | abs_im_r) == '0;
    for (int stage = STAGE_NORM + 1; stage <= STAGE_Z; stage++) begin
      zero_r[stage] <= zero_r[stage-1];
    end
    for (int stage = STAGE_NORM + 1; stage <= STAGE_RECIP + 1; stage++) begin
      shift_r[stage] <= shift_r[stage-1];
    end
    hn_r[STAGE_NORM+1].re <= h_r[STAGE_NORM].re <<< shift_r[STAGE_NORM];
    hn_r[STAGE_NORM+1].im <= h_r[STAGE_NORM].im <<< shift_r[STAGE_NORM];
    for (int stage = STAGE_NORM + 2; stage <= STAGE_RECIP; stage++) begin
      hn_r[stage] <= hn_r[stage-1];
    end
    csi_r[STAGE_CSI+1] <= csi_value;
    for (int stage = STAGE_CSI + 2; stage <= STAGE_Z; stage++) begin
      csi_r[stage] <= csi_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat held for the measurement
  // ---------------------------------------------------------------------------
  // The measurement takes Y, H and the carrier from here when z is ready,
  // which must come before the next estimate.
  meas_beat_t beat_r;

  always_ff @(posedge i_clk) begin
    if (i_est_valid) begin
      beat_r.first         <= i_est.first;
      beat_r.last          <= i_est.last;
      beat_r.carrier       <= i_est.carrier;
      beat_r.cell_type     <= i_est.cell_type;
      beat_r.y             <= i_est.y;
      beat_r.h             <= i_est.h;
      beat_r.mode          <= i_est_desc.mode;
      beat_r.constellation <= i_est_desc.constellation;
      beat_r.est_valid     <= i_est_desc.est_valid;
      beat_r.seq_break     <= i_est_desc.seq_break;
      beat_r.interp_set    <= i_est.interp_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: normalize H
  // ---------------------------------------------------------------------------
  // H is shifted left until its larger component reaches 2^14, so |Hn|^2 sits
  // in [2^28, 2^31] and the reciprocal keeps full precision for small H.

  always_ff @(posedge i_clk) begin
    abs_re_r <= magnitude_of(i_est.h.re);
    abs_im_r <= magnitude_of(i_est.h.im);
    large_r  <= (abs_re_r > abs_im_r) ? abs_re_r : abs_im_r;
    small_r  <= (abs_re_r > abs_im_r) ? abs_im_r : abs_re_r;
    data_r   <= side_r[1].cell_type == CELL_DATA;
  end

  // ---------------------------------------------------------------------------
  // CSI
  // ---------------------------------------------------------------------------
  cdm_eqm_csi u_csi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[STAGE_NORM]),
      .i_first(side_r[STAGE_NORM].first),
      .i_last (side_r[STAGE_NORM].last),
      .i_data (data_r),
      .i_large(large_r),
      .i_small(small_r),
      .o_csi  (csi_value)
  );

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: |Hn|^2, then the reciprocal
  // ---------------------------------------------------------------------------
  logic [2*SAMPLE_W-1:0] square_re_r;
  logic [2*SAMPLE_W-1:0] square_im_r;
  logic [   RECIP_W-1:0] power_r;
  logic                  recip_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The mantissa LSB falls away when it is halved for the signed multiply.
  logic [    MANT_W-1:0] recip_mant;
  // verilator lint_on UNUSEDSIGNAL
  logic [   SHIFT_W-1:0] recip_shift;

  always_ff @(posedge i_clk) begin
    square_re_r <= 32'($signed(hn_r[STAGE_NORM+1].re) * $signed(hn_r[STAGE_NORM+1].re));
    square_im_r <= 32'($signed(hn_r[STAGE_NORM+1].im) * $signed(hn_r[STAGE_NORM+1].im));
    power_r     <= square_re_r + square_im_r;
  end

  // verilator lint_off PINCONNECTEMPTY
  // No sideband goes through the reciprocal here.
  cdm_recip #(
      .USER_W(1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[STAGE_POWER]),
      .i_value(power_r),
      .i_user (1'b0),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_user ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Stages 21 to 27: z = Y conj(Hn) m 2^(28 + shift - exponent)
  // ---------------------------------------------------------------------------
  logic signed [    2*SAMPLE_W-1:0] w_re_r;
  logic signed [    2*SAMPLE_W-1:0] w_im_r;
  logic signed [      SAMPLE_W-1:0] w16_re_r;
  logic signed [      SAMPLE_W-1:0] w16_im_r;
  logic signed [         SHIFT_W:0] drop_r     [5];
  logic signed [SAMPLE_W+LOW_W-1:0] high_rr_r;
  logic signed [SAMPLE_W+LOW_W-1:0] high_ii_r;
  logic signed [SAMPLE_W+LOW_W-1:0] high_ir_r;
  logic signed [SAMPLE_W+LOW_W-1:0] high_ri_r;
  logic signed [  SAMPLE_W+LOW_W:0] low_rr_r;
  logic signed [  SAMPLE_W+LOW_W:0] low_ii_r;
  logic signed [  SAMPLE_W+LOW_W:0] low_ir_r;
  logic signed [  SAMPLE_W+LOW_W:0] low_ri_r;
  logic signed [SAMPLE_W+LOW_W+1:0] high_re_r;
  logic signed [SAMPLE_W+LOW_W+1:0] high_im_r;
  logic signed [SAMPLE_W+LOW_W+1:0] low_re_r;
  logic signed [SAMPLE_W+LOW_W+1:0] low_im_r;
  logic signed [      2*SAMPLE_W:0] full_re_r;
  logic signed [      2*SAMPLE_W:0] full_im_r;
  logic signed [      2*SAMPLE_W:0] part_re_r;
  logic signed [      2*SAMPLE_W:0] part_im_r;
  // verilator lint_off UNUSEDSIGNAL
  // The rounded factor always fits 16 bits.
  logic signed [      2*SAMPLE_W:0] w_round_re;
  logic signed [      2*SAMPLE_W:0] w_round_im;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [      SAMPLE_W-1:0] mant_half;
  cplx_t                            z_value;

  // The mantissa is halved to a positive 16-bit factor for a signed multiply
  assign mant_half = $signed({1'b0, recip_mant[MANT_W-1:1]});

  always_ff @(posedge i_clk) begin
    w_re_r <= hn_r[STAGE_RECIP].re * mant_half;
    w_im_r <= hn_r[STAGE_RECIP].im * mant_half;
    drop_r[0] <= $signed(
        {1'b0, recip_shift}
    ) - (SHIFT_W + 1)'(POWER_BASE) - $signed(
        (SHIFT_W + 1)'(shift_r[STAGE_RECIP])
    );
  end

  assign w_round_re = ((2 * SAMPLE_W + 1)'(w_re_r) + (2 * SAMPLE_W + 1)'(2 ** (W_FRAC - 1))) >>> W_FRAC;
  assign w_round_im = ((2 * SAMPLE_W + 1)'(2 ** (W_FRAC - 1)) - (2 * SAMPLE_W + 1)'(w_im_r)) >>> W_FRAC;

  always_ff @(posedge i_clk) begin
    w16_re_r  <= SAMPLE_W'(w_round_re);
    w16_im_r  <= SAMPLE_W'(w_round_im);
    drop_r[1] <= drop_r[0];

    // Each product is split at bit 8 of W and put together two stages later,
    // to leave the multiply stage margin for layout.
    high_rr_r <= side_r[STAGE_RECIP+2].y.re * $signed(w16_re_r[SAMPLE_W-1:LOW_W]);
    high_ii_r <= side_r[STAGE_RECIP+2].y.im * $signed(w16_im_r[SAMPLE_W-1:LOW_W]);
    high_ir_r <= side_r[STAGE_RECIP+2].y.im * $signed(w16_re_r[SAMPLE_W-1:LOW_W]);
    high_ri_r <= side_r[STAGE_RECIP+2].y.re * $signed(w16_im_r[SAMPLE_W-1:LOW_W]);
    low_rr_r  <= side_r[STAGE_RECIP+2].y.re * $signed({1'b0, w16_re_r[LOW_W-1:0]});
    low_ii_r  <= side_r[STAGE_RECIP+2].y.im * $signed({1'b0, w16_im_r[LOW_W-1:0]});
    low_ir_r  <= side_r[STAGE_RECIP+2].y.im * $signed({1'b0, w16_re_r[LOW_W-1:0]});
    low_ri_r  <= side_r[STAGE_RECIP+2].y.re * $signed({1'b0, w16_im_r[LOW_W-1:0]});
    drop_r[2] <= drop_r[1];

    high_re_r <= (SAMPLE_W + LOW_W + 2)'(high_rr_r) - (SAMPLE_W + LOW_W + 2)'(high_ii_r);
    high_im_r <= (SAMPLE_W + LOW_W + 2)'(high_ri_r) + (SAMPLE_W + LOW_W + 2)'(high_ir_r);
    low_re_r  <= (SAMPLE_W + LOW_W + 2)'(low_rr_r) - (SAMPLE_W + LOW_W + 2)'(low_ii_r);
    low_im_r  <= (SAMPLE_W + LOW_W + 2)'(low_ri_r) + (SAMPLE_W + LOW_W + 2)'(low_ir_r);
    drop_r[3] <= drop_r[2];

    full_re_r <= ((2 * SAMPLE_W + 1)'(high_re_r) <<< LOW_W) + (2 * SAMPLE_W + 1)'(low_re_r);
    full_im_r <= ((2 * SAMPLE_W + 1)'(high_im_r) <<< LOW_W) + (2 * SAMPLE_W + 1)'(low_im_r);
    drop_r[4] <= drop_r[3];

    part_re_r <= full_re_r >>> (drop_r[4] - 1);
    part_im_r <= full_im_r >>> (drop_r[4] - 1);
  end

  function automatic logic signed [SAMPLE_W-1:0] round_half(
      input logic signed [2*SAMPLE_W:0] value);
    logic signed [2*SAMPLE_W:0] rounded;
    rounded = (value + (2 * SAMPLE_W + 1)'(1)) >>> 1;
    if (rounded > (2 * SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end else if (rounded < -(2 * SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(rounded);
  endfunction

  // A zero estimate gives z = 0
  always_ff @(posedge i_clk) begin
    z_value.re <= zero_r[STAGE_Z-1] ? '0 : round_half(part_re_r);
    z_value.im <= zero_r[STAGE_Z-1] ? '0 : round_half(part_im_r);
  end

  // ---------------------------------------------------------------------------
  // Data and TPS streams
  // ---------------------------------------------------------------------------
  eq_side_t                        out_side;
  logic     [SAMPLE_W*2+CSI_W-1:0] eq_payload;
  logic                            eq_first;
  logic                            eq_last;
  logic                            tps_first;
  logic                            tps_last;

  desc_t                           stamped_desc;

  assign out_side = side_r[STAGE_Z];

  cdm_eqm_stamp u_stamp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_beat     (valid_r[STAGE_Z-1]),
      .i_first    (side_r[STAGE_Z-1].first),
      .i_desc     (side_r[STAGE_Z-1].desc),
      .i_frame_ref(i_frame_ref),
      .o_desc     (stamped_desc)
  );

  cdm_eqm_hold #(
      .WIDTH(2 * SAMPLE_W + CSI_W)
  ) u_data_hold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_beat     (valid_r[STAGE_Z]),
      .i_sym_first(out_side.first),
      .i_sym_last (out_side.last),
      .i_kind     (out_side.cell_type == CELL_DATA),
      .i_payload  ({z_value, csi_r[STAGE_Z]}),
      .i_desc     (stamped_desc),
      .o_valid    (o_eq_valid),
      .o_first    (eq_first),
      .o_last     (eq_last),
      .o_payload  (eq_payload),
      .o_desc     (o_eq_desc)
  );

  assign o_eq.first = eq_first;
  assign o_eq.last  = eq_last;
  assign o_eq.z     = eq_payload[2*SAMPLE_W+CSI_W-1:CSI_W];
  assign o_eq.csi   = eq_payload[CSI_W-1:0];

  cdm_eqm_hold #(
      .WIDTH(2 * SAMPLE_W)
  ) u_tps_hold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_beat     (valid_r[STAGE_Z]),
      .i_sym_first(out_side.first),
      .i_sym_last (out_side.last),
      .i_kind     (out_side.cell_type == CELL_TPS),
      .i_payload  (out_side.y),
      .i_desc     (out_side.desc),
      .o_valid    (o_tps_valid),
      .o_first    (tps_first),
      .o_last     (tps_last),
      .o_payload  (o_tps.y),
      .o_desc     (o_tps_desc)
  );

  assign o_tps.first = tps_first;
  assign o_tps.last  = tps_last;

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  logic                        term_valid;
  meas_beat_t                  term_beat;
  logic       [ CAR_SUM_W-1:0] term;
  logic                        mer_db_req;
  logic       [ AVG_SUM_W-1:0] mer_db_num;
  logic       [ AVG_SUM_W-1:0] mer_db_den;
  db_tag_e                     mer_db_tag;
  logic                        carrier_db_req;
  logic       [ AVG_SUM_W-1:0] carrier_db_num;
  logic       [ AVG_SUM_W-1:0] carrier_db_den;
  logic                        db_valid;
  logic       [  MER_DB_W-1:0] db_value;
  logic       [BIAS_BIN_W-1:0] db_bin;
  db_tag_e                     db_tag;
  cfg_rsp_t                    carrier_rsp;
  cfg_rsp_t                    capture_rsp;

  cdm_eqm_mer u_mer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_valid          (valid_r[STAGE_Z]),
      .i_beat           (beat_r),
      .i_csi            (csi_r[STAGE_Z]),
      .i_z              (z_value),
      .i_avg_log2       (i_mer_avg_log2),
      .i_decision_corr  (i_mer_decision_corr),
      .i_corr_qpsk      (i_mer_corr_qpsk),
      .i_corr_16qam     (i_mer_corr_16qam),
      .i_corr_64qam     (i_mer_corr_64qam),
      .i_est_noise_db   (i_est_noise_db),
      .i_est_noise_scale(i_est_noise_scale),
      .o_term_valid     (term_valid),
      .o_term_beat      (term_beat),
      .o_term           (term),
      .o_db_req         (mer_db_req),
      .o_db_num         (mer_db_num),
      .o_db_den         (mer_db_den),
      .o_db_tag         (mer_db_tag),
      .i_db_grant       (mer_db_req && !carrier_db_req),
      .i_db_valid       (db_valid),
      .i_db_tag         (db_tag),
      .i_db_value       (db_value),
      .o_symbol_valid   (o_status.symbol_valid),
      .o_symbol_db      (o_status.symbol_db),
      .o_average_valid  (o_status.average_valid),
      .o_average_db     (o_status.average_db),
      .o_signal_sum     (o_status.signal_sum),
      .o_error_sum      (o_status.error_sum),
      .o_noise_var      (o_status.noise_var)
  );

  cdm_eqm_carrier u_carrier (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_term_valid   (term_valid),
      .i_term         (term),
      .i_beat         (term_beat),
      .i_arm          (i_carrier_arm),
      .i_carrier_log2 (i_mer_carrier_log2),
      .i_decision_corr(i_mer_decision_corr),
      .i_corr_qpsk    (i_mer_corr_qpsk),
      .i_corr_16qam   (i_mer_corr_16qam),
      .i_corr_64qam   (i_mer_corr_64qam),
      .i_est_noise_db (i_est_noise_db),
      .i_cfg_req      (i_cfg_req),
      .o_cfg_rsp      (carrier_rsp),
      .o_db_req       (carrier_db_req),
      .o_db_num       (carrier_db_num),
      .o_db_den       (carrier_db_den),
      .i_db_valid     (db_valid),
      .i_db_tag       (db_tag),
      .i_db_value     (db_value),
      .i_db_bin       (db_bin),
      .o_busy         (o_status.carrier_busy),
      .o_done         (o_status.carrier_done),
      .o_pulse        (o_status.carrier_pulse)
  );

  // Bus reads of the per-carrier window go first, symbol results can wait
  cdm_eqm_db u_db (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(carrier_db_req || mer_db_req),
      .i_num  (carrier_db_req ? carrier_db_num : mer_db_num),
      .i_den  (carrier_db_req ? carrier_db_den : mer_db_den),
      .i_tag  (carrier_db_req ? DB_CARRIER : mer_db_tag),
      .o_valid(db_valid),
      .o_db   (db_value),
      .o_bin  (db_bin),
      .o_tag  (db_tag)
  );

  cdm_eqm_capture u_capture (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_z_valid    (valid_r[STAGE_Z]),
      .i_beat       (beat_r),
      .i_z          (z_value),
      .i_ir_valid   (i_ir_valid),
      .i_ir         (i_ir),
      .i_start      (i_capture_start),
      .i_kind       (i_capture_kind),
      .i_stride     (i_capture_stride),
      .i_start_index(i_capture_start_carrier),
      .i_cfg_req    (i_cfg_req),
      .o_cfg_rsp    (capture_rsp),
      .o_busy       (o_status.capture_busy),
      .o_pulse      (o_status.capture_pulse)
  );

  // Each bank answers only its own table, so the answers can be merged
  assign o_cfg_rsp.ready = carrier_rsp.ready || capture_rsp.ready;
  assign o_cfg_rsp.rdata = carrier_rsp.rdata | capture_rsp.rdata;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_recip_aligned;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) recip_valid == valid_r[STAGE_RECIP];
  endproperty
  a_recip_aligned :
  assert property (p_recip_aligned)
  else $error("cdm_eqm: reciprocal out of step with the beat");

  property p_drop_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_r[STAGE_RECIP+3] && !zero_r[STAGE_RECIP+3] |-> drop_r[2] >= 1;
  endproperty
  a_drop_range :
  assert property (p_drop_range)
  else $error("cdm_eqm: z shift below one");

  property p_answer_alone;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !(carrier_rsp.ready && capture_rsp.ready);
  endproperty
  a_answer_alone :
  assert property (p_answer_alone)
  else $error("cdm_eqm: both banks answered at once");

  // The measurement copies the held beat when z is ready
  initial begin
    assert (STAGE_Z < CARRIER_SLOT)
    else $error("cdm_eqm: z comes after the next estimate");
  end

  property p_input_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_est_valid |=> !i_est_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_input_spacing :
  assert property (p_input_spacing)
  else $error("cdm_eqm: estimates closer than one carrier slot");
`endif

endmodule
