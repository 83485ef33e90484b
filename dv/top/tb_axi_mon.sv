// LLR stream monitor: packing rules, erasures and statistics
module tb_axi_mon #(
    parameter int SPC = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tvalid,
    input logic [SPC*2*6*5-1:0] tdata,
    input logic [      2*SPC:0] tuser
);

  localparam int Slots = 6;
  localparam int LlrWidth = 5;
  localparam int LlrMax = 15;
  localparam int ModUnknown = 3;
  localparam int ReportLimit = 10;

  // TVALID comes from a register behind the unit's own reset copy, so it can
  // stay high for two edges after rst_n falls.
  localparam int ResetLag = 2;

  int modulation = ModUnknown;
  bit expect_erased = 0;

  longint beats = 0;
  longint erased = 0;
  longint unerased = 0;
  longint frame_starts = 0;
  int violations = 0;
  int reset_clocks = 0;

  // Before the first reset the state is random, so beats mean nothing yet.
  bit released = 0;

  int dump = 0;
  string dump_path;

  initial begin
    if ($value$plusargs("llr_dump=%s", dump_path)) begin
      dump = $fopen(dump_path, "w");
      if (dump == 0) $display("axi ERROR: cannot open %s", dump_path);
    end
  end

  function automatic void violation(string text);
    violations++;
    if (violations <= ReportLimit) $display("axi ERROR @%0t: %s", $time, text);
  endfunction

  function automatic void clear_stats();
    beats = 0;
    erased = 0;
    unerased = 0;
    frame_starts = 0;
  endfunction

  function automatic int bits_per_dimension(int mod_code);
    case (mod_code)
      0: return 1;
      1: return 2;
      2: return 3;
      default: return Slots / 2;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) reset_clocks++;
    else reset_clocks = 0;

    if (rst_n) released = 1;

    if (reset_clocks > ResetLag && tvalid) violation("TVALID high in reset");

    if (tvalid && released) begin
      beats++;
      if (tuser[0]) frame_starts++;
      if (dump != 0) $fdisplay(dump, "%h %h", tuser, tdata);
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < SPC; lane++) begin
          int symbol;
          bit erasure;
          bit [Slots*LlrWidth-1:0] llrs;
          symbol = pol * SPC + lane;
          erasure = tuser[1+symbol];
          llrs = tdata[symbol*Slots*LlrWidth+:Slots*LlrWidth];
          if (erasure) begin
            erased++;
            if (llrs != '0)
              violation($sformatf("erased symbol pol %0d lane %0d has LLRs %h", pol, lane, llrs));
          end else begin
            unerased++;
            if (expect_erased)
              violation($sformatf(
                        "unerased symbol pol %0d lane %0d while erasure expected", pol, lane));
          end
          for (int slot = 0; slot < Slots; slot++) begin
            logic signed [LlrWidth-1:0] llr;
            llr = llrs[slot*LlrWidth+:LlrWidth];
            if (llr < -LlrMax)
              violation($sformatf(
                        "LLR %0d out of range, pol %0d lane %0d slot %0d", llr, pol, lane, slot));
            if (!erasure && modulation != ModUnknown && slot >= 2 * bits_per_dimension(
                    modulation
                ) && llr != 0)
              violation($sformatf("unused slot %0d nonzero, pol %0d lane %0d", slot, pol, lane));
          end
        end
      end
    end
  end

  final begin
    if (dump != 0) $fclose(dump);
  end

endmodule
