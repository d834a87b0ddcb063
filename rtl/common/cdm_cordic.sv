// =============================================================================
// cdm_cordic.sv : pipelined rotate and vector CORDIC
// =============================================================================

module cdm_cordic #(
    parameter int unsigned DATA_W  = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned ITER    = 16,
    parameter int unsigned TAG_W   = 1,
    parameter int unsigned OUT_W   = DATA_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_valid,
    input  logic                      i_vector,
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_angle,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_x,
    output logic signed [  OUT_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_angle,
    output logic        [  TAG_W-1:0] o_tag
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned XW = DATA_W + 2 + FRAC_W;
  localparam int unsigned ZW = ((DATA_W > ANGLE_W) ? DATA_W : ANGLE_W) + 4;
  localparam int unsigned ZG = ZW - ANGLE_W;
  localparam int unsigned COMP_F = 4;
  localparam int unsigned CW = XW + COMP_F;
  localparam int unsigned STAGES = ITER + 5;
  localparam int unsigned TABLE_N = 24;

  // Arctangent of 2^-i in 2^-32 turns, round(2^32 * atan(2^-i) / (2 * pi)).
  localparam logic [31:0] ATAN_TURNS[TABLE_N] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81
  };

  function automatic logic signed [ZW-1:0] atan_step(input logic [4:0] index);
    logic [31:0] rounded;
    rounded = ATAN_TURNS[index] + (32'd1 << (31 - ZW));
    return ZW'(rounded >> (32 - ZW));
  endfunction

  localparam logic signed [ZW-1:0] HALF_TURN = {1'b1, {(ZW - 1) {1'b0}}};
  localparam logic signed [ZW-1:0] QUARTER_TURN = {2'b01, {(ZW - 2) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_r;
  logic [ TAG_W-1:0] tag_r   [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Quadrant fold
  // ---------------------------------------------------------------------------
  // Both modes fold the input into the right half plane so that the
  // iterations converge, with the half turn moved into the angle.
  logic signed [XW-1:0] x_r     [ITER+1];
  logic signed [XW-1:0] y_r     [ITER+1];
  logic signed [ZW-1:0] z_r     [ITER+1];
  logic                 vector_r[ITER+1];
  logic signed [XW-1:0] x_in;
  logic signed [XW-1:0] y_in;
  logic signed [ZW-1:0] z_in;
  logic                 flip;

  assign x_in = XW'(i_x) <<< FRAC_W;
  assign y_in = XW'(i_y) <<< FRAC_W;
  assign z_in = {i_angle, {ZG{1'b0}}};

  always_comb begin
    if (i_vector) begin
      flip = i_x < 0;
    end else begin
      flip = (z_in > QUARTER_TURN) || (z_in < -QUARTER_TURN);
    end
  end

  always_ff @(posedge i_clk) begin
    vector_r[0] <= i_vector;
    x_r[0]      <= flip ? -x_in : x_in;
    y_r[0]      <= flip ? -y_in : y_in;
    if (i_vector) begin
      z_r[0] <= flip ? HALF_TURN : '0;
    end else begin
      z_r[0] <= flip ? z_in - HALF_TURN : z_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  for (genvar step = 0; step < ITER; step++) begin : g_step
    logic clockwise;

    assign clockwise = vector_r[step] ? (y_r[step] >= 0) : (z_r[step] < 0);

    always_ff @(posedge i_clk) begin
      vector_r[step+1] <= vector_r[step];
      if (clockwise) begin
        x_r[step+1] <= x_r[step] + (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] - (x_r[step] >>> step);
        z_r[step+1] <= z_r[step] + atan_step(5'(step));
      end else begin
        x_r[step+1] <= x_r[step] - (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] + (x_r[step] >>> step);
        z_r[step+1] <= z_r[step] - atan_step(5'(step));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain compensation
  // ---------------------------------------------------------------------------
  // 1/K = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-13 - 2^-14 + 2^-16 - 2^-20, which is
  // within 2e-7 of the gain of 16 or more iterations. Three adder stages.
  logic signed [CW-1:0] x_wide;
  logic signed [CW-1:0] y_wide;
  logic signed [CW-1:0] x_part_r[4];
  logic signed [CW-1:0] y_part_r[4];
  logic signed [CW-1:0] x_pair_r[2];
  logic signed [CW-1:0] y_pair_r[2];
  logic signed [CW-1:0] x_scaled_r;
  logic signed [CW-1:0] y_scaled_r;
  logic signed [ZW-1:0] z_delay_r[3];

  assign x_wide = CW'(x_r[ITER]) <<< COMP_F;
  assign y_wide = CW'(y_r[ITER]) <<< COMP_F;

  always_ff @(posedge i_clk) begin
    x_part_r[0]  <= (x_wide >>> 1) + (x_wide >>> 3);
    x_part_r[1]  <= -(x_wide >>> 6) - (x_wide >>> 9);
    x_part_r[2]  <= -(x_wide >>> 13) - (x_wide >>> 14);
    x_part_r[3]  <= (x_wide >>> 16) - (x_wide >>> 20);
    y_part_r[0]  <= (y_wide >>> 1) + (y_wide >>> 3);
    y_part_r[1]  <= -(y_wide >>> 6) - (y_wide >>> 9);
    y_part_r[2]  <= -(y_wide >>> 13) - (y_wide >>> 14);
    y_part_r[3]  <= (y_wide >>> 16) - (y_wide >>> 20);

    x_pair_r[0]  <= x_part_r[0] + x_part_r[1];
    x_pair_r[1]  <= x_part_r[2] + x_part_r[3];
    y_pair_r[0]  <= y_part_r[0] + y_part_r[1];
    y_pair_r[1]  <= y_part_r[2] + y_part_r[3];

    x_scaled_r   <= x_pair_r[0] + x_pair_r[1];
    y_scaled_r   <= y_pair_r[0] + y_pair_r[1];

    z_delay_r[0] <= z_r[ITER];
    z_delay_r[1] <= z_delay_r[0];
    z_delay_r[2] <= z_delay_r[1];
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  localparam int unsigned DROP_X = FRAC_W + COMP_F;
  localparam logic signed [CW-1:0] ROUND_X = CW'(1) <<< (DROP_X - 1);
  localparam logic signed [ZW-1:0] ROUND_Z = ZW'(1) <<< (ZG - 1);

  // The guard bits above the output are known to be sign copies.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [CW-1:0] x_round;
  logic signed [CW-1:0] y_round;
  logic signed [ZW-1:0] z_round;
  // verilator lint_on UNUSEDSIGNAL

  assign x_round = (x_scaled_r + ROUND_X) >>> DROP_X;
  assign y_round = (y_scaled_r + ROUND_X) >>> DROP_X;
  assign z_round = (z_delay_r[2] + ROUND_Z) >>> ZG;

  always_ff @(posedge i_clk) begin
    o_x     <= OUT_W'(x_round);
    o_y     <= OUT_W'(y_round);
    o_angle <= ANGLE_W'(z_round);
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_tag   = tag_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ITER >= 16 && ITER <= TABLE_N)
    else $error("cdm_cordic: ITER must be 16 to 24 for the gain constant");
    assert (ANGLE_W >= 8 && ZW <= 32)
    else $error("cdm_cordic: ANGLE_W out of range");
    assert (OUT_W >= DATA_W + 1)
    else $error("cdm_cordic: OUT_W must hold the rotated magnitude");
  end

  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known)
  else $error("cdm_cordic: o_valid unknown");
`endif

endmodule
