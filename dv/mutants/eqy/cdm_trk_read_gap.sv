// =============================================================================
// cdm_trk_read_gap.sv : proof model of the reading check's tap gaps
// =============================================================================

// A tap strobe in the six clocks after a reset, clear, restart or rule move
// is dropped. A rule move is dropped on the clock of a tap or in the three
// clocks after one, and a restart on the clock of a tap or a rule move or in
// the five clocks after a tap. A restart or rule move in the six clocks after
// a reset, clear, restart or rule move is dropped too. The tracking unit
// presents none of these, so the dropped inputs change no trace that the
// unit can give the check.
module cdm_trk_read_gap
  import cdm_pkg::*;
#(
    parameter int unsigned POS_W   = FFT_ADDR_W,
    parameter int unsigned PLACE_W = FFT_ADDR_W + 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_restart,
    input  logic                      i_move,
    input  logic signed [PLACE_W-1:0] i_move_step,
    input  logic                      i_enable,
    input  logic        [        3:0] i_log2,
    input  logic        [        7:0] i_margin,
    input  logic        [  POS_W-1:0] i_mask,
    input  logic        [  POS_W-1:0] i_pre,
    input  logic signed [PLACE_W-1:0] i_start,
    input  logic                      i_tap_valid,
    input  logic                      i_tap_last,
    input  logic                      i_tap_above,
    input  logic        [       31:0] i_tap_power,
    input  logic signed [PLACE_W-1:0] i_tap_place,
    input  centroid_t                 i_centroid,
    output logic                      o_move,
    output logic signed [PLACE_W-1:0] o_offset,
    output reading_t                  o_reading
);

  localparam int unsigned QUIET = 6;
  localparam int unsigned TAP_HISTORY = 5;
  localparam int unsigned MOVE_HISTORY = 3;

  logic [      QUIET-1:0] event_seen_r;
  logic [TAP_HISTORY-1:0] tap_seen_r;
  logic                   tap_valid;
  logic                   restart;
  logic                   move;

  // Tap, restart and rule move rules
  assign tap_valid = i_tap_valid && (event_seen_r == '0);
  assign restart   = i_restart && !i_move && !i_tap_valid && (tap_seen_r == '0) &&
                     (event_seen_r == '0);
  assign move      = i_move && !i_tap_valid && (tap_seen_r[MOVE_HISTORY-1:0] == '0) &&
                     (event_seen_r == '0);

  // Both histories are plain shift registers of the inputs, so that the two
  // sides agree on them a few clocks into any induction trace.
  always_ff @(posedge i_clk) begin
    event_seen_r <= {event_seen_r[QUIET-2:0], !i_rst_n || i_clear || i_restart || i_move};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_seen_r <= '0;
    end else begin
      tap_seen_r <= {tap_seen_r[TAP_HISTORY-2:0], i_tap_valid};
    end
  end

  // Check under proof
  cdm_trk_read #(
      .POS_W  (POS_W),
      .PLACE_W(PLACE_W)
  ) u_read (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_restart  (restart),
      .i_move     (move),
      .i_move_step(i_move_step),
      .i_enable   (i_enable),
      .i_log2     (i_log2),
      .i_margin   (i_margin),
      .i_mask     (i_mask),
      .i_pre      (i_pre),
      .i_start    (i_start),
      .i_tap_valid(tap_valid),
      .i_tap_last (i_tap_last),
      .i_tap_above(i_tap_above),
      .i_tap_power(i_tap_power),
      .i_tap_place(i_tap_place),
      .i_centroid (i_centroid),
      .o_move     (o_move),
      .o_offset   (o_offset),
      .o_reading  (o_reading)
  );

endmodule
