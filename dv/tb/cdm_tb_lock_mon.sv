// =============================================================================
// cdm_tb_lock_mon.sv : feeds the lock invariant checker every clock
// =============================================================================

module cdm_tb_lock_mon
  import cdm_pkg::*;
  import cdm_lock_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_lock,
    input logic signed [NCO_WORD_W-1:0] i_nco_word,
    input logic signed [SFO_WORD_W-1:0] i_sfo_word,
    input logic                         i_psel,
    input logic                         i_penable,
    input logic                         i_pwrite,
    input logic                         i_pready,
    input logic                         i_pslverr,
    input logic        [          17:0] i_paddr,
    input logic        [          31:0] i_pwdata,
    input logic        [           3:0] i_pstrb
);

  logic write_done;

  assign write_done = i_psel && i_penable && i_pready && i_pwrite && !i_pslverr;

  always @(posedge i_clk) begin
    lock_invariant().sample(i_rst_n, i_lock, i_nco_word, i_sfo_word, write_done, i_paddr, i_pwdata,
                            i_pstrb);
  end

endmodule
