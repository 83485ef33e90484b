// Overlap-save dispersion compensator. Each valid beat forms an NFFT-point
// frame per polarization from the history and the 2P new samples, which runs
// through the FFT, the active coefficient bank and the IFFT, and the last 2P
// outputs leave as the beat's samples. The bins after the bank go to the TED,
// and an offset tracker on the FFT output steers the bank generator.
module dvk_cdc #(
    parameter integer SPC = 8,
    parameter integer NFFT = 32,
    parameter integer CDC_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    seq_state,
    s_smp_valid,
    s_smp_data,
    s_smp_suspect,
    cfg_cd_mode,
    cfg_cd_span,
    cfg_cd_range,
    s_tone_valid,
    s_tone_metric,
    s_tone_bank,
    m_smp_valid,
    m_smp_data,
    m_smp_suspect,
    m_bin_valid,
    m_bin_data,
    m_bin_bank,
    m_bin_offset,
    cd_est,
    cd_done,
    cd_fail
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [DVK_ST_W-1:0] seq_state;
  input wire s_smp_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_smp_data;
  input wire s_smp_suspect;
  input wire [2-1:0] cfg_cd_mode;
  input wire [DVK_CD_W-1:0] cfg_cd_span;
  input wire [DVK_CD_RANGE_W-1:0] cfg_cd_range;
  input wire s_tone_valid;
  input wire [DVK_TONE_W-1:0] s_tone_metric;
  input wire s_tone_bank;
  output wire m_smp_valid;
  output wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] m_smp_data;
  output wire m_smp_suspect;
  output wire m_bin_valid;
  output wire [2 * NFFT * 2 * DVK_BIN_W-1:0] m_bin_data;
  output wire m_bin_bank;
  output wire [DVK_OFS_W-1:0] m_bin_offset;
  output wire [DVK_CD_W-1:0] cd_est;
  output wire cd_done;
  output wire cd_fail;

  localparam integer LANES = 2 * SPC;
  localparam integer SMP_WORD_W = 2 * DVK_SMP_W;
  localparam integer BIN_WORD_W = 2 * DVK_BIN_W;
  localparam integer LOG_N = $clog2(NFFT);
  localparam integer HIST_LEN = NFFT - LANES;
  localparam integer HIST_BEATS = NFFT / LANES - 1;
  localparam integer DELAY = HIST_LEN / 2;
  localparam integer DATA_W = 15;
  localparam integer WORD_W = 2 * DATA_W;
  localparam integer IN_SHIFT = 3;
  localparam integer OUT_SHIFT = IN_SHIFT + (LOG_N % 2);
  localparam integer BIN_SHIFT = 3;
  localparam integer FFT_LAT = 4 * LOG_N;
  localparam integer BIN_LAT = FFT_LAT + 4;
  localparam integer SMP_LAT = 2 * FFT_LAT + 5;
  localparam integer GEN_LANES = 4;
  localparam integer COEF_W = 32;
  localparam integer COEF_FRAC = COEF_W / 2 - 2;
  localparam integer PROD_W = DATA_W + COEF_W / 2;
  localparam integer CNT_W = $clog2(HIST_BEATS + 1);
  localparam integer SPAN_LIMIT = 1023;

  // registered reset
  reg reset_n_reg;

  always @(posedge clk) begin
    reset_n_reg <= rst_n;
  end

  // history fill and suspect window
  reg [CNT_W-1:0] hist_count_reg;
  reg [HIST_BEATS-1:0] suspect_hist_reg;
  wire hist_full = (hist_count_reg == HIST_BEATS[CNT_W-1:0]);
  wire bank_ready;
  // the oldest bit leaves the window
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIST_BEATS:0] suspect_shift = {suspect_hist_reg, s_smp_suspect};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!reset_n_reg || acq_restart) begin
      hist_count_reg   <= {CNT_W{1'b0}};
      suspect_hist_reg <= {HIST_BEATS{1'b0}};
    end else if (s_smp_valid) begin
      if (!hist_full) begin
        hist_count_reg <= hist_count_reg + 1'b1;
      end
      suspect_hist_reg <= suspect_shift[HIST_BEATS-1:0];
    end
  end

  reg frame_valid_reg;
  reg frame_suspect_reg;

  always @(posedge clk) begin
    if (!reset_n_reg) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= s_smp_valid && !acq_restart && hist_full && bank_ready;
    end
  end

  always @(posedge clk) begin
    frame_suspect_reg <= s_smp_suspect || (|suspect_hist_reg);
  end

  // frames of both polarizations
  wire [2*NFFT*WORD_W-1:0] fft_in;
  wire [2*LANES*SMP_WORD_W-1:0] smp_out;
  wire [2*NFFT*WORD_W-1:0] fft_out;

  genvar p;
  genvar k;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      reg  [HIST_LEN*SMP_WORD_W-1:0] hist_reg;
      reg  [    NFFT*SMP_WORD_W-1:0] frame_reg;
      wire [    NFFT*SMP_WORD_W-1:0] frame_next;

      assign frame_next = {s_smp_data[p*LANES*SMP_WORD_W+:LANES*SMP_WORD_W], hist_reg};

      always @(posedge clk) begin
        frame_reg <= frame_next;
        if (s_smp_valid) begin
          hist_reg <= frame_next[NFFT*SMP_WORD_W-1:LANES*SMP_WORD_W];
        end
      end

      // without the compensator, the samples at the centring delay
      if (CDC_EN == 0) begin : g_centre
        dvk_delay #(
            .WIDTH(LANES * SMP_WORD_W),
            .DEPTH(SMP_LAT - 1)
        ) u_smp_delay (
            .clk (clk),
            .din (frame_reg[DELAY*SMP_WORD_W+:LANES*SMP_WORD_W]),
            .dout(smp_out[p*LANES*SMP_WORD_W+:LANES*SMP_WORD_W])
        );
      end

      for (k = 0; k < NFFT; k = k + 1) begin : g_word
        wire [DVK_SMP_W-1:0] smp_re = frame_reg[k*SMP_WORD_W+:DVK_SMP_W];
        wire [DVK_SMP_W-1:0] smp_im = frame_reg[k*SMP_WORD_W+DVK_SMP_W+:DVK_SMP_W];
        localparam integer EXT_W = DATA_W - DVK_SMP_W - IN_SHIFT;

        assign fft_in[(p*NFFT+k)*WORD_W+:WORD_W] = {
          {EXT_W{smp_im[DVK_SMP_W-1]}},
          smp_im,
          {IN_SHIFT{1'b0}},
          {EXT_W{smp_re[DVK_SMP_W-1]}},
          smp_re,
          {IN_SHIFT{1'b0}}
        };
      end

      dvk_cdc_fft #(
          .NFFT   (NFFT),
          .INVERSE(0),
          .DATA_W (DATA_W)
      ) u_fft (
          .clk   (clk),
          .s_data(fft_in[p*NFFT*WORD_W+:NFFT*WORD_W]),
          .m_data(fft_out[p*NFFT*WORD_W+:NFFT*WORD_W])
      );
    end
  endgenerate

  // valid and suspect alongside the data
  reg  [SMP_LAT-1:1] valid_pipe_reg;
  reg  [SMP_LAT-1:1] suspect_pipe_reg;
  wire [SMP_LAT-1:0] valid_pipe = {valid_pipe_reg, frame_valid_reg};
  wire [SMP_LAT-1:0] suspect_pipe = {suspect_pipe_reg, frame_suspect_reg};

  always @(posedge clk) begin
    if (!reset_n_reg) begin
      valid_pipe_reg <= {(SMP_LAT - 1) {1'b0}};
    end else begin
      valid_pipe_reg <= valid_pipe[SMP_LAT-2:0];
    end
  end

  always @(posedge clk) begin
    suspect_pipe_reg <= suspect_pipe[SMP_LAT-2:0];
  end

  // offset tracker
  wire [DVK_OFS_W-1:0] offset;
  wire tracker_run = (seq_state != DVK_ST_IDLE);

  dvk_cdc_ofs #(
      .NFFT  (NFFT),
      .DATA_W(DATA_W)
  ) u_ofs (
      .clk    (clk),
      .rst_n  (reset_n_reg),
      .restart(acq_restart),
      .run    (tracker_run),
      .s_valid(valid_pipe[FFT_LAT]),
      .s_data (fft_out),
      .offset (offset)
  );

  // bank multiply, IFFT and output, or the delay path without them
  wire [2*NFFT*BIN_WORD_W-1:0] bin_out;
  wire                         bin_bank;

  generate
    if (CDC_EN != 0) begin : g_comp
      // span request
      reg [DVK_CD_W-1:0] span_req_reg;

      always @(posedge clk) begin
        if (!reset_n_reg) begin
          span_req_reg <= {DVK_CD_W{1'b0}};
        end else if (cfg_cd_mode != DVK_CD_HELD) begin
          span_req_reg <= cfg_cd_span;
        end
      end

      // scan or register request, as the generator clamps it
      wire scan_own;
      wire [DVK_CD_W-1:0] scan_span;
      wire scan_done;
      wire scan_fail;
      wire build_start;
      wire [DVK_CD_W-1:0] span_use = scan_own ? scan_span : span_req_reg;
      wire signed [DVK_CD_W-1:0] span_req = span_use;
      wire signed [DVK_CD_W-1:0] span_limit = SPAN_LIMIT[DVK_CD_W-1:0];
      wire [DVK_CD_W-1:0] span_req_clamp = (span_req > span_limit) ? span_limit :
          ((span_req < -span_limit) ? -span_limit : span_req);

      // generator and banks
      wire gen_valid;
      wire gen_first;
      wire [GEN_LANES*COEF_W-1:0] gen_data;
      wire [DVK_CD_W-1:0] gen_span;
      wire [NFFT*COEF_W-1:0] coef;
      wire coef_bank;
      wire bank_valid;
      wire [DVK_CD_W-1:0] active_span;

      dvk_cdc_coef #(
          .NFFT(NFFT),
          .DELAY(DELAY),
          .LANES(GEN_LANES),
          .SPAN_W(DVK_CD_W),
          .SPAN_LIMIT(SPAN_LIMIT)
      ) u_coef (
          .clk        (clk),
          .rst_n      (reset_n_reg),
          .restart    (acq_restart),
          .req_span   (span_use),
          .offset     (offset),
          .wr_valid   (gen_valid),
          .wr_first   (gen_first),
          .wr_data    (gen_data),
          .wr_span    (gen_span),
          .build_start(build_start)
      );

      dvk_cdc_bank #(
          .NFFT  (NFFT),
          .LANES (GEN_LANES),
          .COEF_W(COEF_W),
          .SPAN_W(DVK_CD_W)
      ) u_bank (
          .clk        (clk),
          .rst_n      (reset_n_reg),
          .wr_valid   (gen_valid),
          .wr_first   (gen_first),
          .wr_data    (gen_data),
          .wr_span    (gen_span),
          .m_coef     (coef),
          .m_bank     (coef_bank),
          .bank_valid (bank_valid),
          .active_span(active_span)
      );

      assign bank_ready = bank_valid;
      assign cd_est = active_span;
      assign cd_done = bank_valid && (active_span == span_req_clamp) &&
          ((cfg_cd_mode != DVK_CD_SCAN) || scan_done);
      assign cd_fail = scan_fail;

      // blind scan
      dvk_cdc_scan #(
          .SPC (SPC),
          .NFFT(NFFT)
      ) u_scan (
          .clk          (clk),
          .rst_n        (reset_n_reg),
          .restart      (acq_restart),
          .seq_state    (seq_state),
          .cfg_cd_mode  (cfg_cd_mode),
          .cfg_cd_span  (cfg_cd_span),
          .cfg_cd_range (cfg_cd_range),
          .build_start  (build_start),
          .active_bank  (coef_bank),
          .s_bin_valid  (m_bin_valid),
          .s_bin_bank   (bin_bank),
          .s_tone_valid (s_tone_valid),
          .s_tone_metric(s_tone_metric),
          .s_tone_bank  (s_tone_bank),
          .scan_own     (scan_own),
          .scan_span    (scan_span),
          .scan_done    (scan_done),
          .scan_fail    (scan_fail)
      );

      // bank id alongside the bank multiply
      reg [2:0] bank_pipe_reg;

      always @(posedge clk) begin
        bank_pipe_reg <= {bank_pipe_reg[1:0], coef_bank};
      end

      assign bin_bank = bank_pipe_reg[2];

      wire [2*NFFT*WORD_W-1:0] ifft_in;
      // overlap-save discards the first N-2P outputs of the IFFT
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*NFFT*WORD_W-1:0] ifft_out;
      /* verilator lint_on UNUSEDSIGNAL */

      for (p = 0; p < 2; p = p + 1) begin : g_pol_comp
        for (k = 0; k < NFFT; k = k + 1) begin : g_bin
          wire [2*PROD_W-1:0] prod;
          wire [DATA_W-1:0] data_re;
          wire [DATA_W-1:0] data_im;
          wire [DVK_BIN_W-1:0] bin_re;
          wire [DVK_BIN_W-1:0] bin_im;

          dvk_cdc_cmul #(
              .A_W  (DATA_W),
              .B_W  (COEF_W / 2),
              .OUT_W(PROD_W)
          ) u_cmul (
              .clk   (clk),
              .s_a   (fft_out[(p*NFFT+k)*WORD_W+:WORD_W]),
              .s_b   (coef[k*COEF_W+:COEF_W]),
              .m_prod(prod)
          );

          // round to the IFFT word and to the bin word
          dvk_rnd_sat #(
              .IN_W (PROD_W),
              .SHIFT(COEF_FRAC),
              .OUT_W(DATA_W)
          ) u_rnd_data_re (
              .din (prod[PROD_W-1:0]),
              .dout(data_re)
          );

          dvk_rnd_sat #(
              .IN_W (PROD_W),
              .SHIFT(COEF_FRAC),
              .OUT_W(DATA_W)
          ) u_rnd_data_im (
              .din (prod[2*PROD_W-1:PROD_W]),
              .dout(data_im)
          );

          dvk_rnd_sat #(
              .IN_W (PROD_W),
              .SHIFT(COEF_FRAC + BIN_SHIFT),
              .OUT_W(DVK_BIN_W)
          ) u_rnd_bin_re (
              .din (prod[PROD_W-1:0]),
              .dout(bin_re)
          );

          dvk_rnd_sat #(
              .IN_W (PROD_W),
              .SHIFT(COEF_FRAC + BIN_SHIFT),
              .OUT_W(DVK_BIN_W)
          ) u_rnd_bin_im (
              .din (prod[2*PROD_W-1:PROD_W]),
              .dout(bin_im)
          );

          reg [WORD_W-1:0] data_reg;
          reg [BIN_WORD_W-1:0] bin_reg;

          always @(posedge clk) begin
            data_reg <= {data_im, data_re};
            bin_reg  <= {bin_im, bin_re};
          end

          assign ifft_in[(p*NFFT+k)*WORD_W+:WORD_W] = data_reg;
          assign bin_out[(p*NFFT+k)*BIN_WORD_W+:BIN_WORD_W] = bin_reg;
        end

        dvk_cdc_fft #(
            .NFFT   (NFFT),
            .INVERSE(1),
            .DATA_W (DATA_W)
        ) u_ifft (
            .clk   (clk),
            .s_data(ifft_in[p*NFFT*WORD_W+:NFFT*WORD_W]),
            .m_data(ifft_out[p*NFFT*WORD_W+:NFFT*WORD_W])
        );

        // keep the last 2P outputs
        for (k = 0; k < 2 * LANES; k = k + 1) begin : g_out
          localparam integer SRC = p * NFFT + HIST_LEN + (k >> 1);
          wire [DVK_SMP_W-1:0] out_part;

          dvk_rnd_sat #(
              .IN_W (DATA_W),
              .SHIFT(OUT_SHIFT),
              .OUT_W(DVK_SMP_W)
          ) u_rnd (
              .din (ifft_out[SRC*WORD_W+(k%2)*DATA_W+:DATA_W]),
              .dout(out_part)
          );

          reg [DVK_SMP_W-1:0] out_reg;

          always @(posedge clk) begin
            out_reg <= out_part;
          end

          assign smp_out[(p*2*LANES+k)*DVK_SMP_W+:DVK_SMP_W] = out_reg;
        end
      end

    end else begin : g_bypass
      assign bank_ready = 1'b1;
      assign bin_bank = 1'b0;
      assign cd_est = {DVK_CD_W{1'b0}};
      assign cd_done = 1'b0;
      assign cd_fail = 1'b0;

      // bins without a bank
      wire [2*NFFT*WORD_W-1:0] fft_late;

      dvk_delay #(
          .WIDTH(2 * NFFT * WORD_W),
          .DEPTH(2)
      ) u_bin_delay (
          .clk (clk),
          .din (fft_out),
          .dout(fft_late)
      );

      for (k = 0; k < 4 * NFFT; k = k + 1) begin : g_bin
        wire [DVK_BIN_W-1:0] bin_part;

        dvk_rnd_sat #(
            .IN_W (DATA_W),
            .SHIFT(BIN_SHIFT),
            .OUT_W(DVK_BIN_W)
        ) u_rnd (
            .din (fft_late[k*DATA_W+:DATA_W]),
            .dout(bin_part)
        );

        reg [DVK_BIN_W-1:0] bin_reg;

        always @(posedge clk) begin
          bin_reg <= bin_part;
        end

        assign bin_out[k*DVK_BIN_W+:DVK_BIN_W] = bin_reg;
      end

      // Without the compensator there is no dispersion setting or scan.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_cfg = s_tone_valid ^ s_tone_bank ^ (|s_tone_metric) ^ (|cfg_cd_mode) ^
          (|cfg_cd_span) ^ (|cfg_cd_range);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // outputs
  assign m_smp_valid = valid_pipe[SMP_LAT-1];
  assign m_smp_data = smp_out;
  assign m_smp_suspect = suspect_pipe[SMP_LAT-1];
  assign m_bin_valid = valid_pipe[BIN_LAT-1];
  assign m_bin_data = bin_out;
  assign m_bin_bank = bin_bank;
  assign m_bin_offset = offset;

endmodule
