// =============================================================================
// cdm_switch_test.svh : staying locked through path switches, lost symbols, fades
// =============================================================================

// =============================================================================
// Window locator
// =============================================================================
// Places every FFT window in the channel's output by its content. The first
// and last BLOCK beats of a window are correlated with the recorded channel
// output, so that a window start in the guard interval is not confused with
// its copy Nu samples later. A window is placed when the normalized
// correlation reaches MATCH, to a fraction of a sample from the two
// neighbours of the peak.
class cdm_window_locator;
  localparam int unsigned BLOCK = 64;
  localparam int unsigned TRACK = 24;
  localparam real MATCH = 0.5;
  localparam int unsigned RECORD_SYMBOLS = 6;
  localparam int unsigned SEARCH_SYMBOLS = 4;
  localparam real TOLERANCE = 1.0;
  localparam real JUMP_SAMPLES = 4.5;

  cdm_channel        channel;
  cdm_top_env        env;
  int unsigned       nu;
  int unsigned       ng;
  int unsigned       length;
  int unsigned       skip;
  bit                enabled;

  // One entry per window seen
  longint            cycles     [    $];
  longint            closes     [    $];
  longint            symbols    [    $];
  bit                jumped     [    $];
  real               starts     [    $];
  real               qualities  [    $];
  bit                placed     [    $];
  bit                fits       [    $];
  real               earliest   [    $];
  real               latest     [    $];
  bit                phase_ok   [    $];
  int unsigned       unplaced;

  local real         head_re    [BLOCK];
  local real         head_im    [BLOCK];
  local real         tail_re    [BLOCK];
  local real         tail_im    [BLOCK];
  local int unsigned beats;
  local bit          open;
  local longint      open_cycle;
  local int unsigned open_seq;
  local bit          open_phase;
  local real         last_start;
  local real         last_fine;
  local int unsigned last_seq;

  function new(cdm_top_env env);
    this.env = env;
    channel = env.source.channel;
    nu = env.config_h.nu();
    ng = env.config_h.ng();
    length = nu + ng;
    skip = env.config_h.skip_samples;
    enabled = 1'b0;
    unplaced = 0;
    open = 1'b0;
    last_start = -1.0;
    channel.record_output(RECORD_SYMBOLS * length);
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  function void beat(logic rst_n, logic flush, logic valid, logic first, sample_t re, sample_t im,
                     desc_t desc);
    if (rst_n !== 1'b1 || flush === 1'b1) begin
      open = 1'b0;
      last_start = -1.0;
      return;
    end
    if (valid !== 1'b1 || !enabled) return;
    if (first === 1'b1) begin
      open = 1'b1;
      beats = 0;
      open_cycle = env.cycle;
      open_seq = int'(desc.seq);
      open_phase = (desc.pilot_phase_ok === 1'b1);
    end
    if (!open) return;
    if (beats < BLOCK) begin
      head_re[beats] = real'(re);
      head_im[beats] = real'(im);
    end else if (beats >= nu - BLOCK) begin
      tail_re[beats-(nu-BLOCK)] = real'(re);
      tail_im[beats-(nu-BLOCK)] = real'(im);
    end
    beats++;
    if (beats == nu) begin
      open = 1'b0;
      place();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Correlation
  // ---------------------------------------------------------------------------
  // Mean of the normalized correlations of the two blocks with the output
  // from sample `start`. The blocks are taken apart, so that a rotation
  // between them costs nothing.
  local function real score(longint start);
    real head = block_score(start, head_re, head_im);
    real tail = block_score(start + nu - BLOCK, tail_re, tail_im);
    return (head + tail) / 2.0;
  endfunction

  local function real block_score(longint start, const ref real beat_re[BLOCK],
                                  const ref real beat_im[BLOCK]);
    real sum_re = 0.0;
    real sum_im = 0.0;
    real window_power = 0.0;
    real channel_power = 0.0;
    real re;
    real im;
    for (int unsigned n = 0; n < BLOCK; n++) begin
      if (!channel.recorded(start + n, re, im)) return 0.0;
      sum_re += beat_re[n] * re + beat_im[n] * im;
      sum_im += beat_im[n] * re - beat_re[n] * im;
      window_power += beat_re[n] * beat_re[n] + beat_im[n] * beat_im[n];
      channel_power += re * re + im * im;
    end
    if (window_power <= 0.0 || channel_power <= 0.0) return 0.0;
    return (sum_re * sum_re + sum_im * sum_im) / (window_power * channel_power);
  endfunction

  local function void search(longint low, longint high, output longint best, output real quality);
    real value;
    best = low;
    quality = -1.0;
    for (longint start = low; start <= high; start++) begin
      value = score(start);
      if (value > quality) begin
        quality = value;
        best = start;
      end
    end
  endfunction

  local function void place();
    longint last_output = channel.samples - 1;
    longint oldest = channel.samples - longint'(SEARCH_SYMBOLS * length);
    longint steps;
    longint best;
    longint predicted;
    real    quality = -1.0;
    real    earlier_score;
    real    later_score;
    real    curve;
    real    start;

    if (last_start >= 0.0) begin
      steps = longint'((open_seq - last_seq) % (1 << SEQ_W));
      predicted = longint'(last_start) + steps * longint'(length);
      search(predicted - TRACK, predicted + TRACK, best, quality);
    end
    if (quality < MATCH) search(oldest, last_output - nu, best, quality);

    cycles.push_back(open_cycle);
    closes.push_back(env.cycle);
    qualities.push_back(quality);
    phase_ok.push_back(open_phase);
    if (quality < MATCH) begin
      unplaced++;
      placed.push_back(1'b0);
      starts.push_back(-1.0);
      fits.push_back(1'b1);
      earliest.push_back(0.0);
      latest.push_back(0.0);
      symbols.push_back(-1);
      jumped.push_back(1'b0);
      last_start = -1.0;
      return;
    end

    earlier_score = score(best - 1);
    later_score = score(best + 1);
    curve = earlier_score - 2.0 * quality + later_score;
    start = real'(best);
    if (curve < 0.0) start += 0.5 * (earlier_score - later_score) / curve;
    placed.push_back(1'b1);
    starts.push_back(start);
    judge(start);

    // A move of more than 12 thirds of a sample restarts the reading gather
    jumped.push_back(last_start >= 0.0 &&
                     (start - last_fine - real'(steps * longint'(length)) > JUMP_SAMPLES ||
                      start - last_fine - real'(steps * longint'(length)) < -JUMP_SAMPLES));
    last_start = real'(best);
    last_fine  = start;
    last_seq   = open_seq;
  endfunction

  // ---------------------------------------------------------------------------
  // Paths against the guard span
  // ---------------------------------------------------------------------------
  // A path of delay d lies at x = d + Ng − (o − s·L) in the frame of a window
  // that starts o samples into symbol s, and it is free of intersymbol
  // interference for 0 ≤ x ≤ Ng. A path counts while it is present for any
  // sample that the window or the guard before it reads.
  local function void judge(real start);
    cdm_echo_stage echoes = channel.echoes;
    real           offset;
    real           first = 1.0e9;
    real           last = -1.0e9;
    real           position;
    real           symbol;
    real           delays                  [$];

    if (echoes == null || echoes.main_gain != 0.0) delays.push_back(0.0);
    if (echoes != null) begin
      foreach (echoes.delays[i]) begin
        if (echoes.on_sample[i] < longint'(start) + nu && echoes.off_sample[i] > longint'(start) - ng)
          delays.push_back(real'(echoes.delays[i]));
      end
    end
    symbol = $floor((start + real'(skip) - real'(delays.min() [0]) - real'(ng) / 2.0) /
                    real'(length) + 0.5);
    offset = start + real'(skip) - symbol * real'(length);
    foreach (delays[i]) begin
      position = delays[i] + real'(ng) - offset;
      if (position < first) first = position;
      if (position > last) last = position;
    end
    earliest.push_back(first);
    latest.push_back(last);
    symbols.push_back(longint'(symbol));
    fits.push_back(first >= -TOLERANCE && last <= real'(ng) + TOLERANCE);
  endfunction

  // Index of the last window opened at or before cycle `at`, or -1
  function int last_before(longint at);
    for (int i = cycles.size() - 1; i >= 0; i--) if (cycles[i] <= at) return i;
    return -1;
  endfunction

  // First window that fits after one that does not, up to window `last`.
  // Unplaced windows count as fitting, which can only pull it earlier.
  function int first_fit(int last);
    int index = last;
    while (index >= 0 && (!placed[index] || fits[index])) index--;
    return (index < 0) ? -1 : index + 1;
  endfunction
endclass

cdm_window_locator window_locator_h;

// =============================================================================
// Decoded-bit watch
// =============================================================================
// Finds the first packet of the new phase whose bits are decoded without
// error after a removed symbol. The decoded bits are aligned with the
// transmitted information bits by an exact match of ALIGN_BITS over the last
// SEARCH_SYMBOLS symbols sent, and a block of BLOCK_BITS with more than
// DROP_ERRORS wrong bits drops the alignment, so the stream is found again at
// its place after the slip. On alignment the right run is traced back through
// the bits kept since, so the start of the right bits is exact.
class cdm_decoded_watch;
  localparam int unsigned ALIGN_BITS = 128;
  localparam int unsigned RETRY_BITS = 4096;
  localparam int unsigned KEEP_BITS = 8192;
  localparam int unsigned SEARCH_SYMBOLS = 6;
  localparam int unsigned BLOCK_BITS = 512;
  localparam int unsigned DROP_ERRORS = 128;

  cdm_top_env        env;
  bit                enabled;

  // Start of the new phase in the information bits, and what was found
  longint            new_phase_bit;
  longint            first_packet;
  longint            first_packet_cycle;
  longint            run_start_cycle;
  longint            position;
  longint            errors_after;
  int unsigned       alignments;

  local bit          aligned;
  local longint      run_start;
  local longint      run_cycle;
  local int unsigned block_bits;
  local int unsigned block_errors;
  local int unsigned since_attempt;
  local bit          kept      [$];
  local longint      kept_cycle[$];

  function new(cdm_top_env env);
    this.env = env;
    enabled = 1'b0;
    new_phase_bit = -1;
    first_packet = -1;
    first_packet_cycle = -1;
    run_start_cycle = -1;
    position = 0;
    errors_after = 0;
    alignments = 0;
    aligned = 1'b0;
    since_attempt = 0;
  endfunction

  function void beat(logic rst_n, logic flush, logic valid, logic value);
    bit right;
    if (rst_n !== 1'b1 || flush === 1'b1) begin
      aligned = 1'b0;
      kept.delete();
      kept_cycle.delete();
      return;
    end
    if (valid !== 1'b1 || !enabled) return;
    kept.push_back(value === 1'b1);
    kept_cycle.push_back(env.cycle);
    if (kept.size() > KEEP_BITS) begin
      void'(kept.pop_front());
      void'(kept_cycle.pop_front());
    end

    if (!aligned) begin
      if (since_attempt != 0) since_attempt--;
      else if (kept.size() >= ALIGN_BITS) align();
      return;
    end
    if (position >= longint'(env.source.tx.info_history.size())) return;

    right = (kept[$] == env.source.tx.info_history[position]);
    position++;
    block_bits++;
    if (!right) begin
      block_errors++;
      if (first_packet >= 0) errors_after++;
      run_start = position;
      run_cycle = -1;
    end else begin
      if (run_cycle < 0) run_cycle = env.cycle;
      take_packet();
    end
    if (block_bits == BLOCK_BITS) begin
      if (block_errors > DROP_ERRORS) begin
        aligned = 1'b0;
        since_attempt = RETRY_BITS;
      end
      block_bits = 0;
      block_errors = 0;
    end
  endfunction

  // Exact match of the newest ALIGN_BITS, then the right run traced back
  local function void align();
    longint history = longint'(env.source.tx.info_history.size());
    longint bits = longint'(env.config_h.info_bits_per_symbol());
    longint lowest = history - longint'(SEARCH_SYMBOLS) * bits;
    int     newest = kept.size() - int'(ALIGN_BITS);
    int     back;
    bit     found;

    if (lowest < 0) lowest = 0;
    for (longint start = history - longint'(ALIGN_BITS); start >= lowest; start--) begin
      found = 1'b1;
      for (int unsigned i = 0; i < ALIGN_BITS; i++) begin
        if (env.source.tx.info_history[start+i] != kept[newest+i]) begin
          found = 1'b0;
          break;
        end
      end
      if (!found) continue;
      back = 0;
      while (newest - back - 1 >= 0 && start - back - 1 >= 0 &&
             env.source.tx.info_history[start-back-1] == kept[newest-back-1])
        back++;
      aligned = 1'b1;
      alignments++;
      position = start + longint'(ALIGN_BITS);
      run_start = start - back;
      run_cycle = kept_cycle[newest-back];
      block_bits = 0;
      block_errors = 0;
      take_packet();
      return;
    end
    since_attempt = RETRY_BITS;
  endfunction

  // Packet k of the stream starts at information bit 8·(204·k − 2244). The
  // first one of the new phase lying wholly in a right run is packet 0 of the
  // outer decoder datasheet's count.
  local function void take_packet();
    longint from;
    longint packet;
    longint last_bit;
    longint index;
    if (first_packet >= 0 || new_phase_bit < 0) return;
    from = (run_start > new_phase_bit) ? run_start : new_phase_bit;
    packet = ((from + 7) / 8 + longint'(PREROLL_BYTES) + 203) / 204;
    last_bit = 8 * (204 * (packet + 1) - longint'(PREROLL_BYTES)) - 1;
    if (last_bit >= position) return;
    index = longint'(kept.size()) - position + last_bit;
    first_packet = packet;
    first_packet_cycle = (index >= 0) ? kept_cycle[index] : env.cycle;
    run_start_cycle = run_cycle;
  endfunction
endclass

cdm_decoded_watch decoded_watch_h;

// =============================================================================
// Switch test
// =============================================================================
// Locks on a static channel and then changes it once at a transmitted symbol:
// a path switched on or off, one whole symbol removed from the ADC stream, or
// a flat fade. The checks follow the change for observe_symbols.
class cdm_switch_test extends cdm_top_test;
  localparam real PRE_ECHO_AMPLITUDE = 0.501187;  // 6 dB below the main path
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned SETTLE_PACKETS = 12;
  localparam real SETTLE_SYMBOLS = 8.0;
  localparam int unsigned PACKET_BITS = 1632;

  // Limits of the path switch (testbench description, section 5)
  localparam real LOW_LIMIT_SYMBOLS = 8.0;
  localparam real FLAG_LIMIT_SYMBOLS = 12.0;

  // Transmission and channel
  mode_e                 mode                          = MODE_2K;
  guard_e                guard                         = GUARD_1_4;
  const_e                constellation                 = CONST_64QAM;
  rate_e                 rate                          = RATE_2_3;
  real                   cn_db                         = 30.0;
  int unsigned           lock_symbols                  = LOCK_SYMBOLS;
  real                   observe_symbols               = 40.0;
  int unsigned           min_packets                   = 24;

  // Change while locked
  path_switch_e          path_switch                   = SWITCH_NONE;
  real                   echo_guard_fraction           = 1.0;
  real                   echo_db                       = 0.0;
  real                   pre_echo_fraction             = 0.4;
  bit                    remove                        = 1'b0;
  bit                    reading                       = 1'b0;
  real                   first_db                      = 0.0;
  int unsigned           later_delays             [$];
  real                   fade_db                       = 0.0;
  int unsigned           fade_symbols                  = 10;

  protected cdm_top_env  env;
  protected int unsigned switched_path;
  protected longint      event_symbol;
  protected real         event_at;
  protected int unsigned outer_restarts;

  // Flagged packets after the change, by their place in the sequence
  protected longint      flagged_numbers          [$];
  protected real         flagged_times            [$];
  protected bit          correct_numbers[longint];
  protected longint      gap_first                [$];
  protected longint      gap_last                 [$];
  protected int unsigned gap_missing              [$];

  function new(string name);
    super.new(name);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------
  protected function void add_channel();
    cdm_channel  channel = env.source.channel;
    int unsigned ng = env.config_h.ng();
    int unsigned period = env.config_h.nu() / 3;
    int unsigned lead;

    case (path_switch)
      SWITCH_ECHO_ON, SWITCH_ECHO_OFF: begin
        channel.add_echo(int'($floor(echo_guard_fraction * ng + 0.5)), 10.0 ** (echo_db / 20.0),
                         0.0);
        switched_path = 0;
        if (path_switch == SWITCH_ECHO_ON) channel.echoes.switch_path(0, 1'b1, NEVER);
      end

      // The main path is delayed by the lead, so that the weaker path can
      // come before it
      SWITCH_PRE_ECHO_ON: begin
        lead = int'($floor(pre_echo_fraction * (real'(period) - real'(ng)) / 2.0 + 0.5));
        channel.add_echo(lead, 1.0, 0.0);
        channel.add_echo(0, PRE_ECHO_AMPLITUDE, 0.0);
        channel.echoes.main_gain = 0.0;
        switched_path = 1;
        channel.echoes.switch_path(1, 1'b1, NEVER);
      end
      default: ;
    endcase

    // Reading sweep: the first path at delay 0 comes on after lock, ahead of
    // unit paths at later_delays
    if (reading) begin
      channel.add_echo(0, 10.0 ** (first_db / 20.0), 0.0);
      foreach (later_delays[i]) channel.add_echo(later_delays[i], 1.0, 0.0);
      channel.echoes.main_gain = 0.0;
      switched_path = 0;
      channel.echoes.switch_path(0, 1'b1, NEVER);
    end

    // The fade is placed when the change is due
    if (fade_db > 0.0) channel.add_flat_fade(0, 0, fade_db);
    if (cn_db > 0.0) channel.add_noise(cn_db, env.seed * 7 + 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Packet positions
  // ---------------------------------------------------------------------------
  // Byte j of codeword n is sent as air byte 204·n + j + (j mod 12)·204 − 2244
  // (testbench description, section 2.1), and air byte a lies in transmitted
  // symbol ⌊8·a / B⌋ for B information bits per symbol.
  protected function longint air_symbol(longint air_byte);
    longint bits = longint'(env.config_h.info_bits_per_symbol());
    return (air_byte * 8 >= 0) ? (air_byte * 8) / bits : -1;
  endfunction

  protected function void codeword_symbols(longint codeword, output longint first,
                                           output longint last);
    longint air;
    first = -1;
    last  = -1;
    for (int j = 0; j < CODEWORD_BYTES; j++) begin
      air = 204 * codeword + j + (j % FORNEY_BRANCHES) * 204 - longint'(PREROLL_BYTES);
      if (air < 0) continue;
      if (first < 0 || air_symbol(air) < first) first = air_symbol(air);
      if (air_symbol(air) > last) last = air_symbol(air);
    end
  endfunction

  // A codeword with any byte in symbols first to last
  protected function bit codeword_touches(longint codeword, longint first, longint last);
    longint air;
    longint symbol;
    for (int j = 0; j < CODEWORD_BYTES; j++) begin
      air = 204 * codeword + j + (j % FORNEY_BRANCHES) * 204 - longint'(PREROLL_BYTES);
      if (air < 0) continue;
      symbol = air_symbol(air);
      if (symbol >= first && symbol <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Watches after the change
  // ---------------------------------------------------------------------------
  // Every packet is seen in the clock in which the scoreboard takes it. The
  // scoreboard numbers a flagged packet as the next one, so a gap found at a
  // correct packet may hold the flagged packets since the last correct one.
  protected task automatic watch_packets();
    int unsigned delivered = env.scoreboard.delivered;
    int unsigned flagged = env.scoreboard.flagged;
    int unsigned missing = env.scoreboard.missing;
    longint      last_correct = env.scoreboard.last_sequence;
    forever begin
      @(posedge env.pins.clk);
      if (env.scoreboard.delivered == delivered) continue;
      if (env.scoreboard.flagged != flagged) begin
        flagged_numbers.push_back(env.scoreboard.last_sequence);
        flagged_times.push_back(env.symbols_now());
      end else begin
        if (env.scoreboard.missing != missing) begin
          gap_first.push_back(last_correct + 1);
          gap_last.push_back(env.scoreboard.last_sequence - 1);
          gap_missing.push_back(env.scoreboard.missing - missing);
        end
        last_correct = env.scoreboard.last_sequence;
        correct_numbers[last_correct] = 1'b1;
      end
      delivered = env.scoreboard.delivered;
      flagged   = env.scoreboard.flagged;
      missing   = env.scoreboard.missing;
    end
  endtask

  protected task automatic watch_restarts();
    longint seen = decoder_restarts;
    forever begin
      @(posedge env.pins.clk);
      if (decoder_restarts != seen) begin
        outer_restarts++;
        $display("%s: outer decoder restart at symbol %.2f, o_lock %b", name, env.symbols_now(),
                 env.pins.lock);
      end
      seen = decoder_restarts;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Change
  // ---------------------------------------------------------------------------
  protected task automatic apply_change();
    cdm_channel channel = env.source.channel;
    longint     period = longint'(env.source.tx.symbol_samples());
    bit         done;
    string      what;

    env.wait_packets(SETTLE_PACKETS, 80, done);
    while (env.symbols_now() < real'(env.lock_symbol) + SETTLE_SYMBOLS) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
    end
    window_locator_h.enabled = 1'b1;
    event_symbol = channel.samples / period + 2;
    if (path_switch != SWITCH_NONE) begin
      what = $sformatf("path switched %s", (path_switch == SWITCH_ECHO_OFF) ? "off" : "on");
      channel.switch_echo(switched_path, path_switch != SWITCH_ECHO_OFF, int'(event_symbol));
    end else if (reading) begin
      what = $sformatf("first path at %.1f dB switched on", first_db);
      channel.switch_echo(switched_path, 1'b1, int'(event_symbol));
      env.scoreboard.drops_allowed = 1'b1;
    end else if (remove) begin
      what = "symbol removed";
      channel.remove_symbol(int'(event_symbol));
      decoded_watch_h.new_phase_bit = (event_symbol + 1) *
          longint'(env.config_h.info_bits_per_symbol());
      decoded_watch_h.enabled = 1'b1;
      env.scoreboard.drops_allowed = 1'b1;
    end else begin
      what = $sformatf("flat fade of %.0f dB for %0d symbols", fade_db, fade_symbols);
      channel.move_fade(int'(event_symbol), fade_symbols);
    end
    env.allow_lock_loss(what);
    while (channel.samples < event_symbol * period) @(posedge env.pins.clk);
    event_at = env.symbols_now();
    $display("%s: %s at transmitted symbol %0d, symbol %.2f, channel %s", name, what, event_symbol,
             event_at, (channel.echoes == null) ? "flat" : channel.echoes.describe());
  endtask

  // ---------------------------------------------------------------------------
  // Lock and pilot phase
  // ---------------------------------------------------------------------------
  // o_lock is judged at every clock and the pilot phase every 1/16 symbol.
  // With check_fit, o_lock may be low only while the last window opened holds
  // a path outside its guard span, or from the first window F that fits after
  // one that does not until lock_clocks() after the last beat of window F + 2
  // (interface specification, section 8.4). Without it no low counts as
  // unexcused.
  protected task automatic watch_lock(real until_symbol, bit check_fit, output real low_symbols,
                                      output int unsigned unexcused,
                                      output int unsigned phase_lost);
    longint low_clocks = 0;
    longint late_clocks = 0;
    int     late_fit = -2;
    bit     was_low = 1'b0;

    phase_lost = 0;
    fork
      watch_phase(until_symbol, phase_lost);

      while (env.symbols_now() < until_symbol) begin
        @(posedge env.pins.clk);
        if (env.pins.lock === 1'b1) begin
          if (was_low && check_fit) report_rise();
          was_low = 1'b0;
          continue;
        end
        was_low = 1'b1;
        low_clocks++;
        if (!check_fit || lock_excused(late_fit)) continue;
        late_clocks++;
      end
    join
    low_symbols = real'(low_clocks) / real'(env.symbol_clocks());
    unexcused   = int'(late_clocks);
  endtask

  protected task automatic watch_phase(real until_symbol, inout int unsigned phase_lost);
    logic [31:0] chest;
    bit          lock_before = 1'b1;
    bit          lock;
    while (env.symbols_now() < until_symbol) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      env.firmware.read_register(CHEST_STATUS, chest);
      if (!chest[CHEST_STATUS_PILOT_PHASE_OK_SHIFT] || chest[CHEST_STATUS_PILOT_PHASE_FAIL_SHIFT]) begin
        if (phase_lost == 0) begin
          $display("%s: pilot phase lost at symbol %.2f, CHEST_STATUS 0x%08h", name,
                   env.symbols_now(), chest);
        end
        phase_lost++;
      end
      lock = (env.pins.lock === 1'b1);
      if (lock != lock_before) begin
        $display("%s: o_lock %s by symbol %.2f, %.2f after the change", name,
                 lock ? "rose" : "fell", env.symbols_now(), env.symbols_now() - event_at);
        if (!lock) report_loops();
      end
      lock_before = lock;
    end
  endtask

  // Clocks from the last beat of window R + 1 to the change of o_lock that
  // the profile of window R makes
  protected function longint lock_clocks();
    return (mode == MODE_8K) ? 49351 : 10923;
  endfunction

  // Margin of a rise of o_lock to the bound after the first fitting window
  protected function void report_rise();
    int window = window_locator_h.last_before(env.cycle);
    int first = (window < 0) ? -1 : window_locator_h.first_fit(window);
    if (first < 0 || first + 2 >= window_locator_h.closes.size()) begin
      $display("%s: o_lock rises at symbol %.2f before window F + 2 has closed", name,
               env.symbols_now());
      return;
    end
    $display("%s: o_lock rises at symbol %.2f, %0d clocks before the bound after window %0d", name,
             env.symbols_now(), window_locator_h.closes[first+2] + lock_clocks() - env.cycle,
             first);
  endfunction

  // A low o_lock in this clock under the rule of watch_lock. The first
  // unexcused clock of each first fitting window is reported.
  protected function bit lock_excused(inout int reported);
    int     window = window_locator_h.last_before(env.cycle);
    int     first;
    longint bound;

    if (window < 0) return 1'b0;
    if (window_locator_h.placed[window] && !window_locator_h.fits[window]) return 1'b1;
    first = window_locator_h.first_fit(window);
    if (first < 0) begin
      if (reported != -1) begin
        $display("%s: o_lock low at symbol %.2f with every window seen fitting",
                 name, env.symbols_now());
      end
      reported = -1;
      return 1'b0;
    end
    if (first + 2 >= window_locator_h.closes.size()) return 1'b1;
    bound = window_locator_h.closes[first+2] + lock_clocks();
    if (env.cycle <= bound) return 1'b1;
    if (reported != first) begin
      $display(
          "%s: o_lock low at symbol %.2f, %0d clocks past the bound after window %0d, the first that fits, opened at symbol %.2f",
          name, env.symbols_now(), env.cycle - bound, first,
          real'(window_locator_h.cycles[first]) / real'(env.symbol_clocks()));
    end
    reported = first;
    return 1'b0;
  endfunction

  protected task automatic report_loops();
    logic [31:0] loops;
    logic [31:0] chest;
    logic [31:0] outer;
    env.firmware.read_register(LOOP_STATUS, loops);
    env.firmware.read_register(CHEST_STATUS, chest);
    env.firmware.read_register(OUTER_STATUS, outer);
    $display(
        "%s: car_lock %0d sam_lock %0d tim_lock %0d tim_fit %0d pilot_phase_ok %0d sync %0d at symbol %.2f",
        name, loops[LOOP_STATUS_CAR_LOCK_SHIFT], loops[LOOP_STATUS_SAM_LOCK_SHIFT],
        loops[LOOP_STATUS_TIM_LOCK_SHIFT], loops[LOOP_STATUS_TIM_FIT_SHIFT],
        chest[CHEST_STATUS_PILOT_PHASE_OK_SHIFT], outer[OUTER_STATUS_SYNC_SHIFT],
        env.symbols_now());
  endtask

  // Windows after the change whose paths fall outside the guard span
  protected function void report_windows();
    int unsigned outside = 0;
    int unsigned placed = 0;
    int unsigned unplaced = 0;
    real         first = 1.0e9;
    real         last = -1.0e9;
    foreach (window_locator_h.cycles[i]) begin
      if (real'(window_locator_h.cycles[i]) / real'(env.symbol_clocks()) < event_at) continue;
      if (!window_locator_h.placed[i]) begin
        unplaced++;
        continue;
      end
      placed++;
      if (!window_locator_h.fits[i]) outside++;
      if (window_locator_h.earliest[i] < first) first = window_locator_h.earliest[i];
      if (window_locator_h.latest[i] > last) last = window_locator_h.latest[i];
    end
    $display(
        "METRIC %s windows %0d placed %0d unplaced %0d outside, paths from %.1f to %.1f in the window frame, guard %0d",
        name, placed, unplaced, outside, first, last, env.config_h.ng());
    if (placed == 0) env.fail("no FFT window placed after the change");
  endfunction

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  // Path switch: o_lock low only as watch_lock allows and for at most
  // LOW_LIMIT_SYMBOLS, no packet missing, flagged packets only from codewords
  // with a byte in the first FLAG_LIMIT_SYMBOLS symbols after the switch, and
  // the pilot phase never lost.
  protected task automatic check_switch(int unsigned delivered_before);
    real         low_symbols;
    int unsigned unexcused;
    int unsigned phase_lost;
    int unsigned late_flags = 0;
    longint      last_symbol = event_symbol + longint'(FLAG_LIMIT_SYMBOLS) - 1;

    watch_lock(event_at + observe_symbols, 1'b1, low_symbols, unexcused, phase_lost);
    report_windows();
    $display(
        "METRIC %s lock_low %.2f symbols after the change, limit %.0f, %0d clocks past the lock output bound",
        name, low_symbols, LOW_LIMIT_SYMBOLS, unexcused);
    if (low_symbols > LOW_LIMIT_SYMBOLS) begin
      env.fail(
          $sformatf(
          "o_lock low %.2f symbols after the switch, limit %.0f", low_symbols, LOW_LIMIT_SYMBOLS));
    end
    if (unexcused != 0) begin
      env.fail($sformatf(
               "o_lock low for %.4f symbols outside a window with a path outside the guard span and past the bound of the lock output",
               real'(unexcused) / real'(env.symbol_clocks())
               ));
    end
    if (env.pins.lock !== 1'b1) env.fail("o_lock low at the end of the observation");
    if (phase_lost != 0) begin
      env.fail($sformatf("pilot phase lost in %0d of the samples after the switch", phase_lost));
    end
    foreach (flagged_numbers[i]) begin
      if (!codeword_touches(flagged_numbers[i], event_symbol, last_symbol)) begin
        if (late_flags == 0) begin
          $display("%s: packet %0d flagged at symbol %.2f, outside symbols %0d to %0d", name,
                   flagged_numbers[i], flagged_times[i], event_symbol, last_symbol);
        end
        late_flags++;
      end
    end
    $display(
        "METRIC %s flagged %0d after the change, %0d outside the %.0f symbols, outer restarts %0d",
        name, flagged_numbers.size(), late_flags, FLAG_LIMIT_SYMBOLS, outer_restarts);
    if (late_flags != 0) begin
      env.fail($sformatf(
               "%0d flagged packets outside the %.0f symbols after the switch",
               late_flags,
               FLAG_LIMIT_SYMBOLS
               ));
    end
    check_flow(delivered_before);
  endtask

  // Packets keep the multiplex's rate from the change to the end, two
  // allowed for those cut by the ends. Together with the scoreboard, which
  // takes a flagged packet as the next in sequence and fails on a gap, this
  // leaves no packet missing.
  protected function void check_flow(int unsigned delivered_before);
    real rate = real'(env.config_h.info_bits_per_symbol()) / real'(CODEWORD_BYTES * 8);
    int  minimum = int'($floor(rate * (env.symbols_now() - event_at))) - 2;
    int  delivered = int'(env.scoreboard.delivered - delivered_before);
    $display("METRIC %s packets %0d after the change, minimum %0d", name, delivered, minimum);
    if (delivered < minimum) begin
      env.fail($sformatf(
               "%0d packets in the %.1f symbols after the change, at least %0d expected",
               delivered,
               env.symbols_now() - event_at,
               minimum
               ));
    end
  endfunction

  // Removed symbol: packets in order and none repeated (the scoreboard), only
  // codewords with a byte in the removed symbol missing and no more than
  // ⌈B / 1632⌉ + 1 of them, and the outer decoder's bound on the new phase
  // counted from packet 0, the first packet of the new phase whose bits are
  // decoded without error (outer decoder datasheet, section 3.4). No document
  // bounds the time from the removal to packet 0, so the count of codewords
  // past the removed symbol's against phase_limit() is kept as well.
  protected task automatic check_removal(int unsigned delivered_before);
    real         low_symbols;
    int unsigned unexcused;
    int unsigned phase_lost;
    longint      first_carried = -1;
    longint      last_carried = -1;
    int unsigned missing = 0;
    int unsigned carried = 0;
    int unsigned beyond;
    int unsigned limit = phase_limit();
    longint      bits = longint'(env.config_h.info_bits_per_symbol());
    longint      low = (event_symbol * bits / 8 - 204) / 204;
    longint      high = ((event_symbol + 1) * bits / 8 + longint'(PREROLL_BYTES)) / 204 + 1;
    int unsigned bad_gaps = 0;
    int unsigned in_gap;
    int unsigned lost_limit = int'((bits + PACKET_BITS - 1) / PACKET_BITS) + 1;
    int unsigned new_phase_limit;
    longint      packet_zero;
    longint      last_correct = -1;
    longint      wanted;
    int unsigned late = 0;
    longint      first_late = -1;
    real         right_at = -1.0;
    real         zero_at = -1.0;
    real         deadline = event_at + 2.0 * observe_symbols;

    new_phase_bound(new_phase_limit);
    watch_lock(event_at + observe_symbols, 1'b0, low_symbols, unexcused, phase_lost);

    // Codeword n of the new phase leaves once packet n + 11 has arrived, and
    // the decoder latency is well below a symbol
    while (decoded_watch_h.first_packet < 0 && env.symbols_now() < deadline)
      @(posedge env.pins.clk);
    packet_zero = decoded_watch_h.first_packet;
    if (packet_zero >= 0) begin
      wanted = 8 * (204 * (packet_zero + longint'(new_phase_limit) + 12) - longint'(PREROLL_BYTES));
      while (decoded_watch_h.position < wanted && env.symbols_now() < deadline)
        @(posedge env.pins.clk);
      repeat (env.symbol_clocks()) @(posedge env.pins.clk);
      right_at = real'(decoded_watch_h.run_start_cycle) / real'(env.symbol_clocks()) - event_at;
      zero_at = real'(decoded_watch_h.first_packet_cycle) / real'(env.symbol_clocks()) - event_at;
    end
    decoded_watch_h.enabled = 1'b0;

    for (longint n = (low < 0) ? 0 : low; n <= high; n++) begin
      if (!codeword_touches(n, event_symbol, event_symbol)) continue;
      if (first_carried < 0) first_carried = n;
      last_carried = n;
    end

    // Each gap may lack only codewords of the removed symbol
    foreach (gap_missing[i]) begin
      in_gap = 0;
      for (longint n = gap_first[i]; n <= gap_last[i]; n++) begin
        if (n >= first_carried && n <= last_carried) in_gap++;
      end
      $display("%s: %0d missing among packets %0d to %0d, %0d of which the removed symbol carries",
               name, gap_missing[i], gap_first[i], gap_last[i], in_gap);
      missing += gap_missing[i];
      carried += in_gap;
      if (gap_missing[i] > in_gap) bad_gaps++;
    end

    // Codewords past the carried ones that did not leave correct, up to the
    // last correct one
    beyond = 0;
    for (longint n = last_carried + 1; n < env.scoreboard.last_sequence; n++) begin
      if (!correct_numbers.exists(n)) beyond++;
    end

    // From codeword n of the new phase on, every codeword leaves correct
    foreach (correct_numbers[n]) last_correct = n;
    if (packet_zero >= 0) begin
      for (longint n = packet_zero + longint'(new_phase_limit); n <= last_correct; n++) begin
        if (correct_numbers.exists(n)) continue;
        if (first_late < 0) first_late = n;
        late++;
      end
    end

    $display(
        "METRIC %s removed symbol %0d carries codewords %0d to %0d, %0d missing (%0d of them carried), limit %0d, %0d not correct past them, limit %0d, o_lock low %.2f symbols, pilot phase lost %0d samples, outer restarts %0d",
        name, event_symbol, first_carried, last_carried, missing, carried, lost_limit, beyond,
        limit, low_symbols, phase_lost, outer_restarts);
    if (packet_zero < 0) begin
      $display("METRIC %s no packet of the new phase decoded without error, last correct %0d",
               name, last_correct);
    end else begin
      $display(
          "METRIC %s decoded bits right from %.2f symbols after the removal, packet 0 of the new phase is codeword %0d, whole at %.2f symbols, %0d wrong bits after it, %0d codewords not correct from codeword %0d (packet 0 + %0d) to the last correct %0d",
          name, right_at, packet_zero, zero_at, decoded_watch_h.errors_after, late,
          packet_zero + longint'(new_phase_limit), new_phase_limit, last_correct);
    end
    if (bad_gaps != 0) begin
      env.fail($sformatf(
               "%0d packets missing in %0d gaps, more than the removed symbol carries in %0d of them",
               missing,
               gap_missing.size(),
               bad_gaps
               ));
    end
    if (missing > lost_limit) begin
      env.fail($sformatf("%0d packets missing after the removal of %0d bits, limit %0d", missing,
                         bits, lost_limit));
    end
    if (beyond > limit) begin
      env.fail(
          $sformatf(
          "%0d codewords after those of the removed symbol not correct, limit %0d", beyond, limit));
    end
    if (env.scoreboard.last_sequence <= last_carried) begin
      env.fail($sformatf(
               "no correct packet after codeword %0d, the last of the removed symbol", last_carried
               ));
    end
    if (packet_zero < 0) begin
      env.fail($sformatf("no packet of the new phase decoded without error by symbol %.2f",
                         env.symbols_now()));
    end else begin
      if (last_correct < packet_zero + longint'(new_phase_limit)) begin
        env.fail($sformatf(
                 "codeword %0d, packet 0 + %0d of the new phase, not delivered correct by symbol %.2f",
                 packet_zero + longint'(new_phase_limit), new_phase_limit, env.symbols_now()));
      end
      if (late != 0) begin
        env.fail($sformatf(
                 "%0d codewords not correct from codeword %0d on, the first %0d, where packet 0 of the new phase is %0d and the limit %0d",
                 late, packet_zero + longint'(new_phase_limit), first_late, packet_zero,
                 new_phase_limit));
      end
    end
    check_flow(delivered_before);
  endtask

  // Codewords counted from the removal: at most D − 11 past those of the
  // removed symbol, with D = 26 + 8·⌈(O + max(0, C − 9)) / 8⌉ at the reset
  // values. The outer decoder datasheet counts its own bound from packet 0
  // (new_phase_bound), and no document bounds the time from the removal to
  // packet 0, so this count stands in for that bound.
  protected function int unsigned phase_limit();
    int unsigned confirm = OUTER_CFG_RESET[OUTER_CFG_SYNC_CONFIRM_SHIFT+:4];
    int unsigned other = OUTER_SYNC_RESET[OUTER_SYNC_SYNC_OTHER_SHIFT+:4];
    int unsigned late = (confirm > 9) ? confirm - 9 : 0;
    if (confirm == 0) confirm = 1;
    if (other == 0) other = 1;
    return 26 + 8 * ((other + late + 7) / 8) - 11;
  endfunction

  // The first correct codeword of the new phase is codeword
  // n = max(15, C − 1) + O − 1 of it at the latest (outer decoder datasheet,
  // section 3.4), with C and O as programmed
  protected task automatic new_phase_bound(output int unsigned n);
    logic        [31:0] outer_cfg;
    logic        [31:0] outer_sync;
    int unsigned        confirm;
    int unsigned        other;
    env.firmware.read_register(OUTER_CFG, outer_cfg);
    env.firmware.read_register(OUTER_SYNC, outer_sync);
    confirm = outer_cfg[OUTER_CFG_SYNC_CONFIRM_SHIFT+:4];
    other = outer_sync[OUTER_SYNC_SYNC_OTHER_SHIFT+:4];
    if (confirm == 0) confirm = 1;
    if (other == 0) other = 1;
    n = ((confirm > 16) ? confirm - 1 : 15) + other - 1;
  endtask

  // Flat fade: no packet missing (the scoreboard and the flow), and no
  // restart of acquisition or of the outer decoder
  protected task automatic check_fade(int unsigned delivered_before, logic [31:0] restarts_before);
    real                low_symbols;
    int unsigned        unexcused;
    int unsigned        phase_lost;
    logic        [31:0] restarts;

    watch_lock(event_at + observe_symbols, 1'b0, low_symbols, unexcused, phase_lost);
    env.firmware.read_register(RESTART_COUNT, restarts);
    $display(
        "METRIC %s fade ridden with o_lock low %.2f symbols, %0d flagged, pilot phase lost %0d samples, %0d restarts, outer restarts %0d",
        name, low_symbols, flagged_numbers.size(), phase_lost, restarts - restarts_before,
        outer_restarts);
    if (restarts != restarts_before) begin
      env.fail($sformatf("RESTART_COUNT rose by %0d during the fade", restarts - restarts_before));
    end
    if (outer_restarts != 0) begin
      env.fail($sformatf("%0d outer decoder restarts during the fade", outer_restarts));
    end
    check_flow(delivered_before);
  endtask

  // Reading sweep: the anchor move of the reading check must come within
  // 2^(n+1) symbols and one profile after the last window jump since the
  // switch, or after the switch itself. A centroid comes every 2^n symbols, a
  // jump drops the waiting one and restarts the gather, and a centroid that
  // finds fewer than 2^(n-1) gathered profiles moves nothing, so the second
  // centroid after the jump decides once the next profile has ended. No move
  // is expected when every window since the last jump fits. Judging starts at
  // the first window placed after that wait, whenever the move came, because
  // no bound is given on the window jump and the held extent that follow a
  // move. From there, for READ_CHECK_SYMBOLS, the extent spans the true
  // paths, every placed window fits, o_lock is low only as watch_lock allows,
  // and every codeword lying wholly in the symbols of these windows leaves
  // correct.
  localparam int unsigned READ_LOG2 = 5;
  localparam real READ_PROFILE_SYMBOLS = 2.0;
  localparam real READ_CHECK_SYMBOLS = 24.0;
  localparam int unsigned SPAN_TOLERANCE = 8;

  protected task automatic check_reading();
    logic        [31:0] extent;
    logic        [31:0] reading_value;
    longint             poll = longint'(env.symbol_clocks() / 64);
    longint             switch_cycle = env.cycle;
    real                wait_symbols = real'(2 << READ_LOG2) + READ_PROFILE_SYMBOLS;
    real                last_jump = event_at;
    real                deadline;
    int unsigned        moves_before;
    int unsigned        moves;
    bit                 moved = 1'b0;
    bit                 wrong = 1'b0;
    longint             moved_cycle;
    int                 first = -1;
    longint             first_symbol;
    real                check_end;
    longint             last_symbol;
    longint             codeword_first;
    longint             codeword_last;
    real                low_symbols;
    int unsigned        late_clocks;
    int unsigned        phase_lost;
    int unsigned        delivered_before;
    int unsigned        spread = 0;
    int unsigned        span;
    int unsigned        outside = 0;
    int unsigned        placed = 0;
    int unsigned        judged_flagged = 0;
    int unsigned        judged_missing = 0;
    int unsigned        judged_correct = 0;
    real                middle_seen = 0.0;

    foreach (later_delays[i]) if (later_delays[i] > spread) spread = later_delays[i];
    env.firmware.read_register(TIM_READING, reading_value);
    moves_before = reading_value[TIM_READING_MOVES_SHIFT+:8];
    deadline = last_jump + wait_symbols;

    // Anchor move or the end of the wait
    forever begin
      repeat (poll) @(posedge env.pins.clk);
      env.firmware.read_register(TIM_READING, reading_value);
      moves = reading_value[TIM_READING_MOVES_SHIFT+:8];
      if (moves != moves_before) begin
        moved = 1'b1;
        moved_cycle = env.cycle;
        break;
      end
      foreach (window_locator_h.jumped[i]) begin
        if (window_locator_h.jumped[i] && window_locator_h.cycles[i] >= switch_cycle)
          last_jump = real'(window_locator_h.cycles[i]) / real'(env.symbol_clocks());
      end
      deadline = last_jump + wait_symbols;
      if (env.symbols_now() > deadline) break;
    end

    if (moved) begin
      $display("%s: anchor move %0d at symbol %.2f, %.2f after the last jump at %.2f, wait %.0f",
               name, moves, real'(moved_cycle) / real'(env.symbol_clocks()),
               real'(moved_cycle) / real'(env.symbol_clocks()) - last_jump, last_jump,
               wait_symbols);
      while (env.symbols_now() < deadline) @(posedge env.pins.clk);
    end else begin
      foreach (window_locator_h.cycles[i]) begin
        if (real'(window_locator_h.cycles[i]) / real'(env.symbol_clocks()) < last_jump) continue;
        if (window_locator_h.placed[i] && !window_locator_h.fits[i]) wrong = 1'b1;
      end
      $display("%s: no anchor move by symbol %.2f, %.0f symbols after the last jump at %.2f", name,
               env.symbols_now(), wait_symbols, last_jump);
      if (wrong) begin
        env.fail($sformatf(
                 "no anchor move by symbol %.2f, %.0f symbols after the last jump, with windows since the jump holding a path outside the guard span",
                 env.symbols_now(), wait_symbols));
      end
    end
    first = window_locator_h.cycles.size();
    while (window_locator_h.cycles.size() <= first) @(posedge env.pins.clk);

    // Judged span
    event_at = real'(window_locator_h.cycles[first]) / real'(env.symbol_clocks());
    check_end = event_at + READ_CHECK_SYMBOLS;
    delivered_before = env.scoreboard.delivered;
    watch_lock(check_end, 1'b1, low_symbols, late_clocks, phase_lost);

    env.firmware.read_register(EXTENT, extent);
    env.firmware.read_register(TIM_READING, reading_value);
    span = extent[EXTENT_SPAN_SHIFT+:13];
    first_symbol = -1;
    last_symbol = -1;
    for (int i = first; i < window_locator_h.cycles.size(); i++) begin
      if (real'(window_locator_h.cycles[i]) / real'(env.symbol_clocks()) >= check_end) break;
      if (!window_locator_h.placed[i]) continue;
      if (first_symbol < 0) first_symbol = window_locator_h.symbols[i] - longint'(i - first);
      last_symbol = window_locator_h.symbols[i];
      placed++;
      if (!window_locator_h.fits[i]) outside++;
      middle_seen = (window_locator_h.earliest[i] + window_locator_h.latest[i]) / 2.0;
    end

    // Codewords wholly in the judged symbols
    foreach (flagged_numbers[i]) begin
      codeword_symbols(flagged_numbers[i], codeword_first, codeword_last);
      if (codeword_first >= first_symbol && codeword_last <= last_symbol) judged_flagged++;
    end
    foreach (gap_missing[i]) begin
      for (longint n = gap_first[i]; n <= gap_last[i]; n++) begin
        codeword_symbols(n, codeword_first, codeword_last);
        if (codeword_first >= first_symbol && codeword_last <= last_symbol) judged_missing++;
      end
    end
    foreach (correct_numbers[n]) begin
      codeword_symbols(n, codeword_first, codeword_last);
      if (codeword_first >= first_symbol && codeword_last <= last_symbol) judged_correct++;
    end

    $display(
        "METRIC %s reading span %0d (valid %0d) for paths %0d apart, centre %0d, true middle %.1f, TIM_READING valid %0d moves %0d centroid %0d, from symbol %.2f windows %0d placed %0d outside, o_lock low %.2f, %.4f past the bound, codewords in symbols %0d to %0d correct %0d flagged %0d missing %0d",
        name, span, extent[EXTENT_VALID_SHIFT], spread, $signed(extent[EXTENT_CENTRE_SHIFT+:14]),
        middle_seen, reading_value[TIM_READING_VALID_SHIFT],
        reading_value[TIM_READING_MOVES_SHIFT+:8],
        $signed(reading_value[TIM_READING_CENTROID_SHIFT+:14]), event_at, placed, outside,
        low_symbols, real'(late_clocks) / real'(env.symbol_clocks()), first_symbol, last_symbol,
        judged_correct, judged_flagged, judged_missing);
    if (!extent[EXTENT_VALID_SHIFT] || span > spread + SPAN_TOLERANCE ||
        span + SPAN_TOLERANCE < spread) begin
      env.fail($sformatf(
               "EXTENT.span %0d for paths %0d apart, tolerance %0d", span, spread, SPAN_TOLERANCE));
    end
    if (placed == 0) env.fail("no FFT window placed after the anchor move");
    if (outside != 0) begin
      env.fail($sformatf(
               "%0d of %0d windows with a path outside the guard span after the anchor move",
               outside,
               placed
               ));
    end
    if (late_clocks != 0) begin
      env.fail($sformatf("o_lock low %.4f symbols with the last window fitting and past the bound of the lock output",
                         real'(late_clocks) / real'(env.symbol_clocks())));
    end
    if (env.pins.lock !== 1'b1) env.fail("o_lock low at the end of the observation");
    if (judged_correct == 0) begin
      env.fail($sformatf("no correct codeword lying wholly in symbols %0d to %0d", first_symbol,
                         last_symbol));
    end
    if (judged_flagged != 0 || judged_missing != 0) begin
      env.fail($sformatf(
               "%0d flagged and %0d missing codewords lying wholly in symbols %0d to %0d",
               judged_flagged,
               judged_missing,
               first_symbol,
               last_symbol
               ));
    end
    check_flow(delivered_before);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task body();
    bit                 locked;
    int unsigned        delivered_before;
    logic        [31:0] restarts_before;

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.guard = guard;
    env.config_h.constellation = constellation;
    env.config_h.rate = rate;
    env.build();
    add_channel();
    window_locator_h = new(env);
    decoded_watch_h = new(env);
    watchdog_cycles = longint'(lock_symbols + 200 + int'(observe_symbols)) *
        longint'(env.symbol_clocks());
    outer_restarts = 0;

    env.start();

    // The reading check is off at reset, so the sweep turns it on
    if (reading) begin
      env.firmware.apb.write(TIM_ANCHOR, TIM_ANCHOR_RESET |
                                         (32'(READ_LOG2) << TIM_ANCHOR_READ_LOG2_SHIFT));
    end
    env.wait_lock(lock_symbols, locked);
    if (locked) begin
      apply_change();
      delivered_before = env.scoreboard.delivered;
      env.firmware.read_register(RESTART_COUNT, restarts_before);
      fork
        watch_packets();
        watch_restarts();
      join_none
      if (path_switch != SWITCH_NONE) check_switch(delivered_before);
      else if (reading) check_reading();
      else if (remove) check_removal(delivered_before);
      else check_fade(delivered_before, restarts_before);
    end
    window_locator_h.enabled = 1'b0;
    decoded_watch_h.enabled = 1'b0;
    env.finish(min_packets, 1'b0);
  endtask
endclass
