// Random requests and a reference round-robin model for one svr_rr_arb configuration.
module svr_rr_arb_check #(
    parameter int unsigned N = 4
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        finish_i,
    output int unsigned errors_o
);

  localparam int unsigned RatePeriod = 700;

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic         accept;

  svr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (req),
      .accept_i(accept),
      .grant_o (grant)
  );

  logic        [N-1:0] expected;
  logic        [N-1:0] next_req;
  int unsigned         last;
  int unsigned         waited       [N];
  int unsigned         longest_wait;
  int unsigned         accepts;
  int unsigned         cycle;
  int unsigned         request_rate;
  int unsigned         accept_rate;
  int unsigned         drop_rate;

  function automatic int unsigned pick_rate();
    case ($urandom_range(
        3
    ))
      0: return 5;
      1: return 40;
      2: return 80;
      default: return 100;
    endcase
  endfunction

  // REFERENCE MODEL AND STIMULUS
  /* verilator lint_off BLKSEQ */  // the model state is updated in place within the clock process
  always @(posedge clk) begin
    if (!rst_n) begin
      req    <= '0;
      accept <= 1'b0;
      last = N - 1;
      for (int unsigned index = 0; index < N; index++) begin
        waited[index] = 0;
      end
    end else begin
      cycle++;

      expected = '0;
      for (int unsigned step = 1; step <= N; step++) begin
        if (req[(last+step)%N]) begin
          expected[(last+step)%N] = 1'b1;
          break;
        end
      end
      if (grant != expected) begin
        errors_o++;
        $error("%m: grant %b, expected %b for requests %b", grant, expected, req);
      end

      if (accept) begin
        accepts++;
        for (int unsigned index = 0; index < N; index++) begin
          if (grant[index]) begin
            last = index;
            waited[index] = 0;
          end else if (req[index]) begin
            waited[index]++;
            if (waited[index] > longest_wait) begin
              longest_wait = waited[index];
            end
            if (waited[index] >= N) begin
              errors_o++;
              $error("%m: requester %0d passed over %0d times", index, waited[index]);
            end
          end
        end
      end
      for (int unsigned index = 0; index < N; index++) begin
        if (!req[index]) begin
          waited[index] = 0;
        end
      end

      if (cycle % RatePeriod == 0) begin
        request_rate = pick_rate();
        accept_rate  = pick_rate();
        drop_rate    = ($urandom_range(3) == 0) ? 3 : 0;
      end
      next_req = accept ? req & ~grant : req;
      for (int unsigned index = 0; index < N; index++) begin
        if (!next_req[index]) begin
          next_req[index] = $urandom_range(99) < request_rate;
        end else if (!grant[index] && $urandom_range(99) < drop_rate) begin
          next_req[index] = 1'b0;
        end
      end
      req    <= next_req;
      accept <= |next_req && $urandom_range(99) < accept_rate;
    end

    if (finish_i) begin
      if (accepts < 1000 || (N > 1 && longest_wait != N - 1)) begin
        errors_o++;
        $error("%m: thin coverage: %0d accepts, longest wait %0d", accepts, longest_wait);
      end
      $display("%m: N %0d: %0d accepts, longest wait %0d accepts", N, accepts, longest_wait);
    end
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    errors_o     = 0;
    request_rate = 40;
    accept_rate  = 80;
    drop_rate    = 0;
  end

endmodule
