// Replica chip intake: stores one code period of chips and measures the code.
module svr_acq_replica
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type rep_req_t = svr_replica_req_t,
    parameter type rep_rsp_t = svr_replica_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic                      start_i,
    input logic      [CodeSlotW-1:0] slot_i,
    input svr_comp_e                 comp_i,
    input logic      [    Log2W-1:0] code_log2_i, // n

    output logic     rep_req_valid_o,
    input  logic     rep_req_ready_i,
    output rep_req_t rep_req_o,
    input  logic     rep_valid_i,
    output logic     rep_ready_o,
    input  rep_rsp_t rep_i,

    output logic                 wr_req_o,
    output logic [SpecAddrW-1:0] wr_addr_o,
    output logic [         15:0] wr_data_o,

    output logic                done_o,
    output logic [CodeLenW-1:0] length_o,
    output logic [    LagW-1:0] side_o,     // half a chip in samples, rounded
    output logic                too_long_o
);

  localparam int unsigned WordIdxW = CodeLenW - 5;
  localparam int unsigned DivW = LagW + 2;

  typedef enum logic [2:0] {
    RepIdle,
    RepRequest,
    RepStream,
    RepDivide,
    RepWait
  } rep_state_e;

  rep_state_e                state_q;
  logic                      alive_q;
  logic       [CodeLenW-1:0] length_q;
  logic       [WordIdxW-1:0] word_q;
  logic                      high_q;  // upper half of the last beat still to write
  logic       [        15:0] upper_q;
  logic                      last_q;
  logic                      take;

  logic                      divide_start;
  /* verilator lint_off UNUSEDSIGNAL */  // the state machine already waits for done
  logic                      divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      divide_done;
  /* verilator lint_off UNUSEDSIGNAL */  // only the quotient of the side offset is used
  logic       [      LagW:0] remainder;
  logic       [    DivW-1:0] quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    DivW-1:0] dividend;
  logic       [      LagW:0] divisor;

  assign rep_req_valid_o = state_q == RepRequest;
  always_comb begin
    rep_req_o      = '0;
    rep_req_o.slot = slot_i;
    rep_req_o.comp = comp_i;
  end

  assign rep_ready_o  = alive_q && state_q == RepStream && !high_q;
  assign take         = rep_valid_i && rep_ready_o;

  // CHIP WORDS
  // Each 32-chip beat becomes two 16-bit words, so the stream takes a beat
  // every second clock at most.
  assign wr_req_o     = take || high_q;
  assign wr_addr_o    = SpecAddrW'({word_q, high_q});
  assign wr_data_o    = high_q ? upper_q : rep_i.chips[15:0];

  // SIDE OFFSET
  // Half a chip in samples is round(2^n / (2 L)), taken as floor((2^n + L) / (2 L)).
  assign dividend     = (DivW'(1) << code_log2_i) + DivW'(length_q);
  assign divisor      = (LagW + 1)'({length_q, 1'b0});
  assign divide_start = state_q == RepDivide;

  svr_acq_divide #(
      .DW(DivW),
      .VW(LagW + 1)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (divide_start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= RepIdle;
      alive_q    <= 1'b0;
      length_q   <= '0;
      word_q     <= '0;
      high_q     <= 1'b0;
      upper_q    <= '0;
      last_q     <= 1'b0;
      side_o     <= '0;
      too_long_o <= 1'b0;
      done_o     <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      done_o  <= 1'b0;
      unique case (state_q)
        RepIdle: begin
          if (start_i) begin
            length_q   <= '0;
            word_q     <= '0;
            too_long_o <= 1'b0;
            state_q    <= RepRequest;
          end
        end
        RepRequest: begin
          if (rep_req_ready_i) begin
            state_q <= RepStream;
          end
        end
        RepStream: begin
          if (take) begin
            length_q <= length_q + CodeLenW'(rep_i.count);
            upper_q  <= rep_i.chips[31:16];
            high_q   <= 1'b1;
            last_q   <= rep_i.last;
          end
          if (high_q) begin
            high_q <= 1'b0;
            word_q <= word_q + 1'b1;
            if (last_q) begin
              state_q <= RepDivide;
            end
          end
        end
        RepDivide: begin
          too_long_o <= 32'(length_q) > (32'(1) << code_log2_i);
          state_q    <= RepWait;
        end
        RepWait: begin
          if (divide_done) begin
            side_o  <= quotient[LagW-1:0];
            done_o  <= 1'b1;
            state_q <= RepIdle;
          end
        end
        default: state_q <= RepIdle;
      endcase
    end
  end

  assign length_o = length_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_valid_o && !rep_req_ready_i |=> rep_req_valid_o && $stable(
      rep_req_o
  ))
  else $error("replica request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> rep_i.count != '0 && 32'(rep_i.count) <= CodeWordW)
  else $error("replica beat with an impossible chip count");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rep_i.last |-> rep_i.count == 6'(CodeWordW))
  else $error("short replica beat before the last");
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> 32'(length_q) + 32'(rep_i.count) <= (1 << ChipW))
  else $error("replica code longer than a code slot can be");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
