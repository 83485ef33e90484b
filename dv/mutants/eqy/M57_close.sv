// Closed sums of the two copies of the CPR scale when a gain load is five clocks away
module m57_close_check (
    input wire clk,
    input wire init,
    input wire [3:0] seq_state,
    input wire [1:0] cfg_mod,
    input wire s_sym_valid,
    input wire s_sym_suspect,
    input wire [319:0] s_sym_data,
    input wire s_tb_swap,
    input wire [31:0] s_dmp_sig_pow,
    input wire [31:0] s_dmp_noise_var,
    input wire [22:0] beat_power_x,
    input wire [22:0] beat_power_y
);

  wire [14:0] apply_pipe;
  wire [4:0] add_pipe;
  wire [4:0] last_pipe;
  wire close_gold;
  wire close_gate;
  wire [33:0] closed_x_gold;
  wire [33:0] closed_x_gate;
  wire [33:0] closed_y_gold;
  wire [33:0] closed_y_gate;

  // The beat powers are cut to inputs, because only the shared sums matter here.
  equiv u_equiv (
      .clk                       (clk),
      .init                      (init),
      .seq_state                 (seq_state),
      .cfg_mod                   (cfg_mod),
      .s_sym_valid               (s_sym_valid),
      .s_sym_suspect             (s_sym_suspect),
      .s_sym_data                (s_sym_data),
      .s_tb_swap                 (s_tb_swap),
      .s_dmp_sig_pow             (s_dmp_sig_pow),
      .s_dmp_noise_var           (s_dmp_noise_var),
      .\g_pol[0].beat_power      (beat_power_x),
      .\g_pol[1].beat_power      (beat_power_y),
      .apply_pipe_reg            (apply_pipe),
      .add_pipe_reg              (add_pipe),
      .last_pipe_reg             (last_pipe),
      .close_reg_gold            (close_gold),
      .close_reg_gate            (close_gate),
      .\g_pol[0].closed_reg_gold (closed_x_gold),
      .\g_pol[0].closed_reg_gate (closed_x_gate),
      .\g_pol[1].closed_reg_gold (closed_y_gold),
      .\g_pol[1].closed_reg_gate (closed_y_gate)
  );

  // A load five clocks away needs equal closed sums.
  // The other checks carry a closing beat down the flag pipelines, so that the
  // induction closes in a few clocks.
  integer stage;

  always @* begin
    if (apply_pipe[9]) begin
      assert (closed_x_gold == closed_x_gate);
      assert (closed_y_gold == closed_y_gate);
    end
    for (stage = 0; stage < 5; stage = stage + 1) begin
      if (apply_pipe[stage]) begin
        assert (add_pipe[stage] && last_pipe[stage]);
      end
    end
    if (apply_pipe[5]) begin
      assert (close_gold && close_gate);
    end
    for (stage = 6; stage < 15; stage = stage + 1) begin
      if (apply_pipe[stage]) begin
        assert (closed_x_gold == closed_x_gate);
        assert (closed_y_gold == closed_y_gate);
      end
    end
    if (close_gold != close_gate) begin
      assert (apply_pipe == 15'd0);
    end
  end

endmodule
