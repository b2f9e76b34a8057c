// Coherent sums, normalization and the PLL, FLL and DLL discriminators.
module svr_loop_disc
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter  svr_cfg_t    Cfg      = SvrCfgDefault,
    localparam int unsigned Channels = SlotsPerSample * Cfg.Engines,
    localparam int unsigned BankW    = $clog2(2 * Channels)
) (
    input logic clk,
    input logic rst_n,

    // COHERENT SUM, RAM READ TWO CLOCKS AHEAD
    input logic                          sum_read_i,
    input logic [   BankW-1:0]           sum_read_addr_i,
    input logic                          keep_i,            // clock after the read, the block goes on
    input logic                          sum_i,
    input logic [   BankW-1:0]           sum_write_addr_i,  // the spare copy of the channel
    input logic [LoopVals-1:0][AccW-1:0] acc_i,             // one's complemented if negated
    input logic                          extend_i,
    input logic                          negate_i,          // secondary chip of the epoch is -1

    // PREVIOUS PROMPT
    input logic             prev_read_i,
    input logic [BankW-1:0] prev_read_addr_i,
    input logic [BankW-1:0] prev_write_addr_i,

    // MODES OF THE SET IN USE, TWO CLOCKS AFTER THE SUM
    input logic four_i,
    input logic emlp_i,

    // RESULTS
    output logic signed [  SumW-1:0] prompt_i_o,  // from two clocks after the sum
    output logic signed [  SumW-1:0] prompt_q_o,
    output logic        [ShiftW-1:0] shift_o,     // from two clocks after the sum
    output logic signed [  ErrW-1:0] angle_o,     // PLL, then FLL four clocks later
    output logic signed [  ErrW-1:0] dll_o
);

  localparam int unsigned MulW = NormW + 1;
  localparam int unsigned PairW = 2 * MulW + 1;
  localparam int unsigned FllW = ProdW + 1;  // cross and dot
  localparam int unsigned NumW = ProdW + 1;
  localparam int unsigned DenW = ProdW;
  localparam int unsigned Lanes = 4;
  localparam int unsigned SumWords = LoopVals * SumW;
  localparam int unsigned PrevWords = 2 * NormW;
  localparam int unsigned LastLocal = StFllIn - StSum;  // 7

  localparam logic signed [SumW-1:0] SumMax = SumW'((64'd1 << (SumW - 1)) - 1);
  localparam logic signed [SumW-1:0] SumMin = ~SumMax;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [NormW-1:0] norm_t;
  typedef logic signed [MulW-1:0] lane_t;

  // Shift that brings a set of one's complement magnitudes, ORed together,
  // below 2^17. Only the bits from 17 up decide it, so the priority encoder
  // is as wide as the value above the normalized width.
  function automatic logic [ShiftW-1:0] norm_shift(input logic [FllW-1:0] ored);
    logic [ShiftW-1:0] shift;
    logic              above;
    shift = '0;
    above = 1'b0;
    for (int bit_index = FllW - 1; bit_index >= int'(NormW) - 1; bit_index--) begin
      if (ored[bit_index] && !above) begin
        shift = shift | ShiftW'(bit_index - (int'(NormW) - 2));
      end
      above = above | ored[bit_index];
    end
    return shift;
  endfunction

  // LOCAL STAGES
  // step_q[k] is set k clocks after the sum clock.
  logic [LastLocal:1] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[LastLocal-1:1], sum_i};
    end
  end

  // MODES
  logic four_q;
  logic emlp_q;

  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      four_q <= four_i;
      emlp_q <= emlp_i;
    end
  end

  // SUM RAM
  // The read data are registered before the add, because the macros take
  // more than half the clock from their clock to their output. A stored sum
  // that the block does not keep is registered as zero.
  logic [SumWords-1:0] sum_old;
  logic [SumWords-1:0] sum_old_q;
  logic [SumWords-1:0] sum_new_bits;
  logic                sum_write_q;
  logic [   BankW-1:0] sum_write_addr_q;

  svr_ram_2p #(
      .Depth   (2 * Channels),
      .Width   (SumWords),
      .MaskGran(SumWords)
  ) u_sum_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (sum_write_q),
      .waddr_i(sum_write_addr_q),
      .wmask_i('1),
      .wdata_i(sum_new_bits),
      .re_i   (sum_read_i),
      .raddr_i(sum_read_addr_i),
      .rdata_o(sum_old)
  );

  always_ff @(posedge clk) begin
    sum_old_q <= keep_i ? sum_old : '0;
  end

  // COHERENT SUM
  // Outside an extended block the loops see the epoch dump as it is. Inside
  // one the epoch is wiped by its secondary chip and added, and the sum is
  // saturated a clock later. The stored sum is already zero unless the block
  // goes on, and a negated epoch arrives one's complemented. Its carry enters
  // below both words, so the sum is a single add.
  logic signed [    SumW:0] total_q  [LoopVals];
  logic                     extend_q;
  sum_t                     sum_q    [LoopVals];
  logic        [ShiftW-1:0] shift_q;
  norm_t                    norm_q   [LoopVals];

  always_ff @(posedge clk) begin
    if (sum_i) begin
      extend_q <= extend_i;
      for (int unsigned value = 0; value < LoopVals; value++) begin
        logic [SumW+1:0] epoch;
        logic [SumW+1:0] base;
        epoch = {(SumW + 1)'($signed(acc_i[value])), negate_i};
        base  = {(SumW + 1)'($signed(sum_old_q[value*SumW+:SumW])), negate_i};
        total_q[value] <= (SumW + 1)'((base + epoch) >> 1);
      end
    end
    if (step_q[1]) begin
      logic [FllW-1:0] ored;
      ored = '0;
      for (int unsigned value = 0; value < LoopVals; value++) begin
        sum_t value_sat;
        value_sat = SumW'(total_q[value]);
        if (extend_q && total_q[value][SumW] != total_q[value][SumW-1]) begin
          value_sat = total_q[value][SumW] ? SumMin : SumMax;
        end
        sum_q[value] <= value_sat;
        ored = ored | FllW'(value_sat ^ {SumW{value_sat[SumW-1]}});
      end
      shift_q <= norm_shift(ored);
    end
  end

  always_comb begin
    for (int unsigned value = 0; value < LoopVals; value++) begin
      sum_new_bits[value*SumW+:SumW] = sum_q[value];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_write_q <= 1'b0;
    end else begin
      sum_write_q <= step_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (sum_i) begin
      sum_write_addr_q <= sum_write_addr_i;
    end
  end

  assign prompt_i_o = sum_q[ValPI];
  assign prompt_q_o = sum_q[ValPQ];

  // NORMALIZATION
  // One shift for all six values keeps their ratios, and every discriminator
  // is a ratio. The shift is found with the saturation.
  norm_t norm_next[LoopVals];

  always_comb begin
    for (int unsigned value = 0; value < LoopVals; value++) begin
      norm_next[value] = NormW'(sum_q[value] >>> shift_q);
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      norm_q <= norm_next;
    end
  end

  assign shift_o = shift_q;

  // PREVIOUS PROMPT RAM
  logic  [PrevWords-1:0] prev_bits;
  norm_t                 prev_i;
  norm_t                 prev_q;

  svr_ram_2p #(
      .Depth   (2 * Channels),
      .Width   (PrevWords),
      .MaskGran(PrevWords)
  ) u_prev_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (step_q[3]),
      .waddr_i(prev_write_addr_i),
      .wmask_i('1),
      .wdata_i({norm_q[ValPQ], norm_q[ValPI]}),
      .re_i   (prev_read_i),
      .raddr_i(prev_read_addr_i),
      .rdata_o(prev_bits)
  );

  assign prev_i = prev_bits[NormW-1:0];
  assign prev_q = prev_bits[2*NormW-1:NormW];

  // PRODUCTS
  // The FLL lanes take the prompt as it leaves the shifter, two clocks after
  // the sum, and the DLL lanes the registered arms a clock later. Lanes 0
  // and 1 and lanes 2 and 3 are summed in their multipliers, two clocks after
  // the operands, so the FLL's cross product takes Q' negated.
  lane_t             lane_a_q     [Lanes];
  lane_t             lane_b_q     [Lanes];
  logic  [PairW-1:0] pair_p       [    2];
  lane_t             early_late_i;
  lane_t             early_late_q;

  assign early_late_i = MulW'(norm_q[ValEI]) - MulW'(norm_q[ValLI]);
  assign early_late_q = MulW'(norm_q[ValEQ]) - MulW'(norm_q[ValLQ]);

  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      lane_a_q[0] <= MulW'(prev_i);
      lane_b_q[0] <= MulW'(norm_next[ValPI]);
      lane_a_q[1] <= MulW'(prev_q);
      lane_b_q[1] <= MulW'(norm_next[ValPQ]);
      lane_a_q[2] <= MulW'(prev_i);
      lane_b_q[2] <= MulW'(norm_next[ValPQ]);
      lane_a_q[3] <= -MulW'(prev_q);
      lane_b_q[3] <= MulW'(norm_next[ValPI]);
    end else if (step_q[3]) begin
      if (emlp_q) begin
        lane_a_q[0] <= MulW'(norm_q[ValEI]);
        lane_b_q[0] <= MulW'(norm_q[ValEI]);
        lane_a_q[1] <= MulW'(norm_q[ValEQ]);
        lane_b_q[1] <= MulW'(norm_q[ValEQ]);
        lane_a_q[2] <= MulW'(norm_q[ValLI]);
        lane_b_q[2] <= MulW'(norm_q[ValLI]);
        lane_a_q[3] <= MulW'(norm_q[ValLQ]);
        lane_b_q[3] <= MulW'(norm_q[ValLQ]);
      end else begin
        lane_a_q[0] <= early_late_i;
        lane_b_q[0] <= MulW'(norm_q[ValPI]);
        lane_a_q[1] <= early_late_q;
        lane_b_q[1] <= MulW'(norm_q[ValPQ]);
        lane_a_q[2] <= MulW'(norm_q[ValPI]);
        lane_b_q[2] <= MulW'(norm_q[ValPI]);
        lane_a_q[3] <= MulW'(norm_q[ValPQ]);
        lane_b_q[3] <= MulW'(norm_q[ValPQ]);
      end
    end
  end

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    svr_loop_dot #(
        .W     (MulW),
        .Slices(4)
    ) u_dot (
        .clk  (clk),
        .a_i  (lane_a_q[2*pair]),
        .b_i  (lane_b_q[2*pair]),
        .c_i  (lane_a_q[2*pair+1]),
        .d_i  (lane_b_q[2*pair+1]),
        .sum_o(pair_p[pair])
    );
  end

  // FLL CROSS AND DOT
  // The shift is found in the clock of the sums.
  logic signed [  FllW-1:0] cross_q;
  logic signed [  FllW-1:0] dot_q;
  logic        [ShiftW-1:0] fll_shift_q;
  norm_t                    fll_x_q;
  norm_t                    fll_y_q;

  always_ff @(posedge clk) begin
    if (step_q[5]) begin
      logic signed [FllW-1:0] dot_sum;
      logic signed [FllW-1:0] cross_sum;
      logic        [FllW-1:0] ored;
      dot_sum   = FllW'($signed(pair_p[0]));
      cross_sum = FllW'($signed(pair_p[1]));
      ored      = (dot_sum ^ {FllW{dot_sum[FllW-1]}}) | (cross_sum ^ {FllW{cross_sum[FllW-1]}});
      dot_q       <= dot_sum;
      cross_q     <= cross_sum;
      fll_shift_q <= norm_shift(ored);
    end
    if (step_q[6]) begin
      fll_x_q <= NormW'(dot_q >>> fll_shift_q);
      fll_y_q <= NormW'(cross_q >>> fll_shift_q);
    end
  end

  // DLL NUMERATOR AND DENOMINATOR
  logic signed [NumW-1:0] num_q;
  logic        [DenW-1:0] den_q;

  always_ff @(posedge clk) begin
    if (step_q[6]) begin
      logic signed [NumW-1:0] pair_a;
      logic signed [NumW-1:0] pair_b;
      pair_a = NumW'($signed(pair_p[0]));
      pair_b = NumW'($signed(pair_p[1]));
      if (emlp_q) begin
        num_q <= pair_a - pair_b;
        den_q <= DenW'(pair_a + pair_b);
      end else begin
        num_q <= pair_a;
        den_q <= DenW'(pair_b);
      end
    end
  end

  // CORDIC, SHARED BY THE PLL AND THE FLL
  norm_t cordic_x;
  norm_t cordic_y;

  logic  cordic_four;

  always_comb begin
    if (step_q[LastLocal]) begin
      cordic_x    = fll_x_q;
      cordic_y    = fll_y_q;
      cordic_four = four_q;
    end else begin
      cordic_x    = norm_q[ValPI];
      cordic_y    = norm_q[ValPQ];
      cordic_four = four_q;
    end
  end

  svr_loop_cordic u_cordic (
      .clk    (clk),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .four_i (cordic_four),
      .angle_o(angle_o)
  );

  // DIVIDER
  svr_loop_div #(
      .NumW(NumW),
      .DenW(DenW)
  ) u_div (
      .clk   (clk),
      .num_i (num_q),
      .den_i (den_q),
      .quot_o(dll_o)
  );

endmodule
