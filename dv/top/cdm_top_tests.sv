// =============================================================================
// cdm_top_tests.sv : registry of the top-level tests
// =============================================================================

package cdm_top_tests_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_fw_pkg::*;
  import cdm_ts_pkg::*;
  import cdm_mon_pkg::*;
  import cdm_env_pkg::*;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_bad_tables/test.svh"
  `include "tb_checkers/test.svh"
  `include "tx_model_loopback/test.svh"
  `include "top_2k_qpsk/test.svh"
  `include "top_2k_qpsk_awgn/test.svh"
  `include "top_2k_qpsk_echo/test.svh"
  `include "top_2k_hard_reset/test.svh"
  `include "top_2k_soft_reset/test.svh"

  // ---------------------------------------------------------------------------
  // Registry
  // ---------------------------------------------------------------------------
  // Each entry adds its name to the list and builds the test when asked for it
`define CDM_TOP_TEST(NAME) \
    names.push_back(`"NAME`"); \
    if (name == `"NAME`") begin \
      NAME test = new(); \
      return test; \
    end

  function automatic cdm_top_test create(string name, ref string names[$]);
    `CDM_TOP_TEST(tb_bad_tables)
    `CDM_TOP_TEST(tb_checkers)
    `CDM_TOP_TEST(tx_model_loopback)
    `CDM_TOP_TEST(top_2k_qpsk)
    `CDM_TOP_TEST(top_2k_qpsk_awgn)
    `CDM_TOP_TEST(top_2k_qpsk_echo)
    `CDM_TOP_TEST(top_2k_hard_reset)
    `CDM_TOP_TEST(top_2k_soft_reset)
    return null;
  endfunction

`undef CDM_TOP_TEST

endpackage
