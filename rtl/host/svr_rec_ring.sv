// Enable, indices, lost count and held records of one record ring.
module svr_rec_ring #(
    parameter int unsigned Slots = 128,
    parameter int unsigned RecLog2 = 7,  // log2 of the record size in bytes
    parameter int unsigned IndexW = 32,
    parameter int unsigned DropW = 7,
    localparam int unsigned SizeW = 5,
    localparam int unsigned CountW = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              ctrl_write_i,
    input logic              ctrl_enable_i,
    input logic [ SizeW-1:0] size_log2_i,
    input logic [IndexW-1:0] rd_index_i,

    input logic accept_i,
    input logic drop_i,
    input logic [DropW-1:0] upstream_i,  // records dropped before the writer
    input logic issue_i,
    input logic flush_i,
    input logic retire_i,
    input logic retire_okay_i,

    output logic              enable_o,
    output logic              error_stop_o,
    output logic              idle_o,
    output logic              room_o,
    output logic              flush_o,
    output logic [IndexW-1:0] wr_index_o,
    output logic [IndexW-1:0] issue_index_o,
    output logic [IndexW-1:0] lost_o,
    output logic [CountW-1:0] held_o,
    output logic              publish_o,
    output logic              lost_event_o,
    output logic              error_event_o
);

  localparam int unsigned LostIncW = DropW + 1;
  localparam int unsigned Lookback = 2;  // cycles the room check runs behind

  logic                enable_q;
  logic                error_stop_q;
  logic [  IndexW-1:0] wr_index_q;
  logic [  IndexW-1:0] issue_index_q;
  logic [  IndexW-1:0] lost_q;
  logic [  CountW-1:0] live_q;  // held records that can still be published
  logic [  CountW-1:0] issued_q;  // live records with a burst in flight
  logic [  CountW-1:0] doomed_issued_q;  // bursts in flight behind a failed one
  logic [  CountW-1:0] doomed_queued_q;  // records behind a failed one, not yet issued
  logic [  IndexW-1:0] gap_q;  // WR_INDEX - RD_INDEX
  logic [  CountW+1:0] live_plus_q                                                     [Lookback+1];
  logic                room_q                                                          [Lookback+1];
  logic [Lookback-1:0] accepted_q;  // accepts of the last two cycles

  logic                retire_doomed;
  logic                retire_publish;
  logic                retire_error;
  logic [LostIncW-1:0] lost_inc;
  logic [  IndexW-1:0] lost_sum;
  logic                lost_carry;
  logic [  IndexW-1:0] limit_mask;
  logic                room;

  // RETIREMENT
  // Responses come back in issue order, so the bursts that were in flight
  // behind a failed one are exactly the next doomed_issued_q responses.
  assign retire_doomed  = retire_i && doomed_issued_q != '0;
  assign retire_publish = retire_i && !retire_doomed && retire_okay_i;
  assign retire_error   = retire_i && !retire_doomed && !retire_okay_i;

  // HELD RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q          <= '0;
      issued_q        <= '0;
      doomed_issued_q <= '0;
      doomed_queued_q <= '0;
    end else if (retire_error) begin
      // Every live record behind the failed one is doomed, including one
      // accepted or issued in this very cycle.
      live_q          <= '0;
      issued_q        <= '0;
      doomed_issued_q <= issued_q - CountW'(1) + CountW'(issue_i);
      doomed_queued_q <= live_q - issued_q + CountW'(accept_i) - CountW'(issue_i);
    end else begin
      live_q          <= live_q + CountW'(accept_i) - CountW'(retire_publish);
      issued_q        <= issued_q + CountW'(issue_i) - CountW'(retire_publish);
      doomed_issued_q <= doomed_issued_q - CountW'(retire_doomed);
      doomed_queued_q <= doomed_queued_q - CountW'(flush_i);
    end
  end

  // INDICES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_index_q    <= '0;
      issue_index_q <= '0;
    end else begin
      wr_index_q <= wr_index_q + IndexW'(retire_publish);
      if (retire_error) begin
        issue_index_q <= wr_index_q;
      end else begin
        issue_index_q <= issue_index_q + IndexW'(issue_i);
      end
    end
  end

  // ENABLE AND ERROR STOP
  // An error response wins over a CTRL write in the same cycle, so the ring
  // never resumes behind an error that software has not seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      error_stop_q <= 1'b0;
    end else if (retire_error) begin
      enable_q     <= 1'b0;
      error_stop_q <= 1'b1;
    end else if (ctrl_write_i) begin
      enable_q <= ctrl_enable_i;
      if (ctrl_enable_i) begin
        error_stop_q <= 1'b0;
      end
    end
  end

  // LOST COUNTER
  assign lost_inc = LostIncW'(upstream_i) + LostIncW'(drop_i) + LostIncW'(flush_i) +
                    LostIncW'(retire_doomed || retire_error);
  assign {lost_carry, lost_sum} = {1'b0, lost_q} + (IndexW + 1)'(lost_inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (lost_carry) begin
      lost_q <= '1;
    end else begin
      lost_q <= lost_sum;
    end
  end

  // ROOM
  // The check runs over two register stages, first the index gap and the
  // live count plus 0, 1 and 2, then their sums against the ring size. It
  // therefore misses the records accepted in the last two cycles, and the
  // compare with as many extra records is chosen. Publishing and errors only
  // lower the fill level, so the stale level is safe.
  assign limit_mask = ~((IndexW'(1) << (size_log2_i - SizeW'(RecLog2))) - IndexW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q      <= '0;
      accepted_q <= '0;
      for (int extra = 0; extra <= Lookback; extra++) begin
        live_plus_q[extra] <= '0;
        room_q[extra]      <= 1'b0;
      end
    end else begin
      gap_q      <= wr_index_q - rd_index_i;
      accepted_q <= {accepted_q[Lookback-2:0], accept_i};
      for (int extra = 0; extra <= Lookback; extra++) begin
        live_plus_q[extra] <= (CountW + 2)'(live_q) + (CountW + 2)'(extra);
        room_q[extra]      <= ((gap_q + IndexW'(live_plus_q[extra])) & limit_mask) == '0;
      end
    end
  end

  always_comb begin
    unique case (accepted_q)
      2'b00:   room = room_q[0];
      2'b11:   room = room_q[2];
      default: room = room_q[1];
    endcase
  end

  // OUTPUTS
  assign enable_o      = enable_q;
  assign error_stop_o  = error_stop_q;
  assign idle_o        = live_q == '0 && doomed_issued_q == '0 && doomed_queued_q == '0;
  assign room_o        = room;
  assign flush_o       = doomed_queued_q != '0;
  assign wr_index_o    = wr_index_q;
  assign issue_index_o = issue_index_q;
  assign lost_o        = lost_q;
  assign held_o        = live_q + doomed_issued_q + doomed_queued_q;
  assign publish_o     = retire_publish;
  assign lost_event_o  = lost_inc != '0;
  assign error_event_o = retire_error;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_i && drop_i))
  else $error("record both accepted and dropped");

  assert property (@(posedge clk) disable iff (!rst_n) !(issue_i && flush_i))
  else $error("record both issued and flushed");

  assert property (@(posedge clk) disable iff (!rst_n) !accept_i || enable_q)
  else $error("record accepted by a disabled ring");

  assert property (@(posedge clk) disable iff (!rst_n) !issue_i || live_q > issued_q)
  else $error("burst issued without a queued live record");

  assert property (@(posedge clk) disable iff (!rst_n) !issue_i || doomed_queued_q == '0)
  else $error("burst issued while doomed records wait ahead of it");

  assert property (@(posedge clk) disable iff (!rst_n) !flush_i || doomed_queued_q != '0)
  else $error("flush without a doomed record");

  assert property (@(posedge clk) disable iff (!rst_n)
      !retire_i || issued_q != '0 || doomed_issued_q != '0)
  else $error("write response without a burst of this ring");

  // A live burst can only fail once every older doomed record is gone.
  assert property (@(posedge clk) disable iff (!rst_n)
      !retire_error || (doomed_issued_q == '0 && doomed_queued_q == '0))
  else $error("error response with doomed records still ahead");

  assert property (@(posedge clk) disable iff (!rst_n) issued_q <= live_q)
  else $error("more bursts in flight than live records");

  assert property (@(posedge clk) disable iff (!rst_n) CountW'(held_o) <= CountW'(Slots))
  else $error("ring holds more records than the buffer has slots");

  // The three counts together never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(live_q) + 32'(doomed_issued_q) + 32'(doomed_queued_q) <= Slots)
  else $error("ring counts exceed the buffer");

  logic [IndexW-1:0] wr_index_seen_q;
  logic              published_q;
  logic              okay_seen_q;
  logic              failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_index_seen_q <= '0;
      published_q     <= 1'b0;
      okay_seen_q     <= 1'b0;
      failed_q        <= 1'b0;
    end else begin
      wr_index_seen_q <= wr_index_q;
      published_q     <= retire_publish;
      okay_seen_q     <= retire_i && retire_okay_i;
      failed_q        <= retire_error;
    end
  end

  // Write index moves only on an OKAY response, by one
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_index_q == wr_index_seen_q + IndexW'(published_q))
  else $error("write index moved without an OKAY response");

  assert property (@(posedge clk) disable iff (!rst_n) !published_q || okay_seen_q)
  else $error("record published without an OKAY response");

  assert property (@(posedge clk) disable iff (!rst_n) !failed_q || (!enable_q && error_stop_q))
  else $error("ring still enabled after an error response");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
