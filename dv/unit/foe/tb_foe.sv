// File-driven testbench of dvk_foe: one stimulus line per clock in, one
// line per clock out; checking is done by the model.
module tb_foe;

  localparam integer SPC = `TB_SPC;
  localparam integer GRAD = (SPC < 16) ? SPC : 16;
  localparam integer SYM_BUS = 2 * SPC * 20;
  localparam integer FPH_BUS = GRAD * 24;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [3:0] seq_state = 4'd0;
  reg [3:0] cfg_foe_len = 4'd0;
  reg s_valid = 1'b0;
  reg [SYM_BUS-1:0] s_data = '0;
  reg [12:0] s_beat = '0;
  reg s_suspect = 1'b0;
  reg s_res_valid = 1'b0;
  reg [15:0] s_res_phase = '0;
  reg s_fcorr_valid = 1'b0;
  reg s_fcorr_sign = 1'b0;

  wire m_valid;
  wire [SYM_BUS-1:0] m_data;
  wire [12:0] m_beat;
  wire m_suspect;
  wire [FPH_BUS-1:0] m_phasor;
  wire [19:0] fo_est;
  wire fo_done;

  dvk_foe #(
      .SPC(SPC)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_foe_len  (cfg_foe_len),
      .s_sym_valid  (s_valid),
      .s_sym_data   (s_data),
      .s_sym_beat   (s_beat),
      .s_sym_suspect(s_suspect),
      .s_res_valid  (s_res_valid),
      .s_res_phase  (s_res_phase),
      .s_fcorr_valid(s_fcorr_valid),
      .s_fcorr_sign (s_fcorr_sign),
      .m_sym_valid  (m_valid),
      .m_sym_data   (m_data),
      .m_sym_beat   (m_beat),
      .m_sym_suspect(m_suspect),
      .m_sym_phasor (m_phasor),
      .fo_est       (fo_est),
      .fo_done      (fo_done)
  );

  bind dvk_foe dvk_foe_sva #(.SPC(SPC)) u_sva (.*);

  integer fin;
  integer fout;
  integer cycle;
  integer max_cycles;
  integer code;
  reg l_rst;
  reg l_restart;
  reg [3:0] l_state;
  reg [3:0] l_len;
  reg l_valid;
  reg l_suspect;
  reg [12:0] l_beat;
  reg [SYM_BUS-1:0] l_data;
  reg l_res_valid;
  reg [15:0] l_res;
  reg l_fcorr;
  reg l_sign;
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
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
          l_rst,
          l_restart,
          l_state,
          l_len,
          l_valid,
          l_suspect,
          l_beat,
          l_data,
          l_res_valid,
          l_res,
          l_fcorr,
          l_sign
      );
      if (code != 12) $fatal(1, "bad stimulus line at cycle %0d", cycle);
      rst_n <= !l_rst;
      acq_restart <= l_restart;
      seq_state <= l_state;
      cfg_foe_len <= l_len;
      s_valid <= l_valid;
      s_suspect <= l_suspect;
      s_beat <= l_beat;
      s_data <= l_data;
      s_res_valid <= l_res_valid;
      s_res_phase <= l_res;
      s_fcorr_valid <= l_fcorr;
      s_fcorr_sign <= l_sign;
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
    @(posedge clk);
    $fclose(fout);
    $display("tb_foe: %0d cycles", cycle);
    $finish;
  end

  // outputs of every clock, sampled at the clock edge
  integer out_cycle = 0;
  always @(posedge clk) begin
    out_cycle <= out_cycle + 1;
    $fwrite(fout, "%0d %0d %h %0d %h %h %h %0d\n", out_cycle, m_valid, m_beat, m_suspect, m_data,
            m_phasor, fo_est, fo_done);
  end

endmodule
