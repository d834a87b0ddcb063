// =============================================================================
// test.svh : received level step in mid-symbol while locked
// =============================================================================

// The level falls by 6 dB in the middle of a symbol and comes back in the
// middle of a later one. The tuner AGC must follow each step to within twice
// its lock band while every packet stays correct.
class top_2k_agc_step extends cdm_mode_test;
  localparam int LEVEL_STEP = -96;
  localparam int unsigned STEP_PACKETS = 24;
  localparam int unsigned STEP_SYMBOLS = 40;
  localparam int GAIN_TOLERANCE = 2 * 16;

  function new();
    super.new("top_2k_agc_step");
    extra_symbols = 2 * STEP_SYMBOLS;
  endfunction

  local task automatic level_step(int step);
    int start_gain;
    int end_gain;
    int error;
    bit done;

    start_gain = int'(pins.agc_gain);
    env.wait_mid_symbol();
    env.adc_driver.level_step += step;
    $display("%s: level step %0d/16 dB at symbol %.2f, o_agc_gain 0x%03h", name, step,
             env.symbols_now(), start_gain);
    more_packets(STEP_PACKETS, STEP_SYMBOLS, done);
    end_gain = int'(pins.agc_gain);
    $display("%s: o_agc_gain 0x%03h after %0d packets", name, end_gain, STEP_PACKETS);
    if (pins.lock !== 1'b1) env.fail("lock lost after the level step");
    error = end_gain - start_gain + step;
    if (error > GAIN_TOLERANCE || error < -GAIN_TOLERANCE) begin
      env.fail($sformatf("o_agc_gain moved by %0d for a level step of %0d", end_gain - start_gain,
                         step));
    end
  endtask

  task stimulus();
    level_step(LEVEL_STEP);
    level_step(-LEVEL_STEP);
  endtask
endclass
