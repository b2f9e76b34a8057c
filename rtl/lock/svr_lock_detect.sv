// Arm powers, the phase and code lock detectors, and the state RAM they share with bump-jumping.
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
    input logic            [NumAccs-1:0][AccW-1:0] acc_i,                   // stage 0

    output logic                 [  PowW-1:0] pow_ve_o,      // stage 5
    output logic                 [  PowW-1:0] pow_p_o,
    output logic                 [  PowW-1:0] pow_vl_o,
    output logic                 [  PowW-1:0] fp_o,          // stage 8
    output logic                 [  PowW-1:0] fn_o,
    output logic                 [CountW-1:0] count_o,
    output logic                              phase_lock_o,  // stage 12
    output logic                              code_lock_o,
    output svr_lock_bump_state_t              bump_o,        // stage 9, as read
    input  svr_lock_bump_state_t              bump_i         // stage 10, to be written
);

  localparam int unsigned ChanAddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned Squares = 8;
  localparam int unsigned Filters = 4;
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
  // Taken straight from the entry, which arrives from a register.
  logic [MagW-1:0] mag_q [Squares];
  logic [PowW-1:0] square[Squares];

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < Squares; k++) begin
      mag_q[k] <= magnitude(acc_i[square_acc(k)]);
    end
  end

  // SQUARES
  for (genvar k = 0; k < Squares; k++) begin : g_square
    svr_lock_square u_square (
        .clk     (clk),
        .mag_i   (mag_q[k]),
        .square_o(square[k])
    );
  end

  // POWERS
  logic [PowW-1:0] pow_ve_q;
  logic [PowW-1:0] pow_p_q;
  logic [PowW-1:0] pow_vl_q;
  logic [PowW-1:0] pow_n_q;
  logic [PowW-1:0] nbd_q;

  always_ff @(posedge clk) begin
    pow_ve_q <= PowW'(add_wide(DiffW'(square[0]), DiffW'(square[1]), 1'b0));
    pow_p_q  <= PowW'(add_wide(DiffW'(square[2]), DiffW'(square[3]), 1'b0));
    pow_vl_q <= PowW'(add_wide(DiffW'(square[4]), DiffW'(square[5]), 1'b0));
    pow_n_q  <= PowW'(add_wide(DiffW'(square[6]), DiffW'(square[7]), 1'b0));
    nbd_q    <= PowW'(add_wide(DiffW'(square[2]), ~DiffW'(square[3]), 1'b1));
  end

  assign pow_ve_o = pow_ve_q;
  assign pow_p_o  = pow_p_q;
  assign pow_vl_o = pow_vl_q;

  // STATE RAM
  // A live dump reads its word at stage 3 for the filters, counters and
  // bump state, and again at stage 5 for the lock flags. The word is written
  // at stage 10 with the new filters and counters, and again at stage 12
  // with the new lock flags as well. Entries are at least 8 clocks apart, so
  // each read sees the write it needs and the two reads and two writes of
  // different entries never meet. The macro output is registered before any
  // logic, because its clock-to-output delay takes half the cycle.
  svr_lock_det_state_t                 ram_rdata;
  svr_lock_det_state_t                 read_q;
  svr_lock_det_state_t                 ram_wdata;
  logic                                ram_we;
  logic                                ram_re;
  logic                                read3;
  logic                                write10;
  logic                [ChanAddrW-1:0] ram_raddr;
  logic                [ChanAddrW-1:0] ram_waddr;

  assign read3     = stage_i[3].valid && stage_i[3].live;
  assign ram_re    = read3 || (stage_i[5].valid && stage_i[5].live);
  assign ram_raddr = ChanAddrW'(read3 ? stage_i[3].channel : stage_i[5].channel);

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   ($bits(svr_lock_det_state_t)),
      .MaskGran($bits(svr_lock_det_state_t))
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wmask_i('1),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk) begin
    read_q <= ram_rdata;
  end

  // BUMP COUNTERS IN FLIGHT
  svr_lock_bump_state_t bump_q[6:9];

  always_ff @(posedge clk) begin
    bump_q[6] <= read_q.bump;
    for (int unsigned k = 7; k <= 9; k++) begin
      bump_q[k] <= bump_q[k-1];
    end
  end

  assign bump_o = bump_q[9];

  // FILTER STEP
  // The filters start from zero after a reseed. Seeding them with the first
  // dump would leave a single noise power in fp and fn for dozens of dumps,
  // which declares code lock on noise. A zero start scales both sides of
  // every ratio alike.
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t              set5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ DiffW-1:0] input_value[Filters];
  logic          [ DiffW-1:0] held_value [Filters];
  logic          [ DiffW-1:0] diff_q     [Filters];
  logic          [ DiffW-1:0] held_q6    [Filters];
  logic          [ShiftW-1:0] shift_q    [Filters];
  logic          [CountW-1:0] count_q6;

  assign set5 = settings_i[stage_i[5].set];

  always_comb begin
    input_value[FiltNbd]   = {nbd_q[PowW-1], nbd_q};
    input_value[FiltWide]  = {1'b0, pow_p_q};
    input_value[FiltPower] = {1'b0, pow_p_q};
    input_value[FiltNoise] = {1'b0, pow_n_q};
    held_value[FiltNbd]    = {read_q.fd[PowW-1], read_q.fd};
    held_value[FiltWide]   = {1'b0, read_q.fw};
    held_value[FiltPower]  = {1'b0, read_q.fp};
    held_value[FiltNoise]  = {1'b0, read_q.fn};
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < Filters; f++) begin
      diff_q[f]  <= add_wide(input_value[f], ~held_value[f], 1'b1);
      held_q6[f] <= held_value[f];
      shift_q[f] <= (f == FiltNbd || f == FiltWide) ? set5.phase_shift : set5.power_shift;
    end
    count_q6 <= (read_q.count == '1) ? read_q.count : read_q.count + 1'b1;
  end

  // FILTER UPDATE
  // The step is shifted in one clock and added in the next. A reseed loads
  // zeros here, so the RAM write needs no select.
  logic [DiffW-1:0] step_q[Filters];
  logic [DiffW-1:0] held_q7[Filters];
  logic [DiffW-1:0] updated[Filters];
  logic [PowW-1:0] filter_q[Filters];
  logic [CountW-1:0] count_q7;
  logic [CountW-1:0] count_q8;

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < Filters; f++) begin
      step_q[f]  <= DiffW'($signed(diff_q[f]) >>> shift_q[f]);
      held_q7[f] <= held_q6[f];
    end
    count_q7 <= count_q6;
  end

  always_comb begin
    for (int unsigned f = 0; f < Filters; f++) begin
      updated[f] = add_wide(held_q7[f], step_q[f], 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < Filters; f++) begin
      filter_q[f] <= stage_i[7].reseed ? '0 : updated[f][PowW-1:0];
    end
    count_q8 <= stage_i[7].reseed ? '0 : count_q7;
  end

  assign fp_o    = filter_q[FiltPower];
  assign fn_o    = filter_q[FiltNoise];
  assign count_o = count_q8;

  // WRITE BACK
  // The filters wait for the bump counters, which settle at stage 10, and
  // are kept to stage 12 for the second write.
  logic                 [  PowW-1:0] filter_q9 [Filters];
  logic                 [  PowW-1:0] filter_q10[Filters];
  logic                 [  PowW-1:0] filter_q11[Filters];
  logic                 [  PowW-1:0] filter_q12[Filters];
  logic                 [CountW-1:0] count_q9;
  logic                 [CountW-1:0] count_q10;
  logic                 [CountW-1:0] count_q11;
  logic                 [CountW-1:0] count_q12;
  svr_lock_bump_state_t              bump_q11;
  svr_lock_bump_state_t              bump_q12;

  always_ff @(posedge clk) begin
    filter_q9  <= filter_q;
    filter_q10 <= filter_q9;
    filter_q11 <= filter_q10;
    filter_q12 <= filter_q11;
    count_q9   <= count_q8;
    count_q10  <= count_q9;
    count_q11  <= count_q10;
    count_q12  <= count_q11;
    bump_q11   <= bump_i;
    bump_q12   <= bump_q11;
  end

  // LOCK FLAGS
  // The second read of the word brings the old flags to stage 7, so the
  // hysteresis picks the threshold a stage before the products start.
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                set7;
  svr_lock_set_t                set8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         phase_was7;
  logic                         code_was7;
  logic          [  RatioW-1:0] phase_threshold_q                                 [2];
  logic          [  RatioW-1:0] code_threshold_q                                  [2];
  logic          [ProductW-1:0] phase_product;
  logic          [ProductW-1:0] code_product;
  logic          [         4:0] phase_was_q;  // stages 8 to 11, then the decision
  logic          [         4:0] code_was_q;
  logic          [         2:0] enough_q;

  assign set7       = settings_i[stage_i[7].set];
  assign set8       = settings_i[stage_i[8].set];
  assign phase_was7 = read_q.phase_lock;
  assign code_was7  = read_q.code_lock;

  // Each half of a product has its own copy of the threshold, so a flop
  // drives half of the multiplier inputs. The second copy loads only for a
  // live dump, which keeps synthesis from merging the two.
  always_ff @(posedge clk) begin
    phase_threshold_q[0] <= phase_was7 ? set7.phase_off : set7.phase_on;
    code_threshold_q[0]  <= code_was7 ? set7.code_off : set7.code_on;
    if (stage_i[7].valid && stage_i[7].live) begin
      phase_threshold_q[1] <= phase_was7 ? set7.phase_off : set7.phase_on;
      code_threshold_q[1]  <= code_was7 ? set7.code_off : set7.code_on;
    end
  end

  svr_lock_product u_phase_product (
      .clk      (clk),
      .ratio_i  (phase_threshold_q),
      .value_i  (filter_q[FiltWide]),
      .product_o(phase_product)
  );

  svr_lock_product u_code_product (
      .clk      (clk),
      .ratio_i  (code_threshold_q),
      .value_i  (filter_q[FiltNoise]),
      .product_o(code_product)
  );

  always_ff @(posedge clk) begin
    phase_was_q[0] <= phase_was7;
    code_was_q[0]  <= code_was7;
    for (int unsigned k = 1; k < 4; k++) begin
      phase_was_q[k] <= phase_was_q[k-1];
      code_was_q[k]  <= code_was_q[k-1];
    end
    enough_q[0] <= count_q8 >= set8.lock_min;
    enough_q[1] <= enough_q[0];
    enough_q[2] <= enough_q[1];
  end

  // DECISIONS
  logic signed [CompareW-1:0] phase_lhs;
  logic signed [CompareW-1:0] phase_rhs;
  logic signed [CompareW-1:0] code_lhs;
  logic signed [CompareW-1:0] code_rhs;
  logic                       phase_new;
  logic                       code_new;

  assign phase_lhs = CompareW'({
    {(CompareW - PowW - 8) {filter_q11[FiltNbd][PowW-1]}}, filter_q11[FiltNbd], 8'd0
  });
  assign phase_rhs = CompareW'({1'b0, phase_product});
  assign code_lhs = CompareW'({1'b0, filter_q11[FiltPower], 4'd0});
  assign code_rhs = CompareW'({1'b0, code_product});
  assign phase_new = enough_q[2] && (phase_was_q[3] ? phase_lhs >= phase_rhs : phase_lhs > phase_rhs);
  assign code_new = enough_q[2] && (code_was_q[3] ? code_lhs >= code_rhs : code_lhs > code_rhs);

  always_ff @(posedge clk) begin
    phase_was_q[4] <= phase_new;
    code_was_q[4]  <= code_new;
  end

  assign phase_lock_o = phase_was_q[4];
  assign code_lock_o = code_was_q[4];

  // WRITE DATA
  // The first write leaves the flags clear, and no read sees them before the
  // second write. A reseed writes zeros both times.
  assign write10 = stage_i[10].valid && (stage_i[10].live || stage_i[10].reseed);
  assign ram_we = write10 || (stage_i[12].valid && (stage_i[12].live || stage_i[12].reseed));
  assign ram_waddr = ChanAddrW'(write10 ? stage_i[10].channel : stage_i[12].channel);

  always_comb begin
    if (write10) begin
      ram_wdata.fd         = filter_q10[FiltNbd];
      ram_wdata.fw         = filter_q10[FiltWide];
      ram_wdata.fp         = filter_q10[FiltPower];
      ram_wdata.fn         = filter_q10[FiltNoise];
      ram_wdata.count      = count_q10;
      ram_wdata.bump       = bump_i;
      ram_wdata.phase_lock = 1'b0;
      ram_wdata.code_lock  = 1'b0;
    end else begin
      ram_wdata.fd         = filter_q12[FiltNbd];
      ram_wdata.fw         = filter_q12[FiltWide];
      ram_wdata.fp         = filter_q12[FiltPower];
      ram_wdata.fn         = filter_q12[FiltNoise];
      ram_wdata.count      = count_q12;
      ram_wdata.bump       = bump_q12;
      ram_wdata.phase_lock = stage_i[12].live && phase_was_q[4];
      ram_wdata.code_lock  = stage_i[12].live && code_was_q[4];
    end
  end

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
          stage_i[7].valid && stage_i[7].live |-> updated[f][DiffW-1] == updated[f][PowW-1])
      else $error("filter %0d left its range", f);
    end else begin : g_unsigned
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_i[7].valid && stage_i[7].live |-> !updated[f][DiffW-1])
      else $error("filter %0d left its range", f);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
