// =============================================================================
// test.svh : statistics windows against the testbench's own counts
// =============================================================================

// The pre-Viterbi counts are checked here against the hard decisions of the
// equalized cells. The decoded bits and the window readouts go to files, and
// check.py runs the bit-true outer decoder with reedsolo on the same bits.
class top_2k_stats extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned WINDOW_SYMBOLS = 16;
  localparam int unsigned WINDOWS = 4;
  localparam real CN_DB = 10.5;

  function new();
    super.new("top_2k_stats");
    watchdog_cycles = 64'd30_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    logic [31:0] value;
    logic [31:0] stat     [7];
    int unsigned registers[7] = '{STAT_BER_ERRORS, STAT_BER_BITS, STAT_RS_BYTES, STAT_RS_BITS,
                                  STAT_UNCORRECTABLE, STAT_PACKETS, STAT_DROPS};
    int          file;
    real         limit;
    int unsigned windows = 0;
    int unsigned matched = 0;
    int unsigned sums     [2];

    env = new_env();
    env.config_h.constellation = CONST_16QAM;
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(STAT_CFG, WINDOW_SYMBOLS);
    decoded_file = $fopen({env.outdir, "/decoded.txt"}, "w");
    file = $fopen({env.outdir, "/stats.txt"}, "w");
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
      limit = env.symbols_now() + (WINDOWS + 2) * WINDOW_SYMBOLS;
      while (windows < WINDOWS && env.symbols_now() < limit) begin
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
        env.firmware.read_register(IRQ_RAW, value);
        if (!value[IRQ_RAW_STAT_DONE_SHIFT]) continue;
        foreach (registers[i]) env.firmware.read_register(registers[i], stat[i]);
        env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
        windows++;
        $fwrite(file, "window %0d %0d %0d %0d %0d %0d %0d\n", stat[0], stat[1], stat[2], stat[3],
                stat[4], stat[5], stat[6]);

        // Some run of WINDOW_SYMBOLS equalized symbols must give the same counts
        for (int first = 0; first + WINDOW_SYMBOLS <= mer_monitor_h.bit_errors.size(); first++) begin
          sums = '{0, 0};
          for (int i = first; i < first + WINDOW_SYMBOLS; i++) begin
            sums[0] += mer_monitor_h.bit_errors[i];
            sums[1] += mer_monitor_h.bits_compared[i];
          end
          if (sums[0] == stat[0] && sums[1] == stat[1]) begin
            matched++;
            break;
          end
        end
        $display("METRIC %s window %0d ber %0d/%0d rs_bytes %0d rs_bits %0d uncorrectable %0d packets %0d drops %0d",
                 name, windows, stat[0], stat[1], stat[2], stat[3], stat[4], stat[5], stat[6]);
      end
      if (windows < WINDOWS) env.fail($sformatf("%0d statistics windows of %0d", windows, WINDOWS));
      if (matched < windows) begin
        env.fail($sformatf("%0d of %0d windows match no run of the testbench's pre-Viterbi counts",
                           windows - matched, windows));
      end
    end
    $fclose(file);
    $fclose(decoded_file);
    decoded_file = 0;
    env.finish(MIN_PACKETS, 1'b0);
  endtask
endclass
