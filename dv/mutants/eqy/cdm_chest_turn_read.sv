// =============================================================================
// cdm_chest_turn_read.sv : proof model of the held force flag's reader
// =============================================================================

// The input stage of the estimator reads the held force flag only into the
// set of a symbol, on a cell that is valid and first at the turn's output.
// The model takes the flag at the same point and passes every other output on.
// The cell outputs leave through one register, which keeps the CORDIC's valid
// and tag pipelines inside the partition of the read flag.
module cdm_chest_turn_read
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_cell_valid,
    input  cell_beat_t                    i_cell,
    input  desc_t                         i_cell_desc,
    input  logic       [PILOT_SEED_W-1:0] i_pilot_seed,
    input  logic       [       SET_W-1:0] i_interp_set,
    input  logic                          i_interp_force,
    input  logic       [       THR_W-1:0] i_interp_thr0,
    input  logic       [       THR_W-1:0] i_interp_thr1,
    input  logic       [       THR_W-1:0] i_interp_thr2,
    input  extent_t                       i_extent,
    output logic                          o_cell_valid,
    output cell_beat_t                    o_cell,
    output cplx_t                         o_turned,
    output desc_t                         o_cell_desc,
    output logic       [PILOT_SEED_W-1:0] o_pilot_seed,
    output logic       [       SET_W-1:0] o_interp_set,
    output logic                          o_read_force,
    output logic       [       THR_W-1:0] o_interp_thr0,
    output logic       [       THR_W-1:0] o_interp_thr1,
    output logic       [       THR_W-1:0] o_interp_thr2,
    output extent_t                       o_extent
);

  logic       out_valid;
  cell_beat_t out_cell;
  logic       held_force;
  logic       read_force_r;

  cdm_chest_turn u_turn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_cell_valid  (i_cell_valid),
      .i_cell        (i_cell),
      .i_cell_desc   (i_cell_desc),
      .i_pilot_seed  (i_pilot_seed),
      .i_interp_set  (i_interp_set),
      .i_interp_force(i_interp_force),
      .i_interp_thr0 (i_interp_thr0),
      .i_interp_thr1 (i_interp_thr1),
      .i_interp_thr2 (i_interp_thr2),
      .i_extent      (i_extent),
      .o_cell_valid  (out_valid),
      .o_cell        (out_cell),
      .o_turned      (o_turned),
      .o_cell_desc   (o_cell_desc),
      .o_pilot_seed  (o_pilot_seed),
      .o_interp_set  (o_interp_set),
      .o_interp_force(held_force),
      .o_interp_thr0 (o_interp_thr0),
      .o_interp_thr1 (o_interp_thr1),
      .o_interp_thr2 (o_interp_thr2),
      .o_extent      (o_extent)
  );

  // Read point of the input stage
  always_ff @(posedge i_clk) begin
    if (out_valid && out_cell.first) begin
      read_force_r <= held_force;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cell_valid <= out_valid;
    o_cell       <= out_cell;
  end

  assign o_read_force = read_force_r;

endmodule
