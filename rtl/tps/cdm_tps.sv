// =============================================================================
// cdm_tps.sv : TPS decoder and frame sync
// =============================================================================

module cdm_tps
  import cdm_pkg::*;
  import cdm_tps_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_tps_valid,
    input  tps_beat_t                    i_tps,
    input  desc_t                        i_tps_desc,
    input  logic        [TPS_SYNC_W-1:0] i_tps_sync_word,
    input  logic        [           3:0] i_tps_confirm,
    input  logic        [           3:0] i_tps_miss,
    input  logic        [ SYM_IDX_W-1:0] i_tps_frame_num_pos,
    input  logic        [           3:0] i_phase_run,
    output frame_ref_t                   o_frame_ref,
    output tps_status_t                  o_status
);

  logic        symbol_valid;
  tps_symbol_t symbol;

  cdm_tps_diff u_diff (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_tps_valid   (i_tps_valid),
      .i_tps         (i_tps),
      .i_tps_desc    (i_tps_desc),
      .o_symbol_valid(symbol_valid),
      .o_symbol      (symbol)
  );

  cdm_tps_frame u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_symbol_valid (symbol_valid),
      .i_symbol       (symbol),
      .i_sync_word    (i_tps_sync_word),
      .i_confirm      (i_tps_confirm),
      .i_miss         (i_tps_miss),
      .i_frame_num_pos(i_tps_frame_num_pos),
      .i_phase_run    (i_phase_run),
      .o_frame_ref    (o_frame_ref),
      .o_status       (o_status)
  );

endmodule
