// =============================================================================
// cdm_tb_bench.sv : DUT, boundary monitor and port assertions
// =============================================================================

module cdm_tb_bench
  import cdm_pkg::*;
  import cdm_mon_pkg::*;
(
    input logic clk,
    cdm_pin_if pins,
    cdm_apb_if apb,
    cdm_ts_if ts
);

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  cdm_demod dut (
      .i_clk       (clk),
      .i_rst_n     (pins.rst_n),
      .i_adc_valid (pins.adc_valid),
      .i_adc_data  (pins.adc_data),
      .o_agc_gain  (pins.agc_gain),
      .o_agc_update(pins.agc_update),
      .i_psel      (apb.psel),
      .i_penable   (apb.penable),
      .i_pwrite    (apb.pwrite),
      .i_paddr     (apb.paddr),
      .i_pwdata    (apb.pwdata),
      .i_pstrb     (apb.pstrb),
      .i_pprot     (apb.pprot),
      .o_pready    (apb.pready),
      .o_prdata    (apb.prdata),
      .o_pslverr   (apb.pslverr),
      .o_irq       (pins.irq),
      .o_lock      (pins.lock),
      .o_ts_tvalid (ts.tvalid),
      .i_ts_tready (ts.tready),
      .o_ts_tdata  (ts.tdata),
      .o_ts_tlast  (ts.tlast),
      .o_ts_tuser  (ts.tuser)
  );

  // The monitors read nets inside the device, which a netlist does not keep
`ifndef CDM_NETLIST
  // ---------------------------------------------------------------------------
  // Boundary streams
  // ---------------------------------------------------------------------------
  cdm_tb_boundary_mon u_boundary (
      .i_clk           (clk),
      .i_rst_n         (pins.rst_n),
      .i_datapath_flush(dut.datapath_flush),
      .i_bb_valid      (dut.bb_valid),
      .i_bb_data       (dut.bb_data),
      .i_win_valid     (dut.win_valid),
      .i_win           (dut.win),
      .i_win_desc      (dut.win_desc),
      .i_bin_valid     (dut.bin_valid),
      .i_bin           (dut.bin),
      .i_bin_desc      (dut.bin_desc),
      .i_cell_valid    (dut.rot_valid),
      .i_cell          (dut.rot),
      .i_cell_desc     (dut.rot_desc),
      .i_est_valid     (dut.est_valid),
      .i_est           (dut.est),
      .i_est_desc      (dut.est_desc),
      .i_eq_valid      (dut.eq_valid),
      .i_eq            (dut.eq),
      .i_eq_desc       (dut.eq_desc),
      .i_tps_valid     (dut.tps_valid),
      .i_tps           (dut.tps),
      .i_tps_desc      (dut.tps_desc),
      .i_pair_valid    (dut.pair_valid),
      .i_pair_ready    (dut.pair_ready),
      .i_pair          (dut.pair),
      .i_dec_valid     (dut.dec_valid),
      .i_dec           (dut.dec)
  );

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cdm_tb_cover u_cover (
      .i_clk           (clk),
      .i_rst_n         (pins.rst_n),
      .i_lock          (pins.lock),
      .i_psel          (apb.psel),
      .i_penable       (apb.penable),
      .i_pwrite        (apb.pwrite),
      .i_paddr         (apb.paddr),
      .i_pready        (apb.pready),
      .i_pslverr       (apb.pslverr),
      .i_ts_tvalid     (ts.tvalid),
      .i_ts_tready     (ts.tready),
      .i_ts_tlast      (ts.tlast),
      .i_ts_tuser      (ts.tuser),
      .i_cell_valid    (dut.rot_valid),
      .i_cell          (dut.rot),
      .i_cell_desc     (dut.rot_desc),
      .i_datapath_flush(dut.datapath_flush)
  );
`endif

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  logic apb_read_done;
  logic apb_done;

  assign apb_done = apb.psel && apb.penable && apb.pready;
  assign apb_read_done = apb_done && !apb.pwrite && !apb.pslverr;

  a_reset_quiet :
  assert property (@(posedge clk) !pins.rst_n && $past(!pins.rst_n) |-> !apb.pready && !ts.tvalid)
  else begin
    $error("o_pready or o_ts_tvalid high while i_rst_n is low");
    note_failure();
  end

  a_outputs_known :
  assert property (@(posedge clk) pins.rst_n && $past(
      pins.rst_n
  ) |-> !$isunknown(
      {apb.pready, apb.pslverr, ts.tvalid, pins.lock, pins.irq, pins.agc_update, pins.agc_gain}
  ))
  else begin
    $error("unknown value on a control output after reset");
    note_failure();
  end

  a_prdata_idle :
  assert property (@(posedge clk) pins.rst_n && !apb_read_done |-> apb.prdata == '0)
  else begin
    $error("o_prdata 0x%08h outside the completing cycle of a read", apb.prdata);
    note_failure();
  end

  a_pslverr_idle :
  assert property (@(posedge clk) pins.rst_n && !apb_done |-> !apb.pslverr)
  else begin
    $error("o_pslverr outside the completing cycle");
    note_failure();
  end

  a_agc_changes_on_update :
  assert property (@(posedge clk) pins.rst_n && $past(
      pins.rst_n
  ) && !$stable(
      pins.agc_gain
  ) |-> pins.agc_update)
  else begin
    $error("o_agc_gain changed without o_agc_update");
    note_failure();
  end

  a_ts_hold :
  assert property (@(posedge clk) disable iff (!pins.rst_n)
                   ts.tvalid && !ts.tready |=> ts.tvalid && $stable(
      {ts.tdata, ts.tlast, ts.tuser}
  ))
  else begin
    $error("transport stream beat changed while tready was low");
    note_failure();
  end

endmodule
