// =============================================================================
// cdm_pin_if.sv : reset, ADC, tuner, interrupt and lock pins
// =============================================================================

interface cdm_pin_if (
    input logic clk
);
  import cdm_pkg::*;

  logic                  rst_n;
  logic                  adc_valid;
  logic [     ADC_W-1:0] adc_data;
  logic [AGC_GAIN_W-1:0] agc_gain;
  logic                  agc_update;
  logic                  irq;
  logic                  lock;
endinterface
