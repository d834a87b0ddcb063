// =============================================================================
// cdm_trk_centroid.sv : correlator centroid in the latest profile's frame
// =============================================================================

module cdm_trk_centroid
  import cdm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_ir_valid,
    input  logic                       i_ir_first,
    input  mode_e                      i_ir_mode,
    input  logic      [FFT_ADDR_W-1:0] i_ir_shift,
    input  centroid_t                  i_centroid,
    output centroid_t                  o_centroid
);

  localparam int unsigned POS_W = FFT_ADDR_W;
  localparam int unsigned VALUE_W = FFT_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Window shift of the latest profile
  // ---------------------------------------------------------------------------
  logic [POS_W-1:0] profile_shift_r;
  logic [POS_W-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      profile_shift_r <= '0;
      mask_r          <= POS_W'(NU_2K - 1);
    end else if (i_ir_valid && i_ir_first) begin
      profile_shift_r <= i_ir_shift;
      mask_r          <= (i_ir_mode == MODE_8K) ? POS_W'(NU_8K - 1) : POS_W'(NU_2K - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame step and framed value
  // ---------------------------------------------------------------------------
  // The centroid leads the profiles by several symbols, so a window jump can
  // lie between the frame it was placed in and the frame of the profiles that
  // are gathered with it. The value is therefore moved on every clock by the
  // step from its own W to the latest profile's shift, taken modulo Nu into
  // [-Nu/2, Nu/2).
  logic signed [VALUE_W-1:0] held_value_r;
  logic        [  POS_W-1:0] held_shift_r;
  logic        [  POS_W-1:0] step_mod_r;
  logic signed [VALUE_W-1:0] step_r;
  logic        [        3:0] valid_delay_r;
  logic signed [VALUE_W-1:0] framed_r;
  logic signed [VALUE_W-1:0] frame_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      held_value_r  <= '0;
      held_shift_r  <= '0;
      step_mod_r    <= '0;
      step_r        <= '0;
      valid_delay_r <= '0;
      framed_r      <= '0;
      frame_shift_r <= '0;
    end else begin
      if (i_centroid.valid) begin
        held_value_r <= i_centroid.value;
        held_shift_r <= POS_W'(i_centroid.shift);
      end

      step_mod_r <= (profile_shift_r - held_shift_r) & mask_r;
      step_r <= (step_mod_r > (mask_r >> 1)) ? $signed(
          VALUE_W'(step_mod_r)
      ) - $signed(
          VALUE_W'(mask_r) + VALUE_W'(1)
      ) : $signed(
          VALUE_W'(step_mod_r)
      );
      framed_r <= held_value_r + step_r;
      frame_shift_r <= (profile_shift_r > (mask_r >> 1)) ? $signed(
          VALUE_W'(profile_shift_r)
      ) - $signed(
          VALUE_W'(mask_r) + VALUE_W'(1)
      ) : $signed(
          VALUE_W'(profile_shift_r)
      );

      valid_delay_r <= {valid_delay_r[2:0], i_centroid.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  // The valid pulse is delayed until the framed value holds the new report.
  // The value then keeps following the profiles until the next report.
  always_comb begin
    o_centroid       = '0;
    o_centroid.valid = valid_delay_r[3];
    o_centroid.value = framed_r;
    o_centroid.shift = frame_shift_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_report_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_centroid.valid |=> !i_centroid.valid;
  endproperty
  a_report_spacing :
  assert property (p_report_spacing)
  else $error("cdm_trk_centroid: centroid reports on consecutive clocks");
`endif

endmodule
