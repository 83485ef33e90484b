// Formal harness: every word of a build carries the build's tag, so a mixed
// bank copy shows as unequal words
module cdc_bank_formal (
    input wire clk,
    input wire rst_n,
    input wire wr_valid,
    input wire wr_first
);

  localparam integer NFFT = 16;
  localparam integer LANES = 4;
  localparam integer TAG_W = 4;
  localparam integer GROUPS = NFFT / LANES;

  reg init_reg = 1'b1;
  reg [TAG_W-1:0] tag_reg = {TAG_W{1'b0}};
  reg [1:0] count_reg = 2'd0;
  reg valid_q_reg = 1'b0;

  wire [TAG_W-1:0] tag_now = (wr_valid && wr_first) ? tag_reg + 1'b1 : tag_reg;
  wire [NFFT*TAG_W-1:0] m_coef;
  wire m_bank;
  wire bank_valid;
  wire [TAG_W-1:0] active_span;

  dvk_cdc_bank #(
      .NFFT  (NFFT),
      .LANES (LANES),
      .COEF_W(TAG_W),
      .SPAN_W(TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_first   (wr_first),
      .wr_data    ({LANES{tag_now}}),
      .wr_span    (tag_now),
      .m_coef     (m_coef),
      .m_bank     (m_bank),
      .bank_valid (bank_valid),
      .active_span(active_span)
  );

  // harness state
  always @(posedge clk) begin
    init_reg <= 1'b0;
    valid_q_reg <= bank_valid;
    if (!rst_n) begin
      count_reg <= 2'd0;
    end else if (wr_valid) begin
      tag_reg   <= tag_now;
      count_reg <= wr_first ? 2'd1 : count_reg + 2'd1;
    end
  end

  // the generator starts in reset and flags the first group of every build
  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end
    if (wr_valid && count_reg == 2'd0) begin
      assume (wr_first);
    end
  end

  // one build in every registered bank copy, and its span with it
  integer k;
  always @(posedge clk) begin
    if (!init_reg && rst_n && bank_valid && valid_q_reg) begin
      for (k = 1; k < NFFT; k = k + 1) begin
        assert (m_coef[k*TAG_W+:TAG_W] == m_coef[TAG_W-1:0]);
      end
    end
  end

endmodule
