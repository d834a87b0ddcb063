// =============================================================================
// cdm_outer_rs_chien.sv : Chien search, Forney values and byte correction
// =============================================================================

module cdm_outer_rs_chien
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_valid,
    input  rs_key_t                        i_key,
    output logic                           o_ram_re,
    output logic       [RS_RAM_ADDR_W-1:0] o_ram_raddr,
    input  logic       [              7:0] i_ram_rdata,
    output logic                           o_valid,
    output logic       [              7:0] o_byte,
    output logic                           o_first,
    output logic                           o_last,
    output logic                           o_error,
    output logic                           o_group_start,
    output logic                           o_result_valid,
    output rs_result_t                     o_result
);

  localparam int unsigned ROOT_SLOTS = RS_T;
  localparam int unsigned INV_STEPS = 7;

  // Byte k of the codeword is the coefficient of x^(203 - k), so the search
  // starts at alpha^-203 and steps by alpha per term degree.
  function automatic gf_t start_factor(input int unsigned degree);
    return gf_alpha((255 - ((degree * (CODEWORD_BYTES - 1)) % 255)) % 255);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  chien_state_e                     state_r;
  logic         [   BYTE_IDX_W-1:0] index_r;
  logic         [    RS_ROOT_W-1:0] roots_r;
  logic                             overflow_r;
  logic         [    RS_ROOT_W-1:0] root_r;
  logic         [              2:0] inv_step_r;
  gf_t                              power_r;
  logic                             fail_r;
  logic         [    RS_BITS_W-1:0] bits_r;
  logic         [  RS_DEGREE_W-1:0] degree_r;
  logic                             key_fail_r;
  logic                             group_start_r;
  logic         [RS_RAM_ADDR_W-1:0] slot_base_r;
  gf_t          [           RS_T:0] lambda_term_r;
  gf_t          [         RS_T-1:0] omega_term_r;
  logic         [   BYTE_IDX_W-1:0] position_r    [ROOT_SLOTS];
  gf_t                              numerator_r   [ROOT_SLOTS];
  gf_t                              denominator_r [ROOT_SLOTS];

  // ---------------------------------------------------------------------------
  // Polynomial values at the current position
  // ---------------------------------------------------------------------------
  gf_t                              lambda_value;
  gf_t                              lambda_odd;
  gf_t                              omega_value;
  logic                             is_root;

  always_comb begin
    lambda_value = '0;
    lambda_odd   = '0;
    omega_value  = '0;
    for (int unsigned i = 0; i <= RS_T; i++) begin
      lambda_value = lambda_value ^ lambda_term_r[i];
      if (i % 2 == 1) begin
        lambda_odd = lambda_odd ^ lambda_term_r[i];
      end
    end
    for (int unsigned i = 0; i < RS_T; i++) begin
      omega_value = omega_value ^ omega_term_r[i];
    end
  end

  assign is_root = (state_r == CHIEN_SEARCH) && (lambda_value == '0);

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lambda_term_r <= '0;
      omega_term_r  <= '0;
    end else if (state_r == CHIEN_IDLE && i_valid) begin
      for (int unsigned i = 0; i <= RS_T; i++) begin
        lambda_term_r[i] <= gf_mul(i_key.lambda[i], start_factor(i));
      end
      for (int unsigned i = 0; i < RS_T; i++) begin
        omega_term_r[i] <= gf_mul(i_key.omega[i], start_factor(i));
      end
    end else if (state_r == CHIEN_SEARCH) begin
      for (int unsigned i = 0; i <= RS_T; i++) begin
        lambda_term_r[i] <= gf_mul(lambda_term_r[i], gf_alpha(i));
      end
      for (int unsigned i = 0; i < RS_T; i++) begin
        omega_term_r[i] <= gf_mul(omega_term_r[i], gf_alpha(i));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error values
  // ---------------------------------------------------------------------------
  // e = omega / lambda_odd = omega x lambda_odd^254. The power builds as
  // y <- y^2 x d six times (d^127), and the last step squares and multiplies
  // by omega instead.
  gf_t  root_numerator;
  gf_t  root_denominator;
  gf_t  power_factor;
  gf_t  power_nxt;
  logic value_last;

  assign root_numerator = numerator_r[root_r[2:0]];
  assign root_denominator = denominator_r[root_r[2:0]];
  assign power_factor = (32'(inv_step_r) == INV_STEPS - 1) ? root_numerator : root_denominator;
  assign power_nxt = gf_mul(
      gf_square((inv_step_r == '0) ? root_denominator : power_r), power_factor
  );
  assign value_last = (32'(inv_step_r) == INV_STEPS - 1);

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < ROOT_SLOTS; j++) begin
      if (!i_rst_n || i_flush) begin
        position_r[j]    <= '0;
        numerator_r[j]   <= '0;
        denominator_r[j] <= '0;
      end else if (is_root && !overflow_r && (32'(roots_r) == j)) begin
        position_r[j]    <= index_r;
        numerator_r[j]   <= omega_value;
        denominator_r[j] <= lambda_odd;
      end else if ((state_r == CHIEN_VALUE) && (32'(root_r) == j) &&
                   (32'(inv_step_r) == INV_STEPS - 1)) begin
        numerator_r[j] <= power_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output read
  // ---------------------------------------------------------------------------
  logic [RS_ROOT_W-1:0] next_root_r;
  logic                 read_last;
  logic                 apply;
  gf_t                  correction;

  assign read_last = (32'(index_r) == PACKET_BYTES - 1);
  assign apply = !fail_r && (next_root_r < roots_r) && (position_r[next_root_r[2:0]] == index_r);
  assign correction = apply ? numerator_r[next_root_r[2:0]] : '0;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic search_last;
  logic value_done;

  assign search_last = (32'(index_r) == CODEWORD_BYTES - 1);
  assign value_done  = (root_r >= roots_r) || overflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= CHIEN_IDLE;
      index_r       <= '0;
      roots_r       <= '0;
      overflow_r    <= 1'b0;
      root_r        <= '0;
      inv_step_r    <= '0;
      power_r       <= '0;
      fail_r        <= 1'b0;
      bits_r        <= '0;
      degree_r      <= '0;
      key_fail_r    <= 1'b0;
      group_start_r <= 1'b0;
      slot_base_r   <= '0;
      next_root_r   <= '0;
    end else begin
      unique case (state_r)
        CHIEN_IDLE: begin
          if (i_valid) begin
            state_r       <= CHIEN_SEARCH;
            degree_r      <= i_key.degree;
            key_fail_r    <= i_key.fail;
            group_start_r <= i_key.group_start;
            index_r       <= '0;
            roots_r       <= '0;
            overflow_r    <= 1'b0;
            unique case (i_key.slot)
              2'd1:    slot_base_r <= RS_RAM_ADDR_W'(CODEWORD_BYTES);
              2'd2:    slot_base_r <= RS_RAM_ADDR_W'(2 * CODEWORD_BYTES);
              default: slot_base_r <= '0;
            endcase
          end
        end

        CHIEN_SEARCH: begin
          if (is_root) begin
            if (32'(roots_r) == ROOT_SLOTS) begin
              overflow_r <= 1'b1;
            end else begin
              roots_r <= roots_r + 1'b1;
            end
          end
          index_r <= index_r + 1'b1;
          if (search_last) begin
            state_r    <= CHIEN_VALUE;
            root_r     <= '0;
            inv_step_r <= '0;
            bits_r     <= '0;
          end
        end

        CHIEN_VALUE: begin
          if (value_done) begin
            state_r <= CHIEN_OUTPUT;
            index_r <= '0;
            next_root_r <= '0;
            fail_r <= key_fail_r || overflow_r || (RS_DEGREE_W'(roots_r) != degree_r) || fail_r;
          end else begin
            power_r    <= power_nxt;
            inv_step_r <= value_last ? '0 : inv_step_r + 1'b1;
            if (value_last) begin
              root_r <= root_r + 1'b1;
              bits_r <= bits_r + RS_BITS_W'(popcount8(power_nxt));
              if (power_nxt == '0) begin
                fail_r <= 1'b1;
              end
            end
          end
        end

        CHIEN_OUTPUT: begin
          if (apply) begin
            next_root_r <= next_root_r + 1'b1;
          end
          index_r <= index_r + 1'b1;
          if (read_last) begin
            state_r <= CHIEN_IDLE;
            fail_r  <= 1'b0;
          end
        end

        default: state_r <= CHIEN_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Result and byte output
  // ---------------------------------------------------------------------------
  logic out_valid_r;
  logic out_first_r;
  logic out_last_r;
  gf_t  out_correction_r;
  logic reading;

  assign reading     = (state_r == CHIEN_OUTPUT);
  assign o_ram_re    = reading;
  assign o_ram_raddr = slot_base_r + RS_RAM_ADDR_W'(index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r      <= 1'b0;
      out_first_r      <= 1'b0;
      out_last_r       <= 1'b0;
      out_correction_r <= '0;
      o_error          <= 1'b0;
      o_group_start    <= 1'b0;
      o_result_valid   <= 1'b0;
      o_result         <= '0;
    end else begin
      out_valid_r      <= reading;
      out_first_r      <= reading && (index_r == '0);
      out_last_r       <= reading && read_last;
      out_correction_r <= correction;
      o_result_valid   <= (state_r == CHIEN_VALUE) && value_done;
      if (reading) begin
        o_error       <= fail_r;
        o_group_start <= group_start_r;
      end
      if ((state_r == CHIEN_VALUE) && value_done) begin
        o_result.fail  <= key_fail_r || overflow_r || (RS_DEGREE_W'(roots_r) != degree_r) || fail_r;
        o_result.bytes <= roots_r;
        o_result.bits  <= bits_r;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_byte  = i_ram_rdata ^ out_correction_r;
  assign o_first = out_first_r;
  assign o_last  = out_last_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_accept_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> (state_r == CHIEN_IDLE);
  endproperty
  a_accept_when_idle :
  assert property (p_accept_when_idle)
  else $error("cdm_outer_rs_chien: codeword arrived while busy");

  property p_error_constant;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $past(
        i_rst_n
    ) && o_valid && !o_first |-> $stable(
        o_error
    );
  endproperty
  a_error_constant :
  assert property (p_error_constant)
  else $error("cdm_outer_rs_chien: error flag changed inside a packet");
`endif

endmodule
