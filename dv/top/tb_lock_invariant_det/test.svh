// =============================================================================
// test.svh : lock invariant checker under programmed detector settings
// =============================================================================

// The checker takes its period counts from the CAR_DET and SAM_DET writes.
// Each write that changes a loop's settings starts that loop's count again,
// and a write of the same value does not.
class tb_lock_invariant_det extends tb_lock_invariant;
  localparam logic [31:0] CAR_DET_SLOW = (32'd1 << CAR_DET_ACC_LOG2_SHIFT) |
      (32'd5 << CAR_DET_WINDOW_LOG2_SHIFT);
  localparam logic [31:0] SAM_DET_LEAK = (32'd2 << SAM_DET_ACC_LOG2_SHIFT) |
      (32'd4 << SAM_DET_WINDOW_LOG2_SHIFT);
  localparam int unsigned CAR_PERIODS = 38;
  localparam int unsigned SAM_PERIODS = 23;
  localparam int unsigned RESET_PERIODS = 20;
  localparam int unsigned BEFORE_WRITE = 10;

  function new();
    super.new();
    name = "tb_lock_invariant_det";
    extra_symbols = 170;
  endfunction

  local function void expect_periods(int unsigned carrier, int unsigned sampling);
    cdm_lock_invariant invariant = lock_invariant();
    if (invariant.limit_periods(CARRIER) != carrier ||
        invariant.limit_periods(SAMPLING) != sampling) begin
      env.fail($sformatf("period counts %0d and %0d, expected %0d and %0d",
                         invariant.limit_periods(CARRIER), invariant.limit_periods(SAMPLING),
                         carrier, sampling));
    end
  endfunction

  virtual task stimulus();
    cdm_lock_invariant invariant = lock_invariant();

    carrier_off = wrong_source(OFFSET + CARRIER_ERROR, PPM);
    sampling_off = wrong_source(OFFSET, PPM + SAMPLING_ERROR);
    check_period_counts();
    expect_periods(RESET_PERIODS, RESET_PERIODS);

    invariant.expect_failures = 1'b1;
    step("true channel", truth, 4, 0, 0);

    // Leak 2^-1 and filter 2^-5 written during a run. N becomes 38 and counts
    // from the write, so the run lasts 50 periods before it fails.
    step("carrier 0.05 off, reset settings", carrier_off, BEFORE_WRITE, 0, 0);
    env.apb.write(CAR_DET, CAR_DET_SLOW);
    expect_periods(CAR_PERIODS, RESET_PERIODS);
    step("carrier 0.05 off, CAR_DET 0x105, inside the limit", carrier_off, CAR_PERIODS - 1, 0, 0);
    step("carrier 0.05 off, CAR_DET 0x105, past the limit", carrier_off, 3, 1, 0);
    step("true channel", truth, 2, 0, 0);

    // Leak 2^-2 on the sampling loop gives N = 23
    env.apb.write(SAM_DET, SAM_DET_LEAK);
    expect_periods(CAR_PERIODS, SAM_PERIODS);
    step("sampling 100 ppm off, SAM_DET 0x204, inside the limit", sampling_off, SAM_PERIODS - 1, 0,
         0);
    step("sampling 100 ppm off, SAM_DET 0x204, past the limit", sampling_off, 3, 1, 0);
    step("true channel", truth, 2, 0, 0);

    // Back to the reset settings in a run, which starts it again from the write
    step("carrier 0.05 off, CAR_DET 0x105", carrier_off, BEFORE_WRITE, 0, 0);
    env.apb.write(CAR_DET, CAR_DET_RESET);
    env.apb.write(SAM_DET, SAM_DET_RESET);
    expect_periods(RESET_PERIODS, RESET_PERIODS);
    step("carrier 0.05 off, CAR_DET reset, inside the limit", carrier_off, RESET_PERIODS - 1, 0, 0);
    step("carrier 0.05 off, CAR_DET reset, past the limit", carrier_off, 3, 1, 0);
    step("true channel", truth, 2, 0, 0);

    // The same value written again changes nothing, so the run keeps its start
    step("carrier 0.05 off, before a repeated write", carrier_off, BEFORE_WRITE, 0, 0);
    env.apb.write(CAR_DET, CAR_DET_RESET);
    step("carrier 0.05 off, after a repeated write", carrier_off, RESET_PERIODS - BEFORE_WRITE + 2,
         1, 0);
    step("true channel", truth, 4, 0, 0);
    invariant.expect_failures = 1'b0;
  endtask
endclass
