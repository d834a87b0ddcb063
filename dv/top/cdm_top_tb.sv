// =============================================================================
// cdm_top_tb.sv : top-level testbench, one build for every test
// =============================================================================

module tb;
  import cdm_mon_pkg::*;
  import cdm_env_pkg::*;
  import cdm_top_tests_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  cdm_pin_if pins (.clk(clk));
  cdm_apb_if apb (.clk(clk));
  cdm_ts_if ts (.clk(clk));
  cdm_pin_if free_pins (.clk(clk));
  cdm_ts_if free_ts (.clk(clk));

  cdm_tb_bench u_bench (
      .clk (clk),
      .pins(pins),
      .apb (apb),
      .ts  (ts)
  );

  // The monitors read nets inside the device, which a netlist does not keep
`ifndef CDM_NETLIST
  cdm_tb_meas_mon u_meas (
      .i_clk           (clk),
      .i_rst_n         (u_bench.dut.i_rst_n),
      .i_datapath_flush(u_bench.dut.datapath_flush),
      .i_est_valid     (u_bench.dut.est_valid),
      .i_est           (u_bench.dut.est),
      .i_est_desc      (u_bench.dut.est_desc),
      .i_eq_valid      (u_bench.dut.eq_valid),
      .i_eq            (u_bench.dut.eq),
      .i_eq_desc       (u_bench.dut.eq_desc),
      .i_ir_valid      (u_bench.dut.ir_valid),
      .i_ir            (u_bench.dut.ir),
      .i_ir_desc       (u_bench.dut.ir_desc),
      .i_dec_valid     (u_bench.dut.dec_valid),
      .i_dec           (u_bench.dut.dec)
  );

  cdm_tb_lock_mon u_lock (
      .i_clk     (clk),
      .i_rst_n   (pins.rst_n),
      .i_lock    (pins.lock),
      .i_nco_word(u_bench.dut.nco_word),
      .i_sfo_word(u_bench.dut.sfo_word),
      .i_psel    (apb.psel),
      .i_penable (apb.penable),
      .i_pwrite  (apb.pwrite),
      .i_pready  (apb.pready),
      .i_pslverr (apb.pslverr),
      .i_paddr   (apb.paddr),
      .i_pwdata  (apb.pwdata),
      .i_pstrb   (apb.pstrb)
  );

  // FFT windows to the window locator of the switch tests
  always @(posedge clk) begin
    if (window_locator_h != null) begin
      window_locator_h.beat(u_bench.dut.i_rst_n, u_bench.dut.datapath_flush, u_bench.dut.win_valid,
                            u_bench.dut.win.first, u_bench.dut.win.data.re,
                            u_bench.dut.win.data.im, u_bench.dut.win_desc);
    end
  end

  // Decoded bits to the decoded-bit watch of the removed symbol tests
  always @(posedge clk) begin
    if (decoded_watch_h != null) begin
      decoded_watch_h.beat(u_bench.dut.i_rst_n, u_bench.dut.datapath_flush, u_bench.dut.dec_valid,
                           u_bench.dut.dec.bit_value);
    end
  end

  cdm_tb_dump u_dump (
      .i_clk           (clk),
      .i_rst_n         (u_bench.dut.i_rst_n),
      .i_datapath_flush(u_bench.dut.datapath_flush),
      .i_win_valid     (u_bench.dut.win_valid),
      .i_win           (u_bench.dut.win),
      .i_win_desc      (u_bench.dut.win_desc),
      .i_bin_valid     (u_bench.dut.bin_valid),
      .i_bin           (u_bench.dut.bin),
      .i_bin_desc      (u_bench.dut.bin_desc),
      .i_cell_valid    (u_bench.dut.rot_valid),
      .i_cell          (u_bench.dut.rot),
      .i_cell_desc     (u_bench.dut.rot_desc),
      .i_est_valid     (u_bench.dut.est_valid),
      .i_est           (u_bench.dut.est),
      .i_est_desc      (u_bench.dut.est_desc),
      .i_eq_valid      (u_bench.dut.eq_valid),
      .i_eq            (u_bench.dut.eq),
      .i_eq_desc       (u_bench.dut.eq_desc),
      .i_ir_req_valid  (u_bench.dut.ir_req_valid),
      .i_ir_req        (u_bench.dut.ir_req),
      .i_ir_req_desc   (u_bench.dut.ir_req_desc),
      .i_ir_valid      (u_bench.dut.ir_valid),
      .i_ir            (u_bench.dut.ir),
      .i_ir_desc       (u_bench.dut.ir_desc),
      .i_extent        (u_bench.dut.extent)
  );
`endif

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  cdm_top_test test;
  longint      cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (test != null && test.watchdog_cycles > 0 && cycles == test.watchdog_cycles) begin
      boundary_stats().report();
      $fatal(1, "watchdog: %0d cycles without an end of test", cycles);
    end
  end

`ifdef CDM_NETLIST
  // ---------------------------------------------------------------------------
  // Netlist progress
  // ---------------------------------------------------------------------------
  // A netlist run is slow, so it prints its progress and can be cut short by
  // +max_cycles=<n>, which ends it as a failure.
  longint packets = 0;
  longint max_cycles = 0;

  initial void'($value$plusargs("max_cycles=%d", max_cycles));

  always @(posedge clk) begin
    if (ts.tvalid === 1'b1 && ts.tready === 1'b1 && ts.tlast === 1'b1) packets <= packets + 1;
    if (cycles != 0 && cycles % 100_000 == 0) begin
      $display("%0d cycles, o_lock %b, %0d packets", cycles, pins.lock, packets);
    end
    if (max_cycles > 0 && cycles == max_cycles) begin
      $fatal(1, "stopped at +max_cycles=%0d, o_lock %b, %0d packets", cycles, pins.lock, packets);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Test choice
  // ---------------------------------------------------------------------------
  // +list_tests prints every registered name and ends, which the test runner
  // uses as the build step.
  initial begin
    string name;
    string names[$];

    pins.rst_n = 1'b0;
    free_pins.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "";
    test = create(name, names);

    if ($test$plusargs("list_tests")) begin
      foreach (names[i]) $display("REGISTERED %s", names[i]);
      $finish;
    end
    if (test == null) begin
      $fatal(1, "no test named '%s' (+test=<name>), registered: %s", name, join_names(names));
    end

    $display("test %s", name);
    test.connect(pins, apb, ts, free_pins, free_ts);
    test.body();
    $finish;
  end

  function automatic string join_names(string names[$]);
    string text = "";
    foreach (names[i]) text = {text, (i == 0) ? "" : " ", names[i]};
    return text;
  endfunction

endmodule
