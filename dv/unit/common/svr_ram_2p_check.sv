// Random traffic and a shadow memory for one svr_ram_2p configuration.
module svr_ram_2p_check #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskGran = 8,
    parameter int unsigned ExpectDepth = 1024,  // macro shape the selection rule must pick
    parameter int unsigned ExpectWidth = 32,
    parameter int unsigned ExpectRows = 1,
    parameter int unsigned ExpectColumns = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        finish_i,
    output int unsigned errors_o
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Groups = Width / MaskGran;
  localparam int unsigned HotWords = 8;
  localparam int unsigned HotPeriod = 2000;
`ifdef SVR_SRAM_MACROS
  localparam bit ExpectMacros = Depth * Width > 4096;
`else
  localparam bit ExpectMacros = 1'b0;
`endif

  logic                we;
  logic [AddrBits-1:0] waddr;
  logic [   Width-1:0] wmask;
  logic [   Width-1:0] wdata;
  logic                re;
  logic [AddrBits-1:0] raddr;
  logic [   Width-1:0] rdata;

  svr_ram_2p #(
      .Depth   (Depth),
      .Width   (Width),
      .MaskGran(MaskGran)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wmask_i(wmask),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic        [   Width-1:0] shadow        [   Depth];
  logic        [   Width-1:0] known         [   Depth];
  logic        [   Width-1:0] expect_data;
  logic        [   Width-1:0] expect_known;
  logic                       pending;
  logic        [AddrBits-1:0] hot           [HotWords];
  logic        [AddrBits-1:0] next_waddr;
  logic        [AddrBits-1:0] last_waddr = '0;  // read before the first write
  int unsigned                cycle;
  int unsigned                writes;
  int unsigned                reads;
  int unsigned                checked_reads;
  int unsigned                same_cycle;
  int unsigned                after_write;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = Width'({word, $urandom});
    end
    return word;
  endfunction

  function automatic logic [AddrBits-1:0] random_address();
    return AddrBits'($urandom_range(Depth - 1));
  endfunction

  function automatic logic [Width-1:0] random_mask();
    logic [Width-1:0] mask = '0;
    int unsigned style = $urandom_range(2);
    for (int unsigned group = 0; group < Groups; group++) begin
      if (style == 0 || (style == 1 && $urandom_range(1) == 1)) begin
        mask[group*MaskGran+:MaskGran] = '1;
      end
    end
    return mask;
  endfunction

  // SHAPE CHECK
  initial begin
    errors_o = 0;
    for (int unsigned word = 0; word < Depth; word++) begin
      known[word] = '0;
    end
    if (u_dut.MacroDepth != ExpectDepth || u_dut.MacroWidth != ExpectWidth ||
        u_dut.Rows != ExpectRows || u_dut.Columns != ExpectColumns ||
        u_dut.UseMacros != ExpectMacros) begin
      errors_o++;
      $error("%m: shape %0dx%0d in %0d rows and %0d columns, macros %0b", u_dut.MacroDepth,
             u_dut.MacroWidth, u_dut.Rows, u_dut.Columns, u_dut.UseMacros);
    end
  end

  // SCOREBOARD AND STIMULUS
  // A read returns the contents from before a write in the same cycle. The
  // macro build drops a write still buffered when reset asserts, so the
  // shadow forgets everything under reset.
  /* verilator lint_off BLKSEQ */  // the model state is updated in place within the clock process
  always @(posedge clk) begin
    // A response that meets a reset is dropped like any other transfer
    if (pending && rst_n) begin
      checked_reads += (expect_known != '0) ? 1 : 0;
      if (((rdata ^ expect_data) & expect_known) != '0) begin
        errors_o++;
        $error("%m: read %h, expected %h under %h", rdata, expect_data, expect_known);
      end
    end
    pending = 1'b0;

    if (!rst_n) begin
      we <= 1'b0;
      re <= 1'b0;
      if (cycle != 0) begin
        for (int unsigned word = 0; word < Depth; word++) begin
          known[word] = '0;
        end
      end
    end else begin
      cycle++;
      if (cycle % HotPeriod == 1) begin
        for (int unsigned index = 0; index < HotWords; index++) begin
          hot[index] = random_address();
        end
      end

      if (re) begin
        reads++;
        same_cycle += (we && waddr == raddr && known[raddr] != '0) ? 1 : 0;
        after_write += (raddr == last_waddr) ? 1 : 0;
        expect_data  = shadow[raddr];
        expect_known = known[raddr];
        pending      = 1'b1;
      end
      if (we) begin
        writes++;
        shadow[waddr] = (shadow[waddr] & ~wmask) | (wdata & wmask);
        known[waddr]  = known[waddr] | wmask;
        last_waddr    = waddr;
      end

      next_waddr = ($urandom_range(99) < 60) ? hot[$urandom_range(HotWords-1)] : random_address();
      we    <= $urandom_range(99) < 70;
      waddr <= next_waddr;
      wmask <= random_mask();
      wdata <= random_word();
      re    <= $urandom_range(99) < 80;
      case ($urandom_range(
          3
      ))
        0: raddr <= next_waddr;
        1: raddr <= we ? waddr : last_waddr;
        2: raddr <= hot[$urandom_range(HotWords-1)];
        default: raddr <= random_address();
      endcase
    end

    if (finish_i) begin
      if (checked_reads < 1000 || same_cycle < 100 || after_write < 100) begin
        errors_o++;
        $error("%m: thin coverage: %0d checked reads, %0d same-cycle, %0d after a write",
               checked_reads, same_cycle, after_write);
      end
      $display(
          "%m: %0dx%0d/%0d as %0dx%0d x %0d x %0d (macros %0b): %0d writes, %0d reads, %0d checked, %0d same-cycle",
          Depth, Width, MaskGran, u_dut.MacroDepth, u_dut.MacroWidth, u_dut.Rows, u_dut.Columns,
          u_dut.UseMacros, writes, reads, checked_reads, same_cycle);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
