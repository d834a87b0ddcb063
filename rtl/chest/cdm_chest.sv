// =============================================================================
// cdm_chest.sv : channel estimator
// =============================================================================

module cdm_chest
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    input  logic                             i_cell_valid,
    input  cell_beat_t                       i_cell,
    input  desc_t                            i_cell_desc,
    input  logic          [PILOT_SEED_W-1:0] i_pilot_seed,
    input  logic          [             1:0] i_interp_set,
    input  logic                             i_interp_force,
    input  logic          [       THR_W-1:0] i_interp_thr0,
    input  logic          [       THR_W-1:0] i_interp_thr1,
    input  logic          [       THR_W-1:0] i_interp_thr2,
    input  extent_t                          i_extent,
    input  logic          [             3:0] i_phase_run,
    input  cfg_req_t                         i_cfg_req,
    output cfg_rsp_t                         o_cfg_rsp,
    output pos_rd_req_t                      o_pos_cp_req,
    input  pos_rd_data_t                     i_pos_cp_data,
    output pos_rd_req_t                      o_pos_tps_req,
    input  pos_rd_data_t                     i_pos_tps_data,
    output logic                             o_est_valid,
    output est_beat_t                        o_est,
    output desc_t                            o_est_desc,
    output logic                             o_ir_req_valid,
    output ir_req_beat_t                     o_ir_req,
    output desc_t                            o_ir_req_desc,
    output chest_status_t                    o_status
);

  // ---------------------------------------------------------------------------
  // Common phase turned back
  // ---------------------------------------------------------------------------
  logic                            turned_valid;
  cell_beat_t                      turned_cell;
  cplx_t                           turned;
  logic       [COMMON_PHASE_W-1:0] bend_late;
  desc_t                           turned_desc;
  logic       [  PILOT_SEED_W-1:0] held_pilot_seed;
  logic       [         SET_W-1:0] held_interp_set;
  logic                            held_interp_force;
  logic       [         THR_W-1:0] held_interp_thr0;
  logic       [         THR_W-1:0] held_interp_thr1;
  logic       [         THR_W-1:0] held_interp_thr2;
  extent_t                         held_extent;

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
      .o_cell_valid  (turned_valid),
      .o_cell        (turned_cell),
      .o_turned      (turned),
      .o_bend_late   (bend_late),
      .o_cell_desc   (turned_desc),
      .o_pilot_seed  (held_pilot_seed),
      .o_interp_set  (held_interp_set),
      .o_interp_force(held_interp_force),
      .o_interp_thr0 (held_interp_thr0),
      .o_interp_thr1 (held_interp_thr1),
      .o_interp_thr2 (held_interp_thr2),
      .o_extent      (held_extent)
  );

  // ---------------------------------------------------------------------------
  // Classification, delay and time interpolation
  // ---------------------------------------------------------------------------
  logic               phase_decided;
  logic               phase_ok;
  logic               phase_moved;
  logic               phase_fail;
  logic         [1:0] phase_prev;
  logic               phase_busy;
  logic               restart;
  logic               energy_valid;
  energy_t            energy        [PILOT_PERIOD];
  logic               delay_push;
  delay_entry_t       delay_entry;
  logic               grid_valid;
  grid_beat_t         grid;
  logic               sym_push;
  sym_info_t          sym_info;
  logic               history_full;

  cdm_chest_input u_input (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_cell_valid   (turned_valid),
      .i_cell         (turned_cell),
      .i_turned       (turned),
      .i_bend_late    (bend_late),
      .i_cell_desc    (turned_desc),
      .i_pilot_seed   (held_pilot_seed),
      .i_interp_set   (held_interp_set),
      .i_interp_force (held_interp_force),
      .i_interp_thr0  (held_interp_thr0),
      .i_interp_thr1  (held_interp_thr1),
      .i_interp_thr2  (held_interp_thr2),
      .i_extent       (held_extent),
      .o_pos_cp_req   (o_pos_cp_req),
      .i_pos_cp_data  (i_pos_cp_data),
      .o_pos_tps_req  (o_pos_tps_req),
      .i_pos_tps_data (i_pos_tps_data),
      .i_phase_decided(phase_decided),
      .i_phase_ok     (phase_ok),
      .i_phase_moved  (phase_moved),
      .i_phase_prev   (phase_prev),
      .i_phase_busy   (phase_busy),
      .o_restart      (restart),
      .o_energy_valid (energy_valid),
      .o_energy       (energy),
      .o_delay_push   (delay_push),
      .o_delay_entry  (delay_entry),
      .o_grid_valid   (grid_valid),
      .o_grid         (grid),
      .o_sym_push     (sym_push),
      .o_sym_info     (sym_info),
      .o_ir_req_valid (o_ir_req_valid),
      .o_ir_req       (o_ir_req),
      .o_ir_req_desc  (o_ir_req_desc),
      .o_est_valid    (history_full)
  );

  // ---------------------------------------------------------------------------
  // Scattered-pilot phase
  // ---------------------------------------------------------------------------
  cdm_chest_phase u_phase (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_restart     (restart),
      .i_energy_valid(energy_valid),
      .i_energy      (energy),
      .i_phase_run   (i_phase_run),
      .o_decided     (phase_decided),
      .o_ok          (phase_ok),
      .o_fail        (phase_fail),
      .o_moved       (phase_moved),
      .o_phase       (phase_prev),
      .o_busy        (phase_busy)
  );

  // ---------------------------------------------------------------------------
  // Frequency interpolation and output
  // ---------------------------------------------------------------------------
  cdm_chest_freq u_freq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_grid_valid (grid_valid),
      .i_grid       (grid),
      .i_delay_push (delay_push),
      .i_delay_entry(delay_entry),
      .i_sym_push   (sym_push),
      .i_sym_info   (sym_info),
      .i_cfg_req    (i_cfg_req),
      .o_cfg_rsp    (o_cfg_rsp),
      .o_est_valid  (o_est_valid),
      .o_est        (o_est),
      .o_est_desc   (o_est_desc)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign o_status.pilot_phase_ok   = phase_ok;
  assign o_status.pilot_phase_fail = phase_fail;
  assign o_status.est_valid        = history_full;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_cell_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cell_valid |=> !i_cell_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_cell_spacing :
  assert property (p_cell_spacing)
  else $error("cdm_chest: cells closer than one carrier slot");
`endif

endmodule
