// COVER POINTS
// Sampled from what the pins and the reference model show. scripts/coverage.py reads the
// counts from the coverage data, because get_coverage() reports 0 under Verilator.
localparam int CornerCommitOverSlew = 0;
localparam int CornerSlewAcrossEpoch = 1;
localparam int CornerBlankAcrossDump = 2;
localparam int CornerHandoffAfterPeriods = 3;
localparam int CornerAllFullRing = 4;
localparam int ModelCorners = 4;  // kinds counted by the model, the first four above

localparam int RefUnmappedWrite = 0;
localparam int RefUnmappedRead = 1;
localparam int RefAbsentChannel = 2;
localparam int RefLateStart = 3;
localparam int RefStartWaiting = 4;
localparam int RefArm = 5;
localparam int RefControlBits = 6;
localparam int RefStaleSlew = 7;
localparam int RefStaleImmediate = 8;
localparam int RefImmediateHardware = 9;
localparam int RefTicPeriod = 10;
localparam int RefRingSetting = 11;
localparam int RefSearchSubmit = 12;
localparam int RefCodeLength = 13;
localparam int RefSlotInUse = 14;
localparam int RefCodeWordInUse = 15;

localparam int ErrAxiSlvErr = 0;
localparam int ErrAxiDecErr = 1;
localparam int ErrLostDump = 2;
localparam int ErrLostMeasurement = 3;
localparam int ErrLostSearch = 4;
localparam int ErrStaleLoopSlew = 5;
localparam int ErrSaturation = 6;
localparam int ErrSlip = 7;

covergroup corner_cover with function sample (int kind);
  corner: coverpoint kind {
    bins commit_slew_dump = {CornerCommitOverSlew};
    bins slew_across_epoch = {CornerSlewAcrossEpoch};
    bins blank_across_dump = {CornerBlankAcrossDump};
    bins handoff_after_periods = {CornerHandoffAfterPeriods};
    bins all_channels_full_ring = {CornerAllFullRing};
  }
endgroup

covergroup refusal_cover with function sample (int kind);
  refusal: coverpoint kind {
    bins unmapped_write = {RefUnmappedWrite};
    bins unmapped_read = {RefUnmappedRead};
    bins absent_channel = {RefAbsentChannel};
    bins late_start = {RefLateStart};
    bins start_waiting = {RefStartWaiting};
    bins arm_refused = {RefArm};
    bins control_bits = {RefControlBits};
    bins stale_slew = {RefStaleSlew};
    bins stale_immediate = {RefStaleImmediate};
    bins immediate_hardware = {RefImmediateHardware};
    bins tic_period = {RefTicPeriod};
    bins ring_setting = {RefRingSetting};
    bins search_submit = {RefSearchSubmit};
    bins code_length = {RefCodeLength};
    bins slot_in_use = {RefSlotInUse};
    bins code_word_in_use = {RefCodeWordInUse};
  }
endgroup

covergroup error_cover with function sample (int kind);
  error: coverpoint kind {
    bins axi_slverr = {ErrAxiSlvErr};
    bins axi_decerr = {ErrAxiDecErr};
    bins lost_dump = {ErrLostDump};
    bins lost_measurement = {ErrLostMeasurement};
    bins lost_search = {ErrLostSearch};
    bins stale_loop_slew = {ErrStaleLoopSlew};
    bins saturation = {ErrSaturation};
    bins slip = {ErrSlip};
  }
endgroup

covergroup mode_cover with function sample (int modulation, int hardware);
  modulation: coverpoint modulation {
    bins bpsk1 = {0};
    bins bpsk10 = {1};
    bins sinboc = {2};
    bins cboc = {3};
  }
  loop_mode: coverpoint hardware {
    bins software = {0};
    bins hardware = {1};
  }
  modulation_loop: cross modulation, loop_mode;
endgroup

corner_cover cover_corner = new();
refusal_cover cover_refusal = new();
error_cover cover_error = new();
mode_cover cover_mode = new();

// STAGED STATE SEEN AT THE PORT
logic [31:0] seen_stage_code[Channels];
logic [31:0] seen_stage_loop[Channels];
logic [47:0] seen_start[Channels];
logic [7:0] seen_cmd_gen[Channels];
logic [31:0] seen_slew_drops = '0;

function automatic bit bad_code_length(logic [31:0] data, logic [3:0] strb);
  int length = int'(data[13:0]);
  if (strb[0] != strb[1]) return 1'b1;
  if (!strb[0]) return 1'b0;
  return (length >= 1 && length <= 127) || length % 32 == 1;
endfunction

function automatic void cover_channel_write(int channel, logic [7:0] offset, logic [31:0] data);
  case (offset)
    'h00: seen_stage_code[channel] = data;
    'h10: seen_stage_loop[channel] = data;
    'h18: seen_start[channel][31:0] = data;
    'h1C: seen_start[channel][47:32] = data[15:0];
    'h34: seen_cmd_gen[channel] = data[7:0];
    'h28: if (data == 1 || data == 2) cover_mode.sample(int'(seen_stage_code[channel][9:8]), int'(seen_stage_loop[channel][0]));
    default: ;
  endcase
endfunction

function automatic void cover_channel_refusal(int channel, access_t request);
  logic [7:0] offset = request.addr[7:0];
  if (!request.write) begin
    cover_refusal.sample(RefUnmappedRead);
    return;
  end
  case (offset)
    'h28: begin
      if ($countones(request.data[2:0]) > 1) cover_refusal.sample(RefControlBits);
      else if (request.data[0])
        cover_refusal.sample(longint'(seen_start[channel]) < period_now() + StartLead ? RefLateStart : RefStartWaiting);
      else if (request.data[1]) cover_refusal.sample(RefArm);
    end
    'h30: cover_refusal.sample(RefStaleSlew);
    'h38, 'h3C:
      cover_refusal.sample(seen_cmd_gen[channel] != 8'(svr_model_gen(channel)) ? RefStaleImmediate : RefImmediateHardware);
    default: cover_refusal.sample(RefUnmappedWrite);
  endcase
endfunction

// Classifies every access by the address and the answer
function automatic void cover_access(access_t request, answer_t answer);
  logic [19:0] addr = request.addr;
  bit channel_block = addr >= ChanBase && addr < 20'h0_C000;
  int channel = int'((addr - ChanBase) >> 8);

  // Reads of counters
  if (!request.write && answer.resp == Okay) begin
    if (addr == 20'h0_101C) begin
      if (answer.data != seen_slew_drops && answer.data != 0) cover_error.sample(ErrStaleLoopSlew);
      seen_slew_drops = answer.data;
    end
    if (addr[19:12] == 8'h02 && addr[7:0] == 8'h14 && answer.data != 0) cover_error.sample(ErrSlip);
  end
  if (request.write && answer.resp == Okay && channel_block && channel < Channels && addr[7:0] < 8'h80)
    cover_channel_write(channel, addr[7:0], request.data);
  if (answer.resp != SlvErr) return;

  // Refusals
  if (channel_block && channel >= Channels) cover_refusal.sample(RefAbsentChannel);
  else if (channel_block && addr[7:0] < 8'h48) cover_channel_refusal(channel, request);
  else if (!request.write) cover_refusal.sample(RefUnmappedRead);
  else if (addr == 20'h0_1008) cover_refusal.sample(RefTicPeriod);
  else if (addr >= 20'h0_0100 && addr < 20'h0_01C0 && addr[5:0] inside {6'h00, 6'h04}) cover_refusal.sample(RefRingSetting);
  else if (addr == 20'h0_3040) cover_refusal.sample(RefSearchSubmit);
  else if (addr >= SlotBase && addr < 20'h0_6000 && addr[5:0] == 0 && bad_code_length(request.data, request.strb))
    cover_refusal.sample(RefCodeLength);
  else if (addr >= SlotBase && addr < 20'h0_6800) cover_refusal.sample(RefSlotInUse);
  else if (addr >= CodeBase) cover_refusal.sample(RefCodeWordInUse);
  else cover_refusal.sample(RefUnmappedWrite);
endfunction

// BURSTS AND LOST RECORDS
// A burst is every channel of the build dumping in one sample. It meets a full ring when
// the dump ring's LOST has grown by the next check.
longint burst_sample = -1;
int burst_count = 0;
bit burst_since_check = 1'b0;

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    for (int e = 0; e < Engines; e++)
      if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump) begin
        if (longint'(u_dut.engine_events[e].sample) != burst_sample) begin
          burst_sample = longint'(u_dut.engine_events[e].sample);
          burst_count = 0;
        end
        burst_count++;
        if (burst_count == Channels) burst_since_check = 1'b1;
      end
    if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) cover_error.sample(m_axi_bresp[0] ? ErrAxiDecErr : ErrAxiSlvErr);
  end
end

function automatic void cover_lost(int ring);
  cover_error.sample(ErrLostDump + ring);
  if (ring == 0 && burst_since_check && Channels == 48) cover_corner.sample(CornerAllFullRing);
  if (ring == 0) burst_since_check = 1'b0;
endfunction

// MODEL CORNERS
longint corner_seen[ModelCorners];

always @(posedge clk) begin
  longint count;
  if (clocks % 1024 == 0)
    for (int k = 0; k < ModelCorners; k++) begin
      count = svr_model_corner(k);
      if (count > corner_seen[k]) cover_corner.sample(k);
      corner_seen[k] = count;
    end
end
