// In-use check of a host write to a code slot, a secondary code or a code memory word.
module svr_code_guard
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter int unsigned Channels = 48,
    parameter type sec_held_t = svr_sec_held_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                    check_valid_i,
    input  logic                    check_memory_i,  // a code memory word, else a slot
    input  logic                    check_sec_i,     // a secondary word or length of the slot
    input  logic [   CodeSlotW-1:0] check_slot_i,
    input  logic [CodeMemAddrW-1:0] check_word_i,
    output logic                    check_done_o,
    output logic                    check_hit_o,
    output logic                    hold_o,          // no new command or replica request

    input logic           [Channels-1:0] running_i,
    input logic           [Channels-1:0] pending_i,
    input svr_code_desc_t                cur_desc_i [Channels],
    input svr_code_desc_t                pend_desc_i[Channels],

    input logic           loader_busy_i,
    input logic           loader_send_i,
    input svr_code_desc_t loader_desc_i,

    input logic                    rep_busy_i,
    input logic                    rep_known_i,     // the streamed source has been read
    input logic [   CodeSlotW-1:0] rep_slot_i,
    input logic                    rep_memory_i,
    input logic [CodeMemAddrW-1:0] rep_base_i,
    input logic [CodeWordIdxW-1:0] rep_last_word_i,

    input sec_held_t sec_held_i  // secondary slots that svr_lock reads
);

  typedef enum logic [2:0] {
    GuardIdle,
    GuardSlot,
    GuardQuick,
    GuardScan,
    GuardSettle
  } guard_e;

  typedef struct packed {
    logic           running;
    logic           pending;
    svr_code_desc_t cur;
    svr_code_desc_t pend;
  } chan_codes_t;

  guard_e                         state_q;
  logic                           memory_q;
  logic        [   CodeSlotW-1:0] slot_q;
  logic        [CodeMemAddrW-1:0] word_q;
  logic                           sec_q;
  logic        [    Channels-1:0] scan_q;  // one-hot, the channel picked next
  logic                           picked_q;
  chan_codes_t                    picked_codes_q;
  logic                           hit_q;
  logic                           done_q;
  logic                           done_hit_q;

  /* verilator lint_off UNUSEDSIGNAL */  // the slot does not place a code in memory
  function automatic logic desc_uses_word(svr_code_desc_t desc, logic [CodeMemAddrW-1:0] word);
    logic uses;
    uses = 1'b0;
    for (int comp = 0; comp < Comps; comp++) begin
      if ((comp == 0 || !desc.single) && !desc.src[comp].lfsr && word_in_code(
              word, desc.src[comp].base, word_of(desc.length - 1'b1)
          )) begin
        uses = 1'b1;
      end
    end
    return uses;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT CHECK
  // Every channel, the loader and the replica stream are compared at once.
  // The secondary words and lengths of a slot are also in use while svr_lock
  // holds the slot for a channel in secondary mode, which need not be any
  // channel's code slot.
  logic slot_hit;

  always_comb begin
    slot_hit = (loader_busy_i && loader_desc_i.slot == slot_q)
        || (rep_busy_i && rep_slot_i == slot_q)
        || (sec_q && sec_held_i[slot_q]);
    for (int channel = 0; channel < Channels; channel++) begin
      if ((running_i[channel] && cur_desc_i[channel].slot == slot_q)
          || (pending_i[channel] && pend_desc_i[channel].slot == slot_q)) begin
        slot_hit = 1'b1;
      end
    end
  end

  // MEMORY SCAN
  // One channel per clock through a registered AND-OR, selected by a one-hot
  // shift register so that no index is decoded on the way, then its current and
  // pending codes against the word. Commands and replica requests are still
  // taken during the scan, so that a start is not delayed by it. A code the
  // loader hands over is compared as it goes out, because the scan may have
  // passed its channel already, and a replica stream is compared at the end.
  // Both are held off from the end of the scan until the write is done.
  logic picked_hit;
  logic loader_hit;
  logic rep_hit;

  assign picked_hit = picked_q && ((picked_codes_q.running && desc_uses_word(
      picked_codes_q.cur, word_q
  )) || (picked_codes_q.pending && desc_uses_word(
      picked_codes_q.pend, word_q
  )));
  assign loader_hit = loader_send_i && desc_uses_word(loader_desc_i, word_q);
  assign rep_hit = rep_busy_i && rep_memory_i && word_in_code(word_q, rep_base_i, rep_last_word_i);

  chan_codes_t scan_codes;

  always_comb begin
    scan_codes = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (scan_q[channel]) begin
        scan_codes.running = scan_codes.running | running_i[channel];
        scan_codes.pending = scan_codes.pending | pending_i[channel];
        scan_codes.cur     = scan_codes.cur | cur_desc_i[channel];
        scan_codes.pend    = scan_codes.pend | pend_desc_i[channel];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= GuardIdle;
      memory_q       <= 1'b0;
      slot_q         <= '0;
      word_q         <= '0;
      sec_q          <= 1'b0;
      scan_q         <= '0;
      picked_q       <= 1'b0;
      picked_codes_q <= '0;
      hit_q          <= 1'b0;
      done_q         <= 1'b0;
      done_hit_q     <= 1'b0;
    end else begin
      done_q   <= 1'b0;
      picked_q <= 1'b0;

      unique case (state_q)
        GuardIdle: begin
          if (check_valid_i) begin
            memory_q <= check_memory_i;
            slot_q   <= check_slot_i;
            word_q   <= check_word_i;
            sec_q    <= check_sec_i && !check_memory_i;
            scan_q   <= Channels'(1);
            hit_q    <= 1'b0;
            state_q  <= check_memory_i ? GuardQuick : GuardSlot;
          end
        end

        GuardSlot: begin
          done_q     <= 1'b1;
          done_hit_q <= slot_hit;
          state_q    <= GuardIdle;
        end

        // With no code in use anywhere the scan is skipped, as when the
        // codes are loaded after reset.
        GuardQuick: begin
          if (|running_i || |pending_i || loader_busy_i || rep_busy_i) begin
            state_q <= GuardScan;
          end else begin
            done_q     <= 1'b1;
            done_hit_q <= 1'b0;
            state_q    <= GuardIdle;
          end
        end

        GuardScan: begin
          picked_q       <= 1'b1;
          picked_codes_q <= scan_codes;
          hit_q          <= hit_q || picked_hit || loader_hit;
          scan_q         <= scan_q << 1;
          if (scan_q[Channels-1]) begin
            state_q <= GuardSettle;
          end
        end

        // The loader has to finish its command and the replica stream has to
        // know its source before the answer is final.
        GuardSettle: begin
          hit_q <= hit_q || picked_hit || loader_hit;
          if (!picked_q && !loader_busy_i && (!rep_busy_i || rep_known_i)) begin
            done_q     <= 1'b1;
            done_hit_q <= hit_q || loader_hit || rep_hit;
            state_q    <= GuardIdle;
          end
        end

        default: state_q <= GuardIdle;
      endcase
    end
  end

  assign check_done_o = done_q;
  assign check_hit_o  = done_hit_q;
  assign hold_o       = state_q == GuardSlot || state_q == GuardQuick || state_q == GuardSettle;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) check_valid_i |-> state_q == GuardIdle)
  else $error("in-use check requested while one is running");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == GuardScan |-> $onehot(scan_q))
  else $error("scan select is not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {GuardQuick, GuardScan, GuardSettle} |-> memory_q)
  else $error("memory scan of a slot check");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
