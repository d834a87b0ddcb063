// =============================================================================
// test.svh : gain changes after FILL on a static channel
// =============================================================================

// The testbench counts the changes of o_agc_gain itself from the first
// LOCK_STATE read past FILL. The state is only seen through APB reads, so a
// change between the last read in FILL or before and the first read past it
// may fall either side, and GAIN_CHANGES.tuner may count it or not.
class top_2k_gain_static extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned PACKET_SYMBOLS = 40;
  localparam int unsigned STATE_READS = 32;
  mode_e                  mode = MODE_2K;
  int unsigned            echo_delay = 0;
  real                    cn_db = 30.0;
  int unsigned            hold_symbols = 64;
  local cdm_top_env       env;
  local longint           changes[$];
  local longint           last_before_fill;
  local longint           first_after_fill;

  function new(string name = "top_2k_gain_static");
    super.new(name);
    watchdog_cycles = 64'd24_000_000;
  endfunction

  // Every change of the tuner word out of reset
  local task watch_port();
    logic [AGC_GAIN_W-1:0] previous;
    bit                    known = 1'b0;
    forever begin
      @(posedge pins.clk);
      if (pins.rst_n !== 1'b1 || $isunknown(pins.agc_gain)) begin
        known = 1'b0;
      end else begin
        if (known && pins.agc_gain != previous) changes.push_back(env.cycle);
        previous = pins.agc_gain;
        known = 1'b1;
      end
    end
  endtask

  local task automatic wait_past_fill(output bit passed);
    logic [2:0] state;
    bit         lock;
    longint     issued;
    real        limit = env.symbols_now() + LOCK_SYMBOLS;
    passed = 1'b0;
    last_before_fill = 0;
    while (!passed && env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / STATE_READS) @(posedge pins.clk);
      issued = env.cycle;
      env.poll_state(state, lock);
      if (int'(state) > LOCK_STATE_FILL) begin
        passed = 1'b1;
        first_after_fill = env.cycle;
      end else begin
        last_before_fill = issued;
      end
    end
  endtask

  task body();
    bit          passed;
    bit          locked = 1'b0;
    bit          done;
    bit          unlocked = 1'b0;
    real         lost_at = -1.0;
    int unsigned after_fill = 0;
    int unsigned unsure = 0;
    logic [31:0] counts;
    int unsigned tuner;
    int unsigned in_band;

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.build();
    if (echo_delay > 0) env.source.channel.add_echo(echo_delay, 1.0, 0.0);
    env.source.channel.add_noise(cn_db, env.seed * 7 + 3);
    env.start();
    fork
      watch_port();
    join_none

    wait_past_fill(passed);
    if (!passed) env.fail($sformatf("LOCK_STATE not past FILL within %0d symbols", LOCK_SYMBOLS));
    if (passed) env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    if (locked) begin
      wait_unlock(env, env.symbols_now() + hold_symbols, unlocked, lost_at);
      if (unlocked) env.fail($sformatf("lock lost at symbol %.1f", lost_at));
    end

    // Port count against GAIN_CHANGES
    if (passed) begin
      env.firmware.read_register(GAIN_CHANGES, counts);
      tuner = int'(counts[GAIN_CHANGES_TUNER_SHIFT+:16]);
      in_band = int'(counts[GAIN_CHANGES_IN_BAND_SHIFT+:16]);
      foreach (changes[i]) begin
        if (changes[i] >= first_after_fill) after_fill++;
        else if (changes[i] >= last_before_fill) unsure++;
      end
      $display("METRIC %s gain_changes port %0d unsure %0d register_tuner %0d register_in_band %0d past_fill %.2f end %.1f",
               name, after_fill, unsure, tuner, in_band,
               real'(first_after_fill) / env.symbol_clocks(), env.symbols_now());
      if (after_fill != 0) begin
        foreach (changes[i]) begin
          if (changes[i] >= first_after_fill) begin
            env.fail($sformatf("o_agc_gain changed %0d times past FILL, first at symbol %.2f",
                               after_fill, real'(changes[i]) / env.symbol_clocks()));
            break;
          end
        end
      end
      if (in_band != 0) env.fail($sformatf("GAIN_CHANGES.in_band %0d on a static channel", in_band));
      if (tuner < after_fill || tuner > after_fill + unsure) begin
        env.fail($sformatf("GAIN_CHANGES.tuner %0d against %0d changes seen at o_agc_gain (%0d unsure)",
                           tuner, after_fill, unsure));
      end
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
