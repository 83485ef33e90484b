// File-driven ADC model with idle beats
module tb_adc #(
    parameter int SPC = 8
) (
    input  logic               clk,
    output logic               adc_valid,
    output logic [2*SPC*8-1:0] adc_xi,
    output logic [2*SPC*8-1:0] adc_xq,
    output logic [2*SPC*8-1:0] adc_yi,
    output logic [2*SPC*8-1:0] adc_yq
);

  localparam int BusWidth = 2 * SPC * 8;

  localparam int SourceOff = 0;
  localparam int SourceZero = 1;
  localparam int SourceNoise = 2;
  localparam int SourceFile = 3;

  int source = SourceOff;
  int amplitude = 64;
  int gap_percent = 0;
  int beats = 0;
  longint clips[4] = '{0, 0, 0, 0};
  bit at_eof = 0;

  string path;
  int file = 0;
  int line_number = 0;

  logic [BusWidth-1:0] next_xi, next_xq, next_yi, next_yq;
  bit next_valid;

  initial begin
    adc_valid = 0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    if ($value$plusargs("adc_gap=%d", gap_percent)) $display("adc: %0d%% idle beats", gap_percent);
  end

  function automatic void open_file();
    if (file != 0) $fclose(file);
    file = 0;
    at_eof = 0;
    line_number = 0;
    if (!$value$plusargs("vec=%s", path)) begin
      $display("adc ERROR: no +vec= file given");
      at_eof = 1;
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("adc ERROR: cannot open %s", path);
      at_eof = 1;
    end
  endfunction

  // One clock per line, "valid XI XQ YI YQ" with hex buses, sample 0 in the
  // low byte. Lines starting with # are comments.
  function automatic bit read_beat();
    string text;
    int valid_field;
    int fields;
    while (file != 0) begin
      if ($feof(file)) begin
        at_eof = 1;
        return 0;
      end
      text = "";
      void'($fgets(text, file));
      line_number++;
      if (text.len() == 0) continue;
      if (text[0] == "#" || text[0] == "\n") continue;
      fields = $sscanf(text, "%d %h %h %h %h", valid_field, next_xi, next_xq, next_yi, next_yq);
      if (fields != 5 || valid_field < 0 || valid_field > 1) begin
        $display("adc ERROR: %s:%0d unparsed line", path, line_number);
        $fatal(1);
      end
      next_valid = valid_field[0];
      return 1;
    end
    at_eof = 1;
    return 0;
  endfunction

  function automatic logic [BusWidth-1:0] noise_word();
    logic [BusWidth-1:0] word;
    int value;
    for (int k = 0; k < 2 * SPC; k++) begin
      value = 0;
      for (int term = 0; term < 4; term++)
      value += int'($urandom_range(2 * amplitude, 0)) - amplitude;
      value = value / 2;
      if (value > 127) value = 127;
      if (value < -128) value = -128;
      word[8*k+:8] = value[7:0];
    end
    return word;
  endfunction

  function automatic int clipped_codes(logic [BusWidth-1:0] word);
    int count = 0;
    for (int k = 0; k < 2 * SPC; k++) if (word[8*k+:8] == 8'h80 || word[8*k+:8] == 8'h7f) count++;
    return count;
  endfunction

  function automatic void present(logic [BusWidth-1:0] xi, logic [BusWidth-1:0] xq,
                                  logic [BusWidth-1:0] yi, logic [BusWidth-1:0] yq);
    adc_valid <= 1;
    adc_xi <= xi;
    adc_xq <= xq;
    adc_yi <= yi;
    adc_yq <= yq;
    beats++;
    clips[0] += clipped_codes(xi);
    clips[1] += clipped_codes(xq);
    clips[2] += clipped_codes(yi);
    clips[3] += clipped_codes(yq);
  endfunction

  function automatic void set_source(int new_source, int new_amplitude);
    source = new_source;
    amplitude = new_amplitude;
    if (source == SourceFile) open_file();
  endfunction

  always @(posedge clk) begin
    adc_valid <= 0;
    if (gap_percent == 0 || int'($urandom_range(99, 0)) >= gap_percent) begin
      case (source)
        SourceZero: present('0, '0, '0, '0);
        SourceNoise: present(noise_word(), noise_word(), noise_word(), noise_word());
        SourceFile:
        if (!at_eof && read_beat() && next_valid) present(next_xi, next_xq, next_yi, next_yq);
        default: ;
      endcase
    end
  end

endmodule
