// =============================================================================
// cdm_mon_pkg.sv : boundary stream statistics and soft-metric checker
// =============================================================================

package cdm_mon_pkg;
  import cdm_pkg::*;
  import cdm_tx_pkg::*;

  typedef enum int {
    BEATS_ANY,
    BEATS_CARRIERS,
    BEATS_DATA_CELLS,
    BEATS_TPS_CELLS,
    BEATS_FFT_SIZE
  } beats_rule_e;

  function automatic int unsigned symbol_beats(beats_rule_e rule, mode_e mode);
    case (rule)
      BEATS_CARRIERS:   return k_of(mode);
      BEATS_DATA_CELLS: return nmax_of(mode);
      BEATS_TPS_CELLS:  return (mode == MODE_2K) ? TPS_COUNT_2K : TPS_COUNT_8K;
      BEATS_FFT_SIZE:   return nu_of(mode);
      default:          return 0;
    endcase
  endfunction

  // ===========================================================================
  // Beat and symbol counts of every boundary stream
  // ===========================================================================
  class cdm_boundary_stats;
    string names[$];
    longint beats[string];
    longint symbols[string];
    longint errors[string];

    function void add(string name);
      names.push_back(name);
      beats[name]   = 0;
      symbols[name] = 0;
      errors[name]  = 0;
    endfunction

    function void beat(string name, bit first);
      beats[name]++;
      if (first) symbols[name]++;
    endfunction

    function void error(string name);
      errors[name]++;
    endfunction

    function longint total_errors();
      longint total = 0;
      foreach (names[i]) total += errors[names[i]];
      return total;
    endfunction

    // The first silent stream shows where the chain stopped
    function string first_silent();
      foreach (names[i]) if (beats[names[i]] == 0) return names[i];
      return "";
    endfunction

    function void report();
      $display("Boundary stream             beats    symbols   errors");
      foreach (names[i]) begin
        string label = names[i];
        while (label.len() < 18) label = {label, " "};
        $display("  %s %12d %10d %8d", label, beats[names[i]], symbols[names[i]], errors[names[i]]);
      end
    endfunction
  endclass

  cdm_boundary_stats boundary_stats_h;

  function automatic cdm_boundary_stats boundary_stats();
    if (boundary_stats_h == null) boundary_stats_h = new();
    return boundary_stats_h;
  endfunction

  // ===========================================================================
  // Soft metrics against the recursion on the equalized cell
  // ===========================================================================
  typedef struct packed {
    logic       symbol_start;
    logic       blank;           // symbol of all-zero cells, no place to align on
    logic       erase_x;
    logic       erase_y;
    logic [7:0] soft_x;
    logic [7:0] soft_y;
  } expected_pair_t;

  class cdm_soft_checker;
    localparam int unsigned ALIGN_PAIRS = 64;
    localparam int unsigned TOLERANCE = 1;

    cdm_tables            tables;
    local sample_t        z_re            [$];
    local sample_t        z_im            [$];
    local int unsigned    csi             [$];
    local desc_t          desc;
    local bit             collecting;
    local expected_pair_t expected        [$];
    local desc_t          last_desc;
    local int unsigned    last_pairs      = 0;
    local pair_beat_t     waiting         [$];
    local int unsigned    pairs_skipped        = 0;
    local bit             aligned;

    int unsigned          symbols_built;
    int unsigned          symbols_erased;
    int unsigned          symbols_skipped;
    int unsigned          readouts_erased = 0;
    int unsigned          informative_symbols = 0;
    longint               pairs_checked;
    int unsigned          mismatches;
    int unsigned          unmatched;
    int unsigned          max_difference;
    bit                   quiet;

    function new(cdm_tables tables);
      this.tables = tables;
      symbols_built = 0;
      symbols_erased = 0;
      symbols_skipped = 0;
      pairs_checked = 0;
      mismatches = 0;
      unmatched = 0;
      max_difference = 0;
      quiet = 1'b0;
      flush();
    endfunction

    local function void fail(string message);
      if (quiet) $display("soft metrics: %s", message);
      else $error("soft metrics: %s", message);
    endfunction

    function void flush();
      z_re.delete();
      z_im.delete();
      csi.delete();
      expected.delete();
      last_pairs = 0;
      waiting.delete();
      collecting = 1'b0;
      aligned = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Equalized cells
    // -------------------------------------------------------------------------
    // With +soft_dump every equalized symbol and every pair goes to
    // soft_dump.txt in the output folder, for a check outside the simulator
    local int dump = 0;
    local bit dump_checked = 1'b0;

    local function void open_dump();
      string outdir;
      dump_checked = 1'b1;
      if (!$test$plusargs("soft_dump")) return;
      if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
      dump = $fopen({outdir, "/soft_dump.txt"}, "w");
    endfunction

    function void eq_beat(eq_beat_t beat, desc_t beat_desc);
      if (!dump_checked) open_dump();
      if (beat.first) erase_last_readout(beat_desc);
      if (beat.first) begin
        z_re.delete();
        z_im.delete();
        csi.delete();
        desc = beat_desc;
        collecting = 1'b1;
        if (dump != 0) begin
          $fwrite(dump, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", desc.seq, desc.sym_idx,
                  desc.constellation, desc.rate, desc.pilot_phase_ok, desc.est_valid,
                  desc.frame_sync, desc.seq_break, desc.mode);
          $fflush(dump);
        end
      end
      if (!collecting) return;
      z_re.push_back(beat.z.re);
      z_im.push_back(beat.z.im);
      csi.push_back(32'(beat.csi));
      if (dump != 0) $fwrite(dump, "C %0d %0d %0d\n", beat.z.re, beat.z.im, beat.csi);
      if (beat.last) begin
        build_symbol();
        collecting = 1'b0;
      end
    endfunction

    // round(4 D csi / 64) saturated to 15, D from the recursion
    static function int soft_value(real metric, int unsigned weight);
      real value = $floor(4.0 * metric * weight / CSI_UNIT + 0.5);
      if (value > SOFT_MAX) return SOFT_MAX;
      if (value < -SOFT_MAX) return -SOFT_MAX;
      return int'(value);
    endfunction

    static function void cell_metrics(sample_t re, sample_t im, int unsigned weight,
                                      const_e constellation, ref int metrics[6]);
      int unsigned width = bits_per_cell(constellation);
      int unsigned levels = width / 2;
      real         scale = $sqrt(ask_norm(constellation)) / CELL_UNIT;
      real         metric;
      for (int axis = 0; axis < 2; axis++) begin
        metric = ((axis == 0) ? real'(re) : real'(im)) * scale;
        for (int m = levels - 1; m >= 0; m--) begin
          metrics[axis+2*(levels-1-m)] = soft_value(metric, weight);
          metric = real'(1 << m) - ((metric < 0.0) ? -metric : metric);
        end
      end
    endfunction

    local function void build_symbol();
      int unsigned    nmax = nmax_of(desc.mode);
      int unsigned    width = bits_per_cell(desc.constellation);
      int unsigned    block_bits = BLOCK_CELLS * width;
      int unsigned    period = puncture_period(desc.rate);
      int             hq_table                                  [ $];
      int             perm_table                                [ $];
      int             metrics                                   [];
      int             words                                     [];
      int             coded                                     [];
      int             cell_soft                                 [ 6];
      int unsigned    position;
      int unsigned    steps;
      expected_pair_t pair;
      bit             blank = 1'b1;

      if (z_re.size() != nmax) begin
        symbols_erased++;
        last_pairs = 0;
        return;
      end
      tables.hq(desc.mode, hq_table);
      tables.perm(desc.constellation, perm_table);
      foreach (z_re[q]) if (z_re[q] != 0 || z_im[q] != 0) blank = 1'b0;

      // Pairs skipped while only blank symbols were known do not count
      // toward the give-up limit
      if (!blank && informative_symbols++ == 0) pairs_skipped = 0;

      metrics = new[nmax * width];
      for (int unsigned q = 0; q < nmax; q++) begin
        cell_metrics(z_re[q], z_im[q], csi[q], desc.constellation, cell_soft);
        for (int unsigned i = 0; i < width; i++) metrics[q*width+i] = cell_soft[i];
      end

      // Symbol deinterleaving by parity, then bit deinterleaving
      words = new[nmax * width];
      for (int unsigned q = 0; q < nmax; q++) begin
        for (int unsigned i = 0; i < width; i++) begin
          if (desc.sym_idx[0] == 1'b0) words[q*width+i] = metrics[hq_table[q]*width+i];
          else words[hq_table[q]*width+i] = metrics[q*width+i];
        end
      end
      coded = new[nmax * width];
      for (int unsigned j = 0; j < nmax * width; j++) begin
        coded[(j/block_bits)*block_bits+perm_table[j%block_bits]] = words[j];
      end

      // Depuncturing
      steps = nmax * width * period / puncture_sent(desc.rate);
      position = 0;
      for (int unsigned step = 0; step < steps; step++) begin
        pair = '0;
        pair.symbol_start = (step == 0);
        pair.blank = blank;
        if (puncture_x(desc.rate, step % period)) begin
          pair.soft_x = 8'(coded[position]);
          position++;
        end else begin
          pair.erase_x = 1'b1;
        end
        if (puncture_y(desc.rate, step % period)) begin
          pair.soft_y = 8'(coded[position]);
          position++;
        end else begin
          pair.erase_y = 1'b1;
        end
        expected.push_back(pair);
      end
      last_desc = desc;
      last_pairs = steps;
      symbols_built++;
      if (aligned == 1'b0 && waiting.size() >= ALIGN_PAIRS) align();
    endfunction

    // A stored symbol is read out while the next one arrives, and its whole
    // readout is erased unless the next symbol has the other parity and the
    // same mode (demapper datasheet, readout rules). Its pairs still waiting
    // in the queue are turned into erasures, which cannot place the stream.
    local function void erase_last_readout(desc_t next);
      int unsigned first;
      if (last_pairs == 0) return;
      if (next.sym_idx[0] != last_desc.sym_idx[0] && next.mode == last_desc.mode) begin
        last_pairs = 0;
        return;
      end
      first = (expected.size() > last_pairs) ? expected.size() - last_pairs : 0;
      for (int unsigned i = first; i < expected.size(); i++) begin
        expected[i].blank = 1'b1;
        expected[i].erase_x = 1'b1;
        expected[i].erase_y = 1'b1;
        expected[i].soft_x = '0;
        expected[i].soft_y = '0;
      end
      readouts_erased++;
      last_pairs = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Depunctured pairs
    // -------------------------------------------------------------------------
    local function int difference(logic [7:0] expected_soft, soft_t seen);
      int diff = int'($signed(expected_soft)) - int'(seen);
      return (diff < 0) ? -diff : diff;
    endfunction

    local function bit pair_matches(expected_pair_t want, pair_beat_t seen);
      if (want.erase_x != seen.erase_x || want.erase_y != seen.erase_y) return 1'b0;
      if (!want.erase_x && difference(want.soft_x, seen.soft_x) > TOLERANCE) return 1'b0;
      if (!want.erase_y && difference(want.soft_y, seen.soft_y) > TOLERANCE) return 1'b0;
      return 1'b1;
    endfunction

    // Find the symbol whose first pairs match the waiting ones. Symbols the
    // demapper never passed on (before its first full symbol) are skipped.
    // Pairs that carry no soft value (erased symbols, or symbols before the
    // channel estimate is valid) cannot place the stream, and a window that
    // matches no symbol start moves on by one pair.
    local function void align();
      int unsigned start = 0;
      bit          found;
      bit          informative = 1'b0;
      for (int unsigned i = 0; i < ALIGN_PAIRS; i++) begin
        if (waiting[i].soft_x != 0 || waiting[i].soft_y != 0) informative = 1'b1;
      end
      if (!informative) begin
        void'(waiting.pop_front());
        pairs_skipped++;
        return;
      end
      while (start + ALIGN_PAIRS <= expected.size()) begin
        // Symbols of zero cells all give the same pattern (0 and 8 in 16-QAM),
        // so the stream is placed only on a symbol that carries cells
        if (expected[start].symbol_start && !expected[start].blank) begin
          found = 1'b1;
          for (int unsigned i = 0; i < ALIGN_PAIRS; i++) begin
            if (!pair_matches(expected[start+i], waiting[i])) begin
              found = 1'b0;
              break;
            end
          end
          if (found) begin
            for (int unsigned i = 0; i < start; i++) begin
              if (expected[0].symbol_start) symbols_skipped++;
              void'(expected.pop_front());
            end
            aligned = 1'b1;
            while (waiting.size() != 0) compare(waiting.pop_front());
            return;
          end
        end
        start++;
      end
      void'(waiting.pop_front());
      pairs_skipped++;
    endfunction

    local function void compare(pair_beat_t seen);
      expected_pair_t want;
      int             diff;
      if (expected.size() == 0) begin
        unmatched++;
        if (unmatched <= 4) fail("pair with no equalized cell behind it");
        return;
      end
      want = expected.pop_front();
      pairs_checked++;
      if (!want.erase_x) begin
        diff = difference(want.soft_x, seen.soft_x);
        if (diff > max_difference) max_difference = diff;
      end
      if (!want.erase_y) begin
        diff = difference(want.soft_y, seen.soft_y);
        if (diff > max_difference) max_difference = diff;
      end
      if (!pair_matches(want, seen)) begin
        mismatches++;
        if (mismatches <= 8) begin
          fail($sformatf(
               "pair %0d is x %0d%s y %0d%s, expected x %0d%s y %0d%s",
               pairs_checked,
               seen.soft_x,
               seen.erase_x ? " erased" : "",
               seen.soft_y,
               seen.erase_y ? " erased" : "",
               $signed(
                   want.soft_x
               ),
               want.erase_x ? " erased" : "",
               $signed(
                   want.soft_y
               ),
               want.erase_y ? " erased" : ""
               ));
        end
      end
    endfunction

    function void pair_beat(pair_beat_t seen);
      if (dump != 0) begin
        $fwrite(dump, "P %0d %0d %0d %0d %0d\n", seen.restart, seen.soft_x, seen.erase_x,
                seen.soft_y, seen.erase_y);
      end
      if (seen.restart) aligned = 1'b0;
      if (aligned) begin
        compare(seen);
        return;
      end
      if (seen.restart) begin
        waiting.delete();
        pairs_skipped = 0;
      end
      waiting.push_back(seen);
      if (waiting.size() >= ALIGN_PAIRS) align();

      // Far more pairs than a few symbols and still no match is a failure
      if (!aligned && informative_symbols > 0 && pairs_skipped > 4 * nmax_of(MODE_8K) * 6) begin
        fail($sformatf(
             "%0d pairs match no equalized symbol (%0d built, %0d erased)",
             waiting.size(),
             symbols_built,
             symbols_erased
             ));
        mismatches++;
        waiting.delete();
        pairs_skipped = 0;
      end
    endfunction

    function int unsigned failures();
      return mismatches + unmatched;
    endfunction

    function string summary();
      return $sformatf(
          {
            "%0d symbols built, %0d erased, %0d readouts erased, %0d skipped, ",
            "%0d pairs checked, %0d mismatches, %0d unmatched, largest difference %0d"
          },
          symbols_built,
          symbols_erased,
          readouts_erased,
          symbols_skipped,
          pairs_checked,
          mismatches,
          unmatched,
          max_difference
      );
    endfunction
  endclass

  // ===========================================================================
  // Decoded bits against the transmitted information bits
  // ===========================================================================
  // A diagnostic that shows whether the Viterbi output is right when packets
  // are not. The stream is aligned by an exact match of 128 bits, searched in
  // the last 64 symbols of the transmitter's history.
  class cdm_bit_checker;
    localparam int unsigned ALIGN_BITS = 128;
    localparam int unsigned RETRY_BITS = 1024;
    localparam int unsigned SEARCH_SYMBOLS = 64;

    cdm_ofdm_tx tx;
    local bit waiting[$];
    local bit aligned;
    local longint position;
    local int unsigned since_attempt;
    longint bits_checked;
    longint bit_errors;
    int unsigned alignments;

    // Checked spans of info_history, one per alignment, and the positions of
    // wrong bits, for the RS cover point
    longint span_start[$];
    longint span_end[$];
    longint error_positions[$];

    function new(cdm_ofdm_tx tx);
      this.tx = tx;
      bits_checked = 0;
      bit_errors = 0;
      alignments = 0;
      flush();
    endfunction

    function void flush();
      waiting.delete();
      aligned = 1'b0;
      since_attempt = 0;
    endfunction

    local function void align();
      longint history = longint'(tx.info_history.size());
      longint lowest = history - longint'(SEARCH_SYMBOLS) * tx.config_h.info_bits_per_symbol();
      bit found;
      if (lowest < 0) lowest = 0;
      for (longint start = history - longint'(ALIGN_BITS); start >= lowest; start--) begin
        found = 1'b1;
        for (int unsigned i = 0; i < ALIGN_BITS; i++) begin
          if (tx.info_history[start+i] != waiting[i]) begin
            found = 1'b0;
            break;
          end
        end
        if (found) begin
          aligned  = 1'b1;
          position = start + longint'(ALIGN_BITS);
          alignments++;
          span_start.push_back(position);
          span_end.push_back(position);
          waiting.delete();
          return;
        end
      end
    endfunction

    function void dec_beat(bit_beat_t beat);
      if (beat.restart) flush();
      if (aligned) begin
        if (position < longint'(tx.info_history.size())) begin
          bits_checked++;
          if (beat.bit_value != tx.info_history[position]) begin
            bit_errors++;
            error_positions.push_back(position);
          end
          position++;
          span_end[$] = position;
        end
        return;
      end

      // Retry on a fresh window now and then, so a wrong stream costs little
      if (since_attempt != 0) begin
        since_attempt--;
        return;
      end
      waiting.push_back(beat.bit_value);
      if (waiting.size() == ALIGN_BITS) begin
        align();
        if (!aligned) begin
          waiting.delete();
          since_attempt = RETRY_BITS;
        end
      end
    endfunction

    function string summary();
      return $sformatf("%0d alignments, %0d bits checked, %0d bit errors", alignments, bits_checked,
                       bit_errors);
    endfunction
  endclass

  // Open by a test that wants the matched equalized cells written out
  int cells_file = 0;

  // Open by a test that wants the depunctured pairs written out
  int pairs_file = 0;

  // Rising edges of datapath_flush and decoded bits with restart, counted by
  // the measurement monitor
  longint flush_starts = 0;
  longint decoder_restarts = 0;

  // ===========================================================================
  // MER at the equalizer boundary
  // ===========================================================================
  // Each equalized symbol is matched to the transmitted symbol of the same
  // pilot phase that it fits best among the last ones sent, and its MER is
  // taken against those cells, with a unit cell at CELL_UNIT. Each cell is
  // weighted by CSI squared, which follows |H|^2, so that carriers in a null
  // count as little as their power. The unweighted figure is kept as well.
  class cdm_mer_monitor;
    cdm_ofdm_tx tx;
    real        z_re          [$];
    real        z_im          [$];
    real        weight        [$];
    desc_t      desc;
    bit         collecting;

    // One entry per measured symbol
    int unsigned sent_symbol  [$];
    real         signal_power [$];
    real         error_power  [$];
    real         plain_signal [$];
    real         plain_error  [$];
    longint      end_cycle    [$];
    int unsigned unmatched;
    longint      cycle;

    // Hard decisions of the recursion against the bits sent, per symbol
    int unsigned seqs         [$];
    int unsigned bit_errors   [$];
    int unsigned bits_compared[$];

    function new(cdm_ofdm_tx tx);
      this.tx = tx;
      collecting = 1'b0;
      unmatched = 0;
      cycle = 0;
    endfunction

    function void flush();
      z_re.delete();
      z_im.delete();
      weight.delete();
      collecting = 1'b0;
    endfunction

    function void eq_beat(eq_beat_t beat, desc_t beat_desc);
      if (beat.first) begin
        flush();
        desc = beat_desc;
        collecting = 1'b1;
      end
      if (!collecting) return;
      z_re.push_back(real'(beat.z.re) / CELL_UNIT);
      z_im.push_back(real'(beat.z.im) / CELL_UNIT);
      weight.push_back(real'(beat.csi) * real'(beat.csi));
      if (beat.last) begin
        measure();
        collecting = 1'b0;
      end
    endfunction

    local function void measure();
      int  best = -1;
      real best_error = 0.0;
      real error;
      real power;
      real cell_error;
      real sums[4];
      if (!desc.pilot_phase_ok || !desc.est_valid) return;
      foreach (tx.history_symbol[h]) begin
        if (tx.history_symbol[h] % 4 != desc.sym_idx % 4) continue;
        if (tx.history_re[h].size() != z_re.size()) continue;
        error = 0.0;
        foreach (z_re[i]) begin
          error += (z_re[i] - tx.history_re[h][i]) ** 2 + (z_im[i] - tx.history_im[h][i]) ** 2;
        end
        if (best < 0 || error < best_error) begin
          best = h;
          best_error = error;
        end
      end
      if (best < 0) begin
        unmatched++;
        return;
      end
      sums = '{0.0, 0.0, 0.0, 0.0};
      foreach (z_re[i]) begin
        power = tx.history_re[best][i] ** 2 + tx.history_im[best][i] ** 2;
        cell_error = (z_re[i] - tx.history_re[best][i]) ** 2 +
            (z_im[i] - tx.history_im[best][i]) ** 2;
        sums[0] += weight[i] * power;
        sums[1] += weight[i] * cell_error;
        sums[2] += power;
        sums[3] += cell_error;
      end
      count_bit_errors(best);
      if (cells_file != 0) write_cells(tx.history_symbol[best]);
      sent_symbol.push_back(tx.history_symbol[best]);
      signal_power.push_back(sums[0]);
      error_power.push_back(sums[1]);
      plain_signal.push_back(sums[2]);
      plain_error.push_back(sums[3]);
      end_cycle.push_back(cycle);
    endfunction

    // Equalized cells of one matched symbol in CELL_UNIT and CSI units
    local function void write_cells(int unsigned symbol);
      $fwrite(cells_file, "S %0d %0d %0d %0d\n", symbol, desc.seq, desc.constellation, z_re.size());
      foreach (z_re[i]) begin
        $fwrite(cells_file, "%0d %0d %0d\n", $rtoi(z_re[i] * CELL_UNIT), $rtoi(z_im[i] * CELL_UNIT),
                $rtoi($sqrt(weight[i]) + 0.5));
      end
    endfunction

    function int unsigned measured();
      return sent_symbol.size();
    endfunction

    // A bit is decided one where its metric D is positive, as the demapper's
    // sign would be. Cells with CSI 0 carry no decision and are skipped.
    local function void count_bit_errors(int best);
      int unsigned width = bits_per_cell(desc.constellation);
      int unsigned levels = width / 2;
      real         scale = $sqrt(ask_norm(desc.constellation));
      real         metric;
      int unsigned errors = 0;
      int unsigned compared = 0;
      bit          decided;
      foreach (z_re[q]) begin
        if (weight[q] == 0.0) continue;
        for (int axis = 0; axis < 2; axis++) begin
          metric = ((axis == 0) ? z_re[q] : z_im[q]) * scale;
          for (int m = levels - 1; m >= 0; m--) begin
            decided = (metric > 0.0);
            errors += (decided != tx.history_words[best][q][axis+2*(levels-1-m)]);
            compared++;
            metric = real'(1 << m) - ((metric < 0.0) ? -metric : metric);
          end
        end
      end
      seqs.push_back(32'(desc.seq));
      bit_errors.push_back(errors);
      bits_compared.push_back(compared);
    endfunction

    local function real ratio_db(real signal, real error);
      if (error <= 0.0) return 200.0;
      return 10.0 * $log10(signal / error);
    endfunction

    // MER in dB over the measured symbols first to last, as a ratio of sums
    function real mer_db(int unsigned first, int unsigned last, bit weighted = 1'b1);
      real signal = 0.0;
      real error = 0.0;
      for (int unsigned i = first; i <= last && i < sent_symbol.size(); i++) begin
        signal += weighted ? signal_power[i] : plain_signal[i];
        error += weighted ? error_power[i] : plain_error[i];
      end
      return ratio_db(signal, error);
    endfunction

    // Worst single symbol over the same range, weighted
    function real worst_symbol_db(int unsigned first, int unsigned last);
      real worst = 200.0;
      for (int unsigned i = first; i <= last && i < sent_symbol.size(); i++) begin
        if (ratio_db(signal_power[i], error_power[i]) < worst)
          worst = ratio_db(signal_power[i], error_power[i]);
      end
      return worst;
    endfunction
  endclass

  cdm_mer_monitor mer_monitor_h;

  // ===========================================================================
  // Capture kinds at the unit boundary
  // ===========================================================================
  // The last symbols of each capture kind as seen on the boundary nets:
  // kind 0 the equalized data cells, 1 the channel estimates of every
  // carrier, 2 the impulse-response taps.
  class cdm_capture_monitor;
    localparam int unsigned KEEP = 8;
    typedef cplx_t values_t[$];

    values_t    symbols   [3][$];
    int unsigned seqs     [3][$];
    longint     ends      [3][$];
    longint     cycle;
    local cplx_t current  [3][$];
    local bit    collecting[3];
    local desc_t desc     [3];

    function new();
      foreach (collecting[kind]) collecting[kind] = 1'b0;
      cycle = 0;
    endfunction

    function void flush();
      foreach (collecting[kind]) begin
        collecting[kind] = 1'b0;
        current[kind].delete();
      end
    endfunction

    function void beat(int kind, logic first, logic last, cplx_t value, desc_t beat_desc);
      if (first) begin
        current[kind].delete();
        desc[kind] = beat_desc;
        collecting[kind] = 1'b1;
      end
      if (!collecting[kind]) return;
      current[kind].push_back(value);
      if (last) begin
        symbols[kind].push_back(current[kind]);
        seqs[kind].push_back(32'(desc[kind].seq));
        ends[kind].push_back(cycle);
        if (symbols[kind].size() > KEEP) begin
          void'(symbols[kind].pop_front());
          void'(seqs[kind].pop_front());
          void'(ends[kind].pop_front());
        end
        collecting[kind] = 1'b0;
      end
    endfunction
  endclass

  cdm_capture_monitor capture_monitor_h;

  // Open by a test that wants the decoded bits written out
  int decoded_file = 0;

  // Open by a test that wants the boundary streams written out
  int boundary_file = 0;

  // Set by the environment, read by the boundary monitor
  cdm_ofdm_tx reference_tx_h;

  // Set by the boundary monitor, read by the test's verdict
  cdm_soft_checker soft_checker_h;
  cdm_bit_checker bit_checker_h;

  // Concurrent assertions count their failures here
  int unsigned assertion_failures = 0;

  function automatic void note_failure();
    assertion_failures++;
  endfunction

endpackage
