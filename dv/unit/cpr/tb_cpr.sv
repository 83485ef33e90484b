// File-driven testbench of dvk_cpr: one stimulus line per clock in, one
// line per clock with any valid output out; checking is done by the model.
module tb_cpr;

  localparam integer SPC = `TB_SPC;
`ifdef TB_QAM64
  localparam integer QAM64_EN = `TB_QAM64;
`else
  localparam integer QAM64_EN = 1;
`endif
  localparam integer GRAD = (SPC < 16) ? SPC : 16;
  localparam integer SYM_BUS = 2 * SPC * 20;
  localparam integer FPH_BUS = GRAD * 24;
  localparam integer DEC_BUS = 2 * GRAD * 20;
  localparam integer DPH_BUS = 2 * GRAD * 24;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [1:0] cfg_mod = 2'd0;
  reg s_valid = 1'b0;
  reg [SYM_BUS-1:0] s_data = '0;
  reg [12:0] s_beat = '0;
  reg s_suspect = 1'b0;
  reg [FPH_BUS-1:0] s_phasor = '0;
  reg cfg_pilots = 1'b0;
  reg [3:0] cfg_pa_len = 4'd0;
  reg [25:0] tb_offset = '0;
  reg tb_swap = 1'b0;
  reg [1:0] tb_conj = 2'd0;
  reg [1:0] tb_sync = 2'd0;
  reg slip_valid = 1'b0;
  reg slip_pol = 1'b0;
  reg [1:0] slip_turn = 2'd0;
  reg wj_en = 1'b0;
  reg [4:0] wj_thr = 5'd0;
  reg [3:0] seq_state = 4'd9;
  reg [31:0] dmp_sig_pow = '0;
  reg [31:0] dmp_noise_var = '0;

  wire m_valid;
  wire [SYM_BUS-1:0] m_data;
  wire [12:0] m_beat;
  wire m_suspect;
  wire m_mode;
  wire d_valid;
  wire [12:0] d_beat;
  wire [DEC_BUS-1:0] d_data;
  wire [DPH_BUS-1:0] d_phasor;
  wire r_valid;
  wire [15:0] r_phase;
  wire [3:0] m_turn;
  wire [2*SPC-1:0] m_jump;
  wire [1:0] pa_mode;
  wire [27:0] m_scale;

  dvk_cpr #(
      .SPC(SPC),
      .QAM64_EN(QAM64_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .acq_restart    (acq_restart),
      .seq_state      (seq_state),
      .cfg_mod        (cfg_mod),
      .cfg_pilots     (cfg_pilots),
      .cfg_pa_len     (cfg_pa_len),
      .cfg_wj_en      (wj_en),
      .cfg_wj_thr     (wj_thr),
      .s_sym_valid    (s_valid),
      .s_sym_data     (s_data),
      .s_sym_beat     (s_beat),
      .s_sym_suspect  (s_suspect),
      .s_sym_phasor   (s_phasor),
      .s_tb_offset    (tb_offset),
      .s_tb_swap      (tb_swap),
      .s_tb_conj      (tb_conj),
      .s_tb_sync      (tb_sync),
      .s_slip_valid   (slip_valid),
      .s_slip_pol     (slip_pol),
      .s_slip_turn    (slip_turn),
      .s_dmp_sig_pow  (dmp_sig_pow),
      .s_dmp_noise_var(dmp_noise_var),
      .m_sym_valid    (m_valid),
      .m_sym_data     (m_data),
      .m_sym_beat     (m_beat),
      .m_sym_suspect  (m_suspect),
      .m_sym_mode     (m_mode),
      .m_sym_turn     (m_turn),
      .m_sym_jump     (m_jump),
      .m_dec_valid    (d_valid),
      .m_dec_beat     (d_beat),
      .m_dec_data     (d_data),
      .m_dec_phasor   (d_phasor),
      .m_res_valid    (r_valid),
      .m_res_phase    (r_phase),
      .pa_mode        (pa_mode),
      .m_scale        (m_scale)
  );

  bind dvk_cpr dvk_cpr_sva #(.SPC(SPC)) u_sva (.*);

  integer fin;
  integer fout;
  integer cycle;
  integer max_cycles;
  integer code;
  reg [1:0] line_mod;
  reg line_rst;
  reg line_restart;
  reg line_valid;
  reg line_suspect;
  reg [12:0] line_beat;
  reg [SYM_BUS-1:0] line_data;
  reg [FPH_BUS-1:0] line_phasor;
  reg line_slip_valid;
  reg line_slip_pol;
  reg [1:0] line_slip_turn;
  reg line_pilots;
  reg [3:0] line_pa_len;
  reg [25:0] line_offset;
  reg line_swap;
  reg [1:0] line_conj;
  reg [1:0] line_sync;
  reg line_wj_en;
  reg [4:0] line_wj_thr;
  reg [3:0] line_state;
  reg [31:0] line_sig_pow;
  reg [31:0] line_noise_var;
  string in_name;
  string out_name;

  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "no +in");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    fin  = $fopen(in_name, "r");
    fout = $fopen(out_name, "w");
    if (fin == 0) $fatal(1, "cannot open %s", in_name);
    cycle = 0;
    while (!$feof(
        fin
    )) begin
      code = $fscanf(
          fin,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          line_rst,
          line_restart,
          line_mod,
          line_valid,
          line_suspect,
          line_beat,
          line_data,
          line_phasor,
          line_slip_valid,
          line_slip_pol,
          line_slip_turn,
          line_pilots,
          line_pa_len,
          line_offset,
          line_swap,
          line_conj,
          line_sync,
          line_wj_en,
          line_wj_thr,
          line_state,
          line_sig_pow,
          line_noise_var
      );
      if (code != 22) $fatal(1, "bad stimulus line at cycle %0d", cycle);
      rst_n <= !line_rst;
      acq_restart <= line_restart;
      cfg_mod <= line_mod;
      s_valid <= line_valid;
      s_suspect <= line_suspect;
      s_beat <= line_beat;
      s_data <= line_data;
      s_phasor <= line_phasor;
      slip_valid <= line_slip_valid;
      slip_pol <= line_slip_pol;
      slip_turn <= line_slip_turn;
      cfg_pilots <= line_pilots;
      cfg_pa_len <= line_pa_len;
      tb_offset <= line_offset;
      tb_swap <= line_swap;
      tb_conj <= line_conj;
      tb_sync <= line_sync;
      wj_en <= line_wj_en;
      wj_thr <= line_wj_thr;
      seq_state <= line_state;
      dmp_sig_pow <= line_sig_pow;
      dmp_noise_var <= line_noise_var;
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
    $fclose(fout);
    $display("tb_cpr: %0d cycles", cycle);
    $finish;
  end

  // outputs seen in each clock, sampled at the clock edge, and every change of the gains
  integer out_cycle = 0;
  reg [27:0] last_scale = 'x;
  always @(posedge clk) begin
    out_cycle  <= out_cycle + 1;
    last_scale <= m_scale;
    if (m_valid || d_valid || r_valid || m_scale !== last_scale) begin
      $fwrite(fout, "%0d %0d %h %0d %0d %h %0d %h %h %h %h %0d %h %h %h\n", out_cycle, m_valid,
              m_beat, m_suspect, m_mode, m_data, d_valid, d_beat, d_data, d_phasor, r_phase,
              r_valid, m_turn, m_jump, m_scale);
    end
  end

endmodule
