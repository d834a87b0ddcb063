// =============================================================================
// test.svh : self-check of the lock invariant checker
// =============================================================================

// A stage that declares no carrier offset, never run
class undeclared_stage extends cdm_chan_stage;
  virtual function void process(ref real re, ref real im);
  endfunction

  virtual function real output_power(real input_power);
    return input_power;
  endfunction

  virtual function string describe();
    return "undeclared";
  endfunction
endclass

// The DUT runs on the true channel throughout. Only the checker is handed
// wrong channels, each built like the true one with one setting changed, and
// each step compares what the checker found with what it must find.
class tb_lock_invariant extends cdm_mode_test;
  localparam real OFFSET = 0.3;
  localparam real PPM = 20.0;
  localparam real CARRIER_ERROR = 0.05;
  localparam real SAMPLING_ERROR = 100.0;
  localparam logic [31:0] LOCK_CFG_NO_CARRIER = 32'h0000_0060;
  localparam logic [31:0] CAR_LOCK_WIDE = 32'h0008_1000;

  cdm_adc_source truth;
  cdm_adc_source carrier_off;
  cdm_adc_source sampling_off;

  function new();
    super.new("tb_lock_invariant");
    extra_symbols = 80;
  endfunction

  virtual function void add_channel();
    env.source.channel.add_carrier_offset(OFFSET);
    env.source.sampling_offset_ppm = PPM;
    truth = env.source;
  endfunction

  protected function cdm_adc_source wrong_source(real offset, real ppm, bit undeclared = 1'b0);
    cdm_adc_source   source = new(env.config_h);
    undeclared_stage stage;
    source.channel.add_carrier_offset(offset);
    if (undeclared) begin
      stage = new();
      source.channel.stages.push_back(stage);
    end
    source.sampling_offset_ppm = ppm;
    source.start();
    return source;
  endfunction

  // Hands the checker one source for a number of symbols and compares the
  // failures it found with those expected
  protected task automatic step(string label, cdm_adc_source source, int unsigned symbols,
                            int unsigned violations, int unsigned undecided);
    int unsigned seen_violations;
    int unsigned seen_undecided;
    string       found;
    lock_invariant().attach(name, source);
    repeat (symbols * env.symbol_clocks()) @(posedge pins.clk);
    lock_invariant().take(seen_violations, seen_undecided);
    $display("%s: %s, %0d symbols: %0d violations, %0d undecided", name, label, symbols,
             seen_violations, seen_undecided);
    if (pins.lock !== 1'b1) env.fail($sformatf("%s: o_lock fell, the step proves nothing", label));
    if (seen_violations != violations || seen_undecided != undecided) begin
      found = $sformatf("%0d violations and %0d undecided", seen_violations, seen_undecided);
      env.fail($sformatf("%s: %s, expected %0d and %0d", label, found, violations, undecided));
    end
  endtask

  // Period counts at a = 0 for m = 4 to 8, and one with a leak
  protected function void check_period_counts();
    int unsigned expected[5] = '{20, 37, 72, 143, 283};
    foreach (expected[i]) begin
      if (period_count(0, 4 + i) != expected[i]) begin
        env.fail($sformatf("period count %0d for m = %0d, expected %0d", period_count(0, 4 + i),
                           4 + i, expected[i]));
      end
    end
    if (period_count(3, 4) != 27) env.fail($sformatf("period count %0d for a = 3, m = 4, expected 27",
                                                     period_count(3, 4)));
  endfunction

  virtual task stimulus();
    cdm_adc_source unknown = wrong_source(OFFSET, PPM, 1'b1);
    cdm_lock_invariant invariant = lock_invariant();
    int unsigned within_limit = invariant.limit_periods(CARRIER) - 1;

    carrier_off = wrong_source(OFFSET + CARRIER_ERROR, PPM);
    sampling_off = wrong_source(OFFSET, PPM + SAMPLING_ERROR);
    check_period_counts();
    if (invariant.limit_periods(CARRIER) != 20 || invariant.limit_periods(SAMPLING) != 20) begin
      env.fail($sformatf("period counts %0d and %0d at the reset settings, expected 20",
                         invariant.limit_periods(CARRIER), invariant.limit_periods(SAMPLING)));
    end

    invariant.expect_failures = 1'b1;
    step("true channel", truth, 4, 0, 0);

    // N symbol periods are allowed, the next one is not
    step("carrier 0.05 off, inside the limit", carrier_off, within_limit, 0, 0);
    step("carrier 0.05 off, past the limit", carrier_off, 3, 1, 0);
    step("true channel", truth, 2, 0, 0);
    step("sampling 100 ppm off", sampling_off, within_limit + 3, 1, 0);
    step("true channel", truth, 2, 0, 0);

    // The carrier loop left out of loop_wait, then put back. The run that
    // started before the write counts from the write.
    env.apb.write(LOCK_CFG, LOCK_CFG_NO_CARRIER);
    step("carrier 0.05 off, loop_wait 6", carrier_off, 8, 0, 0);
    env.apb.write(LOCK_CFG, LOCK_CFG_RESET);
    step("carrier 0.05 off, loop_wait 7, inside the limit", carrier_off, within_limit, 0, 0);
    step("carrier 0.05 off, loop_wait 7, past the limit", carrier_off, 3, 1, 0);
    step("true channel", truth, 2, 0, 0);

    // A carrier threshold of 4096 stands for 0.1 spacings at guard 1/4. The
    // residual is under it, so the run above 1024 starts again on the write back.
    env.apb.write(CAR_LOCK, CAR_LOCK_WIDE);
    step("carrier 0.05 off, threshold 4096", carrier_off, 8, 0, 0);
    env.apb.write(CAR_LOCK, CAR_LOCK_RESET);
    step("carrier 0.05 off, threshold 1024, inside the limit", carrier_off, within_limit, 0, 0);
    step("carrier 0.05 off, threshold 1024, past the limit", carrier_off, 3, 1, 0);

    // Nothing to decide from
    step("no channel", null, 1, 0, 1);
    step("undeclared stage", unknown, 1, 0, 1);
    step("true channel", truth, 4, 0, 0);
    invariant.expect_failures = 1'b0;
  endtask
endclass
