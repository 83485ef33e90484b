// Front-end boundary dump of dvk_top, one line per clock
module tb_front #(
    parameter integer SPC  = 8,
    parameter integer NFFT = 32
);
  localparam integer ADC_BUS_W = 2 * SPC * 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg adc_valid = 1'b0;
  reg [ADC_BUS_W-1:0] adc_xi = '0, adc_xq = '0, adc_yi = '0, adc_yq = '0;
  reg psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  reg  [11:0] paddr = '0;
  reg  [31:0] pwdata = '0;
  wire [31:0] prdata;
  wire pready, pslverr, irq, tvalid;
  wire [SPC*2*6*5-1:0] tdata;
  wire [2*SPC:0] tuser;

  dvk_top #(
      .SPC     (SPC),
      .NFFT    (NFFT),
      .CDC_EN  (1),
      .QAM64_EN(1),
      .SNAP_EN (1)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .m_axis_tvalid(tvalid),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser),
      .irq          (irq)
  );

  always #5 clk = ~clk;

  integer stim, dump, fields, clock;
  reg [31:0] v, s1, s2, s3, s4;
  reg [ADC_BUS_W-1:0] xi, xq, yi, yq;
  string stim_path, dump_path;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "no +dump");
    stim = $fopen(stim_path, "r");
    dump = $fopen(dump_path, "w");
    if (stim == 0 || dump == 0) $fatal(1, "cannot open stimulus or dump");

    // reset, then start at the first clock with the internal reset released
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (u_top.rst_sync_n !== 1'b1) @(negedge clk);

    clock = 0;
    while (!$feof(
        stim
    )) begin
      fields = $fscanf(stim, "%h %h %h %h %h %h %h %h %h %h\n", v, xi, xq, yi, yq, s1, s2, s3, s4,
                       pwdata);
      if (fields != 10) begin
        if (fields <= 0 && $feof(stim)) break;
        $fatal(1, "bad stimulus line %0d", clock);
      end
      adc_valid = v[0];
      adc_xi = xi;
      adc_xq = xq;
      adc_yi = yi;
      adc_yq = yq;
      psel = s1[0];
      penable = s2[0];
      pwrite = s3[0];
      paddr = s4[11:0];
      #1;
      $fwrite(
          dump, "%0d fe %0d %0d %h cdc %0d %0d %h bin %0d %0d %h %h tim %0d %h %h tone %0d %h %0d",
          clock, u_top.fe_smp_valid, u_top.fe_smp_suspect, u_top.fe_smp_data, u_top.cdc_smp_valid,
          u_top.cdc_smp_suspect, u_top.cdc_smp_data, u_top.cdc_bin_valid, u_top.cdc_bin_bank,
          u_top.cdc_bin_offset, u_top.cdc_bin_data, u_top.ted_tim_valid, u_top.ted_tim_mu,
          u_top.ted_tim_step, u_top.ted_tone_valid, u_top.ted_tone_metric, u_top.ted_tone_bank);
      $fwrite(dump, " rsm %0d %0d %h st %0d %0d %0d %0d %0d %0d apb %0d %0d %h\n",
              u_top.rsm_pair_valid, u_top.rsm_pair_suspect, u_top.rsm_pair_data, u_top.los,
              u_top.fe_settled, u_top.tim_lock, u_top.tim_loss, u_top.gb_overflow, u_top.seq_state,
              pready, pslverr, prdata);
      @(negedge clk);
      clock = clock + 1;
    end
    $fclose(dump);
    $finish;
  end
endmodule
