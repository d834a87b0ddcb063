// =============================================================================
// cdm_ctrl_stats.sv : statistics window over decoder counters
// =============================================================================

module cdm_ctrl_stats
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                 i_symbol_tick,
    input logic          [15:0] i_symbols,
    input vit_status_t          i_vit_status,
    input outer_status_t        i_outer_status,

    output stat_counts_t o_counts,
    output logic         o_done
);

  localparam int unsigned GUARD_W = $clog2(FLUSH_GUARD + 1);

  stat_counts_t               totals;
  stat_counts_t               base_r;
  stat_counts_t               counts_r;
  logic         [       15:0] tick_count_r;
  logic         [GUARD_W-1:0] guard_r;
  logic                       restart;
  logic                       window_end;

  // ---------------------------------------------------------------------------
  // Running totals of the units
  // ---------------------------------------------------------------------------
  always_comb begin
    totals.ber_errors    = i_vit_status.total_errors;
    totals.ber_bits      = i_vit_status.total_bits;
    totals.rs_bytes      = i_outer_status.corrected_bytes;
    totals.rs_bits       = i_outer_status.corrected_bits;
    totals.uncorrectable = i_outer_status.uncorrectable;
    totals.packets       = i_outer_status.packet_count;
    totals.drops         = i_outer_status.drop_count;
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The unit counters return to 0 on a flush, so the window restarts and
  // follows them until the flush guard has passed.
  assign restart    = i_flush || (guard_r != '0);
  assign window_end = !restart && i_symbol_tick && (17'(tick_count_r) + 17'd1 >= 17'(i_symbols));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r      <= '0;
      tick_count_r <= '0;
      base_r       <= '0;
      counts_r     <= '0;
    end else begin
      if (i_flush) begin
        guard_r <= GUARD_W'(FLUSH_GUARD);
      end else if (guard_r != '0) begin
        guard_r <= guard_r - 1'b1;
      end

      if (restart || window_end) begin
        tick_count_r <= '0;
        base_r       <= totals;
      end else if (i_symbol_tick) begin
        tick_count_r <= tick_count_r + 1'b1;
      end

      // every count latches in the same clock
      if (window_end) begin
        counts_r.ber_errors    <= totals.ber_errors - base_r.ber_errors;
        counts_r.ber_bits      <= totals.ber_bits - base_r.ber_bits;
        counts_r.rs_bytes      <= totals.rs_bytes - base_r.rs_bytes;
        counts_r.rs_bits       <= totals.rs_bits - base_r.rs_bits;
        counts_r.uncorrectable <= totals.uncorrectable - base_r.uncorrectable;
        counts_r.packets       <= totals.packets - base_r.packets;
        counts_r.drops         <= totals.drops - base_r.drops;
      end
    end
  end

  assign o_counts = counts_r;
  assign o_done   = window_end;

  logic unused_status;

  assign unused_status = ^{i_vit_status.ber_errors, i_vit_status.ber_bits, i_vit_status.ber_done,
                           i_outer_status.sync, i_outer_status.delivering,
                           i_outer_status.drop_pulse};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_no_window_in_restart;
    @(posedge i_clk) disable iff (!i_rst_n) restart |-> !o_done;
  endproperty
  a_no_window_in_restart :
  assert property (p_no_window_in_restart)
  else $error("cdm_ctrl_stats: window closed during a flush");

  property p_counts_hold;
    @(posedge i_clk) disable iff (!i_rst_n) !o_done |=> $stable(
        o_counts
    );
  endproperty
  a_counts_hold :
  assert property (p_counts_hold)
  else $error("cdm_ctrl_stats: counts changed outside a window end");
`endif

endmodule
