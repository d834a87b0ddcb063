// =============================================================================
// tb.sv : MER readout against the equalizer boundary, 2K 64-QAM
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_env_pkg::*;
  import cdm_feature_pkg::*;

  localparam string NAME = "top_2k_mer";
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 100;
  localparam int unsigned AVERAGE_LOG2 = 2;
  localparam real CN_DB[5] = '{40.0, 35.0, 30.0, 25.0, 20.0};
  localparam longint WATCHDOG = 64'd24_000_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  cdm_pin_if pins (.clk(clk));
  cdm_apb_if apb (.clk(clk));
  cdm_ts_if ts (.clk(clk));

  cdm_tb_bench #(
      .WATCHDOG_CYCLES(WATCHDOG)
  ) u_bench (
      .clk (clk),
      .pins(pins),
      .apb (apb),
      .ts  (ts)
  );

  cdm_tb_mer_mon u_mer (
      .i_clk           (clk),
      .i_rst_n         (u_bench.dut.i_rst_n),
      .i_datapath_flush(u_bench.dut.datapath_flush),
      .i_eq_valid      (u_bench.dut.eq_valid),
      .i_eq            (u_bench.dut.eq),
      .i_eq_desc       (u_bench.dut.eq_desc)
  );

  initial begin
    cdm_top_env   env;
    cdm_mer_check mer;
    bit           locked;

    env = new(NAME, pins, apb, ts);
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.build();
    env.source.channel.add_noise(CN_DB[0], env.seed * 7 + 3);
    env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(AVERAGE_LOG2));
    mer = new(env, AVERAGE_LOG2);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) foreach (CN_DB[i]) mer.point(CN_DB[i], "64qam");
    env.finish(MIN_PACKETS);
  end

endmodule
