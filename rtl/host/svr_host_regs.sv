// Identity, interrupt, error and ring registers of the host port.
module svr_host_regs #(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type reg_req_t = svr_pkg::svr_reg_req_t,
    parameter type reg_rsp_t = svr_pkg::svr_reg_rsp_t,
    parameter type event_t = svr_pkg::svr_event_t,
    localparam int unsigned NumRings = svr_pkg::NumRings,
    localparam int unsigned IndexW = 32,
    localparam int unsigned SizeW = 5,
    localparam int unsigned AddrW = Cfg.AxiAddrW
) (
    input logic clk,
    input logic rst_n,
    input logic active_i,

    // LOCAL ACCESS
    input  logic     req_valid_i,
    input  reg_req_t req_i,
    output reg_rsp_t rsp_o,

    input event_t event_i,

    // RING CONTROL
    output logic              ring_ctrl_write_o [NumRings],
    output logic              ring_ctrl_enable_o[NumRings],
    output logic [ AddrW-1:0] ring_base_o       [NumRings],
    output logic [ SizeW-1:0] ring_size_o       [NumRings],
    output logic [IndexW-1:0] ring_rd_index_o   [NumRings],

    // RING STATE
    input logic              ring_enable_i     [NumRings],
    input logic              ring_error_i      [NumRings],
    input logic              ring_idle_i       [NumRings],
    input logic [IndexW-1:0] ring_wr_index_i   [NumRings],
    input logic [IndexW-1:0] ring_lost_i       [NumRings],
    input logic              ring_publish_i    [NumRings],
    input logic              ring_lost_event_i [NumRings],
    input logic              ring_error_event_i[NumRings],

    output logic irq_o
);

  localparam int unsigned DataW = svr_pkg::RegDataW;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned OffsetW = 12;
  localparam int unsigned NumIrq = svr_pkg::NumIrq;
  localparam int unsigned NumErrors = 5;
  localparam int unsigned FieldW = 16;  // threshold and timeout
  localparam int unsigned TickW = 10;  // timeout unit of 1,024 clocks
  localparam int unsigned TimerW = FieldW + TickW;
  localparam int unsigned RingSizeMin = 12;
  localparam int unsigned RingSizeMax = 24;
  localparam int unsigned RecBeatBytes = svr_pkg::RecBeatW / 8;
  localparam int unsigned RecBytes[NumRings] = '{
      svr_pkg::DumpRecBeats * RecBeatBytes,
      svr_pkg::MeasRecBeats * RecBeatBytes,
      svr_pkg::AcqRecBeats * RecBeatBytes
  };

  // IDENTITY
  localparam logic [DataW-1:0] IdValue = 32'h5356_524E;
  localparam logic [DataW-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataW-1:0] BuildValue =
      (DataW'(Cfg.Engines) & 32'h1F) | ((DataW'(Cfg.Bands) & 32'h3) << 8) |
      ((DataW'(Cfg.FftLog2Max) & 32'hF) << 16);

  // GLOBAL REGISTER OFFSETS
  localparam logic [OffsetW-1:0] OffId = 12'h000;
  localparam logic [OffsetW-1:0] OffVersion = 12'h004;
  localparam logic [OffsetW-1:0] OffBuild = 12'h008;
  localparam logic [OffsetW-1:0] OffIrqStatus = 12'h010;
  localparam logic [OffsetW-1:0] OffIrqEnable = 12'h014;
  localparam logic [OffsetW-1:0] OffIrqRaw = 12'h018;
  localparam logic [OffsetW-1:0] OffError = 12'h020;

  // RING REGISTER BLOCKS
  localparam logic [OffsetW-1:0] RingBlockBase = 12'h100;
  localparam int unsigned RingStrideLog2 = 6;
  localparam logic [5:0] OffBase = 6'h00;
  localparam logic [5:0] OffSize = 6'h04;
  localparam logic [5:0] OffRecSize = 6'h08;
  localparam logic [5:0] OffCtrl = 6'h0C;
  localparam logic [5:0] OffWrIndex = 6'h10;
  localparam logic [5:0] OffRdIndex = 6'h14;
  localparam logic [5:0] OffThreshold = 6'h18;
  localparam logic [5:0] OffTimeout = 6'h1C;
  localparam logic [5:0] OffLost = 6'h20;
  localparam logic [5:0] OffStatus = 6'h24;

  // ERROR BITS
  localparam int unsigned ErrRingAxi = 0;
  localparam int unsigned ErrOverrun = 1;
  localparam int unsigned ErrStale = 2;
  localparam int unsigned ErrRefused = 3;
  localparam int unsigned ErrSaturation = 4;

  // STATUS bits
  localparam int unsigned StatusErrorStop = 0;
  localparam int unsigned StatusIdle = 1;
  localparam int unsigned StatusFull = 2;

  logic   [  OffsetW-1:0] offset;
  logic   [    DataW-1:0] byte_mask;
  logic   [    DataW-1:0] write_bits;
  logic                   write;
  logic                   ring_hit;
  logic   [          1:0] ring_sel;
  logic   [          5:0] ring_offset;

  logic   [   NumIrq-1:0] irq_status_q;
  logic   [   NumIrq-1:0] irq_enable_q;
  logic   [   NumIrq-1:0] irq_fire;
  logic   [   NumIrq-1:0] irq_raw;
  logic                   irq_q;
  logic   [NumErrors-1:0] error_q;
  logic   [NumErrors-1:0] error_fire;
  event_t                 event_q;

  logic   [    DataW-1:0] base_q        [NumRings];
  logic   [    SizeW-1:0] size_q        [NumRings];
  logic   [   IndexW-1:0] rd_index_q    [NumRings];
  logic   [   FieldW-1:0] threshold_q   [NumRings];
  logic   [   FieldW-1:0] timeout_q     [NumRings];
  logic   [   IndexW-1:0] unread_q      [NumRings];
  logic                   publish_q     [NumRings];
  logic                   publish_late_q[NumRings];
  logic   [   TimerW-1:0] timer_q       [NumRings];
  logic                   timed_out_q   [NumRings];
  logic                   lost_event_q  [NumRings];
  logic                   error_event_q [NumRings];
  logic                   threshold_met[NumRings];
  logic                   threshold_fire[NumRings];
  logic                   timeout_fire  [NumRings];
  logic                   full          [NumRings];

  logic   [    DataW-1:0] read_data;
  logic                   read_error;
  logic                   write_error;

  // DECODE
  assign offset      = OffsetW'(req_i.addr);
  assign write       = req_valid_i && req_i.write;
  assign ring_hit    = offset[OffsetW-1:8] == RingBlockBase[OffsetW-1:8] && offset[7:6] != 2'd3;
  assign ring_sel    = offset[7:RingStrideLog2];
  assign ring_offset = offset[RingStrideLog2-1:0];

  for (genvar lane = 0; lane < StrbW; lane++) begin : g_byte_mask
    assign byte_mask[lane*8+:8] = {8{req_i.strb[lane]}};
  end

  assign write_bits = req_i.wdata & byte_mask;

  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] old_value);
    return (old_value & ~byte_mask) | write_bits;
  endfunction

  // READ MUX AND ACCESS CHECKS
  // BASE and SIZE move only while the ring is disabled and idle, because a
  // burst in flight was addressed with the old values. Read-only registers,
  // WR_INDEX among them, ignore writes.
  always_comb begin
    logic [DataW-1:0] new_size;
    read_data   = '0;
    read_error  = 1'b0;
    write_error = 1'b0;
    new_size    = '0;

    if (ring_hit) begin
      new_size = merge(DataW'(size_q[ring_sel]));
      case (ring_offset)
        OffBase: begin
          read_data   = base_q[ring_sel];
          write_error = ring_enable_i[ring_sel] || !ring_idle_i[ring_sel];
        end
        OffSize: begin
          read_data = DataW'(size_q[ring_sel]);
          write_error = ring_enable_i[ring_sel] || !ring_idle_i[ring_sel] ||
              new_size < DataW'(RingSizeMin) || new_size > DataW'(RingSizeMax);
        end
        OffRecSize: read_data = DataW'(RecBytes[ring_sel]);
        OffCtrl: read_data = DataW'(ring_enable_i[ring_sel]);
        OffWrIndex: read_data = ring_wr_index_i[ring_sel];
        OffRdIndex: read_data = rd_index_q[ring_sel];
        OffThreshold: read_data = DataW'(threshold_q[ring_sel]);
        OffTimeout: read_data = DataW'(timeout_q[ring_sel]);
        OffLost: read_data = ring_lost_i[ring_sel];
        OffStatus: begin
          read_data[StatusErrorStop] = ring_error_i[ring_sel];
          read_data[StatusIdle]      = ring_idle_i[ring_sel];
          read_data[StatusFull]      = full[ring_sel];
        end
        default: begin
          read_error  = 1'b1;
          write_error = 1'b1;
        end
      endcase
    end else begin
      case (offset)
        OffId: read_data = IdValue;
        OffVersion: read_data = VersionValue;
        OffBuild: read_data = BuildValue;
        OffIrqStatus: read_data = DataW'(irq_status_q);
        OffIrqEnable: read_data = DataW'(irq_enable_q);
        OffIrqRaw: read_data = DataW'(irq_raw);
        OffError: read_data = DataW'(error_q);
        default: begin
          read_error  = 1'b1;
          write_error = 1'b1;
        end
      endcase
    end
  end

  assign rsp_o.rdata = req_i.write ? '0 : read_data;
  assign rsp_o.error = req_i.write ? write_error : read_error;

  // RING REGISTERS
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic selected;

    assign selected = write && !write_error && ring_hit && ring_sel == 2'(ring);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base_q[ring]      <= '0;
        size_q[ring]      <= SizeW'(RingSizeMin);
        rd_index_q[ring]  <= '0;
        threshold_q[ring] <= '0;
        timeout_q[ring]   <= '0;
      end else if (selected) begin
        case (ring_offset)
          OffBase: base_q[ring] <= merge(base_q[ring]);
          OffSize: size_q[ring] <= SizeW'(merge(DataW'(size_q[ring])));
          OffRdIndex: rd_index_q[ring] <= merge(rd_index_q[ring]);
          OffThreshold: threshold_q[ring] <= FieldW'(merge(DataW'(threshold_q[ring])));
          OffTimeout: timeout_q[ring] <= FieldW'(merge(DataW'(timeout_q[ring])));
          default: ;
        endcase
      end
    end

    assign ring_ctrl_write_o[ring]  = selected && ring_offset == OffCtrl && req_i.strb[0];
    assign ring_ctrl_enable_o[ring] = req_i.wdata[0];
    assign ring_base_o[ring]        = AddrW'(base_q[ring]);
    assign ring_size_o[ring]        = size_q[ring];
    assign ring_rd_index_o[ring]    = rd_index_q[ring];

    // Unread records, one cycle behind the indices
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unread_q[ring]       <= '0;
        publish_q[ring]      <= 1'b0;
        publish_late_q[ring] <= 1'b0;
        lost_event_q[ring]   <= 1'b0;
        error_event_q[ring]  <= 1'b0;
      end else begin
        unread_q[ring]       <= ring_wr_index_i[ring] - rd_index_q[ring];
        publish_q[ring]      <= ring_publish_i[ring];
        publish_late_q[ring] <= publish_q[ring];
        lost_event_q[ring]   <= ring_lost_event_i[ring];
        error_event_q[ring]  <= ring_error_event_i[ring];
      end
    end

    // The ring is full when every entry holds an unread record.
    assign full[ring] = (unread_q[ring] >> (size_q[ring] - SizeW'($clog2(RecBytes[ring])))) != '0;

    // THRESHOLD
    // A threshold of 0 acts as 1. publish_late_q lines up with the unread count that
    // includes the record, which the host may already have read.
    assign threshold_met[ring] = unread_q[ring] != '0 &&
        unread_q[ring] >= IndexW'(threshold_q[ring]);
    assign threshold_fire[ring] = publish_late_q[ring] && threshold_met[ring];

    // TIMEOUT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_q[ring]     <= '0;
        timed_out_q[ring] <= 1'b0;
      end else if (publish_q[ring] || unread_q[ring] == '0 || timeout_q[ring] == '0) begin
        timer_q[ring]     <= '0;
        timed_out_q[ring] <= 1'b0;
      end else if (!timed_out_q[ring]) begin
        timer_q[ring] <= timer_q[ring] + TimerW'(1);
        if (timeout_fire[ring]) begin
          timed_out_q[ring] <= 1'b1;
        end
      end
    end

    assign timeout_fire[ring] = !timed_out_q[ring] && !publish_q[ring] && unread_q[ring] != '0 &&
        timeout_q[ring] != '0 && timer_q[ring] + TimerW'(1) >= {timeout_q[ring], TickW'(0)};
  end

  // INTERRUPT SOURCES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_i;
    end
  end

  always_comb begin
    irq_fire = '0;
    irq_raw  = '0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      irq_fire[svr_pkg::IrqRingThreshold0+ring] = threshold_fire[ring];
      irq_fire[svr_pkg::IrqRingTimeout0+ring]   = timeout_fire[ring];
      irq_fire[svr_pkg::IrqRingError] |= error_event_q[ring];
      irq_fire[svr_pkg::IrqRecordLost] |= lost_event_q[ring];
      irq_raw[svr_pkg::IrqRingThreshold0+ring]  = threshold_met[ring];
      irq_raw[svr_pkg::IrqRingTimeout0+ring] = timed_out_q[ring];
      irq_raw[svr_pkg::IrqRingError] |= ring_error_i[ring];
    end
    irq_fire[svr_pkg::IrqAcqDone] = event_q.search_done;
    irq_fire[svr_pkg::IrqSlip] = |event_q.slip;
    irq_fire[svr_pkg::IrqChannelError]  = event_q.overrun || event_q.stale_write ||
        event_q.saturation;
    irq_fire[svr_pkg::IrqTic] = event_q.tic;
    irq_raw[svr_pkg::IrqRecordLost] = irq_fire[svr_pkg::IrqRecordLost];
    irq_raw[svr_pkg::IrqAcqDone] = irq_fire[svr_pkg::IrqAcqDone];
    irq_raw[svr_pkg::IrqSlip] = irq_fire[svr_pkg::IrqSlip];
    irq_raw[svr_pkg::IrqChannelError] = irq_fire[svr_pkg::IrqChannelError];
    irq_raw[svr_pkg::IrqTic] = irq_fire[svr_pkg::IrqTic];
  end

  always_comb begin
    error_fire                = '0;
    error_fire[ErrOverrun]    = event_q.overrun;
    error_fire[ErrStale]      = event_q.stale_write;
    error_fire[ErrRefused]    = event_q.search_refused;
    error_fire[ErrSaturation] = event_q.saturation;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      error_fire[ErrRingAxi] |= error_event_q[ring];
    end
  end

  // STATUS, ENABLE AND ERROR
  // A source that fires in the cycle of a clearing write keeps its bit set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      error_q      <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_q | irq_fire;
      error_q      <= error_q | error_fire;
      if (write && !ring_hit && offset == OffIrqStatus) begin
        irq_status_q <= (irq_status_q & ~NumIrq'(write_bits)) | irq_fire;
      end
      if (write && !ring_hit && offset == OffIrqEnable) begin
        irq_enable_q <= NumIrq'(merge(DataW'(irq_enable_q)));
      end
      if (write && !ring_hit && offset == OffError) begin
        error_q <= (error_q & ~NumErrors'(write_bits)) | error_fire;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q && active_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_checks
    logic                   busy;
    logic                   busy_q;
    logic [DataW+SizeW-1:0] placement;
    logic [DataW+SizeW-1:0] placement_q;

    // Explicit history registers, because $past inside a generate loop is
    // not reliable in the simulator.
    assign busy      = ring_enable_i[ring] || !ring_idle_i[ring];
    assign placement = {base_q[ring], size_q[ring]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q      <= 1'b0;
        placement_q <= '0;
      end else begin
        busy_q      <= busy;
        placement_q <= placement;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(size_q[ring]) >= RingSizeMin && 32'(size_q[ring]) <= RingSizeMax)
    else $error("ring %0d size outside the legal range", ring);

    assert property (@(posedge clk) disable iff (!rst_n) !busy_q || placement == placement_q)
    else $error("ring %0d BASE or SIZE changed while the ring was busy", ring);
  end

  logic [NumIrq-1:0] fired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_q <= '0;
    end else begin
      fired_q <= irq_fire;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (irq_status_q & fired_q) == fired_q)
  else $error("interrupt source fired and its status bit is clear");

  assert property (@(posedge clk) disable iff (!rst_n) !irq_o || active_i)
  else $error("interrupt raised while the block is coming out of reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
