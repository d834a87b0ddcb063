// =============================================================================
// tb.sv : 2K QPSK through a static echo
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_env_pkg::*;

  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 60;
  localparam int unsigned MIN_PACKETS = 24;
  localparam longint WATCHDOG = 64'd24_000_000;
  localparam int unsigned ECHO_DELAY = 307;
  localparam real ECHO_AMPLITUDE = 0.7;
  localparam real ECHO_PHASE_DEG = 40.0;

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

  initial begin
    cdm_top_env env;
    bit         locked;
    bit         done;

    env = new("top_2k_qpsk_echo", pins, apb, ts);
    env.build();
    env.source.channel.add_echo(ECHO_DELAY, ECHO_AMPLITUDE, ECHO_PHASE_DEG);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    env.finish(MIN_PACKETS);
  end

endmodule
