// DMP unit testbench: drives the vectors of dmp_model.py and compares every beat
module tb_dmp;

  parameter integer SPC = 8;
  parameter integer QAM64_EN = 1;
  parameter integer LATENCY = 8;
  parameter integer MAX_CYCLES = 200000;

  localparam integer DATA_W = 2 * SPC * 20;
  localparam integer TDATA_W = SPC * 60;
  localparam integer TUSER_W = 2 * SPC + 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [1:0] cfg_mod = 2'd0;
  reg force_erase = 1'b0;
  reg frm_sync = 1'b1;
  reg s_valid = 1'b0;
  reg [DATA_W-1:0] s_data = '0;
  reg [2*SPC-1:0] s_erase = '0;
  reg [2*SPC-1:0] s_known = '0;
  reg [4*SPC-1:0] s_ref = '0;
  reg s_start = 1'b0;
  wire m_axis_tvalid;
  wire [TDATA_W-1:0] m_axis_tdata;
  wire [TUSER_W-1:0] m_axis_tuser;
  wire mon_valid;
  wire [31:0] sig_pow;
  wire [31:0] noise_var;

  dvk_dmp #(
      .SPC     (SPC),
      .QAM64_EN(QAM64_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .cfg_mod      (cfg_mod),
      .force_erase  (force_erase),
      .frm_sync     (frm_sync),
      .s_frm_valid  (s_valid),
      .s_frm_data   (s_data),
      .s_frm_erase  (s_erase),
      .s_frm_known  (s_known),
      .s_frm_ref    (s_ref),
      .s_frm_start  (s_start),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .mon_valid    (mon_valid),
      .sig_pow      (sig_pow),
      .noise_var    (noise_var)
  );

  always #5 clk = ~clk;

  integer cycle = 0;
  integer errors = 0;
  integer beats_in = 0;
  integer beats_out = 0;
  integer mons = 0;
  integer llr_checked = 0;
  integer in_clock[$];
  integer stim_fd;
  integer expect_fd;
  reg [TDATA_W-1:0] exp_tdata;
  reg [TUSER_W-1:0] exp_tuser;
  integer exp_mon;
  reg [31:0] exp_var;
  reg [31:0] exp_pow;
  reg done = 1'b0;

  // In the first two clocks of the power-up reset the outputs still carry the
  // random initial state, so the checks begin after them.
  wire settled = (cycle >= 2);

  // output checker
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL dmp: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (settled && mon_valid && !m_axis_tvalid) begin
      errors <= errors + 1;
      $display("ERROR cycle %0d: mon_valid without TVALID", cycle);
    end
    if (settled && m_axis_tvalid) begin
      integer code;
      integer first;
      code =
          $fscanf(expect_fd, "%h %h %d %h %h\n", exp_tdata, exp_tuser, exp_mon, exp_var, exp_pow);
      first = in_clock.pop_front();
      if (code != 5) begin
        errors <= errors + 1;
        $display("ERROR cycle %0d: output beat %0d has no expected value", cycle, beats_out);
      end else begin
        if (cycle - first != LATENCY) begin
          errors <= errors + 1;
          $display("ERROR beat %0d: latency %0d", beats_out, cycle - first);
        end
        if (m_axis_tdata !== exp_tdata || m_axis_tuser !== exp_tuser) begin
          errors <= errors + 1;
          if (errors < 10) begin
            $display("ERROR beat %0d: tdata %h tuser %h, expected %h %h", beats_out, m_axis_tdata,
                     m_axis_tuser, exp_tdata, exp_tuser);
          end
        end
        if (mon_valid !== (exp_mon != 0)) begin
          errors <= errors + 1;
          $display("ERROR beat %0d: mon_valid %0b expected %0d", beats_out, mon_valid, exp_mon);
        end
        if (exp_mon != 0 && (noise_var !== exp_var || sig_pow !== exp_pow)) begin
          errors <= errors + 1;
          $display("ERROR beat %0d: noise_var %h sig_pow %h, expected %h %h", beats_out, noise_var,
                   sig_pow, exp_var, exp_pow);
        end
        if (exp_mon != 0) begin
          mons <= mons + 1;
        end
        llr_checked <= llr_checked + 2 * SPC * 6;
      end
      beats_out <= beats_out + 1;
    end
  end

  // no measurement handed over after reset or a restart
  // The closed sums only reach the scale stage through u_meas, and a stray
  // hand-over there is always overwritten before the next apply beat, so we
  // watch that strobe directly rather than the monitors.
  reg restart_q = 1'b0;
  reg rst_n_q1 = 1'b0;
  reg rst_n_q2 = 1'b0;
  integer clear_checks = 0;

  always @(posedge clk) begin
    restart_q <= acq_restart;
    rst_n_q1  <= rst_n;
    rst_n_q2  <= rst_n_q1;
    if (settled && (restart_q || !rst_n_q2)) begin
      clear_checks <= clear_checks + 1;
      if (dut.g_pol[0].u_llr.u_meas.m_valid !== 1'b0 || dut.g_pol[1].u_llr.u_meas.m_valid !== 1'b0) begin
        errors <= errors + 1;
        $display("ERROR cycle %0d: measurement handed over in the clock after reset or restart",
                 cycle);
      end
    end
  end

  // stimulus
  initial begin
    integer code;
    integer f_rst;
    integer f_acq;
    integer f_valid;
    integer f_force;
    integer f_sync;
    integer f_start;
    integer f_mod;
    reg [DATA_W-1:0] f_data;
    reg [2*SPC-1:0] f_erase;
    reg [2*SPC-1:0] f_known;
    reg [4*SPC-1:0] f_ref;
    stim_fd   = $fopen("dmp_stim.txt", "r");
    expect_fd = $fopen("dmp_expect.txt", "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("FAIL dmp: vector files missing");
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    while (!$feof(
        stim_fd
    )) begin
      code = $fscanf(
          stim_fd,
          "%d %d %d %d %d %d %d %h %h %h %h\n",
          f_rst,
          f_acq,
          f_valid,
          f_force,
          f_sync,
          f_start,
          f_mod,
          f_data,
          f_erase,
          f_known,
          f_ref
      );
      if (code == 11) begin
        rst_n <= (f_rst == 0);
        acq_restart <= (f_acq != 0);
        s_valid <= (f_valid != 0);
        force_erase <= (f_force != 0);
        frm_sync <= (f_sync != 0);
        s_start <= (f_start != 0);
        cfg_mod <= f_mod[1:0];
        s_data <= f_data;
        s_erase <= f_erase;
        s_known <= f_known;
        s_ref <= f_ref;
        if (f_valid != 0) begin
          in_clock.push_back(cycle + 1);
          beats_in = beats_in + 1;
        end
        @(posedge clk);
      end else if (code > 0) begin
        $display("FAIL dmp: unparsed stimulus line");
        $finish;
      end
    end
    s_valid <= 1'b0;
    acq_restart <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (beats_out != beats_in || beats_in == 0) begin
      errors = errors + 1;
      $display("ERROR: %0d beats in, %0d out", beats_in, beats_out);
    end
    if (!$feof(expect_fd)) begin
      errors = errors + 1;
      $display("ERROR: expected beats left over");
    end
    if (clear_checks == 0) begin
      errors = errors + 1;
      $display("ERROR: no clock after reset or restart was checked");
    end
    if (errors == 0 && mons > 0) begin
      $display("PASS dmp: %0d beats, %0d LLRs bit-exact, %0d monitor updates, SPC=%0d QAM64_EN=%0d",
               beats_out, llr_checked, mons, SPC, QAM64_EN);
    end else begin
      $display("FAIL dmp: %0d errors, %0d monitor updates", errors, mons);
    end
    $finish;
  end

endmodule
