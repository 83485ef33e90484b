// The MEQ filters 2P samples per polarization into P symbols per
// polarization with the butterfly taps from the MUP. A window register,
// offset-shifted over the beat and the last 23 samples, feeds one lane
// module per output symbol. Beat number, suspect bit and the gradient-lane
// window ride a delay line that matches the lanes.
module dvk_meq #(
    parameter integer SPC = 8
) (
    clk,
    rst_n,
    acq_restart,
    s_pair_valid,
    s_pair_data,
    s_pair_suspect,
    s_tap_valid,
    s_tap_data,
    s_tap_offset,
    m_sym_valid,
    m_sym_data,
    m_sym_beat,
    m_sym_suspect,
    m_win_valid,
    m_win_data,
    m_win_beat,
    m_win_offset
);

  `include "dvk_defs.vh"

  localparam integer GRAD_LANES = (SPC < DVK_GRAD_MAX) ? SPC : DVK_GRAD_MAX;

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire s_pair_valid;
  input wire [2 * 2 * SPC * 2 * DVK_SMP_W-1:0] s_pair_data;
  input wire s_pair_suspect;
  input wire s_tap_valid;
  input wire [4 * DVK_NTAP * 2 * DVK_TAP_W-1:0] s_tap_data;
  input wire [3-1:0] s_tap_offset;
  output wire m_sym_valid;
  output wire [2 * SPC * 2 * DVK_SYM_W-1:0] m_sym_data;
  output wire [DVK_BEAT_W-1:0] m_sym_beat;
  output wire m_sym_suspect;
  output wire m_win_valid;
  output wire [2 * (2 * GRAD_LANES + DVK_NTAP - 1) * 2 * DVK_SMP_W-1:0] m_win_data;
  output wire [DVK_BEAT_W-1:0] m_win_beat;
  output wire [3-1:0] m_win_offset;

  localparam integer CPX_W = 2 * DVK_SMP_W;
  localparam integer HIST = 23;
  localparam integer BEAT_SMP = 2 * SPC;
  localparam integer CAT_N = BEAT_SMP + HIST;
  localparam integer GWIN_N = 2 * GRAD_LANES + DVK_NTAP - 1;
  localparam integer LANE_N = BEAT_SMP + DVK_NTAP - 2;
  localparam integer WIN_N = (LANE_N > GWIN_N) ? LANE_N : GWIN_N;
  localparam integer HIST_BEATS = (HIST + BEAT_SMP - 1) / BEAT_SMP;
  localparam integer HCNT_W = 2;
  localparam integer COUNT_W = DVK_BEAT_W - $clog2(SPC);
  localparam integer NEGQ_W = DVK_TAP_W + 1;
  localparam integer ROW_W = DVK_NTAP * 2 * DVK_TAP_W;
  localparam integer NROW_W = DVK_NTAP * NEGQ_W;
  localparam integer PIPE = 6;
  localparam integer OFS_W = 3;
  localparam signed [OFS_W-1:0] OFS_MIN = -3'sd2;
  localparam signed [OFS_W-1:0] OFS_MAX = 3'sd2;
  // element 0 of the window is sample 2*offset - 19 of the beat
  localparam integer WIN_BASE = HIST - 19;

  // reset copy
  reg rst_n_reg;
  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  wire clear = !rst_n_reg || acq_restart;

  // tap set
  reg [4*ROW_W-1:0] tap_reg;
  reg [4*NROW_W-1:0] negq_reg;
  reg signed [OFS_W-1:0] offset_reg;

  wire signed [OFS_W-1:0] offset_in = $signed(s_tap_offset);
  wire signed [OFS_W-1:0] offset_clamped =
      (offset_in < OFS_MIN) ? OFS_MIN : ((offset_in > OFS_MAX) ? OFS_MAX : offset_in);
  wire signed [OFS_W-1:0] offset_now = s_tap_valid ? offset_clamped : offset_reg;

  reg [4*NROW_W-1:0] negq_next;
  integer t;
  always @(*) begin
    for (t = 0; t < 4 * DVK_NTAP; t = t + 1) begin
      negq_next[t*NEGQ_W+:NEGQ_W] = -{s_tap_data[(2*t+2)*DVK_TAP_W-1], s_tap_data[(2*t+1)*DVK_TAP_W+:DVK_TAP_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      tap_reg <= {(4 * ROW_W) {1'b0}};
      negq_reg <= {(4 * NROW_W) {1'b0}};
      offset_reg <= {OFS_W{1'b0}};
    end else if (s_tap_valid) begin
      tap_reg <= s_tap_data;
      negq_reg <= negq_next;
      offset_reg <= offset_clamped;
    end
  end

  // history-valid count and beat acceptance
  reg [HCNT_W-1:0] hist_cnt_reg;
  wire hist_full = (hist_cnt_reg == HIST_BEATS[HCNT_W-1:0]);
  wire accept = s_pair_valid && hist_full && !clear;

  always @(posedge clk) begin
    if (clear) begin
      hist_cnt_reg <= {HCNT_W{1'b0}};
    end else if (s_pair_valid && !hist_full) begin
      hist_cnt_reg <= hist_cnt_reg + 1'b1;
    end
  end

  // suspect over the window
  reg [HIST_BEATS-1:0] sus_hist_reg;
  wire [HIST_BEATS-1:0] sus_shifted;
  wire sus_now = s_pair_suspect || (|sus_hist_reg);

  generate
    if (HIST_BEATS == 1) begin : g_sus_one
      assign sus_shifted = s_pair_suspect;
    end else begin : g_sus_many
      assign sus_shifted = {sus_hist_reg[HIST_BEATS-2:0], s_pair_suspect};
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      sus_hist_reg <= {HIST_BEATS{1'b0}};
    end else if (s_pair_valid) begin
      sus_hist_reg <= sus_shifted;
    end
  end

  // beat counter
  reg [COUNT_W-1:0] beat_reg;
  always @(posedge clk) begin
    if (clear) begin
      beat_reg <= {COUNT_W{1'b0}};
    end else if (accept) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  // sample history and offset-shifted window
  reg [ 2*HIST*CPX_W-1:0] hist_reg;
  reg [2*WIN_N*CPX_W-1:0] win_reg;

  genvar p;
  genvar e;
  genvar n;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      wire [CAT_N*CPX_W-1:0] cat = {
        s_pair_data[p*BEAT_SMP*CPX_W+:BEAT_SMP*CPX_W], hist_reg[p*HIST*CPX_W+:HIST*CPX_W]
      };

      always @(posedge clk) begin
        if (s_pair_valid) begin
          hist_reg[p*HIST*CPX_W+:HIST*CPX_W] <= cat[BEAT_SMP*CPX_W+:HIST*CPX_W];
        end
      end

      for (e = 0; e < WIN_N; e = e + 1) begin : g_elem
        reg [CPX_W-1:0] pick;
        always @(*) begin
          case (offset_now)
            -3'sd2:  pick = cat[(WIN_BASE+e-4)*CPX_W+:CPX_W];
            -3'sd1:  pick = cat[(WIN_BASE+e-2)*CPX_W+:CPX_W];
            3'sd1:   pick = cat[(WIN_BASE+e+2)*CPX_W+:CPX_W];
            3'sd2:   pick = cat[(WIN_BASE+e+4)*CPX_W+:CPX_W];
            default: pick = cat[(WIN_BASE+e)*CPX_W+:CPX_W];
          endcase
        end

        always @(posedge clk) begin
          if (s_pair_valid) begin
            win_reg[(p*WIN_N+e)*CPX_W+:CPX_W] <= pick;
          end
        end
      end
    end
  endgenerate

  // output lanes
  wire [2*SPC*2*DVK_SYM_W-1:0] lane_out;

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_out
      for (n = 0; n < SPC; n = n + 1) begin : g_lane
        dvk_meq_lane #(
            .SMP_W(DVK_SMP_W),
            .TAP_W(DVK_TAP_W),
            .NTAP (DVK_NTAP),
            .SUM_W(28),
            .SHIFT(9),
            .OUT_W(DVK_SYM_W)
        ) u_lane (
            .clk   (clk),
            .win_x (win_reg[(0*WIN_N+2*n)*CPX_W+:DVK_NTAP*CPX_W]),
            .win_y (win_reg[(1*WIN_N+2*n)*CPX_W+:DVK_NTAP*CPX_W]),
            .tap_x (tap_reg[(2*p)*ROW_W+:ROW_W]),
            .tap_y (tap_reg[(2*p+1)*ROW_W+:ROW_W]),
            .negq_x(negq_reg[(2*p)*NROW_W+:NROW_W]),
            .negq_y(negq_reg[(2*p+1)*NROW_W+:NROW_W]),
            .dout  (lane_out[(p*SPC+n)*2*DVK_SYM_W+:2*DVK_SYM_W])
        );
      end
    end
  endgenerate

  // side delay line: valid, beat, suspect, offset, gradient window
  reg [PIPE:0] valid_reg;
  reg [COUNT_W-1:0] beat_pipe_reg[0:PIPE];
  reg [OFS_W-1:0] ofs_pipe_reg[0:PIPE];
  reg [PIPE:0] sus_pipe_reg;
  reg [2*GWIN_N*CPX_W-1:0] gwin_pipe_reg[1:PIPE];

  wire [2*GWIN_N*CPX_W-1:0] gwin_now = {
    win_reg[WIN_N*CPX_W+:GWIN_N*CPX_W], win_reg[0+:GWIN_N*CPX_W]
  };

  integer s;
  always @(posedge clk) begin
    if (clear) begin
      valid_reg <= {(PIPE + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[PIPE-1:0], accept};
    end
  end

  always @(posedge clk) begin
    beat_pipe_reg[0] <= beat_reg;
    sus_pipe_reg[0]  <= sus_now;
    ofs_pipe_reg[0]  <= offset_now;
    gwin_pipe_reg[1] <= gwin_now;
    beat_pipe_reg[1] <= beat_pipe_reg[0];
    sus_pipe_reg[1]  <= sus_pipe_reg[0];
    ofs_pipe_reg[1]  <= ofs_pipe_reg[0];
    for (s = 2; s <= PIPE; s = s + 1) begin
      beat_pipe_reg[s] <= beat_pipe_reg[s-1];
      sus_pipe_reg[s]  <= sus_pipe_reg[s-1];
      ofs_pipe_reg[s]  <= ofs_pipe_reg[s-1];
      gwin_pipe_reg[s] <= gwin_pipe_reg[s-1];
    end
  end

  assign m_sym_valid = valid_reg[PIPE];
  assign m_sym_data = lane_out;
  assign m_sym_beat = {{(DVK_BEAT_W - COUNT_W) {1'b0}}, beat_pipe_reg[PIPE]};
  assign m_sym_suspect = sus_pipe_reg[PIPE];
  assign m_win_valid = valid_reg[PIPE];
  assign m_win_data = gwin_pipe_reg[PIPE];
  assign m_win_beat = {{(DVK_BEAT_W - COUNT_W) {1'b0}}, beat_pipe_reg[PIPE]};
  assign m_win_offset = ofs_pipe_reg[PIPE];

endmodule
