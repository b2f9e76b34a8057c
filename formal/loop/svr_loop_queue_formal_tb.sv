// Random stimulus for the queue harness, so that Verilator checks the concurrent twins of its properties.
module svr_loop_queue_formal_tb;
  import svr_pkg::*;

  parameter int unsigned Cycles = 20000;

  logic        clk = 1'b0;
  logic        dump_in;
  logic        seed_in;
  svr_reseed_t seed_data_in;

  always @(negedge clk) begin
    dump_in      <= $urandom_range(0, 3) == 0;
    seed_in      <= $urandom_range(0, 7) == 0;
    seed_data_in <= svr_reseed_t'($urandom);
  end

  svr_loop_queue_formal u_harness (
      .clk         (clk),
      .dump_in     (dump_in),
      .seed_in     (seed_in),
      .seed_data_in(seed_data_in)
  );

  int unsigned issues = 0;

  always @(posedge clk) issues <= issues + 32'(u_harness.issue);

  initial begin
    repeat (2 * Cycles) #5 clk = ~clk;
    $display("svr_loop_queue_formal_tb: %0d clocks, %0d issues", Cycles, issues);
    $finish;
  end

endmodule
