// Formal harness for the gearbox: sequence-numbered samples against a counting reference
module gearbox_formal #(
    parameter integer SPC = 4,
    parameter integer TAG_W = 6,
    parameter integer NO_DROP = 0,
    parameter integer CNT_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire s_valid,
    input wire [CNT_W-1:0] s_count,
    input wire s_parity,
    input wire [(2*SPC+1)*TAG_W-1:0] filler
);

  localparam integer OUT_N = 2 * SPC;
  localparam integer IN_N = 2 * SPC + 1;
  localparam integer CAP = 4 * SPC;
  localparam integer OCC_W = $clog2(CAP + IN_N + 1);

  reg init_reg = 1'b1;
  reg [TAG_W-1:0] seq_reg;
  reg [OCC_W-1:0] ref_occ_reg;
  reg ref_aligned_reg;
  reg [TAG_W-1:0] head_reg;
  reg ref_emit_reg;
  reg ref_drop_reg;
  reg [TAG_W-1:0] out_head_reg;

  wire m_valid;
  wire [OUT_N*TAG_W-1:0] m_data;
  wire overflow;

  // numbered samples, filler beyond the count
  reg [IN_N*TAG_W-1:0] s_data;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < IN_N; lane = lane + 1) begin
      if (lane < s_count) begin
        s_data[lane*TAG_W+:TAG_W] = seq_reg + lane[TAG_W-1:0];
      end else begin
        s_data[lane*TAG_W+:TAG_W] = filler[lane*TAG_W+:TAG_W];
      end
    end
  end

  dvk_rsm_gearbox #(
      .SPC   (SPC),
      .ITEM_W(TAG_W),
      .CNT_W (CNT_W)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .s_valid (s_valid),
      .s_count (s_count),
      .s_data  (s_data),
      .s_parity(s_parity),
      .m_valid (m_valid),
      .m_data  (m_data),
      .overflow(overflow)
  );

  // reference counts
  wire ref_skip = s_valid && !ref_aligned_reg && s_parity && (s_count != 0);
  wire [OCC_W-1:0] ref_in = s_valid ? s_count - ref_skip : 0;
  wire [OCC_W-1:0] ref_total = ref_occ_reg + ref_in;
  wire ref_emit = ref_total >= OUT_N;
  wire [OCC_W-1:0] ref_remain = ref_emit ? ref_total - OUT_N : ref_total;
  wire ref_drop = ref_remain > CAP;
  wire [TAG_W-1:0] head_now = (ref_occ_reg == 0) ? seq_reg + ref_skip : head_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (!rst_n || flush) begin
      ref_occ_reg <= 0;
      ref_aligned_reg <= 1'b0;
      ref_emit_reg <= 1'b0;
      ref_drop_reg <= 1'b0;
    end else begin
      ref_occ_reg <= ref_drop ? ref_remain - 2 : ref_remain;
      if (s_valid && s_count != 0) ref_aligned_reg <= 1'b1;
      ref_emit_reg <= ref_emit;
      ref_drop_reg <= ref_drop;
    end
    if (!rst_n) begin
      seq_reg <= 0;
    end else if (s_valid) begin
      seq_reg <= seq_reg + s_count;
    end
    head_reg <= ref_emit ? head_now + OUT_N : head_now;
    out_head_reg <= head_now;
  end

  // environment
  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (s_valid) assume (s_count >= OUT_N - 1 && s_count <= OUT_N + 1);
    if (NO_DROP != 0) assume (!ref_drop || !rst_n || flush);
  end

  // properties
  integer out_lane;
  always @(*) begin
    if (!init_reg) begin
      assert (m_valid == ref_emit_reg);
      assert (overflow == ref_drop_reg);
      assert (ref_occ_reg <= CAP);
      assert (!overflow || m_valid);
      if (NO_DROP != 0 && m_valid) begin
        for (out_lane = 0; out_lane < OUT_N; out_lane = out_lane + 1) begin
          assert (m_data[out_lane*TAG_W+:TAG_W] == out_head_reg + out_lane[TAG_W-1:0]);
        end
      end
    end
  end

endmodule
