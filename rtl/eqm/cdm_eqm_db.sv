// =============================================================================
// cdm_eqm_db.sv : ratio of two sums in 1/256 dB
// =============================================================================

module cdm_eqm_db
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
  import cdm_eqm_log_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_valid,
    input  logic    [ AVG_SUM_W-1:0] i_num,
    input  logic    [ AVG_SUM_W-1:0] i_den,
    input  db_tag_e                  i_tag,
    output logic                     o_valid,
    output logic    [  MER_DB_W-1:0] o_db,
    output logic    [BIAS_BIN_W-1:0] o_bin,
    output db_tag_e                  o_tag
);

  // 2560 log10(2) in the two scales of the difference: per unit of log2 in
  // Q8, and per 2^-16 of log2 in Q22.
  localparam int unsigned SCALE_INT = 197283;
  localparam int unsigned SCALE_FRAC = 49321;
  localparam int unsigned SCALE_FRAC_DROP = 14;
  localparam int unsigned DB_FRAC_W = 8;
  localparam int unsigned ACC_W = 27;

  // ---------------------------------------------------------------------------
  // Valid and tag
  // ---------------------------------------------------------------------------
  logic    [DB_DELAY-1:0] valid_r;
  db_tag_e                tag_r   [DB_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DB_DELAY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < DB_DELAY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Logarithms
  // ---------------------------------------------------------------------------
  logic [LOG_W-1:0] log_num;
  logic [LOG_W-1:0] log_den;
  logic             zero_num;
  logic             zero_den;

  cdm_eqm_log #(
      .IN_W(AVG_SUM_W)
  ) u_log_num (
      .i_clk  (i_clk),
      .i_value(i_num),
      .o_log  (log_num),
      .o_zero (zero_num)
  );

  cdm_eqm_log #(
      .IN_W(AVG_SUM_W)
  ) u_log_den (
      .i_clk  (i_clk),
      .i_value(i_den),
      .o_log  (log_den),
      .o_zero (zero_den)
  );

  // ---------------------------------------------------------------------------
  // Difference and scale
  // ---------------------------------------------------------------------------
  logic signed [  LOG_W:0] delta_r;
  logic        [      1:0] limit_r   [4];
  logic signed [ACC_W-1:0] whole_r;
  logic        [     31:0] part_r;
  logic signed [ACC_W-1:0] scaled_r;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ACC_W-1:0] rounded_r;
  // verilator lint_on UNUSEDSIGNAL

  // limit bit 1: no error power, bit 0: no signal power
  always_ff @(posedge i_clk) begin
    delta_r    <= $signed({1'b0, log_num}) - $signed({1'b0, log_den});
    limit_r[0] <= {zero_den, zero_num};
    whole_r    <= ACC_W'($signed(delta_r[LOG_W:LOG_FRAC_W]) * $signed({1'b0, 18'(SCALE_INT)}));
    part_r     <= 32'(delta_r[LOG_FRAC_W-1:0]) * 32'(SCALE_FRAC);
    limit_r[1] <= limit_r[0];
    scaled_r   <= whole_r + ACC_W'(part_r >> SCALE_FRAC_DROP);
    limit_r[2] <= limit_r[1];
    rounded_r  <= (scaled_r + ACC_W'(2 ** (DB_FRAC_W - 1))) >>> DB_FRAC_W;
    limit_r[3] <= limit_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (limit_r[3][1]) begin
      o_db <= MER_DB_W'(DB_MAX);
    end else if (limit_r[3][0]) begin
      o_db <= MER_DB_W'(-DB_MAX);
    end else if (rounded_r > ACC_W'(DB_MAX)) begin
      o_db <= MER_DB_W'(DB_MAX);
    end else if (rounded_r < -ACC_W'(DB_MAX)) begin
      o_db <= MER_DB_W'(-DB_MAX);
    end else begin
      o_db <= MER_DB_W'(rounded_r);
    end
  end

  // Bin of the decision bias table for the limited value. Values outside the
  // table take its first or last bin, so the bin needs no adder and the
  // lookup can follow in the next stage.
  localparam logic signed [ACC_W-1:0] BIN_LOW = ACC_W'(BIAS_FIRST_BIN << BIAS_BIN_DROP);
  localparam logic signed [ACC_W-1:0] BIN_HIGH = ACC_W'(((BIAS_LAST_BIN + 1) << BIAS_BIN_DROP) - 1);

  always_ff @(posedge i_clk) begin
    if (limit_r[3][1]) begin
      o_bin <= BIAS_BIN_W'(BIAS_LAST_BIN);
    end else if (limit_r[3][0]) begin
      o_bin <= BIAS_BIN_W'(BIAS_FIRST_BIN);
    end else if (rounded_r > BIN_HIGH) begin
      o_bin <= BIAS_BIN_W'(BIAS_LAST_BIN);
    end else if (rounded_r < BIN_LOW) begin
      o_bin <= BIAS_BIN_W'(BIAS_FIRST_BIN);
    end else begin
      o_bin <= rounded_r[BIAS_BIN_DROP+:BIAS_BIN_W];
    end
  end

  assign o_valid = valid_r[DB_DELAY-1];
  assign o_tag   = tag_r[DB_DELAY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_known_request;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> !$isunknown(
        {i_num, i_den, i_tag}
    );
  endproperty
  a_known_request :
  assert property (p_known_request)
  else $error("cdm_eqm_db: request with unknown operands");
`endif

endmodule
