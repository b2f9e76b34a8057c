module svr_axil_host #(
  parameter int unsigned AddrW = 20
) (
  input  logic             clk,
  input  logic             rst_n,
  output logic             m_axil_awvalid,
  input  logic             m_axil_awready,
  output logic [AddrW-1:0] m_axil_awaddr,
  output logic [2:0]       m_axil_awprot,
  output logic             m_axil_wvalid,
  input  logic             m_axil_wready,
  output logic [31:0]      m_axil_wdata,
  output logic [3:0]       m_axil_wstrb,
  input  logic             m_axil_bvalid,
  output logic             m_axil_bready,
  input  logic [1:0]       m_axil_bresp,
  output logic             m_axil_arvalid,
  input  logic             m_axil_arready,
  output logic [AddrW-1:0] m_axil_araddr,
  output logic [2:0]       m_axil_arprot,
  input  logic             m_axil_rvalid,
  output logic             m_axil_rready,
  input  logic [31:0]      m_axil_rdata,
  input  logic [1:0]       m_axil_rresp
);

  // KNOBS
  localparam int OrderTogether = 0;
  localparam int OrderAwFirst = 1;
  localparam int OrderWFirst = 2;
  localparam int OrderRandom = 3;

  // A transfer cut short by reset returns DECERR, which the register port never answers.
  localparam logic [1:0] RespAborted = 2'b11;

  int order = OrderRandom;   // AW and W order of the next writes
  int max_gap = 3;           // idle clocks before each channel, drawn from 0 to max_gap
  int stall_pct = 30;        // chance per clock of bready or rready low, below 100
  int timeout = 10000;       // clocks before a handshake counts as hung
  int unsigned aborted;

  semaphore write_lock = new(1);
  semaphore read_lock = new(1);

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    aborted = 0;
    {m_axil_awvalid, m_axil_wvalid, m_axil_arvalid, m_axil_bready, m_axil_rready} = '0;
    {m_axil_awprot, m_axil_arprot} = '0;
    m_axil_awaddr = AddrW'($urandom);
    m_axil_araddr = AddrW'($urandom);
    m_axil_wdata  = $urandom;
    m_axil_wstrb  = 4'($urandom);
  end

  // HELPERS
  // Pins change only on the falling clock edge, by blocking assignment. Verilator keeps the
  // first of two nonblocking writes to a variable in one time step of a suspended process,
  // so a transfer that starts as the last one ends would otherwise lose its valid.

  task automatic pause(int most);
    repeat ($urandom_range(most)) @(negedge clk);
  endtask

  // Wakes on the rising edge, or at once when reset is asserted.
  task automatic tick(string channel, inout int cycles);
    @(posedge clk or negedge rst_n);
    cycles++;
    if (cycles == timeout) $error("%s handshake hung for %0d clocks", channel, cycles);
  endtask

  task automatic leave(output bit ok, input bit shaken);
    ok = rst_n && shaken;
    if (rst_n) @(negedge clk);
  endtask

  task automatic wait_reset_release();
    do @(posedge clk); while (rst_n !== 1'b1);
  endtask

  // CHANNELS
  task automatic send_aw(logic [AddrW-1:0] addr, output bit ok);
    int cycles = 0;
    m_axil_awaddr  = addr;
    m_axil_awvalid = 1'b1;
    do tick("AW", cycles); while (rst_n && !m_axil_awready && cycles < timeout);
    leave(ok, m_axil_awready);
    m_axil_awvalid = 1'b0;
    m_axil_awaddr  = AddrW'($urandom);
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb, output bit ok);
    int cycles = 0;
    m_axil_wdata  = data;
    m_axil_wstrb  = strb;
    m_axil_wvalid = 1'b1;
    do tick("W", cycles); while (rst_n && !m_axil_wready && cycles < timeout);
    leave(ok, m_axil_wready);
    m_axil_wvalid = 1'b0;
    m_axil_wdata  = $urandom;
    m_axil_wstrb  = 4'($urandom);
  endtask

  task automatic send_ar(logic [AddrW-1:0] addr, output bit ok);
    int cycles = 0;
    m_axil_araddr  = addr;
    m_axil_arvalid = 1'b1;
    do tick("AR", cycles); while (rst_n && !m_axil_arready && cycles < timeout);
    leave(ok, m_axil_arready);
    m_axil_arvalid = 1'b0;
    m_axil_araddr  = AddrW'($urandom);
  endtask

  task automatic take_b(output logic [1:0] resp, output bit ok);
    int cycles = 0;
    forever begin
      m_axil_bready = $urandom_range(99) >= stall_pct;
      tick("B", cycles);
      if (!rst_n || cycles >= timeout || (m_axil_bvalid && m_axil_bready)) break;
      @(negedge clk);
    end
    resp = m_axil_bresp;
    leave(ok, m_axil_bvalid && m_axil_bready);
    m_axil_bready = 1'b0;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp, output bit ok);
    int cycles = 0;
    forever begin
      m_axil_rready = $urandom_range(99) >= stall_pct;
      tick("R", cycles);
      if (!rst_n || cycles >= timeout || (m_axil_rvalid && m_axil_rready)) break;
      @(negedge clk);
    end
    data = m_axil_rdata;
    resp = m_axil_rresp;
    leave(ok, m_axil_rvalid && m_axil_rready);
    m_axil_rready = 1'b0;
  endtask

  // TRANSFERS
  task automatic write32(input logic [AddrW-1:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [1:0] resp);
    int mode;
    bit aw_done, w_done, aw_ok, w_ok, b_ok;
    assert (order inside {OrderTogether, OrderAwFirst, OrderWFirst, OrderRandom})
      else $error("unknown write order %0d", order);
    write_lock.get();
    mode = order == OrderRandom ? $urandom_range(OrderWFirst) : order;
    @(negedge clk);
    pause(max_gap);
    fork
      begin
        if (mode == OrderWFirst) begin
          wait (w_done);
          pause(max_gap);
        end
        if (w_ok || mode != OrderWFirst) send_aw(addr, aw_ok);
        aw_done = 1'b1;
      end
      begin
        if (mode == OrderAwFirst) begin
          wait (aw_done);
          pause(max_gap);
        end
        if (aw_ok || mode != OrderAwFirst) send_w(data, strb, w_ok);
        w_done = 1'b1;
      end
    join
    if (aw_ok && w_ok) take_b(resp, b_ok);
    if (!(aw_ok && w_ok && b_ok)) begin
      resp = RespAborted;
      aborted++;
    end
    write_lock.put();
  endtask

  task automatic read32(input logic [AddrW-1:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
    bit ar_ok, r_ok;
    read_lock.get();
    @(negedge clk);
    pause(max_gap);
    send_ar(addr, ar_ok);
    if (ar_ok) take_r(data, resp, r_ok);
    if (!(ar_ok && r_ok)) begin
      data = '0;
      resp = RespAborted;
      aborted++;
    end
    read_lock.put();
  endtask

  // REQUEST AND RESPONSE COUNTS
  int unsigned aw_count, w_count, b_count, ar_count, r_count;
  int unsigned b_wait, r_wait;  // clocks a response has been owed

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      {aw_count, w_count, b_count, ar_count, r_count} <= '0;
      {b_wait, r_wait} <= '0;
    end else begin
      aw_count <= aw_count + 32'(m_axil_awvalid && m_axil_awready);
      w_count  <= w_count + 32'(m_axil_wvalid && m_axil_wready);
      b_count  <= b_count + 32'(m_axil_bvalid && m_axil_bready);
      ar_count <= ar_count + 32'(m_axil_arvalid && m_axil_arready);
      r_count  <= r_count + 32'(m_axil_rvalid && m_axil_rready);
      b_wait   <= (b_count < aw_count && b_count < w_count && !m_axil_bvalid) ? b_wait + 1 : 0;
      r_wait   <= (r_count < ar_count && !m_axil_rvalid) ? r_wait + 1 : 0;
    end

  // PROTOCOL AT THE SLAVE BOUNDARY
  // The reset that clears the counters also switches the rules off. This mixed use is
  // intended, so its lint warning is turned off.
  default clocking @(posedge clk); endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  aw_held: assert property (m_axil_awvalid && !m_axil_awready |=>
                            m_axil_awvalid && $stable({m_axil_awaddr, m_axil_awprot}));
  w_held: assert property (m_axil_wvalid && !m_axil_wready |=>
                           m_axil_wvalid && $stable({m_axil_wdata, m_axil_wstrb}));
  ar_held: assert property (m_axil_arvalid && !m_axil_arready |=>
                            m_axil_arvalid && $stable({m_axil_araddr, m_axil_arprot}));
  b_held: assert property (m_axil_bvalid && !m_axil_bready |=>
                           m_axil_bvalid && $stable(m_axil_bresp))
    else $error("B response dropped or changed before bready");
  r_held: assert property (m_axil_rvalid && !m_axil_rready |=>
                           m_axil_rvalid && $stable({m_axil_rdata, m_axil_rresp}))
    else $error("R response dropped or changed before rready");

  b_requested: assert property (m_axil_bvalid |-> b_count < aw_count && b_count < w_count)
    else $error("B response without a complete write request");
  r_requested: assert property (m_axil_rvalid |-> r_count < ar_count)
    else $error("R response without a read request");
  b_answered: assert property (b_wait < timeout)
    else $error("no B response for %0d clocks", b_wait);
  r_answered: assert property (r_wait < timeout)
    else $error("no R response for %0d clocks", r_wait);

  // The first clock edge is not checked, because a reset net of the slave that starts low
  // from a random start gives its flops no reset edge before that clock. A bit starts at 0.
  bit clocked;

  always @(posedge clk) clocked <= 1'b1;

  quiet_in_reset: assert property (@(posedge clk) disable iff (1'b0)
                                   !rst_n && clocked |-> !m_axil_bvalid && !m_axil_rvalid);

  final begin
    if (rst_n && (b_count != aw_count || b_count != w_count))
      $error("%0d AW and %0d W handshakes but %0d B responses at the end",
             aw_count, w_count, b_count);
    if (rst_n && r_count != ar_count)
      $error("%0d AR handshakes but %0d R responses at the end", ar_count, r_count);
  end

endmodule
