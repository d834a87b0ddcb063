// =============================================================================
// cdm_tb_mer_mon.sv : MER monitor on the equalized cell stream
// =============================================================================

module cdm_tb_mer_mon
  import cdm_pkg::*;
  import cdm_mon_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_datapath_flush,
    input logic     i_eq_valid,
    input eq_beat_t i_eq,
    input desc_t    i_eq_desc
);

  always @(posedge i_clk) begin
    if (mer_monitor_h == null && reference_tx_h != null) mer_monitor_h = new(reference_tx_h);
    if (mer_monitor_h != null) begin
      mer_monitor_h.cycle++;
      if (i_rst_n !== 1'b1 || i_datapath_flush === 1'b1) mer_monitor_h.flush();
      else if (i_eq_valid === 1'b1) mer_monitor_h.eq_beat(i_eq, i_eq_desc);
    end
  end

endmodule
