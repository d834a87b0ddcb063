// =============================================================================
// cdm_ctrl_pkg.sv : control unit address map and states
// =============================================================================

package cdm_ctrl_pkg;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 18;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = 4;
  localparam int unsigned REG_OFFSET_W = 12;
  localparam int unsigned BANK_TIMEOUT = 64;  // clocks before a silent bank is abandoned
  localparam int unsigned BANK_TIMER_W = 7;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [REG_OFFSET_W-1:0] OFS_ID = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] OFS_CTRL = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] OFS_LOCK_STATE = 12'h008;
  localparam logic [REG_OFFSET_W-1:0] OFS_RESTART_COUNT = 12'h00C;
  localparam logic [REG_OFFSET_W-1:0] OFS_IRQ_RAW = 12'h010;
  localparam logic [REG_OFFSET_W-1:0] OFS_IRQ_STATUS = 12'h014;
  localparam logic [REG_OFFSET_W-1:0] OFS_IRQ_ENABLE = 12'h018;
  localparam logic [REG_OFFSET_W-1:0] OFS_LOCK_CFG = 12'h01C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TX_CFG = 12'h020;
  localparam logic [REG_OFFSET_W-1:0] OFS_AGC_CFG = 12'h030;
  localparam logic [REG_OFFSET_W-1:0] OFS_AGC_LOCK = 12'h034;
  localparam logic [REG_OFFSET_W-1:0] OFS_AGC_INIT = 12'h038;
  localparam logic [REG_OFFSET_W-1:0] OFS_BB_CFG = 12'h03C;
  localparam logic [REG_OFFSET_W-1:0] OFS_ACQ_CFG = 12'h040;
  localparam logic [REG_OFFSET_W-1:0] OFS_INT_CFG = 12'h044;
  localparam logic [REG_OFFSET_W-1:0] OFS_CHEST_CFG = 12'h048;
  localparam logic [REG_OFFSET_W-1:0] OFS_OUTER_CFG = 12'h04C;
  localparam logic [REG_OFFSET_W-1:0] OFS_ED_SEED = 12'h050;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_SYNC = 12'h054;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_CFG = 12'h058;
  localparam logic [REG_OFFSET_W-1:0] OFS_OUTER_SYNC = 12'h05C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TICK_CLOCKS = 12'h060;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_AGC = 12'h064;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_CP = 12'h068;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_INT = 12'h06C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_LOOP = 12'h070;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_FILL = 12'h074;
  localparam logic [REG_OFFSET_W-1:0] OFS_TO_SYNC = 12'h078;
  localparam logic [REG_OFFSET_W-1:0] OFS_FE_STATUS = 12'h080;
  localparam logic [REG_OFFSET_W-1:0] OFS_FE_CLIP_COUNT = 12'h084;
  localparam logic [REG_OFFSET_W-1:0] OFS_ACQ_STATUS = 12'h088;
  localparam logic [REG_OFFSET_W-1:0] OFS_FFT_OVERRUN = 12'h08C;
  localparam logic [REG_OFFSET_W-1:0] OFS_CHEST_STATUS = 12'h090;
  localparam logic [REG_OFFSET_W-1:0] OFS_SDM_ERASED = 12'h094;
  localparam logic [REG_OFFSET_W-1:0] OFS_BER_ERRORS = 12'h098;
  localparam logic [REG_OFFSET_W-1:0] OFS_BER_BITS = 12'h09C;
  localparam logic [REG_OFFSET_W-1:0] OFS_OUTER_STATUS = 12'h0A0;
  localparam logic [REG_OFFSET_W-1:0] OFS_PACKET_COUNT = 12'h0A4;
  localparam logic [REG_OFFSET_W-1:0] OFS_CORRECTED_BYTES = 12'h0A8;
  localparam logic [REG_OFFSET_W-1:0] OFS_CORRECTED_BITS = 12'h0AC;
  localparam logic [REG_OFFSET_W-1:0] OFS_UNCORRECTABLE = 12'h0B0;
  localparam logic [REG_OFFSET_W-1:0] OFS_DROP_COUNT = 12'h0B4;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_STATUS = 12'h0C0;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_BITS0 = 12'h0C4;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_BITS1 = 12'h0C8;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_BITS2 = 12'h0CC;
  localparam logic [REG_OFFSET_W-1:0] OFS_TPS_FRAMES = 12'h0D0;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAR_GAIN = 12'h100;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAR_LOCK = 12'h104;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAR_ERROR = 12'h108;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAR_INTEG = 12'h10C;
  localparam logic [REG_OFFSET_W-1:0] OFS_SAM_GAIN = 12'h110;
  localparam logic [REG_OFFSET_W-1:0] OFS_SAM_LOCK = 12'h114;
  localparam logic [REG_OFFSET_W-1:0] OFS_SAM_ERROR = 12'h118;
  localparam logic [REG_OFFSET_W-1:0] OFS_SAM_INTEG = 12'h11C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_GAIN = 12'h120;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_LOCK = 12'h124;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_ERROR = 12'h128;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_INTEG = 12'h12C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_CFG = 12'h130;
  localparam logic [REG_OFFSET_W-1:0] OFS_LOOP_STATUS = 12'h134;
  localparam logic [REG_OFFSET_W-1:0] OFS_EXTENT = 12'h138;
  localparam logic [REG_OFFSET_W-1:0] OFS_NCO_WORD = 12'h13C;
  localparam logic [REG_OFFSET_W-1:0] OFS_SFO_WORD = 12'h140;
  localparam logic [REG_OFFSET_W-1:0] OFS_INTERP_THR0 = 12'h144;
  localparam logic [REG_OFFSET_W-1:0] OFS_INTERP_THR1 = 12'h148;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAR_DET = 12'h150;
  localparam logic [REG_OFFSET_W-1:0] OFS_SAM_DET = 12'h154;
  localparam logic [REG_OFFSET_W-1:0] OFS_DOPPLER = 12'h158;
  localparam logic [REG_OFFSET_W-1:0] OFS_DOPPLER_CFG = 12'h15C;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_ANCHOR = 12'h160;
  localparam logic [REG_OFFSET_W-1:0] OFS_TIM_READING = 12'h164;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_CFG = 12'h180;
  localparam logic [REG_OFFSET_W-1:0] OFS_MEAS_CMD = 12'h184;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_CORR0 = 12'h188;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_CORR1 = 12'h18C;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_SYMBOL = 12'h190;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_AVERAGE = 12'h194;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_SIGNAL = 12'h198;
  localparam logic [REG_OFFSET_W-1:0] OFS_MER_ERROR = 12'h19C;
  localparam logic [REG_OFFSET_W-1:0] OFS_NOISE_VAR = 12'h1A0;
  localparam logic [REG_OFFSET_W-1:0] OFS_MEAS_STATUS = 12'h1A4;
  localparam logic [REG_OFFSET_W-1:0] OFS_EST_NOISE0 = 12'h1A8;
  localparam logic [REG_OFFSET_W-1:0] OFS_EST_NOISE1 = 12'h1AC;
  localparam logic [REG_OFFSET_W-1:0] OFS_CAPTURE_CFG = 12'h1B0;
  localparam logic [REG_OFFSET_W-1:0] OFS_EST_NOISE2 = 12'h1B4;
  localparam logic [REG_OFFSET_W-1:0] OFS_EST_NOISE3 = 12'h1B8;
  localparam logic [REG_OFFSET_W-1:0] OFS_IR_DROPS = 12'h1BC;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_CFG = 12'h1C0;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_BER_ERRORS = 12'h1C4;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_BER_BITS = 12'h1C8;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_RS_BYTES = 12'h1CC;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_RS_BITS = 12'h1D0;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_UNCORRECTABLE = 12'h1D4;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_PACKETS = 12'h1D8;
  localparam logic [REG_OFFSET_W-1:0] OFS_STAT_DROPS = 12'h1DC;

  // ---------------------------------------------------------------------------
  // Configuration words
  // ---------------------------------------------------------------------------
  localparam int unsigned CFG_WORDS = 39;
  localparam int unsigned CFG_INDEX_W = 6;

  typedef enum logic [CFG_INDEX_W-1:0] {
    W_TX_CFG      = 6'd0,
    W_AGC_CFG     = 6'd1,
    W_AGC_LOCK    = 6'd2,
    W_AGC_INIT    = 6'd3,
    W_BB_CFG      = 6'd4,
    W_ACQ_CFG     = 6'd5,
    W_INT_CFG     = 6'd6,
    W_CHEST_CFG   = 6'd7,
    W_OUTER_CFG   = 6'd8,
    W_ED_SEED     = 6'd9,
    W_TPS_SYNC    = 6'd10,
    W_TICK_CLOCKS = 6'd11,
    W_TO_AGC      = 6'd12,
    W_TO_CP       = 6'd13,
    W_TO_INT      = 6'd14,
    W_TO_LOOP     = 6'd15,
    W_TO_FILL     = 6'd16,
    W_TO_SYNC     = 6'd17,
    W_LOCK_CFG    = 6'd18,
    W_TPS_CFG     = 6'd19,
    W_CAR_GAIN    = 6'd20,
    W_CAR_LOCK    = 6'd21,
    W_SAM_GAIN    = 6'd22,
    W_SAM_LOCK    = 6'd23,
    W_TIM_GAIN    = 6'd24,
    W_TIM_LOCK    = 6'd25,
    W_TIM_CFG     = 6'd26,
    W_INTERP_THR0 = 6'd27,
    W_INTERP_THR1 = 6'd28,
    W_MER_CFG     = 6'd29,
    W_MER_CORR0   = 6'd30,
    W_MER_CORR1   = 6'd31,
    W_CAPTURE_CFG = 6'd32,
    W_STAT_CFG    = 6'd33,
    W_EST_NOISE0  = 6'd34,
    W_EST_NOISE1  = 6'd35,
    W_EST_NOISE2  = 6'd36,
    W_EST_NOISE3  = 6'd37,
    W_OUTER_SYNC  = 6'd38
  } cfg_word_e;

  localparam logic [31:0] ID_VALUE = 32'h4344_0100;

  // Lowest leading-edge level whose window keeps a guard-length echo out of
  // the channel profile at guard 1/4
  localparam logic [7:0] EDGE_FRAC_MIN = 8'd171;

  // ---------------------------------------------------------------------------
  // Timeouts
  // ---------------------------------------------------------------------------
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TICK_CLOCKS_W = 20;
  localparam int unsigned TIMEOUT_STEPS = 6;
  localparam int unsigned TIMEOUT_RESET = 200;
  localparam int unsigned SYNC_TIMEOUT_RESET = 256;  // above three TPS frames
  localparam int unsigned TICK_RESET = 92160;  // one 2K symbol, guard 1/4, 8 MHz
  localparam int unsigned FLUSH_GUARD = 4;  // clocks of ignored status after a flush

  typedef enum logic [2:0] {
    STEP_AGC  = 3'd0,
    STEP_CP   = 3'd1,
    STEP_INT  = 3'd2,
    STEP_LOOP = 3'd3,
    STEP_FILL = 3'd4,
    STEP_SYNC = 3'd5
  } step_e;

  // ---------------------------------------------------------------------------
  // Lock states
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LOCK_IDLE       = 3'd0,
    LOCK_AGC        = 3'd1,
    LOCK_CP_SEARCH  = 3'd2,
    LOCK_INT_SEARCH = 3'd3,
    LOCK_LOOP       = 3'd4,
    LOCK_FILL       = 3'd5,
    LOCK_SYNC       = 3'd6,
    LOCK_LOCKED     = 3'd7
  } lock_state_e;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_LOCK_GAINED = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_FIFO_DROP = 2;
  localparam int unsigned IRQ_BER_DONE = 3;
  localparam int unsigned IRQ_TPS_FRAME = 4;
  localparam int unsigned IRQ_CAPTURE_DONE = 5;
  localparam int unsigned IRQ_MER_DONE = 6;
  localparam int unsigned IRQ_STAT_DONE = 7;

  // ---------------------------------------------------------------------------
  // Statistics window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] ber_errors;
    logic [31:0] ber_bits;
    logic [31:0] rs_bytes;
    logic [31:0] rs_bits;
    logic [31:0] uncorrectable;
    logic [31:0] packets;
    logic [31:0] drops;
  } stat_counts_t;

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REGION_NONE = 3'd0,
    REGION_REG  = 3'd1,
    REGION_POS  = 3'd2,
    REGION_BANK = 3'd3
  } region_e;

  // bank that answers a configuration bus request
  typedef enum logic [1:0] {
    BANK_SDM   = 2'd0,
    BANK_CHEST = 2'd1,
    BANK_EQM   = 2'd2
  } bank_e;

  // APB transfer
  typedef enum logic [1:0] {
    APB_IDLE       = 2'd0,
    APB_DONE       = 2'd1,
    APB_BANK_READ  = 2'd2,
    APB_BANK_WRITE = 2'd3
  } apb_state_e;

  localparam int unsigned LIST_SEL_W = 2;
  localparam int unsigned POS_INDEX_W = 8;

  // position list select, from address bits 11:10
  typedef enum logic [LIST_SEL_W-1:0] {
    LIST_CP_2K  = 2'd0,
    LIST_CP_8K  = 2'd1,
    LIST_TPS_2K = 2'd2,
    LIST_TPS_8K = 2'd3
  } list_sel_e;

  localparam int unsigned POS_BASE_CP_2K = 0;
  localparam int unsigned POS_BASE_CP_8K = POS_BASE_CP_2K + cdm_pkg::CP_COUNT_2K;
  localparam int unsigned POS_BASE_TPS_2K = POS_BASE_CP_8K + cdm_pkg::CP_COUNT_8K;
  localparam int unsigned POS_BASE_TPS_8K = POS_BASE_TPS_2K + cdm_pkg::TPS_COUNT_2K;
  localparam int unsigned POS_TOTAL = POS_BASE_TPS_8K + cdm_pkg::TPS_COUNT_8K;

  localparam int unsigned PERM_QPSK_WORDS = 252;
  localparam int unsigned PERM_16QAM_WORDS = 504;
  localparam int unsigned PERM_64QAM_WORDS = 756;
  localparam int unsigned INTERP_WORDS = 2048;
  localparam int unsigned CARRIER_MER_WORDS = cdm_pkg::K_8K;
  localparam int unsigned CAPTURE_WORDS = 4096;

endpackage
