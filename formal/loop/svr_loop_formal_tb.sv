// Random stimulus for the loop harness, so that Verilator checks the concurrent twins of its properties.
module svr_loop_formal_tb;
  import svr_pkg::*;

  parameter int unsigned Cycles = 20000;
  parameter int unsigned DumpSpacing = 256;
  parameter int unsigned AnyBound = 146;
  parameter int unsigned RecordBound = 209;

  logic clk = 1'b0;

  logic          dump_in;
  logic [GenW-1:0] dump_gen_in;
  svr_dump_t     dump_data_in;
  svr_dump_info_t dump_info_in;
  logic          seed_in;
  svr_reseed_t   seed_data_in;
  svr_lock_out_t lock_data_in;
  logic          written_in;
  logic [SampleW-1:0] upd_sample_in;
  logic          rec_ready_in;
  logic          reg_req_valid_in;
  svr_reg_req_t  reg_req_in;
  logic          reg_rsp_ready_in;
  svr_time_t     time_in;

  function automatic logic [1023:0] noise();
    for (int unsigned word = 0; word < 32; word++) noise[32*word+:32] = $urandom;
  endfunction

  // Events are sparse so that dumps, reseeds and stalls all meet.
  always @(negedge clk) begin
    dump_in          <= $urandom_range(0, 3) == 0;
    dump_gen_in      <= ($urandom_range(0, 7) == 0) ? GenW'($urandom_range(0, 3)) : '0;
    dump_data_in     <= noise()[$bits(svr_dump_t)-1:0];
    dump_info_in     <= noise()[$bits(svr_dump_info_t)-1:0];
    seed_in          <= $urandom_range(0, 63) == 0;
    seed_data_in     <= noise()[$bits(svr_reseed_t)-1:0];
    seed_data_in.hardware <= $urandom_range(0, 7) != 0;
    seed_data_in.stop     <= $urandom_range(0, 7) == 0;
    lock_data_in          <= noise()[$bits(svr_lock_out_t)-1:0];
    lock_data_in.bit_sync <= $urandom_range(0, 3) == 0;
    lock_data_in.sec_sync <= 1'b0;
    written_in       <= 1'($urandom);
    upd_sample_in    <= noise()[SampleW-1:0];
    rec_ready_in     <= $urandom_range(0, 2) != 0;
    reg_req_valid_in <= 1'b0;
    reg_req_in       <= '0;
    reg_rsp_ready_in <= 1'b1;
    time_in          <= '0;
  end

  svr_loop_formal #(
      .DumpSpacing(DumpSpacing),
      .AnyBound   (AnyBound),
      .RecordBound(RecordBound)
  ) u_harness (
      .clk             (clk),
      .dump_in         (dump_in),
      .dump_gen_in     (dump_gen_in),
      .dump_data_in    (dump_data_in),
      .dump_info_in    (dump_info_in),
      .seed_in         (seed_in),
      .seed_data_in    (seed_data_in),
      .lock_data_in    (lock_data_in),
      .written_in      (written_in),
      .upd_sample_in   (upd_sample_in),
      .rec_ready_in    (rec_ready_in),
      .reg_req_valid_in(reg_req_valid_in),
      .reg_req_in      (reg_req_in),
      .reg_rsp_ready_in(reg_rsp_ready_in),
      .time_in         (time_in)
  );

  int unsigned dumps = 0;
  int unsigned updates = 0;
  int unsigned records = 0;

  always @(posedge clk) begin
    dumps   <= dumps + 32'(u_harness.dump);
    updates <= updates + 32'(u_harness.upd_take);
    records <= records + 32'(u_harness.record_out);
  end

  initial begin
    repeat (2 * Cycles) #5 clk = ~clk;
    $display("svr_loop_formal_tb: %0d clocks, %0d dumps, %0d updates, %0d records", Cycles, dumps,
             updates, records);
    $finish;
  end

endmodule
