// Carrier and code loop filters with carrier aiding and their per-channel integrators.
module svr_loop_filter
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter  svr_cfg_t    Cfg      = SvrCfgDefault,
    localparam int unsigned Channels = SlotsPerSample * Cfg.Engines,
    localparam int unsigned ChanW    = $clog2(Channels)
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE, SEE THE STAGE OFFSETS
    input logic start_i,  // PLL error at angle_i

    // OPERANDS, EACH VALID IN ITS OWN CLOCK
    input logic signed [ ErrW-1:0] angle_i,      // PLL at the start, FLL five clocks later
    input logic                    fll_valid_i,  // with the FLL error
    input logic signed [ ErrW-1:0] dll_i,        // twelve clocks after the start
    input logic signed [CoefW-1:0] carr_coef_i,  // PLL K1, K2, K3, then FLL K1, K2
    input logic signed [CoefW-1:0] code_coef_i,  // DLL K1, K2
    input logic signed [CoefW-1:0] aid_coef_i,

    // STATE
    input logic                  read_i,
    input logic [     ChanW-1:0] read_addr_i,
    input logic                  fresh_i,      // clock after the read
    input logic [CarrPhaseW-1:0] carr_in_i,    // clock after the read
    input logic [ CodeFracW-1:0] code_in_i,    // clock after the read
    input logic                  write_i,
    input logic [     ChanW-1:0] write_addr_i,

    // RESULTS, SIXTEEN CLOCKS AFTER THE START
    output logic [CarrPhaseW-1:0] carr_word_o,
    output logic [ CodeFracW-1:0] code_word_o,
    output logic [          31:0] freq_o,       // carrier integrator at NCO scale
    output logic [          31:0] code_int_o    // code integrator at NCO scale
);

  localparam int unsigned Steps = StWrite - StPll;  // 16
  localparam int unsigned StateW = 3 * IntW + CarrPhaseW;
  localparam int unsigned EffW = CoefW + ErrW;
  localparam int unsigned AidW = 2 * CoefW;

  typedef logic signed [IntW-1:0] int_t;

  // LOCAL STAGES
  logic [Steps:1] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Steps-1:1], start_i};
    end
  end

  // STATE RAM
  logic [StateW-1:0] state_rdata;
  logic [StateW-1:0] state_wdata;

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   (StateW),
      .MaskGran(StateW)
  ) u_state_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (write_i),
      .waddr_i(write_addr_i),
      .wmask_i('1),
      .wdata_i(state_wdata),
      .re_i   (read_i),
      .raddr_i(read_addr_i),
      .rdata_o(state_rdata)
  );

  // CARRIER PRODUCTS
  logic signed [ErrW-1:0] pll_err_q;
  logic signed [ErrW-1:0] fll_err_q;
  logic signed [ErrW-1:0] carr_err;
  logic signed [EffW-1:0] carr_prod;

  always_comb begin
    carr_err = pll_err_q;
    if (start_i) begin
      carr_err = angle_i;
    end else if (step_q[5]) begin
      carr_err = fll_valid_i ? angle_i : '0;
    end else if (step_q[6]) begin
      carr_err = fll_err_q;
    end
  end

  svr_loop_mul #(
      .AW(CoefW),
      .BW(ErrW)
  ) u_carr_mul (
      .clk(clk),
      .a_i(carr_coef_i),
      .b_i(carr_err),
      .p_o(carr_prod)
  );

  int_t pll_p1_q;
  int_t pll_p2_q;
  int_t pll_p3_q;
  int_t fll_f1_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      pll_err_q <= angle_i;
    end
    if (step_q[5]) begin
      fll_err_q <= fll_valid_i ? angle_i : '0;
    end
    if (step_q[2]) begin
      pll_p1_q <= IntW'(carr_prod);
    end
    if (step_q[3]) begin
      pll_p2_q <= IntW'(carr_prod);
    end
    if (step_q[4]) begin
      pll_p3_q <= IntW'(carr_prod);
    end
    if (step_q[7]) begin
      fll_f1_q <= IntW'(carr_prod);
    end
  end

  // CARRIER INTEGRATORS
  // A channel whose filters were never seeded starts from the words the dump
  // ran with and a zero rate.
  int_t                         rate_q;
  int_t                         freq_q;
  int_t                         rate_new_q;
  int_t                         freq_new_q;
  int_t                         code_q;
  int_t                         code_held_q;
  logic        [CarrPhaseW-1:0] base_q;
  logic        [CarrPhaseW-1:0] base_held_q;
  logic        [CarrPhaseW-1:0] carr_word_q;
  logic signed [CarrPhaseW-1:0] delta_q;

  always_ff @(posedge clk) begin
    if (step_q[6]) begin
      if (fresh_i) begin
        rate_q <= '0;
        freq_q <= {carr_in_i, IntFracW'(0)};
        code_q <= {code_in_i, IntFracW'(0)};
        base_q <= carr_in_i;
      end else begin
        rate_q <= state_rdata[0+:IntW];
        freq_q <= state_rdata[IntW+:IntW];
        code_q <= state_rdata[2*IntW+:IntW];
        base_q <= state_rdata[3*IntW+:CarrPhaseW];
      end
    end
    if (step_q[8]) begin
      rate_new_q  <= rate_q + pll_p3_q + IntW'(carr_prod);
      code_held_q <= code_q;
    end
    if (step_q[9]) begin
      freq_new_q <= freq_q + rate_new_q + pll_p2_q + fll_f1_q;
    end
    if (step_q[10]) begin
      carr_word_q <= CarrPhaseW'((freq_new_q + pll_p1_q) >> IntFracW);
    end
    if (step_q[11]) begin
      delta_q     <= carr_word_q - base_q;
      base_held_q <= base_q;
    end
  end

  // CODE PRODUCTS
  logic signed [     ErrW-1:0] dll_err_q;
  logic signed [     EffW-1:0] code_prod;
  /* verilator lint_off UNUSEDSIGNAL */  // the aiding product is kept modulo 2^60
  logic signed [     AidW-1:0] aid_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  int_t                        dll_d1_q;
  int_t                        aid_q;
  int_t                        code_new_q;
  logic        [CodeFracW-1:0] code_word_q;

  svr_loop_mul #(
      .AW(CoefW),
      .BW(ErrW)
  ) u_code_mul (
      .clk(clk),
      .a_i(code_coef_i),
      .b_i(step_q[13] ? dll_err_q : dll_i),
      .p_o(code_prod)
  );

  svr_loop_mul #(
      .AW(CoefW),
      .BW(CoefW)
  ) u_aid_mul (
      .clk(clk),
      .a_i(aid_coef_i),
      .b_i(delta_q),
      .p_o(aid_prod)
  );

  // CODE INTEGRATOR
  always_ff @(posedge clk) begin
    if (step_q[12]) begin
      dll_err_q <= dll_i;
    end
    if (step_q[14]) begin
      dll_d1_q <= IntW'(code_prod);
      aid_q    <= IntW'(aid_prod);
    end
    if (step_q[15]) begin
      code_new_q  <= code_held_q + IntW'(code_prod);
      code_word_q <= CodeFracW'((code_held_q + IntW'(code_prod) + dll_d1_q + aid_q) >> IntFracW);
    end
  end

  // WRITE-BACK AND RESULTS
  assign state_wdata = {base_held_q, code_new_q, freq_new_q, rate_new_q};
  assign carr_word_o = carr_word_q;
  assign code_word_o = code_word_q;
  assign freq_o      = freq_new_q[IntW-1:IntFracW];
  assign code_int_o  = code_new_q[IntW-1:IntFracW];

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_write_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> step_q[Steps])
  else $error("filter state written outside its clock");

  a_read_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> step_q[5])
  else $error("filter state read outside its clock");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
