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
    input  logic        [        3:0] i_read_log2,
    input  logic        [        7:0] i_read_margin,
    input  logic                      i_tap_valid,
    input  logic                      i_tap_last,
    input  logic                      i_tap_above,
    input  logic        [       31:0] i_tap_power,
    input  logic signed [PLACE_W-1:0] i_tap_place,
    input  centroid_t                 i_centroid,
    output logic                      o_valid,
    output logic signed [PLACE_W-1:0] o_start,
    output logic                      o_read_move,
    output reading_t                  o_reading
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

  // ---------------------------------------------------------------------------
  // Reading check
  // ---------------------------------------------------------------------------
  logic                      rule_move;
  logic signed [PLACE_W-1:0] rule_start;
  logic signed [PLACE_W-1:0] rule_step;
  logic                      read_move;
  logic signed [PLACE_W-1:0] read_offset;

  assign rule_move   = decide_r && anchor_valid_r && (earlier || forget_due || drift);
  assign rule_start  = (earlier || forget_due) ? first_start_r : last_start_r;
  assign rule_step   = rule_start - o_start;
  assign o_read_move = read_move;

  cdm_trk_read #(
      .POS_W  (POS_W),
      .PLACE_W(PLACE_W)
  ) u_read (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_restart  (read_move),
      .i_move     (rule_move),
      .i_move_step(rule_step),
      .i_enable   (anchor_valid_r),
      .i_log2     (i_read_log2),
      .i_margin   (i_read_margin),
      .i_mask     (i_mask),
      .i_pre      (i_pre),
      .i_start    (o_start),
      .i_tap_valid(i_tap_valid),
      .i_tap_last (i_tap_last),
      .i_tap_above(i_tap_above),
      .i_tap_power(i_tap_power),
      .i_tap_place(i_tap_place),
      .i_centroid (i_centroid),
      .o_move     (read_move),
      .o_offset   (read_offset),
      .o_reading  (o_reading)
  );


  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      anchor_valid_r <= 1'b0;
      anchor_r       <= '0;
      absent_r       <= '0;
    end else if (read_move && !decide_r) begin
      anchor_r <= anchor_r + read_offset;
      absent_r <= '0;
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

  property p_read_move_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) read_move |-> !decide_r;
  endproperty
  a_read_move_apart :
  assert property (p_read_move_apart)
  else $error("cdm_trk_anchor: reading move on a profile decision");

  property p_anchor_kept;
    @(posedge i_clk) i_rst_n && !i_clear && anchor_valid_r |=> anchor_valid_r;
  endproperty
  a_anchor_kept :
  assert property (p_anchor_kept)
  else $error("cdm_trk_anchor: anchor lost without a restart");
`endif

endmodule
