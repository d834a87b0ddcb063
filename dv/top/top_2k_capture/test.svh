// =============================================================================
// test.svh : capture buffer against the boundary monitor, every kind
// =============================================================================

class top_2k_capture extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned CAPTURE_SYMBOLS = 6;
  localparam real CN_DB = 30.0;

  function new();
    super.new("top_2k_capture");
    watchdog_cycles = 64'd24_000_000;
  endfunction

  // Captures one symbol of a kind and looks for it among the symbols the
  // boundary monitor kept. Values past the monitored length are not compared.
  task automatic capture(cdm_top_env env, int unsigned kind, int unsigned start,
                         int unsigned stride);
    logic        [31:0] value;
    logic        [31:0] words     [$];
    real                limit;
    int                 found = -1;
    int unsigned        compared = 0;
    bit                 done = 1'b0;
    bit                 all_zero = 1'b1;
    longint             armed;
    cdm_capture_monitor monitor = capture_monitor_h;

    value = '0;
    value[CAPTURE_CFG_START_SHIFT+:13] = 13'(start);
    value[CAPTURE_CFG_STRIDE_SHIFT+:8] = 8'(stride);
    value[CAPTURE_CFG_KIND_SHIFT+:2] = 2'(kind);
    env.apb.write(CAPTURE_CFG, value);
    env.apb.write(IRQ_STATUS, IRQ_STATUS_CAPTURE_DONE_MASK);
    env.apb.write(MEAS_CMD, MEAS_CMD_CAPTURE_START_MASK);
    armed = monitor.cycle;
    limit = env.symbols_now() + CAPTURE_SYMBOLS;
    while (env.symbols_now() < limit && !done) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.firmware.read_register(MEAS_STATUS, value);
      done = !value[MEAS_STATUS_CAPTURE_BUSY_SHIFT];
    end
    if (!done) begin
      env.fail($sformatf("capture of kind %0d still busy after %0d symbols", kind, CAPTURE_SYMBOLS));
      return;
    end
    env.firmware.read_register(IRQ_RAW, value);
    if (!value[IRQ_RAW_CAPTURE_DONE_SHIFT]) env.fail("IRQ_RAW.capture_done clear after a capture");

    if (monitor == null || monitor.symbols[kind].size() == 0) begin
      env.fail($sformatf("no symbol of capture kind %0d seen at the boundary", kind));
      return;
    end
    for (int unsigned i = 0; i < TABLE_CAPTURE_WORDS; i++) begin
      if (start + i * stride >= monitor.symbols[kind][0].size()) break;
      env.apb.read(TABLE_CAPTURE_BASE + 4 * i, value);
      words.push_back(value);
      if (value != 0) all_zero = 1'b0;
    end

    // Only a symbol that ended after the command can be the captured one,
    // and an all-zero buffer proves nothing
    if (all_zero) env.fail($sformatf("capture of kind %0d reads all zero", kind));
    for (int s = 0; s < monitor.symbols[kind].size(); s++) begin
      bit same = (words.size() > 0) && !all_zero && (monitor.ends[kind][s] > armed);
      foreach (words[i]) begin
        cplx_t seen = monitor.symbols[kind][s][start+i*stride];
        if (words[i] !== {seen.re, seen.im}) begin
          same = 1'b0;
          break;
        end
      end
      if (same) found = s;
    end
    $display("METRIC %s capture kind %0d start %0d stride %0d words %0d matched_seq %0d", name, kind,
             start, stride, words.size(), (found < 0) ? -1 : monitor.seqs[kind][found]);
    if (found < 0) env.fail($sformatf("capture of kind %0d matches no monitored symbol", kind));
  endtask

  task body();
    cdm_top_env env;
    bit         locked;
    bit         done;

    env = new_env();
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      capture(env, 0, 0, 1);
      capture(env, 1, 0, 1);
      capture(env, 1, 100, 3);
      capture(env, 2, 0, 1);
      env.wait_packets(MIN_PACKETS, 40, done);
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
