// Blind phase search of both polarizations. Every symbol is scored at every
// test phase, the distances are summed over the window with prefix sums and
// running sums across beats, and the minimum picks the winning phase per
// symbol. The gradient lanes' minima also carry their decision payloads.
module dvk_cpr_search #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1,
    parameter integer GRAD_LANES = 8,
    parameter integer TESTS = 32,
    parameter integer IDX_W = 5,
    parameter integer SYM_W = 10,
    parameter integer HALF = 16,
    parameter integer AHEAD = 2,
    parameter integer DEPTH = 5,
    parameter integer FAST = 0,
    parameter integer SUM_W = 12,
    parameter integer DIST_W = 6,
    parameter integer CODE_W = 6,
    parameter integer DEC_PAY_W = 35
) (
    clk,
    init,
    mode,
    sym_in,
    valid,
    dec_pay,
    code_grad,
    hist_valid,
    best_index,
    best_dec
);

  localparam integer SYM2_W = 2 * SYM_W;

  input wire clk;
  input wire init;
  input wire [2-1:0] mode;
  input wire [2*SPC*SYM2_W-1:0] sym_in;
  input wire valid;
  input wire [2*GRAD_LANES*TESTS*DEC_PAY_W-1:0] dec_pay;
  output wire [2*GRAD_LANES*TESTS*CODE_W-1:0] code_grad;
  output wire [DEPTH-1:0] hist_valid;
  output wire [2*SPC*IDX_W-1:0] best_index;
  output wire [2*GRAD_LANES*DEC_PAY_W-1:0] best_dec;

  // history-valid bits
  reg [DEPTH-1:0] hist_valid_reg;
  always @(posedge clk) begin
    if (init) begin
      hist_valid_reg <= {DEPTH{1'b0}};
    end else if (valid) begin
      hist_valid_reg <= {hist_valid_reg[DEPTH-2:0], 1'b1};
    end
  end

  assign hist_valid = hist_valid_reg;

  // metric per symbol
  // Only the gradient lanes' decision codes are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SPC*TESTS*CODE_W-1:0] code_w;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*SPC*TESTS*DIST_W-1:0] dist_w;

  genvar lane;
  genvar pol;
  genvar b;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_mpol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_mlane
        localparam integer IDX = pol * SPC + lane;
        dvk_cpr_metric #(
            .TESTS   (TESTS),
            .SYM_W   (SYM_W),
            .QAM64_EN(QAM64_EN)
        ) u_metric (
            .clk     (clk),
            .mode    (mode),
            .sym_in  (sym_in[IDX*SYM2_W+:SYM2_W]),
            .code_out(code_w[IDX*TESTS*CODE_W+:TESTS*CODE_W]),
            .dist_out(dist_w[IDX*TESTS*DIST_W+:TESTS*DIST_W])
        );
      end
    end

    for (pol = 0; pol < 2; pol = pol + 1) begin : g_cpol
      assign code_grad[pol*GRAD_LANES*TESTS*CODE_W+:GRAD_LANES*TESTS*CODE_W] =
          code_w[pol*SPC*TESTS*CODE_W+:GRAD_LANES*TESTS*CODE_W];
    end
  endgenerate

  // prefix sums and windows per polarization and test phase
  wire [2*TESTS*SPC*SUM_W-1:0] win_main;
  // The decision windows are used only where the decision path has its own
  // search (FAST), otherwise the main windows serve it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*TESTS*GRAD_LANES*SUM_W-1:0] win_fast;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_wpol
      for (b = 0; b < TESTS; b = b + 1) begin : g_wtest
        localparam integer PB = pol * TESTS + b;
        wire [SPC*DIST_W-1:0] dist_row;
        wire [ SPC*SUM_W-1:0] prefix_row;
        for (lane = 0; lane < SPC; lane = lane + 1) begin : g_row
          assign dist_row[lane*DIST_W+:DIST_W] = dist_w[((pol*SPC+lane)*TESTS+b)*DIST_W+:DIST_W];
        end

        dvk_cpr_prefix #(
            .LANES(SPC),
            .IN_W (DIST_W),
            .SUM_W(SUM_W)
        ) u_prefix (
            .clk (clk),
            .din (dist_row),
            .dout(prefix_row)
        );

        dvk_cpr_window #(
            .LANES(SPC),
            .GRAD (GRAD_LANES),
            .AHEAD(AHEAD),
            .DEPTH(DEPTH),
            .FAST (FAST),
            .HALF (HALF),
            .SUM_W(SUM_W)
        ) u_window (
            .clk       (clk),
            .init      (init),
            .valid     (valid),
            .hist_valid(hist_valid_reg),
            .prefix    (prefix_row),
            .win_main  (win_main[PB*SPC*SUM_W+:SPC*SUM_W]),
            .win_fast  (win_fast[PB*GRAD_LANES*SUM_W+:GRAD_LANES*SUM_W])
        );
      end
    end
  endgenerate

  // minimum search
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_npol
      for (lane = 0; lane < SPC; lane = lane + 1) begin : g_nlane
        localparam integer IDX = pol * SPC + lane;
        localparam integer GIDX = pol * GRAD_LANES + lane;
        wire [TESTS*SUM_W-1:0] sums_main;
        for (b = 0; b < TESTS; b = b + 1) begin : g_col
          assign sums_main[b*SUM_W+:SUM_W] = win_main[((pol*TESTS+b)*SPC+lane)*SUM_W+:SUM_W];
        end

        if ((FAST == 0) && (lane < GRAD_LANES)) begin : g_shared
          wire [DEC_PAY_W-1:0] best;

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(DEC_PAY_W)
          ) u_min (
              .clk    (clk),
              .sums   (sums_main),
              .payload(dec_pay[GIDX*TESTS*DEC_PAY_W+:TESTS*DEC_PAY_W]),
              .best   (best)
          );

          assign best_index[IDX*IDX_W+:IDX_W] = best[IDX_W-1:0];
          assign best_dec[GIDX*DEC_PAY_W+:DEC_PAY_W] = best;
        end else begin : g_plain
          wire [TESTS*IDX_W-1:0] pay;
          for (b = 0; b < TESTS; b = b + 1) begin : g_pay
            localparam [IDX_W-1:0] BV = b;
            assign pay[b*IDX_W+:IDX_W] = BV;
          end

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(IDX_W)
          ) u_min (
              .clk    (clk),
              .sums   (sums_main),
              .payload(pay),
              .best   (best_index[IDX*IDX_W+:IDX_W])
          );
        end

        if ((FAST != 0) && (lane < GRAD_LANES)) begin : g_fast
          wire [TESTS*SUM_W-1:0] sums_fast;
          for (b = 0; b < TESTS; b = b + 1) begin : g_col
            assign sums_fast[b*SUM_W+:SUM_W] =
                win_fast[((pol*TESTS+b)*GRAD_LANES+lane)*SUM_W+:SUM_W];
          end

          dvk_cpr_min #(
              .TESTS(TESTS),
              .SUM_W(SUM_W),
              .PAY_W(DEC_PAY_W)
          ) u_min_fast (
              .clk    (clk),
              .sums   (sums_fast),
              .payload(dec_pay[GIDX*TESTS*DEC_PAY_W+:TESTS*DEC_PAY_W]),
              .best   (best_dec[GIDX*DEC_PAY_W+:DEC_PAY_W])
          );
        end
      end
    end
  endgenerate

endmodule
