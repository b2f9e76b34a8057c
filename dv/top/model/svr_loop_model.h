#ifndef SVR_LOOP_MODEL_H
#define SVR_LOOP_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

struct svr_loop_dump {
  int channel = 0;
  uint8_t gen = 0;
  uint64_t sample = 0;  // last sample of the integration
  uint32_t acc[14] = {};  // index 2*arm is I, 2*arm+1 is Q
  uint16_t blanked = 0;
  bool saturated = false;
  bool overrun = false;
  uint32_t carr_inc = 0;  // words in force at the epoch
  uint32_t code_inc = 0;
};

struct svr_loop_reseed {
  int channel = 0;
  uint8_t gen = 0;
  bool hardware = false;
  int coef_set = 0;
  int lock_set = 0;
  bool stop = false;
};

// Clocks from a dump's issue to its update offer and to its readable record
inline constexpr uint64_t svr_loop_update_offer = 51;
inline constexpr uint64_t svr_loop_record_ready = 67;

struct svr_loop_service {
  uint64_t arrival = 0;  // clock of the announce or handshake
  uint64_t issue = 0;    // dump_rd_valid_o for a dump
  bool reseed = false;
  int channel = 0;
  uint8_t gen = 0;
};

struct svr_loop_update {
  uint64_t clock = 0;  // first clock of upd_valid_o
  uint64_t issue = 0;
  int channel = 0;
  uint8_t gen = 0;
  uint32_t carr_inc = 0;
  uint32_t code_inc = 0;
  bool uncertain = false;  // a coefficient set was written while in use
};

struct svr_lock_entry {
  bool reseed = false;
  bool live = false;
  int channel = 0;
  uint8_t gen = 0;
  int lock_set = 0;
  bool stop = false;
  uint64_t sample = 0;
  uint32_t acc[14] = {};  // 26-bit fields as on lock_o
};

struct svr_lock_result {
  uint64_t clock = 0;  // lock_valid_i, LockLatency after lock_valid_o
  svr_lock_entry entry;  // lock_o as svr_loop drives it in clock - 16
  int channel = 0;
  bool phase_lock = false;
  bool code_lock = false;
  bool bit_sync = false;
  bool sec_sync = false;
  uint16_t cn0 = 0;  // dB-Hz, 8.8
  uint8_t epoch_index = 0;
  bool sec_chip = false;
  bool block_end = false;
  bool jumped = false;
  bool live = false;
  bool uncertain = false;  // a settings set was written inside the read window
};

struct svr_lock_slew {
  uint64_t clock = 0;
  int channel = 0;
  uint8_t gen = 0;
  int64_t slew = 0;  // 2^-32 chip, plus or minus 2^31
};

struct svr_lock_sync {
  uint64_t clock = 0;
  int channel = 0;
  uint8_t gen = 0;
  uint8_t primary = 0;
  bool bit_sync = false;
  bool sec_sync = false;
};

struct svr_loop_record {
  uint64_t clock = 0;  // readable by the record stream
  uint64_t issue = 0;
  int channel = 0;
  uint32_t word[32] = {};
  bool uncertain = false;
};

// Usage
//
// Every input carries the clock in which it is seen at the unit's ports, and
// the inputs of clock t must be given before tick(t). tick() may be called
// every clock or only now and then, since it steps over idle clocks itself,
// but neither it nor the inputs may go back in time. An update response is
// due three clocks after the update is taken, so a caller that skips clocks
// must stop at every update and answer it in time.
//
// Inputs:
//   dump()             event_i[e].dump in this clock, with the contents of the
//                      holding register (the 26-bit accumulator fields,
//                      sign extended or not)
//   reseed()           a svr_reseed_t whose handshake completes in this clock
//   write_register()   a write that svr_loop or svr_lock takes in this clock,
//                      full 20-bit address and byte strobes
//   update_response()  svr_upd_rsp_t from svr_corr, carrying the first sample
//                      run with the new words as the engine model reports it
//   set_secondary_code() or set_secondary_source() give the secondary code
//                      lengths and chips of svr_code (chip 1 means -1)
//
// Outputs, each stamped with its clock:
//   next_service()     every issued entry, at its issue clock i
//   next_update()      every NCO update, at i + 50 (first clock of upd_valid_o)
//   next_lock()        every svr_lock_out_t at i + 19, with the lock_o entry
//   next_slew()        every bump-jump slew at i + 19, as it enters the FIFO
//   next_sync()        every epoch sync at i + 19, as it enters the FIFO
//   next_record()      every dump record, words 0 to 31, readable at i + 66
//   next_error()       input rules and unit assertions that were broken
//   lock_status()      lock_status_o of a channel after the last tick
//   reseed_ready()     reseed_ready_o in the clock after the last tick
//   secondary_held()   sec_held_o of a code slot over a range of clocks, known for
//                      clocks up to ten before the last tick
//
// Results marked uncertain depend on a lock settings write taken while the
// entry was in the lock pipeline, where each field may be old or new. Word 1
// [15:0] of a record belongs to the record writer and is left at zero, and
// word 0 [28] and word 3 [31:16] come from svr_ctx. A record dropped for want
// of a buffer slot is not predicted here.
class svr_loop_model {
 public:
  explicit svr_loop_model(int channels);

  // INPUTS
  void dump(uint64_t clock, const svr_loop_dump& dump);
  void reseed(uint64_t clock, const svr_loop_reseed& reseed);
  void write_register(uint64_t clock, uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  void update_response(uint64_t clock, int channel, bool written, uint64_t sample);
  void tick(uint64_t clock);

  // SECONDARY CODES
  void set_secondary_code(int slot, int component, int length, const uint8_t* chips);
  void set_secondary_source(std::function<int(int slot, int component)> length,
                            std::function<int(int slot, int component, int index)> chip);

  // OUTPUTS
  bool next_service(svr_loop_service& out);
  bool next_update(svr_loop_update& out);
  bool next_lock(svr_lock_result& out);
  bool next_slew(svr_lock_slew& out);
  bool next_sync(svr_lock_sync& out);
  bool next_record(svr_loop_record& out);
  bool next_error(std::string& out);
  int error_count() const { return error_total; }
  uint32_t lock_status(int channel) const;
  int secondary_held(int slot, uint64_t first, uint64_t last) const;  // 1 held throughout, 0 free, -1 mixed
  bool reseed_ready() const;
  uint64_t now() const { return clock_now; }

  // ARITHMETIC, exposed for the self-test
  static int svr_atan2q(int64_t x, int64_t y, bool four);
  static int svr_norm_shift(const int64_t* values, int count);
  static int svr_dll_error(int64_t num, int64_t den);
  static uint16_t svr_cn0(int64_t fp, int64_t fn, uint32_t offset);
  static int svr_lg(int64_t x);

 private:
  struct loop_set {
    uint32_t reg[9] = {};  // LOOP_CTRL, PLL_K1..K3, FLL_K1..K2, DLL_K1..K2, AID_K
  };
  struct lock_set {
    uint32_t reg[8] = {};  // CTRL, BUMP, PHASE, CODE, MISC, CN0, BIT, SEC
  };
  template <typename T>
  struct history {
    std::vector<std::pair<uint64_t, T>> changes;  // value visible from clock
    std::vector<uint64_t> writes;                  // clocks the set was written
    const T& at(uint64_t clock) const;
    bool written_in(uint64_t first, uint64_t last) const;
    void prune(uint64_t before);
  };

  struct entry {
    bool reseed = false;
    uint64_t arrival = 0;
    uint64_t serial = 0;       // reseeds, in arrival order from 1
    uint64_t waits_for = 0;    // dumps, newest reseed of the channel waiting at entry
    svr_loop_dump dump;
    svr_loop_reseed seed;
  };

  struct loop_channel {
    uint8_t gen_now = 0;
    uint8_t gen = 0;
    bool hardware = false;
    bool stop = false;
    int coef_set = 0;
    int lock_set = 0;
    bool unseeded = true;
    bool prompt_held = false;
    bool block_open = false;
    uint32_t count = 0;
    uint64_t last_reseed_issue = 0;
    bool any_reseed_issue = false;
    uint64_t busy_until = 0;  // last in-flight clock of a dump
    bool busy = false;
    bool dump_waiting = false;

    uint64_t rate = 0;  // R, F, C, mod 2^60
    uint64_t freq = 0;
    uint64_t code = 0;
    uint32_t base = 0;
    int64_t prompt_i = 0;
    int64_t prompt_q = 0;
    int64_t block_sum[6] = {};
    int block_n = 0;
  };

  struct lock_channel {
    bool reseeded = false;
    bool active = false;
    uint8_t gen = 0;
    int set = 0;
    int mode = 0;  // sync mode, secondary slot and component as of the reseed
    int sec_slot = 0;
    int sec_comp = 0;
    int sec_length = 0;
    int ve = 0, vl = 0, hold = 0, jumps = 0;
    int64_t fd = 0, fw = 0, fp = 0, fn = 0;
    int count = 0;
    bool pl = false, cl = false;
    int next = 0;
    bool synced = false;
    bool synced_secondary = false;
    int bins[20] = {};
    int total = 0;
    bool last_sign = false;
    bool has_last = false;
    uint64_t hist[2] = {};
    int hist_count = 0;
    bool pol = false;
    bool pending = false;
    bool pending_pass = false;
    bool pending_pol = false;
    int pending_offset = 0;
    int block_pos = 0;
    bool run = false;
    int held_slot = -1;  // secondary slot shown on sec_held_o
    uint32_t status = 0;
    uint64_t last_entry = 0;
  };

  struct flight {
    uint64_t issue = 0;
    uint64_t arrival = 0;
    bool reseed = false;
    bool live = false;
    svr_loop_dump dump;
    svr_loop_reseed seed;
    loop_channel state;  // control and filter state sampled at issue
    svr_lock_result lock;
    bool update_sent = false;
    svr_loop_record record;
  };

  struct response {
    uint64_t clock = 0;
    bool written = false;
    uint64_t sample = 0;
    bool valid = false;
  };

  void advance(uint64_t clock);
  uint64_t next_activity(uint64_t after) const;
  void try_issue(uint64_t clock);
  bool dump_waits_for_reseed(const entry& dump) const;
  void issue(uint64_t clock, entry e);
  void end_of_clock(uint64_t clock);
  svr_lock_result run_lock(const svr_lock_entry& in, uint64_t accept);
  void write_back(flight& f);
  void finish_record(flight& f, uint64_t clock);
  int secondary_length(int slot, int component) const;
  int secondary_chip(int slot, int component, int index) const;
  void error(uint64_t clock, const std::string& text);

  int channel_count;
  uint64_t clock_now = 0;   // last clock ticked
  uint64_t clock_next = 0;  // first clock not yet ticked
  int error_total = 0;

  std::map<uint64_t, std::vector<svr_loop_dump>> dump_inputs;
  std::map<uint64_t, std::vector<svr_loop_reseed>> reseed_inputs;
  struct register_write {
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobe = 0;
  };
  struct response_input {
    int channel = 0;
    bool written = false;
    uint64_t sample = 0;
  };
  std::map<uint64_t, std::vector<register_write>> write_inputs;
  std::map<uint64_t, std::vector<response_input>> response_inputs;

  std::deque<entry> dump_queue;
  std::deque<entry> reseed_queue;
  uint64_t reseed_serial = 0;
  int reseeds_waiting = 0;
  int reseeds_at_start = 0;
  uint64_t last_issue = 0;
  bool any_issue = false;

  struct held_change {
    uint64_t clock = 0;
    int slot = 0;
    int delta = 0;
  };
  std::vector<held_change> held_changes;

  std::vector<loop_channel> loop;
  std::vector<lock_channel> lock;
  std::vector<response> responses;
  history<loop_set> loop_sets[4];
  history<lock_set> lock_sets[4];

  std::multimap<uint64_t, std::pair<int, size_t>> actions;  // clock, kind, flight id
  std::map<size_t, flight> flights;
  size_t flight_id = 0;

  struct secondary {
    int length = 0;
    uint8_t chips[128] = {};
  };
  secondary sec_table[64][2];
  std::function<int(int, int)> sec_length_source;
  std::function<int(int, int, int)> sec_chip_source;

  std::deque<svr_loop_service> services;
  std::deque<svr_loop_update> updates;
  std::deque<svr_lock_result> lock_results;
  std::deque<svr_lock_slew> slews;
  std::deque<svr_lock_sync> syncs;
  std::deque<svr_loop_record> records;
  std::deque<std::string> errors;
};

#endif
