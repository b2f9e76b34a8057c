// Arm phases, chip selection from the code windows and replica products.
module svr_corr_arms
  import svr_pkg::*;
#(
    parameter type ring_word_t = svr_ring_word_t,
    localparam int unsigned LengthW = ChipW + 1,
    localparam int unsigned WipedW = 9,
    localparam int unsigned ProductW = 13
) (
    input logic clk,
    input logic rst_n, // assertions only

    // STAGE 0
    input logic             [    ChipW-1:0] chip_i,
    input logic             [CodeFracW-1:0] frac_i,
    input logic             [  LengthW-1:0] length_i,
    input svr_arm_offsets_t                 offsets_i,

    // STAGE 1
    input ring_word_t  [WinWords-1:0] pilot_i,       // window ring of the channel
    input ring_word_t  [WinWords-1:0] data_i,
    input svr_mod_e                   modulation_i,
    input logic                       sinboc_i,
    input logic                       new_code_i,    // no chips behind chip 0 yet
    input logic                       noise_i,       // noise generator chip, 1 is -1
    input logic                       enable_i,      // chips are needed this sample
    input logic signed [  WipedW-1:0] wiped_i_i,
    input logic signed [  WipedW-1:0] wiped_q_i,

    output logic signed [NumArms-1:0][ProductW-1:0] product_i_o,  // replica sign applied
    output logic signed [NumArms-1:0][ProductW-1:0] product_q_o,
    output logic        [CodeWordIdxW-1:0]          lead_word_o,  // word of the earliest arm
    output logic        [CodeWordIdxW-1:0]          trail_word_o, // word of the latest arm
    output logic                                    miss_o
);

  localparam int unsigned Phases = 5;  // VE, E, P, L, VL on the pilot code
  localparam int unsigned TopW = ChipW + ArmOffW - 1;  // chip and the fraction bits an offset reaches
  localparam int unsigned FracTopW = ArmOffW - 1;
  localparam int unsigned FracLowW = CodeFracW - FracTopW;
  localparam int unsigned BitW = $clog2(CodeWordW);

  typedef enum logic [2:0] {
    ScaleZero,
    ScaleOne,
    ScaleThirteen,
    ScaleNineteen,
    ScaleTwentyFive
  } scale_e;

  // ARM PHASES
  // The phase and the phase wrapped by one code length are summed side by
  // side, and the sign of the wrapped sum picks one, so no compare waits for
  // the first sum.
  logic [Phases-1:0][   ChipW-1:0] phase_chip;
  logic [Phases-1:0][FracTopW-1:0] phase_frac;
  logic [Phases-1:0]               phase_behind;

  always_comb begin
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      logic [ArmOffW-1:0] offset;
      logic [TopW:0] moved;
      logic [TopW+1:0] wrapped;
      logic [TopW+1:0] span;

      unique case (svr_arm_e'(phase))
        ArmVe, ArmVl: offset = offsets_i.very;
        ArmE, ArmL: offset = offsets_i.early_late;
        default: offset = '0;
      endcase
      span = {1'b0, length_i, {FracTopW{1'b0}}};

      if (phase < ArmP) begin
        moved = {1'b0, chip_i, frac_i[CodeFracW-1-:FracTopW]} + (TopW + 1)'(offset);
        wrapped = {2'b00, chip_i, frac_i[CodeFracW-1-:FracTopW]} + (TopW + 2)'(offset) - span;
        phase_behind[phase] = 1'b0;
        phase_chip[phase] = wrapped[TopW+1] ? moved[TopW-1-:ChipW] : wrapped[TopW-1-:ChipW];
      end else begin
        moved = {1'b0, chip_i, frac_i[CodeFracW-1-:FracTopW]} - (TopW + 1)'(offset);
        wrapped = {2'b00, chip_i, frac_i[CodeFracW-1-:FracTopW]} - (TopW + 2)'(offset) + span;
        phase_behind[phase] = moved[TopW];
        phase_chip[phase] = moved[TopW] ? wrapped[TopW-1-:ChipW] : moved[TopW-1-:ChipW];
      end

      phase_frac[phase] = moved[FracTopW-1:0];
    end
  end

  logic                              very_leads;
  logic                              very_leads_q;

  assign very_leads = offsets_i.very >= offsets_i.early_late;

  logic [  Phases-1:0][   ChipW-1:0] phase_chip_q;
  logic [  Phases-1:0][FracTopW-1:0] phase_frac_q;
  logic [  Phases-1:0]               phase_behind_q;
  logic [FracLowW-1:0]               frac_low_q;

  always_ff @(posedge clk) begin
    phase_chip_q <= phase_chip;
    phase_frac_q <= phase_frac;
    phase_behind_q <= phase_behind;
    very_leads_q <= very_leads;
    frac_low_q <= frac_i[FracLowW-1:0];
  end

  assign lead_word_o = very_leads_q ? CodeWordIdxW'(phase_chip_q[ArmVe][ChipW-1:BitW]) :
      CodeWordIdxW'(phase_chip_q[ArmE][ChipW-1:BitW]);

  assign trail_word_o = very_leads_q ? CodeWordIdxW'(phase_chip_q[ArmVl][ChipW-1:BitW]) :
      CodeWordIdxW'(phase_chip_q[ArmL][ChipW-1:BitW]);

  // CHIP LOOKUP
  logic [Phases-1:0] pilot_hit;
  logic [Phases-1:0] pilot_chip;
  logic              data_hit;
  logic              data_chip;

  always_comb begin
    pilot_hit  = '0;
    pilot_chip = '0;
    data_hit   = 1'b0;
    data_chip  = 1'b0;
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned word = 0; word < WinWords; word++) begin
        if (pilot_i[word].valid && pilot_i[word].index == phase_chip_q[phase][ChipW-1:BitW]) begin
          pilot_hit[phase]  = 1'b1;
          pilot_chip[phase] = pilot_i[word].chips[phase_chip_q[phase][BitW-1:0]];
        end
      end
    end
    for (int unsigned word = 0; word < WinWords; word++) begin
      if (data_i[word].valid && data_i[word].index == phase_chip_q[ArmP][ChipW-1:BitW]) begin
        data_hit  = 1'b1;
        data_chip = data_i[word].chips[phase_chip_q[ArmP][BitW-1:0]];
      end
    end
  end

  // SUBCARRIERS
  // The BOC(6,1) sign is the parity of floor(12 f / 2^32), which is bit 30 of 3 f.
  logic [Phases-1:0] half_negative;
  logic [Phases-1:0] sixth_negative;

  always_comb begin
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      logic [CodeFracW-1:0] fraction;
      logic [CodeFracW-1:0] triple;
      fraction = {phase_frac_q[phase], frac_low_q};
      triple = fraction + {fraction[CodeFracW-2:0], 1'b0};
      half_negative[phase] = fraction[CodeFracW-1];
      sixth_negative[phase] = triple[CodeFracW-2];
    end
  end

  // REPLICAS
  logic   [NumArms-1:0] replica_negative;
  scale_e [NumArms-1:0] replica_scale;
  logic   [NumArms-1:0] arm_needed;
  logic   [NumArms-1:0] arm_hit;
  logic                 boc;
  logic                 cboc;

  always_comb begin
    boc  = modulation_i == ModSinBoc || modulation_i == ModCboc;
    cboc = modulation_i == ModCboc && !sinboc_i;

    for (int unsigned phase = 0; phase < Phases; phase++) begin
      replica_negative[phase] = pilot_chip[phase] ^ (boc && half_negative[phase]);
      if (cboc) begin
        replica_scale[phase] =
            half_negative[phase] != sixth_negative[phase] ? ScaleTwentyFive : ScaleThirteen;
      end else if (modulation_i == ModCboc) begin
        replica_scale[phase] = ScaleNineteen;
      end else begin
        replica_scale[phase] = ScaleOne;
      end
      arm_needed[phase] = !(phase_behind_q[phase] && new_code_i);
      arm_hit[phase] = pilot_hit[phase];
    end

    replica_negative[ArmDp] = data_chip ^ (boc && half_negative[ArmP]);
    if (cboc) begin
      replica_scale[ArmDp] =
          half_negative[ArmP] == sixth_negative[ArmP] ? ScaleTwentyFive : ScaleThirteen;
    end else begin
      replica_scale[ArmDp] = replica_scale[ArmP];
    end
    arm_needed[ArmDp] = 1'b1;
    arm_hit[ArmDp] = data_hit;

    replica_negative[ArmN] = replica_negative[ArmP] ^ noise_i;
    replica_scale[ArmN] = replica_scale[ArmP];
    arm_needed[ArmN] = 1'b1;
    arm_hit[ArmN] = pilot_hit[ArmP];

    for (int unsigned arm = 0; arm < NumArms; arm++) begin
      if (!arm_needed[arm] || !arm_hit[arm]) begin
        replica_scale[arm] = ScaleZero;
      end
    end
  end

  assign miss_o = enable_i && |(arm_needed & ~arm_hit);

  // PRODUCTS
  // Every signed multiple of the wiped sample is formed beside the chip
  // lookup, so the replica only selects one and the accumulator adds it.
  logic signed [ProductW-1:0] multiple_i[ScaleTwentyFive+1];
  logic signed [ProductW-1:0] multiple_q[ScaleTwentyFive+1];
  logic signed [ProductW-1:0] negated_i [ScaleTwentyFive+1];
  logic signed [ProductW-1:0] negated_q [ScaleTwentyFive+1];

  always_comb begin
    multiple_i[ScaleZero] = '0;
    multiple_q[ScaleZero] = '0;
    multiple_i[ScaleOne] = ProductW'(wiped_i_i);
    multiple_q[ScaleOne] = ProductW'(wiped_q_i);
    multiple_i[ScaleThirteen] = ProductW'(wiped_i_i) * 13'sd13;
    multiple_q[ScaleThirteen] = ProductW'(wiped_q_i) * 13'sd13;
    multiple_i[ScaleNineteen] = ProductW'(wiped_i_i) * 13'sd19;
    multiple_q[ScaleNineteen] = ProductW'(wiped_q_i) * 13'sd19;
    multiple_i[ScaleTwentyFive] = ProductW'(wiped_i_i) * 13'sd25;
    multiple_q[ScaleTwentyFive] = ProductW'(wiped_q_i) * 13'sd25;
    for (int unsigned scale = 0; scale <= ScaleTwentyFive; scale++) begin
      negated_i[scale] = -multiple_i[scale];
      negated_q[scale] = -multiple_q[scale];
    end

    for (int unsigned arm = 0; arm < NumArms; arm++) begin
      if (replica_negative[arm]) begin
        product_i_o[arm] = negated_i[replica_scale[arm]];
        product_q_o[arm] = negated_q[replica_scale[arm]];
      end else begin
        product_i_o[arm] = multiple_i[replica_scale[arm]];
        product_q_o[arm] = multiple_q[replica_scale[arm]];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_window_word_present :
  assert property (@(posedge clk) disable iff (!rst_n) !miss_o)
  else $error("a code window word needed by an arm is missing");

  // A late arm blocked behind chip 0 wraps into the last two chips of the
  // code, so its word is the one behind the earliest arm's word 0 and the
  // window neither defers a request nor keeps a word for it.
  logic [LengthW-1:0] length_q;

  always_ff @(posedge clk) length_q <= length_i;

  a_blocked_in_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable_i && new_code_i && (very_leads_q ? phase_behind_q[ArmVl] : phase_behind_q[ArmL]) |->
      trail_word_o == CodeWordIdxW'((length_q - 1'b1) >> BitW))
  else $error("a blocked late arm is outside the last word of the code");
`endif

endmodule
