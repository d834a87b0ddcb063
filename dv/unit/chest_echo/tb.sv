// =============================================================================
// tb.sv : channel estimator testbench, cells in and estimates out
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_CELLS = 131072;
  localparam int unsigned DRAIN = 4000;
  localparam int unsigned WATCHDOG = 40_000_000;
  localparam int unsigned TABLE_SIZE = 2048;
  localparam int unsigned BUS_WAIT = 20;
  localparam int unsigned MAX_STEPS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  string                            outdir;
  int                               mode_8k;
  int                               guard;
  int                               symbols;
  int                               carriers;
  int                               set_index;
  int                               seed;
  int                               cp_count;
  int                               tps_count;
  int                               seq_start;
  int                               abort_cells;
  int                               break_at;
  int                               step_at;
  int                               step_ratio;
  int                               step_inverse;
  int                               force_set;
  int                               thresholds          [         3];
  int                               extent_valid;
  int                               extent_centre;
  int                               extent_span;
  int                               win_shift;
  int                               phase_run;
  int                               extent_steps;
  int                               step_valid          [ MAX_STEPS];
  int                               step_centre         [ MAX_STEPS];
  int                               step_span           [ MAX_STEPS];
  int                               step_reread         [ MAX_STEPS];
  int                               common_steps;
  int                               common_phase        [ MAX_STEPS];
  int                               phase_file = 0;
  logic          [            31:0] cells               [ MAX_CELLS];
  logic          [            15:0] cp_list             [       256];
  logic          [            15:0] tps_list            [       256];
  logic          [            31:0] table_words         [TABLE_SIZE];
  int                               errors = 0;
  int                               monitor_errors = 0;
  int                               protocol_errors = 0;
  int                               est_file = 0;
  logic                             cells_done = 1'b0;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                             cell_valid = 1'b0;
  cell_beat_t                       cell_in;
  desc_t                            cell_desc;
  logic          [PILOT_SEED_W-1:0] pilot_seed;
  logic          [             1:0] interp_set;
  logic                             interp_force;
  logic          [            12:0] interp_thr          [         3];
  extent_t                          extent;
  logic          [             3:0] phase_run_cfg;
  logic                             ir_req_valid;
  ir_req_beat_t                     ir_req;
  desc_t                            ir_req_desc;
  cfg_req_t                         cfg_req;
  cfg_rsp_t                         cfg_rsp;
  pos_rd_req_t                      pos_cp_req;
  pos_rd_data_t                     pos_cp_data;
  pos_rd_req_t                      pos_tps_req;
  pos_rd_data_t                     pos_tps_data;
  logic                             est_valid;
  est_beat_t                        est;
  desc_t                            est_desc;
  chest_status_t                    status;

  cdm_chest u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_cell_valid  (cell_valid),
      .i_cell        (cell_in),
      .i_cell_desc   (cell_desc),
      .i_pilot_seed  (pilot_seed),
      .i_interp_set  (interp_set),
      .i_interp_force(interp_force),
      .i_interp_thr0 (interp_thr[0]),
      .i_interp_thr1 (interp_thr[1]),
      .i_interp_thr2 (interp_thr[2]),
      .i_extent      (extent),
      .i_phase_run   (phase_run_cfg),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (cfg_rsp),
      .o_pos_cp_req  (pos_cp_req),
      .i_pos_cp_data (pos_cp_data),
      .o_pos_tps_req (pos_tps_req),
      .i_pos_tps_data(pos_tps_data),
      .o_est_valid   (est_valid),
      .o_est         (est),
      .o_est_desc    (est_desc),
      .o_ir_req_valid(ir_req_valid),
      .o_ir_req      (ir_req),
      .o_ir_req_desc (ir_req_desc),
      .o_status      (status)
  );

  // ---------------------------------------------------------------------------
  // Position lists, data one clock after the request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    pos_cp_data <= (int'(pos_cp_req.index) < cp_count) ? CARRIER_W'(cp_list[pos_cp_req.index]) : '0;
    pos_tps_data <= (int'(pos_tps_req.index) < tps_count) ? CARRIER_W'(tps_list[pos_tps_req.index]) : '0;
  end

  // ---------------------------------------------------------------------------
  // Configuration bus
  // ---------------------------------------------------------------------------
  int bus_worst_wait = 0;
  int bus_reads = 0;

  task automatic bus_access(input table_e table_id, input int addr, input logic write,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    int waited = 0;
    cfg_req.valid    <= 1'b1;
    cfg_req.write    <= write;
    cfg_req.table_id <= table_id;
    cfg_req.addr     <= TABLE_ADDR_W'(addr);
    cfg_req.wdata    <= wdata;
    do begin
      @(posedge clk);
      waited++;
    end while (!cfg_rsp.ready && waited <= BUS_WAIT);
    if (!cfg_rsp.ready) begin
      $error("bus request to %0d not answered", addr);
      errors++;
    end
    if (waited > bus_worst_wait) begin
      bus_worst_wait = waited;
    end
    rdata = cfg_rsp.rdata;
    cfg_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic bus_traffic();
    logic [31:0] rdata;
    int          waited;
    // whole table while the cells start
    for (int addr = 0; addr < TABLE_SIZE; addr++) begin
      bus_access(TABLE_INTERP, addr, 1'b1, table_words[addr], rdata);
    end

    // another bank's request gets no answer here
    cfg_req.valid    <= 1'b1;
    cfg_req.write    <= 1'b0;
    cfg_req.table_id <= TABLE_HQ_2K;
    cfg_req.addr     <= '0;
    waited = 0;
    repeat (BUS_WAIT) begin
      @(posedge clk);
      if (cfg_rsp.ready) begin
        waited++;
      end
    end
    if (waited != 0) begin
      $error("bank answered a request for another table");
      errors++;
    end
    cfg_req.valid <= 1'b0;
    @(posedge clk);

    // beyond the table: answered with zero
    bus_access(TABLE_INTERP, 5000, 1'b0, '0, rdata);
    if (rdata != '0) begin
      $error("read beyond the table returned %h", rdata);
      errors++;
    end

    // reads and same-value writes for as long as the datapath runs
    while (!cells_done) begin
      int addr = $urandom_range(TABLE_SIZE - 1);
      if ($urandom_range(3) == 0) begin
        bus_access(TABLE_INTERP, addr, 1'b1, table_words[addr], rdata);
      end else begin
        bus_access(TABLE_INTERP, addr, 1'b0, '0, rdata);
        bus_reads++;
        if (rdata != table_words[addr]) begin
          $error("table word %0d reads %h, written %h", addr, rdata, table_words[addr]);
          errors++;
        end
      end
      repeat ($urandom_range(40)) @(posedge clk);
    end
  endtask

  // A ready with no request held is a protocol fault
  always_ff @(posedge clk) begin
    if (rst_n && cfg_rsp.ready && !(cfg_req.valid && cfg_req.table_id == TABLE_INTERP)) begin
      $error("bank answered with no request held");
      protocol_errors <= protocol_errors + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  int    out_symbols = 0;
  int    out_beats = 0;
  int    expect_carrier = 0;
  int    last_beat_cycle = -1000;
  int    cycle = 0;
  desc_t symbol_desc;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (flush) begin
      expect_carrier = 0;
    end
    if (rst_n && est_valid) begin
      int symbol;
      int values [4];
      if (cycle - last_beat_cycle < CARRIER_SLOT) begin
        $error("estimates %0d clocks apart", cycle - last_beat_cycle);
        monitor_errors <= monitor_errors + 1;
      end
      last_beat_cycle <= cycle;
      if (est.first) begin
        symbol_desc = est_desc;
        $fwrite(est_file, "D %0d %0d %0d %0d %0d\n", est_desc.seq, est_desc.sym_idx,
                est_desc.pilot_phase_ok, est_desc.est_valid, est_desc.seq_break);
        if (int'(est.carrier) != 0 || expect_carrier != 0) begin
          $error("symbol starts at carrier %0d", est.carrier);
          monitor_errors <= monitor_errors + 1;
        end
      end else if (est_desc != symbol_desc) begin
        $error("descriptor changes inside a symbol");
        monitor_errors <= monitor_errors + 1;
      end
      if (int'(est.carrier) != expect_carrier) begin
        $error("carrier %0d where %0d was due", est.carrier, expect_carrier);
        monitor_errors <= monitor_errors + 1;
      end
      if (est.last != (int'(est.carrier) == carriers - 1)) begin
        $error("last flag wrong on carrier %0d", est.carrier);
        monitor_errors <= monitor_errors + 1;
      end

      // three-symbol delay, the cell must be the one sent with that sequence number
      symbol = int'(SEQ_W'(est_desc.seq - SEQ_W'(seq_start)));
      if (symbol >= symbols || est.y != cells[symbol*carriers+int'(est.carrier)]) begin
        $error("cell %0d of symbol %0d does not match the input", est.carrier, symbol);
        monitor_errors <= monitor_errors + 1;
      end

      values[0] = int'(est.y.re);
      values[1] = int'(est.y.im);
      values[2] = int'(est.h.re);
      values[3] = int'(est.h.im);
      $fwrite(est_file, "E %0d %0d %0d %0d %0d %0d %0d\n", est.carrier, est.cell_type, values[0],
              values[1], values[2], values[3], 2 * int'(est.last) + int'(est.first));
      out_beats++;
      expect_carrier = est.last ? 0 : int'(est.carrier) + 1;
      if (est.last) begin
        out_symbols++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Impulse-response requests
  // ---------------------------------------------------------------------------
  int req_file = 0;
  int request_errors = 0;
  int last_req_cycle = -1000;

  always_ff @(posedge clk) begin
    if (rst_n && ir_req_valid) begin
      if (cycle - last_req_cycle < CARRIER_SLOT) begin
        $error("request beats %0d clocks apart", cycle - last_req_cycle);
        request_errors <= request_errors + 1;
      end
      last_req_cycle <= cycle;
      if (req_file != 0) begin
        $fwrite(req_file, "R %0d %0d %0d %0d %0d %0d %0d\n", ir_req_desc.seq, ir_req.addr,
                int'(ir_req.data.re), int'(ir_req.data.im), ir_req.first, ir_req.last,
                ir_req_desc.sym_idx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase state at each turned first cell
  // ---------------------------------------------------------------------------
  // The decision of the symbol before is due by the first cell that leaves
  // the turning CORDIC, which is where the estimator reads it.
  int phase_symbol = 0;

  always @(posedge clk) begin
    if (phase_file == 0) begin
      phase_symbol <= 0;
    end else if (u_dut.turned_valid && u_dut.turned_cell.first) begin
      $fwrite(phase_file, "P %0d %0d %0d\n", phase_symbol, status.pilot_phase_ok,
              status.pilot_phase_fail);
      phase_symbol <= phase_symbol + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell stream
  // ---------------------------------------------------------------------------
  task automatic load_extent(input int symbol);
    extent.valid  <= 1'(step_valid[symbol]);
    extent.centre <= (FFT_ADDR_W + 1)'(step_centre[symbol]);
    extent.span   <= FFT_ADDR_W'(step_span[symbol]);
    extent.reread <= 1'(step_reread[symbol]);
  endtask

  task automatic send_cells();
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int carrier = 0; carrier < carriers; carrier++) begin
        if (abort_cells != 0 && symbol * carriers + carrier == abort_cells) begin
          return;
        end

        // Next cell
        cell_valid               <= 1'b1;
        cell_in.first            <= (carrier == 0);
        cell_in.last             <= (carrier == carriers - 1);
        cell_in.carrier          <= CARRIER_W'(carrier);
        cell_in.data             <= cells[symbol*carriers+carrier];
        cell_in.common_phase     <= (symbol < common_steps) ? COMMON_PHASE_W'(common_phase[symbol])
                                                            : '0;
        cell_desc.mode           <= mode_e'(mode_8k);
        cell_desc.guard          <= guard_e'(guard);
        cell_desc.constellation  <= CONST_64QAM;
        cell_desc.rate           <= RATE_2_3;
        cell_desc.sym_idx        <= SYM_IDX_W'((seq_start + symbol) % 4);
        cell_desc.frame_sync     <= 1'b0;
        cell_desc.pilot_phase_ok <= 1'b0;
        cell_desc.seq            <= SEQ_W'(seq_start + symbol);
        cell_desc.seq_break      <= (symbol == 0) || (symbol == break_at);
        cell_desc.win_shift      <= FFT_ADDR_W'(win_shift);
        cell_desc.est_valid      <= 1'b0;
        cell_desc.gain_step      <= (step_at != 0) && (symbol == step_at);
        cell_desc.gain_ratio     <= (symbol == step_at) ? GAIN_RATIO_W'(step_ratio) : '0;
        cell_desc.gain_inverse   <= (symbol == step_at) ? GAIN_RATIO_W'(step_inverse) : '0;
        @(posedge clk);
        cell_valid <= 1'b0;
        // next symbol's extent, well before its first cell
        if (carrier == carriers - 1 && symbol + 1 < extent_steps) begin
          load_extent(symbol + 1);
        end
        repeat (CARRIER_SLOT - 1) @(posedge clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios, each ended by a flush
  // ---------------------------------------------------------------------------
  task automatic run_scenarios(input int config_file);
    int scenario = 0;
    while ($fscanf(
        config_file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        mode_8k,
        guard,
        symbols,
        carriers,
        set_index,
        seed,
        cp_count,
        tps_count,
        seq_start,
        abort_cells,
        break_at,
        force_set,
        thresholds[0],
        thresholds[1],
        thresholds[2],
        extent_valid,
        extent_centre,
        extent_span,
        win_shift
    ) == 19) begin
      int status_file;
      int gain_file;
      int run_file;
      int symbols_before = out_symbols;
      $readmemh($sformatf("%s/cells_%0d.hex", outdir, scenario), cells, 0, symbols * carriers - 1);
      $readmemh($sformatf("%s/cp_%0d.hex", outdir, scenario), cp_list, 0, cp_count - 1);
      $readmemh($sformatf("%s/tps_%0d.hex", outdir, scenario), tps_list, 0, tps_count - 1);
      // Optional gain step: first symbol at the new gain, ratio and inverse
      step_at   = 0;
      gain_file = $fopen($sformatf("%s/gain_%0d.txt", outdir, scenario), "r");
      if (gain_file != 0) begin
        if ($fscanf(gain_file, "%d %d %d", step_at, step_ratio, step_inverse) != 3) begin
          $error("unreadable gain_%0d.txt", scenario);
          errors++;
        end
        $fclose(gain_file);
      end
      // Optional disagreement run, the reset value otherwise
      phase_run = 4;
      run_file  = $fopen($sformatf("%s/phase_run_%0d.txt", outdir, scenario), "r");
      if (run_file != 0) begin
        if ($fscanf(run_file, "%d", phase_run) != 1) begin
          $error("unreadable phase_run_%0d.txt", scenario);
          errors++;
        end
        $fclose(run_file);
      end
      phase_run_cfg = 4'(phase_run);
      // Optional extent per symbol, valid, centre, span and reread on each line
      extent_steps = 0;
      run_file = $fopen($sformatf("%s/extent_%0d.txt", outdir, scenario), "r");
      if (run_file != 0) begin
        while (extent_steps < MAX_STEPS && $fscanf(
            run_file,
            "%d %d %d %d",
            step_valid[extent_steps],
            step_centre[extent_steps],
            step_span[extent_steps],
            step_reread[extent_steps]
        ) == 4) begin
          extent_steps++;
        end
        $fclose(run_file);
        if (extent_steps != symbols) begin
          $error("extent_%0d.txt holds %0d symbols of %0d", scenario, extent_steps, symbols);
          errors++;
        end
      end
      // Optional common phase per symbol in 2^-16 turn, 0 otherwise
      common_steps = 0;
      run_file = $fopen($sformatf("%s/common_%0d.txt", outdir, scenario), "r");
      if (run_file != 0) begin
        while (common_steps < MAX_STEPS
            && $fscanf(run_file, "%d", common_phase[common_steps]) == 1) begin
          common_steps++;
        end
        $fclose(run_file);
        if (common_steps != symbols) begin
          $error("common_%0d.txt holds %0d symbols of %0d", scenario, common_steps, symbols);
          errors++;
        end
      end
      est_file = $fopen($sformatf("%s/est_%0d.txt", outdir, scenario), "w");
      phase_file = $fopen($sformatf("%s/phase_%0d.txt", outdir, scenario), "w");
      req_file = $fopen($sformatf("%s/req_%0d.txt", outdir, scenario), "w");
      pilot_seed = PILOT_SEED_W'(seed);
      interp_set = 2'(set_index);
      interp_force = 1'(force_set);
      for (int index = 0; index < 3; index++) begin
        interp_thr[index] = 13'(thresholds[index]);
      end
      extent.valid  <= 1'(extent_valid);
      extent.centre <= (FFT_ADDR_W + 1)'(extent_centre);
      extent.span   <= FFT_ADDR_W'(extent_span);
      extent.shift  <= FFT_ADDR_W'(win_shift);
      extent.reread <= 1'b0;
      if (extent_steps > 0) begin
        load_extent(0);
      end

      // an aborted scenario is cut by a flush in mid-symbol
      send_cells();
      if (abort_cells == 0) begin
        repeat (DRAIN) @(posedge clk);
      end
      $fclose(est_file);
      $fclose(req_file);
      $fclose(phase_file);
      phase_file = 0;
      req_file = 0;

      status_file = $fopen($sformatf("%s/status_%0d.txt", outdir, scenario), "w");
      $fwrite(status_file, "%0d %0d %0d %0d %0d %0d\n", status.pilot_phase_ok,
              status.pilot_phase_fail, status.est_valid, out_symbols - symbols_before,
              bus_worst_wait, bus_reads);
      $fclose(status_file);
      $display("scenario %0d: output symbols %0d, worst bus wait %0d, bus reads %0d", scenario,
               out_symbols - symbols_before, bus_worst_wait, bus_reads);
      if (abort_cells == 0 && out_symbols - symbols_before != symbols - 3) begin
        $error("%0d output symbols for %0d input symbols", out_symbols - symbols_before, symbols);
        errors++;
      end

      flush <= 1'b1;
      repeat (2) @(posedge clk);
      flush <= 1'b0;
      repeat (10) @(posedge clk);
      scenario++;
    end
    if (scenario == 0) begin
      $error("no scenario in config.txt");
      errors++;
    end
    cells_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int config_file;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    config_file = $fopen({outdir, "/config.txt"}, "r");
    if (config_file == 0) begin
      $fatal(1, "cannot read config.txt");
    end
    $readmemh({outdir, "/interp.hex"}, table_words);

    cfg_req    = '0;
    cell_in    = '0;
    cell_desc  = '0;
    pilot_seed = '0;
    interp_set = '0;
    interp_force = 1'b0;
    interp_thr = '{default: '0};
    extent <= '0;
    phase_run_cfg = 4'd4;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    fork
      run_scenarios(config_file);
      bus_traffic();
    join
    $fclose(config_file);

    if (bus_worst_wait > BANK_WAIT_MAX) begin
      $error("bus waited %0d clocks", bus_worst_wait);
      errors++;
    end
    if (errors == 0 && monitor_errors == 0 && protocol_errors == 0 && request_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
