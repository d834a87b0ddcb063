// =============================================================================
// tb.sv : FFT unit testbench driven by a window plan
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_WINDOWS = 32;
  localparam int unsigned SAMPLE_COUNT_MAX = 24 * NU_8K;
  localparam int unsigned TAIL_CLOCKS = 300_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n;
  logic         flush;
  logic         win_valid;
  win_beat_t    win;
  desc_t        win_desc;
  logic         int_search = 1'b0;
  pos_rd_req_t  pos_req;
  pos_rd_data_t pos_data;
  logic         bin_valid;
  bin_beat_t    bin;
  desc_t        bin_desc;
  fft_status_t  status;
  longint       cycle = 0;
  int           errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cdm_fft u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .i_win_desc    (win_desc),
      .i_int_search  (int_search),
      .o_pos_req     (pos_req),
      .i_pos_data    (pos_data),
      .i_ir_req_valid(1'b0),
      .i_ir_req      ('0),
      .i_ir_req_desc ('0),
      .o_bin_valid   (bin_valid),
      .o_bin         (bin),
      .o_bin_desc    (bin_desc),
      .o_ir_valid    (),
      .o_ir          (),
      .o_ir_desc     (),
      .o_status      (status)
  );

  // ---------------------------------------------------------------------------
  // Plan and stimulus files
  // ---------------------------------------------------------------------------
  typedef enum int {
    ITEM_WINDOW,
    ITEM_FLUSH,
    ITEM_RESET
  } item_e;

  typedef struct {
    item_e kind;
    int    mode;
    int    spacing;
    int    gap;
    int    wide;
    int    emit;
    int    seq_break;
    int    seq;
    int    sample_base;
    int    overrun;
  } item_t;

  string        outdir;
  item_t        items         [               $];
  int           emitted_items [               $];
  int           final_overrun;
  logic  [31:0] samples       [SAMPLE_COUNT_MAX];
  int           cp_list       [               2] [$];

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  task automatic read_positions(input int mode, input string name);
    int handle;
    int value;
    handle = $fopen({outdir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s", outdir, name);
    end
    while ($fscanf(
        handle, "%h", value
    ) == 1) begin
      cp_list[mode].push_back(value);
    end
    $fclose(handle);
  endtask

  task automatic read_plan();
    int    handle;
    string keyword;
    item_t item;
    int    base;
    int    count;
    handle = $fopen({outdir, "/plan.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/plan.txt", outdir);
    end
    base = 0;
    final_overrun = -1;
    while ($fscanf(
        handle, "%s", keyword
    ) == 1) begin
      item = '{kind: ITEM_WINDOW, default: 0};
      if (items.size() >= MAX_WINDOWS) begin
        $fatal(1, "plan.txt: more than %0d items", MAX_WINDOWS);
      end
      if (keyword == "window") begin
        count = $fscanf(
            handle,
            "%d %d %d %d %d %d %d",
            item.mode,
            item.spacing,
            item.gap,
            item.wide,
            item.emit,
            item.seq_break,
            item.seq
        );
        if (count != 7) begin
          $fatal(1, "plan.txt: bad window line");
        end
        item.kind        = ITEM_WINDOW;
        item.sample_base = base;
        base += (item.mode != 0) ? NU_8K : NU_2K;
        if (item.emit != 0) begin
          emitted_items.push_back(items.size());
        end
        items.push_back(item);
      end else if (keyword == "flush" || keyword == "reset") begin
        if ($fscanf(handle, "%d %d", item.gap, item.overrun) != 2) begin
          $fatal(1, "plan.txt: bad %s line", keyword);
        end
        item.kind = (keyword == "flush") ? ITEM_FLUSH : ITEM_RESET;
        items.push_back(item);
      end else if (keyword == "end") begin
        if ($fscanf(handle, "%d", final_overrun) != 1) begin
          $fatal(1, "plan.txt: bad end line");
        end
      end else begin
        $fatal(1, "plan.txt: unknown keyword %s", keyword);
      end
    end
    $fclose(handle);
    if (final_overrun < 0) begin
      $fatal(1, "plan.txt: no end line");
    end
    if (base > SAMPLE_COUNT_MAX) begin
      $fatal(1, "plan.txt: too many samples");
    end
    $readmemh({outdir, "/samples.hex"}, samples, 0, base - 1);
    if (samples[base-1] === 'x) begin
      $fatal(1, "samples.hex holds fewer than %0d samples", base);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Position list port of the control unit
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && pos_req.list != LIST_CONTINUAL) begin
      fail("position request to a list other than the continual pilots");
    end
  end

  always_ff @(posedge clk) begin
    if (int'(pos_req.index) < cp_list[pos_req.mode].size()) begin
      pos_data <= pos_rd_data_t'(cp_list[pos_req.mode][pos_req.index]);
    end else begin
      pos_data <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // Window driver
  // ---------------------------------------------------------------------------
  longint last_beat_cycle    [MAX_WINDOWS];
  bit     driver_done = 1'b0;
  int     emitted = 0;

  function automatic desc_t window_desc(input item_t item);
    desc_t desc;
    desc           = '0;
    desc.mode      = mode_e'(item.mode);
    desc.guard     = GUARD_1_32;
    desc.seq       = SEQ_W'(item.seq);
    desc.sym_idx   = SYM_IDX_W'(item.seq % 4);
    desc.win_shift = FFT_ADDR_W'(item.seq * 5);
    return desc;
  endfunction

  // The first beat of a window that follows a flush or reset is driven in the
  // first clock after it ends.
  task automatic drive_window(input item_t item, input int index, input bit immediate);
    int nu;
    nu = (item.mode != 0) ? NU_8K : NU_2K;
    for (int n = 0; n < nu; n++) begin
      if (!(immediate && n == 0)) begin
        @(posedge clk);
      end
      if (n == nu - 1) begin
        last_beat_cycle[index] = cycle;
      end
      win_valid <= 1'b1;
      win.first <= (n == 0);
      win.data  <= cplx_t'(samples[item.sample_base+n]);
      win_desc  <= window_desc(item);
      @(posedge clk);
      win_valid <= 1'b0;
      win       <= 'x;
      win_desc  <= 'x;
      repeat (item.spacing - 2) @(posedge clk);
    end
    repeat (item.gap * item.spacing) @(posedge clk);
  endtask

  task automatic pulse_reset(input item_t item);
    string name;
    name = (item.kind == ITEM_FLUSH) ? "flush" : "reset";
    repeat (item.gap) @(posedge clk);
    if (status.overrun_count != COUNT_W'(item.overrun)) begin
      fail($sformatf(
           "overrun_count %0d before %s, expected %0d", status.overrun_count, name, item.overrun));
    end
    if (item.kind == ITEM_FLUSH) begin
      flush <= 1'b1;
    end else begin
      rst_n <= 1'b0;
    end
    @(posedge clk);
    flush <= 1'b0;
    rst_n <= 1'b1;
    fork
      begin
        repeat (2) @(posedge clk);
        if (status.overrun_count != '0) begin
          fail($sformatf("overrun_count not cleared by %s", name));
        end
      end
    join_none
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "+outdir= is required");
    end
    read_positions(0, "cp_2k.hex");
    read_positions(1, "cp_8k.hex");
    if (cp_list[0].size() != CP_COUNT_2K || cp_list[1].size() != CP_COUNT_8K) begin
      $fatal(1, "position lists hold %0d and %0d entries", cp_list[0].size(), cp_list[1].size());
    end
    read_plan();

    rst_n     = 1'b0;
    flush     = 1'b0;
    win_valid = 1'b0;
    win       = 'x;
    win_desc  = 'x;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    foreach (items[index]) begin
      if (items[index].kind == ITEM_WINDOW) begin
        drive_window(items[index], index, (index > 0) && (items[index-1].kind != ITEM_WINDOW));
      end else begin
        pulse_reset(items[index]);
      end
    end
    driver_done = 1'b1;
  end

  // Integer search level for the symbol whose pre-pass comes next
  always @(posedge clk) begin
    if (emitted < emitted_items.size()) begin
      int_search <= (items[emitted_items[emitted]].wide != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  int     out_handle;
  int     time_handle;
  int     expected_carriers     [$];
  int     pilot_index = 0;
  int     carrier_index = 0;
  longint previous_beat = -1000;
  longint first_pilot_cycle;
  longint last_pilot_cycle;
  longint first_carrier_cycle;

  function automatic void expect_pilots(input item_t item);
    expected_carriers.delete();
    for (int position = 0; position < cp_list[item.mode].size(); position++) begin
      if (item.wide != 0) begin
        for (int offset = -int'(INT_SEARCH_SPAN); offset <= int'(INT_SEARCH_SPAN); offset++) begin
          expected_carriers.push_back(cp_list[item.mode][position] + offset);
        end
      end else begin
        expected_carriers.push_back(cp_list[item.mode][position]);
      end
    end
  endfunction

  function automatic void check_desc(input item_t item);
    desc_t expected;
    expected           = window_desc(item);
    expected.seq_break = (item.seq_break != 0);
    if (bin_desc !== expected) begin
      fail($sformatf("symbol %0d: descriptor %h, expected %h", emitted, bin_desc, expected));
    end
  endfunction

  // A flush or reset in mid read-out cuts the symbol, which the plan marks
  always @(posedge clk) begin
    if ((!rst_n || flush) && (pilot_index != 0 || carrier_index != 0)) begin
      if (items[emitted_items[emitted]].emit != 2) begin
        fail($sformatf("symbol %0d cut by flush or reset", emitted));
      end
      pilot_index   = 0;
      carrier_index = 0;
      previous_beat = -1000;
      emitted++;
    end else if (rst_n && bin_valid) begin
      item_t item;
      int    index;
      int    carrier_count;
      int    pass_value;
      int    carrier_value;
      int    re_value;
      int    im_value;
      if (emitted >= emitted_items.size()) begin
        fail("bin from a symbol that should not be emitted");
      end else begin
        index = emitted_items[emitted];
        item = items[index];
        carrier_count = (item.mode != 0) ? K_8K : K_2K;
        check_desc(item);
        pass_value    = int'(bin.pass);
        carrier_value = int'(bin.carrier);
        re_value      = int'(bin.data.re);
        im_value      = int'(bin.data.im);
        $fdisplay(out_handle, "%0d %0d %0d %0d %0d", index, pass_value, carrier_value, re_value,
                  im_value);
        if (cycle - previous_beat < 2) begin
          fail($sformatf("bins %0d clocks apart", cycle - previous_beat));
        end
        if (bin.pass == PASS_PILOT) begin
          if (pilot_index == 0) begin
            expect_pilots(item);
            first_pilot_cycle = cycle;
          end
          if (carrier_index != 0) begin
            fail("pilot bin inside the carrier pass");
          end else if (pilot_index >= expected_carriers.size()) begin
            fail("too many pilot bins");
          end else begin
            if (int'(bin.carrier) != expected_carriers[pilot_index]) begin
              fail($sformatf(
                   "pilot bin %0d: carrier %0d, expected %0d",
                   pilot_index,
                   bin.carrier,
                   expected_carriers[pilot_index]
                   ));
            end
            if (bin.first != (pilot_index == 0) ||
                bin.last != (pilot_index == expected_carriers.size() - 1)) begin
              fail($sformatf("pilot bin %0d: first %b last %b", pilot_index, bin.first, bin.last));
            end
          end
          last_pilot_cycle = cycle;
          pilot_index++;
        end else begin
          if (pilot_index != expected_carriers.size() || pilot_index == 0) begin
            fail($sformatf("carrier pass after %0d pilot bins", pilot_index));
          end
          if (carrier_index == 0) begin
            first_carrier_cycle = cycle;
          end else if (cycle - previous_beat != longint'(CARRIER_SLOT)) begin
            fail($sformatf(
                 "carrier %0d: %0d clocks after the previous", carrier_index, cycle - previous_beat
                 ));
          end
          if (int'(bin.carrier) != carrier_index) begin
            fail($sformatf("carrier %0d arrived as %0d", carrier_index, bin.carrier));
          end
          if (bin.first != (carrier_index == 0) || bin.last != (carrier_index == carrier_count - 1)) begin
            fail($sformatf("carrier %0d: first %b last %b", carrier_index, bin.first, bin.last));
          end
          carrier_index++;
          if (bin.last) begin
            if (carrier_index != carrier_count) begin
              fail($sformatf("carrier pass of %0d beats", carrier_index));
            end
            $fdisplay(time_handle, "%0d %0d %0d %0d %0d %0d %0d", index, item.mode, item.wide,
                      last_beat_cycle[index], first_pilot_cycle, last_pilot_cycle,
                      first_carrier_cycle);
            pilot_index   = 0;
            carrier_index = 0;
            emitted++;
          end
        end
        previous_beat = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    wait (outdir.len() > 0);
    out_handle  = $fopen({outdir, "/bins.txt"}, "w");
    time_handle = $fopen({outdir, "/timing.txt"}, "w");
    wait (driver_done);
    fork
      wait (emitted == emitted_items.size());
      repeat (TAIL_CLOCKS) @(posedge clk);
    join_any
    disable fork;
    repeat (64) @(posedge clk);
    if (emitted != emitted_items.size()) begin
      fail($sformatf("%0d symbols emitted, expected %0d", emitted, emitted_items.size()));
    end
    if (status.overrun_count != COUNT_W'(final_overrun)) begin
      fail($sformatf("overrun_count %0d, expected %0d", status.overrun_count, final_overrun));
    end
    $fclose(out_handle);
    $fclose(time_handle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    longint limit;
    wait (outdir.len() > 0);
    wait (items.size() > 0);
    limit = 2 * TAIL_CLOCKS;
    foreach (items[index]) begin
      longint samples_in_window;
      samples_in_window = (items[index].mode != 0) ? longint'(NU_8K) : longint'(NU_2K);
      if (items[index].kind == ITEM_WINDOW) begin
        limit += (samples_in_window + longint'(items[index].gap)) * longint'(items[index].spacing);
      end else begin
        limit += longint'(items[index].gap) + 16;
      end
    end
    while (cycle < limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

endmodule
