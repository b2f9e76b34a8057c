// Dump record buffer: slots reserved at issue, beats written in two passes, records read out in order.
module svr_loop_record
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter type rec_beat_t = svr_rec_beat_t
) (
    input logic clk,
    input logic rst_n,

    // SLOTS
    input  logic                alloc_i,
    output logic                alloc_ok_o,
    output logic [RecSlotW-1:0] alloc_slot_o,
    input  logic                commit_i,      // the oldest reserved record is complete

    // BEATS
    input logic                write_i,
    input logic [RecSlotW-1:0] write_slot_i,
    input logic [   BeatW-1:0] write_beat_i,
    input logic [RecBeatW-1:0] write_data_i,

    // RECORD STREAM
    output logic      rec_valid_o,
    input  logic      rec_ready_i,
    output rec_beat_t rec_beat_o,

    output logic [DroppedW-1:0] dropped_o
);

  localparam int unsigned CountW = RecSlotW + 1;
  localparam int unsigned Depth = RecSlots * DumpRecBeats;
  localparam int unsigned AddrW = RecSlotW + BeatW;
  localparam int unsigned OutDepth = 4;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(DumpRecBeats - 1);

  // SLOT ACCOUNTING
  // Reserved, committed and read are free-running record counts with one
  // wrap bit, so the buffer is full when reserved minus read equals the slots.
  logic [CountW-1:0] reserved_q;
  logic [CountW-1:0] committed_q;
  logic [CountW-1:0] read_q;
  logic [BeatW-1:0] read_beat_q;
  logic [DroppedW-1:0] dropped_q;

  assign alloc_ok_o   = CountW'(reserved_q - read_q) < CountW'(RecSlots);
  assign alloc_slot_o = reserved_q[RecSlotW-1:0];
  assign dropped_o    = dropped_q;

  // BUFFER
  logic                ram_read;
  logic [RecBeatW-1:0] ram_rdata;

  svr_ram_2p #(
      .Depth   (Depth),
      .Width   (RecBeatW),
      .MaskGran(RecBeatW)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (write_i),
      .waddr_i({write_slot_i, write_beat_i}),
      .wmask_i('1),
      .wdata_i(write_data_i),
      .re_i   (ram_read),
      .raddr_i(AddrW'({read_q[RecSlotW-1:0], read_beat_q})),
      .rdata_o(ram_rdata)
  );

  // READ OUT
  // Reads run ahead of the output FIFO by at most its free room, counting the
  // read whose data is still on its way.
  logic                                 read_pending_q;
  logic                                 read_last_q;
  logic      [$clog2(OutDepth + 1)-1:0] out_level;
  logic                                 out_push_ready;
  rec_beat_t                            out_push;

  assign ram_read = read_q != committed_q && 32'(out_level) + 32'(read_pending_q) < OutDepth - 1;

  always_comb begin
    out_push      = '0;
    out_push.data = ram_rdata;
    out_push.last = read_last_q;
  end

  svr_fifo #(
      .data_t     (rec_beat_t),
      .Depth      (OutDepth),
      .FallThrough(1'b0)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_push),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .out_data_o (rec_beat_o),
      .level_o    (out_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q     <= '0;
      committed_q    <= '0;
      read_q         <= '0;
      read_beat_q    <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
      dropped_q      <= '0;
    end else begin
      if (alloc_i && alloc_ok_o) begin
        reserved_q <= reserved_q + 1'b1;
      end
      if (alloc_i && !alloc_ok_o && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
      if (commit_i) begin
        committed_q <= committed_q + 1'b1;
      end
      read_pending_q <= ram_read;
      read_last_q    <= read_beat_q == LastBeat;
      if (ram_read) begin
        read_beat_q <= read_beat_q + 1'b1;
        if (read_beat_q == LastBeat) begin
          read_q <= read_q + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_commit_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> committed_q != reserved_q)
  else $error("record committed without a reserved slot");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> out_push_ready)
  else $error("record output FIFO overflow");

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_beat_o
  ))
  else $error("record beat withdrawn before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
