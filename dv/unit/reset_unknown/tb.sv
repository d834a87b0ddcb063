// =============================================================================
// tb.sv : design or netlist from unknown state through reset
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import cdm_pkg::ADC_W;
  import cdm_pkg::AGC_GAIN_W;
  import cdm_regs_pkg::*;

  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned IDLE_CLOCKS = 5000;
  localparam int unsigned SAMPLE_SPACING = 9;
  localparam int unsigned BANK_WAIT_MAX = 17;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned SAMPLES_MAX = 1 << 16;
  localparam int unsigned IF_W = 16;
  localparam int unsigned IF_FRACTION_W = 4;
  localparam real GAIN_DB_PER_LSB = 1.0 / 16.0;
  localparam logic [AGC_GAIN_W-1:0] AGC_GAIN_RESET = AGC_GAIN_W'(AGC_INIT_RESET);
  localparam int unsigned LOCK_BAND_RESET = (AGC_LOCK_RESET & AGC_LOCK_AGC_LOCK_BAND_MASK)
      >> AGC_LOCK_AGC_LOCK_BAND_SHIFT;
  localparam logic [17:0] UNMAPPED_ADDR = 18'h001E0;

  logic                         clk;
  logic                         rst_n;
  logic                         adc_valid;
  logic        [     ADC_W-1:0] adc_data;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic                         agc_update;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [          17:0] paddr;
  logic        [          31:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic                         pready;
  logic        [          31:0] prdata;
  logic                         pslverr;
  logic                         irq;
  logic                         lock;
  logic                         ts_tvalid;
  logic                         ts_tready;
  logic        [           7:0] ts_tdata;
  logic                         ts_tlast;
  logic        [           1:0] ts_tuser;

  int unsigned                  reset_clocks;
  int unsigned                  idle_clocks;
  int unsigned                  active_clocks;
  int unsigned                  gain_updates;
  int unsigned                  register_scans;
  logic        [AGC_GAIN_W-1:0] settled_gain;
  logic        [AGC_GAIN_W-1:0] tuner_gain;
  logic        [AGC_GAIN_W-1:0] lowest_gain;
  logic        [AGC_GAIN_W-1:0] highest_gain;
  int unsigned                  cycle;
  int unsigned                  errors;
  logic                         in_reset;
  logic                         active;
  logic                         driving;
  string                        outdir;
  logic signed [      IF_W-1:0] samples        [SAMPLES_MAX];
  int unsigned                  sample_count;
  int unsigned                  sample_index;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  cdm_demod dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_valid (adc_valid),
      .i_adc_data  (adc_data),
      .o_agc_gain  (agc_gain),
      .o_agc_update(agc_update),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq),
      .o_lock      (lock),
      .o_ts_tvalid (ts_tvalid),
      .i_ts_tready (ts_tready),
      .o_ts_tdata  (ts_tdata),
      .o_ts_tlast  (ts_tlast),
      .o_ts_tuser  (ts_tuser)
  );

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------
  // Each distinct message is printed once, with its count at the end
  int unsigned seen[string];

  task automatic fail(input string text);
    errors++;
    if (!seen.exists(text)) begin
      seen[text] = 0;
      if (seen.num() <= REPORT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
    end
    seen[text]++;
  endtask

  // ---------------------------------------------------------------------------
  // Port check
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge and outputs are sampled 1 ns before the
  // rising edge. The control outputs, the tuner word among them, must be 0 or
  // 1 in every cycle from the first reset edge. With idle inputs every output
  // must also keep its value of the reset table (interface specification,
  // section 7.3), except the APB outputs while PSEL is high.
  function automatic string control_unknown();
    string names;
    names = "";
    if ($isunknown(lock)) names = {names, " o_lock"};
    if ($isunknown(irq)) names = {names, " o_irq"};
    if ($isunknown(ts_tvalid)) names = {names, " o_ts_tvalid"};
    if ($isunknown(ts_tlast)) names = {names, " o_ts_tlast"};
    if ($isunknown(ts_tuser)) names = {names, " o_ts_tuser"};
    if ($isunknown(pready)) names = {names, " o_pready"};
    if ($isunknown(pslverr)) names = {names, " o_pslverr"};
    if ($isunknown(agc_update)) names = {names, " o_agc_update"};
    if ($isunknown(agc_gain)) names = {names, " o_agc_gain"};
    return names;
  endfunction

  function automatic string reset_mismatch();
    string names;
    names = "";
    if (lock !== 1'b0) names = {names, $sformatf(" o_lock=%b", lock)};
    if (irq !== 1'b0) names = {names, $sformatf(" o_irq=%b", irq)};
    if (ts_tvalid !== 1'b0) names = {names, $sformatf(" o_ts_tvalid=%b", ts_tvalid)};
    if (ts_tlast !== 1'b0) names = {names, $sformatf(" o_ts_tlast=%b", ts_tlast)};
    if (ts_tuser !== 2'b00) names = {names, $sformatf(" o_ts_tuser=%b", ts_tuser)};
    if (ts_tdata !== 8'h00) names = {names, $sformatf(" o_ts_tdata=%h", ts_tdata)};
    if (agc_update !== 1'b0) names = {names, $sformatf(" o_agc_update=%b", agc_update)};
    if (agc_gain !== AGC_GAIN_RESET) names = {names, $sformatf(" o_agc_gain=%h", agc_gain)};
    if (!psel && pready !== 1'b0) names = {names, $sformatf(" o_pready=%b", pready)};
    if (!psel && pslverr !== 1'b0) names = {names, $sformatf(" o_pslverr=%b", pslverr)};
    if (!psel && prdata !== 32'h0) names = {names, $sformatf(" o_prdata=%h", prdata)};
    return names;
  endfunction

  always @(negedge clk) begin
    string names;
    #4;
    if (in_reset || rst_n) begin
      names = control_unknown();
      if (names != "") fail({"unknown control output:", names});
      names = active ? "" : reset_mismatch();
      if (names != "") fail({"output differs from its reset value:", names});
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) in_reset <= 1'b1;
    if (agc_update === 1'b1) gain_updates++;
  end

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  // Returns the data and error of the completing cycle, or done low after
  // wait_max wait states.
  task automatic apb_read(input logic [17:0] addr, input int unsigned wait_max,
                          output logic [31:0] data, output logic error, output logic done);
    int unsigned waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    done    = 1'b0;
    forever begin
      #4;
      if (pready === 1'b1) begin
        data  = prdata;
        error = pslverr;
        done  = 1'b1;
      end
      @(negedge clk);
      if (done || waits == wait_max) break;
      waits++;
    end
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;
  endtask

  task automatic apb_write(input logic [17:0] addr, input logic [31:0] value);
    logic done;
    logic error;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = '1;
    @(negedge clk);
    penable = 1'b1;
    #4;
    done  = (pready === 1'b1);
    error = pslverr;
    @(negedge clk);
    if (!done || error !== 1'b0) fail($sformatf("write 0x%05h: not accepted", addr));
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------
  task automatic check_registers();
    logic [31:0] data;
    logic        error;
    logic        done;
    for (int unsigned index = 0; index < REG_COUNT; index++) begin
      apb_read(18'(REG_OFFSET[index]), 0, data, error, done);
      if (!done) begin
        fail($sformatf("register 0x%05h: no PREADY without wait states", REG_OFFSET[index]));
      end else if (error !== 1'b0) begin
        fail($sformatf("register 0x%05h: PSLVERR %b", REG_OFFSET[index], error));
      end else if (data !== REG_RESET[index]) begin
        fail($sformatf(
             "register 0x%05h: read %h, reset value %h", REG_OFFSET[index], data, REG_RESET[index]
             ));
      end
    end
  endtask

  // Every register must answer without wait states and read known while the
  // tuner word moves
  task automatic scan_registers();
    logic [31:0] data;
    logic        error;
    logic        done;
    for (int unsigned index = 0; index < REG_COUNT; index++) begin
      apb_read(18'(REG_OFFSET[index]), 0, data, error, done);
      if (!done || error !== 1'b0) begin
        fail($sformatf(
             "register 0x%05h while active: done %b, PSLVERR %b", REG_OFFSET[index], done, error));
      end else if ($isunknown(data)) begin
        fail($sformatf("register 0x%05h while active: unknown bits", REG_OFFSET[index]));
      end
    end
    register_scans++;
  endtask

  // ---------------------------------------------------------------------------
  // Position lists and banks
  // ---------------------------------------------------------------------------
  // Position lists hold 0 after reset. Bank tables keep their contents, which
  // are unknown here, so only the handshake of a bank read is checked.
  task automatic check_word(input int unsigned addr);
    logic [31:0] data;
    logic        error;
    logic        done;
    apb_read(18'(addr), 0, data, error, done);
    if (!done || error !== 1'b0 || data !== 32'h0) begin
      fail($sformatf(
           "position list word 0x%05h: done %b, PSLVERR %b, read %h", addr, done, error, data));
    end
  endtask

  // First and last word of a list
  task automatic check_list(input int unsigned base, input int unsigned words);
    check_word(base);
    check_word(base + 4 * (words - 1));
  endtask

  task automatic check_bank(input int unsigned base);
    logic [31:0] data;
    logic        error;
    logic        done;
    apb_read(18'(base), BANK_WAIT_MAX, data, error, done);
    if (!done || error !== 1'b0) begin
      fail($sformatf("bank word 0x%05h: done %b, PSLVERR %b", base, done, error));
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] data;
    logic        error;
    logic        done;
    apb_read(UNMAPPED_ADDR, 0, data, error, done);
    if (!done || error !== 1'b1 || data !== 32'h0) begin
      fail($sformatf(
           "unmapped word 0x%05h: done %b, PSLVERR %b, read %h", UNMAPPED_ADDR, done, error, data));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tuner and ADC
  // ---------------------------------------------------------------------------
  // The IF words are given at the tuner word AGC_INIT. The present tuner word
  // scales them before the ADC rounds and clips to 12 bits.
  function automatic logic [ADC_W-1:0] adc_word(input logic signed [IF_W-1:0] value,
                                                input logic [AGC_GAIN_W-1:0] gain);
    real gain_db;
    real level;
    int  code;
    gain_db = (real'(gain) - real'(AGC_GAIN_RESET)) * GAIN_DB_PER_LSB;
    level   = real'(value) / real'(1 << IF_FRACTION_W) * 10.0 ** (gain_db / 20.0);
    code    = $rtoi(level + (level < 0.0 ? -0.5 : 0.5));
    if (code > 2 ** (ADC_W - 1) - 1) code = 2 ** (ADC_W - 1) - 1;
    if (code < -(2 ** (ADC_W - 1))) code = -(2 ** (ADC_W - 1));
    return ADC_W'(code);
  endfunction

  task automatic drive_samples();
    for (int unsigned clock = 0; clock < active_clocks; clock++) begin
      @(negedge clk);
      adc_valid = (clock % SAMPLE_SPACING == 0);
      if (adc_valid) begin
        if (!$isunknown(agc_gain)) tuner_gain = agc_gain;
        if (tuner_gain < lowest_gain) lowest_gain = tuner_gain;
        if (tuner_gain > highest_gain) highest_gain = tuner_gain;
        adc_data = adc_word(samples[sample_index], tuner_gain);
        sample_index++;
      end else begin
        adc_data = '0;
      end
    end
    adc_valid = 1'b0;
    adc_data  = '0;
    driving   = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    logic        error;
    logic        done;
    int          file;
    int          gain_error;
    logic [31:0] agc_cfg;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "missing +outdir");
    file = $fopen({outdir, "/case.txt"}, "r");
    if (file == 0) $fatal(1, "no %s/case.txt", outdir);
    if ($fscanf(file, "%d %h %h", active_clocks, settled_gain, agc_cfg) != 3) begin
      $fatal(1, "unparsed %s/case.txt", outdir);
    end
    $fclose(file);
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = RESET_CLOCKS;
    if (!$value$plusargs("idle_clocks=%d", idle_clocks)) idle_clocks = IDLE_CLOCKS;
    void'($value$plusargs("active_clocks=%d", active_clocks));
    sample_count = 0;
    samples = '{default: 'x};
    $readmemh({outdir, "/if.hex"}, samples);
    for (int unsigned index = 0; index < SAMPLES_MAX; index++) begin
      if (!$isunknown(samples[index])) sample_count = index + 1;
    end
    if (sample_count * SAMPLE_SPACING < active_clocks) begin
      $fatal(1, "%0d samples in %s/if.hex, fewer than %0d clocks need", sample_count, outdir,
             active_clocks);
    end
    cycle          = 0;
    errors         = 0;
    in_reset       = 1'b0;
    active         = 1'b0;
    gain_updates   = 0;
    register_scans = 0;
    tuner_gain     = AGC_GAIN_RESET;
    lowest_gain    = AGC_GAIN_RESET;
    highest_gain   = AGC_GAIN_RESET;
    driving        = 1'b0;
    rst_n          = (reset_clocks == 0);
    adc_valid      = 1'b0;
    adc_data       = '0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    ts_tready      = 1'b1;

    // PREADY and TVALID are low before the first reset edge too
    #1;
    if (reset_clocks != 0 && (pready !== 1'b0 || ts_tvalid !== 1'b0)) begin
      fail($sformatf("before the first edge: o_pready=%b o_ts_tvalid=%b", pready, ts_tvalid));
    end

    repeat (reset_clocks) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    $display("reset low for %0d clocks, released in cycle %0d", reset_clocks, cycle);

    repeat (idle_clocks) @(posedge clk);
    check_registers();
    check_list(TABLE_CP_2K_BASE, TABLE_CP_2K_WORDS);
    check_list(TABLE_CP_8K_BASE, TABLE_CP_8K_WORDS);
    check_list(TABLE_TPS_2K_BASE, TABLE_TPS_2K_WORDS);
    check_list(TABLE_TPS_8K_BASE, TABLE_TPS_8K_WORDS);
    check_bank(TABLE_PERM_QPSK_BASE);
    check_bank(TABLE_INTERP_BASE);
    check_bank(TABLE_CARRIER_MER_BASE);
    check_unmapped();
    repeat (idle_clocks) @(posedge clk);

    // Acquisition on the OFDM signal, with the control outputs checked and the
    // registers read over and over. The AGC must have locked and handed over
    // to the correlator by the end.
    active = 1'b1;
    if (agc_cfg != AGC_CFG_RESET) apb_write(18'(AGC_CFG), agc_cfg);
    apb_write(18'(CTRL), CTRL_ACQ_ENABLE_MASK);
    sample_index = 0;
    driving = 1'b1;
    fork
      drive_samples();
      while (driving) scan_registers();
    join
    scan_registers();

    // Off the target the tuner word must have moved, and it must rest within
    // the lock band of the word that brings the signal onto the target
    apb_read(18'(FE_STATUS), 0, data, error, done);
    if (!done || error !== 1'b0) begin
      fail($sformatf("FE_STATUS after acquisition: done %b, PSLVERR %b", done, error));
    end else if (data[FE_STATUS_AGC_GAIN_SHIFT+:AGC_GAIN_W] !== agc_gain) begin
      fail($sformatf(
           "FE_STATUS.agc_gain %h, o_agc_gain %h",
           data[FE_STATUS_AGC_GAIN_SHIFT+:AGC_GAIN_W],
           agc_gain
           ));
    end
    if (settled_gain != AGC_GAIN_RESET) begin
      gain_error = int'(agc_gain) - int'(settled_gain);
      if (gain_updates == 0) fail("no tuner update off the AGC target");
      if (gain_error > int'(LOCK_BAND_RESET) || gain_error < -int'(LOCK_BAND_RESET)) begin
        fail(
            $sformatf(
            "tuner word %h at the end, %h brings the signal onto the target", agc_gain, settled_gain
            ));
      end
    end
    $display("tuner word %h at the end, %h to %h while active, %0d register scans", agc_gain,
             lowest_gain, highest_gain, register_scans);

    apb_read(18'(LOCK_STATE), 0, data, error, done);
    if (!done || error !== 1'b0 || $isunknown(data)) begin
      fail($sformatf("LOCK_STATE after acquisition: done %b, PSLVERR %b, read %h", done, error, data
           ));
    end else if (data[LOCK_STATE_STATE_SHIFT+:3] <= 3'(LOCK_STATE_AGC)) begin
      fail($sformatf("LOCK_STATE %h after acquisition: the AGC never handed over", data));
    end
    $display("acquisition on OFDM: %0d clocks, %0d samples, %0d tuner updates, LOCK_STATE %h",
             active_clocks, sample_index, gain_updates, data);

    @(negedge clk);
    foreach (seen[text]) $display("%0d times: %s", seen[text], text);
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("reset check failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
