// =============================================================================
// test.svh : numeric budget with the tuner gain held after lock
// =============================================================================

// The echo channel of top_2k_budget_echo, with the ADC level 14 dB below full
// scale and the tuner gain word frozen once the block has locked
class top_2k_budget_held extends top_2k_budget_echo;
  localparam logic [11:0] AGC_TARGET = 12'h0E0;

  function new(string name = "top_2k_budget_held");
    super.new(name);
  endfunction

  virtual function void configure(cdm_top_env env);
    logic [31:0] value = AGC_CFG_RESET;
    value[AGC_CFG_AGC_TARGET_SHIFT+:12] = AGC_TARGET;
    env.firmware.add_write(AGC_CFG, value);
  endfunction

  virtual task after_lock(cdm_top_env env);
    env.firmware.apb.write(AGC_LOCK, AGC_LOCK_RESET | AGC_LOCK_AGC_HOLD_MASK);
  endtask
endclass
