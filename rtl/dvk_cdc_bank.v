// Two coefficient banks for the bank multiply. The generator writes only the
// inactive bank, LANES coefficients per write in bin order, and the banks swap
// in the clock that writes the last group. A registered copy of the active
// bank feeds the multipliers, so a beat never sees two banks.
module dvk_cdc_bank #(
    parameter integer NFFT   = 32,
    parameter integer LANES  = 4,
    parameter integer COEF_W = 32,
    parameter integer SPAN_W = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    wr_valid,
    input  wire                    wr_first,
    input  wire [LANES*COEF_W-1:0] wr_data,
    input  wire [      SPAN_W-1:0] wr_span,
    output wire [ NFFT*COEF_W-1:0] m_coef,
    output wire                    m_bank,
    output wire                    bank_valid,
    output wire [      SPAN_W-1:0] active_span
);

  localparam integer GROUPS = NFFT / LANES;
  localparam integer PTR_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer LAST_GROUP = GROUPS - 1;

  reg active_reg;
  reg valid_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [SPAN_W-1:0] span_reg;

  // write pointer, restarted by the first group of a build
  wire [PTR_W-1:0] ptr = wr_first ? {PTR_W{1'b0}} : ptr_reg;
  wire last_write = wr_valid && (ptr == LAST_GROUP[PTR_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      valid_reg <= 1'b0;
      ptr_reg <= {PTR_W{1'b0}};
      span_reg <= {SPAN_W{1'b0}};
    end else if (wr_valid) begin
      if (last_write) begin
        active_reg <= ~active_reg;
        valid_reg <= 1'b1;
        ptr_reg <= {PTR_W{1'b0}};
        span_reg <= wr_span;
      end else begin
        ptr_reg <= ptr + 1'b1;
      end
    end
  end

  // bank storage
  reg [NFFT*COEF_W-1:0] bank0_reg;
  reg [NFFT*COEF_W-1:0] bank1_reg;

  genvar k;
  generate
    for (k = 0; k < NFFT; k = k + 1) begin : g_entry
      localparam integer GROUP = k / LANES;
      localparam integer LANE = k % LANES;
      wire hit = wr_valid && (ptr == GROUP[PTR_W-1:0]);

      always @(posedge clk) begin
        if (hit && active_reg) begin
          bank0_reg[k*COEF_W+:COEF_W] <= wr_data[LANE*COEF_W+:COEF_W];
        end
        if (hit && !active_reg) begin
          bank1_reg[k*COEF_W+:COEF_W] <= wr_data[LANE*COEF_W+:COEF_W];
        end
      end
    end
  endgenerate

  // registered copy of the active bank
  reg [NFFT*COEF_W-1:0] coef_reg;
  reg bank_reg;

  always @(posedge clk) begin
    coef_reg <= active_reg ? bank1_reg : bank0_reg;
    bank_reg <= active_reg;
  end

  assign m_coef = coef_reg;
  assign m_bank = bank_reg;
  assign bank_valid = valid_reg;
  assign active_span = span_reg;

endmodule
