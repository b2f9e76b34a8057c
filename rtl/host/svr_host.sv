// Host port of the block with register routing, interrupts and the record writer.
module svr_host #(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type reg_req_t = svr_pkg::svr_reg_req_t,
    parameter type reg_rsp_t = svr_pkg::svr_reg_rsp_t,
    parameter type rec_beat_t = svr_pkg::svr_rec_beat_t,
    parameter type event_t = svr_pkg::svr_event_t,
    localparam int unsigned NumUnits = 6,
    localparam int unsigned NumRings = svr_pkg::NumRings,
    localparam int unsigned AxilAddrW = Cfg.AxilAddrW,
    localparam int unsigned RegDataW = svr_pkg::RegDataW,
    localparam int unsigned AddrW = Cfg.AxiAddrW,
    localparam int unsigned DataW = Cfg.AxiDataW,
    localparam int unsigned IdW = Cfg.AxiIdW
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [ AxilAddrW-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [  RegDataW-1:0] s_axil_wdata,
    input  logic [RegDataW/8-1:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [ AxilAddrW-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [  RegDataW-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // AXI4 WRITE MASTER
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [    IdW-1:0] m_axi_awid,
    output logic [  AddrW-1:0] m_axi_awaddr,
    output logic [        7:0] m_axi_awlen,
    output logic [        2:0] m_axi_awsize,
    output logic [        1:0] m_axi_awburst,
    output logic [        3:0] m_axi_awcache,
    output logic [        2:0] m_axi_awprot,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [  DataW-1:0] m_axi_wdata,
    output logic [DataW/8-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [    IdW-1:0] m_axi_bid,
    input  logic [        1:0] m_axi_bresp,

    output logic irq_o,

    // UNIT REGISTER PORTS
    output logic     unit_req_valid_o[NumUnits],
    input  logic     unit_req_ready_i[NumUnits],
    output reg_req_t unit_req_o      [NumUnits],
    input  logic     unit_rsp_valid_i[NumUnits],
    output logic     unit_rsp_ready_o[NumUnits],
    input  reg_rsp_t unit_rsp_i      [NumUnits],

    // RECORD STREAMS
    input  logic      rec_valid_i[NumRings],
    output logic      rec_ready_o[NumRings],
    input  rec_beat_t rec_beat_i [NumRings],
    input  logic [svr_pkg::RecDropW-1:0] rec_drop_i [NumRings],

    input event_t event_i
);

  typedef enum logic [2:0] {
    UnitCtx    = 3'd0,
    UnitDfe    = 3'd1,
    UnitSearch = 3'd2,
    UnitLoop   = 3'd3,
    UnitLock   = 3'd4,
    UnitCode   = 3'd5
  } unit_e;

  typedef enum logic [1:0] {
    TargetLocal,   // identity, interrupts, errors and rings
    TargetUnit,
    TargetAbsent,  // a channel or band the build lacks
    TargetNone
  } target_e;

  localparam int unsigned NumIndexW = 32;
  localparam int unsigned SizeW = 5;
  localparam int unsigned PageLsb = 12;
  localparam int unsigned PageW = AxilAddrW - PageLsb;
  localparam int unsigned NumChannels = svr_pkg::SlotsPerSample * Cfg.Engines;
  localparam int unsigned ChannelLsb = 8;
  localparam int unsigned ChannelW = svr_pkg::ChannelW;
  localparam int unsigned BandLsb = 8;
  localparam int unsigned BandFieldW = 4;
  localparam int unsigned HalfPageBit = 11;

  // 4 KB pages of the register window
  localparam logic [PageW-1:0] PageHost = 'h00;
  localparam logic [PageW-1:0] PageTime = 'h01;
  localparam logic [PageW-1:0] PageDfe = 'h02;
  localparam logic [PageW-1:0] PageSearch = 'h03;
  localparam logic [PageW-1:0] PageLoopLock = 'h04;
  localparam logic [PageW-1:0] PageCodeSlots = 'h05;
  localparam logic [PageW-1:0] PageSecondary = 'h06;
  localparam logic [PageW-1:0] PageChannelFirst = 'h08;
  localparam logic [PageW-1:0] PageChannelLast = 'h0B;
  localparam logic [PageW-1:0] PageCodeFirst = 'h10;
  localparam logic [PageW-1:0] PageCodeLast = 'h1F;

  // offsets inside a channel block
  localparam logic [7:0] ChannelLoopFirst = 8'h80;
  localparam logic [7:0] ChannelLockFirst = 8'hC0;

  logic     [          1:0] active_q;
  logic                     active;

  logic                     req_valid;
  logic                     req_ready;
  reg_req_t                 req;
  logic                     rsp_valid;
  reg_rsp_t                 rsp;

  target_e                  target;
  unit_e                    target_unit;
  target_e                  target_q;
  unit_e                    target_unit_q;
  logic                     decoded_q;
  logic                     req_go;
  logic                     req_fire;
  logic                     quick_valid_q;
  reg_rsp_t                 quick_rsp_q;
  logic                     pending_q;
  unit_e                    pending_unit_q;
  reg_rsp_t                 local_rsp;

  logic                     ring_ctrl_write [NumRings];
  logic                     ring_ctrl_enable[NumRings];
  logic     [    AddrW-1:0] ring_base       [NumRings];
  logic     [    SizeW-1:0] ring_size       [NumRings];
  logic     [NumIndexW-1:0] ring_rd_index   [NumRings];
  logic                     ring_enable     [NumRings];
  logic                     ring_error      [NumRings];
  logic                     ring_idle       [NumRings];
  logic     [NumIndexW-1:0] ring_wr_index   [NumRings];
  logic     [NumIndexW-1:0] ring_lost       [NumRings];
  logic                     ring_publish    [NumRings];
  logic                     ring_lost_event [NumRings];
  logic                     ring_error_event[NumRings];

  // RESET RELEASE
  // Ports stay closed for two clocks after reset, so units that leave reset
  // on the same edge are settled before the first access.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else begin
      active_q <= {active_q[0], 1'b1};
    end
  end

  assign active = active_q[1];

  // REGISTER PORT
  svr_axil_slave #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .AddrW    (AxilAddrW)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_i      (active),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_o         (req),
      .rsp_valid_i   (rsp_valid),
      .rsp_i         (rsp)
  );

  // ADDRESS DECODE
  // Channels and bands the build lacks read as zero and refuse writes here,
  // so the units only ever see their own instances.
  always_comb begin
    logic [     PageW-1:0] page;
    logic [  ChannelW-1:0] channel;
    logic [BandFieldW-1:0] band;
    logic [           7:0] channel_offset;

    page           = req.addr[AxilAddrW-1:PageLsb];
    channel        = req.addr[ChannelLsb+:ChannelW];
    band           = req.addr[BandLsb+:BandFieldW];
    channel_offset = req.addr[7:0];
    target         = TargetNone;
    target_unit    = UnitCtx;

    if (page == PageHost) begin
      target = TargetLocal;
    end else if (page == PageTime) begin
      target = TargetUnit;
    end else if (page == PageDfe) begin
      target      = (32'(band) < Cfg.Bands) ? TargetUnit : TargetAbsent;
      target_unit = UnitDfe;
    end else if (page == PageSearch) begin
      target      = TargetUnit;
      target_unit = UnitSearch;
    end else if (page == PageLoopLock) begin
      target      = TargetUnit;
      target_unit = req.addr[HalfPageBit] ? UnitLock : UnitLoop;
    end else if (page == PageCodeSlots || (page == PageSecondary && !req.addr[HalfPageBit])) begin
      target      = TargetUnit;
      target_unit = UnitCode;
    end else if (page >= PageChannelFirst && page <= PageChannelLast) begin
      target = (32'(channel) < NumChannels) ? TargetUnit : TargetAbsent;
      if (channel_offset >= ChannelLockFirst) begin
        target_unit = UnitLock;
      end else if (channel_offset >= ChannelLoopFirst) begin
        target_unit = UnitLoop;
      end
    end else if (page >= PageCodeFirst && page <= PageCodeLast) begin
      target      = TargetUnit;
      target_unit = UnitCode;
    end

    if (req.addr[1:0] != 2'b00) begin
      target = TargetNone;
    end
  end

  // The decode is registered, so a request waits one clock before it is
  // routed. The request stays stable while it waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q     <= 1'b0;
      target_q      <= TargetNone;
      target_unit_q <= UnitCtx;
    end else begin
      decoded_q     <= req_valid && !req_fire;
      target_q      <= target;
      target_unit_q <= target_unit;
    end
  end

  // ROUTING
  assign req_go    = req_valid && decoded_q;
  assign req_ready = req_go && (target_q != TargetUnit || unit_req_ready_i[target_unit_q]);
  assign req_fire  = req_valid && req_ready;

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    assign unit_req_valid_o[unit] = req_go && target_q == TargetUnit && target_unit_q == unit_e'(unit);
    assign unit_req_o[unit] = req;
    assign unit_rsp_ready_o[unit] = pending_q && pending_unit_q == unit_e'(unit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quick_valid_q  <= 1'b0;
      quick_rsp_q    <= '0;
      pending_q      <= 1'b0;
      pending_unit_q <= UnitCtx;
    end else begin
      quick_valid_q <= req_fire && target_q != TargetUnit;
      if (req_fire) begin
        case (target_q)
          TargetLocal: quick_rsp_q <= local_rsp;
          TargetAbsent: begin
            quick_rsp_q       <= '0;
            quick_rsp_q.error <= req.write;
          end
          TargetNone: begin
            quick_rsp_q       <= '0;
            quick_rsp_q.error <= 1'b1;
          end
          default:     ;
        endcase
      end
      if (req_fire && target_q == TargetUnit) begin
        pending_q      <= 1'b1;
        pending_unit_q <= target_unit_q;
      end else if (pending_q && unit_rsp_valid_i[pending_unit_q]) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign rsp_valid = quick_valid_q || (pending_q && unit_rsp_valid_i[pending_unit_q]);
  assign rsp       = quick_valid_q ? quick_rsp_q : unit_rsp_i[pending_unit_q];

  // HOST REGISTERS
  svr_host_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .event_t  (event_t)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .active_i          (active),
      .req_valid_i       (req_fire && target_q == TargetLocal),
      .req_i             (req),
      .rsp_o             (local_rsp),
      .event_i           (event_i),
      .ring_ctrl_write_o (ring_ctrl_write),
      .ring_ctrl_enable_o(ring_ctrl_enable),
      .ring_base_o       (ring_base),
      .ring_size_o       (ring_size),
      .ring_rd_index_o   (ring_rd_index),
      .ring_enable_i     (ring_enable),
      .ring_error_i      (ring_error),
      .ring_idle_i       (ring_idle),
      .ring_wr_index_i   (ring_wr_index),
      .ring_lost_i       (ring_lost),
      .ring_publish_i    (ring_publish),
      .ring_lost_event_i (ring_lost_event),
      .ring_error_event_i(ring_error_event),
      .irq_o             (irq_o)
  );

  // RECORD WRITER
  svr_rec_writer #(
      .Cfg       (Cfg),
      .rec_beat_t(rec_beat_t)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .active_i          (active),
      .rec_valid_i       (rec_valid_i),
      .rec_ready_o       (rec_ready_o),
      .rec_beat_i        (rec_beat_i),
      .rec_drop_i        (rec_drop_i),
      .ring_ctrl_write_i (ring_ctrl_write),
      .ring_ctrl_enable_i(ring_ctrl_enable),
      .ring_base_i       (ring_base),
      .ring_size_i       (ring_size),
      .ring_rd_index_i   (ring_rd_index),
      .ring_enable_o     (ring_enable),
      .ring_error_o      (ring_error),
      .ring_idle_o       (ring_idle),
      .ring_wr_index_o   (ring_wr_index),
      .ring_lost_o       (ring_lost),
      .ring_publish_o    (ring_publish),
      .ring_lost_event_o (ring_lost_event),
      .ring_error_event_o(ring_error_event),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp)
  );

  // PARAMETER CHECKS
  if (AxilAddrW != svr_pkg::RegAddrW) begin : g_bad_addr
    $error("svr_host needs the register port to span the register bus address");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        !unit_rsp_valid_i[unit] || (pending_q && pending_unit_q == unit_e'(unit)) ||
        (req_fire && target_q == TargetUnit && target_unit_q == unit_e'(unit)))
    else $error("unit %0d answered an access it was not given", unit);

    logic     waiting_q;
    reg_req_t held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        held_q    <= '0;
      end else begin
        waiting_q <= unit_req_valid_o[unit] && !unit_req_ready_i[unit];
        held_q    <= unit_req_o[unit];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        !waiting_q || (unit_req_valid_o[unit] && unit_req_o[unit] == held_q))
    else $error("unit %0d request dropped or changed before ready", unit);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(quick_valid_q && pending_q))
  else $error("two register responses pending");

  assert property (@(posedge clk) disable iff (!rst_n) !req_valid || !pending_q)
  else $error("register request issued while a unit access is pending");

  assert property (@(posedge clk) disable iff (!rst_n) active || !(
      s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready || s_axil_bvalid ||
      s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || irq_o))
  else $error("a port is open during the two clocks after reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
