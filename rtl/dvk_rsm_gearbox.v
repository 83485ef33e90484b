// Resampler gearbox: 2P-1 to 2P+1 samples in per beat, exactly 2P out.
// Arriving samples are appended behind the held ones and the oldest 2P leave
// once 2P are present. Past CAP held samples the newest pair is dropped, so
// symbols stay whole, and the first kept sample after a flush is on-time.
module dvk_rsm_gearbox #(
    parameter integer SPC    = 8,
    parameter integer ITEM_W = 41,
    parameter integer CNT_W  = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        s_valid,
    input  wire [           CNT_W-1:0] s_count,
    input  wire [(2*SPC+1)*ITEM_W-1:0] s_data,
    input  wire                        s_parity,
    output wire                        m_valid,
    output wire [    2*SPC*ITEM_W-1:0] m_data,
    output wire                        overflow
);

  localparam integer OUT_N = 2 * SPC;
  localparam integer IN_N = 2 * SPC + 1;
  localparam integer CAP = 4 * SPC;
  localparam integer TAG_W = ITEM_W;
  localparam integer ALL_N = CAP + IN_N;
  localparam integer OCC_W = $clog2(CAP + IN_N + 1);

  localparam [OCC_W-1:0] TWO = 2;

  reg [CAP*TAG_W-1:0] buffer_reg;
  reg [OCC_W-1:0] occ_reg;
  reg aligned_reg;
  reg m_valid_reg;
  reg [OUT_N*TAG_W-1:0] m_data_reg;
  reg overflow_reg;

  reg [OCC_W-1:0] occ_next;
  reg [CAP*TAG_W-1:0] buffer_next;
  reg skip;
  reg [OCC_W-1:0] in_count;
  reg [OCC_W-1:0] total;
  reg [OCC_W-1:0] remain;
  reg emit;
  reg drop;
  // The top slot is only ever filled when its pair is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ALL_N*TAG_W-1:0] combined;
  /* verilator lint_on UNUSEDSIGNAL */

  // arrival count and alignment skip
  always @(*) begin
    skip = s_valid && !aligned_reg && s_parity && (s_count != {CNT_W{1'b0}});
    in_count = {OCC_W{1'b0}};
    if (s_valid) begin
      in_count = {{(OCC_W - CNT_W) {1'b0}}, s_count} - {{(OCC_W - 1) {1'b0}}, skip};
    end
    total = occ_reg + in_count;
    emit = total >= OUT_N[OCC_W-1:0];
    remain = emit ? total - OUT_N[OCC_W-1:0] : total;
    drop = remain > CAP[OCC_W-1:0];
    occ_next = drop ? remain - TWO : remain;
  end

  // arrival and held samples, widened to the full append range
  wire [ALL_N*TAG_W-1:0] arriving;
  wire [ALL_N*TAG_W-1:0] held;

  genvar slot;
  generate
    for (slot = 0; slot < ALL_N; slot = slot + 1) begin : g_slot
      if (slot < IN_N) begin : g_in
        assign arriving[slot*TAG_W+:TAG_W] = s_data[slot*TAG_W+:TAG_W];
      end else begin : g_in_zero
        assign arriving[slot*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      end
      if (slot < CAP) begin : g_held
        assign held[slot*TAG_W+:TAG_W] = (slot < occ_reg) ? buffer_reg[slot*TAG_W+:TAG_W] : {TAG_W{1'b0}};
      end else begin : g_held_zero
        assign held[slot*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      end
    end
  endgenerate

  // append behind the held samples
  // The shift moves whole slots, one level per bit of occ_reg, so synthesis
  // does not build a bit-granular shifter for the product occ_reg * TAG_W.
  reg [ALL_N*TAG_W-1:0] shifted;

  integer level;
  always @(*) begin
    shifted = skip ? arriving >> TAG_W : arriving;
    for (level = 0; level < OCC_W; level = level + 1) begin
      if (occ_reg[level]) begin
        shifted = shifted << ((1 << level) * TAG_W);
      end
    end
    combined = held | shifted;
    if (emit) begin
      buffer_next = combined[OUT_N*TAG_W+:CAP*TAG_W];
    end else begin
      buffer_next = combined[CAP*TAG_W-1:0];
    end
  end

  // state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      occ_reg <= {OCC_W{1'b0}};
      aligned_reg <= 1'b0;
      m_valid_reg <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      occ_reg <= occ_next;
      if (s_valid && (s_count != {CNT_W{1'b0}})) begin
        aligned_reg <= 1'b1;
      end
      m_valid_reg  <= emit;
      overflow_reg <= drop;
    end
  end

  // data
  always @(posedge clk) begin
    buffer_reg <= buffer_next;
    m_data_reg <= combined[OUT_N*TAG_W-1:0];
  end

  assign m_valid  = m_valid_reg;
  assign m_data   = m_data_reg;
  assign overflow = overflow_reg;

endmodule
