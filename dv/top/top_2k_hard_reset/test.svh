// =============================================================================
// tb.sv : 2K QPSK hard reset in mid-traffic
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_env_pkg::*;

  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 40;
  localparam int unsigned MIN_PACKETS = 12;
  localparam longint WATCHDOG = 64'd40_000_000;
  localparam int unsigned RESET_CYCLES = 37;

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

    env = new("top_2k_hard_reset", pins, apb, ts);
    env.build();
    env.start();

    // Traffic, reset under a packet, then traffic again
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    if (locked && done) begin
      env.hard_reset(RESET_CYCLES);
      env.wait_lock(LOCK_SYMBOLS, locked);
      if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
      if (env.scoreboard.gaps == 0 && done) env.fail("no packet after the reset");
    end
    env.finish(2 * MIN_PACKETS);
  end

endmodule
