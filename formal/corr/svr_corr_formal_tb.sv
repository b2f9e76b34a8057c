// Random stimulus for the correlator harness, so that Verilator checks the concurrent twins of its properties.
module svr_corr_formal_tb;
  import svr_pkg::*;

  parameter int unsigned Cycles = 20000;

  logic clk = 1'b0;

  logic               cmd_in;
  svr_chcmd_t         cmd_data_in;
  logic [SampleW-1:0] lead_in;
  logic               upd_in;
  svr_upd_req_t       upd_data_in;
  svr_smp_t           smp_in;
  logic               req_take_in;
  logic               word_in;
  logic               word_pick_in;
  logic [CodeWordW-1:0] word_chips_in;
  logic               armed_in;
  svr_code_armed_t    armed_data_in;
  logic               tic_in;
  logic               dump_rd_in;
  logic [1:0]         dump_rd_channel_in;
  logic               snap_rd_in;
  logic [1:0]         snap_rd_channel_in;

  function automatic logic [2047:0] noise();
    for (int unsigned word = 0; word < 64; word++) noise[32*word+:32] = $urandom;
  endfunction

  function automatic svr_cmd_op_e pick_op();
    int unsigned draw = $urandom_range(0, 63);
    if (draw < 4) return CmdStart;
    if (draw < 5) return CmdStop;
    if (draw < 25) return CmdArm;
    if (draw < 50) return CmdSlew;
    if (draw < 57) return CmdImmCode;
    return CmdImmCarr;
  endfunction

  // Short codes and large slews, so that epochs, commits and clamps come often.
  always @(negedge clk) begin
    cmd_in                       <= $urandom_range(0, 31) == 0;
    cmd_data_in                  <= noise()[$bits(svr_chcmd_t)-1:0];
    cmd_data_in.op               <= pick_op();
    cmd_data_in.gen              <= GenW'($urandom_range(0, 3));
    cmd_data_in.start_chip       <= ChipW'($urandom_range(0, 40));
    cmd_data_in.words.code_inc   <= 32'($urandom) >> $urandom_range(0, 4);
    cmd_data_in.slew             <= SlewW'($signed(noise()[40:0]));
    lead_in                      <= SampleW'($urandom_range(0, 200));
    upd_in                       <= $urandom_range(0, 7) == 0;
    upd_data_in                  <= noise()[$bits(svr_upd_req_t)-1:0];
    upd_data_in.channel          <= ChannelW'($urandom_range(0, 2));
    upd_data_in.gen              <= GenW'($urandom_range(0, 3));
    smp_in                       <= noise()[$bits(svr_smp_t)-1:0];
    req_take_in                  <= $urandom_range(0, 3) != 0;
    word_in                      <= $urandom_range(0, 3) != 0;
    word_pick_in                 <= 1'($urandom);
    word_chips_in                <= $urandom;
    armed_in                     <= $urandom_range(0, 63) == 0;
    armed_data_in                <= noise()[$bits(svr_code_armed_t)-1:0];
    armed_data_in.length         <= ChipW'($urandom_range(0, 48));
    tic_in                       <= $urandom_range(0, 31) == 0;
    dump_rd_in                   <= 1'($urandom);
    dump_rd_channel_in           <= 2'($urandom);
    snap_rd_in                   <= 1'($urandom);
    snap_rd_channel_in           <= 2'($urandom);
  end

  svr_corr_formal u_harness (
      .clk               (clk),
      .cmd_in            (cmd_in),
      .cmd_data_in       (cmd_data_in),
      .lead_in           (lead_in),
      .upd_in            (upd_in),
      .upd_data_in       (upd_data_in),
      .smp_in            (smp_in),
      .req_take_in       (req_take_in),
      .word_in           (word_in),
      .word_pick_in      (word_pick_in),
      .word_chips_in     (word_chips_in),
      .armed_in          (armed_in),
      .armed_data_in     (armed_data_in),
      .tic_in            (tic_in),
      .dump_rd_in        (dump_rd_in),
      .dump_rd_channel_in(dump_rd_channel_in),
      .snap_rd_in        (snap_rd_in),
      .snap_rd_channel_in(snap_rd_channel_in)
  );

  int unsigned commits = 0;
  int unsigned epochs = 0;

  always @(posedge clk) begin
    commits <= commits + 32'(u_harness.commit_now);
    epochs  <= epochs + 32'(u_harness.engine_event[0].epoch);
  end

  initial begin
    repeat (2 * Cycles) #5 clk = ~clk;
    $display("svr_corr_formal_tb: %0d clocks, %0d epochs, %0d commits", Cycles, epochs, commits);
    $finish;
  end

endmodule
