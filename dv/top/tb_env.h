#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"
#include "Vmtr_top.h"

namespace tb {

// SIZES OF THE BUILD
// The make target passes the Verilog parameters as PARAM_ANT, PARAM_LAY and
// PARAM_TEN, so one harness serves the full and the layout build.
#ifndef PARAM_ANT
#define PARAM_ANT 64
#endif
#ifndef PARAM_LAY
#define PARAM_LAY 16
#endif
#ifndef PARAM_TEN
#define PARAM_TEN 4
#endif
constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = PARAM_TEN;
constexpr int kLanes = 4;
constexpr int kLaneAnt = kAnt / kLanes;
constexpr int kLaneWords = kLaneAnt;  // one antenna per 32-bit word
constexpr int kBeatWords = kLay;      // est_s, lay_s and llr_m beats in 32-bit words
constexpr int kFullSize = kAnt == 64 && kLay == 16;
constexpr int kSymsPerSlot = 14;
// Layer count of a test written for the full build, capped at the build's LAY
inline int capped_layers(int layers) { return layers < kLay ? layers : kLay; }

// HOST PAGE
constexpr uint32_t kHostId = 0x000;
constexpr uint32_t kHostParams = 0x004;
constexpr uint32_t kHostTenEn = 0x008;
constexpr uint32_t kHostTenRst = 0x00C;
constexpr uint32_t kHostSymCycles = 0x010;
constexpr uint32_t kHostIrqStatus = 0x014;
constexpr uint32_t kHostIrqEnable = 0x018;
constexpr uint32_t kHostLockstepCount = 0x01C;
constexpr uint32_t kHostErrLog = 0x020;
constexpr uint32_t kHostErrCount = 0x024;
constexpr uint32_t kHostBacklog = 0x028;  // former BACKLOG_CYCLES, reads zero and ignores writes
constexpr uint32_t kHostTenStatus = 0x02C;
constexpr uint32_t kHostCmemBase = 0x040;
constexpr uint32_t kHostCmemLimit = 0x044;
constexpr uint32_t kHostAingBase = 0x048;
constexpr uint32_t kHostAingSize = 0x04C;
constexpr uint32_t kHostLingBase = 0x050;
constexpr uint32_t kHostLingSize = 0x054;
constexpr uint32_t kHostEgrBase = 0x058;
constexpr uint32_t kHostEgrSize = 0x05C;
constexpr uint32_t kHostRsv = 0x060;
constexpr uint32_t kHostFbud = 0x064;
constexpr uint32_t kHostRate = 0x068;
inline uint32_t host_tenant_reg(int tenant, uint32_t reg) { return reg + 0x40u * tenant; }

// TENANT PAGE
constexpr uint32_t kCfgNprb = 0x000;
constexpr uint32_t kCfgBundle = 0x004;
constexpr uint32_t kCfgKinds = 0x008;
constexpr uint32_t kCfgRho = 0x00C;
constexpr uint32_t kCfgFloor = 0x010;
constexpr uint32_t kCfgLlrScale = 0x014;
constexpr uint32_t kCfgUlDeadline = 0x018;
constexpr uint32_t kCfgDlLead = 0x01C;
constexpr uint32_t kCfgAdmmBudget = 0x020;
constexpr uint32_t kCfgAutoThr = 0x024;
constexpr uint32_t kCfgZfSigma2 = 0x028;
constexpr uint32_t kCfgZfPower = 0x02C;
constexpr uint32_t kCommit = 0x03C;
constexpr uint32_t kDesc0 = 0x040;
constexpr uint32_t kDesc1 = 0x044;
constexpr uint32_t kDesc2 = 0x048;
constexpr uint32_t kCqHead = 0x050;
constexpr uint32_t kCqCount = 0x054;
constexpr uint32_t kStatus = 0x058;
constexpr uint32_t kErrLog = 0x060;
constexpr uint32_t kErrCount = 0x064;
constexpr uint32_t kCntAdmit = 0x080;
constexpr uint32_t kCntDone = 0x084;
constexpr uint32_t kCntRefused = 0x088;
constexpr uint32_t kCntDrop = 0x08C;
constexpr uint32_t kCntEstDrop = 0x090;
constexpr uint32_t kCntPivot = 0x094;
constexpr uint32_t kCntCmemFault = 0x098;
constexpr uint32_t kCntAdmmIter = 0x09C;
constexpr uint32_t kCntAbort = 0x0A0;  // + 4 s
constexpr uint32_t kIrqStatus = 0x0C0;
constexpr uint32_t kIrqEnable = 0x0C4;
constexpr uint32_t kCntAutoMmse = 0x0E0;  // + 8 b
constexpr uint32_t kCntAutoAdmm = 0x0E4;  // + 8 b
constexpr uint32_t kRank0 = 0x100;
constexpr uint32_t kRank1 = 0x104;
constexpr uint32_t kDlReport = 0x110;
constexpr uint32_t kDlGain = 0x400;   // + 4 a
constexpr uint32_t kDlClip = 0x600;   // + 4 a
constexpr uint32_t kDlPower = 0x800;  // + 4 a
inline uint32_t tenant_reg(int tenant, uint32_t reg) { return 0x1000u * (tenant + 1) + reg; }

// CODES
enum JobType { kJobEst = 0, kJobUl = 1, kJobDl = 2 };
enum Status { kStOk = 0, kStMalformed, kStDeadline, kStOverflow, kStLength, kStPartition, kStReset, kStNotReady };
enum ElSrc { kElPush = 0, kElJob, kElPivot, kElCmem, kElDrop, kElLockstep, kElConfig };

struct Cplx {
  int16_t i = 0;
  int16_t q = 0;
};
inline uint32_t pack(Cplx c) { return (uint32_t(uint16_t(c.q)) << 16) | uint16_t(c.i); }

// STREAM ITEMS
struct AntVector {
  int tenant = 0;
  int slot = 0;
  int symbol = 0;
  bool sos = false;
  bool last = false;
  Cplx ant[kAnt];
  // Injection: lanes presented in this cycle (bit per lane) and a lane whose
  // sideband differs from the others. A vector with either set is a misaligned
  // beat that the block must drop.
  unsigned lane_mask = 0xF;
  int odd_lane = -1;
  int odd_field = 0;  // 0 TUSER slot, 1 TID, 2 TLAST
};

struct EstRow {
  int tenant = 0;
  int slot = 0;
  int group = 0;
  bool last = false;
  Cplx lay[kLay];
};

struct LayVector {
  int tenant = 0;
  int slot = 0;
  int symbol = 0;
  bool sos = false;
  bool last = false;
  Cplx lay[kLay];
};

struct LlrBeat {
  uint32_t data[kBeatWords];
  bool last;
  int dest;
  int user;
  uint64_t cycle;
};

struct LlrPacket {
  int tenant = 0;
  std::vector<LlrBeat> beats;
  int status = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  int access_cycles = 0;  // access-phase cycles including the one with pready
  uint64_t done_cycle = 0;
};

class Env;

// Antenna lanes in lockstep, random gaps between vectors.
class AntDriver {
 public:
  explicit AntDriver(Env& env) : env_(env) {}
  void push(const AntVector& v) { queue_.push_back(v); }
  // Timed vectors: one queue per tenant, each vector presented no earlier than
  // its cycle, tenants taken round robin when several are due.
  void push_at(const AntVector& v, uint64_t cycle) { timed_[v.tenant & (kTen - 1)].push_back({cycle, v}); }
  void drive();
  void sample();
  void after_edge();
  bool idle() const;
  size_t pending() const;
  void flush();
  void flush_tenant(int tenant);
  double gap_prob = 0.0;  // chance of an idle cycle before a vector
  uint64_t sent = 0;      // vectors accepted with all four lanes
  uint64_t misaligned_sent = 0;
  std::function<void(const AntVector&, uint64_t)> on_accept;

 private:
  struct Timed {
    uint64_t cycle;
    AntVector v;
  };
  const AntVector* front() const;
  Env& env_;
  std::deque<AntVector> queue_;
  std::deque<Timed> timed_[kTen];
  int source_ = -1;  // -1 the plain queue, else the timed queue of that tenant
  int next_tenant_ = 0;
  bool presenting_ = false;
  bool fired_ = false;
};

class EstDriver {
 public:
  explicit EstDriver(Env& env) : env_(env) {}
  void push(const EstRow& r) { queue_.push_back(r); }
  void drive();
  void sample();
  void after_edge();
  bool idle() const { return queue_.empty(); }
  size_t pending() const { return queue_.size(); }
  void flush() { queue_.clear(); presenting_ = false; }
  // Drops the queued rows but keeps a row already presented, which must complete.
  void drop_queued() { queue_.erase(presenting_ && !queue_.empty() ? queue_.begin() + 1 : queue_.begin(), queue_.end()); }
  double gap_prob = 0.0;
  uint64_t sent = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t stall_cycles = 0;  // cycles with a row presented and tready low
  bool ready_seen = false;    // est_s_tready in the last cycle

 private:
  Env& env_;
  std::deque<EstRow> queue_;
  bool presenting_ = false;
  bool fired_ = false;
};

class LayDriver {
 public:
  explicit LayDriver(Env& env) : env_(env) {}
  void push(const LayVector& v) { queue_.push_back(v); }
  // Timed vectors per tenant, as on the antenna lanes.
  void push_at(const LayVector& v, uint64_t cycle) { timed_[v.tenant & (kTen - 1)].push_back({cycle, v}); }
  void drive();
  void sample();
  void after_edge();
  bool idle() const;
  size_t pending() const;
  void flush();
  void flush_tenant(int tenant);
  double gap_prob = 0.0;
  uint64_t sent = 0;
  std::function<void(const LayVector&, uint64_t)> on_accept;

 private:
  struct Timed {
    uint64_t cycle;
    LayVector v;
  };
  const LayVector* front() const;
  Env& env_;
  std::deque<LayVector> queue_;
  std::deque<Timed> timed_[kTen];
  int source_ = -1;
  int next_tenant_ = 0;
  bool presenting_ = false;
  bool fired_ = false;
};

// APB master, one access at a time.
class ApbDriver {
 public:
  explicit ApbDriver(Env& env) : env_(env) {}
  void start(bool write, uint32_t addr, uint32_t data);
  bool busy() const { return phase_ != kIdle; }
  bool done() const { return done_; }
  ApbResult result() const { return result_; }
  void drive();
  void sample();
  void after_edge();
  void abandon() { phase_ = kIdle; done_ = false; }

 private:
  enum Phase { kIdle, kSetup, kAccess };
  Env& env_;
  Phase phase_ = kIdle;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t data_ = 0;
  bool done_ = false;
  bool complete_now_ = false;
  ApbResult result_;
};

// Downstream of llr_m: credits per tenant, random TREADY low, hold-rule
// checks and reassembly of packets per TDEST.
class LlrSink {
 public:
  explicit LlrSink(Env& env) : env_(env) {}
  void drive();
  void sample();
  void after_edge();
  void link_reset();
  double stall_prob = 0.0;        // TREADY low on this share of cycles
  int buffer_beats[kTen] = {64, 64, 64, 64};  // credits granted after reset
  int return_delay = 4;           // cycles from a beat to its credit
  bool hold_credits[kTen] = {false, false, false, false};
  int credit_period[kTen] = {1, 1, 1, 1};  // least cycles between two credits of a tenant
  std::deque<LlrPacket> packets[kTen];  // completed, not yet checked
  uint64_t beats = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t ready_cycles = 0;
  uint64_t valid_not_ready = 0;
  int credits_held(int t) const { return outstanding_[t]; }
  // Credits of tenant t handed out from the next cycle on, one per cycle, as if the consumer had
  // freed that much room.
  void grant(int t, int credits) { to_grant_[t] += credits; }

 private:
  Env& env_;
  bool ready_ = true;
  uint8_t credit_out_ = 0;
  int outstanding_[kTen] = {0, 0, 0, 0};  // credits given minus beats taken
  int to_grant_[kTen] = {0, 0, 0, 0};
  std::deque<uint64_t> returns_[kTen];  // cycles at which a credit becomes due
  uint64_t next_credit_[kTen] = {0, 0, 0, 0};
  LlrPacket open_[kTen];
  bool open_valid_[kTen] = {false, false, false, false};
  bool prev_stalled_ = false;
  LlrBeat prev_beat_{};
};

// One dl_ant_m entry as it left all four lanes.
struct DlRxBeat {
  uint32_t ant[kAnt];
  bool last = false;
  int tid = 0;
  int user = 0;
  uint64_t cycle = 0;
};

struct DlRxPacket {
  int tenant = 0;
  std::vector<DlRxBeat> beats;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// Downstream of dl_ant_m: random TREADY low per lane, the hold rule per lane,
// lane lockstep and sideband agreement, and packets per TID.
class DlSink {
 public:
  explicit DlSink(Env& env) : env_(env) {}
  void drive();
  void sample();
  void link_reset();
  double stall_prob = 0.0;  // each lane's TREADY low on this share of cycles
  bool hold = false;        // every TREADY low
  std::deque<DlRxPacket> packets[kTen];
  uint64_t entries = 0;
  uint64_t tenant_entries[kTen] = {0, 0, 0, 0};
  uint64_t lane_waits = 0;  // lane cycles with TVALID high and TREADY low
  uint64_t last_entry_cycle = 0;

 private:
  struct Lane {
    uint32_t data[kLaneWords];
    bool last;
    int tid;
    int user;
  };
  Env& env_;
  unsigned ready_ = 0xF;
  uint64_t count_[kLanes] = {0, 0, 0, 0};
  bool stalled_[kLanes] = {false, false, false, false};
  Lane prev_[kLanes];
  Lane part_[kLanes];
  DlRxPacket open_[kTen];
  bool open_valid_[kTen] = {false, false, false, false};
};

class Env {
 public:
  Env(int argc, char** argv, const std::string& test, uint64_t seed);
  ~Env();

  // CLOCK
  void step(int n = 1);
  bool wait_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what);
  uint64_t cycle() const { return cycle_; }

  // RESET
  void assert_reset(int cycles);         // rst_n low for cycles, then released
  void release_reset();                  // rst_n high from the next cycle
  bool in_reset() const { return !rst_n_ || cycle_ < run_from_; }
  uint64_t run_from() const { return run_from_; }

  // STROBES
  void set_symbol_cycles(int n) { sym_cycles_ = n; }
  int symbol_cycles() const { return sym_cycles_; }
  void strobes_on(bool on);
  int slot() const { return slot_; }      // slot of the last slot strobe
  int symbol() const { return symbol_; }  // symbol of the last symbol strobe
  uint64_t last_sym_stb() const { return last_sym_stb_; }
  uint64_t strobe_count() const { return strobe_count_; }
  int cycles_to_next_strobe() const { return int(next_sym_stb_ - cycle_); }
  void strobe_in(int n) { next_sym_stb_ = cycle_ + n; }  // move the next strobe
  void advance_to(int slot, int symbol, int spacing = 40);  // short symbols until (slot, symbol) begins
  bool wait_slot_start(int slot, uint64_t max_cycles);
  bool wait_symbol(int slot, int symbol, uint64_t max_cycles);
  std::function<void(int, int, uint64_t)> on_strobe;

  // APB
  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0);
  void write(uint32_t addr, uint32_t data);  // fails the test on pslverr
  uint32_t read(uint32_t addr);

  // RESULTS
  void fail(const std::string& msg);
  [[noreturn]] void fatal(const std::string& msg);  // fails and ends the run at once
  void note(const std::string& msg);
  bool failed() const { return failed_; }
  int fail_count() const { return fail_count_; }
  int max_failures = 20;  // the run stops past this many
  int finish();
  void progress() { last_progress_ = cycle_; }
  uint64_t watchdog_cycles = 200000;
  std::function<bool()> expecting;  // work is outstanding

  std::mt19937_64 rng;
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int randint(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  VerilatedContext* ctx;
  Vmtr_top* dut;
  AntDriver ant;
  EstDriver est;
  LayDriver lay;
  ApbDriver apb_drv;
  LlrSink sink;
  DlSink dl;
  std::string test_name;
  uint64_t seed;
  uint64_t dl_beats = 0;
  int default_tenant = 0;  // +tenant=N runs a single-tenant test on tenant N
  int plusarg(const char* name, int fallback) const;

 private:
  void drive_strobes();
  void check_reset_outputs();
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  uint64_t run_from_ = ~0ull;
  int sym_cycles_ = 11400;
  bool strobes_on_ = false;
  uint64_t next_sym_stb_ = 0;
  uint64_t last_sym_stb_ = 0;
  uint64_t strobe_count_ = 0;
  int slot_ = -1;
  int symbol_ = -1;
  bool failed_ = false;
  int fail_count_ = 0;
  uint64_t last_progress_ = 0;
  std::string first_fail_;
};

}  // namespace tb
