// =============================================================================
// cdm_ctrl_gain.sv : gain hold register and gain change counts
// =============================================================================

module cdm_ctrl_gain
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lookup in the APB setup cycle
    input  logic [REG_OFFSET_W-1:0] i_look_offset,
    output logic                    o_look_hit,
    output logic [  APB_DATA_W-1:0] o_look_rdata,

    // write in the APB completing cycle
    input logic                    i_wr,
    input logic [REG_OFFSET_W-1:0] i_wr_offset,
    input logic [  APB_DATA_W-1:0] i_wr_data,
    input logic [  APB_STRB_W-1:0] i_wr_strb,

    input  lock_state_e       i_lock_state,
    input  logic              i_gain_step,
    input  logic              i_tuner_step,
    output logic              o_gain_hold,
    output logic        [7:0] o_bb_band,
    output logic        [7:0] o_bb_hyst,
    output logic        [7:0] o_tuner_band
);

  localparam logic [REG_OFFSET_W-1:0] OFS_GAIN_HOLD = 12'h024;
  localparam logic [REG_OFFSET_W-1:0] OFS_GAIN_CHANGES = 12'h0B8;
  localparam logic [31:0] HOLD_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] HOLD_RESET = 32'h00C0_0820;
  localparam int unsigned CHANGE_W = 16;

  logic [        31:0] hold_word_r;
  logic [        31:0] strobe_mask;
  logic [CHANGE_W-1:0] in_band_count_r;
  logic [CHANGE_W-1:0] tuner_count_r;

  // ---------------------------------------------------------------------------
  // GAIN_HOLD
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      strobe_mask[8*lane+:8] = {8{i_wr_strb[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_word_r <= HOLD_RESET;
    end else if (i_wr && i_wr_offset == OFS_GAIN_HOLD) begin
      hold_word_r <= ((hold_word_r & ~strobe_mask) | (i_wr_data & strobe_mask)) & HOLD_MASK;
    end
  end

  assign o_bb_band    = hold_word_r[7:0];
  assign o_bb_hyst    = hold_word_r[15:8];
  assign o_tuner_band = hold_word_r[23:16];

  // Held once the estimator fill has passed
  assign o_gain_hold  = i_lock_state inside {LOCK_SYNC, LOCK_LOCKED};

  // ---------------------------------------------------------------------------
  // GAIN_CHANGES
  // ---------------------------------------------------------------------------
  // The counts survive a flush, so that a relock does not hide the changes
  // of the locked period before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_band_count_r <= '0;
      tuner_count_r   <= '0;
    end else begin
      if (i_gain_step && o_gain_hold && in_band_count_r != '1) begin
        in_band_count_r <= in_band_count_r + 1'b1;
      end
      if (i_tuner_step && o_gain_hold && tuner_count_r != '1) begin
        tuner_count_r <= tuner_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  always_comb begin
    o_look_hit   = 1'b1;
    o_look_rdata = '0;
    unique case (i_look_offset)
      OFS_GAIN_HOLD:    o_look_rdata = hold_word_r;
      OFS_GAIN_CHANGES: o_look_rdata = {tuner_count_r, in_band_count_r};
      default:          o_look_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_counts_only_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> in_band_count_r >= $past(
      in_band_count_r
  ) && tuner_count_r >= $past(
      tuner_count_r
  ))
  else $error("cdm_ctrl_gain: a gain change count fell");

  a_hold_word_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_word_r & ~HOLD_MASK) == '0)
  else $error("cdm_ctrl_gain: bits outside GAIN_HOLD held");
`endif

endmodule
