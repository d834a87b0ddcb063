// =============================================================================
// cdm_ctrl_irq.sv : interrupt raw, status and enable
// =============================================================================

module cdm_ctrl_irq
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // events, one clock each
    input logic i_lock_gained,
    input logic i_lock_lost,
    input logic i_fifo_drop,
    input logic i_ber_done,
    input logic i_tps_frame,
    input logic i_capture_done,
    input logic i_mer_done,
    input logic i_stat_done,

    // register access
    input  logic [IRQ_W-1:0] i_clear,
    input  logic             i_enable_we,
    input  logic [IRQ_W-1:0] i_enable_wdata,
    output logic [IRQ_W-1:0] o_raw,
    output logic [IRQ_W-1:0] o_enable,

    output logic o_irq
);

  logic [IRQ_W-1:0] raw_r;
  logic [IRQ_W-1:0] raw_nxt;
  logic [IRQ_W-1:0] events;
  logic [IRQ_W-1:0] enable_r;
  logic [IRQ_W-1:0] enable_nxt;
  logic             irq_r;

  always_comb begin
    events                   = '0;
    events[IRQ_LOCK_GAINED]  = i_lock_gained;
    events[IRQ_LOCK_LOST]    = i_lock_lost;
    events[IRQ_FIFO_DROP]    = i_fifo_drop;
    events[IRQ_BER_DONE]     = i_ber_done;
    events[IRQ_TPS_FRAME]    = i_tps_frame;
    events[IRQ_CAPTURE_DONE] = i_capture_done;
    events[IRQ_MER_DONE]     = i_mer_done;
    events[IRQ_STAT_DONE]    = i_stat_done;
  end

  // an event in the clearing cycle wins
  assign raw_nxt    = (raw_r & ~i_clear) | events;
  assign enable_nxt = i_enable_we ? i_enable_wdata : enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r    <= '0;
      enable_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      raw_r    <= raw_nxt;
      enable_r <= enable_nxt;
      irq_r    <= |(raw_nxt & enable_nxt);
    end
  end

  assign o_raw    = raw_r;
  assign o_enable = enable_r;
  assign o_irq    = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_irq_matches;
    @(posedge i_clk) disable iff (!i_rst_n) o_irq == |(o_raw & o_enable);
  endproperty
  a_irq_matches :
  assert property (p_irq_matches)
  else $error("cdm_ctrl_irq: o_irq disagrees with status");

  property p_event_sets;
    @(posedge i_clk) disable iff (!i_rst_n) |events |=> ((raw_r & $past(
        events
    )) == $past(
        events
    ));
  endproperty
  a_event_sets :
  assert property (p_event_sets)
  else $error("cdm_ctrl_irq: event lost");
`endif

endmodule
