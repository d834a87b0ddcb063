// =============================================================================
// cdm_trk.sv : tracking data path, window, rotator and front-end words
// =============================================================================

module cdm_trk
  import cdm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_bb_valid,
    input  cplx_t                        i_bb_data,
    input  logic                         i_timing_valid,
    input  logic        [BB_COUNT_W-1:0] i_timing_count,
    input  mode_e                        i_timing_mode,
    input  guard_e                       i_timing_guard,
    input  logic signed [NCO_WORD_W-1:0] i_frac_word,
    input  logic                         i_int_valid,
    input  logic signed [NCO_WORD_W-1:0] i_int_word,
    input  const_e                       i_constellation,
    input  rate_e                        i_rate,
    input  logic                         i_bin_valid,
    input  bin_beat_t                    i_bin,
    input  desc_t                        i_bin_desc,
    output logic                         o_win_valid,
    output win_beat_t                    o_win,
    output desc_t                        o_win_desc,
    output logic                         o_cell_valid,
    output cell_beat_t                   o_cell,
    output desc_t                        o_cell_desc,
    output mode_e                        o_nco_mode,
    output logic signed [NCO_WORD_W-1:0] o_nco_word,
    output logic                         o_nco_update,
    output logic signed [SFO_WORD_W-1:0] o_sfo_word,
    output logic                         o_sfo_update
);

  // ---------------------------------------------------------------------------
  // Window generator
  // ---------------------------------------------------------------------------
  logic  win_start;
  mode_e win_mode;

  cdm_trk_win u_win (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_bb_valid     (i_bb_valid),
      .i_bb_data      (i_bb_data),
      .i_timing_valid (i_timing_valid),
      .i_timing_count (i_timing_count),
      .i_timing_mode  (i_timing_mode),
      .i_timing_guard (i_timing_guard),
      .i_constellation(i_constellation),
      .i_rate         (i_rate),
      .o_win_valid    (o_win_valid),
      .o_win          (o_win),
      .o_win_desc     (o_win_desc),
      .o_win_start    (win_start),
      .o_mode         (win_mode)
  );

  // ---------------------------------------------------------------------------
  // Pilot phase and rotator
  // ---------------------------------------------------------------------------
  cdm_trk_rot u_rot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_bin_valid (i_bin_valid),
      .i_bin       (i_bin),
      .i_bin_desc  (i_bin_desc),
      .o_cell_valid(o_cell_valid),
      .o_cell      (o_cell),
      .o_cell_desc (o_cell_desc)
  );

  // ---------------------------------------------------------------------------
  // Front-end words
  // ---------------------------------------------------------------------------
  // The NCO word is the sum of the acquisition estimates. It changes only at
  // a window start, so the front end sees at most one update per symbol.
  logic signed [NCO_WORD_W-1:0] frac_r;
  logic signed [NCO_WORD_W-1:0] int_r;
  logic signed [NCO_WORD_W-1:0] target_r;
  logic                         sfo_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      frac_r       <= '0;
      int_r        <= '0;
      target_r     <= '0;
      o_nco_word   <= '0;
      o_nco_update <= 1'b0;
      o_nco_mode   <= MODE_2K;
      o_sfo_word   <= '0;
      o_sfo_update <= 1'b0;
      sfo_sent_r   <= 1'b0;
    end else begin
      if (i_timing_valid) begin
        frac_r <= i_frac_word;
      end
      if (i_int_valid) begin
        int_r <= i_int_word;
      end
      target_r     <= frac_r + int_r;
      o_nco_update <= 1'b0;
      if (win_start && (target_r != o_nco_word)) begin
        o_nco_word   <= target_r;
        o_nco_update <= 1'b1;
      end
      o_nco_mode   <= win_mode;
      o_sfo_update <= !sfo_sent_r;
      sfo_sent_r   <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_nco_update_on_window;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_nco_update |-> $past(
        win_start
    );
  endproperty
  a_nco_update_on_window :
  assert property (p_nco_update_on_window)
  else $error("cdm_trk: NCO update away from a window start");

  property p_sfo_word_zero;
    @(posedge i_clk) disable iff (!i_rst_n) o_sfo_word == '0;
  endproperty
  a_sfo_word_zero :
  assert property (p_sfo_word_zero)
  else $error("cdm_trk: sampling word moved without a sampling loop");
`endif

endmodule
