// Stream rules of dvk_cpr, bound into the unit
module dvk_cpr_sva #(
    parameter integer SPC = 8
) (
    input wire clk,
    input wire rst_n,
    input wire acq_restart,
    input wire s_sym_valid,
    input wire [12:0] s_sym_beat,
    input wire [1:0] s_tb_sync,
    input wire pilots_reg,
    input wire m_sym_valid,
    input wire [12:0] m_sym_beat,
    input wire m_sym_mode,
    input wire [2*SPC-1:0] m_sym_jump,
    input wire [1:0] pa_mode,
    input wire m_dec_valid,
    input wire [12:0] m_dec_beat,
    input wire m_res_valid,
    input wire [1:0] mod_reg,
    input wire wj_en_reg,
    input wire [4:0] wj_thr_reg
);

  // From power-up the unit's state is random until it has applied reset, at
  // the edge after the first edge with rst_n low, so the checks start after it.
  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  localparam integer BEATS = 8192 / SPC;

  // pilot-aided delay and mode window (CPR chapter, Mode tag and latency)
  localparam integer AHEAD = (319 + SPC - 1) / SPC;
  localparam integer SYNC_RUN = (640 + SPC - 1) / SPC + 2 * AHEAD;
  localparam integer PA_LAT = 35 + ($clog2(SPC) + 1) / 2;

  reg rst_q;
  reg sym_seen;
  reg dec_seen;
  reg in_seen;
  reg [12:0] sym_last;
  reg [12:0] dec_last;
  reg [12:0] in_last;
  wire clear = !rst_q || acq_restart;

  function automatic [12:0] next_beat(input [12:0] beat);
    next_beat = (beat == BEATS - 1) ? 13'd0 : beat + 13'd1;
  endfunction

  // valid beats in a row that arrived with both sync bits set
  integer sync_run;
  // a beat takes the timebase of the second clock after it is presented,
  // behind the input scale's product register
  reg sym_valid_q;
  reg sym_valid_q2;
  always @(posedge clk) begin
    sym_valid_q  <= !clear && s_sym_valid;
    sym_valid_q2 <= !clear && sym_valid_q;
  end
  wire sync_beat = sym_valid_q2 && (s_tb_sync == 2'b11);
  wire sync_window = sync_beat && (sync_run + 1 >= SYNC_RUN);

  reg [PA_LAT-1:0] sync_window_pipe;

  always @(posedge clk) begin
    if (clear) begin
      sync_run <= 0;
    end else if (sym_valid_q2) begin
      sync_run <= sync_beat ? sync_run + 1 : 0;
    end
    sync_window_pipe <= {sync_window_pipe[PA_LAT-2:0], sync_window};
  end

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (clear) begin
      sym_seen <= 1'b0;
      dec_seen <= 1'b0;
      in_seen  <= 1'b0;
    end else begin
      if (m_sym_valid) begin
        sym_seen <= 1'b1;
        sym_last <= m_sym_beat;
      end
      if (m_dec_valid) begin
        dec_seen <= 1'b1;
        dec_last <= m_dec_beat;
      end
      if (s_sym_valid) begin
        in_seen <= 1'b1;
        in_last <= s_sym_beat;
      end
    end
  end

  // residual phase travels with the blind output beat
  a_res_with_sym :
  assert property (@(posedge clk) disable iff (!reset_applied) (m_sym_valid && !pilots_reg) |-> m_res_valid);
  a_no_res_alone :
  assert property (@(posedge clk) disable iff (!reset_applied) (!m_sym_valid && !pilots_reg) |-> !m_res_valid);

  // mode tag
  a_mode_blind :
  assert property (@(posedge clk) disable iff (!reset_applied) (m_sym_valid && !pilots_reg) |-> (m_sym_mode == 1'b0));
  a_mode_sync :
  assert property (@(posedge clk) disable iff (!reset_applied)
      (m_sym_valid && m_sym_mode) |-> sync_window_pipe[PA_LAT-1]);

  // a pilot-aided beat has no winner jump, and pa_mode follows the tag
  a_jump_blind_only :
  assert property (@(posedge clk) disable iff (!reset_applied)
      (m_sym_valid && m_sym_mode) |-> (m_sym_jump == '0));
  a_pa_mode :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      m_sym_valid |=> (pa_mode == {2{$past(
      m_sym_mode
  )}}));

  // nothing valid right after reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> ##2 (!m_sym_valid && !m_dec_valid));

  // reset clears the registered CPR_CTRL (CPR chapter, Winner-jump flag)
  a_wj_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 (!wj_en_reg && (wj_thr_reg == 5'd0)));

  // beat numbers count up by one per valid beat and start at zero
  a_sym_first :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) (m_sym_valid && !sym_seen) |-> (m_sym_beat == 13'd0));
  a_sym_next :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      (m_sym_valid && sym_seen) |-> (m_sym_beat == next_beat(
      sym_last
  )));
  a_dec_first :
  assert property (@(posedge clk) disable iff (!reset_applied || clear) (m_dec_valid && !dec_seen) |-> (m_dec_beat == 13'd0));
  a_dec_next :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      (m_dec_valid && dec_seen) |-> (m_dec_beat == next_beat(
      dec_last
  )));

  // input contract
  a_in_next :
  assert property (@(posedge clk) disable iff (!reset_applied || clear)
      (s_sym_valid && in_seen) |-> (s_sym_beat == next_beat(
      in_last
  )));

  // each modulation with and without MODE.PILOTS, on the unit's output
  c_qpsk_blind :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd0 && !pilots_reg);
  c_qpsk_pilots :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd0 && pilots_reg);
  c_16qam_blind :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd1 && !pilots_reg);
  c_16qam_pilots :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd1 && pilots_reg);
  c_64qam_blind :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd2 && !pilots_reg);
  c_64qam_pilots :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && mod_reg == 2'd2 && pilots_reg);
  c_pilot_aided_beat :
  cover property (@(posedge clk) disable iff (!reset_applied) m_sym_valid && m_sym_mode);

endmodule

// Input scale of dvk_cpr: gain register, its updates and the saturated product
module dvk_cpr_scale_sva #(
    parameter integer SPC = 8
) (
    input wire clk,
    input wire init,
    input wire [3:0] seq_state,
    input wire s_sym_valid,
    input wire s_sym_suspect,
    input wire [4*SPC*10-1:0] s_sym_data,
    input wire [4*SPC*10-1:0] m_sym_data,
    input wire [27:0] m_scale,
    input wire [19:0] round_x,
    input wire [19:0] round_y,
    input wire below_x,
    input wire below_y
);

  localparam integer PARTS = 4 * SPC;
  localparam integer BLOCK = 16384 / SPC;
  localparam integer APPLY = 15;

  reg reset_seen = 1'b0;
  reg reset_applied = 1'b0;

  always @(posedge clk) begin
    if (init) reset_seen <= 1'b1;
    if (reset_seen) reset_applied <= 1'b1;
  end

  // restarts and closing beats, counted here from the ports
  reg signal_q;
  always @(posedge clk) signal_q <= (seq_state == 4'd1);
  wire restart = init || ((seq_state == 4'd1) && !signal_q);
  wire counted = s_sym_valid && !s_sym_suspect && !restart;

  integer count;
  wire closing = counted && (count == BLOCK - 1);
  reg [APPLY-1:0] pending;
  reg [APPLY-1:0] halve;

  always @(posedge clk) begin
    if (restart) begin
      count   <= 0;
      pending <= '0;
      halve   <= '0;
    end else begin
      if (counted) count <= (count == BLOCK - 1) ? 0 : count + 1;
      pending <= {pending[APPLY-2:0], closing};
      halve   <= {halve[APPLY-2:0], closing && (seq_state == 4'd9)};
    end
  end

  function automatic [13:0] limited(input [19:0] value, input below);
    limited = (below || value > 20'd16383) ? 14'd16383 : value[13:0];
  endfunction

  function automatic [13:0] stepped(input [13:0] held, input [13:0] measure, input half);
    logic [14:0] sum;
    sum = {1'b0, held} + {1'b0, measure} + 15'd1;
    stepped = half ? sum[14:1] : measure;
  endfunction

  // x * a_p + 2048, shifted by 12 and clamped to 10 bits, per part
  function automatic [PARTS*10-1:0] scaled(input [PARTS*10-1:0] data, input [27:0] scale);
    longint x;
    longint a;
    longint r;
    for (int k = 0; k < PARTS; k++) begin
      x = longint'($signed(data[k*10+:10]));
      a = longint'(scale[(k/(2*SPC))*14+:14]);
      r = (x * a + 2048) >>> 12;
      r = (r > 511) ? 511 : ((r < -512) ? -512 : r);
      scaled[k*10+:10] = r[9:0];
    end
  endfunction

  reg [PARTS*10-1:0] expected;
  reg expected_valid = 1'b0;

  always @(posedge clk) begin
    expected <= scaled(s_sym_data, m_scale);
    expected_valid <= s_sym_valid;
  end

  // a restart sets 1.0 from the next clock
  a_scale_restart :
  assert property (@(posedge clk) disable iff (!reset_applied) restart |=> (m_scale == {2{14'd4096}}));

  // the gains move only 16 clocks after a closing beat or after a restart
  a_scale_moves :
  assert property (@(posedge clk) disable iff (!reset_applied) (m_scale != $past(
      m_scale
  )) |-> ($past(
      restart
  ) || $past(
      pending[APPLY-1]
  )));

  reg [27:0] update_q;
  always @(posedge clk) begin
    update_q <= {
      stepped(m_scale[27:14], limited(round_y, below_y), halve[APPLY-1]),
      stepped(m_scale[13:0], limited(round_x, below_x), halve[APPLY-1])
    };
  end

  // The update lands exactly at the end of the 16th clock and is limited to
  // 16383, never wrapped, and a sum below 2^18 gives the limit. A block
  // closed in LOCKED moves the gain halfway from its held value.
  a_scale_limit :
  assert property (@(posedge clk) disable iff (!reset_applied)
      (pending[APPLY-1] && !restart) |=> (m_scale == update_q));

  // every part of the output is the rounded product clamped to 10 bits
  a_scale_saturates :
  assert property (@(posedge clk) disable iff (!reset_applied)
      expected_valid |-> (m_sym_data == expected));

endmodule

bind dvk_cpr_scale dvk_cpr_scale_sva #(
    .SPC(SPC)
) u_scale_sva (
    .clk(clk),
    .init(init),
    .seq_state(seq_state),
    .s_sym_valid(s_sym_valid),
    .s_sym_suspect(s_sym_suspect),
    .s_sym_data(s_sym_data),
    .m_sym_data(m_sym_data),
    .m_scale(m_scale),
    .round_x(g_pol[0].round5_reg),
    .round_y(g_pol[1].round5_reg),
    .below_x(g_pol[0].small5_reg),
    .below_y(g_pol[1].small5_reg)
);
