// Widths, register layout and band settings of the sample front end.
package svr_dfe_pkg;

  import svr_pkg::*;

  // DATAPATH WIDTHS
  localparam int unsigned FracW = 4;  // fraction bits of every front-end rail
  localparam int unsigned DcFracW = 20;
  localparam int unsigned DcAccW = RawW + DcFracW;
  localparam int unsigned DcShiftW = 4;
  localparam int unsigned DcRoundW = RawW + FracW + 1;  // rounded estimate
  localparam int unsigned FrontW = RawW + FracW + 2;  // input less the estimate
  localparam int unsigned ThreshW = 10;
  localparam int unsigned HoldW = 16;
  localparam int unsigned NotchW = 12;  // notch input and output
  localparam int unsigned FilterW = 18;  // notch pole state
  localparam int unsigned ZeroW = 16;
  localparam int unsigned ZeroFracW = 14;
  localparam int unsigned ZeroExtraW = 15;  // zero fraction bits below the multiplier operand
  localparam int unsigned ZeroAccW = ZeroW + ZeroExtraW;
  localparam int unsigned StepW = 4;
  localparam int unsigned PoleW = 3;
  localparam int unsigned GradW = NotchW + 2;
  localparam int unsigned StepGradW = GradW + ZeroExtraW;  // gradient scaled by 2^(15 - m)
  localparam int unsigned OperandAW = ZeroW;
  localparam int unsigned OperandBW = FilterW;
  localparam int unsigned ProdW = OperandAW + OperandBW + 1;
  localparam int unsigned BiasW = ZeroFracW + 1;
  localparam int unsigned ScaleW = 10;
  localparam int unsigned ScaleShift = 13;
  localparam int unsigned AgcThreshW = 4;
  localparam int unsigned AgcCountW = 24;
  localparam int unsigned PulseCountW = 32;
  localparam int unsigned SlipCountW = 16;
  localparam int unsigned ExtraW = 2;  // strobes dropped in one period
  localparam int unsigned NumNotches = 2;
  localparam int unsigned Rails = 2;  // 0 is I, 1 is Q

  // REGISTER OFFSETS
  localparam int unsigned RegOffsetW = 8;
  localparam logic [RegOffsetW-1:0] RegDcCtrl = 8'h00;
  localparam logic [RegOffsetW-1:0] RegDcEst = 8'h04;
  localparam logic [RegOffsetW-1:0] RegBlankCtrl = 8'h08;
  localparam logic [RegOffsetW-1:0] RegBlankThresh = 8'h0C;
  localparam logic [RegOffsetW-1:0] RegBlankCount = 8'h10;
  localparam logic [RegOffsetW-1:0] RegSlipCount = 8'h14;
  localparam logic [RegOffsetW-1:0] RegNotch0Ctrl = 8'h20;
  localparam logic [RegOffsetW-1:0] RegNotch0Zero = 8'h24;
  localparam logic [RegOffsetW-1:0] RegNotch1Ctrl = 8'h28;
  localparam logic [RegOffsetW-1:0] RegNotch1Zero = 8'h2C;
  localparam logic [RegOffsetW-1:0] RegQuantScale = 8'h30;
  localparam logic [RegOffsetW-1:0] RegAgcCtrl = 8'h40;
  localparam logic [RegOffsetW-1:0] RegAgcWindow = 8'h44;
  localparam logic [RegOffsetW-1:0] RegAgcLow = 8'h48;
  localparam logic [RegOffsetW-1:0] RegAgcHigh = 8'h4C;
  localparam logic [RegOffsetW-1:0] RegAgcStatus = 8'h50;

  // BAND SETTINGS
  typedef struct packed {
    logic             enable;
    logic [StepW-1:0] step;    // adaptation shift
    logic [PoleW-1:0] pole;    // pole radius 1 - 2^-pole
  } svr_dfe_notch_cfg_t;

  typedef struct packed {
    logic                                dc_enable;
    logic [DcShiftW-1:0]                 dc_shift;
    logic                                blank_enable;
    logic [HoldW-1:0]                    blank_hold;
    logic [ThreshW-1:0]                  blank_thresh;
    svr_dfe_notch_cfg_t [NumNotches-1:0] notch;
    logic [ScaleW-1:0]                   scale;
    logic                                agc_manual;
    logic [AgcW-1:0]                     agc_code;      // manual code
    logic [AgcThreshW-1:0]               agc_thresh;
    logic [AgcCountW-1:0]                agc_window;
    logic [AgcCountW-1:0]                agc_low;
    logic [AgcCountW-1:0]                agc_high;
  } svr_dfe_cfg_t;

  // RESET VALUES
  localparam logic [DcShiftW-1:0] DcShiftReset = 4'd12;
  localparam logic [ThreshW-1:0] BlankThreshReset = 10'd192;
  localparam logic [StepW-1:0] StepReset = 4'd6;
  localparam logic [PoleW-1:0] PoleReset = 3'd7;
  localparam logic [ScaleW-1:0] ScaleReset = 10'd384;
  localparam logic [AgcW-1:0] AgcCodeReset = 6'd32;
  localparam logic [AgcThreshW-1:0] AgcThreshReset = 4'd3;
  localparam logic [AgcCountW-1:0] AgcWindowReset = 24'd4096;
  localparam logic [AgcCountW-1:0] AgcLowReset = 24'd512;
  localparam logic [AgcCountW-1:0] AgcHighReset = 24'd768;

endpackage
