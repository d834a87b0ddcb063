// =============================================================================
// cdm_chest_turn.sv : cells turned back by the common-phase bend
// =============================================================================

module cdm_chest_turn
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_cell_valid,
    input  cell_beat_t                      i_cell,
    input  desc_t                           i_cell_desc,
    input  logic       [  PILOT_SEED_W-1:0] i_pilot_seed,
    input  logic       [         SET_W-1:0] i_interp_set,
    input  logic                            i_interp_force,
    input  logic       [         THR_W-1:0] i_interp_thr0,
    input  logic       [         THR_W-1:0] i_interp_thr1,
    input  logic       [         THR_W-1:0] i_interp_thr2,
    input  extent_t                         i_extent,
    output logic                            o_cell_valid,
    output cell_beat_t                      o_cell,
    output cplx_t                           o_turned,
    output logic       [COMMON_PHASE_W-1:0] o_bend_late,
    output desc_t                           o_cell_desc,
    output logic       [  PILOT_SEED_W-1:0] o_pilot_seed,
    output logic       [         SET_W-1:0] o_interp_set,
    output logic                            o_interp_force,
    output logic       [         THR_W-1:0] o_interp_thr0,
    output logic       [         THR_W-1:0] o_interp_thr1,
    output logic       [         THR_W-1:0] o_interp_thr2,
    output extent_t                         o_extent
);

  localparam int unsigned TURN_ITER = 16;
  localparam int unsigned TURN_LATENCY = TURN_ITER + 5;
  localparam int unsigned TAG_W = $bits(cell_beat_t);
  localparam int unsigned TURN_OUT_W = SAMPLE_W + 1;

  function automatic sample_t saturate(input logic signed [TURN_OUT_W-1:0] value);
    if (value > TURN_OUT_W'(2 ** (SAMPLE_W - 1) - 1)) return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    if (value < -TURN_OUT_W'(2 ** (SAMPLE_W - 1))) return sample_t'(-(2 ** (SAMPLE_W - 1)));
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs sampled with first
  // ---------------------------------------------------------------------------
  // They are held from the input first until the symbol's cells have left the
  // CORDIC, which takes fewer clocks than the spacing of two cells.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_cell_desc    <= '0;
      o_pilot_seed   <= '0;
      o_interp_set   <= '0;
      o_interp_force <= 1'b0;
      o_interp_thr0  <= '0;
      o_interp_thr1  <= '0;
      o_interp_thr2  <= '0;
      o_extent       <= '0;
    end else if (i_cell_valid && i_cell.first) begin
      o_cell_desc    <= i_cell_desc;
      o_pilot_seed   <= i_pilot_seed;
      o_interp_set   <= i_interp_set;
      o_interp_force <= i_interp_force;
      o_interp_thr0  <= i_interp_thr0;
      o_interp_thr1  <= i_interp_thr1;
      o_interp_thr2  <= i_interp_thr2;
      o_extent       <= i_extent;
    end
  end

  // ---------------------------------------------------------------------------
  // Bend of symbol s - 3
  // ---------------------------------------------------------------------------
  // The output holds from the input first of s until that of s + 1, so it is
  // steady when the turned first cell of s starts the symbol downstream.
  logic [COMMON_PHASE_W-1:0] bend_hist_r[DELAY_SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_bend_late <= '0;
      for (int index = 0; index < DELAY_SLOTS; index++) begin
        bend_hist_r[index] <= '0;
      end
    end else if (i_cell_valid && i_cell.first) begin
      o_bend_late    <= bend_hist_r[DELAY_SLOTS-1];
      bend_hist_r[0] <= i_cell.common_phase;
      for (int index = 1; index < DELAY_SLOTS; index++) begin
        bend_hist_r[index] <= bend_hist_r[index-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Turn by +b_s
  // ---------------------------------------------------------------------------
  logic                         turned_valid;
  logic signed [TURN_OUT_W-1:0] turned_re;
  logic signed [TURN_OUT_W-1:0] turned_im;
  logic        [     TAG_W-1:0] turned_tag;

  // verilator lint_off PINCONNECTEMPTY
  // The angle output is not needed.
  cdm_cordic #(
      .DATA_W (SAMPLE_W),
      .ANGLE_W(COMMON_PHASE_W),
      .ITER   (TURN_ITER),
      .TAG_W  (TAG_W),
      .OUT_W  (TURN_OUT_W)
  ) u_turn (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (i_cell_valid),
      .i_vector(1'b0),
      .i_x     (i_cell.data.re),
      .i_y     (i_cell.data.im),
      .i_angle (i_cell.common_phase),
      .i_tag   (i_cell),
      .o_valid (turned_valid),
      .o_x     (turned_re),
      .o_y     (turned_im),
      .o_angle (),
      .o_tag   (turned_tag)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_cell_valid = turned_valid;
  assign o_cell       = cell_beat_t'(turned_tag);
  assign o_turned.re  = saturate(turned_re);
  assign o_turned.im  = saturate(turned_im);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TURN_LATENCY < CARRIER_SLOT)
    else $error("cdm_chest_turn: CORDIC latency reaches the cell spacing");
  end

  // A first cell at the input while the last symbol's cells are still
  // turning would change the held inputs under them.
  property p_held_inputs;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_cell_valid && i_cell.first) |=> !turned_valid [* TURN_LATENCY - 1];
  endproperty
  a_held_inputs :
  assert property (p_held_inputs)
  else $error("cdm_chest_turn: new symbol while cells are turning");
`endif

endmodule
