// =============================================================================
// cdm_trk_reacquire.sv : guard fit wait after a reading move
// =============================================================================

module cdm_trk_reacquire (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_clear,
    input  logic i_move,
    input  logic i_profile,
    input  logic i_fit,
    output logic o_reacquire,
    output logic o_waiting
);

  localparam int unsigned FIT_PROFILES = 4;
  localparam int unsigned FIT_COUNT_W = $clog2(FIT_PROFILES + 1);

  // ---------------------------------------------------------------------------
  // Wait for the fall and rise of the fit
  // ---------------------------------------------------------------------------
  // The carrier and sampling errors are clean again once a profile of a
  // window placed on the new reading fits the guard. A fit that holds through
  // FIT_PROFILES profiles after the move shows that the window already held
  // every path, so the wait then ends without a re-acquisition.
  logic                   armed_r;
  logic                   low_r;
  logic [FIT_COUNT_W-1:0] count_r;
  logic [FIT_COUNT_W-1:0] count_next;
  logic                   held;

  assign o_reacquire = armed_r && low_r && i_fit;
  assign count_next  = count_r + 1'b1;
  assign held        = i_profile && (count_next == FIT_COUNT_W'(FIT_PROFILES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      armed_r <= 1'b0;
      low_r   <= 1'b0;
      count_r <= '0;
    end else if (i_move) begin
      armed_r <= 1'b1;
      low_r   <= 1'b0;
      count_r <= '0;
    end else if (o_reacquire) begin
      armed_r <= 1'b0;
      low_r   <= 1'b0;
    end else if (armed_r && !i_fit) begin
      low_r <= 1'b1;
    end else if (armed_r && !low_r && held) begin
      armed_r <= 1'b0;
      count_r <= '0;
    end else if (armed_r && !low_r && i_profile) begin
      count_r <= count_next;
    end
  end

  assign o_waiting = armed_r && low_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_low_only_armed;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) low_r |-> armed_r;
  endproperty
  a_low_only_armed :
  assert property (p_low_only_armed)
  else $error("cdm_trk_reacquire: fall recorded without a move");

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) count_r < FIT_COUNT_W'(FIT_PROFILES);
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("cdm_trk_reacquire: fit profiles counted past the bound");

  property p_held_ends_wait;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      armed_r && !low_r && i_fit && held && !i_move |=> !armed_r;
  endproperty
  a_held_ends_wait :
  assert property (p_held_ends_wait)
  else $error("cdm_trk_reacquire: wait kept past the bound with the fit set");
`endif

endmodule
