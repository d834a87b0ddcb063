// =============================================================================
// cdm_fe_mix.sv : quarter-rate mix to complex baseband
// =============================================================================

module cdm_fe_mix
  import cdm_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_valid,
    input  logic signed [SAMPLE_W-1:0] i_data,
    output logic                       o_valid,
    output logic                       o_odd,
    output cplx_t                      o_data
);

  rotation_e rotation_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rotation_r <= ROT_ONE;
      o_valid    <= 1'b0;
      o_odd      <= 1'b0;
      o_data     <= '0;
    end else begin
      o_valid <= i_valid;
      if (i_valid) begin
        rotation_r <= rotation_e'(rotation_r + 2'd1);
        o_odd      <= rotation_r[0];
        unique case (rotation_r)
          ROT_ONE: begin
            o_data.re <= i_data;
            o_data.im <= '0;
          end
          ROT_MINUS_J: begin
            o_data.re <= '0;
            o_data.im <= -i_data;
          end
          ROT_MINUS_ONE: begin
            o_data.re <= -i_data;
            o_data.im <= '0;
          end
          default: begin
            o_data.re <= '0;
            o_data.im <= i_data;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_branch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid |-> (o_odd ? o_data.re == '0 : o_data.im == '0))
  else $error("cdm_fe_mix: both branches carry a sample");
`endif

endmodule
