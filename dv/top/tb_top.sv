// Dannevirke-DSP top-level testbench
`timescale 1ns / 1ps

module tb_top;

  parameter int SPC = 8;
  parameter int NFFT = 32;
  parameter int CDC_EN = 1;
  parameter int QAM64_EN = 1;
  parameter int SNAP_EN = 1;

  localparam int AdcWidth = 2 * SPC * 8;
  localparam int LlrBusWidth = SPC * 2 * 6 * 5;

  // firmware request kinds, same encoding as tb_fw.cpp
  localparam int ReqDone = 0;
  localparam int ReqWrite = 1;
  localparam int ReqRead = 2;
  localparam int ReqWait = 3;
  localparam int ReqReset = 4;
  localparam int ReqAdc = 5;
  localparam int ReqQuery = 6;
  localparam int ReqSet = 7;
  localparam int ReqLimit = 8;

  localparam int ApbOk = 0;
  localparam int ApbSlverr = 1;
  localparam int ApbTimeout = 2;

  import "DPI-C" context function int tb_fw_load(input string path);
  import "DPI-C" context function void tb_fw_next(
    input  int data,
    input  int status,
    output int kind,
    output int arg0,
    output int arg1,
    output int arg2
  );
  import "DPI-C" context function int tb_model_failures();

  // clock, 600 MHz
  logic clk = 0;
  always #0.833 clk = ~clk;

  // rst_n falls shortly after time 0, so the synchronizer sees a real assertion
  logic rst_n = 1;

  logic adc_valid;
  logic [AdcWidth-1:0] adc_xi, adc_xq, adc_yi, adc_yq;

  logic apb_psel = 0;
  logic apb_penable = 0;
  logic apb_pwrite = 0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic axis_tvalid;
  logic [LlrBusWidth-1:0] axis_tdata;
  logic [2*SPC:0] axis_tuser;
  logic irq;

  dvk_top #(
      .SPC(SPC),
      .NFFT(NFFT),
      .CDC_EN(CDC_EN),
      .QAM64_EN(QAM64_EN),
      .SNAP_EN(SNAP_EN)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_prdata(apb_prdata),
      .s_apb_pready(apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .m_axis_tvalid(axis_tvalid),
      .m_axis_tdata(axis_tdata),
      .m_axis_tuser(axis_tuser),
      .irq(irq)
  );

  tb_adc #(
      .SPC(SPC)
  ) u_adc (
      .clk(clk),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq)
  );

  tb_axi_mon #(
      .SPC(SPC)
  ) u_axi_mon (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(axis_tvalid),
      .tdata(axis_tdata),
      .tuser(axis_tuser)
  );

  // watchdog
  longint clocks = 0;
  longint max_clocks = 2000000;
  int pready_high_clocks = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (apb_pready) pready_high_clocks <= pready_high_clocks + 1;
    if (clocks == max_clocks) begin
      $display("FAIL watchdog: no end after %0d clocks", max_clocks);
      $fatal(1);
    end
  end

  // per-clock bus trace, printed mid-clock
  bit apb_trace = 0;
  initial apb_trace = $test$plusargs("apb_trace");

  always @(negedge clk) begin
    if (apb_trace)
      $display(
          "apb clock %0d rst_n %b psel %b penable %b pwrite %b paddr %03x pready %b pslverr %b prdata %08x",
          clocks,
          rst_n,
          apb_psel,
          apb_penable,
          apb_pwrite,
          apb_paddr,
          apb_pready,
          apb_pslverr,
          apb_prdata
      );
  end

  // APB3 master
  int apb_wait_limit = 64;
  int apb_waits = 0;
  longint apb_done_clock = 0;
  logic [31:0] apb_rdata = '0;
  bit apb_open = 0;

  task automatic apb_transfer(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                              output logic [31:0] rdata, output int status);
    int waits;
    apb_open = 1;
    apb_psel <= 1;
    apb_penable <= 0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1;
    waits = 0;
    @(posedge clk);
    while (!apb_pready && waits < apb_wait_limit) begin
      waits++;
      @(posedge clk);
    end
    rdata = apb_prdata;
    apb_rdata = apb_prdata;
    apb_waits = waits;
    apb_done_clock = clocks;
    if (!apb_pready) status = ApbTimeout;
    else if (apb_pslverr) status = ApbSlverr;
    else status = ApbOk;
  endtask

  // The bus goes idle only when the firmware lets time pass. Under Verilator
  // the clear of PSEL at the end of one transfer won over the set of the next
  // setup phase in the same time step, so PSEL is written once per step.
  task automatic apb_idle();
    if (apb_open) begin
      apb_psel <= 0;
      apb_penable <= 0;
      apb_open = 0;
    end
  endtask

  function automatic int query(int what);
    case (what)
      0: return int'(irq);
      1: return int'(u_axi_mon.beats);
      2: return int'(u_axi_mon.erased);
      3: return int'(u_axi_mon.unerased);
      4: return int'(u_axi_mon.frame_starts);
      5: return u_axi_mon.violations;
      6: return int'(clocks);
      7: return int'(apb_pready);
      8: return int'(axis_tvalid);
      9: return u_adc.beats;
      10: return int'(u_adc.at_eof);
      11: return pready_high_clocks;
      12: return apb_waits;
      13: return int'(apb_done_clock);
      14: return int'(apb_rdata);
      15, 16, 17, 18: return int'(u_adc.clips[what-15]);
      19: return tb_model_failures();
      default: return 0;
    endcase
  endfunction

  function automatic void set(int what, int value);
    case (what)
      0: u_axi_mon.modulation = value;
      1: u_axi_mon.expect_erased = value[0];
      2: u_axi_mon.clear_stats();
      3: u_adc.gap_percent = value;
      4: u_adc.open_file();
      default: ;
    endcase
  endfunction

  // firmware loop
  string fw_path;
  int fw_errors = -1;

  initial begin
    int kind, arg0, arg1, arg2;
    int data, status;
    logic [31:0] rdata;
    int reset_clocks;

    void'($value$plusargs("max_clocks=%d", max_clocks));
    if (!$value$plusargs("fw=%s", fw_path)) begin
      $display("FAIL no +fw= firmware given");
      $fatal(1);
    end
    if (tb_fw_load(fw_path) != 0) begin
      $display("FAIL firmware %s did not load", fw_path);
      $fatal(1);
    end

    // power-on reset
    reset_clocks = 8;
    void'($value$plusargs("reset_clocks=%d", reset_clocks));
    #0.1 rst_n = 0;
    repeat (reset_clocks) @(posedge clk);
    rst_n <= 1;

    data   = 0;
    status = 0;
    forever begin
      tb_fw_next(data, status, kind, arg0, arg1, arg2);
      data   = 0;
      status = 0;
      case (kind)
        ReqDone: begin
          apb_idle();
          fw_errors = arg0;
          break;
        end
        ReqWrite: begin
          apb_transfer(1, arg0[11:0], arg1, rdata, status);
          data = int'(rdata);
        end
        ReqRead: begin
          apb_transfer(0, arg0[11:0], 0, rdata, status);
          data = int'(rdata);
        end
        ReqWait: begin
          apb_idle();
          repeat (arg0) @(posedge clk);
        end
        ReqReset: rst_n <= arg0[0];
        ReqAdc:   u_adc.set_source(arg0, arg1);
        ReqQuery: data = query(arg0);
        ReqSet:   set(arg0, arg1);
        ReqLimit: apb_wait_limit = arg0;
        default: begin
          $display("FAIL unknown firmware request %0d", kind);
          $fatal(1);
        end
      endcase
    end

    // let the monitors see the last beats
    repeat (4) @(posedge clk);
    $display(
        "firmware errors %0d, stream violations %0d, scoreboard mismatches %0d, clocks %0d, LLR beats %0d",
        fw_errors, u_axi_mon.violations, tb_model_failures(), clocks, u_axi_mon.beats);
    if (fw_errors == 0 && u_axi_mon.violations == 0 && tb_model_failures() == 0)
      $display("PASS %s", fw_path);
    else begin
      $display("FAIL %s", fw_path);
      $fatal(1);
    end
    $finish;
  end

endmodule
