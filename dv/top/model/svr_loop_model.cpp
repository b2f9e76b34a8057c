#include "svr_loop_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace {

// SERVICE SCHEDULE
const uint64_t ServiceInterval = 8;
const uint64_t IssueDelay = 3;     // queue entry to earliest issue
const uint64_t LockAccept = 3;
const uint64_t LockLatency = 16;
const uint64_t LockTaken = 19;
const uint64_t SetChosen = 19;     // SYNC_SET read
const uint64_t SetCopied = 20;     // nine words of the set in use
const uint64_t WriteBack = 51;
const uint64_t UpdateOffer = svr_loop_update_offer;
const uint64_t UpdateResponseFirst = 54;
const uint64_t UpdateResponseLast = 56;
const uint64_t RecordBeat = 58;    // view written, beat 0 formed
const uint64_t RecordReady = svr_loop_record_ready;
const uint64_t LoopWriteSeen = 1;  // a write taken in c is seen from c + 1
const uint64_t LockWriteSeen = 2;  // in force from the response clock
const uint64_t HeldDelay = 6;      // reseed accept to sec_held_o
const size_t QueueDepth = 64;
const int ReseedsQueued = 8;

enum { ActionLock = 0, ActionWriteBack = 1, ActionRecord = 2 };

// REGISTER MAP
const uint32_t LoopSetBase = 0x04000;
const uint32_t LockSetBase = 0x04800;
const uint32_t SetStride = 0x40;

const uint32_t LoopMask[9] = {0x33, ~0u, ~0u, ~0u, ~0u, ~0u, ~0u, ~0u, ~0u};
const uint32_t LockMask[8] = {0x00000031, 0x0F0FFFFF, 0x000FFFFF, 0x000FFFFF,
                              0x0000FFFF, 0x0000FFFF, 0x00FF3F3F, 0x00FF013F};
const uint32_t LockReset[8] = {0x00000000, 0x02010810, 0x00054DA0, 0x00062030,
                               0x00000120, 0x00001E00, 0x00400306, 0x00140000};

enum { LockCtrl = 0, LockBump, LockPhase, LockCode, LockMisc, LockCn0, LockBit, LockSec };
enum { LoopCtrl = 0, PllK1, PllK2, PllK3, FllK1, FllK2, DllK1, DllK2, AidK };

// ARITHMETIC HELPERS
const uint64_t Mask60 = (uint64_t(1) << 60) - 1;

const int CordicAngle[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                             652,    326,   163,   81,    41,    20,    10,   5};

const int LogTable[64] = {
    0,   23,  45,  68,  90,  111, 132, 153, 174, 194, 214, 234, 254, 273, 292, 311,
    330, 348, 366, 384, 402, 419, 436, 454, 470, 487, 504, 520, 536, 552, 568, 584,
    599, 614, 629, 644, 659, 674, 689, 703, 717, 731, 745, 759, 773, 787, 800, 813,
    827, 840, 853, 866, 879, 891, 904, 916, 929, 941, 953, 965, 977, 989, 1001, 1012};

int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value - 1) >> shift) - 1;
}

int64_t sext(uint64_t value, int width) {
  uint64_t sign = uint64_t(1) << (width - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

int64_t sat32(int64_t value) {
  return std::min<int64_t>(std::max<int64_t>(value, INT32_MIN), INT32_MAX);
}

int bit_length(uint64_t value) {
  int width = 0;
  while (value) {
    ++width;
    value >>= 1;
  }
  return width;
}

uint64_t product60(uint32_t coefficient, int error) {
  return uint64_t(int64_t(int32_t(coefficient)) * int64_t(error)) & Mask60;
}

uint32_t word_of(uint64_t value60) { return uint32_t((value60 >> 28) & 0xFFFFFFFFu); }

}  // namespace

// HISTORY OF A REGISTER SET

template <typename T>
const T& svr_loop_model::history<T>::at(uint64_t clock) const {
  size_t pick = 0;
  for (size_t k = 0; k < changes.size(); ++k)
    if (changes[k].first <= clock) pick = k;
  return changes[pick].second;
}

template <typename T>
bool svr_loop_model::history<T>::written_in(uint64_t first, uint64_t last) const {
  for (uint64_t clock : writes)
    if (clock >= first && clock <= last) return true;
  return false;
}

template <typename T>
void svr_loop_model::history<T>::prune(uint64_t before) {
  size_t keep = 0;
  for (size_t k = 0; k < changes.size(); ++k)
    if (changes[k].first <= before) keep = k;
  if (keep > 0) changes.erase(changes.begin(), changes.begin() + keep);
  writes.erase(std::remove_if(writes.begin(), writes.end(),
                              [before](uint64_t clock) { return clock + 64 < before; }),
               writes.end());
}

// CONSTRUCTION AND INPUTS

svr_loop_model::svr_loop_model(int channels)
    : channel_count(channels), loop(channels), lock(channels), responses(channels) {
  for (int s = 0; s < 4; ++s) {
    loop_sets[s].changes.push_back({0, loop_set()});
    lock_set reset;
    for (int k = 0; k < 8; ++k) reset.reg[k] = LockReset[k];
    lock_sets[s].changes.push_back({0, reset});
  }
}

void svr_loop_model::error(uint64_t clock, const std::string& text) {
  ++error_total;
  errors.push_back("clock " + std::to_string(clock) + ": " + text);
}

void svr_loop_model::dump(uint64_t clock, const svr_loop_dump& in) {
  if (clock < clock_next) return error(clock, "dump given after its clock was ticked");
  if (in.channel < 0 || in.channel >= channel_count) return error(clock, "dump of a channel the build lacks");
  dump_inputs[clock].push_back(in);
}

void svr_loop_model::reseed(uint64_t clock, const svr_loop_reseed& in) {
  if (clock < clock_next) return error(clock, "reseed given after its clock was ticked");
  if (in.channel < 0 || in.channel >= channel_count) return error(clock, "reseed of a channel the build lacks");
  reseed_inputs[clock].push_back(in);
}

void svr_loop_model::write_register(uint64_t clock, uint32_t address, uint32_t data, uint32_t strobe) {
  if (clock < clock_next) return error(clock, "register write given after its clock was ticked");
  write_inputs[clock].push_back({address & 0xFFFFF, data, strobe & 0xF});
}

void svr_loop_model::update_response(uint64_t clock, int channel, bool written, uint64_t sample) {
  if (clock < clock_next) return error(clock, "update response given after its clock was ticked");
  if (channel < 0 || channel >= channel_count) return error(clock, "update response of a channel the build lacks");
  response_inputs[clock].push_back({channel, written, sample & ((uint64_t(1) << 48) - 1)});
}

void svr_loop_model::set_secondary_code(int slot, int component, int length, const uint8_t* chips) {
  secondary& code = sec_table[slot & 63][component & 1];
  code.length = length;
  for (int k = 0; k < 128; ++k) code.chips[k] = (chips && k < length && k < 128) ? (chips[k] & 1) : 0;
}

void svr_loop_model::set_secondary_source(std::function<int(int, int)> length,
                                          std::function<int(int, int, int)> chip) {
  sec_length_source = std::move(length);
  sec_chip_source = std::move(chip);
}

int svr_loop_model::secondary_length(int slot, int component) const {
  if (sec_length_source) return sec_length_source(slot, component);
  return sec_table[slot & 63][component & 1].length;
}

int svr_loop_model::secondary_chip(int slot, int component, int index) const {
  if (sec_chip_source) return sec_chip_source(slot, component, index) & 1;
  if (index < 0 || index >= 128) return 0;
  return sec_table[slot & 63][component & 1].chips[index];
}

// OUTPUTS

template <typename T>
static bool pop_front(std::deque<T>& from, T& out) {
  if (from.empty()) return false;
  out = from.front();
  from.pop_front();
  return true;
}

bool svr_loop_model::next_service(svr_loop_service& out) { return pop_front(services, out); }
bool svr_loop_model::next_update(svr_loop_update& out) { return pop_front(updates, out); }
bool svr_loop_model::next_lock(svr_lock_result& out) { return pop_front(lock_results, out); }
bool svr_loop_model::next_slew(svr_lock_slew& out) { return pop_front(slews, out); }
bool svr_loop_model::next_sync(svr_lock_sync& out) { return pop_front(syncs, out); }
bool svr_loop_model::next_record(svr_loop_record& out) { return pop_front(records, out); }
bool svr_loop_model::next_error(std::string& out) { return pop_front(errors, out); }

uint32_t svr_loop_model::lock_status(int channel) const {
  if (channel < 0 || channel >= channel_count) return 0;
  return lock[channel].status;
}

int svr_loop_model::secondary_held(int slot, uint64_t first, uint64_t last) const {
  int before = 0;
  bool changed = false;
  for (const held_change& h : held_changes) {
    if (h.slot != slot) continue;
    if (h.clock <= first) before += h.delta;
    else if (h.clock <= last) changed = true;
  }
  if (changed) return -1;
  return before > 0 ? 1 : 0;
}

bool svr_loop_model::reseed_ready() const { return reseeds_waiting < ReseedsQueued; }

// CLOCK LOOP

void svr_loop_model::tick(uint64_t clock) {
  if (clock < clock_next) {
    error(clock, "tick for a clock already ticked");
    return;
  }
  advance(clock);
}

uint64_t svr_loop_model::next_activity(uint64_t after) const {
  uint64_t best = UINT64_MAX;
  if (!dump_inputs.empty()) best = std::min(best, dump_inputs.begin()->first);
  if (!reseed_inputs.empty()) best = std::min(best, reseed_inputs.begin()->first);
  if (!write_inputs.empty()) best = std::min(best, write_inputs.begin()->first);
  if (!response_inputs.empty()) best = std::min(best, response_inputs.begin()->first);
  if (!actions.empty()) best = std::min(best, actions.begin()->first);
  if (!dump_queue.empty() || !reseed_queue.empty()) {
    uint64_t clock = after;
    if (any_issue) clock = std::max(clock, last_issue + ServiceInterval);
    if (!dump_queue.empty()) {
      const entry& oldest = dump_queue.front();
      clock = std::max(clock, oldest.arrival + IssueDelay);
      const loop_channel& state = loop[oldest.dump.channel];
      if (!dump_waits_for_reseed(oldest) && state.busy) clock = std::max(clock, state.busy_until + 1);
    } else {
      clock = std::max(clock, reseed_queue.front().arrival + IssueDelay);
    }
    best = std::min(best, clock);
  }
  return std::max(best, after);
}

void svr_loop_model::advance(uint64_t clock) {
  uint64_t c = clock_next;
  while (c <= clock) {
    c = next_activity(c);
    if (c > clock) break;

    auto responded = response_inputs.find(c);
    if (responded != response_inputs.end()) {
      for (const response_input& in : responded->second) {
        response& slot = responses[in.channel];
        if (slot.valid) error(c, "update response of channel " + std::to_string(in.channel) + " with none expected");
        slot.valid = true;
        slot.clock = c;
        slot.written = in.written;
        slot.sample = in.sample;
      }
      response_inputs.erase(responded);
    }

    reseeds_at_start = reseeds_waiting;
    try_issue(c);

    auto range = actions.equal_range(c);
    std::vector<std::pair<int, size_t>> due;
    for (auto it = range.first; it != range.second; ++it) due.push_back(it->second);
    actions.erase(range.first, range.second);
    for (const auto& action : due) {
      auto found = flights.find(action.second);
      if (found == flights.end()) continue;
      flight& f = found->second;
      if (action.first == ActionLock) {
        svr_lock_entry in;
        in.reseed = f.reseed;
        if (f.reseed) {
          in.channel = f.seed.channel;
          in.gen = f.seed.gen;
          in.lock_set = f.seed.lock_set & 3;
          in.stop = f.seed.stop;
        } else {
          in.live = f.live;
          in.channel = f.dump.channel;
          in.gen = f.dump.gen;
          in.lock_set = f.state.lock_set;
          in.sample = f.dump.sample;
          for (int k = 0; k < 14; ++k) in.acc[k] = f.dump.acc[k] & 0x3FFFFFF;
        }
        f.lock = run_lock(in, f.issue + LockAccept);
        lock_results.push_back(f.lock);
        if (f.reseed) flights.erase(found);
      } else if (action.first == ActionWriteBack) {
        write_back(f);
      } else {
        finish_record(f, c);
        flights.erase(found);
      }
    }

    end_of_clock(c);
    clock_now = c;
    ++c;
  }
  clock_now = clock;
  clock_next = clock + 1;

  if (clock > 256) {
    for (int s = 0; s < 4; ++s) {
      loop_sets[s].prune(clock - 256);
      lock_sets[s].prune(clock - 256);
    }
  }
}

void svr_loop_model::end_of_clock(uint64_t clock) {
  auto written = write_inputs.find(clock);
  if (written != write_inputs.end()) {
    for (const register_write& w : written->second) {
      uint32_t bytes = 0;
      for (int b = 0; b < 4; ++b)
        if (w.strobe & (1u << b)) bytes |= 0xFFu << (8 * b);
      uint32_t offset = w.address & (SetStride - 1);
      if (w.address >= LoopSetBase && w.address < LoopSetBase + 4 * SetStride && offset <= 0x20 && (offset & 3) == 0) {
        int set = (w.address - LoopSetBase) / SetStride;
        int index = offset / 4;
        loop_set value = loop_sets[set].changes.back().second;
        value.reg[index] = ((value.reg[index] & ~bytes) | (w.data & bytes)) & LoopMask[index];
        loop_sets[set].changes.push_back({clock + LoopWriteSeen, value});
        loop_sets[set].writes.push_back(clock);
      } else if (w.address >= LockSetBase && w.address < LockSetBase + 4 * SetStride && offset <= 0x1C &&
                 (offset & 3) == 0) {
        int set = (w.address - LockSetBase) / SetStride;
        int index = offset / 4;
        lock_set value = lock_sets[set].changes.back().second;
        value.reg[index] = ((value.reg[index] & ~bytes) | (w.data & bytes)) & LockMask[index];
        lock_sets[set].changes.push_back({clock + LockWriteSeen, value});
        lock_sets[set].writes.push_back(clock);
      }
    }
    write_inputs.erase(written);
  }

  // Dumps of one clock enter by engine, then the reseeds.
  auto dumped = dump_inputs.find(clock);
  if (dumped != dump_inputs.end()) {
    std::vector<svr_loop_dump> ordered = dumped->second;
    std::stable_sort(ordered.begin(), ordered.end(), [](const svr_loop_dump& a, const svr_loop_dump& b) {
      return a.channel / 3 < b.channel / 3;
    });
    for (size_t k = 1; k < ordered.size(); ++k)
      if (ordered[k].channel / 3 == ordered[k - 1].channel / 3)
        error(clock, "two dumps of engine " + std::to_string(ordered[k].channel / 3) + " in one clock");
    for (const svr_loop_dump& d : ordered) {
      loop_channel& state = loop[d.channel];
      if (state.dump_waiting) error(clock, "second dump of channel " + std::to_string(d.channel) + " before the read");
      state.dump_waiting = true;
      entry e;
      e.arrival = clock;
      e.dump = d;
      for (const entry& r : reseed_queue)
        if (r.seed.channel == d.channel) e.waits_for = r.serial;
      dump_queue.push_back(e);
    }
    dump_inputs.erase(dumped);
  }

  // Reseeds of this clock enter after the dumps, so no dump of the clock waits for them.
  auto reseeded = reseed_inputs.find(clock);
  if (reseeded != reseed_inputs.end()) {
    for (const svr_loop_reseed& r : reseeded->second) {
      if (reseeds_at_start >= ReseedsQueued) error(clock, "reseed handshake while reseed_ready_o is low");
      entry e;
      e.reseed = true;
      e.arrival = clock;
      e.serial = ++reseed_serial;
      e.seed = r;
      reseed_queue.push_back(e);
      ++reseeds_waiting;
      loop[r.channel].gen_now = r.gen;
    }
    reseed_inputs.erase(reseeded);
  }

  if (dump_queue.size() > QueueDepth) error(clock, "dump queue holds more than 64 entries");
}

bool svr_loop_model::dump_waits_for_reseed(const entry& dump) const {
  if (dump.waits_for == 0) return false;
  return std::any_of(reseed_queue.begin(), reseed_queue.end(), [&](const entry& r) {
    return r.seed.channel == dump.dump.channel && r.serial <= dump.waits_for;
  });
}

void svr_loop_model::try_issue(uint64_t clock) {
  if (any_issue && clock < last_issue + ServiceInterval) return;

  // Oldest dump first
  if (!dump_queue.empty()) {
    const entry& oldest = dump_queue.front();
    if (clock < oldest.arrival + IssueDelay) return;
    if (!dump_waits_for_reseed(oldest)) {
      const loop_channel& state = loop[oldest.dump.channel];
      if (state.busy && clock <= state.busy_until) return;
      entry e = dump_queue.front();
      dump_queue.pop_front();
      issue(clock, e);
      return;
    }
  }

  // Reseed, with no dump waiting or the oldest dump waiting for one
  if (reseed_queue.empty()) return;
  if (clock < reseed_queue.front().arrival + IssueDelay) return;
  entry e = reseed_queue.front();
  reseed_queue.pop_front();
  issue(clock, e);
}

void svr_loop_model::issue(uint64_t clock, entry e) {
  any_issue = true;
  last_issue = clock;

  svr_loop_service service;
  service.arrival = e.arrival;
  service.issue = clock;
  service.reseed = e.reseed;
  service.channel = e.reseed ? e.seed.channel : e.dump.channel;
  service.gen = e.reseed ? e.seed.gen : e.dump.gen;
  services.push_back(service);

  flight f;
  f.issue = clock;
  f.arrival = e.arrival;
  f.reseed = e.reseed;
  size_t id = flight_id++;

  if (e.reseed) {
    --reseeds_waiting;
    loop_channel& state = loop[e.seed.channel];
    state.gen = e.seed.gen;
    state.hardware = e.seed.hardware;
    state.stop = e.seed.stop;
    state.coef_set = e.seed.coef_set & 3;
    state.lock_set = e.seed.lock_set & 3;
    state.unseeded = true;
    state.prompt_held = false;
    state.block_open = false;
    state.count = 0;
    state.last_reseed_issue = clock;
    state.any_reseed_issue = true;
    f.seed = e.seed;
    flights[id] = f;
    actions.insert({clock + LockTaken, {ActionLock, id}});
    return;
  }

  // Live verdict, from the control state and the queue at the start of the issue clock
  loop_channel& state = loop[e.dump.channel];
  bool reseed_waits = std::any_of(reseed_queue.begin(), reseed_queue.end(), [&](const entry& later) {
    return later.seed.channel == e.dump.channel;
  });
  f.live = e.dump.gen == state.gen && !reseed_waits;

  state.dump_waiting = false;
  state.busy = true;
  state.busy_until = clock + WriteBack;
  f.dump = e.dump;
  f.state = state;
  flights[id] = f;
  actions.insert({clock + LockTaken, {ActionLock, id}});
  actions.insert({clock + WriteBack, {ActionWriteBack, id}});
  actions.insert({clock + RecordBeat, {ActionRecord, id}});
}

// LOCK DETECTORS

svr_lock_result svr_loop_model::run_lock(const svr_lock_entry& in, uint64_t accept) {
  svr_lock_result out;
  out.clock = accept + LockLatency;
  out.entry = in;
  out.channel = in.channel;
  out.block_end = true;

  // An entry accepted in or after the response clock of a write sees it, one whose
  // result left before the write was taken does not, and one in between may mix both.
  uint64_t unsure_first = accept >= 1 ? accept - 1 : 0;
  uint64_t unsure_last = accept + LockLatency;

  lock_channel& ch = lock[in.channel];
  if (in.reseed) {
    lock_channel fresh;
    fresh.reseeded = true;
    fresh.active = !in.stop;
    fresh.gen = in.gen;
    fresh.set = in.lock_set & 3;
    const lock_set& settings = lock_sets[fresh.set].at(accept);
    fresh.mode = (settings.reg[LockCtrl] >> 4) & 3;
    if (fresh.mode == 3) fresh.mode = 0;
    fresh.sec_slot = settings.reg[LockSec] & 63;
    fresh.sec_comp = (settings.reg[LockSec] >> 8) & 1;
    fresh.sec_length = secondary_length(fresh.sec_slot, fresh.sec_comp);
    fresh.last_entry = accept;
    out.uncertain = lock_sets[fresh.set].written_in(unsure_first, unsure_last);
    if (ch.held_slot >= 0) held_changes.push_back({accept + HeldDelay, ch.held_slot, -1});
    if (fresh.active && fresh.mode == 2) {
      fresh.held_slot = fresh.sec_slot;
      held_changes.push_back({accept + HeldDelay, fresh.sec_slot, 1});
    }
    ch = fresh;
    return out;
  }

  if (!in.live || !ch.reseeded || !ch.active) return out;
  ch.last_entry = accept;

  const lock_set& settings = lock_sets[ch.set].at(accept);
  out.uncertain = lock_sets[ch.set].written_in(unsure_first, unsure_last);
  out.live = true;

  // POWERS
  int64_t i_ve = sext(in.acc[0], 26), q_ve = sext(in.acc[1], 26);
  int64_t i_p = sext(in.acc[4], 26), q_p = sext(in.acc[5], 26);
  int64_t i_vl = sext(in.acc[8], 26), q_vl = sext(in.acc[9], 26);
  int64_t i_n = sext(in.acc[12], 26), q_n = sext(in.acc[13], 26);
  int64_t pow_ve = i_ve * i_ve + q_ve * q_ve;
  int64_t pow_p = i_p * i_p + q_p * q_p;
  int64_t pow_vl = i_vl * i_vl + q_vl * q_vl;
  int64_t pow_n = i_n * i_n + q_n * q_n;
  int64_t nbd = i_p * i_p - q_p * q_p;
  bool sign = i_p < 0;

  // BUMP-JUMPING
  uint32_t bump = settings.reg[LockBump];
  int ratio = bump & 0xFF;
  int jump_count = std::max<int>((bump >> 8) & 0xFF, 1);
  int down = (bump >> 16) & 0xF;
  int holdoff = (bump >> 24) & 0xF;
  if (!(settings.reg[LockCtrl] & 1)) {
    ch.ve = ch.vl = ch.hold = 0;
  } else if (ch.hold > 0) {
    --ch.hold;
    ch.ve = ch.vl = 0;
  } else {
    bool hit_ve = 16 * pow_ve > int64_t(ratio) * pow_p;
    bool hit_vl = 16 * pow_vl > int64_t(ratio) * pow_p;
    ch.ve = hit_ve ? std::min(ch.ve + 1, 255) : std::max(ch.ve - down, 0);
    ch.vl = hit_vl ? std::min(ch.vl + 1, 255) : std::max(ch.vl - down, 0);
    bool jump_ve = ch.ve >= jump_count;
    bool jump_vl = ch.vl >= jump_count;
    if (jump_ve || jump_vl) {
      bool toward_ve = jump_ve && (!jump_vl || pow_ve >= pow_vl);
      out.jumped = true;
      ch.ve = ch.vl = 0;
      ch.hold = holdoff;
      ch.jumps = std::min(ch.jumps + 1, 255);
      svr_lock_slew slew;
      slew.clock = out.clock;
      slew.channel = in.channel;
      slew.gen = in.gen;
      slew.slew = toward_ve ? (int64_t(1) << 31) : -(int64_t(1) << 31);
      slews.push_back(slew);
    }
  }

  // PHASE AND CODE LOCK
  uint32_t phase = settings.reg[LockPhase];
  uint32_t code = settings.reg[LockCode];
  uint32_t misc = settings.reg[LockMisc];
  int phase_shift = (phase >> 16) & 0xF;
  int power_shift = (code >> 16) & 0xF;
  auto smooth = [&](int64_t y, int64_t x, int shift) { return y + floor_shift(x - y, shift); };
  ch.fd = smooth(ch.fd, nbd, phase_shift);
  ch.fw = smooth(ch.fw, pow_p, phase_shift);
  ch.fp = smooth(ch.fp, pow_p, power_shift);
  ch.fn = smooth(ch.fn, pow_n, power_shift);
  ch.count = std::min(ch.count + 1, 255);
  int lock_min = misc & 0xFF;
  __int128 fd256 = __int128(ch.fd) * 256;
  __int128 fp16 = __int128(ch.fp) * 16;
  if (ch.count < lock_min) {
    ch.pl = false;
    ch.cl = false;
  } else {
    ch.pl = ch.pl ? fd256 >= __int128((phase >> 8) & 0xFF) * ch.fw : fd256 > __int128(phase & 0xFF) * ch.fw;
    ch.cl = ch.cl ? fp16 >= __int128((code >> 8) & 0xFF) * ch.fn : fp16 > __int128(code & 0xFF) * ch.fn;
  }

  // C/N0
  uint16_t cn0 = svr_cn0(ch.fp, ch.fn, settings.reg[LockCn0] & 0xFFFF);

  // EPOCH POSITION AND SYNC
  int mode = ch.mode;
  bool length_valid = ch.sec_length >= 2 && ch.sec_length <= 128;
  int modulus = 1;
  if (mode == 1) modulus = 20;
  if (mode == 2 && length_valid) modulus = ch.sec_length;
  int sec_slot = ch.sec_slot;
  int sec_comp = ch.sec_comp;
  int sec_min = (settings.reg[LockSec] >> 16) & 0xFF;

  int ph = ch.next;
  int idx = ph;
  bool declared = false;

  if (mode == 1 && !ch.synced) {
    uint32_t bit = settings.reg[LockBit];
    int bit_count = bit & 0x3F;
    int bit_other = (bit >> 8) & 0x3F;
    int bit_limit = (bit >> 16) & 0xFF;
    bool transition = ch.has_last && ch.last_sign != sign;
    if (transition) {
      ch.bins[ph] = std::min(ch.bins[ph] + 1, 63);
      ch.total = std::min(ch.total + 1, 255);
    }
    bool crowded = false;
    for (int b = 0; b < 20; ++b)
      if (b != ph && ch.bins[b] > bit_other) crowded = true;
    if (transition && ch.bins[ph] >= bit_count && !crowded) {
      declared = true;
      idx = 0;
      ch.synced = true;
    } else if (bit_limit != 0 && ch.total >= bit_limit) {
      for (int& b : ch.bins) b = 0;
      ch.total = 0;
    }
    ch.last_sign = sign;
    ch.has_last = true;
  }

  if (mode == 2) {
    if (ch.pending) {
      ch.pending = false;
      if (ch.pending_pass && !ch.synced) {
        declared = true;
        idx = (ph + ch.pending_offset) % ch.sec_length;
        ch.pol = ch.pending_pol;
        ch.synced = true;
        ch.synced_secondary = true;
      }
    }
    ch.hist[1] = (ch.hist[1] << 1) | (ch.hist[0] >> 63);
    ch.hist[0] = (ch.hist[0] << 1) | (sign ? 1 : 0);
    ch.hist_count = std::min(ch.hist_count + 1, 255);
    if (!ch.synced && length_valid && ch.hist_count >= ch.sec_length) {
      int length = ch.sec_length;
      int best_rotation = 0, best_score = -1, best_value = 0;
      for (int r = 0; r < length; ++r) {
        int agree = 0;
        for (int k = 0; k < length; ++k) {
          int h = int((ch.hist[k >> 6] >> (k & 63)) & 1);
          int c = secondary_chip(sec_slot, sec_comp, ((r - k) % length + length) % length);
          if (h == c) ++agree;
        }
        int value = 2 * agree - length;
        if (std::abs(value) > best_score) {
          best_score = std::abs(value);
          best_value = value;
          best_rotation = r;
        }
      }
      ch.pending = true;
      ch.pending_pass = best_score >= sec_min;
      ch.pending_pol = best_value < 0;
      ch.pending_offset = ((best_rotation - ph) % length + length) % length;
    }
  }

  if (ch.synced) ch.next = (idx + 1) % modulus;
  else ch.next = (ph + 1) % modulus;

  // BLOCKS
  int block_len = std::max<int>((misc >> 8) & 0xFF, 1);
  bool block_end = true;
  if (ch.synced) {
    if (!ch.run && idx != 0) {
      block_end = true;
    } else {
      ch.run = true;
      if (idx == 0) ch.block_pos = 0;
      block_end = ch.block_pos + 1 == block_len || idx + 1 == modulus;
      ch.block_pos = block_end ? 0 : ch.block_pos + 1;
    }
  }

  out.phase_lock = ch.pl;
  out.code_lock = ch.cl;
  out.bit_sync = ch.synced;
  out.sec_sync = ch.synced_secondary;
  out.cn0 = cn0;
  out.epoch_index = ch.synced ? uint8_t(idx) : 0;
  out.sec_chip = ch.synced_secondary ? ((secondary_chip(sec_slot, sec_comp, idx) != 0) != ch.pol) : false;
  out.block_end = block_end;
  ch.status = (ch.pl ? 1u : 0u) | (ch.cl ? 2u : 0u) | (ch.synced ? 4u : 0u) | (ch.synced_secondary ? 8u : 0u);

  if (declared) {
    svr_lock_sync sync;
    sync.clock = out.clock;
    sync.channel = in.channel;
    sync.gen = in.gen;
    sync.primary = uint8_t(ch.next);
    sync.bit_sync = true;
    sync.sec_sync = mode == 2;
    syncs.push_back(sync);
  }
  return out;
}

// LOOP ARITHMETIC

int svr_loop_model::svr_atan2q(int64_t x, int64_t y, bool four) {
  if (x == 0 && y == 0) return 0;
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    if (four) z = int64_t(1) << 19;
  }
  int64_t big_x = 8 * x;
  int64_t big_y = 8 * y;
  for (int k = 0; k < 16; ++k) {
    int64_t old_x = big_x;
    if (big_y >= 0) {
      big_x += floor_shift(big_y, k);
      big_y -= floor_shift(old_x, k);
      z += CordicAngle[k];
    } else {
      big_x -= floor_shift(big_y, k);
      big_y += floor_shift(old_x, k);
      z -= CordicAngle[k];
    }
    z &= 0xFFFFF;
  }
  uint32_t angle = uint32_t(((z + 8) & 0xFFFFF) >> 4);
  return int(int16_t(uint16_t(angle)));
}

int svr_loop_model::svr_norm_shift(const int64_t* values, int count) {
  uint64_t m = 0;
  for (int k = 0; k < count; ++k) m |= uint64_t(values[k] >= 0 ? values[k] : -values[k] - 1);
  return std::max(0, bit_length(m) - 17);
}

int svr_loop_model::svr_dll_error(int64_t num, int64_t den) {
  if (den == 0) return 0;
  __int128 magnitude = num < 0 ? -__int128(num) : __int128(num);
  __int128 quotient = (magnitude << 12) / den;
  int64_t limited = quotient > 32767 ? 32767 : int64_t(quotient);
  return int(num < 0 ? -limited : limited);
}

int svr_loop_model::svr_lg(int64_t x) {
  if (x <= 0) return 0;
  int e = bit_length(uint64_t(x)) - 1;
  int64_t top = e >= 6 ? (x >> (e - 6)) : (x << (6 - e));
  return 1024 * e + LogTable[top - 64];
}

uint16_t svr_loop_model::svr_cn0(int64_t fp, int64_t fn, uint32_t offset) {
  int64_t d = fp - fn;
  if (d <= 0) return 0;
  int64_t delta = svr_lg(d) - svr_lg(fn);
  int64_t value = floor_shift(771 * delta, 10) + int64_t(offset);
  return uint16_t(std::min<int64_t>(std::max<int64_t>(value, 0), 65535));
}

// WRITE-BACK

void svr_loop_model::write_back(flight& f) {
  const svr_loop_dump& d = f.dump;
  const loop_channel& s = f.state;
  const svr_lock_result& lr = f.lock;
  loop_channel& live_state = loop[d.channel];
  uint64_t i = f.issue;

  bool live = f.live;
  bool reseeded_after = live_state.any_reseed_issue && live_state.last_reseed_issue > i;

  // COHERENT SUM
  bool ext = lr.bit_sync || lr.sec_sync;
  int64_t sum[6];
  int n = 1;
  bool runs = true;
  for (int k = 0; k < 6; ++k) {
    int64_t value = sext(d.acc[2 + k], 26);
    if (ext) {
      if (lr.sec_chip) value = -value;
      sum[k] = sat32((s.block_open ? s.block_sum[k] : 0) + value);
    } else {
      sum[k] = value;
    }
  }
  if (ext) {
    n = s.block_open ? std::min(s.block_n + 1, 255) : 1;
    runs = lr.block_end;
  }

  // Set in use and its copy
  uint32_t own_ctrl = loop_sets[s.coef_set].at(i + SetChosen).reg[LoopCtrl];
  int set_used = ext ? int((own_ctrl >> 4) & 3) : s.coef_set;
  const loop_set coef = loop_sets[set_used].at(i + SetCopied);
  bool emlp = coef.reg[LoopCtrl] & 1;
  bool four = ((coef.reg[LoopCtrl] >> 1) & 1) && lr.sec_sync;
  bool uncertain = lr.uncertain;

  // NORMALIZATION
  int shift = svr_norm_shift(sum, 6);
  int64_t norm[6];
  for (int k = 0; k < 6; ++k) norm[k] = floor_shift(sum[k], shift);
  int64_t e_i = norm[0], e_q = norm[1], p_i = norm[2], p_q = norm[3], l_i = norm[4], l_q = norm[5];

  // DISCRIMINATORS
  int e_p = svr_atan2q(p_i, p_q, four);
  int e_f = 0;
  if (s.prompt_held) {
    int64_t pair[2] = {s.prompt_i * p_i + s.prompt_q * p_q, s.prompt_i * p_q - s.prompt_q * p_i};
    int pair_shift = svr_norm_shift(pair, 2);
    e_f = svr_atan2q(floor_shift(pair[0], pair_shift), floor_shift(pair[1], pair_shift), four);
  }
  int64_t num, den;
  if (emlp) {
    int64_t early = e_i * e_i + e_q * e_q;
    int64_t late = l_i * l_i + l_q * l_q;
    num = early - late;
    den = early + late;
  } else {
    num = (e_i - l_i) * p_i + (e_q - l_q) * p_q;
    den = p_i * p_i + p_q * p_q;
  }
  int e_d = svr_dll_error(num, den);

  // LOOP FILTERS
  bool filters_ran = runs && s.hardware && !s.stop;
  uint32_t carr_word = 0, code_word = 0, freq_state_word = 0, code_state_word = 0;
  uint64_t rate = s.rate, freq = s.freq, code = s.code;
  uint32_t base = s.base;
  if (filters_ran) {
    if (s.unseeded) {
      rate = 0;
      freq = (uint64_t(d.carr_inc) << 28) & Mask60;
      code = (uint64_t(d.code_inc) << 28) & Mask60;
      base = d.carr_inc;
    }
    rate = (rate + product60(coef.reg[PllK3], e_p) + product60(coef.reg[FllK2], e_f)) & Mask60;
    freq = (freq + rate + product60(coef.reg[PllK2], e_p) + product60(coef.reg[FllK1], e_f)) & Mask60;
    carr_word = word_of((freq + product60(coef.reg[PllK1], e_p)) & Mask60);
    int64_t carrier_change = int64_t(int32_t(carr_word - base));
    uint64_t aid = uint64_t(int64_t(int32_t(coef.reg[AidK])) * carrier_change) & Mask60;
    code = (code + product60(coef.reg[DllK2], e_d)) & Mask60;
    code_word = word_of((code + product60(coef.reg[DllK1], e_d) + aid) & Mask60);
    freq_state_word = word_of(freq);
    code_state_word = word_of(code);
  }

  // STATE WRITES
  // A reseed issued after the dump has already replaced the state, so its writes are cancelled.
  if (live && !reseeded_after) {
    live_state.count = (s.count + 1) & 0xFFFF;
    for (int k = 0; k < 6; ++k) live_state.block_sum[k] = sum[k];
    live_state.block_n = n;
    live_state.block_open = ext && !lr.block_end;
    if (runs) {
      live_state.prompt_i = p_i;
      live_state.prompt_q = p_q;
      live_state.prompt_held = true;
    }
    if (filters_ran) {
      live_state.rate = rate;
      live_state.freq = freq;
      live_state.code = code;
      live_state.base = base;
      live_state.unseeded = false;
    }
  }
  live_state.busy = false;

  // UPDATE
  if (live && s.hardware && !s.stop) {
    svr_loop_update update;
    update.clock = i + UpdateOffer;
    update.issue = i;
    update.channel = d.channel;
    update.gen = d.gen;
    update.carr_inc = filters_ran ? carr_word : d.carr_inc;
    update.code_inc = filters_ran ? code_word : d.code_inc;
    update.uncertain = uncertain;
    updates.push_back(update);
    f.update_sent = true;
  }

  // RECORD, LESS THE UPDATE RESPONSE
  svr_loop_record& r = f.record;
  r.clock = i + RecordReady;
  r.issue = i;
  r.channel = d.channel;
  r.uncertain = uncertain;
  uint32_t* w = r.word;
  w[0] = 1u | (uint32_t(d.channel) << 4) | (uint32_t(d.gen) << 12);
  if (d.saturated) w[0] |= 1u << 21;
  if (d.overrun) w[0] |= 1u << 22;
  if (!s.hardware) w[0] |= 1u << 23;
  if (lr.phase_lock) w[0] |= 1u << 24;
  if (lr.code_lock) w[0] |= 1u << 25;
  if (lr.bit_sync) w[0] |= 1u << 26;
  if (lr.sec_sync) w[0] |= 1u << 27;
  if (live && filters_ran) w[0] |= 1u << 29;
  uint32_t count_after = live ? ((s.count + 1) & 0xFFFF) : (s.count & 0xFFFF);
  w[1] = count_after << 16;
  w[2] = uint32_t(d.sample);
  w[3] = uint32_t(d.sample >> 32) & 0xFFFF;
  w[4] = d.blanked;
  for (int k = 0; k < 14; ++k) w[5 + k] = uint32_t(sext(d.acc[k], 26));
  w[19] = d.carr_inc;
  w[20] = d.code_inc;
  w[21] = (uint32_t(e_p) & 0xFFFF) | ((uint32_t(e_f) & 0xFFFF) << 16);
  w[22] = (uint32_t(e_d) & 0xFFFF) | (uint32_t(shift) << 16) | (uint32_t(four) << 21) |
          (uint32_t(s.prompt_held) << 22) | (uint32_t(ext) << 23) | (uint32_t(lr.block_end) << 24) |
          (uint32_t(lr.sec_chip) << 25) | (uint32_t(lr.jumped) << 26) | (uint32_t(!live) << 27) |
          (uint32_t(set_used) << 28) | (uint32_t(s.stop) << 30);
  w[23] = carr_word;
  w[24] = code_word;
  w[26] = uint32_t(lr.cn0) << 16;
  w[27] = uint32_t(lr.epoch_index) | (uint32_t(n) << 8);
  w[28] = uint32_t(int32_t(sum[2]));
  w[29] = uint32_t(int32_t(sum[3]));
  w[30] = freq_state_word;
  w[31] = code_state_word;
}

void svr_loop_model::finish_record(flight& f, uint64_t clock) {
  svr_loop_record& r = f.record;
  bool written = false;
  uint64_t sample = 0;
  response& slot = responses[r.channel];
  if (f.update_sent) {
    if (!slot.valid) {
      error(clock, "no update response for channel " + std::to_string(r.channel) + " by issue + " +
                       std::to_string(UpdateResponseLast));
    } else {
      if (slot.clock < f.issue + UpdateResponseFirst || slot.clock > f.issue + UpdateResponseLast)
        error(clock, "update response of channel " + std::to_string(r.channel) + " outside issue + " +
                         std::to_string(UpdateResponseFirst) + " to " + std::to_string(UpdateResponseLast));
      written = slot.written;
      sample = slot.sample;
      slot.valid = false;
    }
  }
  if (!written) r.word[0] |= 1u << 20;
  if (written) {
    r.word[25] = uint32_t(sample);
    r.word[26] |= uint32_t(sample >> 32) & 0xFFFF;
  }
  records.push_back(r);
}
