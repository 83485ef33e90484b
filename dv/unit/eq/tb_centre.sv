// Recentering and re-seed decisions on tap sets read from a file
`timescale 1ns / 1ps

module tb_centre;

  `include "dvk_defs.vh"

  localparam integer TAP_BUS_W = 4 * DVK_NTAP * 2 * DVK_TAP_W;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg clear = 1'b1;
  reg [1:0] algorithm = DVK_EQ_HOLD;
  reg recentre_en = 1'b0;
  reg reseed_en = 1'b0;
  reg tap_valid = 1'b0;
  reg [TAP_BUS_W-1:0] taps = '0;

  wire shift_down;
  wire shift_up;
  wire reseed_load;
  wire [4:0] reseed_point;
  wire [2:0] offset;
  wire tap_event;
  wire tap_limit;
  wire reseed_event;

  dvk_mup_centre #(
      .NTAP (DVK_NTAP),
      .TAP_W(DVK_TAP_W)
  ) u_dut (
      .clk            (clk),
      .clear          (clear),
      .algorithm      (algorithm),
      .cfg_recentre_en(recentre_en),
      .cfg_reseed_en  (reseed_en),
      .tap_valid      (tap_valid),
      .taps           (taps),
      .shift_down     (shift_down),
      .shift_up       (shift_up),
      .reseed_load    (reseed_load),
      .reseed_point   (reseed_point),
      .offset         (offset),
      .tap_event      (tap_event),
      .tap_limit      (tap_limit),
      .reseed_event   (reseed_event)
  );

  // one line per clock: algorithm, enables, valid and 120 tap parts (filter * 15 + tap, I then Q);
  // one line out per clock with the decisions and the registered outputs
  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  integer clock_count = 0;
  integer alg_code;
  integer recentre_code;
  integer reseed_code;
  integer valid_code;
  integer part_i;
  integer part_q;
  integer t;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "no +in");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "cannot open %s", out_name);

    repeat (3) @(posedge clk);
    #0.5 clear = 1'b0;

    // inputs change half a clock before the edge that takes them
    while (!$feof(
        fin
    )) begin
      code = $fscanf(fin, "%d %d %d %d", alg_code, recentre_code, reseed_code, valid_code);
      if (code != 4) break;
      for (t = 0; t < 4 * DVK_NTAP; t = t + 1) begin
        code = $fscanf(fin, "%d %d", part_i, part_q);
        if (code != 2) $fatal(1, "short stimulus line %0d", clock_count);
        taps[t*2*DVK_TAP_W+:2*DVK_TAP_W] = {part_q[DVK_TAP_W-1:0], part_i[DVK_TAP_W-1:0]};
      end
      algorithm   = alg_code[1:0];
      recentre_en = (recentre_code != 0);
      reseed_en   = (reseed_code != 0);
      tap_valid   = (valid_code != 0);
      #0.5;
      $fdisplay(fout, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", clock_count, shift_down, shift_up,
                reseed_load, reseed_point, $signed(offset), tap_event, tap_limit, reseed_event);
      @(posedge clk);
      #0.5 clock_count = clock_count + 1;
    end
    $fclose(fout);
    $finish;
  end

endmodule
