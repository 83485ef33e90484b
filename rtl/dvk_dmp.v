module dvk_dmp #(
    parameter integer SPC = 8,
    parameter integer QAM64_EN = 1
) (
    clk,
    rst_n,
    acq_restart,
    cfg_mod,
    force_erase,
    frm_sync,
    s_frm_valid,
    s_frm_data,
    s_frm_erase,
    s_frm_known,
    s_frm_ref,
    s_frm_start,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    mon_valid,
    sig_pow,
    noise_var,
    mon_sig_pow,
    mon_noise_var
);

  `include "dvk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_restart;
  input wire [2-1:0] cfg_mod;
  input wire force_erase;
  input wire frm_sync;
  input wire s_frm_valid;
  input wire [2 * SPC * 2 * DVK_SYM_W-1:0] s_frm_data;
  input wire [2 * SPC-1:0] s_frm_erase;
  input wire [2 * SPC-1:0] s_frm_known;
  input wire [2 * 2 * SPC-1:0] s_frm_ref;
  input wire s_frm_start;
  output wire m_axis_tvalid;
  output wire [SPC * 2 * DVK_LLR_SLOTS * DVK_LLR_W-1:0] m_axis_tdata;
  output wire [2 * SPC + 1-1:0] m_axis_tuser;
  output wire mon_valid;
  output wire [2 * DVK_POW_W-1:0] sig_pow;
  output wire [2 * DVK_POW_W-1:0] noise_var;
  output wire [2 * DVK_POW_W-1:0] mon_sig_pow;
  output wire [2 * DVK_POW_W-1:0] mon_noise_var;

  localparam integer NSYM = 2 * SPC;
  localparam integer CPLX_W = 2 * DVK_SYM_W;
  localparam integer SYM_LLR_W = DVK_LLR_SLOTS * DVK_LLR_W;
  localparam integer DIM_LLR_W = 3 * DVK_LLR_W;
  localparam integer SCALE_W = 16;
  localparam integer GRID_W = 8;
  localparam integer ACC_W = 32;
  localparam integer CNT_W = 16;
  localparam integer COMP_W = 8;
  localparam integer REACH_W = COMP_W + 1;
  localparam integer LLR_CAP = 7;
  localparam integer FIDX_W = 6;
  localparam [FIDX_W-1:0] FIDX_APPLY = 6'd32;
  localparam [FIDX_W-1:0] FIDX_MAX = 6'd63;
  localparam [DVK_POW_W-1:0] VAR_INIT = 16'd1024;
  localparam integer CTL_STAGES = 7;
  localparam integer APPLY_STAGE = 3;

  // local reset
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  wire clear = ~rst_n_reg | acq_restart;

  // modulation flags
  reg mod_16_reg;
  reg mod_64_reg;
  reg [GRID_W-1:0] grid_reg;
  reg [GRID_W-1:0] grid_next;
  reg [GRID_W-1:0] corner_reg;

  always @(*) begin
    if (~rst_n_reg) begin
      grid_next = DVK_GRID_QPSK[GRID_W-1:0];
    end else if ((QAM64_EN != 0) && (cfg_mod == DVK_MOD_64QAM)) begin
      grid_next = DVK_GRID_64QAM[GRID_W-1:0];
    end else if ((cfg_mod == DVK_MOD_16QAM) || (cfg_mod == DVK_MOD_64QAM)) begin
      grid_next = DVK_GRID_16QAM[GRID_W-1:0];
    end else begin
      grid_next = DVK_GRID_QPSK[GRID_W-1:0];
    end
  end

  always @(posedge clk) begin
    grid_reg <= grid_next;
  end

  always @(posedge clk) begin
    if (~rst_n_reg) begin
      mod_16_reg <= 1'b0;
      mod_64_reg <= 1'b0;
      corner_reg <= DVK_CORNER_QPSK[GRID_W-1:0];
    end else begin
      mod_64_reg <= (QAM64_EN != 0) && (cfg_mod == DVK_MOD_64QAM);
      mod_16_reg <= (cfg_mod == DVK_MOD_16QAM) || ((QAM64_EN == 0) && (cfg_mod == DVK_MOD_64QAM));
      if ((QAM64_EN != 0) && (cfg_mod == DVK_MOD_64QAM)) begin
        corner_reg <= DVK_CORNER_64QAM[GRID_W-1:0];
      end else if ((cfg_mod == DVK_MOD_16QAM) || (cfg_mod == DVK_MOD_64QAM)) begin
        corner_reg <= DVK_CORNER_16QAM[GRID_W-1:0];
      end else begin
        corner_reg <= DVK_CORNER_QPSK[GRID_W-1:0];
      end
    end
  end

  // input register
  reg in_valid_reg;
  reg in_start_reg;
  reg [NSYM*CPLX_W-1:0] in_data_reg;
  reg [NSYM-1:0] in_erase_reg;
  reg [NSYM-1:0] in_count_reg;
  reg [NSYM-1:0] in_known_reg;
  reg [2*NSYM-1:0] in_ref_reg;
  reg in_sync_reg;
  reg [FIDX_W-1:0] fidx_reg;

  always @(posedge clk) begin
    if (~rst_n_reg) begin
      in_valid_reg <= 1'b0;
      in_sync_reg  <= 1'b0;
    end else begin
      in_valid_reg <= s_frm_valid;
      in_sync_reg  <= frm_sync;
    end
    in_start_reg <= s_frm_start;
    in_data_reg  <= s_frm_data;
    in_erase_reg <= s_frm_erase | {NSYM{force_erase}};
    in_count_reg <= s_frm_known & ~s_frm_erase & {NSYM{s_frm_valid}};
    in_known_reg <= s_frm_known & {NSYM{s_frm_valid}};
    in_ref_reg   <= s_frm_ref;
  end

  // beat index since frame start
  always @(posedge clk) begin
    if (clear) begin
      fidx_reg <= FIDX_MAX;
    end else if (s_frm_valid) begin
      if (s_frm_start) begin
        fidx_reg <= {FIDX_W{1'b0}};
      end else if (fidx_reg != FIDX_MAX) begin
        fidx_reg <= fidx_reg + 1'b1;
      end
    end
  end

  // Sums that held a counted symbol in a clock out of sync are mixed, and a
  // scale taken from them is not measured on the current sync.
  reg [1:0] has_reg;
  reg [1:0] mixed_reg;
  wire in_first = in_valid_reg & in_start_reg;
  wire [1:0] in_counted = {|in_count_reg[SPC+:SPC], |in_count_reg[0+:SPC]};
  wire [1:0] has_next = (in_first ? 2'b00 : has_reg) | in_counted;

  always @(posedge clk) begin
    if (clear) begin
      has_reg   <= 2'b00;
      mixed_reg <= 2'b00;
    end else begin
      has_reg   <= has_next;
      mixed_reg <= (in_first ? 2'b00 : mixed_reg) | (has_next & {2{~in_sync_reg}});
    end
  end

  // control flags alongside the LLR pipeline
  reg [CTL_STAGES-1:1] valid_pipe_reg;
  reg [CTL_STAGES-1:1] start_pipe_reg;
  reg [CTL_STAGES-1:1] mon_pipe_reg;
  reg [NSYM-1:0] erase_pipe_reg[1:CTL_STAGES-1];
  reg [APPLY_STAGE:1] sync_pipe_reg;
  reg [1:0] clean_pipe_reg[1:APPLY_STAGE];
  reg [1:0] measured_reg;

  wire in_apply = in_valid_reg & (fidx_reg == FIDX_APPLY);

  always @(posedge clk) begin : control_pipe
    integer s;
    if (~rst_n_reg) begin
      valid_pipe_reg <= {(CTL_STAGES - 1) {1'b0}};
      mon_pipe_reg   <= {(CTL_STAGES - 1) {1'b0}};
      sync_pipe_reg  <= {APPLY_STAGE{1'b0}};
      for (s = 1; s <= APPLY_STAGE; s = s + 1) begin
        clean_pipe_reg[s] <= 2'b00;
      end
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[CTL_STAGES-2:1], in_valid_reg};
      mon_pipe_reg <= {mon_pipe_reg[CTL_STAGES-2:1], in_apply};
      sync_pipe_reg <= {sync_pipe_reg[APPLY_STAGE-1:1], in_sync_reg};
      clean_pipe_reg[1] <= ~mixed_reg;
      for (s = 2; s <= APPLY_STAGE; s = s + 1) begin
        clean_pipe_reg[s] <= clean_pipe_reg[s-1];
      end
    end
    start_pipe_reg <= {start_pipe_reg[CTL_STAGES-2:1], in_start_reg};
    erase_pipe_reg[1] <= in_erase_reg | {NSYM{acq_restart}};
    for (s = 2; s < CTL_STAGES; s = s + 1) begin
      if (s == APPLY_STAGE + 2) begin
        erase_pipe_reg[s] <= erase_pipe_reg[s-1] | {{SPC{~measured_reg[1]}}, {SPC{~measured_reg[0]}}} |
            {NSYM{acq_restart}};
      end else begin
        erase_pipe_reg[s] <= erase_pipe_reg[s-1] | {NSYM{acq_restart}};
      end
    end
  end

  // LLR scale and SNR monitor per polarization
  wire [1:0] take;
  wire [SCALE_W-1:0] scale[0:1];
  wire [SCALE_W-1:0] next_scale[0:1];
  wire [1:0] scale_init;
  reg [SCALE_W-1:0] scale_use_reg[0:1];
  wire [REACH_W-1:0] reach[0:1];
  wire [REACH_W-1:0] next_reach[0:1];
  reg [REACH_W-1:0] reach_use_reg[0:1];
  wire [REACH_W-1:0] open_reach[0:1];

  // the apply beat sits in the stage ahead of the scale multiply
  wire apply = valid_pipe_reg[APPLY_STAGE] & mon_pipe_reg[APPLY_STAGE];
  wire out_mon_next = valid_pipe_reg[CTL_STAGES-1] & mon_pipe_reg[CTL_STAGES-1];
  wire [2*DVK_POW_W-1:0] llr_noise_var;
  wire [2*DVK_POW_W-1:0] llr_sig_pow;

  // A symbol is erased while its polarization has no scale measured since the
  // last clock out of sync. The flags change with the apply beat's take and
  // are read with the scale, one clock after the apply stage.
  reg [1:0] fresh_reg;
  wire first_apply = valid_pipe_reg[APPLY_STAGE] & start_pipe_reg[APPLY_STAGE];
  wire [1:0] fresh_now = first_apply ? clean_pipe_reg[APPLY_STAGE] : fresh_reg;

  always @(posedge clk) begin
    if (clear | ~sync_pipe_reg[APPLY_STAGE]) begin
      fresh_reg    <= 2'b00;
      measured_reg <= 2'b00;
    end else begin
      fresh_reg    <= fresh_now;
      measured_reg <= measured_reg | (take & fresh_now);
    end
  end

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      dvk_dmp_estimate #(
          .SPC      (SPC),
          .SYM_W    (DVK_SYM_W),
          .GRID_W   (GRID_W),
          .ACC_W    (ACC_W),
          .CNT_W    (CNT_W),
          .POW_W    (DVK_POW_W),
          .SCALE_W  (SCALE_W),
          .COMP_W   (COMP_W),
          .MIN_COUNT(64),
          .VAR_INIT (VAR_INIT)
      ) u_llr (
          .clk       (clk),
          .clear     (clear),
          .apply     (apply),
          .s_valid   (in_valid_reg),
          .s_start   (in_start_reg),
          .s_data    (in_data_reg[p*SPC*CPLX_W+:SPC*CPLX_W]),
          .s_count   (in_count_reg[p*SPC+:SPC]),
          .s_ref     (in_ref_reg[p*2*SPC+:2*SPC]),
          .corner    (corner_reg),
          .grid      (grid_reg),
          .take      (take[p]),
          .noise_var (llr_noise_var[p*DVK_POW_W+:DVK_POW_W]),
          .sig_pow   (llr_sig_pow[p*DVK_POW_W+:DVK_POW_W]),
          .scale     (scale[p]),
          .next_scale(next_scale[p]),
          .scale_init(scale_init[p]),
          .reach     (reach[p]),
          .next_reach(next_reach[p]),
          .open_reach(open_reach[p])
      );

      // The multipliers take the scale from a register of its own, loaded with
      // what the select of scale, grid and init flag gives one clock later, so
      // that the grid flops do not drive every multiplier through the select.
      always @(posedge clk) begin
        if (clear) begin
          scale_use_reg[p] <= {4'b0000, grid_next, 4'b0000};
        end else if (take[p]) begin
          scale_use_reg[p] <= next_scale[p];
        end else begin
          scale_use_reg[p] <= scale_init[p] ? {4'b0000, grid_next, 4'b0000} : scale[p];
        end
      end

      // the reach is read with the scale
      always @(posedge clk) begin
        if (clear) begin
          reach_use_reg[p] <= {REACH_W{1'b0}};
        end else if (take[p]) begin
          reach_use_reg[p] <= next_reach[p];
        end else begin
          reach_use_reg[p] <= reach[p];
        end
      end

      // The monitor measures every known symbol in sync, also those that the
      // framer has not released yet, so that SNR_EST has a measure by LOCKED.
      // Its scale, reach and take go nowhere.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mon_take;
      wire [SCALE_W-1:0] mon_scale;
      wire [SCALE_W-1:0] mon_next_scale;
      wire mon_scale_init;
      wire [REACH_W-1:0] mon_reach;
      wire [REACH_W-1:0] mon_next_reach;
      wire [REACH_W-1:0] mon_open_reach;
      /* verilator lint_on UNUSEDSIGNAL */

      dvk_dmp_estimate #(
          .SPC      (SPC),
          .SYM_W    (DVK_SYM_W),
          .GRID_W   (GRID_W),
          .ACC_W    (ACC_W),
          .CNT_W    (CNT_W),
          .POW_W    (DVK_POW_W),
          .SCALE_W  (SCALE_W),
          .COMP_W   (COMP_W),
          .MIN_COUNT(64),
          .VAR_INIT (VAR_INIT)
      ) u_mon (
          .clk       (clk),
          .clear     (clear),
          .apply     (apply),
          .s_valid   (in_valid_reg),
          .s_start   (in_start_reg),
          .s_data    (in_data_reg[p*SPC*CPLX_W+:SPC*CPLX_W]),
          .s_count   (in_known_reg[p*SPC+:SPC]),
          .s_ref     (in_ref_reg[p*2*SPC+:2*SPC]),
          .corner    (corner_reg),
          .grid      (grid_reg),
          .take      (mon_take),
          .noise_var (mon_noise_var[p*DVK_POW_W+:DVK_POW_W]),
          .sig_pow   (mon_sig_pow[p*DVK_POW_W+:DVK_POW_W]),
          .scale     (mon_scale),
          .next_scale(mon_next_scale),
          .scale_init(mon_scale_init),
          .reach     (mon_reach),
          .next_reach(mon_next_reach),
          .open_reach(mon_open_reach)
      );
    end
  endgenerate

  // demappers, one per dimension
  wire [DIM_LLR_W-1:0] llr_i[0:NSYM-1];
  wire [DIM_LLR_W-1:0] llr_q[0:NSYM-1];

  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_sym
      dvk_dmp_dim #(
          .QAM64_EN(QAM64_EN),
          .SYM_W   (DVK_SYM_W),
          .SCALE_W (SCALE_W),
          .REACH_W (REACH_W),
          .LLR_W   (DVK_LLR_W),
          .LLR_CAP (LLR_CAP),
          .GRID_16 (DVK_GRID_16QAM),
          .GRID_64 (DVK_GRID_64QAM)
      ) u_dim_i (
          .clk       (clk),
          .mod_16    (mod_16_reg),
          .mod_64    (mod_64_reg),
          .coord     (in_data_reg[k*CPLX_W+:DVK_SYM_W]),
          .known     (in_known_reg[k]),
          .scale     (scale_use_reg[k/SPC]),
          .reach     (reach_use_reg[k/SPC]),
          .open_reach(open_reach[k/SPC]),
          .llr       (llr_i[k])
      );

      dvk_dmp_dim #(
          .QAM64_EN(QAM64_EN),
          .SYM_W   (DVK_SYM_W),
          .SCALE_W (SCALE_W),
          .REACH_W (REACH_W),
          .LLR_W   (DVK_LLR_W),
          .LLR_CAP (LLR_CAP),
          .GRID_16 (DVK_GRID_16QAM),
          .GRID_64 (DVK_GRID_64QAM)
      ) u_dim_q (
          .clk       (clk),
          .mod_16    (mod_16_reg),
          .mod_64    (mod_64_reg),
          .coord     (in_data_reg[k*CPLX_W+DVK_SYM_W+:DVK_SYM_W]),
          .known     (in_known_reg[k]),
          .scale     (scale_use_reg[k/SPC]),
          .reach     (reach_use_reg[k/SPC]),
          .open_reach(open_reach[k/SPC]),
          .llr       (llr_q[k])
      );
    end
  endgenerate

  // slots, erasure and packing
  // A restart erases every beat in flight, also those past the flag stage,
  // because the acquisition they belong to has ended.
  wire [NSYM-1:0] pack_erase = erase_pipe_reg[CTL_STAGES-1] | {NSYM{acq_restart}};
  reg out_valid_reg;
  reg out_start_reg;
  reg out_mon_reg;
  reg [NSYM-1:0] out_erase_reg;
  reg [NSYM*SYM_LLR_W-1:0] out_data_reg;

  always @(posedge clk) begin : pack
    integer n;
    reg [SYM_LLR_W-1:0] slots;
    for (n = 0; n < NSYM; n = n + 1) begin
      if (mod_64_reg) begin
        slots = {llr_q[n], llr_i[n]};
      end else if (mod_16_reg) begin
        slots = {10'd0, llr_q[n][2*DVK_LLR_W-1:0], llr_i[n][2*DVK_LLR_W-1:0]};
      end else begin
        slots = {20'd0, llr_q[n][DVK_LLR_W-1:0], llr_i[n][DVK_LLR_W-1:0]};
      end
      if (pack_erase[n]) begin
        slots = {SYM_LLR_W{1'b0}};
      end
      out_data_reg[n*SYM_LLR_W+:SYM_LLR_W] <= slots;
    end
    out_start_reg <= start_pipe_reg[CTL_STAGES-1];
    out_erase_reg <= pack_erase;
  end

  always @(posedge clk) begin
    if (~rst_n_reg) begin
      out_valid_reg <= 1'b0;
      out_mon_reg   <= 1'b0;
    end else begin
      out_valid_reg <= valid_pipe_reg[CTL_STAGES-1];
      out_mon_reg   <= out_mon_next;
    end
  end

  // The CPR's input scale reads these in every clock, so they change with
  // mon_valid, not when the apply beat passes the scale multiply.
  reg [2*DVK_POW_W-1:0] noise_var_reg;
  reg [2*DVK_POW_W-1:0] sig_pow_reg;

  always @(posedge clk) begin
    if (clear) begin
      noise_var_reg <= {2{VAR_INIT}};
      sig_pow_reg   <= {(2 * DVK_POW_W) {1'b0}};
    end else if (out_mon_next) begin
      noise_var_reg <= llr_noise_var;
      sig_pow_reg   <= llr_sig_pow;
    end
  end

  assign m_axis_tvalid = out_valid_reg;
  assign m_axis_tdata = out_data_reg;
  assign m_axis_tuser = {out_erase_reg, out_start_reg};
  assign mon_valid = out_mon_reg;
  assign noise_var = noise_var_reg;
  assign sig_pow = sig_pow_reg;

endmodule
