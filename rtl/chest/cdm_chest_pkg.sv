// =============================================================================
// cdm_chest_pkg.sv : channel estimator private types
// =============================================================================

package cdm_chest_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Pilot grid and history
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned H_FRAC_W      = 2;                        // fraction bits of grid values
  localparam int unsigned GRID_W        = SAMPLE_W + H_FRAC_W;
  localparam int unsigned GRID_LAST_2K  = (K_2K - 1) / PILOT_GRID;  // 568
  localparam int unsigned GRID_LAST_8K  = (K_8K - 1) / PILOT_GRID;  // 2272
  localparam int unsigned GRID_INDEX_W  = 12;
  localparam int unsigned HISTORY_DEPTH = GRID_LAST_8K + 1;
  localparam int unsigned HISTORY_FULL  = 7;                        // classified symbols, t - 3 to t + 3
  localparam int unsigned ENERGY_W      = 30;
  localparam int unsigned ENERGY_SHIFT  = 12;
  localparam int unsigned METRIC_W      = ENERGY_W + 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Data delay
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned DELAY_SLOTS      = 3;
  localparam int unsigned DELAY_DEPTH      = DELAY_SLOTS * K_8K;
  localparam int unsigned DELAY_ADDR_W     = 15;
  localparam int unsigned DELAY_FIFO_DEPTH = 64;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Frequency interpolator and its table
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned TAPS           = 16;
  localparam int unsigned TAP_INDEX_W    = 4;
  localparam int unsigned POSITIONS      = PILOT_GRID * (TAPS - 1) + 1;           // 46
  localparam int unsigned POSITION_W     = 6;
  localparam int unsigned WINDOW_BEFORE  = 7;                                     // grid values below the output carrier
  localparam int unsigned COEF_W         = 16;
  localparam int unsigned COEF_FRAC_W    = 13;
  localparam int unsigned SET_W          = 2;
  localparam int unsigned THR_W          = 13;                                    // set thresholds, samples
  localparam int unsigned SET_WORDS_LOG2 = 9;
  localparam int unsigned INTERP_WORDS   = (2 ** SET_W) * (2 ** SET_WORDS_LOG2);
  localparam int unsigned INTERP_ADDR_W  = SET_W + SET_WORDS_LOG2;
  localparam int unsigned CENTRE_W       = 16;                                    // fraction of Nu, 2^-16 per LSB
  localparam int unsigned CENTRE_SHIFT_2K = 5;                                    // samples to fractions of Nu
  localparam int unsigned CENTRE_SHIFT_8K = 3;
  localparam int unsigned NARROW_RUN     = 64;                                    // narrower extents in a row, symbols
  localparam int unsigned ANGLE_W        = 16;
  localparam int unsigned ACC_W          = 24;
  localparam int unsigned GRID_BUF_DEPTH = 64;
  localparam int unsigned GRID_PTR_W     = 8;
  localparam int unsigned SYM_FIFO_DEPTH = 4;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [GRID_W-1:0] re;
    logic signed [GRID_W-1:0] im;
  } grid_t;

  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    grid_t                value;
  } grid_beat_t;

  // Cell times the reference sign, 17 bits for -(-32768)
  typedef struct packed {
    logic signed [SAMPLE_W:0] re;
    logic signed [SAMPLE_W:0] im;
  } pilot_cell_t;

  typedef struct packed {
    cplx_t y;
    logic  continual;
    logic  tps;
  } delay_entry_t;

  typedef struct packed {
    desc_t                     desc;
    logic [1:0]                phase;
    logic [SET_W-1:0]          set;
    logic                      measured;  // centre from the measured extent
    logic [CENTRE_W-1:0]       centre;
    logic [COMMON_PHASE_W-1:0] common;    // bend b_t of the tracking unit
  } sym_info_t;

  typedef struct packed {
    desc_t                     desc;
    logic [1:0]                phase;
    logic [SET_W-1:0]          set;
    logic [CENTRE_W-1:0]       back_centre;  // minus the centre delay
    logic [COMMON_PHASE_W-1:0] back_common;  // minus b_t
  } out_sym_t;

  typedef logic [ENERGY_W-1:0] energy_t;

  typedef struct packed {
    desc_t                desc;
    logic [CARRIER_W-1:0] carrier;
    logic                 first;
    logic                 last;
    cell_e                cell_type;
    cplx_t                y;
  } est_tag_t;

  // ---------------------------------------------------------------------------
  // Position within the 12-carrier pilot pattern
  // ---------------------------------------------------------------------------
  function automatic logic on_grid(input logic [3:0] mod12);
    return (mod12 == 4'd0) || (mod12 == 4'd3) || (mod12 == 4'd6) || (mod12 == 4'd9);
  endfunction

  function automatic logic grid_ends(input logic [3:0] mod12);
    return (mod12 == 4'd2) || (mod12 == 4'd5) || (mod12 == 4'd8) || (mod12 == 4'd11);
  endfunction

  function automatic logic [1:0] offset_of(input logic [3:0] mod12);
    return (mod12 >= 4'd9) ? 2'd3 : (mod12 >= 4'd6) ? 2'd2 : (mod12 >= 4'd3) ? 2'd1 : 2'd0;
  endfunction

endpackage
