// FFT and IFFT driven from vector files, outputs written for the checker
module tb_cdc_fft;

  parameter integer NFFT = 32;
  parameter integer FRAMES = 256;

  localparam integer DATA_W = 15;
  localparam integer BUS_W = NFFT * 2 * DATA_W;
  localparam integer LATENCY = 4 * $clog2(NFFT);
  localparam integer WATCHDOG = FRAMES + LATENCY + 100;

  reg clk = 1'b0;
  reg [BUS_W-1:0] fwd_mem[0:FRAMES-1];
  reg [BUS_W-1:0] inv_mem[0:FRAMES-1];
  reg [BUS_W-1:0] fwd_in;
  reg [BUS_W-1:0] inv_in;
  wire [BUS_W-1:0] fwd_out;
  wire [BUS_W-1:0] inv_out;
  integer cycle = 0;
  integer out_file;

  dvk_cdc_fft #(
      .NFFT   (NFFT),
      .INVERSE(0),
      .DATA_W (DATA_W)
  ) u_fft (
      .clk   (clk),
      .s_data(fwd_in),
      .m_data(fwd_out)
  );

  dvk_cdc_fft #(
      .NFFT   (NFFT),
      .INVERSE(1),
      .DATA_W (DATA_W)
  ) u_ifft (
      .clk   (clk),
      .s_data(inv_in),
      .m_data(inv_out)
  );

  initial begin
    $readmemh("fwd_in.hex", fwd_mem);
    $readmemh("inv_in.hex", inv_mem);
    out_file = $fopen("fft_out.txt", "w");
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    fwd_in <= (cycle < FRAMES) ? fwd_mem[cycle] : {BUS_W{1'b0}};
    inv_in <= (cycle < FRAMES) ? inv_mem[cycle] : {BUS_W{1'b0}};
    // frame f enters in clock f+1 and leaves LATENCY clocks later
    if (cycle >= LATENCY + 1 && cycle < LATENCY + 1 + FRAMES) begin
      $fwrite(out_file, "%h %h\n", fwd_out, inv_out);
    end
    if (cycle == LATENCY + 1 + FRAMES) begin
      $fclose(out_file);
      $display("tb_cdc_fft: %0d frames written", FRAMES);
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_cdc_fft: watchdog");
    end
  end

endmodule
