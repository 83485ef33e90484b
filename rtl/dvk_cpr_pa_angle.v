// Phase estimate per slot for the pilot-aided mode. A running sum over the
// slot phasors gives the sum of N slots around slot k as a difference of two
// history entries, slot k itself is taken out again, and a vectoring CORDIC
// turns the result into an angle. The estimate of slot k is ready when slot
// k + b has ended.
module dvk_cpr_pa_angle #(
    parameter integer SLOTS = 1,
    parameter integer PH_W  = 12
) (
    input  wire                    clk,
    input  wire                    init,
    input  wire [             3:0] pa_len,
    input  wire                    slot_valid,
    input  wire [SLOTS*2*PH_W-1:0] slot_phasor,
    input  wire [     SLOTS*5-1:0] slot_num,
    output wire [       SLOTS-1:0] theta_valid,
    output wire [    SLOTS*16-1:0] theta,
    output wire [     SLOTS*5-1:0] theta_slot
);

  localparam integer V_W = 16;
  localparam integer HIST = 17;
  localparam integer FLAT = SLOTS + HIST;
  localparam integer STEPS = 12;
  localparam integer ANGLE_LAT = STEPS + 1;

  // window split, a value of 0 acts as 1
  wire [3:0] span = (pa_len == 4'd0) ? 4'd1 : pa_len;
  wire [3:0] ahead = span - {1'b0, span[3:1]};

  // phasors at 16 bits and their running prefix within the clock
  wire event_in = slot_valid;
  reg event_a_reg;
  reg [SLOTS*2*V_W-1:0] u_a_reg;
  reg [SLOTS*2*V_W-1:0] prefix_a_reg;
  reg [SLOTS*5-1:0] num_a_reg;

  function [2*V_W-1:0] widen;
    input [2*PH_W-1:0] value;
    begin
      widen = {
        {(V_W - PH_W) {value[2*PH_W-1]}},
        value[2*PH_W-1:PH_W],
        {(V_W - PH_W) {value[PH_W-1]}},
        value[PH_W-1:0]
      };
    end
  endfunction

  function [2*V_W-1:0] add2;
    input [2*V_W-1:0] left;
    input [2*V_W-1:0] right;
    begin
      add2 = {left[2*V_W-1:V_W] + right[2*V_W-1:V_W], left[V_W-1:0] + right[V_W-1:0]};
    end
  endfunction

  function [2*V_W-1:0] sub2;
    input [2*V_W-1:0] left;
    input [2*V_W-1:0] right;
    begin
      sub2 = {left[2*V_W-1:V_W] - right[2*V_W-1:V_W], left[V_W-1:0] - right[V_W-1:0]};
    end
  endfunction

  always @(posedge clk) begin : prefix
    integer s;
    reg [2*V_W-1:0] run;
    run = {2 * V_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      u_a_reg[s*2*V_W+:2*V_W] <= widen(slot_phasor[s*2*PH_W+:2*PH_W]);
      run = add2(run, widen(slot_phasor[s*2*PH_W+:2*PH_W]));
      prefix_a_reg[s*2*V_W+:2*V_W] <= run;
    end
    num_a_reg <= slot_num;
  end

  always @(posedge clk) begin
    if (init) begin
      event_a_reg <= 1'b0;
    end else begin
      event_a_reg <= event_in;
    end
  end

  // running sum R
  reg [2*V_W-1:0] base_reg;
  reg event_b_reg;
  reg [SLOTS*2*V_W-1:0] r_b_reg;
  reg [SLOTS*2*V_W-1:0] u_b_reg;
  reg [SLOTS*5-1:0] num_b_reg;

  always @(posedge clk) begin
    if (init) begin
      base_reg <= {2 * V_W{1'b0}};
      event_b_reg <= 1'b0;
    end else begin
      event_b_reg <= event_a_reg;
      if (event_a_reg) begin
        base_reg <= add2(base_reg, prefix_a_reg[(SLOTS-1)*2*V_W+:2*V_W]);
      end
    end
  end

  always @(posedge clk) begin : running
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      r_b_reg[s*2*V_W+:2*V_W] <= add2(base_reg, prefix_a_reg[s*2*V_W+:2*V_W]);
    end
    u_b_reg   <= u_a_reg;
    num_b_reg <= num_a_reg;
  end

  // histories of R and u, newest first
  reg  [HIST*2*V_W-1:0] r_hist_reg;
  reg  [HIST*2*V_W-1:0] u_hist_reg;
  wire [FLAT*2*V_W-1:0] r_flat;
  wire [FLAT*2*V_W-1:0] u_flat;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_flat
      assign r_flat[(SLOTS-1-s)*2*V_W+:2*V_W] = r_b_reg[s*2*V_W+:2*V_W];
      assign u_flat[(SLOTS-1-s)*2*V_W+:2*V_W] = u_b_reg[s*2*V_W+:2*V_W];
    end
  endgenerate
  assign r_flat[SLOTS*2*V_W+:HIST*2*V_W] = r_hist_reg;
  assign u_flat[SLOTS*2*V_W+:HIST*2*V_W] = u_hist_reg;

  always @(posedge clk) begin
    if (init) begin
      r_hist_reg <= {HIST * 2 * V_W{1'b0}};
      u_hist_reg <= {HIST * 2 * V_W{1'b0}};
    end else if (event_b_reg) begin
      r_hist_reg <= r_flat[0+:HIST*2*V_W];
      u_hist_reg <= u_flat[0+:HIST*2*V_W];
    end
  end

  // window ends: R of slot k-a-1 and u of slot k
  reg event_c_reg;
  reg [SLOTS*2*V_W-1:0] r_new_c_reg;
  reg [SLOTS*2*V_W-1:0] r_old_c_reg;
  reg [SLOTS*2*V_W-1:0] u_k_c_reg;
  reg [SLOTS*5-1:0] slot_c_reg;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_select
      localparam integer BACK_I = SLOTS - 1 - s;
      localparam [4:0] BACK = BACK_I[4:0];
      wire [4:0] old_at = BACK + {1'b0, span} + 5'd1;
      wire [4:0] own_at = BACK + {1'b0, ahead};
      wire [4:0] own_num = num_b_reg[s*5+:5] - {1'b0, ahead};
      always @(posedge clk) begin
        r_new_c_reg[s*2*V_W+:2*V_W] <= r_b_reg[s*2*V_W+:2*V_W];
        r_old_c_reg[s*2*V_W+:2*V_W] <= r_flat[old_at*2*V_W+:2*V_W];
        u_k_c_reg[s*2*V_W+:2*V_W] <= u_flat[own_at*2*V_W+:2*V_W];
        slot_c_reg[s*5+:5] <= own_num;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (init) begin
      event_c_reg <= 1'b0;
    end else begin
      event_c_reg <= event_b_reg;
    end
  end

  // V = R(k+b) - R(k-a-1) - u(k)
  reg [SLOTS*2*V_W-1:0] diff_d_reg;
  reg [SLOTS*2*V_W-1:0] u_k_d_reg;
  reg [SLOTS*2*V_W-1:0] v_e_reg;
  reg [SLOTS*5-1:0] slot_d_reg;
  reg [SLOTS*5-1:0] slot_e_reg;
  reg event_d_reg;
  reg event_e_reg;

  always @(posedge clk) begin : estimate
    integer k;
    for (k = 0; k < SLOTS; k = k + 1) begin
      diff_d_reg[k*2*V_W+:2*V_W] <= sub2(r_new_c_reg[k*2*V_W+:2*V_W], r_old_c_reg[k*2*V_W+:2*V_W]);
      v_e_reg[k*2*V_W+:2*V_W] <= sub2(diff_d_reg[k*2*V_W+:2*V_W], u_k_d_reg[k*2*V_W+:2*V_W]);
    end
    u_k_d_reg  <= u_k_c_reg;
    slot_d_reg <= slot_c_reg;
    slot_e_reg <= slot_d_reg;
  end

  always @(posedge clk) begin
    if (init) begin
      event_d_reg <= 1'b0;
      event_e_reg <= 1'b0;
    end else begin
      event_d_reg <= event_c_reg;
      event_e_reg <= event_d_reg;
    end
  end

  // angles
  wire event_out;

  dvk_cpr_vpipe #(
      .DEPTH(ANGLE_LAT)
  ) u_event_pipe (
      .clk (clk),
      .init(init),
      .din (event_e_reg),
      .dout(event_out)
  );

  dvk_delay #(
      .WIDTH(SLOTS * 5),
      .DEPTH(ANGLE_LAT)
  ) u_slot_pipe (
      .clk (clk),
      .din (slot_e_reg),
      .dout(theta_slot)
  );

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_cordic
      // the magnitude is not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire [V_W+2:0] magnitude;
      /* verilator lint_on UNUSEDSIGNAL */

      dvk_ted_cordic #(
          .IN_W (V_W),
          .XY_W (V_W + 3),
          .STEPS(STEPS)
      ) u_cordic (
          .clk      (clk),
          .in_re    (v_e_reg[s*2*V_W+:V_W]),
          .in_im    (v_e_reg[s*2*V_W+V_W+:V_W]),
          .magnitude(magnitude),
          .angle    (theta[s*16+:16])
      );
    end
  endgenerate

  assign theta_valid = {SLOTS{event_out}};

endmodule
