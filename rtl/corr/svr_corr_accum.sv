// Saturating accumulators and dump holding registers of one engine's three channels.
module svr_corr_accum
  import svr_pkg::*;
#(
    parameter type dump_t = svr_dump_t,
    localparam int unsigned Slots = SlotsPerSample,
    localparam int unsigned ProductW = 13
) (
    input logic clk,
    input logic rst_n,

    // STAGE 1
    input logic signed [NumArms-1:0][ProductW-1:0] product_i_i,  // replica sign applied
    input logic signed [NumArms-1:0][ProductW-1:0] product_q_i,
    input logic                                    add_i,        // correlating, not blanked
    input logic                                    blank_i,      // correlating, blanked
    input logic                                    close_i,      // integration ends here
    input logic        [  SlotW-1:0]               slot_s1_i,

    // STAGE 2
    input  logic                  clear_i,     // start or stop after the sample
    input  logic [      GenW-1:0] gen_i,
    input  logic [   SampleW-1:0] sample_i,
    input  logic [CarrPhaseW-1:0] carr_inc_i,
    input  logic [ CodeFracW-1:0] code_inc_i,
    output logic                  dump_o,      // the closed integration is held
    output logic                  drop_o,      // the closed integration is dropped

    // HOLDING READ
    input  logic  [Slots-1:0] free_i,         // a read of the slot's channel in this clock
    input  logic  [Slots-1:0] read_select_i,  // one-hot, a clock after the read
    output dump_t             read_data_o,

    output logic saturated_o,  // stage 2, the dump written in this clock saturated
    output logic overrun_o,
    output logic saturation_o
);

  localparam logic signed [AccW-1:0] AccMax = {1'b0, {(AccW - 1) {1'b1}}};
  localparam logic signed [AccW-1:0] AccMin = {1'b1, {(AccW - 1) {1'b0}}};

  typedef logic signed [NumAccs-1:0][AccW-1:0] acc_set_t;

  // One integration in flight per channel. It travels around the barrel with
  // the channel, so the adders take their operand from one register.
  typedef struct packed {
    acc_set_t               acc;
    logic [BlankCountW-1:0] blanked;
    logic                   saturated;  // some accumulator clipped
    logic                   overrun;    // a dump was dropped since the last one written
  } integ_t;

  // HOLDING CHECK
  // A read frees its holding register in the clock of the request, so the
  // decoded read from the port meets the slot's valid flag here. Its result
  // is registered, and a registered flag drives the enables of each
  // holding register.
  logic [Slots-1:0] hold_valid_q;
  logic             hold_full;

  assign hold_full = hold_valid_q[slot_s1_i] && !free_i[slot_s1_i];

  // STAGE 1 REGISTERS
  logic signed [NumArms-1:0][ProductW-1:0] product_i_q;
  logic signed [NumArms-1:0][ProductW-1:0] product_q_q;
  logic                                    blank_q;
  logic                                    close_q;
  logic                                    dump_q;
  logic        [  Slots-1:0]               write_slot_q;  // the slot whose dump is held
  logic        [  Slots-1:0]               write_slot_next;

  assign write_slot_next = close_i && !hold_full ? Slots'(1) << slot_s1_i : '0;

  // Products of a sample that adds nothing are registered as zero, so the
  // adders of stage 2 take the product register alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_i_q <= '0;
      product_q_q <= '0;
    end else begin
      product_i_q <= add_i ? product_i_i : '0;
      product_q_q <= add_i ? product_q_i : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_q <= 1'b0;
      close_q <= 1'b0;
      dump_q <= 1'b0;
      write_slot_q <= '0;
      drop_o <= 1'b0;
    end else begin
      blank_q <= blank_i;
      close_q <= close_i;
      dump_q <= close_i && !hold_full;
      write_slot_q <= write_slot_next;
      drop_o <= close_i && hold_full;
    end
  end

  // The dump flag has its own register to keep the event and the overrun
  // flag off the holding enables, which have hundreds of loads.
  assign dump_o = dump_q;

  // ACCUMULATE
  // A product is below 2^12 in magnitude, so a sum clips only when the upper
  // 14 bits of the accumulator sit at a rail and the lower 12 bits carry or
  // borrow. The rail flags are taken from the ring one stage early, which
  // keeps the clip, and with it the event's saturation flag, off the full
  // carry chain.
  localparam int unsigned LowW = 12;
  localparam int unsigned HighW = AccW - LowW;

  integ_t               integ_s0_q;
  integ_t               integ_s1_q;
  integ_t               integ_s2_q;
  integ_t               integ_sum;
  integ_t               integ_next;
  logic   [NumAccs-1:0] at_top_q;  // upper bits at the positive rail
  logic   [NumAccs-1:0] at_bottom_q;
  logic   [NumAccs-1:0] acc_clipped;

  always_ff @(posedge clk) begin
    for (int unsigned acc = 0; acc < NumAccs; acc++) begin
      at_top_q[acc] <= integ_s1_q.acc[acc][AccW-1-:HighW] == {1'b0, {(HighW - 1) {1'b1}}};
      at_bottom_q[acc] <= integ_s1_q.acc[acc][AccW-1-:HighW] == {1'b1, {(HighW - 1) {1'b0}}};
    end
  end

  always_comb begin
    for (int unsigned arm = 0; arm < NumArms; arm++) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        logic signed [ProductW-1:0] product;
        logic signed [LowW+1:0] low_sum;
        logic signed [AccW-1:0] total;
        product = rail == 0 ? product_i_q[arm] : product_q_q[arm];
        low_sum = $signed({2'b00, integ_s2_q.acc[2*arm+rail][LowW-1:0]}) + (LowW + 2)'(product);
        acc_clipped[2*arm+rail] = at_top_q[2*arm+rail] && low_sum[LowW+1-:2] == 2'b01 ||
                                  at_bottom_q[2*arm+rail] && low_sum[LowW+1];
        total = integ_s2_q.acc[2*arm+rail] + AccW'(product);
        if (!acc_clipped[2*arm+rail]) begin
          integ_sum.acc[2*arm+rail] = total;
        end else if (at_bottom_q[2*arm+rail]) begin
          integ_sum.acc[2*arm+rail] = AccMin;
        end else begin
          integ_sum.acc[2*arm+rail] = AccMax;
        end
      end
    end

    integ_sum.blanked = integ_s2_q.blanked;
    if (blank_q && integ_s2_q.blanked != '1) begin
      integ_sum.blanked = integ_s2_q.blanked + 1'b1;
    end
    integ_sum.saturated = integ_s2_q.saturated || |acc_clipped;
    integ_sum.overrun = integ_s2_q.overrun;

    integ_next = integ_sum;
    if (close_q || clear_i) begin
      integ_next.acc       = '0;
      integ_next.blanked   = '0;
      integ_next.saturated = 1'b0;
    end
    if (dump_o) begin
      integ_next.overrun = 1'b0;
    end else if (drop_o) begin
      integ_next.overrun = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_s0_q <= '0;
      integ_s1_q <= '0;
      integ_s2_q <= '0;
    end else begin
      integ_s0_q <= integ_next;
      integ_s1_q <= integ_s0_q;
      integ_s2_q <= integ_s1_q;
    end
  end

  // HOLDING ENABLES
  // The enable of each holding register is registered twice, each copy
  // loading about half of the register. Synthesis merges registers of one
  // function, so the copy for arms 2 to 6 is kept active low with a reset
  // value of ones.
  localparam int unsigned UpperFirstAcc = 4;

  logic [Slots-1:0] skip_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_upper_q <= '1;
    end else begin
      skip_upper_q <= ~write_slot_next;
    end
  end

  // HOLDING REGISTERS
  dump_t hold_q[Slots];

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (write_slot_q[slot]) begin
        hold_q[slot].blanked <= integ_sum.blanked;
        hold_q[slot].saturated <= integ_sum.saturated;
        hold_q[slot].overrun <= integ_s2_q.overrun;
        hold_q[slot].gen <= gen_i;
        hold_q[slot].sample <= sample_i;
        hold_q[slot].carr_inc <= carr_inc_i;
        hold_q[slot].code_inc <= code_inc_i;
        hold_q[slot].acc[UpperFirstAcc-1:0] <= integ_sum.acc[UpperFirstAcc-1:0];
      end
      if (!skip_upper_q[slot]) begin
        hold_q[slot].acc[NumAccs-1:UpperFirstAcc] <= integ_sum.acc[NumAccs-1:UpperFirstAcc];
      end
    end
  end

  // A read frees its register in the same clock. It wins over a dump written
  // in that clock, because the read data is taken one clock later and so
  // returns that dump.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= (hold_valid_q | write_slot_q) & ~free_i;
    end
  end

  always_comb begin
    read_data_o = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      read_data_o = read_data_o | (read_select_i[slot] ? hold_q[slot] : '0);
    end
  end

  assign saturated_o  = dump_o && integ_sum.saturated;
  assign overrun_o    = drop_o;
  assign saturation_o = close_q && integ_sum.saturated;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !drop_o)
  else $error("dump dropped on a full holding register");

  a_read_holds_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_i & ~hold_valid_q & ~write_slot_q) == '0)
  else $error("holding register read while empty");

  a_dump_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_q == |write_slot_q && skip_upper_q == ~write_slot_q)
  else $error("dump flag or holding enables differ");

  a_one_read_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_i))
  else $error("two holding registers freed in one clock");

  a_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_s1_i < SlotW'(Slots) && $onehot0(
      read_select_i
  ))
  else $error("slot index out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
