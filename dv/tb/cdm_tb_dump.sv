// =============================================================================
// cdm_tb_dump.sv : boundary streams written out for the numeric budget
// =============================================================================

module cdm_tb_dump
  import cdm_pkg::*;
  import cdm_mon_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_datapath_flush,
    input logic         i_win_valid,
    input win_beat_t    i_win,
    input desc_t        i_win_desc,
    input logic         i_bin_valid,
    input bin_beat_t    i_bin,
    input desc_t        i_bin_desc,
    input logic         i_cell_valid,
    input cell_beat_t   i_cell,
    input desc_t        i_cell_desc,
    input logic         i_est_valid,
    input est_beat_t    i_est,
    input desc_t        i_est_desc,
    input logic         i_eq_valid,
    input eq_beat_t     i_eq,
    input desc_t        i_eq_desc,
    input logic         i_ir_req_valid,
    input ir_req_beat_t i_ir_req,
    input desc_t        i_ir_req_desc,
    input logic         i_ir_valid,
    input ir_beat_t     i_ir,
    input desc_t        i_ir_desc,
    input extent_t      i_extent
);

  logic    active;
  extent_t extent_seen;

  assign active = (i_rst_n === 1'b1) && (i_datapath_flush !== 1'b1);

  // One line per beat, tagged by stream: W window, N carrier bin, R rotated
  // cell, E estimate, Q equalized cell, I impulse-response request, P
  // impulse response, F flush, and X at each change of the extent
  always @(posedge i_clk) begin
    if (boundary_file != 0) begin
      if (!active) begin
        $fwrite(boundary_file, "F\n");
      end else begin
        if (i_win_valid === 1'b1) begin
          $fwrite(boundary_file, "W %0d %0d %0d %0d\n", i_win.first, int'(i_win.data.re),
                  int'(i_win.data.im), int'(i_win_desc.seq));
        end
        if (i_bin_valid === 1'b1 && i_bin.pass == PASS_CARRIER) begin
          $fwrite(boundary_file, "N %0d %0d %0d %0d %0d %0d %0d\n", i_bin.first,
                  int'(i_bin.carrier), int'(i_bin.data.re), int'(i_bin.data.im),
                  int'(i_bin_desc.seq), i_bin_desc.gain_step, int'(i_bin_desc.gain_inverse));
        end
        if (i_cell_valid === 1'b1) begin
          $fwrite(boundary_file, "R %0d %0d %0d %0d %0d\n", i_cell.first, int'(i_cell.carrier),
                  int'(i_cell.data.re), int'(i_cell.data.im), int'(i_cell_desc.seq));
        end
        if (i_est_valid === 1'b1) begin
          $fwrite(boundary_file, "E %0d %0d %0d %0d %0d %0d %0d %0d\n", i_est.first,
                  int'(i_est.carrier), int'(i_est.y.re), int'(i_est.y.im), int'(i_est.h.re),
                  int'(i_est.h.im), int'(i_est_desc.seq), int'(i_est_desc.est_valid));
        end
        if (i_eq_valid === 1'b1) begin
          $fwrite(boundary_file, "Q %0d %0d %0d %0d %0d %0d\n", i_eq.first, int'(i_eq.z.re),
                  int'(i_eq.z.im), int'(i_eq.csi), int'(i_eq_desc.seq), int'(i_eq_desc.sym_idx));
        end
        if (i_ir_req_valid === 1'b1) begin
          $fwrite(boundary_file, "I %0d %0d %0d %0d %0d\n", i_ir_req.first, int'(i_ir_req.addr),
                  int'(i_ir_req.data.re), int'(i_ir_req.data.im), int'(i_ir_req_desc.seq));
        end
        if (i_ir_valid === 1'b1) begin
          $fwrite(boundary_file, "P %0d %0d %0d %0d %0d\n", i_ir.first, int'(i_ir.tap),
                  int'(i_ir.data.re), int'(i_ir.data.im), int'(i_ir_desc.seq));
        end
        if (i_extent !== extent_seen) begin
          $fwrite(boundary_file, "X %0d %0d %0d %0d\n", i_extent.valid, int'(i_extent.centre),
                  int'(i_extent.span), int'(i_extent.shift));
        end
      end
    end
    extent_seen <= i_extent;
  end

endmodule
