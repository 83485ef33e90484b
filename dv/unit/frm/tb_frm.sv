// FRM unit testbench: drives the vectors of frm_model.py and compares every
// output beat and the status seen after every input beat
module tb_frm;

  parameter integer SPC = 8;
  parameter integer LATENCY = 11;
  parameter integer STATUS_DELAY = 9;
  parameter integer MAX_CYCLES = 400000;

  localparam integer DATA_W = 2 * SPC * 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [3:0] seq_state = 4'd7;
  reg s_valid = 1'b0;
  reg [DATA_W-1:0] s_data = '0;
  reg [12:0] s_beat = '0;
  reg s_suspect = 1'b0;
  reg s_mode = 1'b0;
  wire m_frm_valid;
  wire [DATA_W-1:0] m_frm_data;
  wire [2*SPC-1:0] m_frm_erase;
  wire [2*SPC-1:0] m_frm_known;
  wire [4*SPC-1:0] m_frm_ref;
  wire m_frm_start;
  wire [25:0] m_tb_offset;
  wire m_tb_swap;
  wire [1:0] m_tb_conj;
  wire [1:0] m_tb_sync;
  wire m_fcorr_valid;
  wire m_fcorr_sign;
  wire frm_sync;
  wire frm_loss;
  wire frm_degen;
  wire [1:0] frm_slip;
  wire m_slip_valid;

  dvk_frm #(
      .SPC   (SPC),
      .CHECKS(0)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_mod      (2'd1),
      .s_sym_valid  (s_valid),
      .s_sym_data   (s_data),
      .s_sym_beat   (s_beat),
      .s_sym_suspect(s_suspect),
      .s_sym_mode   (s_mode),
      .s_sym_turn   (4'd0),
      .s_sym_jump   ('0),
      .m_frm_valid  (m_frm_valid),
      .m_frm_data   (m_frm_data),
      .m_frm_erase  (m_frm_erase),
      .m_frm_known  (m_frm_known),
      .m_frm_ref    (m_frm_ref),
      .m_frm_start  (m_frm_start),
      .m_tb_offset  (m_tb_offset),
      .m_tb_swap    (m_tb_swap),
      .m_tb_conj    (m_tb_conj),
      .m_tb_sync    (m_tb_sync),
      .m_fcorr_valid(m_fcorr_valid),
      .m_fcorr_sign (m_fcorr_sign),
      .frm_sync     (frm_sync),
      .frm_loss     (frm_loss),
      .frm_degen    (frm_degen),
      .frm_slip     (frm_slip),
      .m_slip_valid (m_slip_valid),
      .m_slip_pol   (),
      .m_slip_turn  ()
  );

  always #5 clk = ~clk;

  integer cycle = 0;
  integer errors = 0;
  integer beats_in = 0;
  integer beats_out = 0;
  integer status_checked = 0;
  integer starts = 0;
  integer fcorr_seen = 0;
  integer loss_seen = 0;
  integer out_clock[$];
  integer status_clock[$];
  integer expect_fd;
  integer status_fd;
  integer stim_fd;

  // In the first two clocks of the power-up reset the outputs still carry the
  // random initial state, so the checks begin after them.
  wire settled = (cycle >= 2);

  // output beats
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL frm: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (frm_slip !== 2'b00 || m_slip_valid !== 1'b0) begin
      errors <= errors + 1;
      $display("ERROR cycle %0d: frm_slip or m_slip_valid set", cycle);
    end
    if (settled && m_frm_valid) begin
      integer code;
      integer first;
      reg [DATA_W-1:0] exp_data;
      reg [DATA_W-1:0] exp_mask;
      reg [2*SPC-1:0] exp_erase;
      reg [2*SPC-1:0] exp_known;
      reg [4*SPC-1:0] exp_ref;
      integer exp_start;
      code = $fscanf(
          expect_fd,
          "%h %h %h %h %h %d\n",
          exp_data,
          exp_mask,
          exp_erase,
          exp_known,
          exp_ref,
          exp_start
      );
      first = out_clock.pop_front();
      if (code != 6) begin
        errors <= errors + 1;
        $display("ERROR cycle %0d: output beat %0d has no expected value", cycle, beats_out);
      end else begin
        if (cycle - first != LATENCY) begin
          errors <= errors + 1;
          $display("ERROR beat %0d: latency %0d", beats_out, cycle - first);
        end
        if (((m_frm_data ^ exp_data) & exp_mask) != '0 || m_frm_erase !== exp_erase ||
            m_frm_known !== exp_known || m_frm_ref !== exp_ref || m_frm_start !== (exp_start != 0)) begin
          errors <= errors + 1;
          if (errors < 10) begin
            $display("ERROR beat %0d: data %h erase %h known %h ref %h start %0b", beats_out,
                     m_frm_data, m_frm_erase, m_frm_known, m_frm_ref, m_frm_start);
            $display("      expected %h erase %h known %h ref %h start %0d (mask %h)", exp_data,
                     exp_erase, exp_known, exp_ref, exp_start, exp_mask);
          end
        end
        if (m_frm_start) begin
          starts <= starts + 1;
        end
      end
      beats_out <= beats_out + 1;
    end
  end

  // status after every input beat
  always @(posedge clk) begin
    if (status_clock.size() > 0 && status_clock[0] + STATUS_DELAY == cycle) begin
      integer code;
      integer e_sync;
      integer e_loss;
      integer e_degen;
      integer e_swap;
      integer e_conj;
      integer e_tbsync;
      integer e_fcorr;
      integer e_sign;
      reg [25:0] e_offset;
      integer dummy;
      dummy = status_clock.pop_front();
      code = $fscanf(
          status_fd,
          "%d %d %d %d %d %d %h %d %d\n",
          e_sync,
          e_loss,
          e_degen,
          e_swap,
          e_conj,
          e_tbsync,
          e_offset,
          e_fcorr,
          e_sign
      );
      if (code != 9) begin
        errors <= errors + 1;
        $display("ERROR cycle %0d: status line missing", cycle);
      end else begin
        if (frm_sync !== (e_sync != 0) || frm_loss !== (e_loss != 0) || frm_degen !== (e_degen != 0) ||
            m_tb_swap !== (e_swap != 0) || m_tb_conj !== e_conj[1:0] || m_tb_sync !== e_tbsync[1:0] ||
            m_tb_offset !== e_offset || m_fcorr_valid !== (e_fcorr != 0) ||
            (e_fcorr != 0 && m_fcorr_sign !== e_sign[0])) begin
          errors <= errors + 1;
          if (errors < 10) begin
            $display(
                "ERROR status %0d: sync %0b loss %0b degen %0b swap %0b conj %0b tb_sync %0b offset %h fcorr %0b/%0b",
                status_checked, frm_sync, frm_loss, frm_degen, m_tb_swap, m_tb_conj, m_tb_sync,
                m_tb_offset, m_fcorr_valid, m_fcorr_sign);
            $display("      expected %0d %0d %0d %0d %0d %0d %h %0d/%0d", e_sync, e_loss, e_degen,
                     e_swap, e_conj, e_tbsync, e_offset, e_fcorr, e_sign);
          end
        end
        if (e_fcorr != 0) begin
          fcorr_seen <= fcorr_seen + 1;
        end
        if (e_loss != 0) begin
          loss_seen <= loss_seen + 1;
        end
      end
      status_checked <= status_checked + 1;
    end else if (settled && (m_fcorr_valid || frm_loss)) begin
      errors <= errors + 1;
      $display("ERROR cycle %0d: pulse outside a status check", cycle);
    end
  end

  // stimulus
  initial begin
    integer code;
    integer f_rst;
    integer f_valid;
    integer f_seq;
    integer f_beat;
    integer f_suspect;
    integer f_mode;
    integer f_acq;
    reg [DATA_W-1:0] f_data;
    stim_fd   = $fopen("frm_stim.txt", "r");
    expect_fd = $fopen("frm_expect.txt", "r");
    status_fd = $fopen("frm_status.txt", "r");
    if (stim_fd == 0 || expect_fd == 0 || status_fd == 0) begin
      $display("FAIL frm: vector files missing");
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
          "%d %d %d %d %d %d %h %d\n",
          f_rst,
          f_valid,
          f_seq,
          f_beat,
          f_suspect,
          f_mode,
          f_data,
          f_acq
      );
      if (code == 8) begin
        rst_n <= (f_rst == 0);
        s_valid <= (f_valid != 0);
        seq_state <= f_seq[3:0];
        s_beat <= f_beat[12:0];
        s_suspect <= (f_suspect != 0);
        s_mode <= (f_mode != 0);
        s_data <= f_data;
        acq_restart <= (f_acq != 0);
        if (f_valid != 0) begin
          out_clock.push_back(cycle + 1);
          status_clock.push_back(cycle + 1);
          beats_in = beats_in + 1;
        end
        @(posedge clk);
      end else if (code > 0) begin
        $display("FAIL frm: unparsed stimulus line");
        $finish;
      end
    end
    s_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (beats_out != beats_in || beats_in == 0 || status_checked != beats_in) begin
      errors = errors + 1;
      $display("ERROR: %0d beats in, %0d out, %0d status checks", beats_in, beats_out,
               status_checked);
    end
    if (errors == 0 && starts > 0 && fcorr_seen > 0 && loss_seen > 0) begin
      $display(
          "PASS frm: %0d beats and %0d status points match the model, %0d frame starts, %0d corrections, %0d losses, SPC=%0d",
          beats_out, status_checked, starts, fcorr_seen, loss_seen, SPC);
    end else begin
      $display("FAIL frm: %0d errors, %0d starts, %0d corrections, %0d losses", errors, starts,
               fcorr_seen, loss_seen);
    end
    $finish;
  end

endmodule
