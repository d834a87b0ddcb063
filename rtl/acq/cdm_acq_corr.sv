// =============================================================================
// cdm_acq_corr.sv : cyclic-prefix window sums for eight hypotheses
// =============================================================================

module cdm_acq_corr
  import cdm_pkg::*;
  import cdm_acq_pkg::*;
#(
    parameter int unsigned IN_SHIFT = 6
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_enable,
    input  logic                         i_bb_valid,
    input  cplx_t                        i_bb_data,
    output logic                         o_valid,
    output logic        [     HYP_W-1:0] o_hyp,
    output logic signed [   GAMMA_W-1:0] o_gamma_re,
    output logic signed [   GAMMA_W-1:0] o_gamma_im,
    output logic        [     SUM_W-1:0] o_energy,
    output logic        [BB_COUNT_W-1:0] o_count,
    output logic                         o_live
);

  localparam int unsigned PHASES = 16;
  localparam int unsigned FILL_W = 14;
  localparam int unsigned SUM_LINE_W = 3 * SUM_W;
  localparam int signed SMALL_MAX = 2 ** (ACQ_SAMPLE_W - 1) - 1;

  // ---------------------------------------------------------------------------
  // Sample reduction
  // ---------------------------------------------------------------------------
  function automatic small_t reduce(input sample_t value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = (SAMPLE_W + 1)'(value) + ((SAMPLE_W + 1)'(1) <<< (IN_SHIFT - 1));
    rounded = rounded >>> IN_SHIFT;
    if (rounded > (SAMPLE_W + 1)'(SMALL_MAX)) return small_t'(SMALL_MAX);
    if (rounded < -(SAMPLE_W + 1)'(SMALL_MAX)) return small_t'(-SMALL_MAX);
    return small_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Sample sequencing
  // ---------------------------------------------------------------------------
  logic        [     PHASES-1:0] phase_r;
  logic                          accept;
  small_cplx_t                   sample_r;
  logic        [LINE_ADDR_W-1:0] addr_r;
  logic        [     FILL_W-1:0] fill_r;
  logic        [ BB_COUNT_W-1:0] bb_count_r;
  logic        [ BB_COUNT_W-1:0] sample_count_r;

  assign accept = i_bb_valid && i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r        <= '0;
      sample_r       <= '0;
      addr_r         <= '0;
      fill_r         <= '0;
      bb_count_r     <= '0;
      sample_count_r <= '0;
    end else begin
      phase_r <= {phase_r[PHASES-2:0], accept};
      if (i_bb_valid) begin
        bb_count_r <= bb_count_r + 1'b1;
      end
      if (accept) begin
        sample_r.re    <= reduce(i_bb_data.re);
        sample_r.im    <= reduce(i_bb_data.im);
        sample_count_r <= bb_count_r;
      end
      if (phase_r[PHASES-1]) begin
        addr_r <= addr_r + 1'b1;
        if (32'(fill_r) < FILL_SAMPLES) begin
          fill_r <= fill_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample delay line
  // ---------------------------------------------------------------------------
  // One line serves both lags. Lag 8192 reads the word that is about to be
  // overwritten, so the write waits until that read has been issued.
  logic                          line_re;
  logic        [LINE_ADDR_W-1:0] line_raddr;
  logic        [           15:0] line_rdata;
  small_cplx_t                   delay_2k_r;
  small_cplx_t                   delay_8k_r;

  assign line_re    = phase_r[0] || phase_r[1];
  assign line_raddr = phase_r[0] ? addr_r - LINE_ADDR_W'(NU_2K) : addr_r;

  cdm_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(2 * ACQ_SAMPLE_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_we   (phase_r[2]),
      .i_waddr(addr_r),
      .i_wdata(sample_r),
      .i_re   (line_re),
      .i_raddr(line_raddr),
      .o_rdata(line_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      delay_2k_r <= '0;
      delay_8k_r <= '0;
    end else begin
      if (phase_r[1]) begin
        delay_2k_r <= (32'(fill_r) >= NU_2K) ? line_rdata : '0;
      end
      if (phase_r[2]) begin
        delay_8k_r <= (32'(fill_r) >= NU_8K) ? line_rdata : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lag products
  // ---------------------------------------------------------------------------
  logic signed [  2*ACQ_SAMPLE_W:0] prod_2k_re_r;
  logic signed [  2*ACQ_SAMPLE_W:0] prod_2k_im_r;
  logic signed [  2*ACQ_SAMPLE_W:0] prod_8k_re_r;
  logic signed [  2*ACQ_SAMPLE_W:0] prod_8k_im_r;
  logic        [2*ACQ_SAMPLE_W+1:0] power_2k_r;
  logic        [2*ACQ_SAMPLE_W+1:0] power_8k_r;

  function automatic logic [2*ACQ_SAMPLE_W+1:0] power(input small_cplx_t value);
    logic signed [2*ACQ_SAMPLE_W-1:0] re_sq;
    logic signed [2*ACQ_SAMPLE_W-1:0] im_sq;
    re_sq = value.re * value.re;
    im_sq = value.im * value.im;
    return (2 * ACQ_SAMPLE_W + 2)'($unsigned(re_sq)) + (2 * ACQ_SAMPLE_W + 2)'($unsigned(im_sq));
  endfunction

  always_ff @(posedge i_clk) begin
    if (phase_r[3]) begin
      prod_2k_re_r <= sample_r.re * delay_2k_r.re + sample_r.im * delay_2k_r.im;
      prod_2k_im_r <= sample_r.im * delay_2k_r.re - sample_r.re * delay_2k_r.im;
      prod_8k_re_r <= sample_r.re * delay_8k_r.re + sample_r.im * delay_8k_r.im;
      prod_8k_im_r <= sample_r.im * delay_8k_r.re - sample_r.re * delay_8k_r.im;
      power_2k_r   <= power(sample_r) + power(delay_2k_r);
      power_8k_r   <= power(sample_r) + power(delay_8k_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Cumulative sums
  // ---------------------------------------------------------------------------
  // The sums wrap modulo 2^SUM_W. A window difference is exact as long as
  // the window total fits, which it does for 2048 samples of 8 bits.
  sums_t total_2k_r;
  sums_t total_8k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      total_2k_r <= '0;
      total_8k_r <= '0;
    end else if (phase_r[4]) begin
      total_2k_r.re     <= total_2k_r.re + SUM_W'(prod_2k_re_r);
      total_2k_r.im     <= total_2k_r.im + SUM_W'(prod_2k_im_r);
      total_2k_r.energy <= total_2k_r.energy + SUM_W'(power_2k_r);
      total_8k_r.re     <= total_8k_r.re + SUM_W'(prod_8k_re_r);
      total_8k_r.im     <= total_8k_r.im + SUM_W'(prod_8k_im_r);
      total_8k_r.energy <= total_8k_r.energy + SUM_W'(power_8k_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum delay lines
  // ---------------------------------------------------------------------------
  // Phases 5 to 12 read the sum G samples back for hypotheses 0 to 7. The
  // largest guard reads the address written at phase 13.
  logic  [HYP_W-1:0] read_hyp;
  logic              read_any;
  logic  [HYP_W-1:0] read_hyp_r;
  logic              read_any_r;
  // The sum lines are at most 2048 deep, so only the low bits of the guard
  // length form the address.
  // verilator lint_off UNUSEDSIGNAL
  logic  [POS_W-1:0] read_back;
  // verilator lint_on UNUSEDSIGNAL
  logic  [      8:0] raddr_2k;
  logic  [     10:0] raddr_8k;
  sums_t             old_2k;
  sums_t             old_8k;

  always_comb begin
    read_hyp = '0;
    read_any = 1'b0;
    for (int hyp = 0; hyp < HYP_N; hyp++) begin
      if (phase_r[5+hyp]) begin
        read_hyp = HYP_W'(hyp);
        read_any = 1'b1;
      end
    end
  end

  assign read_back = guard_length(read_hyp);
  assign raddr_2k  = 9'(addr_r) - 9'(read_back);
  assign raddr_8k  = 11'(addr_r) - 11'(read_back);

  cdm_ram_1r1w #(
      .DEPTH(SUMS_2K),
      .WIDTH(SUM_LINE_W)
  ) u_sums_2k (
      .i_clk  (i_clk),
      .i_we   (phase_r[13]),
      .i_waddr(9'(addr_r)),
      .i_wdata(total_2k_r),
      .i_re   (read_any && !read_hyp[2]),
      .i_raddr(raddr_2k),
      .o_rdata(old_2k)
  );

  cdm_ram_1r1w #(
      .DEPTH(SUMS_8K),
      .WIDTH(SUM_LINE_W)
  ) u_sums_8k (
      .i_clk  (i_clk),
      .i_we   (phase_r[13]),
      .i_waddr(11'(addr_r)),
      .i_wdata(total_8k_r),
      .i_re   (read_any && read_hyp[2]),
      .i_raddr(raddr_8k),
      .o_rdata(old_8k)
  );

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // The read data and the history check are registered before the
  // subtraction. The totals hold from phase 4 to the next sample.
  logic  [HYP_W-1:0] diff_hyp_r;
  logic              diff_any_r;
  logic              history_ok_r;
  sums_t             current_r;
  sums_t             previous_r;
  sums_t             window;

  always_ff @(posedge i_clk) begin
    read_hyp_r <= read_hyp;
    if (!i_rst_n || i_flush) begin
      read_any_r <= 1'b0;
    end else begin
      read_any_r <= read_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      diff_any_r <= 1'b0;
    end else begin
      diff_any_r <= read_any_r;
    end
    diff_hyp_r   <= read_hyp_r;
    history_ok_r <= 32'(fill_r) >= 32'(guard_length(read_hyp_r));
    current_r    <= read_hyp_r[2] ? total_8k_r : total_2k_r;
    previous_r   <= read_hyp_r[2] ? old_8k : old_2k;
  end

  always_comb begin
    window.re     = current_r.re - (history_ok_r ? previous_r.re : '0);
    window.im     = current_r.im - (history_ok_r ? previous_r.im : '0);
    window.energy = current_r.energy - (history_ok_r ? previous_r.energy : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= diff_any_r;
    end
    o_hyp      <= diff_hyp_r;
    o_gamma_re <= GAMMA_W'(window.re >>> GAMMA_SHIFT);
    o_gamma_im <= GAMMA_W'(window.im >>> GAMMA_SHIFT);
    o_energy   <= window.energy;
    o_count    <= sample_count_r;
    o_live     <= 32'(fill_r) >= FILL_SAMPLES;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_sample_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (|phase_r) |-> !accept;
  endproperty
  a_sample_spacing :
  assert property (p_sample_spacing)
  else $error("cdm_acq_corr: baseband samples closer than 17 clocks");
`endif

endmodule
