// Synchronous FIFO in flops with a registered or fall-through output.
module svr_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 2,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned LevelBits = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  data_t                 in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output data_t                 out_data_o,
    output logic  [LevelBits-1:0] level_o
);

  localparam int unsigned PointerBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PointerBits-1:0] LastSlot = PointerBits'(Depth - 1);
  localparam logic [LevelBits-1:0] FullLevel = LevelBits'(Depth);

  data_t                   storage      [Depth];
  logic  [PointerBits-1:0] write_slot_q;
  logic  [PointerBits-1:0] read_slot_q;
  logic  [  LevelBits-1:0] level_q;
  logic                    empty;
  logic                    full;
  logic                    bypass;
  logic                    push;
  logic                    pop;
  logic                    store;
  logic                    fetch;

  // HANDSHAKES
  // A full FIFO still takes a push in the cycle it is popped. In fall-through
  // mode an empty FIFO hands the input straight to the output.
  assign empty       = level_q == '0;
  assign full        = level_q == FullLevel;
  assign bypass      = FallThrough && empty;
  assign in_ready_o  = !full || out_ready_i;
  assign out_valid_o = !empty || (bypass && in_valid_i);
  assign out_data_o  = bypass ? in_data_i : storage[read_slot_q];
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign store       = push && !(bypass && pop);
  assign fetch       = pop && !bypass;
  assign level_o     = level_q;

  // STORAGE
  always_ff @(posedge clk) begin
    if (store) begin
      storage[write_slot_q] <= in_data_i;
    end
  end

  // POINTERS AND LEVEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      level_q      <= '0;
    end else begin
      if (store) begin
        write_slot_q <= (write_slot_q == LastSlot) ? '0 : write_slot_q + 1'b1;
      end
      if (fetch) begin
        read_slot_q <= (read_slot_q == LastSlot) ? '0 : read_slot_q + 1'b1;
      end
      if (store && !fetch) begin
        level_q <= level_q + 1'b1;
      end else if (fetch && !store) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // PARAMETER CHECKS
  if (Depth < 1) begin : g_bad_depth
    $error("svr_fifo needs a depth of at least one");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("push accepted into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty || (FallThrough && in_valid_i))
  else $error("pop from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(level_q) <= Depth)
  else $error("FIFO level above its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      full || 32'(level_q) == ((write_slot_q >= read_slot_q) ?
      32'(write_slot_q) - 32'(read_slot_q) : Depth + 32'(write_slot_q) - 32'(read_slot_q)))
  else $error("FIFO level disagrees with its pointers");

  logic stalled;
  assign stalled = out_valid_o && !out_ready_i;

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid_o)
  else $error("FIFO output withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(out_data_o))
  else $error("FIFO output changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
