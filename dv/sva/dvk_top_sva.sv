// Port protocol checks bound to dvk_top
module dvk_top_sva (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic m_axis_tvalid,
    input logic irq
);

  // reset
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("PREADY high while rst_n is low");

  a_pready_low_to_r3 :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_apb_pready [* 4])
  else $error("PREADY high before R4");

  // TVALID and irq come from registers behind the units' own reset copy, so
  // they follow rst_n two edges late, and stay low up to R4 and R3.
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 !m_axis_tvalid [* 4])
  else $error("TVALID high within reset or before R4");

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 !irq [* 3])
  else $error("irq high within reset or before R3");

  // one wait state, so PREADY is low in the setup clock and the first access clock
  a_pready_low_in_setup :
  assert property (@(posedge clk) s_apb_psel && !s_apb_penable |-> !s_apb_pready)
  else $error("PREADY high in a setup phase");

  a_pready_low_first_access :
  assert property (@(posedge clk) s_apb_psel && !s_apb_penable ##1 s_apb_psel && s_apb_penable |->
                   !s_apb_pready)
  else $error("PREADY high in the first access clock");

  // the testbench's own APB3 master
  a_master_enable_with_select :
  assert property (@(posedge clk) s_apb_penable |-> s_apb_psel)
  else $error("PENABLE high without PSEL");

  a_master_setup_first :
  assert property (@(posedge clk) $rose(s_apb_penable) |-> $past(s_apb_psel && !s_apb_penable))
  else $error("access phase without a setup phase");

  wire [44:0] apb_request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata};

  a_master_hold_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && !s_apb_pready |=>
                   s_apb_psel && s_apb_penable && $stable(
      apb_request
  ))
  else $error("access phase changed before PREADY");

endmodule

bind dvk_top dvk_top_sva u_dvk_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .m_axis_tvalid(m_axis_tvalid),
    .irq(irq)
);
