// Arm powers and the phase and code lock detectors.
module svr_lock_detect
  import svr_pkg::*;
  import svr_lock_pkg::*;
#(
    parameter int unsigned Channels = 48
) (
    input logic clk,
    input logic rst_n,

    input svr_lock_stage_t                         stage_i   [LockStages],
    input svr_lock_set_t                           settings_i[  LockSets],
    input logic            [NumAccs-1:0][AccW-1:0] acc_i,                   // stage 1

    output logic [  PowW-1:0] pow_ve_o,      // stage 5
    output logic [  PowW-1:0] pow_p_o,
    output logic [  PowW-1:0] pow_vl_o,
    output logic [  PowW-1:0] fp_o,          // stage 7
    output logic [  PowW-1:0] fn_o,
    output logic [CountW-1:0] count_o,
    output logic              phase_lock_o,  // stage 10
    output logic              code_lock_o
);

  localparam int unsigned ChanAddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned Squares = 8;
  localparam int unsigned Filters = 4;
  localparam int unsigned ProductW = RatioW + PowW;
  localparam int unsigned CompareW = ProductW + 1;

  typedef enum int unsigned {
    FiltNbd   = 0,
    FiltWide  = 1,
    FiltPower = 2,
    FiltNoise = 3
  } filter_e;

  // Square k takes I (even k) or Q (odd k) of VE, P, VL and N in that order
  function automatic int unsigned square_acc(int unsigned k);
    int unsigned arm;
    unique case (k / 2)
      0: arm = int'(ArmVe);
      1: arm = int'(ArmP);
      2: arm = int'(ArmVl);
      default: arm = int'(ArmN);
    endcase
    return 2 * arm + k % 2;
  endfunction

  function automatic logic [MagW-1:0] magnitude(logic [AccW-1:0] value);
    return value[AccW-1] ? MagW'(-value) : MagW'(value);
  endfunction

  // MAGNITUDES
  logic [MagW-1:0] mag_q [Squares];
  logic [PowW-1:0] square[Squares];

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < Squares; k++) begin
      mag_q[k] <= magnitude(acc_i[square_acc(k)]);
    end
  end

  // SQUARES
  for (genvar k = 0; k < Squares; k++) begin : g_square
    svr_lock_mult #(
        .AW(MagW),
        .BW(MagW)
    ) u_square (
        .clk(clk),
        .a_i(mag_q[k]),
        .b_i(mag_q[k]),
        .p_o(square[k])
    );
  end

  // POWERS
  logic [PowW-1:0] pow_ve_q;
  logic [PowW-1:0] pow_p_q;
  logic [PowW-1:0] pow_vl_q;
  logic [PowW-1:0] pow_n_q;
  logic [PowW-1:0] nbd_q;

  always_ff @(posedge clk) begin
    pow_ve_q <= square[0] + square[1];
    pow_p_q  <= square[2] + square[3];
    pow_vl_q <= square[4] + square[5];
    pow_n_q  <= square[6] + square[7];
    nbd_q    <= square[2] - square[3];
  end

  assign pow_ve_o = pow_ve_q;
  assign pow_p_o  = pow_p_q;
  assign pow_vl_o = pow_vl_q;

  // STATE RAM
  // Read at stage 4 and written at stage 7. Live entries of one channel are
  // at least 16 clocks apart, so no entry reads a word another has in flight.
  svr_lock_det_state_t ram_rdata;
  svr_lock_det_state_t ram_wdata;
  logic                ram_we;
  logic                ram_re;

  assign ram_re = stage_i[4].valid && stage_i[4].live;

  svr_ram_2p #(
      .Depth(Channels),
      .Width($bits(svr_lock_det_state_t))
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (ram_we),
      .waddr_i(ChanAddrW'(stage_i[7].channel)),
      .wmask_i('1),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ChanAddrW'(stage_i[4].channel)),
      .rdata_o(ram_rdata)
  );

  // FILTER STEP
  // The first live dump after a reseed loads every filter with its input.
  logic [ DiffW-1:0] input_value[Filters];
  logic [ DiffW-1:0] held_value [Filters];
  logic [ DiffW-1:0] diff_q     [Filters];
  logic [ DiffW-1:0] held_q     [Filters];
  logic              seed_q;
  logic [CountW-1:0] count_q6;

  always_comb begin
    input_value[FiltNbd]   = {nbd_q[PowW-1], nbd_q};
    input_value[FiltWide]  = {1'b0, pow_p_q};
    input_value[FiltPower] = {1'b0, pow_p_q};
    input_value[FiltNoise] = {1'b0, pow_n_q};
    held_value[FiltNbd]    = {ram_rdata.fd[PowW-1], ram_rdata.fd};
    held_value[FiltWide]   = {1'b0, ram_rdata.fw};
    held_value[FiltPower]  = {1'b0, ram_rdata.fp};
    held_value[FiltNoise]  = {1'b0, ram_rdata.fn};
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < Filters; f++) begin
      diff_q[f] <= input_value[f] - held_value[f];
      held_q[f] <= held_value[f];
    end
    seed_q   <= ram_rdata.count == '0;
    count_q6 <= (ram_rdata.count == '1) ? ram_rdata.count : ram_rdata.count + 1'b1;
  end

  // FILTER UPDATE
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t              set6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ DiffW-1:0] step     [Filters];
  logic          [ DiffW-1:0] updated  [Filters];
  logic          [  PowW-1:0] filter_q [Filters];
  logic          [CountW-1:0] count_q7;

  assign set6 = settings_i[stage_i[6].set];

  always_comb begin
    for (int unsigned f = 0; f < Filters; f++) begin
      logic [ShiftW-1:0] shift;
      shift      = (f == FiltNbd || f == FiltWide) ? set6.phase_shift : set6.power_shift;
      step[f]    = seed_q ? diff_q[f] : DiffW'($signed(diff_q[f]) >>> shift);
      updated[f] = held_q[f] + step[f];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < Filters; f++) begin
      filter_q[f] <= updated[f][PowW-1:0];
    end
    count_q7 <= count_q6;
  end

  always_comb begin
    ram_we          = stage_i[7].valid && (stage_i[7].live || stage_i[7].reseed);
    ram_wdata.fd    = filter_q[FiltNbd];
    ram_wdata.fw    = filter_q[FiltWide];
    ram_wdata.fp    = filter_q[FiltPower];
    ram_wdata.fn    = filter_q[FiltNoise];
    ram_wdata.count = count_q7;
    if (stage_i[7].reseed) begin
      ram_wdata = '0;
    end
  end

  assign fp_o    = filter_q[FiltPower];
  assign fn_o    = filter_q[FiltNoise];
  assign count_o = count_q7;

  // LOCK FLAGS
  // Kept in flops, so the hysteresis can pick the threshold a stage before
  // the products start.
  logic          [Channels-1:0] phase_lock_q;
  logic          [Channels-1:0] code_lock_q;
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                set7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         phase_was6;
  logic                         code_was6;
  logic          [  RatioW-1:0] phase_threshold_q;
  logic          [  RatioW-1:0] code_threshold_q;
  logic          [ProductW-1:0] phase_product;
  logic          [ProductW-1:0] code_product;
  logic          [    PowW-1:0] fd_q8;
  logic          [    PowW-1:0] fd_q9;
  logic          [    PowW-1:0] fp_q8;
  logic          [    PowW-1:0] fp_q9;
  logic          [         3:0] phase_was_q;  // stages 7 to 9, then the decision
  logic          [         3:0] code_was_q;
  logic          [         1:0] enough_q;

  assign set7       = settings_i[stage_i[7].set];
  assign phase_was6 = phase_lock_q[ChanAddrW'(stage_i[6].channel)];
  assign code_was6  = code_lock_q[ChanAddrW'(stage_i[6].channel)];

  always_ff @(posedge clk) begin
    phase_threshold_q <= phase_was6 ? set6.phase_off : set6.phase_on;
    code_threshold_q  <= code_was6 ? set6.code_off : set6.code_on;
  end

  svr_lock_mult #(
      .AW(RatioW),
      .BW(PowW)
  ) u_phase_product (
      .clk(clk),
      .a_i(phase_threshold_q),
      .b_i(filter_q[FiltWide]),
      .p_o(phase_product)
  );

  svr_lock_mult #(
      .AW(RatioW),
      .BW(PowW)
  ) u_code_product (
      .clk(clk),
      .a_i(code_threshold_q),
      .b_i(filter_q[FiltNoise]),
      .p_o(code_product)
  );

  always_ff @(posedge clk) begin
    fd_q8          <= filter_q[FiltNbd];
    fd_q9          <= fd_q8;
    fp_q8          <= filter_q[FiltPower];
    fp_q9          <= fp_q8;
    phase_was_q[0] <= phase_was6;
    phase_was_q[1] <= phase_was_q[0];
    phase_was_q[2] <= phase_was_q[1];
    code_was_q[0]  <= code_was6;
    code_was_q[1]  <= code_was_q[0];
    code_was_q[2]  <= code_was_q[1];
    enough_q[0]    <= count_q7 >= set7.lock_min;
    enough_q[1]    <= enough_q[0];
  end

  // DECISIONS
  logic signed [CompareW-1:0] phase_lhs;
  logic signed [CompareW-1:0] phase_rhs;
  logic signed [CompareW-1:0] code_lhs;
  logic signed [CompareW-1:0] code_rhs;
  logic                       phase_new;
  logic                       code_new;

  assign phase_lhs = CompareW'({{(CompareW - PowW - 8) {fd_q9[PowW-1]}}, fd_q9, 8'd0});
  assign phase_rhs = CompareW'({1'b0, phase_product});
  assign code_lhs = CompareW'({1'b0, fp_q9, 4'd0});
  assign code_rhs = CompareW'({1'b0, code_product});
  assign phase_new = enough_q[1] && (phase_was_q[2] ? phase_lhs >= phase_rhs : phase_lhs > phase_rhs);
  assign code_new = enough_q[1] && (code_was_q[2] ? code_lhs >= code_rhs : code_lhs > code_rhs);

  always_ff @(posedge clk) begin
    phase_was_q[3] <= phase_new;
    code_was_q[3]  <= code_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_lock_q <= '0;
      code_lock_q  <= '0;
    end else if (stage_i[9].valid && stage_i[9].reseed) begin
      phase_lock_q[ChanAddrW'(stage_i[9].channel)] <= 1'b0;
      code_lock_q[ChanAddrW'(stage_i[9].channel)]  <= 1'b0;
    end else if (stage_i[9].valid && stage_i[9].live) begin
      phase_lock_q[ChanAddrW'(stage_i[9].channel)] <= phase_new;
      code_lock_q[ChanAddrW'(stage_i[9].channel)]  <= code_new;
    end
  end

  assign phase_lock_o = phase_was_q[3];
  assign code_lock_o  = code_was_q[3];

  // UNUSED
  /* verilator lint_off UNUSEDSIGNAL */  // only the four arms of the detectors are read
  logic unused_acc;
  assign unused_acc = ^acc_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  // The filters move toward their input, so an update always fits the word
  for (genvar f = 0; f < Filters; f++) begin : g_filter_range
    if (f == FiltNbd) begin : g_signed
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_i[6].valid && stage_i[6].live |-> updated[f][DiffW-1] == updated[f][PowW-1])
      else $error("filter %0d left its range", f);
    end else begin : g_unsigned
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_i[6].valid && stage_i[6].live |-> !updated[f][DiffW-1])
      else $error("filter %0d left its range", f);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
