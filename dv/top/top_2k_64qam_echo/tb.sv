// =============================================================================
// tb.sv : implementation MER, 2K 64-QAM through a 0 dB echo at 0.9 Ng
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_env_pkg::*;
  import cdm_feature_pkg::*;

  localparam string NAME = "top_2k_64qam_echo";
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned MER_SYMBOLS = 16;
  localparam int unsigned SKIP_SYMBOLS = 4;
  localparam real MER_FLOOR_DB = 45.0;
  localparam int unsigned ECHO_DELAY = 461;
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
    env.source.channel.add_echo(ECHO_DELAY, 1.0, 0.0);
    mer = new(env, 2);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      check_implementation_mer(env, MER_SYMBOLS, SKIP_SYMBOLS, MER_FLOOR_DB);
      mer.compare("64qam echo");
    end
    env.finish(MIN_PACKETS);
  end

endmodule
