// The store is a class outside the module so that the ring scoreboard can hold a handle to it.
/* verilator lint_off DECLFILENAME */
class svr_axi_mem_store;
  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned id;
    logic [1:0]  resp;
    int unsigned number;  // acceptance order since time zero
  } burst_t;

  logic [63:0] words[logic [28:0]];
  burst_t log[$];                        // completed bursts, in B order
  burst_t last_burst[logic [31:0]];      // latest completed burst by start address

  function logic [63:0] peek64(logic [31:0] addr);
    if (addr[2:0] != 0) $error("peek64 at unaligned address %h", addr);
    return words.exists(addr[31:3]) ? words[addr[31:3]] : '0;
  endfunction

  function void poke64(logic [31:0] addr, logic [63:0] data);
    if (addr[2:0] != 0) $error("poke64 at unaligned address %h", addr);
    words[addr[31:3]] = data;
  endfunction
endclass
/* verilator lint_on DECLFILENAME */

module svr_axi_mem #(
  parameter int unsigned IdW = 4
) (
  input  logic           clk,
  input  logic           mem_rst_n,
  input  logic           s_axi_awvalid,
  output logic           s_axi_awready,
  input  logic [IdW-1:0] s_axi_awid,
  input  logic [31:0]    s_axi_awaddr,
  input  logic [7:0]     s_axi_awlen,
  input  logic [2:0]     s_axi_awsize,
  input  logic [1:0]     s_axi_awburst,
  input  logic [3:0]     s_axi_awcache,
  input  logic [2:0]     s_axi_awprot,
  input  logic           s_axi_wvalid,
  output logic           s_axi_wready,
  input  logic [63:0]    s_axi_wdata,
  input  logic [7:0]     s_axi_wstrb,
  input  logic           s_axi_wlast,
  output logic           s_axi_bvalid,
  input  logic           s_axi_bready,
  output logic [IdW-1:0] s_axi_bid,
  output logic [1:0]     s_axi_bresp
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;

  // KNOBS
  int stall_pct = 0;           // chance per clock of awready, wready or bvalid held back
  int max_outstanding = 8;     // bursts accepted and not yet answered
  bit reorder = 1'b1;          // answer different IDs out of order
  bit aw_waits_for_w = 1'b0;   // raise awready only while wvalid is high

  svr_axi_mem_store store = new;
  int unsigned accepted;

  // ERROR INJECTION
  typedef struct {
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0]  resp;
  } fail_range_t;

  logic [1:0] fail_number[int unsigned];
  fail_range_t fail_ranges[$];

  // Burst numbers count AW handshakes from time zero and go on across mem_rst_n.
  function void fail_burst(int unsigned number, logic [1:0] resp);
    fail_number[number] = resp;
  endfunction

  function void fail_range(logic [31:0] low, logic [31:0] high, logic [1:0] resp);
    fail_ranges.push_back('{low, high, resp});
  endfunction

  function void clear_failures();
    fail_number.delete();
    fail_ranges.delete();
  endfunction

  function logic [63:0] peek64(logic [31:0] addr);
    return store.peek64(addr);
  endfunction

  function automatic logic [1:0] planned_resp(int unsigned number, logic [31:0] addr);
    if (fail_number.exists(number)) return fail_number[number];
    foreach (fail_ranges[i])
      if (addr >= fail_ranges[i].low && addr < fail_ranges[i].high) return fail_ranges[i].resp;
    return RespOkay;
  endfunction

  // BURST STATE
  typedef struct {
    logic [IdW-1:0] id;
    logic [31:0]    addr;
    logic [7:0]     len;
    logic [1:0]     resp;
    int unsigned    number;
  } burst_t;

  burst_t wait_data[$];   // AW accepted, beats still to come
  burst_t wait_resp[$];   // beats complete, B not yet offered
  burst_t answering;      // on the B channel
  logic [63:0] beats[$];

  // Output values for the next clock, copied to the pins once at the end of each update
  logic aw_ready, w_ready, b_valid;

  function automatic bit go();
    return $urandom_range(99) >= stall_pct;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    accepted = 0;
  end

  function automatic void drop_all();
    wait_data.delete();
    wait_resp.delete();
    beats.delete();
    {aw_ready, w_ready, b_valid} = '0;
  endfunction

  function automatic void step();
    take_response();
    take_beat();
    take_address();
    offer_response();
    aw_ready = wait_data.size() + wait_resp.size() + 32'(b_valid) < max_outstanding
               && (!aw_waits_for_w || s_axi_wvalid) && go();
    w_ready = wait_data.size() != 0 && go();
  endfunction

  always @(posedge clk or negedge mem_rst_n) begin
    if (!mem_rst_n) drop_all();
    else step();
    s_axi_awready <= aw_ready;
    s_axi_wready  <= w_ready;
    s_axi_bvalid  <= b_valid;
    s_axi_bid     <= answering.id;
    s_axi_bresp   <= answering.resp;
  end

  // CHANNELS
  function automatic void take_address();
    if (!(s_axi_awvalid && aw_ready)) return;
    assert (s_axi_awburst == BurstIncr)
      else $error("burst type %0d at %h, only INCR is allowed", s_axi_awburst, s_axi_awaddr);
    assert (s_axi_awsize == 3'd3)
      else $error("awsize %0d at %h, only 8-byte beats are allowed", s_axi_awsize, s_axi_awaddr);
    assert (s_axi_awaddr[2:0] == 3'd0) else $error("unaligned burst at %h", s_axi_awaddr);
    assert (13'(s_axi_awaddr[11:0]) + 13'(s_axi_awlen) * 8 + 8 <= 13'd4096)
      else $error("burst at %h of %0d beats crosses 4 KB", s_axi_awaddr, s_axi_awlen + 1);
    wait_data.push_back('{s_axi_awid, s_axi_awaddr, s_axi_awlen,
                          planned_resp(accepted, s_axi_awaddr), accepted});
    accepted++;
  endfunction

  function automatic void take_beat();
    burst_t burst;
    if (!(s_axi_wvalid && w_ready)) return;
    burst = wait_data[0];
    assert (s_axi_wstrb == 8'hff)
      else $error("wstrb %h in burst at %h, partial beats are not allowed", s_axi_wstrb, burst.addr);
    assert (s_axi_wlast == (beats.size() == int'(burst.len)))
      else $error("wlast %0d on beat %0d of burst at %h with awlen %0d",
                  s_axi_wlast, beats.size(), burst.addr, burst.len);
    beats.push_back(s_axi_wdata);
    if (beats.size() <= int'(burst.len)) return;

    if (burst.resp == RespOkay)
      foreach (beats[i]) store.poke64(burst.addr + 32'(i) * 8, beats[i]);
    beats.delete();
    wait_resp.push_back(burst);
    void'(wait_data.pop_front());
  endfunction

  function automatic void take_response();
    if (!(b_valid && s_axi_bready)) return;
    store.log.push_back('{answering.addr, int'(answering.len) + 1, int'(answering.id),
                          answering.resp, answering.number});
    store.last_burst[answering.addr] = store.log[$];
    b_valid = 1'b0;
  endfunction

  // Each ID answers in acceptance order, so only the oldest burst of an ID may be picked.
  function automatic void offer_response();
    int choices[$];
    bit [IdW-1:0] seen[$];
    int pick;
    if (b_valid || wait_resp.size() == 0 || !go()) return;
    foreach (wait_resp[i]) begin
      if (!(wait_resp[i].id inside {seen})) choices.push_back(i);
      seen.push_back(wait_resp[i].id);
    end
    pick = reorder ? choices[$urandom_range(choices.size() - 1)] : 0;
    answering = wait_resp[pick];
    wait_resp.delete(pick);
    b_valid = 1'b1;
  endfunction

  // HANDSHAKE RULES
  // The port reset that clears the model also switches the rules off. This mixed use is
  // intended, so its lint warning is turned off.
  default clocking @(posedge clk); endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!mem_rst_n);
  /* verilator lint_on SYNCASYNCNET */

  aw_held: assert property (s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
                            $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize,
                                     s_axi_awburst, s_axi_awcache, s_axi_awprot}))
    else $error("AW dropped or changed before awready");
  w_held: assert property (s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid &&
                           $stable({s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
    else $error("W dropped or changed before wready");

endmodule
