// =============================================================================
// tb.sv : TPS decoder on differential TPS cell streams
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_SYMBOLS = 4096;
  localparam int unsigned MAX_CELLS = 200_000;
  localparam int unsigned SETTLE_CLOCKS = 24;
  localparam longint WATCHDOG = 5_000_000;
  localparam int START_FLUSH = 1;
  localparam int START_RESET = 2;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         tps_valid;
  tps_beat_t                    tps;
  desc_t                        tps_desc;
  logic        [TPS_SYNC_W-1:0] sync_word;
  logic        [           3:0] confirm;
  logic        [           3:0] miss;
  logic        [ SYM_IDX_W-1:0] frame_num_pos;
  logic        [           3:0] phase_run;
  frame_ref_t                   frame_ref;
  tps_status_t                  status;

  cdm_tps u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .i_tps_valid        (tps_valid),
      .i_tps              (tps),
      .i_tps_desc         (tps_desc),
      .i_tps_sync_word    (sync_word),
      .i_tps_confirm      (confirm),
      .i_tps_miss         (miss),
      .i_tps_frame_num_pos(frame_num_pos),
      .i_phase_run        (phase_run),
      .o_frame_ref        (frame_ref),
      .o_status           (status)
  );

  // ---------------------------------------------------------------------------
  // Stimulus files
  // ---------------------------------------------------------------------------
  logic  [31:0] cells        [MAX_CELLS];
  int           symbol_count;
  int           cell_count;
  string        outdir;
  int           symbols_fd;
  int           frames_fd;
  int           header_fd;
  int           symbols_done;
  int           errors;

  initial begin
    int fd;
    errors = 0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "tb: +outdir is required");
    end
    fd = $fopen({outdir, "/counts.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb: cannot open counts.txt");
    end
    void'($fscanf(fd, "%d %d", symbol_count, cell_count));
    $fclose(fd);
    if (symbol_count <= 0 || symbol_count > MAX_SYMBOLS || cell_count > MAX_CELLS) begin
      $fatal(1, "tb: bad stimulus size %0d symbols %0d cells", symbol_count, cell_count);
    end
    $readmemh({outdir, "/cells.hex"}, cells, 0, cell_count - 1);
    header_fd  = $fopen({outdir, "/symbols.txt"}, "r");
    symbols_fd = $fopen({outdir, "/status.txt"}, "w");
    frames_fd  = $fopen({outdir, "/frames.txt"}, "w");
    if (header_fd == 0 || symbols_fd == 0 || frames_fd == 0) begin
      $fatal(1, "tb: cannot open the symbol or output files");
    end
  end

  // ---------------------------------------------------------------------------
  // Frame latch monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && status.frame_pulse) begin
      $fwrite(frames_fd, "%0d %0d %0d %0d %0d %0d %0d %x\n", symbols_done, frame_ref.valid,
              frame_ref.idx, status.frame_number, status.superframe_sync, status.frame_count,
              frame_ref.seq, status.bits);
    end
  end


  property p_frame_pulse_one_clock;
    @(posedge clk) disable iff (!rst_n) status.frame_pulse |=> !status.frame_pulse;
  endproperty
  a_frame_pulse_one_clock :
  assert property (p_frame_pulse_one_clock)
  else $error("tb: frame_pulse longer than one clock");

  property p_ref_with_sync;
    @(posedge clk) disable iff (!rst_n) frame_ref.valid == status.frame_sync;
  endproperty
  a_ref_with_sync :
  assert property (p_ref_with_sync)
  else $error("tb: frame reference valid differs from frame_sync");

  // A frame position exists only under frame sync, and so does a mismatch
  property p_mismatch_with_sync;
    @(posedge clk) disable iff (!rst_n) status.phase_mismatch |-> status.frame_sync;
  endproperty
  a_mismatch_with_sync :
  assert property (p_mismatch_with_sync)
  else $error("tb: phase_mismatch without frame_sync");

  // ---------------------------------------------------------------------------
  // Cell feeder
  // ---------------------------------------------------------------------------
  initial begin
    int cell_index;
    int mode;
    int seq;
    int seq_break;
    int pilot_phase;
    int pilot_ok;
    int count;
    int start;
    int last_flag;
    int word;
    int confirm_value;
    int miss_value;
    int position;
    int run_value;

    rst_n         = 1'b0;
    flush         = 1'b0;
    tps_valid     = 1'b0;
    tps           = '0;
    tps_desc      = '0;
    sync_word     = '0;
    confirm       = 4'd2;
    miss          = 4'd2;
    frame_num_pos = 7'd23;
    phase_run     = 4'd4;
    symbols_done  = 0;
    cell_index    = 0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int s = 0; s < symbol_count; s++) begin
      if ($fscanf(
              header_fd,
              "%d %h %d %d %d %d %d %d %h %h %h %h %d",
              mode,
              seq,
              seq_break,
              pilot_phase,
              pilot_ok,
              count,
              start,
              last_flag,
              word,
              confirm_value,
              miss_value,
              position,
              run_value
          ) != 13) begin
        $fatal(1, "tb: symbols.txt line %0d unreadable", s + 1);
      end
      sync_word     <= TPS_SYNC_W'(word);
      confirm       <= 4'(confirm_value);
      miss          <= 4'(miss_value);
      frame_num_pos <= SYM_IDX_W'(position);
      phase_run     <= 4'(run_value);
      if (start == START_FLUSH) begin
        flush <= 1'b1;
        repeat (2) @(posedge clk);
        flush <= 1'b0;
      end else if (start == START_RESET) begin
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        @(posedge clk);
      end

      tps_desc                <= '0;
      tps_desc.mode           <= mode_e'(mode);
      tps_desc.seq            <= SEQ_W'(seq);
      tps_desc.seq_break      <= seq_break[0];
      tps_desc.sym_idx        <= SYM_IDX_W'(pilot_phase);
      tps_desc.pilot_phase_ok <= pilot_ok[0];
      for (int k = 0; k < count; k++) begin
        tps_valid <= 1'b1;
        tps.first <= (k == 0);
        tps.last  <= (k == count - 1) && (last_flag != 0);
        tps.y     <= cells[cell_index];
        cell_index++;
        @(posedge clk);
        tps_valid <= 1'b0;
        repeat (CARRIER_SLOT - 1 + $urandom_range(0, 1) * $urandom_range(0, 8)) @(posedge clk);
      end

      // Log the state the symbol left behind
      symbols_done = s + 1;
      repeat (SETTLE_CLOCKS) @(posedge clk);
      $fwrite(symbols_fd, "%0d %0d %0d %0d %0d %0d %0d %0d\n", s, status.frame_sync, frame_ref.seq,
              frame_ref.idx, status.phase_mismatch, status.superframe_sync, status.frame_number,
              status.frame_count);
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    if (cell_index != cell_count) begin
      $error("tb: %0d cells fed, %0d in the file", cell_index, cell_count);
      errors++;
    end
    $fclose(symbols_fd);
    $fclose(frames_fd);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    longint cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $fatal(1, "tb: watchdog after %0d symbols", symbols_done);
      end
    end
  end

endmodule
