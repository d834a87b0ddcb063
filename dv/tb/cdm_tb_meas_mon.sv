// =============================================================================
// cdm_tb_meas_mon.sv : MER, capture and decoded-bit monitors
// =============================================================================

module cdm_tb_meas_mon
  import cdm_pkg::*;
  import cdm_mon_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_datapath_flush,
    input logic      i_est_valid,
    input est_beat_t i_est,
    input desc_t     i_est_desc,
    input logic      i_eq_valid,
    input eq_beat_t  i_eq,
    input desc_t     i_eq_desc,
    input logic      i_ir_valid,
    input ir_beat_t  i_ir,
    input desc_t     i_ir_desc,
    input logic      i_dec_valid,
    input bit_beat_t i_dec
);

  logic active;
  logic flush_seen;

  assign active = (i_rst_n === 1'b1) && (i_datapath_flush !== 1'b1);

  always @(posedge i_clk) begin
    if (i_datapath_flush === 1'b1 && flush_seen !== 1'b1) flush_starts++;
    if (i_dec_valid === 1'b1 && i_dec.restart === 1'b1) decoder_restarts++;
    flush_seen <= (i_datapath_flush === 1'b1);
  end

  always @(posedge i_clk) begin
    if (mer_monitor_h == null && reference_tx_h != null) mer_monitor_h = new(reference_tx_h);
    if (capture_monitor_h == null) capture_monitor_h = new();
    capture_monitor_h.cycle++;
    if (mer_monitor_h != null) begin
      mer_monitor_h.cycle++;
      if (!active) mer_monitor_h.flush();
      else if (i_eq_valid === 1'b1) mer_monitor_h.eq_beat(i_eq, i_eq_desc);
    end
    if (!active) begin
      capture_monitor_h.flush();
    end else begin
      if (i_eq_valid === 1'b1) capture_monitor_h.beat(0, i_eq.first, i_eq.last, i_eq.z, i_eq_desc);
      if (i_est_valid === 1'b1) begin
        capture_monitor_h.beat(1, i_est.first, i_est.last, i_est.h, i_est_desc);
      end
      if (i_ir_valid === 1'b1) capture_monitor_h.beat(2, i_ir.first, i_ir.last, i_ir.data, i_ir_desc);
    end

    // Decoded bits for the outer-decoder check, R before a restart bit
    if (decoded_file != 0 && i_dec_valid === 1'b1) begin
      if (i_dec.restart) $fwrite(decoded_file, "R");
      $fwrite(decoded_file, "%0d", i_dec.bit_value);
    end
  end

endmodule
