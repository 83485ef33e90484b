// Known-symbol estimate of one polarization: the sums of a superframe are
// closed at its frame start, turned into noise variance, signal power, LLR
// scale and compression reach, and held until the apply beat, where a result
// with enough symbols is taken. The open measurement's reach is passed on as it
// grows. The LLR scale and the SNR monitor each use one per polarization.
module dvk_dmp_estimate #(
    parameter integer SPC = 8,
    parameter integer SYM_W = 10,
    parameter integer GRID_W = 8,
    parameter integer ACC_W = 32,
    parameter integer CNT_W = 16,
    parameter integer POW_W = 16,
    parameter integer SCALE_W = 16,
    parameter integer COMP_W = 8,
    parameter integer MIN_COUNT = 64,
    parameter [POW_W-1:0] VAR_INIT = 16'd1024
) (
    input  wire                   clk,
    input  wire                   clear,
    input  wire                   apply,
    input  wire                   s_valid,
    input  wire                   s_start,
    input  wire [SPC*2*SYM_W-1:0] s_data,
    input  wire [        SPC-1:0] s_count,
    input  wire [      2*SPC-1:0] s_ref,
    input  wire [     GRID_W-1:0] corner,
    input  wire [     GRID_W-1:0] grid,
    output wire                   take,
    output wire [      POW_W-1:0] noise_var,
    output wire [      POW_W-1:0] sig_pow,
    output wire [    SCALE_W-1:0] scale,
    output wire [    SCALE_W-1:0] next_scale,
    output wire                   scale_init,
    output wire [       COMP_W:0] reach,
    output wire [       COMP_W:0] next_reach,
    output wire [       COMP_W:0] open_reach
);

  // sums of the known symbols
  wire meas_valid;
  wire [ACC_W-1:0] meas_err;
  wire [ACC_W-1:0] meas_pow;
  wire [CNT_W-1:0] meas_count;
  wire [COMP_W-1:0] meas_comp;
  wire [COMP_W-1:0] meas_comp_open;

  dvk_dmp_meas #(
      .SPC(SPC),
      .SYM_W(SYM_W),
      .AMP_W(GRID_W),
      .ACC_W(ACC_W),
      .CNT_W(CNT_W),
      .COMP_W(COMP_W)
  ) u_meas (
      .clk        (clk),
      .clear      (clear),
      .s_valid    (s_valid),
      .s_start    (s_start),
      .s_data     (s_data),
      .s_count    (s_count),
      .s_ref      (s_ref),
      .corner     (corner),
      .m_valid    (meas_valid),
      .m_err_sum  (meas_err),
      .m_pow_sum  (meas_pow),
      .m_count    (meas_count),
      .m_comp     (meas_comp),
      .m_comp_open(meas_comp_open)
  );

  // means and scale
  wire new_valid;
  wire new_update;
  wire [POW_W-1:0] new_var;
  wire [POW_W-1:0] new_pow;
  wire [SCALE_W-1:0] new_scale;
  wire [COMP_W:0] new_reach;

  dvk_dmp_scale #(
      .ACC_W    (ACC_W),
      .CNT_W    (CNT_W),
      .POW_W    (POW_W),
      .GRID_W   (GRID_W),
      .COMP_W   (COMP_W),
      .MIN_COUNT(MIN_COUNT)
  ) u_scale (
      .clk        (clk),
      .clear      (clear),
      .s_valid    (meas_valid),
      .s_err_sum  (meas_err),
      .s_pow_sum  (meas_pow),
      .s_count    (meas_count),
      .grid       (grid),
      .s_comp     (meas_comp),
      .m_valid    (new_valid),
      .m_update   (new_update),
      .m_noise_var(new_var),
      .m_sig_pow  (new_pow),
      .m_scale    (new_scale),
      .m_reach    (new_reach)
  );

  // hold the finished result until the apply beat
  reg ready_reg;
  reg update_reg;
  reg [POW_W-1:0] next_var_reg;
  reg [POW_W-1:0] next_pow_reg;
  reg [SCALE_W-1:0] next_scale_reg;
  reg [COMP_W:0] next_reach_reg;

  always @(posedge clk) begin
    if (clear) begin
      ready_reg <= 1'b0;
    end else if (new_valid) begin
      ready_reg <= 1'b1;
    end else if (apply) begin
      ready_reg <= 1'b0;
    end
    if (new_valid) begin
      update_reg <= new_update;
      next_var_reg <= new_var;
      next_pow_reg <= new_pow;
      next_scale_reg <= new_scale;
      next_reach_reg <= new_reach;
    end
  end

  // take
  wire take_now = apply & ready_reg & update_reg;
  reg [POW_W-1:0] var_reg;
  reg [POW_W-1:0] pow_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg [COMP_W:0] reach_reg;
  reg init_reg;

  always @(posedge clk) begin
    if (clear) begin
      var_reg   <= VAR_INIT;
      pow_reg   <= {POW_W{1'b0}};
      scale_reg <= {SCALE_W{1'b0}};
      reach_reg <= {(COMP_W + 1) {1'b0}};
      init_reg  <= 1'b1;
    end else if (take_now) begin
      var_reg   <= next_var_reg;
      pow_reg   <= next_pow_reg;
      scale_reg <= next_scale_reg;
      reach_reg <= next_reach_reg;
      init_reg  <= 1'b0;
    end
  end

  assign take = take_now;
  assign noise_var = var_reg;
  assign sig_pow = pow_reg;
  assign scale = scale_reg;
  assign next_scale = next_scale_reg;
  assign scale_init = init_reg;
  assign reach = reach_reg;
  assign next_reach = next_reach_reg;
  assign open_reach = {meas_comp_open, 1'b0};

endmodule
