// =============================================================================
// cdm_fft_pkg.sv : FFT private types and helper functions
// =============================================================================

package cdm_fft_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Memory layout
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_DEPTH = 2048;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned WORD_W = 2 * SAMPLE_W;
  localparam int unsigned POS_W = FFT_ADDR_W;  // position in the symbol buffer
  localparam int unsigned GROUP_W = POS_W - 2;  // butterfly group counter
  localparam int unsigned LOG2_NU_2K = 11;
  localparam int unsigned LOG2_NU_8K = 13;

  // ---------------------------------------------------------------------------
  // Stages and block exponent
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned LAST_STAGE_2K = 5;
  localparam int unsigned LAST_STAGE_8K = 6;
  localparam int unsigned SHIFT_W = 2;  // block shift of one stage, 0 to 3
  localparam int unsigned EXP_W = 5;  // block exponent, at most 21
  localparam int unsigned MAG_W = SAMPLE_W + 1;  // magnitude estimate

  // Output scale, bin = DFT * 2^-S
  localparam int unsigned SCALE_SHIFT_2K = 5;
  localparam int unsigned SCALE_SHIFT_8K = 6;

  // Impulse response, tap = inverse DFT * 2^-S over Nu/2 points
  localparam int unsigned IR_SHIFT_2K = 7;
  localparam int unsigned IR_SHIFT_8K = 9;
  localparam int unsigned IR_BANK_DEPTH = 1024;
  localparam int unsigned IR_BANK_ADDR_W = 10;

  // Output rescaling
  localparam int unsigned SCALE_W = 6;
  localparam int unsigned WIDE_W = 2 * SAMPLE_W;
  localparam int unsigned NARROW_W = SAMPLE_W + 2;
  localparam int unsigned RIGHT_W = 4;
  localparam int unsigned LEFT_W = 5;

  // ---------------------------------------------------------------------------
  // Datapath widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TW_W = 16;  // twiddle, Q1.15
  localparam int unsigned TW_EXP_W = 13;  // exponent of exp(-j*2*pi/8192)
  localparam int unsigned TW_INDEX_W = 11;  // eighth-wave table index
  localparam int unsigned TW_FRAC_W = 15;
  localparam int unsigned PROD_W = SAMPLE_W + TW_W;
  localparam int unsigned GUARD_FRAC_W = 2;  // fraction bits kept after the twiddle
  localparam int unsigned ROT_W = SAMPLE_W + 1 + GUARD_FRAC_W;
  localparam int unsigned SUM1_W = ROT_W + 1;
  localparam int unsigned SUM2_W = ROT_W + 2;
  localparam int signed SAT_MAX = 32767;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [MAG_W-1:0] mag_t;

  typedef struct packed {
    logic signed [TW_W-1:0] cos;
    logic signed [TW_W-1:0] sin;
  } tw_t;

  typedef struct packed {
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
  } rot_t;

  typedef struct packed {
    logic signed [SUM1_W-1:0] re;
    logic signed [SUM1_W-1:0] im;
  } sum1_t;

  typedef struct packed {
    logic signed [SUM2_W-1:0] re;
    logic signed [SUM2_W-1:0] im;
  } sum2_t;

  // ---------------------------------------------------------------------------
  // Bank of a position, digit sum modulo 4
  // ---------------------------------------------------------------------------
  // The base-4 digits of the low 12 bits and bit 12 are summed, so the four
  // words of a radix-4 group and of a radix-2 double group fall in four banks.
  function automatic bank_t bank_of(input pos_t pos);
    bank_t sum;
    sum = bank_t'(pos[12]);
    for (int digit = 0; digit < 6; digit++) begin
      sum = sum + pos[2*digit+:2];
    end
    return sum;
  endfunction

  function automatic bank_addr_t addr_of(input pos_t pos);
    return bank_addr_t'(pos >> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Position of an output bin, digits reversed
  // ---------------------------------------------------------------------------
  // Bit 0 of the bin came from the radix-2 stage, which works on the top bit.
  // Each following pair of bin bits came from the next radix-4 stage.
  function automatic pos_t bin_position(input mode_e mode, input pos_t bin);
    pos_t pos;
    pos = '0;
    if (mode == MODE_8K) begin
      pos[12] = bin[0];
      for (int digit = 0; digit < 6; digit++) begin
        pos[10-2*digit+:2] = bin[1+2*digit+:2];
      end
    end else begin
      pos[10] = bin[0];
      for (int digit = 0; digit < 5; digit++) begin
        pos[8-2*digit+:2] = bin[1+2*digit+:2];
      end
    end
    return pos;
  endfunction

  // ---------------------------------------------------------------------------
  // Magnitude estimate, max + min/2
  // ---------------------------------------------------------------------------
  // The estimate is never below |x| by more than half an LSB.
  function automatic mag_t magnitude(input cplx_t value);
    logic [SAMPLE_W-1:0] abs_re;
    logic [SAMPLE_W-1:0] abs_im;
    logic [SAMPLE_W-1:0] larger;
    logic [SAMPLE_W-1:0] smaller;
    abs_re  = value.re[SAMPLE_W-1] ? SAMPLE_W'(-value.re) : SAMPLE_W'(value.re);
    abs_im  = value.im[SAMPLE_W-1] ? SAMPLE_W'(-value.im) : SAMPLE_W'(value.im);
    larger  = (abs_re > abs_im) ? abs_re : abs_im;
    smaller = (abs_re > abs_im) ? abs_im : abs_re;
    return MAG_W'(larger) + MAG_W'(smaller >> 1);
  endfunction

  // The same estimate from absolute values, both sums formed beside the
  // compare so that only a select follows the adders
  function automatic mag_t magnitude_of_abs(input logic [SAMPLE_W-1:0] abs_re,
                                            input logic [SAMPLE_W-1:0] abs_im);
    mag_t re_larger;
    mag_t im_larger;
    re_larger = MAG_W'(abs_re) + MAG_W'(abs_im >> 1);
    im_larger = MAG_W'(abs_im) + MAG_W'(abs_re >> 1);
    return (abs_re > abs_im) ? re_larger : im_larger;
  endfunction

  // ---------------------------------------------------------------------------
  // Block shift of a stage
  // ---------------------------------------------------------------------------
  // A radix-4 group grows by at most 4 in magnitude and a radix-2 group by 2,
  // so the shift is the smallest that keeps that growth of the largest input
  // below full scale.
  function automatic logic [SHIFT_W-1:0] block_shift(input mag_t largest, input logic radix2);
    mag_t level;
    level = radix2 ? largest : mag_t'(largest << 1);
    if (level < mag_t'(1 << 14)) begin
      return SHIFT_W'(0);
    end else if (level < mag_t'(1 << 15)) begin
      return SHIFT_W'(1);
    end else if (level < mag_t'(1 << 16)) begin
      return SHIFT_W'(2);
    end
    return SHIFT_W'(3);
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed-scale output
  // ---------------------------------------------------------------------------
  // The shift, its direction and the rounding constant are decoded once per
  // transform, so the read clock holds only a short add and the shifter.
  function automatic logic signed [WIDE_W-1:0] rescale(
      input sample_t value, input logic right, input logic [RIGHT_W-1:0] right_shift,
      input logic [LEFT_W-1:0] left_shift, input logic signed [NARROW_W-1:0] round);
    logic signed [NARROW_W-1:0] rounded;
    if (right) begin
      rounded = NARROW_W'(value) + round;
      return WIDE_W'(rounded >>> right_shift);
    end
    return WIDE_W'(value) <<< left_shift;
  endfunction

  function automatic sample_t saturate(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(SAT_MAX)) begin
      return sample_t'(SAT_MAX);
    end else if (value < -WIDE_W'(SAT_MAX)) begin
      return sample_t'(-SAT_MAX);
    end
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddle exponent of a word read by a stage
  // ---------------------------------------------------------------------------
  // Each stage applies on its inputs the twiddles of the stage before it, so
  // the multiply works on stored 16-bit words. The exponent is in steps of
  // 2*pi/8192 for both modes.
  function automatic logic [TW_EXP_W-1:0] twiddle_exponent(
      input mode_e mode, input logic [STAGE_W-1:0] stage, input pos_t pos);
    logic        [         1:0] digit;
    logic        [TW_EXP_W-1:0] lower;
    logic        [TW_EXP_W-1:0] product;
    int unsigned                low_bit;
    int unsigned                scale;
    int unsigned                log2_nu;
    log2_nu = (mode == MODE_8K) ? LOG2_NU_8K : LOG2_NU_2K;
    if (stage == '0) begin
      return '0;
    end
    if (stage == STAGE_W'(1)) begin
      low_bit = log2_nu - 1;
      scale   = TW_EXP_W - log2_nu;
      digit   = {1'b0, pos[low_bit]};
    end else begin
      low_bit = log2_nu + 1 - 2 * int'(stage);
      scale   = 2 * int'(stage) - 3 + TW_EXP_W - log2_nu;
      digit   = 2'(pos >> low_bit);
    end
    lower   = TW_EXP_W'(pos) & ((TW_EXP_W'(1) << low_bit) - 1'b1);
    product = (digit[0] ? lower : '0) + (digit[1] ? TW_EXP_W'(lower << 1) : '0);
    return TW_EXP_W'(product << scale);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer states and read-out beat
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_ISSUE,
    ENGINE_DRAIN
  } engine_state_e;

  typedef enum logic [2:0] {
    IR_CLEAR,
    IR_IDLE,
    IR_FILL,
    IR_READY,
    IR_TRANSFORM,
    IR_READ
  } ir_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_PILOT,
    READ_CARRIER,
    READ_FINISH
  } read_state_e;

  typedef logic [IR_ADDR_W-1:0] tap_t;

  typedef struct packed {
    logic                    valid;
    pass_e                   pass;
    logic                    first;
    logic                    last;
    logic signed [BIN_W-1:0] carrier;
  } read_beat_t;

endpackage
