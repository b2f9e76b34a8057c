#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "svr_loop_model.h"

namespace svr {

// FIXED NUMBERS
constexpr int kMaxChannels = 48;
constexpr int kMaxBands = 2;
constexpr int kNumAccs = 14;
constexpr int kRecordWords = 32;
constexpr int kDfeLatency = 4;
constexpr int kStartLead = 64;
constexpr int kCommitGuard = 64;
constexpr int64_t kMaxSlewStep = int64_t(1) << 28;

int64_t saturate(int64_t value, int bits);

// SAMPLE FRONT END
struct BusSample {
  bool blank = true;
  int i = 0;  // 3-bit codes, level 2c+1
  int q = 0;
};

struct DfeRegs {
  uint32_t dc_ctrl = 0x0000'0C01;
  uint32_t blank_ctrl = 0;
  uint32_t blank_thresh = 192;
  uint32_t notch_ctrl[2] = {0x0007'0600, 0x0007'0600};
  uint32_t quant_scale = 384;
  uint32_t agc_ctrl = 0x0003'2000;
  uint32_t agc_window = 4096;
  uint32_t agc_low = 512;
  uint32_t agc_high = 768;

  uint32_t* field(uint32_t offset);  // writable register at this band offset, or null
};

struct Notch {
  int64_t zr = 0, zi = 0;              // zero accumulator Z, 2^-29
  int64_t fr = 0, fi = 0;              // pole state of the previous sample
  int64_t gr[2] = {0, 0};              // gradients of the last two samples, newest first
  int64_t gi[2] = {0, 0};
  bool enabled = false;                // enable of the previous sample

  uint32_t zero() const;  // z of the next sample, as NOTCHx_ZERO packs it
};

class Dfe {
 public:
  DfeRegs regs;
  int64_t acc[2] = {0, 0};  // DC accumulators, 2^-20 LSB
  int hold = 0;
  Notch notch[2];
  int64_t notch_in[2] = {0, 0};   // v and w of the last sample
  int64_t notch_out[2] = {0, 0};
  uint32_t agc_count = 0;
  int64_t residue[2] = {0, 0};  // requantization error of the last unblanked sample, per rail
  uint32_t agc_samples = 0;
  uint32_t agc_last = 0;  // count of the last window that ended
  int gain = 32;
  bool seen_strobe = false;
  uint32_t blank_count = 0;
  uint32_t missing = 0;
  uint32_t dropped = 0;

  // One sample period: strobes seen and the values of the first.
  BusSample step(int strobes, int xi, int xq);

 private:
  static int requantize(int64_t product, int64_t& residue);
};

// CODES
struct CodeImage {
  int length = 0;
  std::vector<uint8_t> pilot;  // 1 means -1
  std::vector<uint8_t> data;
};

class CodeStore {
 public:
  std::vector<uint32_t> memory = std::vector<uint32_t>(16384, 0);
  uint32_t slots[64][16] = {};
  uint32_t secondary[64][2][4] = {};  // 1 means -1

  std::shared_ptr<const CodeImage> image(int slot) const;

 private:
  std::vector<uint8_t> component(int slot, int first_word, int length) const;
};

// CHANNELS
struct Words {
  int slot = 0;
  int modulation = 0;
  int band = 0;
  bool sinboc = false;
  uint32_t carr_inc = 0;
  uint32_t code_inc = 0;
  int early_late = 0;  // 2^-12 chip
  int very = 0;
};

struct LoopConfig {
  bool hardware = false;
  int coef_set = 0;
  int lock_set = 0;
};

struct StageRegs {
  uint32_t code = 0, carr = 0, rate = 0, arms = 0, loop = 0, epoch = 0;
  uint32_t start_lo = 0, start_hi = 0, start_chip = 0, start_frac = 0;
  uint32_t cmd_gen = 0;
};

enum class Mode { Idle, Waiting, DryRun, Tracking };

struct Snapshot {
  uint32_t chip = 0, frac = 0, phase = 0, cycles = 0;
  uint32_t carr_inc = 0, code_inc = 0;
  int gen = 0;
  bool running = false;
  int primary = 0, secondary = 0;
  bool unsure = false;  // a start's write window covers the TIC sample
};

struct Channel {
  int index = 0;
  Mode mode = Mode::Idle;
  int gen = 0;
  Words words;
  LoopConfig loops;
  std::shared_ptr<const CodeImage> code;
  int length = 1;
  uint32_t phase = 0;
  int32_t cycles = 0;
  int chip = 0;
  uint32_t frac = 0;
  int64_t remainder = 0;
  int64_t pending = 0;
  uint16_t noise = 1;
  bool behind = false;  // after a dry-run or commit epoch, until the next epoch
  int64_t dry_epoch = -1;  // sample of the last dry-run epoch
  bool blank_at_dump = false;  // the sample that closed the last integration was blanked
  int modulus1 = 1, modulus2 = 1;
  int primary = 0, secondary = 0;

  // pending start
  int64_t start_sample = 0;
  int64_t start_waits_until = -1;  // sample of the last accepted start, until a stop
  int start_chip = 0;
  uint32_t start_frac = 0;
  Words start_words;
  LoopConfig start_loops;
  std::shared_ptr<const CodeImage> start_code;
  int start_modulus1 = 1, start_modulus2 = 1;

  // armed commit
  bool armed = false;
  int guard = 0;     // chip crossings since the end of the write window
  int guard_lo = 0;  // the same from its start, to find ambiguous commits
  Words commit_words;
  LoopConfig commit_loops;
  std::shared_ptr<const CodeImage> commit_code;
  int commit_modulus1 = 1, commit_modulus2 = 1;
  int64_t commit_sample = -1;  // sample of the last commit epoch

  // integration
  int32_t acc[kNumAccs] = {};
  int blanked = 0;
  bool saturated = false;
  bool stale_write = false;
  bool overrun = false;
  uint32_t flags = 0;  // FLAGS register view
  StageRegs stage;

  // recent history, to judge commands whose arrival is known only within a window
  std::deque<std::pair<int64_t, bool>> epochs;  // sample, commit
  std::vector<std::pair<int64_t, int>> gens;     // sample after which the generation holds
  int64_t crossings = 0;
  int64_t crossing_at[1024] = {};
};

// LOOP AND LOCK
// Top-level timing of the loop unit's ports, in clocks from the slot clock T0 of a
// channel's sample. The service schedule inside the unit is in svr_loop_model.cpp.
constexpr int64_t kEventDelay = 2;           // engine event of sample n at T0 + 2
constexpr int64_t kUpdateResponseDelay = 3;  // response after the update is taken
constexpr int64_t kReseedWindow = 64;        // reseed handshake after its command or commit epoch
constexpr int64_t kCommandSettle = 24;       // samples a loop slew or sync may take to reach the channel
constexpr int64_t kRegisterTaken = 2;        // a loop or lock register is taken this long before its response
constexpr uint64_t kHeldMargin = 4;          // a code write is taken at most this long before its response

struct Dump {
  int channel = 0;
  int gen = 0;
  int64_t sample = 0;
  int primary = 0, secondary = 0;
  bool stale_write = false;
  double prompt_chips = 0;  // prompt phase used for the epoch sample
};

struct ExpectedReseed {
  int channel = 0;
  int gen = 0;
  bool hardware = false;
  int coef_set = 0;
  int lock_set = 0;
  bool stop = false;
  int64_t first = 0;  // clocks
  int64_t last = 0;
};

struct SeenReseed {
  int64_t clock = 0;
  svr_loop_reseed seed;
  bool matched = false;
};

struct SeenUpdate {
  int64_t clock = 0;
  int channel = 0;
  int gen = 0;
  uint32_t carr_inc = 0, code_inc = 0;
};

struct DueUpdate {
  int64_t take = 0;  // clock the engine takes it
  svr_loop_update update;
};

// RECORDS
struct Record {
  int ring = 0;
  uint32_t words[kRecordWords] = {};
  uint32_t mask[kRecordWords] = {};  // set bits are compared
  int words_used = 32;
  int channel = 0;
  int64_t sample = 0;
  double prompt_chips = 0;
  bool stale = false;
};

struct PendingWrite {
  uint32_t addr = 0, data = 0, strb = 0xF;
  int resp = 0;
  int64_t lo = 0, hi = 0;  // samples
  bool handoff = false;    // a search handoff start with its own words
  bool exact = false;      // a start or stop placed by its take, lo the take and hi + 1 the application
  StageRegs stage;
};

struct TicWindow {
  int64_t first_lo = 0, first_hi = 0;
  bool resolved = false;
  int64_t first = 0;
  int64_t seq_base = -1;
  int64_t offset = 0;  // samples from the first TIC to the next one
  int64_t index = 0;   // TICs before the next one
  int64_t last_lo = -1, last_hi = -1;  // samples that may hold the last TIC
};

struct TicCandidate {
  int64_t sample = 0;
  int64_t index = 0;
  int64_t offset = 0;
  std::vector<Snapshot> snaps;
};

class Model {
 public:
  Model(int engines, int bands);

  void reset();
  void set_origin(int64_t cycle) { origin_ = cycle; }
  int64_t sample_of(int64_t cycle) const;

  // One sample period of the ports, bands in order, then the step.
  void port(int band, int strobes, int xi, int xq) { port_[band] = {strobes, xi, xq}; }
  void step(const int agc_seen[kMaxBands]);
  int64_t now() const { return next_sample_; }

  void write(uint32_t addr, uint32_t data, uint32_t strb, int resp, int64_t lo_cycle, int64_t hi_cycle);
  void handoff(int channel, const StageRegs& stage, int64_t lo_cycle, int64_t hi_cycle);

  bool next_expected(Record& record);
  bool check_record(int ring, uint32_t index, const uint32_t words[kRecordWords]);
  void resolve_tic(int64_t sample, int64_t seq);
  int final_check(int ring, uint32_t published, uint32_t lost, int64_t cutoff);

  int64_t next_epoch(int channel, int64_t after) const;
  int generation(int channel) const { return channels_[channel].gen; }
  int agc(int band) const { return dfe_[band].gain; }
  uint32_t dfe_counter(int band, int which) const;  // BLANK_COUNT, SLIP_COUNT, last AGC window count
  uint32_t notch_zero(int band, int notch, int64_t sample) const;

  // Tone power over a window of samples, in the port sample, v, w and the bus level (signals 0 to 3)
  void probe_tone(int band, int tone, int64_t first, int64_t last, double hz, double rate);
  double tone_power(int band, int tone, int signal) const;  // negative until the window is done
  double mean_power(int band, int tone, int signal) const;

  // What the interconnect showed, by cycle: reseed handshakes and updates taken
  void reseed_seen(int64_t cycle, const svr_loop_reseed& seed);
  void update_seen(int64_t cycle, int channel, int gen, uint32_t carr_inc, uint32_t code_inc);
  void command_seen(int64_t cycle, int channel, bool carrier);
  // Starts and stops placed at the clock svr_ctx takes them, while the TIC is off
  void exact_control(bool on) { exact_control_ = on; }
  void control_taken(int64_t cycle, int channel, uint32_t data);
  uint64_t updates_checked() const { return updates_checked_; }
  uint32_t slew_drops() const { return slew_drops_; }
  uint32_t slew_drops_either() const { return slew_drops_either_; }

  void mask_word(int ring, int word, uint32_t bits) { masks_[ring][word] |= bits; }

  int errors = 0;
  int records_checked = 0;
  int dumps_made = 0;

  // Corner cases met so far, for the testbench's cover points. A reset keeps them.
  enum Corner { kCommitOverSlew, kSlewAcrossEpoch, kBlankAcrossDump, kHandoffAfterPeriods, kCorners };
  int64_t corners[kCorners] = {};
  int fail(const std::string& text);

 private:
  int engines_;
  int bands_;
  int channel_count_;
  int64_t origin_ = 0;
  int64_t next_sample_ = 0;

  struct PortPeriod {
    int strobes = 0, xi = 0, xq = 0;
  };
  PortPeriod port_[kMaxBands];
  Dfe dfe_[kMaxBands];
  std::deque<BusSample> bus_[kMaxBands];
  std::deque<int> agc_due_[kMaxBands];
  static constexpr int kZeroLog = 8192;  // samples of notch zeros kept for register reads
  uint32_t zero_log_[kMaxBands][2][kZeroLog] = {};
  struct ToneProbe {
    int64_t first = -1, last = -1;
    double hz = 0.0, rate = 0.0;  // at sample first, Hz and Hz/s
    double sum[4][2] = {};        // signal turned by the tone, real and imaginary
    double energy[4] = {};
  };
  ToneProbe probes_[kMaxBands][2];
  void run_probes(int band, int64_t n, const BusSample& out);

  CodeStore code_;
  Channel channels_[kMaxChannels];
  std::deque<PendingWrite> writes_;

  std::unique_ptr<svr_loop_model> loop_;
  int64_t loop_ticked_ = -1;  // last clock the loop model has run
  struct HeldCheck {
    int64_t clock = 0;  // response clock of an accepted secondary code write
    int slot = 0;
    uint32_t addr = 0;
  };
  std::deque<HeldCheck> held_checks_;
  std::deque<Dump> notes_[kMaxChannels];
  std::deque<ExpectedReseed> expected_reseeds_;
  std::deque<SeenReseed> seen_reseeds_;
  std::deque<SeenUpdate> seen_updates_;
  struct SeenCommand {
    int64_t clock = 0;
    int channel = 0;
    bool carrier = false;
  };
  std::deque<SeenCommand> seen_commands_;  // immediate writes taken by the engines
  std::deque<DueUpdate> due_updates_;
  std::deque<svr_lock_slew> due_slews_;
  std::deque<svr_lock_sync> due_syncs_;
  uint64_t updates_checked_ = 0;
  uint32_t slew_drops_ = 0;  // loop slews found stale by svr_ctx, SLEW_DROPS
  uint32_t slew_drops_either_ = 0;  // loop slews that may be dropped or applied

  bool exact_control_ = false;
  uint32_t tic_period_ = 32736;
  bool tic_enabled_ = false;
  uint32_t meas_enable_[2] = {0, 0};
  TicWindow tic_;
  std::deque<TicCandidate> tic_candidates_;

  std::deque<Record> expected_[3];
  std::deque<Record> outbox_;
  uint32_t masks_[3][kRecordWords] = {};
  uint64_t skipped_[3] = {0, 0, 0};
  uint64_t produced_[3] = {0, 0, 0};
  uint64_t matched_[3] = {0, 0, 0};

  void queue_write(const PendingWrite& write);
  void apply_write(const PendingWrite& write);
  void channel_write(Channel& channel, uint32_t offset, uint32_t value, uint32_t strb,
                     const PendingWrite& write);
  void command_start(Channel& channel, const PendingWrite& write);
  void command_arm(Channel& channel, const PendingWrite& write);
  void command_stop(Channel& channel, const PendingWrite& write);
  void command_slew(Channel& channel, const PendingWrite& write);
  void command_immediate(Channel& channel, const PendingWrite& write, bool carrier, bool taken);
  void take_immediates(int64_t n);
  bool epoch_between(const Channel& channel, int64_t lo, int64_t hi, bool commits_too) const;
  int gen_at_sample(const Channel& channel, int64_t sample) const;
  bool fence_ambiguous(const Channel& channel, int64_t applied) const;
  void set_gen(Channel& channel, int gen, int64_t sample);

  void run_channel(Channel& channel, int64_t n, const BusSample& sample);
  void correlate(Channel& channel, const BusSample& sample);
  Snapshot snapshot(const Channel& channel) const;
  void take_tic(int64_t n);
  bool start_in_flight(int channel, int64_t n) const;

  void add_reseed(int channel, int gen, bool stop, const LoopConfig& loops, int64_t first, int64_t last);
  void match_reseeds(int64_t clock);
  void add_dump(const Channel& channel, int64_t n, double prompt_chips);
  void run_loop(int64_t n);
  void take_update(const svr_loop_update& update);
  void apply_updates(int64_t n);
  void apply_lock_commands(int64_t n);
  void make_dump_record(const svr_loop_record& record);
  void make_measurement(int channel, int64_t n, const Snapshot& snap, int64_t seq);
  void emit(Record& record);
};

}  // namespace svr
