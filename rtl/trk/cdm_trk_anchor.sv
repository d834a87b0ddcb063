// =============================================================================
// cdm_trk_anchor.sv : read-range anchor of the impulse-response profile
// =============================================================================

module cdm_trk_anchor
  import cdm_pkg::*;
#(
    parameter int unsigned POS_W   = FFT_ADDR_W,
    parameter int unsigned PLACE_W = FFT_ADDR_W + 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic        [        7:0] i_forget,
    input  logic        [  POS_W-1:0] i_pre,
    input  logic        [  POS_W-1:0] i_mask,
    input  logic signed [PLACE_W-1:0] i_delta,
    input  logic                      i_update,
    input  logic signed [PLACE_W-1:0] i_first,
    input  logic signed [PLACE_W-1:0] i_last,
    input  logic signed [PLACE_W-1:0] i_own_first,
    output logic                      o_valid,
    output logic signed [PLACE_W-1:0] o_start
);

  // Wrap lobe and presence margin, 2 samples in thirds
  localparam logic signed [PLACE_W-1:0] LOBE = PLACE_W'(6);
  localparam logic signed [PLACE_W-1:0] NEAR = PLACE_W'(6);

  // ---------------------------------------------------------------------------
  // Range start in the frame of the profile
  // ---------------------------------------------------------------------------
  logic                      anchor_valid_r;
  logic signed [PLACE_W-1:0] anchor_r;
  logic        [        7:0] absent_r;
  logic signed [PLACE_W-1:0] pre_near_r;
  logic signed [PLACE_W-1:0] tail_r;
  logic signed [PLACE_W-1:0] lobe_low_r;
  logic signed [PLACE_W-1:0] lobe_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_start     <= '0;
      pre_near_r  <= '0;
      tail_r      <= '0;
      lobe_low_r  <= LOBE;
      lobe_high_r <= '0;
    end else begin
      o_start     <= anchor_valid_r ? anchor_r + i_delta : '0;
      pre_near_r  <= $signed(PLACE_W'(i_pre)) + NEAR;
      tail_r      <= $signed(PLACE_W'(i_mask)) - LOBE;
      lobe_low_r  <= o_start + LOBE;
      lobe_high_r <= o_start + tail_r;
    end
  end

  assign o_valid = anchor_valid_r;

  // ---------------------------------------------------------------------------
  // Candidate starts
  // ---------------------------------------------------------------------------
  logic                      decide_r;
  logic                      lobe_clear_r;
  logic signed [PLACE_W-1:0] first_start_r;
  logic signed [PLACE_W-1:0] last_start_r;
  logic signed [PLACE_W-1:0] own_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      decide_r      <= 1'b0;
      lobe_clear_r  <= 1'b0;
      first_start_r <= '0;
      last_start_r  <= '0;
      own_start_r   <= '0;
    end else begin
      decide_r <= i_update;
      if (i_update) begin
        lobe_clear_r  <= (i_first >= lobe_low_r) && (i_first <= lobe_high_r);
        first_start_r <= i_first - $signed(PLACE_W'(i_pre));
        last_start_r  <= i_last - tail_r;
        own_start_r   <= i_own_first - pre_near_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor rule
  // ---------------------------------------------------------------------------
  logic earlier;
  logic absent;
  logic forget_due;
  logic drift;

  assign earlier    = lobe_clear_r && (first_start_r < o_start);
  assign absent     = own_start_r > o_start;
  assign forget_due = absent && lobe_clear_r && (9'(absent_r) + 9'd1 >= 9'(i_forget));
  assign drift      = last_start_r > o_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      anchor_valid_r <= 1'b0;
      anchor_r       <= '0;
      absent_r       <= '0;
    end else if (decide_r) begin
      if (!anchor_valid_r) begin
        anchor_valid_r <= lobe_clear_r;
        anchor_r       <= first_start_r;
        absent_r       <= '0;
      end else if (earlier || forget_due) begin
        anchor_r <= first_start_r;
        absent_r <= '0;
      end else begin
        anchor_r <= drift ? last_start_r : o_start;
        if (!absent) begin
          absent_r <= '0;
        end else if (absent_r != '1) begin
          absent_r <= absent_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_update_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_update |=> !i_update ##1 !i_update;
  endproperty
  a_update_spacing :
  assert property (p_update_spacing)
  else $error("cdm_trk_anchor: updates closer than 3 clocks");

  property p_anchor_kept;
    @(posedge i_clk) i_rst_n && !i_clear && anchor_valid_r |=> anchor_valid_r;
  endproperty
  a_anchor_kept :
  assert property (p_anchor_kept)
  else $error("cdm_trk_anchor: anchor lost without a restart");
`endif

endmodule
