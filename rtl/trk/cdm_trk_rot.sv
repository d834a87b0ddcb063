// =============================================================================
// cdm_trk_rot.sv : pilot common phase and carrier rotator
// =============================================================================

module cdm_trk_rot
  import cdm_pkg::*;
  import cdm_trk_pkg::*;
#(
    parameter int unsigned ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_bin_valid,
    input  bin_beat_t                 i_bin,
    input  desc_t                     i_bin_desc,
    output logic                      o_cell_valid,
    output cell_beat_t                o_cell,
    output desc_t                     o_cell_desc,
    output logic                      o_pass_start,
    output logic                      o_pass_done,
    output logic                      o_product_valid,
    output logic signed [       31:0] o_product_re,
    output logic signed [       31:0] o_product_im,
    output logic signed [  BIN_W-1:0] o_product_centred,
    output logic                      o_pilot_valid,
    output logic        [PILOT_W-1:0] o_pilot_index,
    output cplx_t                     o_pilot_new,
    output cplx_t                     o_pilot_old,
    output logic                      o_increment_valid,
    output logic                      o_increment_ok,
    output logic signed [ANGLE_W-1:0] o_increment,
    output logic        [  SEQ_W-1:0] o_pass_seq
);

  localparam int unsigned PILOT_DEPTH = 256;
  localparam int unsigned SPAN = 2 * INT_SEARCH_SPAN + 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned PROD_SHIFT = 8;
  localparam int unsigned RATE_LEAK = 3;
  localparam logic signed [ANGLE_W-1:0] RATE_SNAP = ANGLE_W'(2 ** (ANGLE_W - 4));
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned SLOT_W = $clog2(CARRIER_SLOT);
  // The last pilot product reaches the sum within this many clocks of the
  // last pre-pass beat, which need not be a pilot in a widened pass.
  localparam int unsigned DRAIN = 40;

  localparam int unsigned TAG_W = $bits(rot_tag_t);

  // ---------------------------------------------------------------------------
  // Window ramp
  // ---------------------------------------------------------------------------
  // 2*pi*(k - (K-1)/2)*W/Nu in 2^-16 turns. Only the product modulo Nu
  // matters, so a 13-bit slice of it is scaled to the turn.
  localparam int unsigned PRODUCT_W = BIN_W + FFT_ADDR_W + 1;

  function automatic logic signed [BIN_W-1:0] centred_index(input mode_e mode,
                                                            input logic signed [BIN_W-1:0] carrier);
    return carrier - ((mode == MODE_8K) ? BIN_W'((K_8K - 1) / 2) : BIN_W'((K_2K - 1) / 2));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [ANGLE_W-1:0] ramp_turns(input mode_e mode,
                                                           input logic [PRODUCT_W-1:0] product);
    if (mode == MODE_8K) return {product[12:0], 3'b000};
    return {product[10:0], 5'b00000};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Pilot selection
  // ---------------------------------------------------------------------------
  // Each pre-pass beat is held until the next one arrives, because the
  // second beat tells whether the pass is widened for the integer search.
  // In a widened pass only the centre beat of each group of 17 is used.
  logic                         pilot_in;
  logic                         hold_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  bin_beat_t                    hold_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [     BIN_W-1:0] hold_centred_r;
  logic        [           4:0] group_pos_r;
  logic                         widened_r;
  logic                         widened;
  logic                         release_hold;
  logic                         release_pilot;
  logic        [           4:0] release_pos;
  logic        [   PILOT_W-1:0] pilot_index_r;
  logic                         pending_r;
  logic        [     SEQ_W-1:0] pass_seq_r;
  logic                         pass_break_r;
  logic        [   PILOT_W-1:0] prev_count_r;
  logic                         prev_valid_r;
  logic        [     SEQ_W-1:0] prev_seq_r;
  mode_e                        pass_mode_r;
  logic        [FFT_ADDR_W-1:0] pass_shift_r;

  assign pilot_in = i_bin_valid && (i_bin.pass == PASS_PILOT);
  assign widened      = (pilot_in && !i_bin.first && group_pos_r == 5'd1) ?
                        (i_bin.carrier == hold_r.carrier + 1'b1) : widened_r;
  assign release_hold = hold_valid_r && (pilot_in || hold_r.last);
  assign release_pos = group_pos_r == 5'd0 ? 5'(SPAN - 1) : group_pos_r - 1'b1;
  assign release_pilot = release_hold && (!widened || release_pos == 5'(INT_SEARCH_SPAN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r   <= 1'b0;
      hold_r         <= '0;
      hold_centred_r <= '0;
      group_pos_r    <= '0;
      widened_r      <= 1'b0;
      pass_mode_r    <= MODE_2K;
      pass_shift_r   <= '0;
      pass_seq_r     <= '0;
      pass_break_r   <= 1'b0;
    end else begin
      widened_r <= widened;
      if (pilot_in) begin
        hold_valid_r   <= 1'b1;
        hold_r         <= i_bin;
        hold_centred_r <= centred_index(i_bin_desc.mode, i_bin.carrier);
        if (i_bin.first) begin
          group_pos_r  <= 5'd1;
          widened_r    <= 1'b0;
          pass_mode_r  <= i_bin_desc.mode;
          pass_shift_r <= i_bin_desc.win_shift;
          pass_seq_r   <= i_bin_desc.seq;
          pass_break_r <= i_bin_desc.seq_break;
        end else begin
          group_pos_r <= (group_pos_r == 5'(SPAN - 1)) ? '0 : group_pos_r + 1'b1;
        end
      end else if (release_hold) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier queue
  // ---------------------------------------------------------------------------
  // Carriers wait here while the common phase of their symbol is formed.
  logic    carrier_in;
  queued_t queue_in;
  queued_t queue_out;
  logic    queue_full;
  logic    queue_empty;
  logic    queue_pop;
  desc_t   carrier_desc_r;

  assign carrier_in       = i_bin_valid && (i_bin.pass == PASS_CARRIER);
  assign queue_in.first   = i_bin.first;
  assign queue_in.last    = i_bin.last;
  assign queue_in.carrier = CARRIER_W'(i_bin.carrier);
  assign queue_in.centred = centred_index(i_bin_desc.mode, i_bin.carrier);
  assign queue_in.data    = i_bin.data;

  cdm_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (carrier_in),
      .i_wdata(queue_in),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_rdata(queue_out),
      .o_empty(queue_empty),
      // verilator lint_off PINCONNECTEMPTY
      // The queue never fills in normal operation, see the assertion.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carrier_desc_r <= '0;
    end else if (carrier_in && i_bin.first) begin
      carrier_desc_r <= i_bin_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation requests
  // ---------------------------------------------------------------------------
  // Pilots, then the vector of the pilot sum, then carriers. The three never
  // compete in normal operation, so a fixed priority is enough.
  logic                        vector_req;
  logic signed [ SAMPLE_W-1:0] vector_re;
  logic signed [ SAMPLE_W-1:0] vector_im;
  logic signed [  ANGLE_W-1:0] phase_r;
  logic signed [  ANGLE_W-1:0] smooth_r;
  logic signed [  ANGLE_W-1:0] rate_r;
  logic signed [  ANGLE_W-1:0] bend_r;
  logic signed [  ANGLE_W-1:0] departure;
  logic                        strong_r;
  logic                        rate_snap;
  logic                        snap_r;
  logic                        issue_valid_r;
  logic                        issue_vector_r;
  cplx_t                       issue_data_r;
  logic        [PRODUCT_W-1:0] issue_product_r;
  mode_e                       issue_mode_r;
  logic                        issue_carrier_r;
  rot_tag_t                    issue_tag_r;
  logic                        vector_grant;
  logic                        rate_req;
  logic signed [ SAMPLE_W-1:0] rate_re;
  logic signed [ SAMPLE_W-1:0] rate_im;
  logic                        rate_grant;
  logic        [   SLOT_W-1:0] pop_wait_r;

  assign vector_grant = vector_req && !release_pilot;
  assign rate_grant = rate_req && !release_pilot && !vector_req;
  assign queue_pop    = !queue_empty && !(pending_r && queue_out.first) && !release_pilot &&
                        !vector_req && !rate_req && (pop_wait_r == '0);

  // Carriers queued behind a late common phase would otherwise leave on
  // consecutive clocks, so every pop waits one carrier slot after the last.
  // The queue then drains a few slots late, into the next pre-pass, so only
  // the first carrier of a pass waits for its common phase.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pop_wait_r <= '0;
    end else if (queue_pop) begin
      pop_wait_r <= SLOT_W'(CARRIER_SLOT - 1);
    end else if (pop_wait_r != '0) begin
      pop_wait_r <= pop_wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= release_pilot || vector_grant || rate_grant || queue_pop;
    end
    issue_vector_r  <= !release_pilot && (vector_grant || rate_grant);
    issue_carrier_r <= !release_pilot && !vector_grant && !rate_grant;
    if (release_pilot) begin
      issue_data_r        <= hold_r.data;
      issue_product_r     <= PRODUCT_W'(hold_centred_r) * PRODUCT_W'(pass_shift_r);
      issue_mode_r        <= pass_mode_r;
      issue_tag_r.kind    <= KIND_PILOT;
      issue_tag_r.first   <= 1'b0;
      issue_tag_r.last    <= hold_r.last;
      issue_tag_r.carrier <= CARRIER_W'(hold_centred_r);
      issue_tag_r.pilot   <= pilot_index_r;
    end else if (vector_grant) begin
      issue_data_r.re  <= vector_re;
      issue_data_r.im  <= vector_im;
      issue_product_r  <= '0;
      issue_mode_r     <= MODE_2K;
      issue_tag_r      <= '0;
      issue_tag_r.kind <= KIND_VECTOR;
    end else if (rate_grant) begin
      issue_data_r.re  <= rate_re;
      issue_data_r.im  <= rate_im;
      issue_product_r  <= '0;
      issue_mode_r     <= MODE_2K;
      issue_tag_r      <= '0;
      issue_tag_r.kind <= KIND_RATE;
    end else begin
      issue_data_r        <= queue_out.data;
      issue_product_r     <= PRODUCT_W'(queue_out.centred) * PRODUCT_W'(carrier_desc_r.win_shift);
      issue_mode_r        <= carrier_desc_r.mode;
      issue_tag_r.kind    <= KIND_CARRIER;
      issue_tag_r.first   <= queue_out.first;
      issue_tag_r.last    <= queue_out.last;
      issue_tag_r.carrier <= queue_out.carrier;
      issue_tag_r.pilot   <= '0;
    end
  end

  // Carriers turn by the ramp less the accumulated common phase. The phase
  // is held from the first carrier of a pass, because the next pre-pass can
  // update it before the last carriers leave the queue.
  logic                      angle_valid_r;
  logic                      angle_vector_r;
  cplx_t                     angle_data_r;
  logic signed [ANGLE_W-1:0] angle_r;
  rot_tag_t                  angle_tag_r;
  logic signed [ANGLE_W-1:0] carrier_phase;
  logic signed [ANGLE_W-1:0] carrier_phase_r;
  logic signed [ANGLE_W-1:0] carrier_bend;
  logic signed [ANGLE_W-1:0] carrier_bend_r;

  assign carrier_phase = issue_tag_r.first ? phase_r : carrier_phase_r;
  assign carrier_bend  = issue_tag_r.first ? bend_r : carrier_bend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carrier_phase_r <= '0;
      carrier_bend_r  <= '0;
    end else if (issue_valid_r && issue_carrier_r) begin
      carrier_phase_r <= carrier_phase;
      carrier_bend_r  <= carrier_bend;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      angle_valid_r <= 1'b0;
    end else begin
      angle_valid_r <= issue_valid_r;
    end
    angle_vector_r <= issue_vector_r;
    angle_data_r   <= issue_data_r;
    angle_tag_r    <= issue_tag_r;
    if (issue_carrier_r) begin
      angle_r <= ramp_turns(issue_mode_r, issue_product_r) - carrier_phase;
    end else begin
      angle_r <= ramp_turns(issue_mode_r, issue_product_r);
    end
  end

  logic                      result_valid;
  logic signed [ SAMPLE_W:0] result_x;
  logic signed [ SAMPLE_W:0] result_y;
  logic signed [ANGLE_W-1:0] result_angle;
  rot_tag_t                  result_tag;

  cdm_cordic #(
      .DATA_W (SAMPLE_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (16),
      .TAG_W  (TAG_W)
  ) u_rotator (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (angle_valid_r),
      .i_vector(angle_vector_r),
      .i_x     (angle_data_r.re),
      .i_y     (angle_data_r.im),
      .i_angle (angle_r),
      .i_tag   (angle_tag_r),
      .o_valid (result_valid),
      .o_x     (result_x),
      .o_y     (result_y),
      .o_angle (result_angle),
      .o_tag   (result_tag)
  );

  function automatic sample_t saturate(input logic signed [SAMPLE_W:0] value);
    if (value > (SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1) - 1)) return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    if (value < -(SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1))) return sample_t'(-(2 ** (SAMPLE_W - 1)));
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Pilot history and products
  // ---------------------------------------------------------------------------
  logic                         pilot_result;
  cplx_t                        pilot_rotated;
  cplx_t                        pilot_old;
  cplx_t                        pilot_new_r;
  logic                         product_go_r;
  logic                         read_go_r;
  cplx_t                        pilot_old_r;
  cplx_t                        pilot_new_hold_r;
  logic signed [2*SAMPLE_W-1:0] part_rr_r;
  logic signed [2*SAMPLE_W-1:0] part_ii_r;
  logic signed [2*SAMPLE_W-1:0] part_ir_r;
  logic signed [2*SAMPLE_W-1:0] part_ri_r;
  logic                         part_go_r;
  logic        [     DRAIN-1:0] pass_end_r;
  logic signed [     SUM_W-1:0] sum_re_r;
  logic signed [     SUM_W-1:0] sum_im_r;
  logic                         sum_done_r;
  logic signed [  2*SAMPLE_W:0] cross_re;
  logic signed [  2*SAMPLE_W:0] cross_im;
  logic signed [     SUM_W-1:0] cross_re_r;
  logic signed [     SUM_W-1:0] cross_im_r;
  logic                         cross_go_r;
  logic signed [ CARRIER_W-1:0] centred_product_r;
  logic signed [ CARRIER_W-1:0] centred_read_r;
  logic signed [ CARRIER_W-1:0] centred_part_r;
  logic signed [ CARRIER_W-1:0] centred_cross_r;
  logic        [   PILOT_W-1:0] index_product_r;
  logic        [   PILOT_W-1:0] index_read_r;

  assign pilot_result     = result_valid && (result_tag.kind == KIND_PILOT);
  assign pilot_rotated.re = saturate(result_x);
  assign pilot_rotated.im = saturate(result_y);

  cdm_ram_1r1w #(
      .DEPTH(PILOT_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_history (
      .i_clk  (i_clk),
      .i_we   (pilot_result),
      .i_waddr(result_tag.pilot),
      .i_wdata(pilot_rotated),
      .i_re   (pilot_result),
      .i_raddr(result_tag.pilot),
      .o_rdata(pilot_old)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_go_r <= 1'b0;
      read_go_r    <= 1'b0;
      part_go_r    <= 1'b0;
      cross_go_r   <= 1'b0;
      pass_end_r   <= '0;
    end else begin
      product_go_r <= pilot_result;
      read_go_r    <= product_go_r;
      part_go_r    <= read_go_r;
      cross_go_r   <= part_go_r;
      pass_end_r   <= {pass_end_r[DRAIN-2:0], release_hold && hold_r.last};
    end
    // The history read is registered before the multiplies, because the
    // memory's clock-to-output left the products too little of the cycle.
    pilot_new_r       <= pilot_rotated;
    pilot_new_hold_r  <= pilot_new_r;
    pilot_old_r       <= pilot_old;
    centred_product_r <= result_tag.carrier;
    centred_read_r    <= centred_product_r;
    centred_part_r    <= centred_read_r;
    centred_cross_r   <= centred_part_r;
    index_product_r   <= result_tag.pilot;
    index_read_r      <= index_product_r;
    part_rr_r         <= pilot_new_hold_r.re * pilot_old_r.re;
    part_ii_r         <= pilot_new_hold_r.im * pilot_old_r.im;
    part_ir_r         <= pilot_new_hold_r.im * pilot_old_r.re;
    part_ri_r         <= pilot_new_hold_r.re * pilot_old_r.im;
    cross_re_r        <= SUM_W'(cross_re >>> PROD_SHIFT);
    cross_im_r        <= SUM_W'(cross_im >>> PROD_SHIFT);
  end

  assign cross_re = (2 * SAMPLE_W + 1)'(part_rr_r) + (2 * SAMPLE_W + 1)'(part_ii_r);
  assign cross_im = (2 * SAMPLE_W + 1)'(part_ir_r) - (2 * SAMPLE_W + 1)'(part_ri_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (pilot_in && i_bin.first)) begin
      sum_re_r   <= '0;
      sum_im_r   <= '0;
      sum_done_r <= 1'b0;
    end else begin
      sum_done_r <= pass_end_r[DRAIN-1];
      if (cross_go_r) begin
        sum_re_r <= sum_re_r + cross_re_r;
        sum_im_r <= sum_im_r + cross_im_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Common phase
  // ---------------------------------------------------------------------------
  // The sum is normalized to 16 bits before its angle is taken. The phase
  // is the running sum of the increments, c_s = c_(s-1) + arg(sum z_p).
  logic [4:0] norm_shift;
  logic       increment_ok;

  function automatic logic [4:0] normalize_shift(input logic signed [SUM_W-1:0] sum_re,
                                                 input logic signed [SUM_W-1:0] sum_im);
    logic [SUM_W-1:0] magnitude_bits;
    magnitude_bits  = (sum_re[SUM_W-1] ? ~sum_re : sum_re) | (sum_im[SUM_W-1] ? ~sum_im : sum_im);
    normalize_shift = '0;
    for (int bit_index = SAMPLE_W - 1; bit_index < SUM_W; bit_index++) begin
      if (magnitude_bits[bit_index]) normalize_shift = 5'(bit_index - SAMPLE_W + 2);
    end
  endfunction

  assign norm_shift = normalize_shift(sum_re_r, sum_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      vector_req <= 1'b0;
      vector_re  <= '0;
      vector_im  <= '0;
    end else if (sum_done_r) begin
      vector_req <= 1'b1;
      vector_re  <= SAMPLE_W'(sum_re_r >>> norm_shift);
      vector_im  <= SAMPLE_W'(sum_im_r >>> norm_shift);
    end else if (vector_grant) begin
      vector_req <= 1'b0;
    end
  end

  assign increment_ok = prev_valid_r && !pass_break_r && (pass_seq_r == prev_seq_r + 1'b1) &&
                        (pilot_index_r == prev_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pilot_index_r <= '0;
      pending_r     <= 1'b0;
      prev_valid_r  <= 1'b0;
      prev_seq_r    <= '0;
      prev_count_r  <= '0;
      phase_r       <= '0;
      smooth_r      <= '0;
      rate_r        <= '0;
    end else begin
      if (pilot_in && i_bin.first) begin
        pilot_index_r <= '0;
        pending_r     <= 1'b1;
      end else if (release_pilot) begin
        pilot_index_r <= pilot_index_r + 1'b1;
      end
      if (result_valid && result_tag.kind == KIND_VECTOR) begin
        pending_r    <= 1'b0;
        prev_valid_r <= 1'b1;
        prev_seq_r   <= pass_seq_r;
        prev_count_r <= pilot_index_r;
        if (increment_ok) begin
          phase_r  <= phase_r + result_angle;
          smooth_r <= smooth_r + (rate_snap ? result_angle : rate_r);
        end
      end
      if (result_valid && result_tag.kind == KIND_RATE) begin
        rate_r <= result_angle;
      end else if (result_valid && result_tag.kind == KIND_VECTOR && !increment_ok) begin
        rate_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Smooth phase and bend
  // ---------------------------------------------------------------------------
  // The smooth phase turns by the angle of a leaked sum of the pilot sums,
  // taken one pass late so that its vector never holds the carriers back.
  // The bend b_s = c_s - smooth goes with the carriers to the estimator.
  logic signed [SUM_W-1:0] leak_re_r;
  logic signed [SUM_W-1:0] leak_im_r;
  logic signed [  SUM_W:0] leak_diff_re_r;
  logic signed [  SUM_W:0] leak_diff_im_r;
  logic                    leak_go_r;
  logic                    rate_go_r;
  logic        [      4:0] rate_shift;

  assign rate_shift = normalize_shift(leak_re_r, leak_im_r);

  // A pass at full power whose increment leaves the rate by more than 1/16
  // turn is a step of the carrier offset, not a fade, so the smooth phase
  // takes its whole increment and the leaked sum restarts from it.
  assign departure  = result_angle - rate_r;
  assign rate_snap  = strong_r && (departure > RATE_SNAP || departure < -RATE_SNAP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      leak_re_r <= '0;
      leak_im_r <= '0;
      leak_go_r <= 1'b0;
      snap_r    <= 1'b0;
      rate_go_r <= 1'b0;
      rate_req  <= 1'b0;
      rate_re   <= '0;
      rate_im   <= '0;
    end else begin
      leak_go_r <= result_valid && (result_tag.kind == KIND_VECTOR) && increment_ok;
      snap_r    <= rate_snap;
      rate_go_r <= leak_go_r;
      if (result_valid && result_tag.kind == KIND_VECTOR && !increment_ok) begin
        leak_re_r <= '0;
        leak_im_r <= '0;
      end else if (leak_go_r && snap_r) begin
        leak_re_r <= sum_re_r;
        leak_im_r <= sum_im_r;
      end else if (leak_go_r) begin
        leak_re_r <= SUM_W'((SUM_W + 1)'(leak_re_r) + (leak_diff_re_r >>> RATE_LEAK));
        leak_im_r <= SUM_W'((SUM_W + 1)'(leak_im_r) + (leak_diff_im_r >>> RATE_LEAK));
      end
      if (rate_go_r) begin
        rate_req <= 1'b1;
        rate_re  <= SAMPLE_W'(leak_re_r >>> rate_shift);
        rate_im  <= SAMPLE_W'(leak_im_r >>> rate_shift);
      end else if (rate_grant) begin
        rate_req <= 1'b0;
      end
    end
    strong_r       <= (norm_shift + 5'd1 >= rate_shift);
    leak_diff_re_r <= (SUM_W + 1)'(sum_re_r) - (SUM_W + 1)'(leak_re_r);
    leak_diff_im_r <= (SUM_W + 1)'(sum_im_r) - (SUM_W + 1)'(leak_im_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bend_r <= '0;
    end else begin
      bend_r <= phase_r - smooth_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop error taps
  // ---------------------------------------------------------------------------
  // The pilot carries its centred index in the carrier field of the tag, which
  // only carriers use otherwise.
  assign o_pass_start      = pilot_in && i_bin.first;
  assign o_pass_done       = sum_done_r;
  assign o_product_valid   = cross_go_r;
  assign o_product_re      = cross_re_r;
  assign o_product_im      = cross_im_r;
  assign o_product_centred = BIN_W'(centred_cross_r);
  assign o_pilot_valid     = read_go_r;
  assign o_pilot_index     = index_read_r;
  assign o_pilot_new       = pilot_new_hold_r;
  assign o_pilot_old       = pilot_old_r;
  assign o_increment_valid = result_valid && (result_tag.kind == KIND_VECTOR);
  assign o_increment_ok    = increment_ok;
  assign o_increment       = result_angle;
  assign o_pass_seq        = pass_seq_r;

  // ---------------------------------------------------------------------------
  // Rotated carriers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_cell_valid <= 1'b0;
      o_cell       <= '0;
      o_cell_desc  <= '0;
    end else begin
      o_cell_valid <= result_valid && (result_tag.kind == KIND_CARRIER);
      if (result_valid && result_tag.kind == KIND_CARRIER) begin
        // The carrier's bend register holds until the next carrier issues,
        // at least 32 clocks on, so this carrier has left the CORDIC by then.
        o_cell.first        <= result_tag.first;
        o_cell.last         <= result_tag.last;
        o_cell.carrier      <= result_tag.carrier;
        o_cell.data.re      <= saturate(result_x);
        o_cell.data.im      <= saturate(result_y);
        o_cell.common_phase <= COMMON_PHASE_W'(carrier_bend_r);
        if (result_tag.first) begin
          o_cell_desc <= carrier_desc_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) carrier_in |-> !queue_full;
  endproperty
  a_queue_room :
  assert property (p_queue_room)
  else $error("cdm_trk_rot: carrier queue overflow");

  property p_pilot_count;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) release_pilot |-> 32'(pilot_index_r) < PILOT_DEPTH - 1;
  endproperty
  a_pilot_count :
  assert property (p_pilot_count)
  else $error("cdm_trk_rot: more continual pilots than the history holds");

  property p_bin_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_bin_valid |=> !i_bin_valid;
  endproperty
  a_bin_spacing :
  assert property (p_bin_spacing)
  else $error("cdm_trk_rot: bins on consecutive clocks");

  property p_cell_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cell_valid |=> !o_cell_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_cell_spacing :
  assert property (p_cell_spacing)
  else $error("cdm_trk_rot: rotated carriers closer than one carrier slot");

  property p_rate_granted;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) rate_go_r |-> !rate_req;
  endproperty
  a_rate_granted :
  assert property (p_rate_granted)
  else $error("cdm_trk_rot: rate vector of the last pass never issued");
`endif

endmodule
