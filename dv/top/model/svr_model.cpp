#include "svr_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace svr {

// HELPERS
uint32_t* DfeRegs::field(uint32_t offset) {
  switch (offset) {
    case 0x00: return &dc_ctrl;
    case 0x08: return &blank_ctrl;
    case 0x0C: return &blank_thresh;
    case 0x20: return &notch_ctrl[0];
    case 0x28: return &notch_ctrl[1];
    case 0x30: return &quant_scale;
    case 0x40: return &agc_ctrl;
    case 0x44: return &agc_window;
    case 0x48: return &agc_low;
    case 0x4C: return &agc_high;
    default: return nullptr;
  }
}

int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  return std::clamp(value, low, high);
}

static uint32_t merge(uint32_t old_value, uint32_t value, uint32_t strb) {
  uint32_t keep = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) keep |= 0xFFu << (8 * b);
  return (old_value & ~keep) | (value & keep);
}

static int bit_length(uint64_t value) {
  int width = 0;
  while (value) {
    width++;
    value >>= 1;
  }
  return width;
}

int Model::fail(const std::string& text) {
  errors++;
  if (errors <= 40) std::printf("MODEL ERROR at sample %lld: %s\n", (long long)next_sample_, text.c_str());
  std::fflush(stdout);
  return 0;
}

// SAMPLE FRONT END
uint32_t Notch::zero() const { return (uint32_t(zr >> 15) & 0xFFFF) | (uint32_t(zi >> 15) << 16); }

// Filter step. The pole state of the previous sample stays in the notch for the gradient.
static void run_notch(const Notch& notch, bool enable, int pole, int64_t ur, int64_t ui, int64_t& yr,
                      int64_t& yi, int64_t& fr, int64_t& fi) {
  const int64_t zr = notch.zr >> 15;
  const int64_t zi = notch.zi >> 15;
  const int64_t pr_full = zr * notch.fr - zi * notch.fi;
  const int64_t pi_full = zr * notch.fi + zi * notch.fr;
  const int64_t pr = (pr_full + (int64_t(1) << 13)) >> 14;
  const int64_t pi = (pi_full + (int64_t(1) << 13)) >> 14;
  const int64_t rr = (pr_full + (int64_t(1) << (13 + pole))) >> (14 + pole);
  const int64_t ri = (pi_full + (int64_t(1) << (13 + pole))) >> (14 + pole);
  fr = 0;
  fi = 0;
  yr = ur;
  yi = ui;
  if (enable) {
    yr = saturate(ur - rr, 12);
    yi = saturate(ui - ri, 12);
    fr = saturate(ur - rr + pr, 18);
    fi = saturate(ui - ri + pi, 18);
  }
}

// Sign-regressor gradient on the error e, added to Z after a delay of one or two samples
static void adapt_notch(Notch& notch, bool enable, int step, bool blanked, int delay, int64_t er, int64_t ei,
                        int64_t fr, int64_t fi) {
  const int64_t sr = notch.fr < 0 ? -1 : 1;
  const int64_t si = notch.fi < 0 ? -1 : 1;
  int64_t gr = 0, gi = 0;
  if (enable && !blanked) {
    gr = (sr * er + si * ei) * (int64_t(1) << (15 - step));
    gi = (sr * ei - si * er) * (int64_t(1) << (15 - step));
  }
  const bool update = delay == 1 ? enable : notch.enabled;
  notch.zr = update ? saturate(notch.zr + notch.gr[delay - 1], 31) : 0;
  notch.zi = update ? saturate(notch.zi + notch.gi[delay - 1], 31) : 0;
  notch.gr[1] = notch.gr[0];
  notch.gi[1] = notch.gi[0];
  notch.gr[0] = gr;
  notch.gi[0] = gi;
  notch.enabled = enable;
  notch.fr = fr;
  notch.fi = fi;
}

// The error of each unblanked sample is added to the next product of its rail
int Dfe::requantize(int64_t product, int64_t& residue) {
  const int64_t value = product + residue;
  const int64_t code = value >> 13;
  if (code > 3 || code < -4) {
    residue = 0;
    return int(std::clamp<int64_t>(code, -4, 3));
  }
  residue = value - (2 * code + 1) * 4096;
  return int(code);
}

BusSample Dfe::step(int strobes, int xi, int xq) {
  const bool absent = strobes == 0;
  if (absent && seen_strobe) missing++;
  if (strobes > 1) dropped += strobes - 1;
  if (strobes > 0) seen_strobe = true;
  const int64_t x[2] = {absent ? 0 : xi, absent ? 0 : xq};

  // Settings of this sample
  const bool dc_enable = regs.dc_ctrl & 1;
  const int dc_shift = (regs.dc_ctrl >> 8) & 0xF;
  const bool blank_enable = regs.blank_ctrl & 1;
  const int hold_length = regs.blank_ctrl >> 16;
  const int threshold = regs.blank_thresh & 0x3FF;
  const int scale = regs.quant_scale & 0x3FF;

  // DC removal
  int64_t d[2], e[2];
  for (int r = 0; r < 2; r++) {
    const int64_t estimate = (acc[r] + (int64_t(1) << 15)) >> 16;
    d[r] = 16 * x[r] - estimate;
    e[r] = (x[r] << 20) - acc[r];
  }

  // Pulse blanking
  const int64_t magnitude = std::max(std::llabs(d[0]), std::llabs(d[1]));
  const bool over = !absent && magnitude > threshold;
  const bool pulse = blank_enable && (over || hold > 0);
  if (!blank_enable) hold = 0;
  else if (over) hold = hold_length;
  else if (hold > 0) hold--;
  if (pulse) blank_count++;
  const bool blanked = absent || pulse;
  for (int r = 0; r < 2; r++) {
    if (!dc_enable) acc[r] = 0;
    else if (!blanked) acc[r] += e[r] >> dc_shift;
  }

  // Notches
  // Both zeros adapt on w, the output of the second notch.
  notch_in[0] = blanked ? 0 : d[0];
  notch_in[1] = blanked ? 0 : d[1];
  int64_t ur = notch_in[0];
  int64_t ui = notch_in[1];
  int64_t fr[2], fi[2];
  for (int k = 0; k < 2; k++) {
    const uint32_t ctrl = regs.notch_ctrl[k];
    run_notch(notch[k], ctrl & 1, (ctrl >> 16) & 0x7, ur, ui, ur, ui, fr[k], fi[k]);
  }
  for (int k = 0; k < 2; k++) {
    const uint32_t ctrl = regs.notch_ctrl[k];
    adapt_notch(notch[k], ctrl & 1, (ctrl >> 8) & 0xF, blanked, 2 - k, ur, ui, fr[k], fi[k]);
  }
  notch_out[0] = ur;
  notch_out[1] = ui;

  // Requantization
  BusSample out;
  out.blank = blanked;
  if (!blanked) {
    out.i = requantize(ur * scale, residue[0]);
    out.q = requantize(ui * scale, residue[1]);
  }

  // Gain control
  const int level = (regs.agc_ctrl >> 16) & 0xF;
  const bool high = !absent && std::max(std::llabs(x[0]), std::llabs(x[1])) > level;
  const uint32_t count = agc_count + (high ? 1 : 0);
  const uint32_t samples = agc_samples + 1;
  const uint32_t window = std::max<uint32_t>(regs.agc_window & 0xFFFFFF, 1);
  bool window_end = samples >= window;
  if (window_end) {
    agc_last = count;
    agc_count = 0;
    agc_samples = 0;
  } else {
    agc_count = count;
    agc_samples = samples;
  }
  if (regs.agc_ctrl & 1) {
    gain = (regs.agc_ctrl >> 8) & 0x3F;
  } else if (window_end) {
    if (count > (regs.agc_high & 0xFFFFFF) && gain > 0) gain--;
    else if (count < (regs.agc_low & 0xFFFFFF) && gain < 63) gain++;
  }
  return out;
}

// CODES
std::vector<uint8_t> CodeStore::component(int slot, int first_word, int length) const {
  std::vector<uint8_t> chips(length);
  const uint32_t source = slots[slot][first_word];
  if (!(source & (1u << 16))) {
    const uint32_t base = source & 0x3FFF;
    for (int j = 0; j < length; j++) chips[j] = (memory[(base + j / 32) & 0x3FFF] >> (j % 32)) & 1;
    return chips;
  }

  // Gold pair
  uint32_t taps[2], init[2], cycle[2], state[2];
  for (int r = 0; r < 2; r++) {
    taps[r] = slots[slot][first_word + 1 + 2 * r] & 0x3FFF;
    init[r] = slots[slot][first_word + 2 + 2 * r] & 0x3FFF;
    cycle[r] = (slots[slot][first_word + 2 + 2 * r] >> 16) & 0x3FFF;
    state[r] = init[r];
  }
  for (int j = 0; j < length; j++) {
    int chip = 0;
    for (int r = 0; r < 2; r++) {
      if (cycle[r] != 0 && j != 0 && j % int(cycle[r]) == 0) state[r] = init[r];
      if (taps[r] != 0) chip ^= (state[r] >> (bit_length(taps[r]) - 1)) & 1;
    }
    chips[j] = uint8_t(chip);
    for (int r = 0; r < 2; r++) {
      const uint32_t feedback = __builtin_parity(state[r] & taps[r]);
      state[r] = ((state[r] << 1) | feedback) & 0x3FFF;
    }
  }
  return chips;
}

std::shared_ptr<const CodeImage> CodeStore::image(int slot) const {
  auto image = std::make_shared<CodeImage>();
  const uint32_t code = slots[slot][0];
  image->length = (code & 0x3FFF) == 0 ? 16384 : int(code & 0x3FFF);
  image->pilot = component(slot, 4, image->length);
  image->data = (code & (1u << 16)) ? image->pilot : component(slot, 9, image->length);
  return image;
}

// MODEL
Model::Model(int engines, int bands) : engines_(engines), bands_(bands), channel_count_(3 * engines) {
  reset();
}

void Model::reset() {
  next_sample_ = 0;
  for (int b = 0; b < kMaxBands; b++) {
    dfe_[b] = Dfe();
    bus_[b].assign(kDfeLatency, BusSample());
    agc_due_[b].assign(2, 32);
  }
  for (int c = 0; c < kMaxChannels; c++) {
    channels_[c] = Channel();
    channels_[c].index = c;
    notes_[c].clear();
  }
  loop_ = std::make_unique<svr_loop_model>(channel_count_);
  loop_->set_secondary_source(
      [this](int slot, int component) { return int(code_.slots[slot & 63][1 + (component & 1)] & 0xFF); },
      [this](int slot, int component, int index) {
        return int((code_.secondary[slot & 63][component & 1][(index >> 5) & 3] >> (index & 31)) & 1);
      });
  loop_ticked_ = -1;
  expected_reseeds_.clear();
  seen_reseeds_.clear();
  seen_updates_.clear();
  seen_commands_.clear();
  due_updates_.clear();
  due_slews_.clear();
  due_syncs_.clear();
  slew_drops_ = 0;
  slew_drops_either_ = 0;
  writes_.clear();
  tic_period_ = 32736;
  tic_enabled_ = false;
  meas_enable_[0] = meas_enable_[1] = 0;
  tic_ = TicWindow();
  tic_candidates_.clear();
  for (int r = 0; r < 3; r++) {
    expected_[r].clear();
    skipped_[r] = produced_[r] = matched_[r] = 0;
  }
  outbox_.clear();
}

int64_t Model::sample_of(int64_t cycle) const {
  const int64_t offset = cycle - origin_;
  return offset >= 0 ? offset / 3 : -((2 - offset) / 3);
}

uint32_t Model::dfe_counter(int band, int which) const {
  const Dfe& dfe = dfe_[band];
  if (which == 0) return std::min<uint32_t>(dfe.blank_count, 0xFFFFFFFFu);
  if (which == 2) return dfe.agc_last;
  return std::min<uint32_t>(dfe.missing, 0xFFFF) | (std::min<uint32_t>(dfe.dropped, 0xFFFF) << 16);
}

// Zero used for a sample within the last kZeroLog samples run, as NOTCHx_ZERO packs it
uint32_t Model::notch_zero(int band, int notch, int64_t sample) const {
  if (sample < 0 || sample >= next_sample_ || sample < next_sample_ - kZeroLog) return 0xDEADBEEFu;
  return zero_log_[band][notch][sample % kZeroLog];
}

void Model::probe_tone(int band, int tone, int64_t first, int64_t last, double hz, double rate) {
  probes_[band][tone] = ToneProbe{first, last, hz, rate};
}

void Model::run_probes(int band, int64_t n, const BusSample& out) {
  const Dfe& dfe = dfe_[band];
  const bool absent = port_[band].strobes == 0;
  const double signal[4][2] = {{absent ? 0.0 : double(port_[band].xi), absent ? 0.0 : double(port_[band].xq)},
                               {double(dfe.notch_in[0]), double(dfe.notch_in[1])},
                               {double(dfe.notch_out[0]), double(dfe.notch_out[1])},
                               {out.blank ? 0.0 : 2.0 * out.i + 1.0, out.blank ? 0.0 : 2.0 * out.q + 1.0}};
  for (ToneProbe& probe : probes_[band]) {
    if (n < probe.first || n > probe.last) continue;
    const double t = double(n - probe.first) / 32.736e6;
    const double cycles = probe.hz * t + probe.rate * t * t / 2.0;
    const double angle = -2.0 * M_PI * (cycles - std::floor(cycles));
    const double c = std::cos(angle), s = std::sin(angle);
    for (int k = 0; k < 4; k++) {
      probe.sum[k][0] += signal[k][0] * c - signal[k][1] * s;
      probe.sum[k][1] += signal[k][0] * s + signal[k][1] * c;
      probe.energy[k] += signal[k][0] * signal[k][0] + signal[k][1] * signal[k][1];
    }
  }
}

double Model::tone_power(int band, int tone, int signal) const {
  const ToneProbe& probe = probes_[band][tone];
  if (probe.first < 0 || next_sample_ <= probe.last) return -1.0;
  const double count = double(probe.last - probe.first + 1);
  const double re = probe.sum[signal][0] / count, im = probe.sum[signal][1] / count;
  return re * re + im * im;
}

double Model::mean_power(int band, int tone, int signal) const {
  const ToneProbe& probe = probes_[band][tone];
  if (probe.first < 0 || next_sample_ <= probe.last) return -1.0;
  return probe.energy[signal] / double(probe.last - probe.first + 1);
}

// REGISTER WRITES
void Model::write(uint32_t addr, uint32_t data, uint32_t strb, int resp, int64_t lo_cycle, int64_t hi_cycle) {
  PendingWrite write{addr, data, strb, resp, std::max<int64_t>(sample_of(lo_cycle), 0),
                     std::max<int64_t>(sample_of(hi_cycle), 0)};
  auto taken = std::find_if(writes_.begin(), writes_.end(), [&](const PendingWrite& w) {
    return w.exact && w.resp < 0 && w.addr == (addr & 0xFFFFF) && w.data == data;
  });
  if (taken != writes_.end()) taken->resp = resp;
  else queue_write(write);

  // The loop model runs on clocks and takes its register writes directly.
  const uint32_t offset = addr & 0xFFFFF;
  if (resp == 0 && offset >= 0x04000 && offset < 0x05000) {
    const int64_t clock = std::max<int64_t>(hi_cycle - origin_ - kRegisterTaken, loop_ticked_ + 1);
    loop_->write_register(uint64_t(std::max<int64_t>(clock, 0)), offset, data, strb);
  }

  // Secondary chips and lengths of a slot that svr_lock holds must be refused
  int slot = -1;
  if (offset >= 0x06000 && offset < 0x06800) slot = int(offset - 0x06000) >> 5;
  if (offset >= 0x05000 && offset < 0x06000 && ((offset & 0x3F) == 0x04 || (offset & 0x3F) == 0x08))
    slot = int(offset - 0x05000) >> 6;
  if (slot >= 0 && resp == 0) held_checks_.push_back({hi_cycle - origin_, slot, offset});
}

void Model::queue_write(const PendingWrite& write) {
  if (write.hi < next_sample_)
    fail("register write at " + std::to_string(write.addr) + " reached the model after sample " +
         std::to_string(write.hi) + " had been run");
  auto place = writes_.end();
  while (place != writes_.begin() && std::prev(place)->hi > write.hi) --place;
  writes_.insert(place, write);
}

// A handoff start takes its words from the search and its epoch moduli from the stage
// registers, and leaves the stage registers as they are.
void Model::handoff(int channel, const StageRegs& stage, int64_t lo_cycle, int64_t hi_cycle) {
  PendingWrite write;
  write.addr = 0x08000 + 0x100 * uint32_t(channel) + 0x28;
  write.data = 1;
  write.lo = std::max<int64_t>(sample_of(lo_cycle), 0);
  write.hi = std::max<int64_t>(sample_of(hi_cycle), 0);
  write.handoff = true;
  write.stage = stage;
  queue_write(write);
}

void Model::apply_write(const PendingWrite& write) {
  const uint32_t addr = write.addr & 0xFFFFF;
  const bool okay = write.resp == 0;
  if (write.resp < 0) {
    fail("CONTROL write taken in sample " + std::to_string(write.lo) + " had no response when its sample was run");
    return;
  }

  // Channels carry the response rules, so they see refused writes as well.
  if (addr >= 0x08000 && addr < 0x08000 + 0x100 * kMaxChannels) {
    const int c = (addr - 0x08000) >> 8;
    if (c >= channel_count_) {
      if (okay) fail("write to channel " + std::to_string(c) + " that the build lacks answered OKAY");
      return;
    }
    channel_write(channels_[c], addr & 0xFF, write.data, write.strb, write);
    return;
  }
  if (!okay) return;

  if (addr >= 0x10000 && addr < 0x20000) {
    uint32_t& word = code_.memory[(addr - 0x10000) >> 2];
    word = merge(word, write.data, write.strb);
  } else if (addr >= 0x05000 && addr < 0x06000) {
    uint32_t& word = code_.slots[(addr - 0x05000) >> 6][(addr & 0x3F) >> 2];
    word = merge(word, write.data, write.strb);
  } else if (addr >= 0x02000 && addr < 0x02000 + 0x100 * uint32_t(bands_)) {
    DfeRegs& regs = dfe_[(addr - 0x02000) >> 8].regs;
    uint32_t* reg = regs.field(addr & 0xFF);
    if (reg) *reg = merge(*reg, write.data, write.strb);
  } else if (addr >= 0x01000 && addr < 0x02000) {
    switch (addr & 0xFFF) {
      case 0x008: {
        // A TIC that may lie in the write's own samples leaves open which TIC the new
        // period follows, so the model refuses to guess.
        const uint32_t period = merge(tic_period_, write.data, write.strb);
        const bool open_window = !tic_.resolved && tic_.first_lo + tic_.offset <= write.hi;
        if (tic_enabled_ && period != tic_period_ && (open_window || tic_.last_hi >= write.lo))
          fail("TIC_PERIOD written in samples " + std::to_string(write.lo) + " to " + std::to_string(write.hi) +
               ", which may hold a TIC, so the model cannot tell which TIC the new period follows");
        tic_period_ = period;
        break;
      }
      case 0x00C: {
        const bool enable = merge(tic_enabled_, write.data, write.strb) & 1;
        if (enable && !tic_enabled_) {
          tic_ = TicWindow();
          tic_.first_lo = write.lo + tic_period_;
          tic_.first_hi = write.hi + tic_period_;
                  tic_candidates_.clear();
        }
        tic_enabled_ = enable;
        break;
      }
      case 0x014: meas_enable_[0] = merge(meas_enable_[0], write.data, write.strb); break;
      case 0x018: meas_enable_[1] = merge(meas_enable_[1], write.data, write.strb) & 0xFFFF; break;
      default: break;
    }
  } else if (addr >= 0x06000 && addr < 0x06800) {
    uint32_t& word = code_.secondary[(addr - 0x06000) >> 5][(addr >> 4) & 1][(addr >> 2) & 3];
    word = merge(word, write.data, write.strb);
  }
}

static Words words_from(const StageRegs& stage) {
  Words words;
  words.slot = stage.code & 0x3F;
  words.modulation = (stage.code >> 8) & 3;
  words.band = (stage.code >> 12) & 1;
  words.sinboc = (stage.code >> 13) & 1;
  words.carr_inc = stage.carr;
  words.code_inc = stage.rate;
  words.early_late = stage.arms & 0x1FFF;
  words.very = (stage.arms >> 16) & 0x1FFF;
  return words;
}

static LoopConfig loops_from(const StageRegs& stage) {
  return {bool(stage.loop & 1), int((stage.loop >> 4) & 3), int((stage.loop >> 8) & 3)};
}

static int modulus(uint32_t field) { return field == 0 ? 256 : int(field); }

// Epochs of a running channel in samples (lo, hi]
bool Model::epoch_between(const Channel& channel, int64_t lo, int64_t hi, bool commits_too) const {
  for (const auto& [sample, commit] : channel.epochs)
    if (sample > lo && sample <= hi && (commits_too || !commit)) return true;
  return false;
}

// For a start or stop applied in sample a: an epoch in a - 1 may be reported on either side
// of it, the engine may still dump the old use up to a + 2, and the reseed of a commit in
// a - 2 may merge with that of the start.
bool Model::fence_ambiguous(const Channel& channel, int64_t applied) const {
  if (epoch_between(channel, applied - 2, applied - 1, true)) return true;
  for (const auto& [sample, commit] : channel.epochs)
    if (commit && sample == applied - 2) return true;
  const int64_t next = next_epoch(channel.index, applied);
  return next >= 0 && next <= applied + 2;
}

int Model::gen_at_sample(const Channel& channel, int64_t sample) const {
  int gen = 0;
  for (const auto& [from, value] : channel.gens)
    if (from <= sample) gen = value;
  return gen;
}

void Model::set_gen(Channel& channel, int gen, int64_t sample) {
  channel.gen = gen & 0xFF;
  channel.gens.push_back({sample, channel.gen});
  if (channel.gens.size() > 16) channel.gens.erase(channel.gens.begin());
}

void Model::channel_write(Channel& channel, uint32_t offset, uint32_t value, uint32_t strb,
                          const PendingWrite& write) {
  StageRegs& stage = channel.stage;
  const bool okay = write.resp == 0;
  uint32_t* reg = nullptr;
  switch (offset) {
    case 0x00: reg = &stage.code; break;
    case 0x04: reg = &stage.carr; break;
    case 0x08: reg = &stage.rate; break;
    case 0x0C: reg = &stage.arms; break;
    case 0x10: reg = &stage.loop; break;
    case 0x14: reg = &stage.epoch; break;
    case 0x18: reg = &stage.start_lo; break;
    case 0x1C: reg = &stage.start_hi; break;
    case 0x20: reg = &stage.start_chip; break;
    case 0x24: reg = &stage.start_frac; break;
    case 0x34: reg = &stage.cmd_gen; break;
    case 0x44:
      if (okay) channel.flags &= ~value;
      return;
    case 0x28: {
      const int bits = __builtin_popcount(value & 7);
      if (bits != 1) {
        if ((bits == 0) != okay)
          fail("CONTROL " + std::to_string(value) + " of channel " + std::to_string(channel.index) +
               (okay ? " answered OKAY, expected SLVERR" : " answered SLVERR, expected OKAY"));
        return;
      }
      if ((value & 1) && write.handoff) {
        const StageRegs saved = stage;
        stage = write.stage;
        stage.epoch = saved.epoch;
        stage.cmd_gen = saved.cmd_gen;
        command_start(channel, write);
        stage = saved;
      } else if (value & 1) command_start(channel, write);
      else if (value & 2) command_arm(channel, write);
      else command_stop(channel, write);
      return;
    }
    case 0x30: command_slew(channel, write); return;
    case 0x38: command_immediate(channel, write, true, false); return;
    case 0x3C: command_immediate(channel, write, false, false); return;
    default: return;
  }
  if (okay) *reg = merge(*reg, value, strb);
}

// COMMANDS
// A command is applied as if it reached the channel in the last sample of its write
// window. Where an epoch inside the window would change the outcome, the test timing
// is reported as ambiguous instead of guessed.
void Model::command_start(Channel& channel, const PendingWrite& write) {
  const int64_t start = (int64_t(channel.stage.start_hi & 0xFFFF) << 32) | channel.stage.start_lo;

  // An earlier start that waits for a sample less than StartLead after the request refuses it
  const int64_t earlier = channel.start_waits_until;
  const int64_t taken_hi = write.exact ? write.lo : write.hi;
  const bool blocked_always = earlier >= taken_hi && earlier < write.lo + kStartLead;
  const bool blocked_never = earlier < write.lo || earlier >= taken_hi + kStartLead;
  const bool must_accept = start >= taken_hi + kStartLead && blocked_never;
  const bool must_refuse = start < write.lo + kStartLead || blocked_always;
  const std::string name = "start of channel " + std::to_string(channel.index) + " at sample " +
                           std::to_string(start) + " written in samples " + std::to_string(write.lo) +
                           " to " + std::to_string(write.hi);
  if (write.resp == 0 && must_refuse) fail(name + " answered OKAY, expected SLVERR");
  if (write.resp != 0 && must_accept) fail(name + " answered SLVERR");
  if (write.resp != 0) return;
  if (write.exact) {
    if (fence_ambiguous(channel, write.hi + 1))
      fail(name + ": an epoch falls within a sample of the start's application (ambiguous test timing)");
  } else if (epoch_between(channel, write.lo - 1, write.hi, true)) {
    fail(name + ": an epoch of the old use falls inside the write window (ambiguous test timing)");
  }

  set_gen(channel, channel.gen + 1, write.hi);
  channel.mode = Mode::Waiting;
  channel.start_sample = start;
  channel.start_waits_until = start;
  channel.primary = 0;
  channel.secondary = 0;
  channel.start_chip = channel.stage.start_chip & 0x3FFF;
  channel.start_frac = channel.stage.start_frac;
  channel.start_words = words_from(channel.stage);
  channel.start_loops = loops_from(channel.stage);
  channel.start_code = code_.image(channel.start_words.slot);
  channel.start_modulus1 = modulus(channel.stage.epoch & 0xFF);
  channel.start_modulus2 = modulus((channel.stage.epoch >> 8) & 0xFF);
  std::fill(std::begin(channel.acc), std::end(channel.acc), 0);
  channel.blanked = 0;
  channel.saturated = false;
  channel.remainder = 0;
  channel.pending = 0;
  channel.armed = false;
  channel.loops = channel.start_loops;
  add_reseed(channel.index, channel.gen, false, channel.start_loops, 3 * write.lo, 3 * write.hi + 2 + kReseedWindow);
}

void Model::command_arm(Channel& channel, const PendingWrite& write) {
  // Refused while a commit or start is pending (start pending lasts to the first epoch) and
  // on a channel that is not running
  const bool pending = channel.armed || channel.mode != Mode::Tracking;
  const bool settling = channel.commit_sample >= 0 && channel.commit_sample + 40 >= write.lo;
  const std::string name = "arm of channel " + std::to_string(channel.index);
  if (write.resp == 0 && pending) fail(name + " while a commit or start was pending answered OKAY");
  if (write.resp != 0 && !pending && !settling) fail(name + " with nothing pending answered SLVERR");
  if (write.resp != 0) return;
  channel.armed = true;
  channel.guard = 0;
  channel.guard_lo = int(std::min<int64_t>(
      kCommitGuard, channel.crossings - channel.crossing_at[std::max<int64_t>(write.lo, 0) & 1023]));
  channel.commit_words = words_from(channel.stage);
  channel.commit_loops = loops_from(channel.stage);
  channel.commit_code = code_.image(channel.commit_words.slot);
  channel.commit_modulus1 = modulus(channel.stage.epoch & 0xFF);
  channel.commit_modulus2 = modulus((channel.stage.epoch >> 8) & 0xFF);
}

void Model::command_stop(Channel& channel, const PendingWrite& write) {
  const std::string name = "stop of channel " + std::to_string(channel.index);
  if (write.resp != 0) {
    fail(name + " answered SLVERR");
    return;
  }
  // The dry-run epoch gives no dump and leaves the counts at zero, so a stop on either side of it
  // has one outcome
  bool ambiguous = write.exact && fence_ambiguous(channel, write.hi + 1);
  for (const auto& [sample, commit] : channel.epochs)
    if (!write.exact && sample >= write.lo && sample <= write.hi && sample != channel.dry_epoch) ambiguous = true;
  if (ambiguous) fail(name + ": an epoch falls inside the write window (ambiguous test timing)");
  channel.mode = Mode::Idle;
  channel.start_waits_until = -1;
  set_gen(channel, channel.gen + 1, write.hi);
  channel.armed = false;
  add_reseed(channel.index, channel.gen, true, channel.loops, 3 * write.lo, 3 * write.hi + 2 + kReseedWindow);
}

void Model::command_slew(Channel& channel, const PendingWrite& write) {
  const int wanted = channel.stage.cmd_gen & 0xFF;
  const bool stale_lo = wanted != gen_at_sample(channel, write.lo);
  const bool stale_hi = wanted != channel.gen;
  const std::string name = "slew of channel " + std::to_string(channel.index);
  if (write.resp == 0 && stale_lo && stale_hi) fail(name + " under a stale generation answered OKAY");
  if (write.resp != 0 && !stale_lo && !stale_hi) fail(name + " under the current generation answered SLVERR");
  if (write.resp != 0) {
    channel.stale_write = true;
    channel.flags |= 4;
    return;
  }
  // An accepted slew taken before a commit epoch of its window was cleared by that commit.
  if (stale_hi) return;
  if (epoch_between(channel, write.lo, write.hi, false))
    fail(name + ": an epoch falls inside the write window (ambiguous test timing)");
  const int64_t amount = int64_t(int32_t(write.data)) * 4096;
  channel.pending = saturate(channel.pending + amount, 44);
}

// An accepted immediate write is applied in the sample in which the engine took its
// command, which the interconnect shows. A refused one is judged at the end of its window.
void Model::command_immediate(Channel& channel, const PendingWrite& write, bool carrier, bool taken) {
  const int wanted = channel.stage.cmd_gen & 0xFF;
  const bool stale_lo = wanted != gen_at_sample(channel, write.lo);
  const bool stale_hi = wanted != channel.gen;
  const bool hardware = channel.loops.hardware;
  const std::string name = std::string(carrier ? "IMM_CARR" : "IMM_RATE") + " of channel " +
                           std::to_string(channel.index);
  if (write.resp == 0 && (hardware || (stale_lo && stale_hi))) fail(name + " answered OKAY, expected SLVERR");
  if (write.resp != 0 && !hardware && !stale_lo && !stale_hi) fail(name + " answered SLVERR");
  if (write.resp != 0) {
    if (!hardware) {
      channel.stale_write = true;
      channel.flags |= 4;
    }
    return;
  }
  if (!taken) {
    fail(name + " answered OKAY but no engine command was seen for it");
    return;
  }
  if (stale_hi) return;
  if (carrier) channel.words.carr_inc = write.data;
  else channel.words.code_inc = write.data;
}

// A start is applied 14 clocks and a stop 2 clocks after svr_ctx takes it. The write is
// run before the sample of its application, and its response is filled in when it comes.
void Model::control_taken(int64_t cycle, int channel, uint32_t data) {
  if (!exact_control_ || ((data & 7) != 1 && (data & 7) != 4)) return;
  if (tic_enabled_) fail("a start or stop placed by its take while the TIC runs, which the model does not hold");
  const int64_t clock = cycle - origin_;
  const int64_t applied = clock + ((data & 7) == 1 ? 14 : 2);
  PendingWrite write;
  write.addr = 0x08000 + 0x100 * uint32_t(channel) + 0x28;
  write.data = data;
  write.resp = -1;
  write.lo = clock / 3;
  write.hi = applied / 3 - 1;
  write.exact = true;
  queue_write(write);
}

void Model::command_seen(int64_t cycle, int channel, bool carrier) {
  seen_commands_.push_back({cycle - origin_, channel, carrier});
}

// Immediate writes whose engine command was taken in sample n, applied after its step 5
void Model::take_immediates(int64_t n) {
  while (!seen_commands_.empty() && seen_commands_.front().clock < 3 * n + 3) {
    const SeenCommand seen = seen_commands_.front();
    seen_commands_.pop_front();
    if (seen.clock < 3 * n) {
      fail("immediate command of channel " + std::to_string(seen.channel) + " reached the model after its sample");
      continue;
    }
    const uint32_t address = 0x08000 + 0x100 * uint32_t(seen.channel) + (seen.carrier ? 0x38 : 0x3C);
    auto write = std::find_if(writes_.begin(), writes_.end(), [&](const PendingWrite& w) {
      return (w.addr & 0xFFFFF) == address && w.resp == 0;
    });
    if (write == writes_.end() || write->lo > n) {
      fail("immediate command of channel " + std::to_string(seen.channel) + " in sample " + std::to_string(n) +
           " with no accepted write around it");
      continue;
    }
    const PendingWrite taken = *write;
    writes_.erase(write);
    command_immediate(channels_[seen.channel], taken, seen.carrier, true);
  }
}

// SAMPLE STEP
void Model::step(const int agc_seen[kMaxBands]) {
  const int64_t n = next_sample_;
  while (!writes_.empty() && writes_.front().hi < n) {
    apply_write(writes_.front());
    writes_.pop_front();
  }

  // Front end
  BusSample input[kMaxBands];
  for (int b = 0; b < bands_; b++) {
    const int expected = agc_due_[b].front();
    agc_due_[b].pop_front();
    if (agc_seen[b] >= 0 && agc_seen[b] != expected)
      fail("band " + std::to_string(b) + " agc_gain_o " + std::to_string(agc_seen[b]) + ", expected " +
           std::to_string(expected));
    for (int k = 0; k < 2; k++) zero_log_[b][k][n % kZeroLog] = dfe_[b].notch[k].zero();
    bus_[b].push_back(dfe_[b].step(port_[b].strobes, port_[b].xi, port_[b].xq));
    run_probes(b, n, bus_[b].back());
    agc_due_[b].push_back(dfe_[b].gain);
    input[b] = bus_[b].front();
    bus_[b].pop_front();
  }

  // Channels in slot order, engines ascending inside a slot
  for (int slot = 0; slot < 3; slot++)
    for (int e = 0; e < engines_; e++) {
      Channel& channel = channels_[3 * e + slot];
      const int band = channel.words.band < bands_ ? channel.words.band : 0;
      run_channel(channel, n, input[band]);
    }

  take_immediates(n);
  run_loop(n);
  next_sample_++;
}

Snapshot Model::snapshot(const Channel& channel) const {
  Snapshot snap;
  snap.gen = channel.gen;
  snap.primary = channel.primary;
  snap.secondary = channel.secondary;
  if (channel.mode == Mode::DryRun || channel.mode == Mode::Tracking) {
    snap.running = true;
    snap.chip = uint32_t(channel.chip);
    snap.frac = channel.frac;
    snap.phase = channel.phase;
    snap.cycles = uint32_t(channel.cycles);
    snap.carr_inc = channel.words.carr_inc;
    snap.code_inc = channel.words.code_inc;
  }
  return snap;
}

static const int kCos[16] = {8, 7, 6, 3, 0, -3, -6, -7, -8, -7, -6, -3, 0, 3, 6, 7};
static const int kSin[16] = {0, 3, 6, 7, 8, 7, 6, 3, 0, -3, -6, -7, -8, -7, -6, -3};

void Model::correlate(Channel& channel, const BusSample& sample) {
  if (sample.blank) {
    channel.blanked = std::min(channel.blanked + 1, 65535);
    return;
  }
  const int level_i = 2 * sample.i + 1;
  const int level_q = 2 * sample.q + 1;
  const int k = channel.phase >> 28;
  const int wiped_i = level_i * kCos[k] + level_q * kSin[k];
  const int wiped_q = level_q * kCos[k] - level_i * kSin[k];

  const CodeImage& code = *channel.code;
  const int64_t span = int64_t(channel.length) << 32;
  const int64_t prompt = (int64_t(channel.chip) << 32) | channel.frac;
  const int64_t very = int64_t(channel.words.very) << 20;
  const int64_t early_late = int64_t(channel.words.early_late) << 20;
  const int64_t offsets[7] = {very, early_late, 0, -early_late, -very, 0, 0};
  const int modulation = channel.words.modulation;
  int replica[7];
  for (int arm = 0; arm < 7; arm++) {
    int64_t phase = prompt + offsets[arm];
    if (phase < 0 && channel.behind) {
      replica[arm] = 0;
      continue;
    }
    if (phase < 0) phase += span;
    if (phase >= span) phase -= span;
    const int index = int(phase >> 32);
    const uint32_t fraction = uint32_t(phase);
    const bool data_arm = arm == 5;
    const uint8_t bit = data_arm ? code.data[index] : code.pilot[index];
    const int chip = bit ? -1 : 1;
    const int s1 = (fraction >> 31) ? -1 : 1;
    const int s6 = (((uint64_t(fraction) * 12) >> 32) & 1) ? -1 : 1;
    int value = chip;
    if (modulation == 2) value = chip * s1;
    if (modulation == 3) {
      if (channel.words.sinboc) value = 19 * chip * s1;
      else value = data_arm ? chip * (19 * s1 + 6 * s6) : chip * (19 * s1 - 6 * s6);
    }
    replica[arm] = value;
  }
  replica[6] = replica[2] * (((channel.noise >> 14) & 1) ? -1 : 1);

  for (int arm = 0; arm < 7; arm++) {
    const int64_t sums[2] = {channel.acc[2 * arm] + int64_t(replica[arm]) * wiped_i,
                             channel.acc[2 * arm + 1] + int64_t(replica[arm]) * wiped_q};
    for (int r = 0; r < 2; r++) {
      const int64_t clipped = saturate(sums[r], 26);
      if (clipped != sums[r]) channel.saturated = true;
      channel.acc[2 * arm + r] = int32_t(clipped);
    }
  }
}

void Model::run_channel(Channel& channel, int64_t n, const BusSample& sample) {
  channel.crossing_at[n & 1023] = channel.crossings;
  if (channel.mode == Mode::Idle) return;

  // 1. start
  if (channel.mode == Mode::Waiting) {
    if (n != channel.start_sample) return;
    channel.mode = Mode::DryRun;
    channel.words = channel.start_words;
    channel.loops = channel.start_loops;
    channel.code = channel.start_code;
    channel.length = channel.code->length;
    channel.phase = 0;
    channel.cycles = 0;
    channel.chip = channel.start_chip;
    channel.frac = channel.start_frac;
    channel.noise = uint16_t(channel.index + 1);
    channel.remainder = 0;
    channel.armed = false;
    channel.behind = false;
    channel.modulus1 = channel.start_modulus1;
    channel.modulus2 = channel.start_modulus2;
    channel.epochs.clear();
    return;
  }

  // 2. wipe and correlate
  const double prompt_chips = channel.chip + channel.frac / 4294967296.0;
  if (channel.mode == Mode::Tracking) {
    if (channel.blank_at_dump && sample.blank) corners[kBlankAcrossDump]++;
    channel.blank_at_dump = false;
    correlate(channel, sample);
  }

  // 3. advance
  const int64_t step = std::clamp<int64_t>(channel.remainder, -int64_t(channel.words.code_inc), kMaxSlewStep);
  channel.remainder -= step;
  const int64_t total = int64_t(channel.frac) + int64_t(channel.words.code_inc) + step;
  const int carry = int(total >> 32);
  channel.frac = uint32_t(total);
  channel.chip += carry;
  const bool epoch = channel.chip >= channel.length;
  if (epoch) channel.chip -= channel.length;
  const uint32_t before = channel.phase;
  channel.phase = before + channel.words.carr_inc;
  if (int32_t(channel.words.carr_inc) >= 0 && channel.phase < before) channel.cycles++;
  if (int32_t(channel.words.carr_inc) < 0 && channel.phase > before) channel.cycles--;
  if (carry > 0) {
    const uint16_t g = channel.noise;
    channel.noise = uint16_t(((g << 1) | (((g >> 14) ^ (g >> 13)) & 1)) & 0x7FFF);
  }
  channel.crossings += carry;
  channel.crossing_at[n & 1023] = channel.crossings;
  if (channel.armed) {
    channel.guard = std::min(kCommitGuard, channel.guard + carry);
    channel.guard_lo = std::min(kCommitGuard, channel.guard_lo + carry);
  }
  if (!epoch) return;

  // 4. dump
  if (channel.mode == Mode::DryRun) {
    channel.mode = Mode::Tracking;
    channel.behind = true;
    channel.dry_epoch = n;
    channel.primary = 0;
    channel.secondary = 0;
    channel.epochs.push_back({n, true});
    if (channel.epochs.size() > 8) channel.epochs.pop_front();
    return;
  }
  channel.behind = false;
  if (step != 0 || channel.remainder != 0) corners[kSlewAcrossEpoch]++;
  channel.blank_at_dump = sample.blank;
  channel.primary = (channel.primary + 1) % channel.modulus1;
  if (channel.primary == 0) channel.secondary = (channel.secondary + 1) % channel.modulus2;
  add_dump(channel, n, prompt_chips);
  dumps_made++;
  std::fill(std::begin(channel.acc), std::end(channel.acc), 0);
  channel.blanked = 0;
  channel.saturated = false;
  channel.overrun = false;
  channel.stale_write = false;

  // 5. commit, else the pending slew moves
  bool commit = false;
  if (channel.armed) {
    const bool due = channel.guard >= kCommitGuard;
    const bool due_lo = channel.guard_lo >= kCommitGuard;
    if (due != due_lo)
      fail("commit of channel " + std::to_string(channel.index) +
           ": the guard ends at this epoch for one end of the arm window only (ambiguous test timing)");
    commit = due;
  }
  channel.epochs.push_back({n, commit});
  if (channel.epochs.size() > 8) channel.epochs.pop_front();
  if (commit) {
    if (channel.pending != 0 || channel.remainder != 0) corners[kCommitOverSlew]++;
    channel.armed = false;
    channel.words = channel.commit_words;
    channel.loops = channel.commit_loops;
    channel.code = channel.commit_code;
    channel.length = channel.code->length;
    channel.modulus1 = channel.commit_modulus1;
    channel.modulus2 = channel.commit_modulus2;
    channel.remainder = 0;
    channel.pending = 0;
    channel.behind = true;
    channel.commit_sample = n;
    set_gen(channel, channel.gen + 1, n);
    const int64_t event = 3 * n + channel.index % 3 + kEventDelay;
    add_reseed(channel.index, channel.gen, false, channel.loops, event, event + kReseedWindow);
  } else {
    channel.remainder = saturate(channel.remainder + channel.pending, 44);
    channel.pending = 0;
  }
}

// TIC
// An accepted start whose write window holds sample n is still queued when n is run
bool Model::start_in_flight(int channel, int64_t n) const {
  const uint32_t control = 0x08000 + 0x100 * uint32_t(channel) + 0x28;
  for (const PendingWrite& write : writes_)
    if ((write.addr & 0xFFFFF) == control && write.resp == 0 && (write.data & 7) == 1 && write.lo <= n) return true;
  return false;
}

// Each TIC schedules the next one with the period in force at it, so a period written
// between two TICs first spaces the TIC after the next one.
void Model::take_tic(int64_t n) {
  if (!tic_enabled_) return;
  if (!tic_.resolved) {
    // Until the first measurement record shows the first TIC, every candidate is kept.
    const int64_t lo = tic_.first_lo + tic_.offset;
    const int64_t hi = tic_.first_hi + tic_.offset;
    if (n < lo) return;
    TicCandidate candidate{n, tic_.index, tic_.offset, std::vector<Snapshot>(channel_count_)};
    for (int c = 0; c < channel_count_; c++) {
      candidate.snaps[c] = snapshot(channels_[c]);
      candidate.snaps[c].unsure = start_in_flight(c, n);
    }
    tic_candidates_.push_back(std::move(candidate));
    if (n >= hi) {
      tic_.last_lo = lo;
      tic_.last_hi = hi;
      tic_.offset += std::max<uint32_t>(tic_period_, 1);
      tic_.index++;
    }
    return;
  }
  if (n != tic_.first + tic_.offset) return;
  const int64_t seq = tic_.seq_base + tic_.index;
  for (int c = 0; c < channel_count_; c++)
    if ((c < 32 ? meas_enable_[0] >> c : meas_enable_[1] >> (c - 32)) & 1) {
      Snapshot snap = snapshot(channels_[c]);
      snap.unsure = start_in_flight(c, n);
      make_measurement(c, n, snap, seq);
    }
  tic_.last_lo = tic_.last_hi = n;
  tic_.offset += tic_period_;
  tic_.index++;
}

void Model::resolve_tic(int64_t sample, int64_t seq) {
  if (sample < tic_.first_lo || sample > tic_.first_hi)
    fail("first TIC at sample " + std::to_string(sample) + ", expected within samples " +
         std::to_string(tic_.first_lo) + " to " + std::to_string(tic_.first_hi));
  if (seq != 1) fail("first TIC after the enable carries sequence " + std::to_string(seq) + ", expected 1");
  tic_.resolved = true;
  tic_.first = sample;
  tic_.seq_base = seq;
  for (const TicCandidate& candidate : tic_candidates_) {
    if (candidate.sample != sample + candidate.offset) continue;
    for (int c = 0; c < channel_count_; c++)
      if ((c < 32 ? meas_enable_[0] >> c : meas_enable_[1] >> (c - 32)) & 1)
        make_measurement(c, candidate.sample, candidate.snaps[c], seq + candidate.index);
    tic_.last_lo = tic_.last_hi = candidate.sample;
  }
  tic_candidates_.clear();

  // The window still open may already hold the TIC it was kept for.
  if (tic_.first + tic_.offset < next_sample_) {
    tic_.offset += tic_period_;
    tic_.index++;
  }
}

void Model::make_measurement(int channel, int64_t n, const Snapshot& snap, int64_t seq) {
  Record record;
  record.ring = 1;
  record.channel = channel;
  record.sample = n;
  record.words_used = 16;
  uint32_t* w = record.words;
  w[0] = 2 | (uint32_t(channel) << 4) | (uint32_t(snap.gen) << 12) | (uint32_t(snap.running) << 20);
  w[1] = uint32_t(seq & 0xFFFF) << 16;
  w[2] = uint32_t(n);
  w[3] = uint32_t((n >> 32) & 0xFFFF) | (uint32_t(snap.primary & 0xFF) << 16) |
         (uint32_t(snap.secondary & 0xFF) << 24);
  w[4] = snap.chip;
  w[5] = snap.frac;
  w[6] = snap.phase;
  w[7] = snap.cycles;
  w[8] = snap.carr_inc;
  w[9] = snap.code_inc;
  w[10] = uint32_t(seq);
  for (int i = 0; i < 16; i++) record.mask[i] = 0xFFFFFFFF;
  record.mask[1] = 0xFFFF0000;
  if (snap.unsure) {
    // The start was applied somewhere in its write window, so either generation and count
    // may be shown. The test checks that every channel shows the same side.
    record.mask[0] &= ~0x000FF000u;
    record.mask[3] &= ~0xFFFF0000u;
  }
  emit(record);
}

// LOOP UNIT
// The loop and lock units run in their own clock-level model. Dumps enter it at their
// engine event, reseeds at the handshake the interconnect showed, and its updates come
// back to the channels in the slot clock that takes them.
void Model::add_dump(const Channel& channel, int64_t n, double prompt_chips) {
  svr_loop_dump dump;
  dump.channel = channel.index;
  dump.gen = uint8_t(channel.gen);
  dump.sample = uint64_t(n);
  for (int k = 0; k < kNumAccs; k++) dump.acc[k] = uint32_t(channel.acc[k]) & 0x3FFFFFF;
  dump.blanked = uint16_t(channel.blanked);
  dump.saturated = channel.saturated;
  dump.overrun = channel.overrun;
  dump.carr_inc = channel.words.carr_inc;
  dump.code_inc = channel.words.code_inc;
  loop_->dump(uint64_t(3 * n + channel.index % 3 + kEventDelay), dump);

  Dump note;
  note.channel = channel.index;
  note.gen = channel.gen;
  note.sample = n;
  note.primary = channel.primary;
  note.secondary = channel.secondary;
  note.stale_write = channel.stale_write;
  note.prompt_chips = prompt_chips;
  notes_[channel.index].push_back(note);
}

void Model::add_reseed(int channel, int gen, bool stop, const LoopConfig& loops, int64_t first, int64_t last) {
  ExpectedReseed expected;
  expected.channel = channel;
  expected.gen = gen & 0xFF;
  expected.hardware = loops.hardware;
  expected.coef_set = loops.coef_set;
  expected.lock_set = loops.lock_set;
  expected.stop = stop;
  expected.first = first;
  expected.last = last;
  expected_reseeds_.push_back(expected);
}

void Model::reseed_seen(int64_t cycle, const svr_loop_reseed& seed) {
  const int64_t clock = cycle - origin_;
  if (clock <= loop_ticked_) {
    fail("reseed of channel " + std::to_string(seed.channel) + " reached the model after its clock");
    return;
  }
  loop_->reseed(uint64_t(clock), seed);
  seen_reseeds_.push_back({clock, seed, false});
}

void Model::update_seen(int64_t cycle, int channel, int gen, uint32_t carr_inc, uint32_t code_inc) {
  seen_updates_.push_back({cycle - origin_, channel, gen & 0xFF, carr_inc, code_inc});
}

// Every reseed the channels call for must be seen once, with their content, inside its window
void Model::match_reseeds(int64_t clock) {
  for (auto it = expected_reseeds_.begin(); it != expected_reseeds_.end();) {
    const ExpectedReseed& want = *it;
    auto seen = std::find_if(seen_reseeds_.begin(), seen_reseeds_.end(), [&](const SeenReseed& s) {
      return !s.matched && s.seed.channel == want.channel && s.seed.gen == want.gen;
    });
    const std::string name = "reseed of channel " + std::to_string(want.channel) + " generation " +
                             std::to_string(want.gen);
    if (seen == seen_reseeds_.end()) {
      if (clock > want.last) {
        fail(name + " not seen by clock " + std::to_string(want.last));
        it = expected_reseeds_.erase(it);
      } else {
        ++it;
      }
      continue;
    }
    seen->matched = true;
    if (seen->clock < want.first || seen->clock > want.last)
      fail(name + " seen in clock " + std::to_string(seen->clock) + ", expected in " + std::to_string(want.first) +
           " to " + std::to_string(want.last));
    if (seen->seed.hardware != want.hardware || seen->seed.coef_set != want.coef_set ||
        seen->seed.lock_set != want.lock_set || seen->seed.stop != want.stop)
      fail(name + " carries hardware " + std::to_string(seen->seed.hardware) + ", sets " +
           std::to_string(seen->seed.coef_set) + " and " + std::to_string(seen->seed.lock_set) + ", stop " +
           std::to_string(seen->seed.stop) + ", expected " + std::to_string(want.hardware) + ", " +
           std::to_string(want.coef_set) + ", " + std::to_string(want.lock_set) + ", " + std::to_string(want.stop));
    it = expected_reseeds_.erase(it);
  }
  while (!seen_reseeds_.empty() && seen_reseeds_.front().clock + 3 * kCommandSettle + 600 < clock) {
    if (!seen_reseeds_.front().matched)
      fail("reseed of channel " + std::to_string(seen_reseeds_.front().seed.channel) + " generation " +
           std::to_string(seen_reseeds_.front().seed.gen) + " in clock " +
           std::to_string(seen_reseeds_.front().clock) + " that no command called for");
    seen_reseeds_.pop_front();
  }
}

void Model::run_loop(int64_t n) {
  const int64_t end = 3 * n + 2;
  match_reseeds(end);
  loop_->tick(uint64_t(end));
  loop_ticked_ = end;

  std::string text;
  while (loop_->next_error(text)) fail("loop model: " + text);

  // The hold of a reseed is known once its lock entry has run, 19 clocks after its issue.
  while (!held_checks_.empty() && held_checks_.front().clock + 32 <= end) {
    const HeldCheck& check = held_checks_.front();
    const uint64_t last = uint64_t(std::max<int64_t>(check.clock, 0));
    const uint64_t first = last >= kHeldMargin ? last - kHeldMargin : 0;
    if (loop_->secondary_held(check.slot, first, last) == 1) {
      char address[16];
      std::snprintf(address, sizeof address, "0x%05X", check.addr);
      fail(std::string("write to ") + address + " answered OKAY, expected SLVERR while svr_lock holds slot " +
           std::to_string(check.slot));
    }
    held_checks_.pop_front();
  }
  svr_loop_service service;
  while (loop_->next_service(service)) {
  }
  svr_lock_result result;
  while (loop_->next_lock(result)) {
  }
  svr_loop_update update;
  while (loop_->next_update(update)) take_update(update);
  apply_updates(n);

  // The snapshot words include the updates taken up to the TIC sample.
  take_tic(n);

  svr_lock_slew slew;
  while (loop_->next_slew(slew)) due_slews_.push_back(slew);
  svr_lock_sync sync;
  while (loop_->next_sync(sync)) due_syncs_.push_back(sync);
  apply_lock_commands(n);

  svr_loop_record record;
  while (loop_->next_record(record)) make_dump_record(record);

  while (!seen_updates_.empty() && seen_updates_.front().clock + 12 < end) {
    const SeenUpdate& seen = seen_updates_.front();
    fail("update of channel " + std::to_string(seen.channel) + " taken in clock " + std::to_string(seen.clock) +
         " that the model did not send");
    seen_updates_.pop_front();
  }
}

// The engine takes an update in the first slot clock of its channel from the offer on
void Model::take_update(const svr_loop_update& update) {
  const int c = update.channel;
  int64_t take = int64_t(update.clock);
  while (take % 3 != c % 3) take++;
  auto seen = std::find_if(seen_updates_.begin(), seen_updates_.end(),
                           [&](const SeenUpdate& s) { return s.channel == c; });
  char text[240];
  if (seen == seen_updates_.end()) {
    std::snprintf(text, sizeof text, "update of channel %d for clock %lld (dump issued in %lld) was not taken", c,
                  (long long)take, (long long)update.issue);
    fail(text);
  } else {
    const bool words_differ = !update.uncertain && (seen->carr_inc != update.carr_inc ||
                                                    seen->code_inc != update.code_inc);
    if (seen->clock != take || seen->gen != update.gen || words_differ) {
      std::snprintf(text, sizeof text,
                    "update of channel %d taken in clock %lld generation %d words %08x %08x, expected clock %lld "
                    "generation %d words %08x %08x",
                    c, (long long)seen->clock, seen->gen, seen->carr_inc, seen->code_inc, (long long)take,
                    int(update.gen), update.carr_inc, update.code_inc);
      fail(text);
    }
    seen_updates_.erase(seen);
  }
  updates_checked_++;
  due_updates_.push_back({take, update});
}

// An update taken in sample n is checked against the generation after step 5 of n and
// drives the NCOs from n + 1.
void Model::apply_updates(int64_t n) {
  for (auto it = due_updates_.begin(); it != due_updates_.end();) {
    if (it->take > 3 * n + 2) {
      ++it;
      continue;
    }
    const svr_loop_update& update = it->update;
    Channel& channel = channels_[update.channel];
    if (it->take < 3 * n)
      fail("update of channel " + std::to_string(update.channel) + " reached the model after its sample");
    const bool written = update.gen == channel.gen;
    if (written) {
      channel.words.carr_inc = update.carr_inc;
      channel.words.code_inc = update.code_inc;
    }
    loop_->update_response(uint64_t(it->take + kUpdateResponseDelay), update.channel, written, uint64_t(n + 1));
    it = due_updates_.erase(it);
  }
}

// Bump-jump slews and syncs pass through svr_ctx in a few clocks. They are applied
// kCommandSettle samples after they leave the lock unit, and a test that puts an epoch
// or a generation change inside that time is reported as ambiguous.
void Model::apply_lock_commands(int64_t n) {
  while (!due_slews_.empty() && int64_t(due_slews_.front().clock) / 3 + kCommandSettle <= n) {
    const svr_lock_slew slew = due_slews_.front();
    due_slews_.pop_front();
    Channel& channel = channels_[slew.channel];
    const int64_t left = int64_t(slew.clock) / 3;
    const int issued_under = gen_at_sample(channel, left);

    // A start, stop or commit met in the transfer clears whatever the slew added, so only
    // SLEW_DROPS can tell the two outcomes apart, and both are allowed.
    if (issued_under != channel.gen && slew.gen == issued_under && !epoch_between(channel, left - 1, n, false)) {
      slew_drops_either_++;
      continue;
    }
    if (epoch_between(channel, left - 1, n, true) || issued_under != channel.gen)
      fail("bump-jump slew of channel " + std::to_string(slew.channel) +
           ": an epoch or a generation change falls in its transfer (ambiguous test timing)");
    if (slew.gen == channel.gen) channel.pending = saturate(channel.pending + slew.slew, 44);
    else slew_drops_++;
  }
  while (!due_syncs_.empty() && int64_t(due_syncs_.front().clock) / 3 + kCommandSettle <= n) {
    const svr_lock_sync sync = due_syncs_.front();
    due_syncs_.pop_front();
    Channel& channel = channels_[sync.channel];
    const int64_t left = int64_t(sync.clock) / 3;
    if (epoch_between(channel, left - 1, n, true) || gen_at_sample(channel, left) != channel.gen)
      fail("sync of channel " + std::to_string(sync.channel) +
           ": an epoch or a generation change falls in its transfer (ambiguous test timing)");
    if (sync.gen == channel.gen) channel.primary = sync.primary;
  }
}

void Model::make_dump_record(const svr_loop_record& loop_record) {
  const int c = loop_record.channel;
  const int64_t sample = int64_t(loop_record.word[2]) | (int64_t(loop_record.word[3] & 0xFFFF) << 32);
  if (notes_[c].empty() || notes_[c].front().sample != sample) {
    fail("dump record of channel " + std::to_string(c) + " sample " + std::to_string(sample) +
         " does not follow the channel's dumps");
    return;
  }
  const Dump note = notes_[c].front();
  notes_[c].pop_front();

  Record record;
  record.ring = 0;
  record.channel = c;
  record.sample = sample;
  record.prompt_chips = note.prompt_chips;
  record.stale = (loop_record.word[22] >> 27) & 1;
  uint32_t* w = record.words;
  std::copy(std::begin(loop_record.word), std::end(loop_record.word), w);
  w[0] |= uint32_t(note.stale_write) << 28;
  w[3] |= (uint32_t(note.primary & 0xFF) << 16) | (uint32_t(note.secondary & 0xFF) << 24);
  for (int i = 0; i < kRecordWords; i++) record.mask[i] = 0xFFFFFFFF;
  record.mask[1] = 0xFFFF0000;
  if (loop_record.uncertain) {
    // A coefficient or lock set was written while this dump used it.
    record.mask[0] &= ~((1u << 20) | (0x3Fu << 24));
    for (int i = 21; i < kRecordWords; i++) record.mask[i] = 0;
  }
  emit(record);
}

// RECORD CHECKS
void Model::emit(Record& record) {
  for (int i = 0; i < kRecordWords; i++) record.mask[i] &= ~masks_[record.ring][i];
  expected_[record.ring].push_back(record);
  produced_[record.ring]++;
  outbox_.push_back(record);
  while (outbox_.size() > 4096) outbox_.pop_front();
}

bool Model::next_expected(Record& record) {
  if (outbox_.empty()) return false;
  record = outbox_.front();
  outbox_.pop_front();
  return true;
}

static const char* field_name(int type, int word) {
  static const char* dump_names[kRecordWords] = {
      "header", "lost and count", "sample low", "sample high and epochs", "blanked", "VE I", "VE Q", "E I",
      "E Q", "P I", "P Q", "L I", "L Q", "VL I", "VL Q", "DP I", "DP Q", "N I", "N Q", "carrier increment",
      "code increment", "e_p and e_f", "e_d and loop flags", "Wc", "Wd", "update sample low",
      "update sample high and C/N0", "epoch index and n", "S of P I", "S of P Q", "F'", "C'"};
  static const char* meas_names[16] = {"header", "lost and TIC sequence", "TIC sample low",
                                       "TIC sample high and epochs", "code chip", "code fraction",
                                       "carrier phase", "carrier cycles", "carrier increment", "code increment",
                                       "TIC sequence", "zero", "zero", "zero", "zero", "zero"};
  if (type == 2 && word < 16) return meas_names[word];
  return dump_names[word];
}

bool Model::check_record(int ring, uint32_t index, const uint32_t words[kRecordWords]) {
  const int type = words[0] & 0xF;
  const int channel = (words[0] >> 4) & 0xFF;
  const int64_t sample = int64_t(words[2]) | (int64_t(words[3] & 0xFFFF) << 32);
  // The records of a TIC run already disabled still resolve its window.
  if (type == 2 && ring == 1 && tic_.first_hi > 0 && !tic_.resolved) resolve_tic(sample, words[10]);
  records_checked++;

  auto& queue = expected_[ring];
  size_t position = 0;
  while (position < queue.size() && !(queue[position].channel == channel && queue[position].sample == sample &&
                                      int(queue[position].words[0] & 0xF) == type))
    position++;
  if (position == queue.size()) {
    char text[200];
    std::snprintf(text, sizeof text, "ring %d index %u: unexpected record type %d channel %d sample %lld", ring,
                  index, type, channel, (long long)sample);
    fail(text);
    return false;
  }
  skipped_[ring] += position;
  const Record expected = queue[position];
  queue.erase(queue.begin(), queue.begin() + position + 1);
  matched_[ring]++;

  bool same = true;
  for (int i = 0; i < expected.words_used; i++) {
    const uint32_t mask = expected.mask[i];
    if (((words[i] ^ expected.words[i]) & mask) == 0) continue;
    same = false;
    char text[240];
    std::snprintf(text, sizeof text,
                  "ring %d index %u channel %d sample %lld word %d (%s): seen %08x, expected %08x, differing bits %08x",
                  ring, index, channel, (long long)sample, i, field_name(type, i), words[i], expected.words[i],
                  (words[i] ^ expected.words[i]) & mask);
    fail(text);
  }
  return same;
}

int Model::final_check(int ring, uint32_t published, uint32_t lost, int64_t cutoff) {
  uint64_t missing = skipped_[ring];
  for (const Record& record : expected_[ring])
    if (record.sample < cutoff) missing++;
  std::printf("model ring %d: %llu produced, %llu matched, %llu skipped, %zu not yet due; WR_INDEX %u LOST %u\n",
              ring, (unsigned long long)produced_[ring], (unsigned long long)matched_[ring],
              (unsigned long long)skipped_[ring], expected_[ring].size(), published, lost);
  if (ring == 0) std::printf("model loop: %llu updates checked against the interconnect\n",
                             (unsigned long long)updates_checked_);
  if (missing > lost) {
    char text[200];
    std::snprintf(text, sizeof text, "ring %d: %llu records neither seen nor counted in LOST %u", ring,
                  (unsigned long long)missing, lost);
    fail(text);
  }
  return errors;
}

// PLANNING HELPERS
int64_t Model::next_epoch(int index, int64_t after) const {
  const Channel& channel = channels_[index];
  if (channel.mode != Mode::Tracking && channel.mode != Mode::DryRun) return -1;
  int64_t chip = channel.chip, remainder = channel.remainder, pending = channel.pending;
  uint32_t frac = channel.frac;
  bool dry = channel.mode == Mode::DryRun;
  for (int64_t n = next_sample_; n < next_sample_ + (int64_t(1) << 24); n++) {
    const int64_t step = std::clamp<int64_t>(remainder, -int64_t(channel.words.code_inc), kMaxSlewStep);
    remainder -= step;
    const int64_t total = int64_t(frac) + int64_t(channel.words.code_inc) + step;
    frac = uint32_t(total);
    chip += total >> 32;
    if (chip < channel.length) continue;
    chip -= channel.length;
    if (n >= after) return n;
    if (!dry) {
      remainder = saturate(remainder + pending, 44);
      pending = 0;
    }
    dry = false;
  }
  return -1;
}

}  // namespace svr
