// =============================================================================
// cdm_fft_ir_done.sv : proof model of the impulse-response done strobe
// =============================================================================

// The engine's done strobe is passed only while the memory is in its
// transform, as the FFT top gates it, and the tap payload is presented as
// zero while its strobe is low.
module cdm_fft_ir_done
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_req_valid,
    input  ir_req_beat_t               i_req,
    input  desc_t                      i_req_desc,
    input  logic                       i_symbol_done,
    output logic                       o_start,
    output mode_e                      o_mode,
    output mag_t                       o_input_max,
    output logic                       o_transform,
    input  logic                       i_done,
    input  logic         [  EXP_W-1:0] i_exponent,
    input  logic         [  BANKS-1:0] i_engine_en,
    input  logic         [  BANKS-1:0] i_engine_we,
    input  bank_addr_t                 i_engine_addr [BANKS],
    input  logic         [ WORD_W-1:0] i_engine_wdata[BANKS],
    output logic         [ WORD_W-1:0] o_engine_rdata[BANKS],
    output logic                       o_ir_valid,
    output ir_beat_t                   o_ir,
    output desc_t                      o_ir_desc,
    output logic         [COUNT_W-1:0] o_drop_count
);

  logic     done;
  ir_beat_t ir;

  // Done and tap rules
  assign done = i_done && o_transform;
  assign o_ir = o_ir_valid ? ir : '0;

  // Memory under proof
  cdm_fft_ir u_ir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_req_valid   (i_req_valid),
      .i_req         (i_req),
      .i_req_desc    (i_req_desc),
      .i_symbol_done (i_symbol_done),
      .o_start       (o_start),
      .o_mode        (o_mode),
      .o_input_max   (o_input_max),
      .o_transform   (o_transform),
      .i_done        (done),
      .i_exponent    (i_exponent),
      .i_engine_en   (i_engine_en),
      .i_engine_we   (i_engine_we),
      .i_engine_addr (i_engine_addr),
      .i_engine_wdata(i_engine_wdata),
      .o_engine_rdata(o_engine_rdata),
      .o_ir_valid    (o_ir_valid),
      .o_ir          (ir),
      .o_ir_desc     (o_ir_desc),
      .o_drop_count  (o_drop_count)
  );

endmodule
