package svr_host_tb_pkg;

  // OWNERS OF THE REGISTER WINDOW
  localparam int OwnerNone = -1;  // unmapped, SLVERR
  localparam int OwnerAbsent = -2;  // channel or band the build lacks
  localparam int OwnerHost = -3;
  localparam int UnitCtx = 0;
  localparam int UnitDfe = 1;
  localparam int UnitSearch = 2;
  localparam int UnitLoop = 3;
  localparam int UnitLock = 4;
  localparam int UnitCode = 5;
  localparam int NumUnits = 6;

  // HOST REGISTERS
  localparam logic [19:0] RegId = 20'h00000;
  localparam logic [19:0] RegVersion = 20'h00004;
  localparam logic [19:0] RegBuild = 20'h00008;
  localparam logic [19:0] RegIrqStatus = 20'h00010;
  localparam logic [19:0] RegIrqEnable = 20'h00014;
  localparam logic [19:0] RegIrqRaw = 20'h00018;
  localparam logic [19:0] RegError = 20'h00020;

  localparam logic [19:0] RingBase = 20'h00000;
  localparam logic [19:0] RingSize = 20'h00004;
  localparam logic [19:0] RingRecSize = 20'h00008;
  localparam logic [19:0] RingCtrl = 20'h0000C;
  localparam logic [19:0] RingWrIndex = 20'h00010;
  localparam logic [19:0] RingRdIndex = 20'h00014;
  localparam logic [19:0] RingThreshold = 20'h00018;
  localparam logic [19:0] RingTimeout = 20'h0001C;
  localparam logic [19:0] RingLost = 20'h00020;
  localparam logic [19:0] RingStatus = 20'h00024;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam int IrqThreshold0 = 0;
  localparam int IrqTimeout0 = 3;
  localparam int IrqRingError = 6;
  localparam int IrqLost = 7;
  localparam int IrqSearchDone = 8;
  localparam int IrqSlip = 9;
  localparam int IrqChannelError = 10;
  localparam int IrqTic = 11;

  localparam int RingBeats[3] = '{8, 4, 4};

  function automatic logic [19:0] ring_reg(int ring, logic [19:0] offset);
    return 20'h00100 + 20'(ring) * 20'h40 + offset;
  endfunction

  // Written from the register map of the specification, apart from the RTL.
  function automatic int owner(logic [19:0] addr, int engines, int bands);
    int page = int'(addr[19:12]);
    int channel = int'(addr[13:8]);
    int offset = int'(addr[7:0]);
    if (addr[1:0] != 0) return OwnerNone;
    if (addr < 20'h01000) return OwnerHost;
    if (page == 1) return UnitCtx;
    if (page == 2) return int'(addr[11:8]) < bands ? UnitDfe : OwnerAbsent;
    if (page == 3) return UnitSearch;
    if (page == 4) return addr[11] ? UnitLock : UnitLoop;
    if (page == 5) return UnitCode;
    if (page == 6) return addr[11] ? OwnerNone : UnitCode;
    if (page >= 8 && page <= 11) begin
      if (channel >= 3 * engines) return OwnerAbsent;
      if (offset < 'h80) return UnitCtx;
      if (offset < 'hC0) return UnitLoop;
      return UnitLock;
    end
    if (page >= 'h10 && page <= 'h1F) return UnitCode;
    return OwnerNone;
  endfunction

endpackage
