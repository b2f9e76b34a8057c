// AXI4-Lite slave that serves one register access at a time over the internal register bus.
module svr_axil_slave #(
    parameter type reg_req_t = svr_pkg::svr_reg_req_t,
    parameter type reg_rsp_t = svr_pkg::svr_reg_rsp_t,
    parameter int unsigned AddrW = 20,
    localparam int unsigned DataW = svr_pkg::RegDataW,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk,
    input logic rst_n,
    input logic active_i,

    // AXI4-LITE SLAVE
    input  logic             s_axil_awvalid,
    output logic             s_axil_awready,
    input  logic [AddrW-1:0] s_axil_awaddr,
    input  logic [      2:0] s_axil_awprot,
    input  logic             s_axil_wvalid,
    output logic             s_axil_wready,
    input  logic [DataW-1:0] s_axil_wdata,
    input  logic [StrbW-1:0] s_axil_wstrb,
    output logic             s_axil_bvalid,
    input  logic             s_axil_bready,
    output logic [      1:0] s_axil_bresp,
    input  logic             s_axil_arvalid,
    output logic             s_axil_arready,
    input  logic [AddrW-1:0] s_axil_araddr,
    input  logic [      2:0] s_axil_arprot,
    output logic             s_axil_rvalid,
    input  logic             s_axil_rready,
    output logic [DataW-1:0] s_axil_rdata,
    output logic [      1:0] s_axil_rresp,

    // INTERNAL REGISTER BUS
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output reg_req_t req_o,
    input  logic     rsp_valid_i,
    input  reg_rsp_t rsp_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [1:0] {
    StateIdle,
    StateRequest,
    StateWait,
    StateRespond
  } state_e;

  state_e               state_q;
  logic                 is_write_q;
  reg_req_t             req_q;

  logic                 aw_full_q;
  logic     [AddrW-1:0] aw_addr_q;
  logic                 w_full_q;
  logic     [DataW-1:0] w_data_q;
  logic     [StrbW-1:0] w_strb_q;
  logic                 ar_full_q;
  logic     [AddrW-1:0] ar_addr_q;
  logic                 read_first_q;  // the held read completed before the held write

  logic                 b_valid_q;
  logic     [      1:0] b_resp_q;
  logic                 r_valid_q;
  logic     [DataW-1:0] r_data_q;
  logic     [      1:0] r_resp_q;

  logic                 aw_fire;
  logic                 w_fire;
  logic                 ar_fire;
  logic                 write_completing;
  logic                 start_write;
  logic                 start_read;

  // ADDRESS AND DATA PHASES
  // Each channel has a one-entry holding register, so AW and W complete in
  // either order and the next access can queue behind the one being served.
  assign s_axil_awready = active_i && !aw_full_q;
  assign s_axil_wready = active_i && !w_full_q;
  assign s_axil_arready = active_i && !ar_full_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;

  assign write_completing = (aw_full_q || aw_fire) && (w_full_q || w_fire);

  // ACCESS ORDER
  // Accesses are served in the order their phases completed. A write and a
  // read that complete together are served write first.
  assign start_write = state_q == StateIdle && aw_full_q && w_full_q && !(ar_full_q && read_first_q);
  assign start_read = state_q == StateIdle && ar_full_q && !start_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q    <= 1'b0;
      w_full_q     <= 1'b0;
      ar_full_q    <= 1'b0;
      read_first_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
      end else if (start_write) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
      end else if (start_write) begin
        w_full_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_full_q <= 1'b1;
      end else if (start_read) begin
        ar_full_q <= 1'b0;
      end
      if (start_write) begin
        read_first_q <= 1'b1;
      end else if (ar_fire) begin
        read_first_q <= !write_completing;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // ACCESS SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= StateIdle;
      is_write_q <= 1'b0;
      req_q      <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RespOkay;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_resp_q   <= RespOkay;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (start_write) begin
            state_q     <= StateRequest;
            is_write_q  <= 1'b1;
            req_q.write <= 1'b1;
            req_q.addr  <= aw_addr_q;
            req_q.wdata <= w_data_q;
            req_q.strb  <= w_strb_q;
          end else if (start_read) begin
            state_q     <= StateRequest;
            is_write_q  <= 1'b0;
            req_q.write <= 1'b0;
            req_q.addr  <= ar_addr_q;
            req_q.wdata <= '0;
            req_q.strb  <= '0;
          end
        end
        StateRequest: begin
          if (req_ready_i) begin
            state_q <= StateWait;
          end
        end
        StateWait: begin
          if (rsp_valid_i) begin
            state_q <= StateRespond;
            if (is_write_q) begin
              b_valid_q <= 1'b1;
              b_resp_q  <= rsp_i.error ? RespSlvErr : RespOkay;
            end else begin
              r_valid_q <= 1'b1;
              r_data_q  <= rsp_i.rdata;
              r_resp_q  <= rsp_i.error ? RespSlvErr : RespOkay;
            end
          end
        end
        StateRespond: begin
          if (b_valid_q && s_axil_bready) begin
            b_valid_q <= 1'b0;
            state_q   <= StateIdle;
          end
          if (r_valid_q && s_axil_rready) begin
            r_valid_q <= 1'b0;
            state_q   <= StateIdle;
          end
        end
      endcase
    end
  end

  assign req_valid_o   = state_q == StateRequest;
  assign req_o         = req_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

  // Protection bits carry no meaning for these registers.
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(b_valid_q && r_valid_q))
  else $error("write and read responses pending together");

  logic                 b_waiting_q;
  logic     [      1:0] b_resp_seen_q;
  logic                 r_waiting_q;
  logic     [DataW-1:0] r_data_seen_q;
  logic     [      1:0] r_resp_seen_q;
  logic                 req_waiting_q;
  reg_req_t             req_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_waiting_q   <= 1'b0;
      b_resp_seen_q <= '0;
      r_waiting_q   <= 1'b0;
      r_data_seen_q <= '0;
      r_resp_seen_q <= '0;
      req_waiting_q <= 1'b0;
      req_seen_q    <= '0;
    end else begin
      b_waiting_q   <= s_axil_bvalid && !s_axil_bready;
      b_resp_seen_q <= s_axil_bresp;
      r_waiting_q   <= s_axil_rvalid && !s_axil_rready;
      r_data_seen_q <= s_axil_rdata;
      r_resp_seen_q <= s_axil_rresp;
      req_waiting_q <= req_valid_o && !req_ready_i;
      req_seen_q    <= req_o;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !b_waiting_q || (s_axil_bvalid && s_axil_bresp == b_resp_seen_q))
  else $error("B response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
      !r_waiting_q ||
      (s_axil_rvalid && s_axil_rdata == r_data_seen_q && s_axil_rresp == r_resp_seen_q))
  else $error("R response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n)
      !req_waiting_q || (req_valid_o && req_o == req_seen_q))
  else $error("register request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid_i || state_q == StateWait)
  else $error("register response with no access waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      active_i || !(s_axil_awready || s_axil_wready || s_axil_arready))
  else $error("register port ready while coming out of reset");

  assert property (@(posedge clk) disable iff (!rst_n) !start_write || !start_read)
  else $error("read and write started together");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
