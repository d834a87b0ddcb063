// =============================================================================
// cdm_pkg.sv : shared types, widths and constants
// =============================================================================

package cdm_pkg;

  // Constants serve every unit and the testbenches, so a build leaves some unused
  // verilator lint_off UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // Clock and rates
  // ---------------------------------------------------------------------------
  localparam int unsigned ADC_PERIOD = 9;  // clocks per ADC sample
  localparam int unsigned FARROW_SLOT = 16;  // minimum clocks between Farrow outputs
  localparam int unsigned BB_SLOT = 32;  // minimum clocks between baseband samples
  localparam int unsigned CARRIER_SLOT = 32;  // clocks per carrier after the FFT
  localparam int unsigned BANK_WAIT_MAX = 16;  // longest wait for a table bank cycle

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ADC_W = 12;
  localparam int unsigned AGC_GAIN_W = 12;
  localparam int unsigned SAMPLE_W = 16;  // baseband and FFT component
  localparam int unsigned COMMON_PHASE_W = 16;  // common-phase bend, 2^-16 turn
  localparam int unsigned ACQ_SAMPLE_W = 8;  // correlator component
  localparam int unsigned CARRIER_W = 13;  // carrier index 0 to 6816
  localparam int unsigned BIN_W = 14;  // signed bin index, -8 to 6824
  localparam int unsigned FFT_ADDR_W = 13;  // Nu up to 8192
  localparam int unsigned CSI_W = 8;  // unsigned, 64 is the running mean
  localparam int unsigned SOFT_W = 5;  // soft metric, -15 to +15
  localparam int unsigned SYM_IDX_W = 7;  // symbol index in the frame
  localparam int unsigned SEQ_W = 8;  // symbol sequence number
  localparam int unsigned BB_COUNT_W = 32;  // baseband sample counter
  localparam int unsigned NCO_WORD_W = 24;  // carrier spacings, Q8.16 signed
  localparam int unsigned NCO_FRAC_W = 16;
  localparam int unsigned SFO_WORD_W = 16;  // sampling offset, 2^-24 per LSB
  localparam int unsigned SFO_FRAC_W = 24;
  localparam int unsigned COUNT_W = 32;  // status counters
  localparam int unsigned DATA_CELL_W = 13;  // data-cell index q
  localparam int unsigned GAIN_RATIO_W = 16;  // in-band gain ratio, Q2.14
  localparam int unsigned GAIN_RATIO_FRAC_W = 14;

  // ---------------------------------------------------------------------------
  // Fixed scales
  // ---------------------------------------------------------------------------
  // A unit-power data cell has RMS 2^-3 of full scale at the FFT output.
  localparam int signed CELL_UNIT = 4096;  // unit cell, channel gain 1.0, z = 1.0
  localparam int unsigned CELL_UNIT_LOG2 = 12;
  localparam int unsigned CSI_UNIT = 64;  // CSI of a carrier at the running mean
  localparam int signed SOFT_MAX = 15;
  localparam int unsigned SOFT_FRAC_W = 2;  // soft LSB is 1/4 of an ASK unit

  // ---------------------------------------------------------------------------
  // OFDM parameters
  // ---------------------------------------------------------------------------
  localparam int unsigned NU_2K = 2048;
  localparam int unsigned NU_8K = 8192;
  localparam int unsigned K_2K = 1705;
  localparam int unsigned K_8K = 6817;
  localparam int unsigned DATA_CELLS_2K = 1512;
  localparam int unsigned DATA_CELLS_8K = 6048;
  localparam int unsigned CP_COUNT_2K = 45;
  localparam int unsigned CP_COUNT_8K = 177;
  localparam int unsigned TPS_COUNT_2K = 17;
  localparam int unsigned TPS_COUNT_8K = 68;
  localparam int unsigned CP_COUNT_MAX = CP_COUNT_8K;
  localparam int unsigned TPS_COUNT_MAX = TPS_COUNT_8K;
  localparam int unsigned CP_IDX_W = 8;
  localparam int unsigned SYMBOLS_PER_FRAME = 68;
  localparam int unsigned PILOT_SPACING = 12;  // scattered pilots within one symbol
  localparam int unsigned PILOT_GRID = 3;  // Dk
  localparam int unsigned PILOT_PERIOD = 4;  // Ds
  localparam int unsigned INT_SEARCH_SPAN = 8;  // integer search, -8 to +8 spacings
  localparam int unsigned BLOCK_CELLS = 126;  // bit interleaver block
  localparam int unsigned PACKET_BYTES = 188;
  localparam int unsigned CODEWORD_BYTES = 204;
  localparam int unsigned PACKETS_PER_GROUP = 8;
  localparam int unsigned PILOT_SEED_W = 11;  // X^11 + X^2 + 1
  localparam int unsigned ED_SEED_W = 15;  // 1 + X^14 + X^15
  localparam int unsigned TPS_SYNC_W = 16;
  localparam int unsigned TPS_BITS = 67;

  // ---------------------------------------------------------------------------
  // Transmission parameters
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    MODE_2K = 1'b0,
    MODE_8K = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    GUARD_1_32 = 2'd0,
    GUARD_1_16 = 2'd1,
    GUARD_1_8  = 2'd2,
    GUARD_1_4  = 2'd3
  } guard_e;

  // 2'd3 is illegal
  typedef enum logic [1:0] {
    CONST_QPSK  = 2'd0,
    CONST_16QAM = 2'd1,
    CONST_64QAM = 2'd2
  } const_e;

  // 3'd5 to 3'd7 are illegal
  typedef enum logic [2:0] {
    RATE_1_2 = 3'd0,
    RATE_2_3 = 3'd1,
    RATE_3_4 = 3'd2,
    RATE_5_6 = 3'd3,
    RATE_7_8 = 3'd4
  } rate_e;

  typedef enum logic [1:0] {
    BW_8MHZ = 2'd0,
    BW_7MHZ = 2'd1,
    BW_6MHZ = 2'd2,
    BW_5MHZ = 2'd3
  } bandwidth_e;

  typedef enum logic [1:0] {
    CELL_DATA      = 2'd0,
    CELL_SCATTERED = 2'd1,
    CELL_CONTINUAL = 2'd2,
    CELL_TPS       = 2'd3
  } cell_e;

  typedef enum logic [0:0] {
    PASS_PILOT   = 1'b0,
    PASS_CARRIER = 1'b1
  } pass_e;

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } cplx_t;

  // ---------------------------------------------------------------------------
  // Symbol descriptor
  // ---------------------------------------------------------------------------
  // Stamped by the window generator and carried beside every beat of a symbol.
  typedef struct packed {
    mode_e                 mode;
    guard_e                guard;
    const_e                constellation;
    rate_e                 rate;
    logic [SYM_IDX_W-1:0]  sym_idx;         // modulo 68 with frame_sync, else modulo 4
    logic                  frame_sync;
    logic                  pilot_phase_ok;  // sym_idx modulo 4 is known
    logic [SEQ_W-1:0]      seq;             // one more than the previous window
    logic                  seq_break;       // symbols were lost before this one
    logic [FFT_ADDR_W-1:0] win_shift;       // accumulated window shift W, modulo Nu
    logic                  est_valid;       // channel estimate history is full
    logic                  gain_step;       // first symbol at a new in-band gain
    logic [GAIN_RATIO_W-1:0] gain_ratio;    // new over old gain, 2^-14 per LSB
    logic [GAIN_RATIO_W-1:0] gain_inverse;  // old over new gain, 2^-14 per LSB
  } desc_t;

  localparam int unsigned DESC_W = $bits(desc_t);

  // ---------------------------------------------------------------------------
  // Unit-boundary streams
  // ---------------------------------------------------------------------------
  // Window generator to FFT, one sample per beat, Nu beats per symbol
  typedef struct packed {
    logic  first;
    cplx_t data;
  } win_beat_t;

  // FFT output, both passes
  typedef struct packed {
    pass_e                   pass;
    logic                    first;
    logic                    last;
    logic signed [BIN_W-1:0] carrier;  // k, or p + m in the widened pre-pass
    cplx_t                   data;
  } bin_beat_t;

  // Rotated carriers, tracking to channel estimator, K beats per symbol
  typedef struct packed {
    logic                      first;
    logic                      last;
    logic [CARRIER_W-1:0]      carrier;
    cplx_t                     data;
    logic [COMMON_PHASE_W-1:0] common_phase;  // bend b_s, 2^-16 turn
  } cell_beat_t;

  // One 16-bit word for each frequency interpolator coefficient set
  localparam int unsigned INTERP_SETS = 4;
  typedef logic [INTERP_SETS-1:0][15:0] set_words_t;

  // Channel estimator to equalizer, K beats per symbol
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [CARRIER_W-1:0] carrier;
    cell_e                cell_type;
    cplx_t                y;
    cplx_t                h;
    logic [1:0]           interp_set;  // coefficient set of h
  } est_beat_t;

  // Equalizer to symbol deinterleaver, data cells only, in ascending carrier order
  typedef struct packed {
    logic             first;
    logic             last;
    cplx_t            z;
    logic [CSI_W-1:0] csi;
  } eq_beat_t;

  // Equalizer to TPS decoder
  typedef struct packed {
    logic  first;
    logic  last;
    cplx_t y;
  } tps_beat_t;

  // Depunctured pairs, demapper to Viterbi, valid/ready
  typedef logic signed [SOFT_W-1:0] soft_t;

  typedef struct packed {
    logic  restart;  // first pair after a sequence break
    soft_t soft_x;   // G1 = 171 branch
    soft_t soft_y;   // G2 = 133 branch
    logic  erase_x;
    logic  erase_y;
  } pair_beat_t;

  // Impulse-response request, channel estimator to FFT, pilot-grid values in
  // ascending carrier order, every second symbol
  localparam int unsigned IR_ADDR_W = 12;  // 4096-word impulse-response memory

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [IR_ADDR_W-1:0] addr;
    cplx_t                data;
  } ir_req_beat_t;

  // Impulse response, FFT to tracking and measurement, taps in ascending order
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [IR_ADDR_W-1:0] tap;
    cplx_t                data;
  } ir_beat_t;

  // Measured channel extent, tracking to channel estimator, baseband samples
  typedef struct packed {
    logic                       valid;
    logic signed [FFT_ADDR_W:0] centre;  // middle of the extent, window frame
    logic [FFT_ADDR_W-1:0]      span;    // last tap minus first tap
    logic [FFT_ADDR_W-1:0]      shift;   // W of the window of that frame
    logic                       reread;  // first extent after a reading move
  } extent_t;

  // Frame position, TPS decoder to equalizer: the symbol with sequence number
  // seq is symbol idx of its frame
  typedef struct packed {
    logic                 valid;  // frame sync held
    logic [SEQ_W-1:0]     seq;
    logic [SYM_IDX_W-1:0] idx;
  } frame_ref_t;

  // Decoded bits, Viterbi to outer decoder
  typedef struct packed {
    logic restart;     // first bit after a sequence break or flush
    logic near_erase;  // within ERASE_MARGIN bits of a fully erased pair
    logic bit_value;
  } bit_beat_t;

  // ---------------------------------------------------------------------------
  // Configuration bus to the table banks
  // ---------------------------------------------------------------------------
  localparam int unsigned TABLE_ADDR_W = 13;

  typedef enum logic [2:0] {
    TABLE_HQ_2K       = 3'd0,
    TABLE_HQ_8K       = 3'd1,
    TABLE_PERM_QPSK   = 3'd2,
    TABLE_PERM_16QAM  = 3'd3,
    TABLE_PERM_64QAM  = 3'd4,
    TABLE_INTERP      = 3'd5,
    TABLE_CARRIER_MER = 3'd6,
    TABLE_CAPTURE     = 3'd7
  } table_e;

  // A request is held until the bank returns ready, at most 16 clocks later.
  typedef struct packed {
    logic                    valid;
    logic                    write;
    table_e                  table_id;
    logic [TABLE_ADDR_W-1:0] addr;
    logic [31:0]             wdata;
  } cfg_req_t;

  typedef struct packed {
    logic        ready;  // one clock, completes the request
    logic [31:0] rdata;  // valid with ready on a read
  } cfg_rsp_t;

  // ---------------------------------------------------------------------------
  // Pilot position tables
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    LIST_CONTINUAL = 1'b0,
    LIST_TPS       = 1'b1
  } pos_list_e;

  // Read port into the position lists, data one clock after the request
  typedef struct packed {
    mode_e               mode;
    pos_list_e           list;
    logic [CP_IDX_W-1:0] index;
  } pos_rd_req_t;

  typedef logic [CARRIER_W-1:0] pos_rd_data_t;

  typedef enum logic [1:0] {
    POS_PORT_FFT       = 2'd0,
    POS_PORT_CHEST_CP  = 2'd1,
    POS_PORT_CHEST_TPS = 2'd2
  } pos_port_e;

  localparam int unsigned POS_PORTS = 3;


  // ---------------------------------------------------------------------------
  // Loop filter settings, one set per tracking loop
  // ---------------------------------------------------------------------------
  localparam int unsigned GAIN_SHIFT_W = 4;  // gain 2^-n, 15 turns the term off
  localparam int unsigned LOOP_THR_W = 16;
  localparam int unsigned LOOP_COUNT_W = 8;

  typedef struct packed {
    logic [GAIN_SHIFT_W-1:0] acq_kp;
    logic [GAIN_SHIFT_W-1:0] acq_ki;
    logic [GAIN_SHIFT_W-1:0] acq_kr;
    logic [GAIN_SHIFT_W-1:0] trk_kp;
    logic [GAIN_SHIFT_W-1:0] trk_ki;
    logic [GAIN_SHIFT_W-1:0] trk_kr;
    logic [LOOP_THR_W-1:0]   lock_thr;
    logic [LOOP_COUNT_W-1:0] lock_count;
  } loop_cfg_t;

  // Tracking error accumulation and locked detector filter of one loop
  localparam int unsigned DET_SHIFT_W = 4;
  localparam int unsigned DOPPLER_W = 16;

  typedef struct packed {
    logic [DET_SHIFT_W-1:0] acc_log2;     // leak of the accumulated products, 2^-n
    logic [DET_SHIFT_W-1:0] window_log2;  // locked detector filter, 2^-n
  } det_cfg_t;

  // ---------------------------------------------------------------------------
  // Register fields seen by the units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // transmission
    mode_e      mode;
    guard_e     guard;
    bandwidth_e bandwidth;
    const_e     constellation;
    rate_e      rate;
    logic       auto_mode;      // mode and guard from the correlator

    // front end
    logic [11:0]           agc_target;       // ADC power, 1/16 dB per LSB from full scale
    logic [3:0]            agc_window_log2;
    logic [3:0]            agc_gain_shift;
    logic [7:0]            agc_lock_band;    // 1/16 dB per LSB
    logic [AGC_GAIN_W-1:0] agc_gain_init;
    logic                  agc_hold;
    logic [3:0]            dc_shift;         // DC removal time constant
    logic [11:0]           bb_target;        // in-band RMS after the channel filter

    // acquisition
    logic [7:0] acq_edge_frac;  // leading-edge level, 1/256 of the peak
    logic [3:0] acq_confirm;    // consistent periods to win
    logic [7:0] acq_margin;     // winner over runner-up, 1/16 per LSB
    logic [3:0] acq_avg_log2;   // phasor average length
    logic [7:0] int_ratio;      // integer search, best over second, 1/16 per LSB

    // lock conditions
    logic       need_frame;  // SYNC also waits for TPS frame sync
    logic [2:0] loop_wait;   // loop lock detectors, bit 0 carrier, 1 sampling, 2 timing

    // tracking loops and extent
    loop_cfg_t  car_cfg;
    loop_cfg_t  sam_cfg;
    loop_cfg_t  tim_cfg;
    logic [7:0] tim_level;     // extent level, 1/256 of the peak tap power
    logic [3:0] tim_max_step;  // largest window move per profile, samples
    logic [3:0] tim_hold;      // profiles an extent edge is held
    logic [7:0] tim_forget;    // profiles without the first path before the anchor moves later
    logic [3:0] tim_read_log2;    // centroid reading over 2^n symbols, 0 off
    logic [7:0] tim_read_margin;  // samples at the 2K scale

    // channel estimator
    logic [PILOT_SEED_W-1:0] pilot_seed;
    logic [1:0]              interp_set;
    logic                    interp_force;  // interp_set instead of the measured extent
    logic [3:0]              phase_run;     // disagreeing symbols that drop the pilot phase
    logic [CARRIER_W-1:0]    interp_thr0;   // extent thresholds, samples
    logic [CARRIER_W-1:0]    interp_thr1;
    logic [CARRIER_W-1:0]    interp_thr2;

    // measurement and capture
    logic [3:0]           mer_avg_log2;
    logic [3:0]           mer_carrier_log2;
    logic                 mer_decision_corr;      // decision-bias removal
    logic signed [15:0]   mer_corr_qpsk;          // 1/256 dB
    logic signed [15:0]   mer_corr_16qam;
    logic signed [15:0]   mer_corr_64qam;
    set_words_t           est_noise_db;           // 1/256 dB, signed
    set_words_t           est_noise_scale;        // 2^-15 per LSB
    logic [1:0]           capture_kind;
    logic [7:0]           capture_stride;
    logic [CARRIER_W-1:0] capture_start_carrier;

    // Viterbi and outer decoder
    logic [4:0]           ber_window_log2;  // bits per BER window
    logic [3:0]           sync_confirm;
    logic [3:0]           sync_other;  // confirmations of another phase that lose sync
    logic [7:0]           sync_hold;   // packets without a sync byte that lose sync, 4 per LSB
    logic [ED_SEED_W-1:0] ed_seed;

    // TPS
    logic [TPS_SYNC_W-1:0] tps_sync_word;
    logic [3:0]            tps_confirm;        // frames with a sync word match to gain sync
    logic [3:0]            tps_miss;           // frames without a match to lose sync
    logic [SYM_IDX_W-1:0]  tps_frame_num_pos;

    // statistics
    logic [15:0] stat_symbols;  // window, FFT windows

    // Doppler classes
    det_cfg_t   car_det;
    det_cfg_t   sam_det;
    logic [3:0] doppler_avg_log2;  // coherence sums over 2^n symbols
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Unit status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  agc_lock;
    logic [AGC_GAIN_W-1:0] agc_gain;
    logic [COUNT_W-1:0]    clip_count;
    logic [11:0]           adc_power;   // 1/16 dB per LSB below full scale
  } fe_status_t;

  typedef struct packed {
    logic              found;        // timing and mode decided
    mode_e             mode;
    guard_e            guard;
    logic              int_done;
    logic signed [4:0] int_offset;   // spacings
    logic              int_fail;     // ratio test failed
    logic              mode_change;  // monitor saw another mode or guard
  } acq_status_t;

  typedef struct packed {
    logic [COUNT_W-1:0] overrun_count;
    logic [COUNT_W-1:0] ir_drop_count;  // impulse-response requests dropped
  } fft_status_t;

  typedef struct packed {
    logic pilot_phase_ok;
    logic pilot_phase_fail;  // a run of disagreeing symbols dropped the phase
    logic est_valid;
  } chest_status_t;

  typedef struct packed {
    logic [COUNT_W-1:0] erased_count;  // symbols with the wrong data-cell count
  } sdm_status_t;

  typedef struct packed {
    logic [COUNT_W-1:0] ber_errors;    // channel bit errors in the last window
    logic [COUNT_W-1:0] ber_bits;      // compared bits in the last window
    logic               ber_done;      // one-clock pulse, window complete
    logic [COUNT_W-1:0] total_errors;  // running channel bit errors since flush
    logic [COUNT_W-1:0] total_bits;    // running compared bits since flush
  } vit_status_t;

  typedef struct packed {
    logic               sync;
    logic               delivering;       // a packet has left since sync was gained
    logic [COUNT_W-1:0] packet_count;
    logic [COUNT_W-1:0] corrected_bytes;
    logic [COUNT_W-1:0] corrected_bits;
    logic [COUNT_W-1:0] uncorrectable;
    logic [COUNT_W-1:0] drop_count;       // packets dropped at the full FIFO
    logic               drop_pulse;
  } outer_status_t;

  typedef struct packed {
    logic                frame_sync;
    logic                superframe_sync;
    logic [1:0]          frame_number;
    logic                phase_mismatch;   // a run of frame positions against pilot phase
    logic                frame_pulse;      // one clock, bits latched
    logic [TPS_BITS-1:0] bits;             // s1 in bit 0
    logic [COUNT_W-1:0]  frame_count;
  } tps_status_t;

  // Correlator centroid, one clock per gathered reading, samples in the
  // window frame, with the window shift W that placed it there
  typedef struct packed {
    logic                       valid;
    logic signed [FFT_ADDR_W:0] value;
    logic signed [FFT_ADDR_W:0] shift;
  } centroid_t;

  typedef struct packed {
    logic                       valid;
    logic [7:0]                 moves;
    logic signed [FFT_ADDR_W:0] centroid;
  } reading_t;

  typedef struct packed {
    logic                         car_lock;
    logic                         sam_lock;
    logic                         tim_lock;
    logic                         tim_fit;    // latest profile inside the guard span
    logic                         reacquiring;  // loops re-acquire after a reading move
    logic signed [31:0]           car_error;
    logic signed [31:0]           car_integ;
    logic signed [31:0]           sam_error;
    logic signed [31:0]           sam_integ;
    logic signed [31:0]           tim_error;
    logic signed [31:0]           tim_integ;
    logic [FFT_ADDR_W-1:0]        win_shift;
    extent_t                      extent;
    logic signed [NCO_WORD_W-1:0] nco_word;   // applied
    logic signed [SFO_WORD_W-1:0] sfo_word;   // applied

    logic                 doppler_valid;
    logic [DOPPLER_W-1:0] doppler_spread;

    logic                         read_valid;     // a centroid has been gathered
    logic [7:0]                   read_moves;     // anchor moves by the reading check
    logic signed [FFT_ADDR_W:0]   read_centroid;  // window frame, samples
  } trk_status_t;

  localparam int unsigned MER_DB_W = 16;  // 1/256 dB

  typedef struct packed {
    logic                symbol_valid;
    logic [MER_DB_W-1:0] symbol_db;
    logic                average_valid;
    logic [MER_DB_W-1:0] average_db;
    logic [31:0]         signal_sum;
    logic [31:0]         error_sum;
    logic [31:0]         noise_var;
    logic                carrier_busy;
    logic                carrier_done;   // result held
    logic                carrier_pulse;  // one clock, result ready
    logic                capture_busy;
    logic                capture_pulse;  // one clock, buffer filled
  } meas_status_t;

  // verilator lint_on UNUSEDPARAM

endpackage
