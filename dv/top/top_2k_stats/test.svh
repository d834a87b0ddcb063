// =============================================================================
// test.svh : statistics windows against the reference model
// =============================================================================

// The windows, the matched equalized cells, the depunctured pairs and the
// decoded bits go to files, and check.py rebuilds every window from them with
// the model and reedsolo. Each window is read twice, so that all seven counts
// are known to come from one window end.
class top_2k_stats extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned WINDOW_SYMBOLS = 16;
  localparam int unsigned WINDOWS = 6;
  localparam int unsigned CLEAN_WINDOWS = 3;
  localparam real CN_DB = 9.5;
  localparam real LOW_CN_DB = 7.2;

  function new();
    super.new("top_2k_stats");
    watchdog_cycles = 64'd30_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    logic [31:0] value;
    logic [31:0] stat     [7];
    logic [31:0] again    [7];
    int unsigned registers[7] = '{STAT_BER_ERRORS, STAT_BER_BITS, STAT_RS_BYTES, STAT_RS_BITS,
                                  STAT_UNCORRECTABLE, STAT_PACKETS, STAT_DROPS};
    int          file;
    real         limit;
    real         previous = -1.0;
    real         now;
    int unsigned windows = 0;

    env = new_env();
    env.config_h.constellation = CONST_16QAM;
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(STAT_CFG, WINDOW_SYMBOLS);
    decoded_file = $fopen({env.outdir, "/decoded.txt"}, "w");
    cells_file = $fopen({env.outdir, "/cells.txt"}, "w");
    pairs_file = $fopen({env.outdir, "/pairs.txt"}, "w");
    file = $fopen({env.outdir, "/stats.txt"}, "w");
    $fwrite(file, "window_symbols %0d\n", WINDOW_SYMBOLS);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
      limit = env.symbols_now() + (WINDOWS + 2) * WINDOW_SYMBOLS;
      while (windows < WINDOWS && env.symbols_now() < limit) begin
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
        env.firmware.read_register(IRQ_RAW, value);
        if (!value[IRQ_RAW_STAT_DONE_SHIFT]) continue;
        now = env.symbols_now();
        foreach (registers[i]) env.firmware.read_register(registers[i], stat[i]);
        foreach (registers[i]) env.firmware.read_register(registers[i], again[i]);
        env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
        windows++;
        $fwrite(file, "window %0d %0d %0d %0d %0d %0d %0d\n", stat[0], stat[1], stat[2], stat[3],
                stat[4], stat[5], stat[6]);
        $display("METRIC %s window %0d ber %0d/%0d rs_bytes %0d rs_bits %0d uncorrectable %0d packets %0d drops %0d",
                 name, windows, stat[0], stat[1], stat[2], stat[3], stat[4], stat[5], stat[6]);
        foreach (stat[i]) begin
          if (stat[i] != again[i]) env.fail($sformatf("window %0d changed while it was read", windows));
        end

        // A window read late would hide one that ended before it
        if (previous >= 0.0 && (now - previous > WINDOW_SYMBOLS + 1.0 ||
                                now - previous < WINDOW_SYMBOLS - 1.0)) begin
          env.fail($sformatf("window %0d read %.2f symbols after the one before", windows,
                             now - previous));
        end
        previous = now;

        // Later windows below the decoder's threshold, so that RS gives up on some codewords
        if (windows == CLEAN_WINDOWS) begin
          env.allow_lock_loss("C/N below the decoder threshold");
          env.source.channel.noise.set_cn(LOW_CN_DB);
        end
      end
      if (windows < WINDOWS) env.fail($sformatf("%0d statistics windows of %0d", windows, WINDOWS));
    end
    $fwrite(file, "missing %0d\n", env.scoreboard.missing);
    $fclose(file);
    $fclose(decoded_file);
    $fclose(cells_file);
    $fclose(pairs_file);
    decoded_file = 0;
    cells_file = 0;
    pairs_file = 0;
    env.finish(MIN_PACKETS, 1'b0);
  endtask
endclass
