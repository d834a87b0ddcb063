// =============================================================================
// cdm_outer_rs_kes.sv : inversionless Berlekamp-Massey key equation solver
// =============================================================================

module cdm_outer_rs_kes
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  logic    i_valid,
    input  rs_syn_t i_syn,
    output logic    o_valid,
    output rs_key_t o_key
);

  localparam int unsigned STEP_W = 5;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  kes_state_e                   state_r;
  kes_state_e                   state_nxt;
  logic       [     STEP_W-1:0] step_r;
  logic       [     STEP_W-1:0] step_nxt;
  rs_syn_t                      syn_r;
  gf_t        [         RS_T:0] window_r;
  gf_t        [         RS_T:0] window_nxt;
  gf_t        [         RS_T:0] lambda_r;
  gf_t        [         RS_T:0] lambda_nxt;
  gf_t        [         RS_T:0] prior_r;
  gf_t        [         RS_T:0] prior_nxt;
  gf_t        [       RS_T-1:0] omega_r;
  gf_t        [       RS_T-1:0] omega_nxt;
  gf_t                          gamma_r;
  gf_t                          gamma_nxt;
  gf_t                          delta_r;
  gf_t                          delta_nxt;
  gf_t                          products;
  logic       [RS_DEGREE_W-1:0] degree_r;
  logic       [RS_DEGREE_W-1:0] degree_nxt;
  logic                         done;

  // ---------------------------------------------------------------------------
  // Sum of products over the syndrome window
  // ---------------------------------------------------------------------------
  // window_r[i] holds S(step - i), so this is delta in the iteration and the
  // evaluator coefficient afterwards.
  always_comb begin
    products = '0;
    for (int unsigned i = 0; i <= RS_T; i++) begin
      products = products ^ gf_mul(lambda_r[i], window_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Iteration
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt  = state_r;
    step_nxt   = step_r;
    window_nxt = window_r;
    lambda_nxt = lambda_r;
    prior_nxt  = prior_r;
    omega_nxt  = omega_r;
    gamma_nxt  = gamma_r;
    delta_nxt  = delta_r;
    degree_nxt = degree_r;
    done       = 1'b0;

    unique case (state_r)
      KES_IDLE: begin
        if (i_valid) begin
          state_nxt     = KES_DELTA;
          step_nxt      = '0;
          window_nxt    = '0;
          window_nxt[0] = i_syn.syndrome[0];
          lambda_nxt    = '0;
          lambda_nxt[0] = 8'h01;
          prior_nxt     = '0;
          prior_nxt[0]  = 8'h01;
          gamma_nxt     = 8'h01;
          degree_nxt    = '0;
        end
      end

      KES_DELTA: begin
        delta_nxt = products;
        state_nxt = KES_UPDATE;
      end

      // lambda = gamma x lambda + delta x x x prior
      KES_UPDATE: begin
        for (int unsigned i = 0; i <= RS_T; i++) begin
          lambda_nxt[i] = gf_mul(gamma_r, lambda_r[i]) ^
              ((i == 0) ? '0 : gf_mul(delta_r, prior_r[i-1]));
        end
        if ((delta_r != '0) && ({degree_r, 1'b0} <= {1'b0, step_r})) begin
          prior_nxt  = lambda_r;
          degree_nxt = step_r + 1'b1 - degree_r;
          gamma_nxt  = delta_r;
        end else begin
          prior_nxt = {prior_r[RS_T-1:0], 8'h00};
        end
        window_nxt = {window_r[RS_T-1:0], syn_r.syndrome[step_r[3:0]+1'b1]};
        step_nxt   = step_r + 1'b1;
        state_nxt  = KES_DELTA;
        if (32'(step_r) == RS_PARITY - 1) begin
          window_nxt    = '0;
          window_nxt[0] = syn_r.syndrome[0];
          step_nxt      = '0;
          state_nxt     = KES_OMEGA;
        end
      end

      // omega = lambda x S mod x^16, one coefficient a clock
      KES_OMEGA: begin
        if (32'(step_r) < RS_T) begin
          omega_nxt[step_r[2:0]] = products;
        end
        window_nxt = {window_r[RS_T-1:0], syn_r.syndrome[step_r[3:0]+1'b1]};
        step_nxt   = step_r + 1'b1;
        if (32'(step_r) == RS_PARITY - 1) begin
          state_nxt = KES_IDLE;
          done      = 1'b1;
        end
      end

      default: state_nxt = KES_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r  <= KES_IDLE;
      step_r   <= '0;
      syn_r    <= '0;
      window_r <= '0;
      lambda_r <= '0;
      prior_r  <= '0;
      omega_r  <= '0;
      gamma_r  <= '0;
      delta_r  <= '0;
      degree_r <= '0;
    end else begin
      state_r  <= state_nxt;
      step_r   <= step_nxt;
      window_r <= window_nxt;
      lambda_r <= lambda_nxt;
      prior_r  <= prior_nxt;
      omega_r  <= omega_nxt;
      gamma_r  <= gamma_nxt;
      delta_r  <= delta_nxt;
      degree_r <= degree_nxt;
      if (state_r == KES_IDLE && i_valid) begin
        syn_r <= i_syn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // The locator generates every syndrome from its degree on, so the evaluator
  // needs no degree check. A degree above t is uncorrectable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_key   <= '0;
    end else begin
      o_valid <= done;
      if (done) begin
        o_key.lambda      <= lambda_r;
        o_key.omega       <= omega_nxt;
        o_key.degree      <= degree_r;
        o_key.fail        <= (32'(degree_r) > RS_T) || syn_r.erased;
        o_key.slot        <= syn_r.slot;
        o_key.group_start <= syn_r.group_start;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_accept_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> (state_r == KES_IDLE);
  endproperty
  a_accept_when_idle :
  assert property (p_accept_when_idle)
  else $error("cdm_outer_rs_kes: codeword arrived while busy");
`endif

endmodule
