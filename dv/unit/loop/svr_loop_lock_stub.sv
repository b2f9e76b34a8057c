// Lock unit stub: answers every dump with canned results after the fixed lock latency.
module svr_loop_lock_stub
  import svr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          lock_valid_i,
    input  svr_lock_in_t  lock_i,
    output logic          lock_valid_o,
    output svr_lock_out_t lock_o
);

  import svr_loop_ref_pkg::*;

  logic          valid_q[LockLatency];
  svr_lock_out_t data_q [LockLatency];

  // A reseed gets a quiet result, as the lock unit gives one.
  function automatic svr_lock_out_t answer(svr_lock_in_t entry);
    svr_lock_out_t quiet;
    if (!entry.reseed) begin
      return canned_lock(entry);
    end
    quiet           = '0;
    quiet.channel   = entry.channel;
    quiet.block_end = 1'b1;
    return quiet;
  endfunction

  always @(posedge clk) begin
    valid_q[0] <= rst_n && lock_valid_i;
    data_q[0]  <= answer(lock_i);
    for (int unsigned stage = 1; stage < LockLatency; stage++) begin
      valid_q[stage] <= rst_n && valid_q[stage-1];
      data_q[stage]  <= data_q[stage-1];
    end
  end

  assign lock_valid_o = valid_q[LockLatency-1];
  assign lock_o       = data_q[LockLatency-1];

endmodule
