// =============================================================================
// cdm_tb_boundary_mon.sv : invariant checkers on the unit-boundary nets
// =============================================================================

module cdm_tb_boundary_mon
  import cdm_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_mon_pkg::*;
#(
    parameter string TABLES_DIR = "dv/tests/cases"
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_datapath_flush,
    input logic       i_bb_valid,
    input cplx_t      i_bb_data,
    input logic       i_win_valid,
    input win_beat_t  i_win,
    input desc_t      i_win_desc,
    input logic       i_bin_valid,
    input bin_beat_t  i_bin,
    input desc_t      i_bin_desc,
    input logic       i_cell_valid,
    input cell_beat_t i_cell,
    input desc_t      i_cell_desc,
    input logic       i_est_valid,
    input est_beat_t  i_est,
    input desc_t      i_est_desc,
    input logic       i_eq_valid,
    input eq_beat_t   i_eq,
    input desc_t      i_eq_desc,
    input logic       i_tps_valid,
    input tps_beat_t  i_tps,
    input desc_t      i_tps_desc,
    input logic       i_pair_valid,
    input logic       i_pair_ready,
    input pair_beat_t i_pair,
    input logic       i_dec_valid,
    input bit_beat_t  i_dec
);

  logic active;
  logic carrier_valid;
  logic pair_taken;

  assign active = (i_rst_n === 1'b1) && (i_datapath_flush !== 1'b1);
  assign carrier_valid = (i_bin_valid === 1'b1) && (i_bin.pass == PASS_CARRIER);
  assign pair_taken = (i_pair_valid === 1'b1) && (i_pair_ready === 1'b1);

  // ---------------------------------------------------------------------------
  // Stream framing
  // ---------------------------------------------------------------------------
  cdm_tb_stream_mon #(
      .NAME       ("baseband"),
      .MIN_SPACING(BB_SLOT),
      .HAS_DESC   (1'b0),
      .HAS_LAST   (1'b0)
  ) u_bb (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_bb_valid),
      .i_first (1'b0),
      .i_last  (1'b0),
      .i_desc  ('0)
  );

  cdm_tb_stream_mon #(
      .NAME       ("fft window"),
      .MIN_SPACING(BB_SLOT),
      .HAS_LAST   (1'b0)
  ) u_win (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_win_valid),
      .i_first (i_win.first),
      .i_last  (1'b0),
      .i_desc  (i_win_desc)
  );

  cdm_tb_stream_mon #(
      .NAME       ("fft carriers"),
      .MIN_SPACING(CARRIER_SLOT),
      .BEATS      (BEATS_CARRIERS)
  ) u_bin (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (carrier_valid),
      .i_first (i_bin.first),
      .i_last  (i_bin.last),
      .i_desc  (i_bin_desc)
  );

  cdm_tb_stream_mon #(
      .NAME       ("rotated cells"),
      .MIN_SPACING(CARRIER_SLOT),
      .BEATS      (BEATS_CARRIERS)
  ) u_cell (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_cell_valid),
      .i_first (i_cell.first),
      .i_last  (i_cell.last),
      .i_desc  (i_cell_desc)
  );

  cdm_tb_stream_mon #(
      .NAME       ("estimated cells"),
      .MIN_SPACING(CARRIER_SLOT),
      .BEATS      (BEATS_CARRIERS)
  ) u_est (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_est_valid),
      .i_first (i_est.first),
      .i_last  (i_est.last),
      .i_desc  (i_est_desc)
  );

  cdm_tb_stream_mon #(
      .NAME       ("equalized cells"),
      .MIN_SPACING(CARRIER_SLOT),
      .BEATS      (BEATS_DATA_CELLS)
  ) u_eq (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_eq_valid),
      .i_first (i_eq.first),
      .i_last  (i_eq.last),
      .i_desc  (i_eq_desc)
  );

  cdm_tb_stream_mon #(
      .NAME       ("tps cells"),
      .MIN_SPACING(CARRIER_SLOT),
      .BEATS      (BEATS_TPS_CELLS)
  ) u_tps (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_tps_valid),
      .i_first (i_tps.first),
      .i_last  (i_tps.last),
      .i_desc  (i_tps_desc)
  );

  cdm_tb_stream_mon #(
      .NAME    ("pairs"),
      .HAS_DESC(1'b0),
      .HAS_LAST(1'b0)
  ) u_pair (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (pair_taken),
      .i_first (i_pair.restart),
      .i_last  (1'b0),
      .i_desc  ('0)
  );

  cdm_tb_stream_mon #(
      .NAME       ("decoded bits"),
      .MIN_SPACING(4),
      .HAS_DESC   (1'b0),
      .HAS_LAST   (1'b0)
  ) u_dec (
      .i_clk   (i_clk),
      .i_active(active),
      .i_valid (i_dec_valid),
      .i_first (i_dec.restart),
      .i_last  (1'b0),
      .i_desc  ('0)
  );

  // ---------------------------------------------------------------------------
  // Carrier order
  // ---------------------------------------------------------------------------
  int unsigned next_cell_carrier;
  int unsigned next_est_carrier;
  int unsigned order_errors;

  initial order_errors = 0;

  always @(posedge i_clk) begin
    if (active && i_cell_valid === 1'b1) begin
      if (i_cell.first) next_cell_carrier = 0;
      if (int'(i_cell.carrier) != next_cell_carrier) boundary_stats().error("rotated cells");
      if (int'(i_cell.carrier) != next_cell_carrier && order_errors < 4) begin
        $error("rotated cells: carrier %0d, expected %0d", i_cell.carrier, next_cell_carrier);
        order_errors++;
      end
      next_cell_carrier = int'(i_cell.carrier) + 1;
    end
    if (active && i_est_valid === 1'b1) begin
      if (i_est.first) next_est_carrier = 0;
      if (int'(i_est.carrier) != next_est_carrier) boundary_stats().error("estimated cells");
      if (int'(i_est.carrier) != next_est_carrier && order_errors < 4) begin
        $error("estimated cells: carrier %0d, expected %0d", i_est.carrier, next_est_carrier);
        order_errors++;
      end
      next_est_carrier = int'(i_est.carrier) + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell tags of the estimator against the loaded position lists
  // ---------------------------------------------------------------------------
  cdm_tables   tables;
  cell_e       types_2k     [ 4][];
  cell_e       types_8k     [ 4][];
  bit          continual_2k [];
  bit          continual_8k [];
  int unsigned tag_errors;
  cell_e       expected_tag;
  bit          continual;
  bit          tag_active;

  initial begin
    tables = new(TABLES_DIR);
    for (int phase = 0; phase < 4; phase++) begin
      tables.cell_types(MODE_2K, phase, types_2k[phase]);
      tables.cell_types(MODE_8K, phase, types_8k[phase]);
    end
    continual_2k = new[K_2K];
    continual_8k = new[K_8K];
    foreach (tables.cp_2k[i]) continual_2k[tables.cp_2k[i]] = 1'b1;
    foreach (tables.cp_8k[i]) continual_8k[tables.cp_8k[i]] = 1'b1;
    tag_errors = 0;
  end

  // A continual pilot on the scattered grid may carry either pilot tag
  function automatic bit tag_ok(cell_e seen, cell_e expected, bit on_continual);
    if (seen == expected) return 1'b1;
    return on_continual && expected == CELL_SCATTERED && seen == CELL_CONTINUAL;
  endfunction

  always @(posedge i_clk) begin
    tag_active = active && i_est_valid === 1'b1 && i_est_desc.pilot_phase_ok;
    if (tag_active && int'(i_est.carrier) < k_of(i_est_desc.mode)) begin
      if (i_est_desc.mode == MODE_2K) begin
        expected_tag = types_2k[i_est_desc.sym_idx%4][i_est.carrier];
        continual = continual_2k[i_est.carrier];
      end else begin
        expected_tag = types_8k[i_est_desc.sym_idx%4][i_est.carrier];
        continual = continual_8k[i_est.carrier];
      end
      if (!tag_ok(i_est.cell_type, expected_tag, continual)) begin
        boundary_stats().error("estimated cells");
        tag_errors++;
        if (tag_errors <= 8) begin
          $error("estimated cells: carrier %0d of symbol index %0d tagged %s, expected %s",
                 i_est.carrier, i_est_desc.sym_idx, i_est.cell_type.name(), expected_tag.name());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft metrics, equalized cell to depunctured pair
  // ---------------------------------------------------------------------------
  cdm_soft_checker soft_checker;

  initial begin
    soft_checker   = new(tables);
    soft_checker_h = soft_checker;
  end

  // ---------------------------------------------------------------------------
  // Decoded bits, diagnostic only
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (bit_checker_h == null && reference_tx_h != null) bit_checker_h = new(reference_tx_h);
    if (bit_checker_h != null) begin
      if (!active) bit_checker_h.flush();
      else if (i_dec_valid === 1'b1) bit_checker_h.dec_beat(i_dec);
    end
  end

  // The soft values are copied out of the struct before they are written,
  // because release 5.052 of Verilator formats a signed struct member taken
  // straight from the port with the bits of the field above it when its sign
  // bit is 0, and a soft Y of 0 was written as soft X times 32.
  soft_t file_x;
  soft_t file_y;

  always @(posedge i_clk) begin
    if (!active) begin
      soft_checker.flush();
    end else begin
      if (i_eq_valid === 1'b1) soft_checker.eq_beat(i_eq, i_eq_desc);
      if (pair_taken) soft_checker.pair_beat(i_pair);
    end
    if (pairs_file != 0 && pair_taken) begin
      file_x = i_pair.soft_x;
      file_y = i_pair.soft_y;
      $fwrite(pairs_file, "%0d %0d %0d %0d %0d\n", i_pair.restart, file_x, file_y, i_pair.erase_x,
              i_pair.erase_y);
    end
  end

  final begin
    boundary_stats().report();
    if (soft_checker != null) $display("Soft metrics: %s", soft_checker.summary());
    if (bit_checker_h != null) $display("Decoded bits: %s", bit_checker_h.summary());
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Depunctured pairs hold while the decoder is not ready
  a_pair_hold :
  assert property (@(posedge i_clk) disable iff (!active)
                   i_pair_valid && !i_pair_ready |=> i_pair_valid && $stable(
      i_pair
  ))
  else begin
    $error("pairs: beat changed or dropped while not ready");
    note_failure();
  end

endmodule
