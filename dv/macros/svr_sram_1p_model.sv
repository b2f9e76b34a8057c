// Behavioral model of an SG13G2 one-port SRAM macro, written from the kit's pin description.
module svr_sram_1p_model #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Bits  = 32
) (
    input  logic                     clk,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic                     read_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [         Bits-1:0] din_i,
    input  logic [         Bits-1:0] bit_mask_i,
    input  logic                     delay_i,
    input  logic                     bist_enable_i,
    output logic [         Bits-1:0] dout_o
);

  logic [Bits-1:0] array  [Words];
  logic [Bits-1:0] dout_q;
  logic [Bits-1:0] merged;

  // INITIAL CONTENTS
  // The array powers up unknown. It is filled with zeros under +svr_ram_zero
  // and with random words otherwise, so the model never returns X.
  initial begin
    bit zero_fill;
    zero_fill = $test$plusargs("svr_ram_zero");
    for (int unsigned word = 0; word < Words; word++) begin
      for (int unsigned chunk = 0; chunk < Bits; chunk += 32) begin
        array[word] = Bits'({array[word], zero_fill ? 32'd0 : $urandom});
      end
    end
    dout_q = '0;
  end

  // ACCESS
  // Write with the bit mask, read, or write-through (both enables), which
  // returns the word as written. Nothing happens without the memory enable.
  assign merged = (array[addr_i] & ~bit_mask_i) | (din_i & bit_mask_i);

  always @(posedge clk) begin
    if (bist_enable_i !== 1'b0) begin
      $error("%m: BIST mode is not modeled");
    end
    if (delay_i !== 1'b1) begin
      $error("%m: the delay pin must be tied to one");
    end
    if ($isunknown(enable_i) || (enable_i && $isunknown({write_i, read_i}))) begin
      $error("%m: unknown enable");
    end
    if (enable_i && (write_i || read_i)) begin
      if ($isunknown(addr_i) || 32'(addr_i) >= Words) begin
        $error("%m: bad address %0h", addr_i);
      end
      if (write_i) begin
        array[addr_i] <= merged;
      end
      if (read_i) begin
        dout_q <= write_i ? merged : array[addr_i];
      end
    end
  end

  assign dout_o = dout_q;

endmodule
