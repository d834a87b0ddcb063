// =============================================================================
// cdm_ts_if.sv : transport stream between the DUT and the sink
// =============================================================================

interface cdm_ts_if (
    input logic clk
);
  logic       tvalid;
  logic       tready;
  logic [7:0] tdata;
  logic       tlast;
  logic [1:0] tuser;
endinterface
