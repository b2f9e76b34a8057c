// Polyphase FIR of the resampler: one complex output per issued branch and history.
module svr_rsmp_filter
  import svr_rsmp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid_i,
    input  logic    [          1:0] rate_i,
    input  logic    [PhaseBits-1:0] phase_i,
    input  level_t  [     Taps-1:0] history_i,    // index k holds x[i-k]
    output logic                    out_valid_o,
    output stored_t                 out_o,
    output logic                    busy_o
);

  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned Quads = 2;
  localparam int unsigned PairsPerQuad = Pairs / Quads;
  localparam int unsigned LowW = CoefW + 3;
  localparam int unsigned HighW = CoefW + 2;
  localparam int unsigned MirrorFrom = (1 << (PhaseBits - 1)) + 1;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (UnityBits - 1);
  localparam int StoreMax = (1 << (StoreW - 1)) - 1;

  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    logic signed [LowW-1:0]  low;
    logic signed [HighW-1:0] high;
  } split_t;

  // BRANCH AND MIRROR
  // Branch p > 16 is branch 32 - p with its taps reversed, so the history is
  // reversed instead and only branches 0 to 16 are stored.
  logic              valid_s0;
  logic   [     1:0] rate_s0;
  logic   [RowW-1:0] row_s0;
  level_t [Taps-1:0] data_s0;
  logic              mirror;

  assign mirror = 32'(phase_i) >= MirrorFrom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      rate_s0  <= '0;
      row_s0   <= '0;
      data_s0  <= '0;
    end else begin
      valid_s0 <= in_valid_i;
      if (in_valid_i) begin
        rate_s0 <= rate_i;
        row_s0  <= mirror ? RowW'((1 << PhaseBits) - 32'(phase_i)) : RowW'(phase_i);
        for (int unsigned tap = 0; tap < Taps; tap++) begin
          data_s0[tap] <= mirror ? history_i[Taps-1-tap] : history_i[tap];
        end
      end
    end
  end

  // TAP TABLE
  logic                         valid_s1;
  logic   [Taps-1:0][CoefW-1:0] taps_s1;
  level_t [Taps-1:0]            data_s1;

  svr_rsmp_taps u_taps (
      .clk   (clk),
      .rate_i(rate_s0),
      .row_i (row_s0),
      .taps_o(taps_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      data_s1  <= '0;
    end else begin
      valid_s1 <= valid_s0;
      if (valid_s0) begin
        data_s1 <= data_s0;
      end
    end
  end

  // PARTIAL PRODUCTS
  // The level is split into its signed upper pair and unsigned lower pair of
  // bits, and the two products are joined in the next stage.
  function automatic split_t split_product(logic [CoefW-1:0] coef, logic [LevelW-1:0] level);
    split_t product;
    product.low  = $signed(coef) * $signed({1'b0, level[1:0]});
    product.high = $signed(coef) * $signed(level[3:2]);
    return product;
  endfunction

  function automatic sum_t join_product(split_t product);
    return (sum_t'(product.high) <<< 2) + sum_t'(product.low);
  endfunction

  logic              valid_s2;
  split_t [Taps-1:0] re_s2;
  split_t [Taps-1:0] im_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      re_s2    <= '0;
      im_s2    <= '0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        for (int unsigned tap = 0; tap < Taps; tap++) begin
          re_s2[tap] <= split_product(taps_s1[tap], data_s1[tap].re);
          im_s2[tap] <= split_product(taps_s1[tap], data_s1[tap].im);
        end
      end
    end
  end

  // PAIR SUMS
  logic valid_s3;
  sum_t re_s3    [Pairs];
  sum_t im_s3    [Pairs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      re_s3    <= '{default: '0};
      im_s3    <= '{default: '0};
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        for (int unsigned pair = 0; pair < Pairs; pair++) begin
          re_s3[pair] <= join_product(re_s2[2*pair]) + join_product(re_s2[2*pair+1]);
          im_s3[pair] <= join_product(im_s2[2*pair]) + join_product(im_s2[2*pair+1]);
        end
      end
    end
  end

  // QUAD SUMS
  // The rounding half rides in the first quad so the last stage is one add.
  logic valid_s4;
  sum_t re_quad [Quads];
  sum_t im_quad [Quads];
  sum_t re_s4   [Quads];
  sum_t im_s4   [Quads];

  always_comb begin
    for (int unsigned quad = 0; quad < Quads; quad++) begin
      re_quad[quad] = (quad == 0) ? RoundHalf : '0;
      im_quad[quad] = (quad == 0) ? RoundHalf : '0;
      for (int unsigned pair = 0; pair < PairsPerQuad; pair++) begin
        re_quad[quad] += re_s3[quad*PairsPerQuad+pair];
        im_quad[quad] += im_s3[quad*PairsPerQuad+pair];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      re_s4    <= '{default: '0};
      im_s4    <= '{default: '0};
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        re_s4 <= re_quad;
        im_s4 <= im_quad;
      end
    end
  end

  // ROUND AND SATURATE
  function automatic logic [StoreW-1:0] saturate(sum_t total);
    sum_t scaled;
    scaled = total >>> UnityBits;
    if (scaled > sum_t'(StoreMax)) begin
      return StoreW'(StoreMax);
    end
    if (scaled < -sum_t'(StoreMax)) begin
      return StoreW'(-StoreMax);
    end
    return StoreW'(scaled);
  endfunction

  logic    valid_s5;
  stored_t out_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      out_s5   <= '0;
    end else begin
      valid_s5 <= valid_s4;
      if (valid_s4) begin
        out_s5.re <= saturate(re_s4[0] + re_s4[1]);
        out_s5.im <= saturate(im_s4[0] + im_s4[1]);
      end
    end
  end

  assign out_valid_o = valid_s5;
  assign out_o       = out_s5;
  assign busy_o      = valid_s0 || valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i |-> rate_i != 2'd3)
  else $error("filter issued with rate 3");
  for (genvar tap = 0; tap < Taps; tap++) begin : g_level_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_i |-> history_i[tap].re != -8 && history_i[tap].im != -8)
    else $error("history level outside the odd levels");
  end
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |=> valid_s3)
  else $error("filter lost a sample between stages");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
