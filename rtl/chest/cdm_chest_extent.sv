// =============================================================================
// cdm_chest_extent.sv : held extent for the interpolator set and centre
// =============================================================================

module cdm_chest_extent
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_update,
    input  mode_e                  i_mode,
    input  extent_t                i_extent,
    input  logic    [   THR_W-1:0] i_interp_thr0,
    input  logic    [   THR_W-1:0] i_interp_thr1,
    input  logic    [   THR_W-1:0] i_interp_thr2,
    output logic                   o_valid,
    output logic    [   SET_W-1:0] o_set,
    output logic    [CENTRE_W-1:0] o_centre
);

  localparam int unsigned WIDTH_W = CENTRE_W + 2;
  localparam int unsigned REACH_W = WIDTH_W + 2;
  localparam int unsigned RUN_W = $clog2(NARROW_RUN);
  localparam logic [REACH_W-1:0] HALF_NU = REACH_W'(2 ** (CENTRE_W - 1));

  // Extent widths and thresholds in 2^-16 Nu
  function automatic logic [SET_W-1:0] set_of(
      input logic [REACH_W-1:0] width, input logic [THR_W-1:0] thr0, input logic [THR_W-1:0] thr1,
      input logic [THR_W-1:0] thr2, input mode_e mode);
    logic [REACH_W-1:0] scaled[3];
    scaled[0] = (mode == MODE_8K) ? REACH_W'(thr0) << CENTRE_SHIFT_8K
                                  : REACH_W'(thr0) << CENTRE_SHIFT_2K;
    scaled[1] = (mode == MODE_8K) ? REACH_W'(thr1) << CENTRE_SHIFT_8K
                                  : REACH_W'(thr1) << CENTRE_SHIFT_2K;
    scaled[2] = (mode == MODE_8K) ? REACH_W'(thr2) << CENTRE_SHIFT_8K
                                  : REACH_W'(thr2) << CENTRE_SHIFT_2K;
    return SET_W'(width > scaled[0]) + SET_W'(width > scaled[1]) + SET_W'(width > scaled[2]);
  endfunction

  typedef struct packed {
    logic                valid;
    logic                reread;
    logic [SET_W-1:0]    set;
    logic [CENTRE_W-1:0] centre;
    logic [CENTRE_W-1:0] first;
    logic [WIDTH_W-1:0]  width;
  } measured_t;

  // ---------------------------------------------------------------------------
  // Held extent
  // ---------------------------------------------------------------------------
  logic                       held_valid_r;
  logic      [     SET_W-1:0] held_set_r;
  logic      [  CENTRE_W-1:0] held_first_r;
  logic      [   WIDTH_W-1:0] held_width_r;
  logic      [     RUN_W-1:0] run_r;

  // ---------------------------------------------------------------------------
  // Measured extent in the rotated frame
  // ---------------------------------------------------------------------------
  measured_t                  measured_1;
  measured_t                  measured_2;
  measured_t                  measured_3;
  measured_t                  measured_4;
  measured_t                  measured_5;
  measured_t                  measured_6;
  measured_t                  measured_7;
  logic      [FFT_ADDR_W-1:0] rotated_centre;
  logic      [  CENTRE_W-1:0] measured_centre_1;
  logic      [   WIDTH_W-1:0] measured_width_1;

  assign rotated_centre = FFT_ADDR_W'(i_extent.centre) - i_extent.shift;
  assign measured_centre_1 = (i_mode == MODE_8K) ? CENTRE_W'(rotated_centre) << CENTRE_SHIFT_8K
                                                 : CENTRE_W'(rotated_centre) << CENTRE_SHIFT_2K;
  assign measured_width_1 = (i_mode == MODE_8K) ? WIDTH_W'(i_extent.span) << CENTRE_SHIFT_8K
                                                : WIDTH_W'(i_extent.span) << CENTRE_SHIFT_2K;

  always_ff @(posedge i_clk) begin
    measured_1.valid <= i_extent.valid;
    measured_1.reread <= i_extent.reread;
    measured_1.set    <= SET_W'(THR_W'(i_extent.span) > i_interp_thr0)
                         + SET_W'(THR_W'(i_extent.span) > i_interp_thr1)
                         + SET_W'(THR_W'(i_extent.span) > i_interp_thr2);
    measured_1.centre <= measured_centre_1;
    measured_1.first <= '0;
    measured_1.width <= measured_width_1;

    measured_2 <= measured_1;
    measured_2.first <= measured_1.centre - CENTRE_W'(measured_1.width >> 1);
  end

  // ---------------------------------------------------------------------------
  // Union with the held extent
  // ---------------------------------------------------------------------------
  // Edges are taken relative to the held first edge, the measured one folded
  // into -Nu/2 .. Nu/2 - 1.
  logic signed [CENTRE_W-1:0] offset_3;
  logic signed [ REACH_W-1:0] reach_4;
  logic signed [ REACH_W-1:0] low_4;
  logic signed [ REACH_W-1:0] high_5;
  logic signed [ REACH_W-1:0] low_5;
  logic        [ REACH_W-1:0] union_width_6;
  logic        [CENTRE_W-1:0] union_first_6;
  logic        [ WIDTH_W-1:0] union_width_7;
  logic        [CENTRE_W-1:0] union_first_7;
  logic        [CENTRE_W-1:0] union_centre_7;
  logic        [   SET_W-1:0] union_set_7;
  logic                       union_wide_7;

  always_ff @(posedge i_clk) begin
    measured_3 <= measured_2;
    offset_3 <= measured_2.first - held_first_r;

    measured_4 <= measured_3;
    reach_4 <= REACH_W'(offset_3) + REACH_W'(measured_3.width);
    low_4 <= (offset_3 < 0) ? REACH_W'(offset_3) : '0;

    measured_5 <= measured_4;
    high_5 <= (reach_4 > $signed(REACH_W'(held_width_r))) ? reach_4 : REACH_W'(held_width_r);
    low_5 <= low_4;

    measured_6 <= measured_5;
    union_width_6 <= high_5 - low_5;
    union_first_6 <= held_first_r + CENTRE_W'(low_5);

    measured_7 <= measured_6;
    union_width_7 <= WIDTH_W'(union_width_6);
    union_first_7 <= union_first_6;
    union_centre_7 <= union_first_6 + CENTRE_W'(union_width_6 >> 1);
    union_set_7 <= set_of(union_width_6, i_interp_thr0, i_interp_thr1, i_interp_thr2, i_mode);
    union_wide_7 <= (union_width_6 >= HALF_NU);
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  logic narrower;
  logic take_union;

  // The held extent of an old reading is dropped at once, because a reading
  // move places some paths a whole profile period away.
  assign narrower   = held_valid_r && !measured_7.reread && (measured_7.set < held_set_r);
  assign take_union = narrower && (run_r != RUN_W'(NARROW_RUN - 1)) && !union_wide_7;

  assign o_valid    = measured_7.valid;
  assign o_set      = !measured_7.valid ? '1 : take_union ? union_set_7 : measured_7.set;
  assign o_centre   = take_union ? union_centre_7 : measured_7.centre;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_valid_r <= 1'b0;
      run_r        <= '0;
    end else if (i_update) begin
      held_valid_r <= measured_7.valid;
      run_r        <= (measured_7.valid && take_union) ? run_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_update) begin
      held_first_r <= take_union ? union_first_7 : measured_7.first;
      held_width_r <= take_union ? union_width_7 : measured_7.width;
    end
    held_set_r <= set_of(
        REACH_W'(held_width_r), i_interp_thr0, i_interp_thr1, i_interp_thr2, i_mode
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_union_covers;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_update && measured_7.valid && take_union) |-> (union_set_7 >= measured_7.set);
  endproperty
  a_union_covers :
  assert property (p_union_covers)
  else $error("cdm_chest_extent: held union narrower than the measured extent");
`endif

endmodule
