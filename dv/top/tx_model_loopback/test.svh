// =============================================================================
// test.svh : transmitter and channel captures for the reference receiver
// =============================================================================

class tx_model_loopback extends cdm_top_test;
  localparam longint SAMPLE_LIMIT = 64'd20_000_000;

  string     outdir;
  cdm_tables tables;
  int        errors = 0;

  function new();
    super.new("tx_model_loopback");
  endfunction

  // ---------------------------------------------------------------------------
  // One capture
  // ---------------------------------------------------------------------------
  task automatic capture(string name, cdm_adc_source source, int unsigned symbols);
    longint count = source.samples_per_symbols(symbols);
    if (count > SAMPLE_LIMIT) $fatal(1, "%s: %0d samples exceed the limit", name, count);
    source.start({outdir, "/", name});
    for (longint i = 0; i < count; i++) begin
      void'(source.next_sample(12'h800));
    end
    source.finish();
    source.write_packets({outdir, "/", name, "_packets.hex"});
    $display("%s: %s, %0d symbols, %0d samples, %0d packets coded, %0d clips", name,
             source.config_h.describe(), source.whole_symbols(), source.samples,
             source.tx.packets.size(), source.adc.clip_count);
    if (source.adc.clip_count != 0) begin
      $error("%s: %0d ADC clips", name, source.adc.clip_count);
      errors++;
    end
  endtask

  task body();
    cdm_tx_config  config_h;
    cdm_adc_source source;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    tables = new(TABLES_DIR);
    errors += tables.check();

    // 2K QPSK 1/2, guard 1/4, 8 MHz, noiseless
    config_h = new(tables);
    config_h.payload_seed = 7;
    source = new(config_h);
    capture("adc", source, 48);

    // 2K 16-QAM 3/4, guard 1/8, 7 MHz, echo, carrier offset, noise, DC
    config_h = new(tables);
    config_h.guard = GUARD_1_8;
    config_h.bandwidth = BW_7MHZ;
    config_h.constellation = CONST_16QAM;
    config_h.rate = RATE_3_4;
    config_h.payload_seed = 11;
    source = new(config_h);
    source.channel.add_echo(150, 0.5, 60.0);
    source.channel.add_carrier_offset(-2.37);
    source.channel.add_noise(28.0, 5);
    source.adc.dc_offset = 37.0;
    capture("adc_echo", source, 40);

    // 2K 64-QAM 2/3, guard 1/16, 5 MHz
    config_h = new(tables);
    config_h.guard = GUARD_1_16;
    config_h.bandwidth = BW_5MHZ;
    config_h.constellation = CONST_64QAM;
    config_h.rate = RATE_2_3;
    config_h.payload_seed = 3;
    source = new(config_h);
    capture("adc_5mhz", source, 24);

    // 8K 64-QAM 7/8, guard 1/32, 6 MHz
    config_h = new(tables);
    config_h.mode = MODE_8K;
    config_h.guard = GUARD_1_32;
    config_h.bandwidth = BW_6MHZ;
    config_h.constellation = CONST_64QAM;
    config_h.rate = RATE_7_8;
    config_h.payload_seed = 5;
    source = new(config_h);
    source.adc.rms_target = 320.0;
    capture("adc_8k", source, 14);

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
  endtask
endclass
