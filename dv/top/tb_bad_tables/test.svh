// =============================================================================
// test.svh : table checks reject a bad continual-pilot set
// =============================================================================

class tb_bad_tables extends cdm_top_test;

  function new();
    super.new("tb_bad_tables");
  endfunction

  task body();
    cdm_tables   tables;
    int unsigned errors = 0;
    int          broken_good;
    int          broken_bad;

    // the team's sets pass every rule
    tables = new(TABLES_DIR);
    tables.expect_broken = 1'b1;
    broken_good = tables.check();
    if (broken_good != 0) begin
      $error("the team's table sets break %0d rules", broken_good);
      errors++;
    end

    // 45 pilots all on k = 0 mod 12 give the wrong data-cell count
    tables.read_hex("bad_cp_2k", tables.cp_2k);
    broken_bad = tables.check_positions(MODE_2K);
    $display("METRIC bad_cp_2k_broken_rules %0d", broken_bad);
    if (broken_bad == 0) begin
      $error("bad_cp_2k passed the table checks");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
  endtask
endclass
