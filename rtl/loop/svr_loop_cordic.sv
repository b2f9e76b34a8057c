// Vectoring CORDIC for the carrier discriminators, one iteration a clock.
module svr_loop_cordic
  import svr_loop_pkg::*;
(
    input  logic                    clk,
    input  logic signed [NormW-1:0] x_i,
    input  logic signed [NormW-1:0] y_i,
    input  logic                    four_i,  // four quadrants, else the half plane x >= 0
    output logic signed [ ErrW-1:0] angle_o  // 2^-16 cycle
);

  localparam int unsigned Stages = CordicIters;
  localparam int unsigned GuardW = 3;
  localparam logic [AngleW-1:0] HalfCycle = AngleW'(1) << (AngleW - 1);
  localparam int unsigned RoundW = AngleW - ErrW;

  typedef logic signed [CordicW-1:0] value_t;

  value_t              x_q   [1:Stages-1];
  value_t              y_q   [1:Stages-1];
  logic   [AngleW-1:0] z_q   [1:Stages-1];
  logic                zero_q[1:Stages-1];

  // ONE ITERATION
  // y is driven to zero. A non-negative y turns the vector clockwise and
  // adds the step angle.
  function automatic void rotate(input value_t x, input value_t y, input logic [AngleW-1:0] z,
                                 input int unsigned step, output value_t x_out,
                                 output value_t y_out, output logic [AngleW-1:0] z_out);
    value_t x_part;
    value_t y_part;
    x_part = x >>> step;
    y_part = y >>> step;
    if (!y[CordicW-1]) begin
      x_out = x + y_part;
      y_out = y - x_part;
      z_out = z + CordicAngle[step];
    end else begin
      x_out = x - y_part;
      y_out = y + x_part;
      z_out = z - CordicAngle[step];
    end
  endfunction

  // PRE-ROTATION AND FIRST ITERATION
  // A vector in the left half plane is mirrored through the origin. In four
  // quadrant mode the mirror adds half a cycle, in two quadrant mode nothing.
  // The first iteration shares the clock, because its step is a plain add.
  value_t              x_start;
  value_t              y_start;
  logic   [AngleW-1:0] z_start;
  value_t              x_first;
  value_t              y_first;
  logic   [AngleW-1:0] z_first;

  always_comb begin
    logic negative;
    negative = x_i[NormW-1];
    x_start  = negative ? -(CordicW'(x_i) <<< GuardW) : (CordicW'(x_i) <<< GuardW);
    y_start  = negative ? -(CordicW'(y_i) <<< GuardW) : (CordicW'(y_i) <<< GuardW);
    z_start  = (four_i && negative) ? HalfCycle : '0;
    rotate(x_start, y_start, z_start, 0, x_first, y_first, z_first);
  end

  always_ff @(posedge clk) begin
    x_q[1]    <= x_first;
    y_q[1]    <= y_first;
    z_q[1]    <= z_first;
    zero_q[1] <= x_i == '0 && y_i == '0;
  end

  // ITERATIONS
  for (genvar stage = 1; stage < Stages - 1; stage++) begin : g_stage
    value_t              x_end;
    value_t              y_end;
    logic   [AngleW-1:0] z_end;

    always_comb begin
      rotate(x_q[stage], y_q[stage], z_q[stage], stage, x_end, y_end, z_end);
    end

    always_ff @(posedge clk) begin
      x_q[stage+1]    <= x_end;
      y_q[stage+1]    <= y_end;
      z_q[stage+1]    <= z_end;
      zero_q[stage+1] <= zero_q[stage];
    end
  end

  // LAST ITERATION AND ROUNDING
  // Only the angle of the last step is needed, so its x and y are not formed.
  logic [AngleW-1:0] z_last;
  logic [  ErrW-1:0] rounded;

  assign z_last  = y_q[Stages-1][CordicW-1] ? z_q[Stages-1] - CordicAngle[Stages-1] :
                                              z_q[Stages-1] + CordicAngle[Stages-1];
  assign rounded = ErrW'((z_last + AngleW'(1 << (RoundW - 1))) >> RoundW);

  always_ff @(posedge clk) begin
    angle_o <= zero_q[Stages-1] ? '0 : $signed(rounded);
  end

  // x_q[Stages-1] feeds only the last step's x, which is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  value_t unused_x;
  assign unused_x = x_q[Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
