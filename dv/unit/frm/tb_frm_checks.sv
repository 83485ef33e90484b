// FRM testbench for the build with the checks: every output, the slip requests
// and the check state compared with the reference model clock by clock
module tb_frm_checks;

  parameter integer SPC = 8;
  parameter integer MAX_CYCLES = 2000000;
  parameter integer NOISE_LIMIT = 24;

  localparam integer DATA_W = 2 * SPC * 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg acq_restart = 1'b0;
  reg [3:0] seq_state = 4'd7;
  reg [1:0] cfg_mod = 2'd1;
  reg s_valid = 1'b0;
  reg [DATA_W-1:0] s_data = '0;
  reg [12:0] s_beat = '0;
  reg s_suspect = 1'b0;
  reg s_mode = 1'b0;
  reg [3:0] s_turn = 4'd0;
  reg [2*SPC-1:0] s_jump = '0;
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
  wire m_slip_pol;
  wire [1:0] m_slip_turn;

  dvk_frm #(
      .SPC   (SPC),
      .CHECKS(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_restart  (acq_restart),
      .seq_state    (seq_state),
      .cfg_mod      (cfg_mod),
      .s_sym_valid  (s_valid),
      .s_sym_data   (s_data),
      .s_sym_beat   (s_beat),
      .s_sym_suspect(s_suspect),
      .s_sym_mode   (s_mode),
      .s_sym_turn   (s_turn),
      .s_sym_jump   (s_jump),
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
      .m_slip_pol   (m_slip_pol),
      .m_slip_turn  (m_slip_turn)
  );

  // check state inside the unit
  wire [1:0] misaligned = {
    dut.g_checks.u_check.g_fsm[1].misaligned_reg, dut.g_checks.u_check.g_fsm[0].misaligned_reg
  };
  wire dec_we = dut.g_checks.u_check.dec_we_reg;
  wire [7:0] dec_slot;
  wire [5:0] dec_data;

  // At SPC = 64 the model reports the second slot of a beat, which sits in
  // the odd bank, so the even bank is compared through the output beats only.
  generate
    if (SPC > 32) begin : g_two_banks
      assign dec_slot = {dut.g_checks.u_check.g_bank[1].waddr, 1'b1};
      assign dec_data = dut.g_checks.u_check.g_bank[1].u_table.wdata;
    end else begin : g_one_bank
      assign dec_slot = dut.g_checks.u_check.g_bank[0].waddr;
      assign dec_data = dut.g_checks.u_check.g_bank[0].u_table.wdata;
    end
  endgenerate
  wire [1:0] confirm = dut.g_checks.u_check.m_confirm;
  wire [1:0] counted = dut.g_checks.u_check.m_counted;
  wire [3:0] confirm_turn = dut.g_checks.u_check.m_confirm_turn;

  always #5 clk = ~clk;

  integer cycle = 0;
  integer start_cycle = 32'h7fffffff;
  integer errors = 0;
  integer rows = 0;
  integer lines_in = 0;
  integer beats_out = 0;
  integer slips = 0;
  integer requests = 0;
  integer decisions = 0;
  integer misaligned_clocks = 0;
  integer unerased = 0;
  integer wrong = 0;
  integer expect_fd;
  integer truth_fd;
  integer stim_fd;

  // mismatches by kind: status, slips, confirmations, misalignment, decisions, output beats, truth
  integer kind_errors[0:6] = '{0, 0, 0, 0, 0, 0, 0};

  task automatic report(input integer kind, input string what);
    errors = errors + 1;
    kind_errors[kind] = kind_errors[kind] + 1;
    if (kind_errors[kind] <= 4) begin
      $display("ERROR cycle %0d row %0d: %s", cycle, rows, what);
    end
  endtask

  function automatic integer distance(input [9:0] a, input [9:0] b);
    integer d;
    d = $signed(a) - $signed(b);
    return d < 0 ? -d : d;
  endfunction

  always @(posedge clk) begin : compare
    integer code;
    integer e_cmp;
    integer e_valid;
    integer e_start;
    integer e_sync;
    integer e_degen;
    integer e_loss;
    integer e_fcv;
    integer e_fcs;
    integer e_swap;
    integer e_conj;
    integer e_tbsync;
    reg [25:0] e_offset;
    integer e_slipv;
    integer e_slippol;
    integer e_slipturn;
    integer e_slip;
    integer e_mis;
    integer e_decv;
    integer e_decslot;
    integer e_erase0;
    integer e_turn0;
    integer e_erase1;
    integer e_turn1;
    integer e_confirm;
    integer e_counted;
    integer e_cturn;
    reg [DATA_W-1:0] e_data;
    reg [DATA_W-1:0] e_mask;
    reg [2*SPC-1:0] e_erase;
    reg [2*SPC-1:0] e_known;
    reg [4*SPC-1:0] e_ref;
    integer o;
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL frm_checks: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (cycle >= start_cycle && !$feof(expect_fd)) begin
      code = $fscanf(
          expect_fd,
          "%d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %h %h %h\n",
          e_cmp,
          e_valid,
          e_start,
          e_sync,
          e_degen,
          e_loss,
          e_fcv,
          e_fcs,
          e_swap,
          e_conj,
          e_tbsync,
          e_offset,
          e_slipv,
          e_slippol,
          e_slipturn,
          e_slip,
          e_mis,
          e_decv,
          e_decslot,
          e_erase0,
          e_turn0,
          e_erase1,
          e_turn1,
          e_confirm,
          e_counted,
          e_cturn,
          e_data,
          e_mask,
          e_erase,
          e_known,
          e_ref
      );
      if (code != 31) begin
        if (code > 0) begin
          report(0, "unparsed expected line");
        end
      end else begin
        if (e_cmp != 0) begin
          // status and timebase
          if (frm_sync !== (e_sync != 0) || frm_degen !== (e_degen != 0) || frm_loss !== (e_loss != 0) ||
              m_tb_swap !== (e_swap != 0) || m_tb_conj !== e_conj[1:0] ||
              m_tb_sync !== e_tbsync[1:0] || m_tb_offset !== e_offset ||
              m_fcorr_valid !== (e_fcv != 0) || (e_fcv != 0 && m_fcorr_sign !== e_fcs[0])) begin
            report(0, $sformatf(
                   "status sync %0b degen %0b loss %0b swap %0b conj %0b tb_sync %0b offset %h fcorr %0b, expected %0d %0d %0d %0d %0d %0d %h %0d",
                   frm_sync,
                   frm_degen,
                   frm_loss,
                   m_tb_swap,
                   m_tb_conj,
                   m_tb_sync,
                   m_tb_offset,
                   m_fcorr_valid,
                   e_sync,
                   e_degen,
                   e_loss,
                   e_swap,
                   e_conj,
                   e_tbsync,
                   e_offset,
                   e_fcv
                   ));
          end

          // slips and turn requests to the CPR
          if (frm_slip !== e_slip[1:0] || m_slip_valid !== (e_slipv != 0) ||
              (e_slipv != 0 && (m_slip_pol !== e_slippol[0] || m_slip_turn !== e_slipturn[1:0]))) begin
            report(1, $sformatf(
                   "frm_slip %0b request %0b pol %0b turn %0d, expected %0d %0d %0d %0d",
                   frm_slip,
                   m_slip_valid,
                   m_slip_pol,
                   m_slip_turn,
                   e_slip,
                   e_slipv,
                   e_slippol,
                   e_slipturn
                   ));
          end
          if (confirm !== e_confirm[1:0] || counted !== e_counted[1:0]) begin
            report(2, $sformatf(
                   "confirmations %b counted %b, expected %0d %0d",
                   confirm,
                   counted,
                   e_confirm,
                   e_counted
                   ));
          end
          for (o = 0; o < 2; o = o + 1) begin
            if (e_confirm[o] && confirm_turn[2*o+:2] !== e_cturn[2*o+:2]) begin
              report(2, $sformatf(
                     "confirmed turn of polarization %0d %0d, expected %0d",
                     o,
                     confirm_turn[2*o+:2],
                     e_cturn[2*o+:2]
                     ));
            end
          end

          // misalignment and slot decisions
          if (misaligned !== e_mis[1:0]) begin
            report(3, $sformatf("misaligned %b, expected %0d", misaligned, e_mis));
          end
          if (dec_we !== (e_decv != 0)) begin
            report(4, $sformatf("decision write %0b, expected %0d", dec_we, e_decv));
          end else if (e_decv != 0) begin
            if (dec_slot !== e_decslot[7:0] || dec_data[0] !== e_erase0[0] || dec_data[3] !== e_erase1[0] ||
                (e_turn0 >= 0 && dec_data[2:1] !== e_turn0[1:0]) ||
                (e_turn1 >= 0 && dec_data[5:4] !== e_turn1[1:0])) begin
              report(4, $sformatf(
                     "decision slot %0d erase %0b/%0b turn %0d/%0d, expected slot %0d erase %0d/%0d turn %0d/%0d",
                     dec_slot,
                     dec_data[0],
                     dec_data[3],
                     dec_data[2:1],
                     dec_data[5:4],
                     e_decslot,
                     e_erase0,
                     e_erase1,
                     e_turn0,
                     e_turn1
                     ));
            end
          end

          // output beat
          if (m_frm_valid !== (e_valid != 0)) begin
            report(5, $sformatf("output valid %0b, expected %0d", m_frm_valid, e_valid));
          end else if (e_valid != 0) begin
            if (((m_frm_data ^ e_data) & e_mask) != '0 || m_frm_erase !== e_erase ||
                m_frm_known !== e_known || m_frm_ref !== e_ref || m_frm_start !== (e_start != 0)) begin
              report(5, $sformatf(
                     "beat %0d data %h erase %h known %h ref %h start %0b",
                     beats_out,
                     m_frm_data,
                     m_frm_erase,
                     m_frm_known,
                     m_frm_ref,
                     m_frm_start
                     ));
              if (kind_errors[5] <= 4)
                $display(
                    "      expected %h erase %h known %h ref %h start %0d (mask %h)",
                    e_data,
                    e_erase,
                    e_known,
                    e_ref,
                    e_start,
                    e_mask
                );
            end
          end
        end

        // unerased symbols against the transmitted frame
        if (m_frm_valid) begin
          integer t_defined;
          reg [2*SPC-1:0] t_shifted;
          reg [DATA_W-1:0] t_data;
          integer lane;
          code = $fscanf(truth_fd, "%h %h %d\n", t_shifted, t_data, t_defined);
          if (code != 3) begin
            report(6, "output beat without a truth line");
          end else if (t_defined != 0) begin
            for (lane = 0; lane < 2 * SPC; lane = lane + 1) begin
              if (!m_frm_erase[lane]) begin
                unerased = unerased + 1;
                if (t_shifted[lane] || distance(
                        m_frm_data[lane*20+:10], t_data[lane*20+:10]
                    ) > NOISE_LIMIT || distance(
                        m_frm_data[lane*20+10+:10], t_data[lane*20+10+:10]
                    ) > NOISE_LIMIT) begin
                  wrong = wrong + 1;
                  if (wrong <= 5) begin
                    $display(
                        "ERROR beat %0d lane %0d: unerased symbol on a slipped or shifted stretch",
                        beats_out, lane);
                  end
                end
              end
            end
          end
          beats_out = beats_out + 1;
        end
        slips = slips + frm_slip[0] + frm_slip[1];
        requests = requests + (m_slip_valid ? 1 : 0);
        decisions = decisions + (dec_we ? 1 : 0);
        misaligned_clocks = misaligned_clocks + ((misaligned != 2'b00) ? 1 : 0);
        rows = rows + 1;
      end
    end
  end

  initial begin
    integer code;
    integer f_rst;
    integer f_valid;
    integer f_seq;
    integer f_mod;
    integer f_beat;
    integer f_suspect;
    integer f_mode;
    integer f_turn;
    integer f_acq;
    reg [DATA_W-1:0] f_data;
    reg [2*SPC-1:0] f_jump;
    stim_fd   = $fopen("frm_stim.txt", "r");
    expect_fd = $fopen("frm_expect.txt", "r");
    truth_fd  = $fopen("frm_truth.txt", "r");
    if (stim_fd == 0 || expect_fd == 0 || truth_fd == 0) begin
      $display("FAIL frm_checks: vector files missing");
      $finish;
    end
    repeat (5) @(posedge clk);
    while (!$feof(
        stim_fd
    )) begin
      code = $fscanf(
          stim_fd,
          "%d %d %d %d %d %d %d %d %h %d %h\n",
          f_rst,
          f_valid,
          f_seq,
          f_mod,
          f_beat,
          f_suspect,
          f_mode,
          f_turn,
          f_data,
          f_acq,
          f_jump
      );
      if (code == 11) begin
        if (lines_in == 0) begin
          start_cycle = cycle + 1;
        end
        rst_n <= (f_rst == 0);
        s_valid <= (f_valid != 0);
        seq_state <= f_seq[3:0];
        cfg_mod <= f_mod[1:0];
        s_beat <= f_beat[12:0];
        s_suspect <= (f_suspect != 0);
        s_mode <= (f_mode != 0);
        s_turn <= f_turn[3:0];
        s_data <= f_data;
        acq_restart <= (f_acq != 0);
        s_jump <= f_jump;
        lines_in = lines_in + 1;
        @(posedge clk);
      end else if (code > 0) begin
        $display("FAIL frm_checks: unparsed stimulus line");
        $finish;
      end
    end
    s_valid <= 1'b0;
    repeat (4) @(posedge clk);
    if (rows != lines_in || lines_in == 0) begin
      errors = errors + 1;
      $display("ERROR: %0d stimulus lines, %0d compared", lines_in, rows);
    end
    if (wrong != 0) begin
      errors = errors + 1;
    end
    $display(
        "frm_checks mismatches: status %0d, slips %0d, confirmations %0d, misaligned %0d, decisions %0d, beats %0d, truth %0d",
        kind_errors[0], kind_errors[1], kind_errors[2], kind_errors[3], kind_errors[4],
        kind_errors[5], kind_errors[6]);
    $display(
        "frm_checks: %0d beats out, %0d unerased symbols, %0d on a slipped or shifted stretch, %0d slips, %0d turn requests, %0d slot decisions, %0d clocks misaligned",
        beats_out, unerased, wrong, slips, requests, decisions, misaligned_clocks);
    if (errors == 0 && slips > 0 && requests > 0 && misaligned_clocks > 0 && unerased > 0) begin
      $display("PASS frm_checks: %0d clocks equal to the model, SPC=%0d", rows, SPC);
    end else begin
      $display("FAIL frm_checks: %0d errors", errors);
    end
    $finish;
  end

endmodule
