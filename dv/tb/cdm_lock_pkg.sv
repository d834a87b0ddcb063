// =============================================================================
// cdm_lock_pkg.sv : lock invariant against the channel's true offsets
// =============================================================================

package cdm_lock_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;

  localparam real CLOCKS_8MHZ = 288.0;  // clocks per sample times the bandwidth in MHz
  localparam int unsigned MESSAGE_LIMIT = 8;

  localparam int unsigned CARRIER = 0;
  localparam int unsigned SAMPLING = 1;

  // ===========================================================================
  // Period count
  // ===========================================================================
  // N = n(m) + 2^a + 1 symbol periods for leak 2^-a and detector filter 2^-m,
  // where n(m) = ceil(ln 3 / -ln(1 - 2^-m))
  function automatic int unsigned period_count(int unsigned acc_log2, int unsigned window_log2);
    real updates = $ln(3.0) / -$ln(1.0 - 2.0 ** -real'(window_log2));
    return int'($ceil(updates)) + (1 << acc_log2) + 1;
  endfunction

  // ===========================================================================
  // Checker
  // ===========================================================================
  // Fed every clock by cdm_tb_lock_mon. The environment attaches the source
  // that drives the ADC, and the verdict adds the failures from report().
  class cdm_lock_invariant;
    string                name;
    cdm_adc_source        source;
    bit                   expect_failures;

    logic          [31:0] car_lock;
    logic          [31:0] sam_lock;
    logic          [31:0] lock_cfg;
    logic          [31:0] car_det;
    logic          [31:0] sam_det;

    longint               cycle;
    longint               above_since         [2];
    longint               counted_since       [2];
    bit                   violating           [2];
    bit                   unsure;
    real                  largest             [2];
    real                  threshold_at_largest[2];
    real                  residual            [2];
    real                  threshold           [2];
    real                  period;
    string                reason;
    longint               first_lock_cycle;
    longint               locked_cycles;
    int unsigned          violations;
    int unsigned          undecided;
    int unsigned          messages;

    function new();
      name = "";
      expect_failures = 1'b0;
      cycle = 0;
      reset_registers();
      clear();
    endfunction

    function void reset_registers();
      car_lock = CAR_LOCK_RESET;
      sam_lock = SAM_LOCK_RESET;
      lock_cfg = LOCK_CFG_RESET;
      car_det = CAR_DET_RESET;
      sam_det = SAM_DET_RESET;
      foreach (counted_since[i]) counted_since[i] = cycle;
    endfunction

    function void clear();
      foreach (above_since[i]) begin
        above_since[i] = -1;
        violating[i] = 1'b0;
        largest[i] = 0.0;
        threshold_at_largest[i] = 0.0;
      end
      unsure = 1'b0;
      first_lock_cycle = -1;
      locked_cycles = 0;
      violations = 0;
      undecided = 0;
      messages = 0;
    endfunction

    function void attach(string name, cdm_adc_source source);
      this.name = name;
      this.source = source;
      unsure = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Residuals and thresholds
    // -------------------------------------------------------------------------
    // The testbench's sampling offset s moves the ADC instants through the
    // baseband by (1 + s·10^-6) per sample, so the ADC clock runs slow and
    // p = 1/(1 + s·10^-6) − 1.
    local function bit measure(logic [NCO_WORD_W-1:0] nco, logic [SFO_WORD_W-1:0] sfo);
      real epsilon;
      real slow_ppm;
      real ppm;
      real ratio;
      int unsigned nu;
      int unsigned ng;
      if (source == null) begin
        reason = "no channel attached";
        return 1'b0;
      end
      if (source.converter == null) begin
        reason = "the source has not started";
        return 1'b0;
      end
      if (!source.channel.declared_offset(epsilon)) begin
        reason = "a channel stage declares no carrier offset";
        return 1'b0;
      end
      if ($isunknown(nco) || $isunknown(sfo)) begin
        reason = "nco_word or sfo_word unknown";
        return 1'b0;
      end
      slow_ppm = source.converter.sampling_offset_ppm;
      ppm = 1.0e6 * (1.0 / (1.0 + slow_ppm * 1.0e-6) - 1.0);
      nu = source.config_h.nu();
      ng = source.config_h.ng();
      ratio = real'(nu) / real'(nu + ng);
      residual[CARRIER] = epsilon + real'($signed(nco)) / 65536.0;
      residual[SAMPLING] = ppm + real'($signed(sfo)) * 1.0e6 / 16777216.0;
      threshold[CARRIER] = 2.0 * real'(car_lock[CAR_LOCK_THRESHOLD_SHIFT+:16]) / 65536.0 * ratio;
      threshold[SAMPLING] = 2.0 * real'(sam_lock[SAM_LOCK_THRESHOLD_SHIFT+:16]) / 16777216.0 *
          ratio * 1.0e6;
      period = real'(nu + ng) * CLOCKS_8MHZ / real'(bandwidth_mhz(source.config_h.bandwidth));
      return 1'b1;
    endfunction

    // Periods allowed above the threshold under the settings written last
    function int unsigned limit_periods(int unsigned loop);
      if (loop == CARRIER) begin
        return period_count(car_det[CAR_DET_ACC_LOG2_SHIFT+:4],
                            car_det[CAR_DET_WINDOW_LOG2_SHIFT+:4]);
      end
      return period_count(sam_det[SAM_DET_ACC_LOG2_SHIFT+:4], sam_det[SAM_DET_WINDOW_LOG2_SHIFT+:4]);
    endfunction

    local function void note(string message);
      messages++;
      if (messages > MESSAGE_LIMIT) return;
      if (expect_failures) $display("%s: lock invariant (expected): %s", name, message);
      else $error("%s: lock invariant: %s", name, message);
    endfunction

    // -------------------------------------------------------------------------
    // One clock
    // -------------------------------------------------------------------------
    // The registers take a write at the end of its completing cycle, so the
    // check of this cycle runs on the values from before it.
    function void sample (logic rst_n, logic lock, logic [NCO_WORD_W-1:0] nco,
                          logic [SFO_WORD_W-1:0] sfo, logic write, logic [17:0] address,
                          logic [31:0] data, logic [3:0] strobe);
      bit          known;
      bit          locked = (lock === 1'b1);
      logic  [2:0] covered;
      real         magnitude;
      string       label;

      cycle++;
      if (rst_n !== 1'b1) reset_registers();
      covered = lock_cfg[LOCK_CFG_LOOP_WAIT_SHIFT+:3];
      known   = measure(nco, sfo);

      // Runs above the thresholds, kept whatever the lock
      for (int unsigned r = CARRIER; r <= SAMPLING; r++) begin
        magnitude = known ? ((residual[r] < 0.0) ? -residual[r] : residual[r]) : 0.0;
        if (!known || magnitude <= threshold[r]) above_since[r] = -1;
        else if (above_since[r] < 0) above_since[r] = cycle;
        if (locked && known && magnitude >= largest[r]) begin
          largest[r] = magnitude;
          threshold_at_largest[r] = threshold[r];
        end
      end

      // Verdict while o_lock is high
      if (locked) begin
        if (first_lock_cycle < 0) first_lock_cycle = cycle;
        locked_cycles++;
        if (!known && !unsure) begin
          undecided++;
          note($sformatf("undecided at cycle %0d with o_lock high, %s", cycle, reason));
        end
        unsure = !known;
      end else begin
        unsure = 1'b0;
      end
      // A run counts from the later of its rise and the last write that
      // covered its loop or changed its settings
      for (int unsigned r = CARRIER; r <= SAMPLING; r++) begin
        if (locked && known && covered[r] && above_since[r] >= 0 &&
            real'(cycle - max_cycle(above_since[r], counted_since[r])) >
            real'(limit_periods(r)) * period) begin
          if (!violating[r]) begin
            violations++;
            label = (r == CARRIER) ? $sformatf("carrier residual %.4f spacings, threshold %.4f",
                                               residual[r], threshold[r]) :
                $sformatf("sampling residual %.2f ppm, threshold %.2f", residual[r], threshold[r]);
            note($sformatf(
                 "o_lock high at cycle %0d with the %s, above it since cycle %0d, counted from %0d, limit %0d periods",
                 cycle,
                 label,
                 above_since[r],
                 max_cycle(above_since[r], counted_since[r]),
                 limit_periods(r)
                 ));
          end
          violating[r] = 1'b1;
        end else begin
          violating[r] = 1'b0;
        end
      end

      if (rst_n === 1'b1 && write === 1'b1) apply_write(address, data, strobe);
    endfunction

    local function void apply_write(logic [17:0] address, logic [31:0] data, logic [3:0] strobe);
      logic [31:0] lanes;
      logic [31:0] written;
      for (int b = 0; b < 4; b++) lanes[b*8+:8] = {8{strobe[b]}};
      case (int'(address[17:2]))
        CAR_LOCK >> 2: begin
          written = (car_lock & ~lanes) | (data & lanes);
          if (written[CAR_LOCK_THRESHOLD_SHIFT+:16] != car_lock[CAR_LOCK_THRESHOLD_SHIFT+:16])
            counted_since[CARRIER] = cycle;
          car_lock = written;
        end
        SAM_LOCK >> 2: begin
          written = (sam_lock & ~lanes) | (data & lanes);
          if (written[SAM_LOCK_THRESHOLD_SHIFT+:16] != sam_lock[SAM_LOCK_THRESHOLD_SHIFT+:16])
            counted_since[SAMPLING] = cycle;
          sam_lock = written;
        end
        CAR_DET >> 2: begin
          written = (car_det & ~lanes) | (data & lanes);
          if ((written ^ car_det) & (CAR_DET_ACC_LOG2_MASK | CAR_DET_WINDOW_LOG2_MASK))
            counted_since[CARRIER] = cycle;
          car_det = written;
        end
        SAM_DET >> 2: begin
          written = (sam_det & ~lanes) | (data & lanes);
          if ((written ^ sam_det) & (SAM_DET_ACC_LOG2_MASK | SAM_DET_WINDOW_LOG2_MASK))
            counted_since[SAMPLING] = cycle;
          sam_det = written;
        end
        LOCK_CFG >> 2: begin
          written = (lock_cfg & ~lanes) | (data & lanes);
          for (int unsigned r = CARRIER; r <= SAMPLING; r++) begin
            if (!lock_cfg[LOCK_CFG_LOOP_WAIT_SHIFT+r] && written[LOCK_CFG_LOOP_WAIT_SHIFT+r])
              counted_since[r] = cycle;
          end
          lock_cfg = written;
        end
        default: ;
      endcase
    endfunction

    local function longint max_cycle(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    // -------------------------------------------------------------------------
    // Results
    // -------------------------------------------------------------------------
    // Failures found so far, handed to a self-test and then forgotten
    function void take(output int unsigned seen_violations, output int unsigned seen_undecided);
      seen_violations = violations;
      seen_undecided = undecided;
      violations = 0;
      undecided = 0;
    endfunction

    function real symbols(longint clocks);
      if (period <= 0.0) return -1.0;
      return real'(clocks) / period;
    endfunction

    // Prints the figures and returns the failures
    function int unsigned report();
      string first = "none";
      string carrier;
      string sampling;
      string counts;
      string last;
      real   locked = symbols(locked_cycles);
      if (first_lock_cycle >= 0) first = $sformatf("%.1f", symbols(first_lock_cycle));
      carrier = $sformatf("carrier_max %.6f threshold %.4f", largest[CARRIER],
                          threshold_at_largest[CARRIER]);
      sampling = $sformatf("sampling_max %.3f threshold %.2f", largest[SAMPLING],
                           threshold_at_largest[SAMPLING]);
      counts = $sformatf("locked_symbols %.1f violations %0d undecided %0d", locked, violations,
                         undecided);
      counts = {counts, $sformatf(" carrier_periods %0d sampling_periods %0d",
                                  limit_periods(CARRIER), limit_periods(SAMPLING))};
      last =
          $sformatf("carrier_last %.6f sampling_last %.3f", residual[CARRIER], residual[SAMPLING]);
      $display("METRIC %s lock_invariant %s %s first_lock %s %s %s", name, carrier, sampling,
               first, counts, last);
      if (violations + undecided != 0) begin
        $error("%s: lock invariant broken %0d times and undecided %0d times", name, violations,
               undecided);
      end
      return violations + undecided;
    endfunction
  endclass

  cdm_lock_invariant lock_invariant_h;

  function automatic cdm_lock_invariant lock_invariant();
    if (lock_invariant_h == null) lock_invariant_h = new();
    return lock_invariant_h;
  endfunction

endpackage
