// Estimate intake, Gram hand-off, H buffer, drops and ranking of mtr_gram against the reference model.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vmtr_gram.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kLayW = (kLay == 16) ? 5 : 3;
constexpr int kIdxW = (kLay == 16) ? 4 : 2;
constexpr int kCmemAw = (kLay == 16) ? 13 : 8;
constexpr int kNtri = kLay * (kLay + 1) / 2;
constexpr uint64_t kWatchdog = 20000;
// Hand-off valid at most this many cycles after the last row of a group is taken.
constexpr uint64_t kHandoffLatency = 8 + (kLay + 1) / 2;

// FIELD ACCESS ON SCALAR AND WIDE SIGNALS
template <typename T>
void set_field(T& sig, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
    sig = static_cast<T>((static_cast<uint64_t>(sig) & ~(mask << lsb)) | ((value & mask) << lsb));
  } else {
    for (int b = 0; b < width; ++b) {
      const int pos = lsb + b;
      if ((value >> b) & 1) {
        sig[pos / 32] |= (1u << (pos % 32));
      } else {
        sig[pos / 32] &= ~(1u << (pos % 32));
      }
    }
  }
}

template <typename T>
uint64_t get_field(const T& sig, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(sig) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      const int pos = lsb + b;
      value |= static_cast<uint64_t>((sig[pos / 32] >> (pos % 32)) & 1) << b;
    }
    return value;
  }
}

int64_t sext(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// JOBS AND BEATS
struct Job {
  bool act = false;
  int slot = 0;
  int ngroups = 0;
  int layers = kLay;
  unsigned mask = 0xF;
  int kind = 0;
  int bank = 0;
  int base = 0;
  int jid = 0;
  uint32_t rho = 0;
  uint32_t floor = 0;
  uint32_t zf_sigma2 = 0;
  uint32_t zf_power = 0;
  uint32_t auto_thr = 0;
  int admm_budget = 0;  // kept by the scheduler since the push

  // ZF groups are regularized with alpha in place of rho.
  uint32_t group_rho() const {
    return kind == mtr::KIND_ZF ? mtr::zf_alpha_fixed(layers, zf_sigma2, zf_power) : rho;
  }
};

// Committed tenant settings on the csr_cfg ports. A job keeps the values it saw at its start, except
// the ADMM budget, which it takes from sch_gr_est_budget whatever CFG_ADMM_BUDGET holds.
struct Settings {
  uint32_t rho = 0;
  uint32_t floor = 0;
  uint32_t zf_sigma2 = 0;
  uint32_t zf_power = 0;
  uint32_t auto_thr = 0;
  int admm_budget = 0;
};

// The committed budget is driven only if the design still has a csr_cfg_admm_budget port.
template <typename D, typename = void>
struct HasCfgBudget : std::false_type {};
template <typename D>
struct HasCfgBudget<D, std::void_t<decltype(std::declval<D&>().csr_cfg_admm_budget)>> : std::true_type {};

template <typename D>
void drive_cfg_budget(D& d, int t, int value) {
  if constexpr (HasCfgBudget<D>::value) set_field(d.csr_cfg_admm_budget, 8 * t, 8, value);
}

struct Beat {
  int tenant = 0;
  int slot = 0;
  int group = 0;
  bool last = false;
  mtr::CVec row;
};

struct Group {
  int tenant = 0;
  int group = 0;
  mtr::CMat h;  // ANT x LAY as sent
};

// Acceptance rules of the interface specification, one accepted beat at a time.
struct IntakeModel {
  bool open = false;
  int open_ten = 0;
  int rows = 0;
  int group = 0;
  int slot = 0;
  int jid = 0;
  mtr::CMat h;
  bool skip[kTen] = {false, false, false, false};
  int next_group[kTen] = {0, 0, 0, 0};
  int drops[kTen] = {0, 0, 0, 0};
  std::deque<Group> done;
  std::vector<Group> completed;

  void cancel(int t) {
    if (open && open_ten == t) open = false;
    skip[t] = false;
  }

  void beat(const Beat& b, const Job* jobs, const bool* in_rst) {
    const int t = b.tenant;
    if (in_rst[t]) return;
    const Job& j = jobs[t];
    if (open && open_ten == t) {
      const bool cont = b.group == group && b.slot == slot && j.act && j.jid == jid;
      const bool at_last = rows == kAnt - 1;
      if (cont && !at_last && !b.last) {
        add(b);
      } else if (cont && at_last && b.last) {
        add(b);
        done.push_back(Group{t, group, h});
        completed.push_back(Group{t, group, h});
        next_group[t] = group + 1;
        open = false;
      } else {
        open = false;
        ++drops[t];
        skip[t] = !b.last;
      }
      return;
    }
    if (open) {
      open = false;
      ++drops[open_ten];
      skip[open_ten] = true;
    }
    if (skip[t]) {
      if (b.last) skip[t] = false;
      return;
    }
    const bool match = j.act && b.slot == j.slot && b.group == next_group[t] && b.group < j.ngroups;
    if (match && !b.last) {
      open = true;
      open_ten = t;
      rows = 0;
      group = b.group;
      slot = b.slot;
      jid = j.jid;
      h.assign(static_cast<size_t>(kAnt) * kLay, mtr::CInt{});
      add(b);
    } else {
      ++drops[t];
      skip[t] = !b.last;
    }
  }

  void add(const Beat& b) {
    for (int l = 0; l < kLay; ++l) h[rows * kLay + l] = b.row[l];
    ++rows;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmtr_gram> dut;
  mtr::Rng rng{1};
  uint64_t cycle = 0;
  std::deque<uint64_t> completion_cycles;
  bool handoff_valid_prev = false;
  int errors = 0;
  Job jobs[kTen];
  bool in_rst[kTen] = {false, false, false, false};
  IntakeModel model;
  std::deque<Beat> beats;
  int valid_pct = 90;
  int ldl_ready_pct = 50;
  uint32_t ten_rst_pulse = 0;
  Settings committed[kTen];
  bool churn = false;  // commit new settings every few cycles

  // hand-offs taken, waiting for the H buffer check
  struct Taken {
    Group g;
    int hslot;
  };
  std::deque<Taken> reads;
  int read_row = -1;
  int read_pending_row = -1;
  int checked_groups = 0;
  int drops_seen[kTen] = {0, 0, 0, 0};
  std::vector<uint64_t> norms[kTen];
  std::deque<std::pair<int, std::vector<int>>> ranks_expected;
  int ranks_seen = 0;

  void fail(const std::string& what) {
    if (errors < 30) std::printf("FAIL cycle %" PRIu64 " %s\n", cycle, what.c_str());
    ++errors;
  }

  void drive_jobs() {
    Vmtr_gram& d = *dut;
    for (int t = 0; t < kTen; ++t) {
      const Job& j = jobs[t];
      set_field(d.sch_gr_est_act, t, 1, j.act);
      set_field(d.sch_gr_est_slot, 8 * t, 8, j.slot);
      set_field(d.sch_gr_est_ngroups, 8 * t, 8, j.ngroups);
      set_field(d.sch_gr_est_layers, kLayW * t, kLayW, j.layers);
      set_field(d.sch_gr_est_mask, 4 * t, 4, j.mask);
      set_field(d.sch_gr_est_kind, 2 * t, 2, j.kind);
      set_field(d.sch_gr_est_bank, t, 1, j.bank);
      set_field(d.sch_gr_est_base, kCmemAw * t, kCmemAw, j.base);
      set_field(d.sch_gr_est_jid, 4 * t, 4, j.jid);
      set_field(d.sch_gr_est_budget, 8 * t, 8, j.admm_budget);
      const Settings& c = committed[t];
      set_field(d.csr_cfg_rho, 32 * t, 32, c.rho);
      set_field(d.csr_cfg_floor, 32 * t, 32, c.floor);
      set_field(d.csr_cfg_zf_sigma2, 32 * t, 32, c.zf_sigma2);
      set_field(d.csr_cfg_zf_power, 32 * t, 32, c.zf_power);
      set_field(d.csr_cfg_auto_thr, 32 * t, 32, c.auto_thr);
      drive_cfg_budget(d, t, c.admm_budget);
      set_field(d.csr_ten_in_rst, t, 1, in_rst[t]);
    }
    d.csr_ten_rst = ten_rst_pulse;
  }

  // A presented beat stays valid until it is taken.
  bool presenting = false;

  void drive_beat(bool valid) {
    Vmtr_gram& d = *dut;
    presenting = !beats.empty() && (presenting || valid);
    d.est_s_tvalid = presenting;
    if (!d.est_s_tvalid) return;
    const Beat& b = beats.front();
    for (int l = 0; l < kLay; ++l) {
      set_field(d.est_s_tdata, 32 * l, 16, static_cast<uint64_t>(b.row[l].re));
      set_field(d.est_s_tdata, 32 * l + 16, 16, static_cast<uint64_t>(b.row[l].im));
    }
    d.est_s_tlast = b.last;
    d.est_s_tid = b.tenant;
    d.est_s_tuser = (b.slot << 8) | b.group;
  }

  void check_handoff() {
    Vmtr_gram& d = *dut;
    if (model.done.empty()) {
      fail("hand-off with no completed group in the model");
      return;
    }
    Group g = model.done.front();
    model.done.pop_front();
    const Job& j = jobs[g.tenant];
    const mtr::Sizes sz{kAnt, kLay, kTen};
    const mtr::GramOut ref = mtr::gram(sz, g.h, j.mask, j.layers, j.group_rho(), j.floor);
    const std::string tag = "tenant " + std::to_string(g.tenant) + " group " + std::to_string(g.group);
    int index = 0;
    int bad = 0;
    for (int i = 0; i < kLay; ++i) {
      for (int k = i; k < kLay; ++k) {
        const int64_t re = sext(get_field(d.gr_ldl_gram, 48 * index, 24), 24);
        const int64_t im = sext(get_field(d.gr_ldl_gram, 48 * index + 24, 24), 24);
        if (re != ref.g[i * kLay + k].re || im != ref.g[i * kLay + k].im) ++bad;
        ++index;
      }
    }
    if (bad) fail(tag + " normalized Gram differs in " + std::to_string(bad) + " entries");
    if (static_cast<int>(d.gr_ldl_exp) != ref.exp) fail(tag + " exponent");
    if (static_cast<int64_t>(d.gr_ldl_rho) != ref.nrho) fail(tag + " rho");
    if (static_cast<int64_t>(d.gr_ldl_floor) != ref.nfloor) fail(tag + " floor");
    if (static_cast<int>(d.gr_ldl_tenant) != g.tenant || static_cast<int>(d.gr_ldl_group) != g.group ||
        static_cast<int>(d.gr_ldl_jid) != j.jid || d.gr_ldl_lastg != (g.group == j.ngroups - 1) ||
        static_cast<int>(d.gr_ldl_kind) != j.kind || static_cast<int>(d.gr_ldl_layers) != j.layers ||
        d.gr_ldl_mask != j.mask || d.gr_ldl_bank != j.bank || static_cast<int>(d.gr_ldl_base) != j.base ||
        static_cast<int>(d.gr_ldl_ngroups) != j.ngroups || d.gr_ldl_drop)
      fail(tag + " group tag");
    if (static_cast<uint32_t>(d.gr_ldl_zf_power) != j.zf_power || static_cast<uint32_t>(d.gr_ldl_auto_thr) != j.auto_thr ||
        static_cast<int>(d.gr_ldl_admm_budget) != j.admm_budget)
      fail(tag + " job settings in the tag");
    reads.push_back(Taken{g, static_cast<int>(d.gr_ldl_hslot)});
  }

  // Filter stand-in: reads every row of a taken group from the H buffer, then frees the slot.
  void filt_side_drive() {
    Vmtr_gram& d = *dut;
    d.flt_gr_hb_re = 0;
    d.flt_gr_hb_free = 0;
    d.ldl_gr_hb_free = 0;
    if (reads.empty()) return;
    if (read_row < 0) read_row = 0;
    if (read_row < kAnt) {
      d.flt_gr_hb_re = 1;
      d.flt_gr_hb_raddr = reads.front().hslot * kAnt + read_row;
    } else if (read_pending_row < 0) {
      d.flt_gr_hb_free = 1;
      d.flt_gr_hb_free_slot = reads.front().hslot;
    }
  }

  void filt_side_sample() {
    Vmtr_gram& d = *dut;
    if (read_pending_row >= 0) {
      const Taken& t = reads.front();
      const Job& j = jobs[t.g.tenant];
      const mtr::CMat hm = mtr::mask_h(mtr::Sizes{kAnt, kLay, kTen}, t.g.h, j.mask, j.layers);
      for (int l = 0; l < kLay; ++l) {
        const int64_t re = sext(get_field(d.gr_flt_hb_rdata, 32 * l, 16), 16);
        const int64_t im = sext(get_field(d.gr_flt_hb_rdata, 32 * l + 16, 16), 16);
        if (re != hm[read_pending_row * kLay + l].re || im != hm[read_pending_row * kLay + l].im) {
          fail("H buffer row " + std::to_string(read_pending_row) + " layer " + std::to_string(l) + " group " +
               std::to_string(t.g.group));
          break;
        }
      }
      read_pending_row = -1;
    }
  }

  // Norms and the expected ranking follow each group completed in the model.
  size_t completed_seen = 0;
  std::deque<Group> completed_log;

  void note_completions() {
    while (completed_seen < model.completed.size()) {
      const Group& g = model.completed[completed_seen++];
      completion_cycles.push_back(cycle);
      const Job& j = jobs[g.tenant];
      const mtr::Sizes sz{kAnt, kLay, kTen};
      const mtr::GramOut ref = mtr::gram(sz, g.h, j.mask, j.layers, j.group_rho(), j.floor);
      std::vector<uint64_t>& n = norms[g.tenant];
      if (n.empty()) n.assign(kLay, 0);
      for (int l = 0; l < kLay; ++l) n[l] += ref.norm[l];
      if (g.group == j.ngroups - 1) ranks_expected.push_back({g.tenant, mtr::rank_users(sz, n)});
    }
  }

  void step() {
    Vmtr_gram& d = *dut;
    d.clk = 0;
    if (churn && cycle % 5 == 0) {
      for (int t = 0; t < kTen; ++t) committed[t] = random_settings();
    }
    drive_jobs();
    drive_beat(static_cast<int>(rng.below(100)) < valid_pct);
    d.ldl_gr_ready = static_cast<int>(rng.below(100)) < ldl_ready_pct;
    filt_side_drive();
    d.eval();

    // SAMPLE BEFORE THE EDGE
    for (int t = 0; t < kTen; ++t) {
      if ((ten_rst_pulse >> t) & 1) model.cancel(t);
    }
    if (d.est_s_tvalid && d.est_s_tready) {
      model.beat(beats.front(), jobs, in_rst);
      note_completions();
      beats.pop_front();
      presenting = false;
    }
    if (d.gr_ldl_valid && !handoff_valid_prev) {
      if (completion_cycles.empty()) {
        fail("hand-off valid with no completed group");
      } else {
        const uint64_t latency = cycle - completion_cycles.front();
        completion_cycles.pop_front();
        if (latency > kHandoffLatency)
          fail("hand-off " + std::to_string(latency) + " cycles after the last row, limit " +
               std::to_string(kHandoffLatency));
      }
    }
    handoff_valid_prev = d.gr_ldl_valid;
    if (d.gr_ldl_valid && d.ldl_gr_ready) check_handoff();
    if (d.flt_gr_hb_re) {
      read_pending_row = read_row;
      ++read_row;
    }
    if (d.flt_gr_hb_free) {
      reads.pop_front();
      read_row = -1;
      ++checked_groups;
    }
    for (int t = 0; t < kTen; ++t) {
      if ((d.gr_csr_cnt_est_drop >> t) & 1) ++drops_seen[t];
      if ((d.gr_csr_rank_valid >> t) & 1) {
        ++ranks_seen;
        auto it = ranks_expected.begin();
        while (it != ranks_expected.end() && it->first != t) ++it;
        if (it == ranks_expected.end()) {
          fail("unexpected ranking for tenant " + std::to_string(t));
        } else {
          const std::vector<int> want = it->second;
          for (int l = 0; l < kLay; ++l) {
            const int got = static_cast<int>(get_field(d.gr_csr_rank, (t * kLay + l) * kIdxW, kIdxW));
            if (got != want[l]) {
              fail("ranking tenant " + std::to_string(t) + " place " + std::to_string(l) + " got " +
                   std::to_string(got) + " want " + std::to_string(want[l]));
              break;
            }
          }
          ranks_expected.erase(it);
        }
      }
    }
    ten_rst_pulse = 0;

    d.clk = 1;
    d.eval();
    filt_side_sample();
    ++cycle;
  }

  // Runs until every beat is sent and the pipeline is empty.
  void drain(const std::string& phase) {
    uint64_t start = cycle;
    while ((!beats.empty() || !model.done.empty() || !reads.empty() || dut->gr_ldl_valid) && errors < 30) {
      step();
      if (cycle - start > kWatchdog) {
        fail(phase + ": watchdog");
        break;
      }
    }
    for (int i = 0; i < 20; ++i) step();
    for (int t = 0; t < kTen; ++t) {
      if (drops_seen[t] != model.drops[t])
        fail(phase + ": drops tenant " + std::to_string(t) + " got " + std::to_string(drops_seen[t]) + " want " +
             std::to_string(model.drops[t]));
    }
    if (!ranks_expected.empty()) fail(phase + ": ranking missing");
    std::printf("%s: %d groups checked, drops %d %d %d %d, rankings %d, cycle %" PRIu64 "\n", phase.c_str(),
                checked_groups, drops_seen[0], drops_seen[1], drops_seen[2], drops_seen[3], ranks_seen, cycle);
  }

  mtr::CMat make_h(double scale) { return mtr::quantize16(mtr::rayleigh(rng, kAnt, kLay), scale); }

  void send_group(int t, int group, const mtr::CMat& h, int rows = kAnt, int last_at = kAnt - 1, int slot = -1) {
    for (int a = 0; a < rows; ++a) {
      Beat b;
      b.tenant = t;
      b.slot = (slot < 0) ? jobs[t].slot : slot;
      b.group = group;
      b.last = (a == last_at);
      b.row.assign(h.begin() + a * kLay, h.begin() + (a + 1) * kLay);
      beats.push_back(b);
    }
  }

  Settings random_settings() {
    Settings c;
    c.rho = static_cast<uint32_t>(rng.next() >> (32 + rng.below(24)));
    c.floor = static_cast<uint32_t>(rng.next() >> (36 + rng.below(28)));
    c.zf_power = static_cast<uint32_t>(rng.next() >> (32 + rng.below(16)));
    c.zf_sigma2 = static_cast<uint32_t>(rng.next() >> (32 + rng.below(32)));
    c.auto_thr = static_cast<uint32_t>(rng.next() >> 32);
    c.admm_budget = rng.below(256);
    return c;
  }

  // The job samples the committed settings in the cycle its act rises, the next step.
  void start_job(int t, int ngroups, int layers, unsigned mask) {
    Job& j = jobs[t];
    j.act = true;
    j.slot = rng.below(256);
    j.ngroups = ngroups;
    j.layers = layers;
    j.mask = mask;
    j.kind = rng.below(4);
    j.bank = rng.below(2);
    j.base = rng.below(1 << kCmemAw);
    j.jid = (j.jid + 1) & 15;
    const Settings c = random_settings();
    committed[t] = c;
    j.rho = c.rho;
    j.floor = c.floor;
    j.zf_power = c.zf_power;
    j.zf_sigma2 = c.zf_sigma2;
    j.auto_thr = c.auto_thr;
    j.admm_budget = rng.below(256);
    norms[t].assign(kLay, 0);
    model.next_group[t] = 0;
  }
};

// ADMM BUDGET FROM THE JOB
// The budget is a field of the job, and CFG_ADMM_BUDGET holds another value from the start of the job
// on, so a group tagged with the committed value fails. Row 0 of group 0 comes in the start cycle.
void budget_from_job(Bench& b) {
  const int groups = 2;
  const int before = b.checked_groups;
  for (int t = 0; t < kTen; ++t) {
    b.start_job(t, groups, 1 + b.rng.below(kLay), 0xF);
    b.jobs[t].kind = mtr::KIND_AUTO;
    b.jobs[t].admm_budget = 1 + t;
    b.committed[t].admm_budget = 200 + t;
  }
  for (int g = 0; g < groups; ++g)
    for (int t = 0; t < kTen; ++t) b.send_group(t, g, b.make_h(1000.0 + b.rng.below(20000)));
  b.valid_pct = 100;
  b.ldl_ready_pct = 50;
  b.drain("budget from the job");
  if (b.checked_groups - before != kTen * groups)
    b.fail("budget from the job: " + std::to_string(b.checked_groups - before) + " groups checked, want " +
           std::to_string(kTen * groups));
}

}  // namespace

int main(int argc, char** argv) {
  Bench b;
  b.context = std::make_unique<VerilatedContext>();
  b.context->commandArgs(argc, argv);
  const char* seed_arg = b.context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::printf("mtr_gram ant %d lay %d seed %u\n", kAnt, kLay, seed);
  b.rng = mtr::Rng(seed);
  b.dut = std::make_unique<Vmtr_gram>(b.context.get());
  Vmtr_gram& d = *b.dut;

  // RESET, with a beat presented. mtr_top holds est_s_tready low in reset, so the unit's own
  // TREADY is not checked here.
  d.rst_n = 0;
  b.jobs[0].act = false;
  for (int i = 0; i < 4; ++i) {
    d.clk = 0;
    b.drive_jobs();
    d.est_s_tvalid = 1;
    d.ldl_gr_ready = 0;
    d.flt_gr_hb_re = 0;
    d.flt_gr_hb_free = 0;
    d.ldl_gr_hb_free = 0;
    d.eval();
    d.clk = 1;
    d.eval();
  }
  d.clk = 0;
  d.eval();
  d.rst_n = 1;
  d.eval();

  // ONE TENANT, FULL JOB
  b.start_job(0, 5, kLay, 0xF);
  for (int g = 0; g < 5; ++g) b.send_group(0, g, b.make_h(3000.0));
  b.drain("one job");

  // FOUR TENANTS INTERLEAVED BY GROUP, MASKS AND LAYER COUNTS
  for (int t = 0; t < kTen; ++t) b.start_job(t, 3, 1 + b.rng.below(kLay), 1 + b.rng.below(15));
  for (int g = 0; g < 3; ++g)
    for (int t = 0; t < kTen; ++t) b.send_group(t, g, b.make_h(500.0 + b.rng.below(20000)));
  b.ldl_ready_pct = 10;
  b.drain("four tenants");
  b.ldl_ready_pct = 50;

  // ERRORS
  b.start_job(1, 4, kLay, 0xF);
  b.jobs[2].act = false;
  b.send_group(2, 0, b.make_h(1000.0));                      // no active job
  b.send_group(1, 1, b.make_h(1000.0));                      // wrong group
  b.send_group(1, 0, b.make_h(1000.0), kAnt / 2, kAnt / 2 - 1);  // early TLAST
  b.send_group(1, 0, b.make_h(1000.0), kAnt + 3, kAnt + 2);  // late TLAST
  b.send_group(1, 0, b.make_h(1000.0), 1, 0);                // TLAST on row 0
  b.send_group(1, 0, b.make_h(1000.0), 1, -1, 77);           // wrong slot, no TLAST
  b.send_group(1, 0, b.make_h(1000.0), 2, 1);
  b.send_group(1, 0, b.make_h(2000.0));                      // the expected group, good
  {
    // tenant 3 interleaves in the middle of tenant 1's group 1
    b.start_job(3, 2, kLay, 0xF);
    mtr::CMat h1 = b.make_h(2000.0);
    b.send_group(1, 1, h1, kAnt / 2, -1);
    b.send_group(3, 0, b.make_h(2000.0));
    b.send_group(1, 1, h1);  // the broken group is discarded up to its TLAST, so this is resent whole
    b.send_group(1, 1, h1);
  }
  b.drain("errors");

  // SOFT RESET
  b.start_job(0, 2, kLay, 0xF);
  b.send_group(0, 0, b.make_h(1500.0), kAnt / 2, -1);
  for (int i = 0; i < 2000 && !b.beats.empty(); ++i) b.step();
  if (!b.beats.empty()) b.fail("soft reset: half group not taken");
  b.ten_rst_pulse = 1;
  b.in_rst[0] = true;
  b.send_group(0, 0, b.make_h(1500.0));  // ignored while in reset
  b.drain("soft reset");
  b.in_rst[0] = false;
  b.start_job(0, 2, kLay, 0xF);
  b.send_group(0, 0, b.make_h(1500.0));
  b.send_group(0, 1, b.make_h(1500.0));
  b.drain("after soft reset");

  // RANDOM TRAFFIC, THROTTLED BY THE HAND-OFF
  for (int round = 0; round < 3; ++round) {
    for (int t = 0; t < kTen; ++t) b.start_job(t, 2 + b.rng.below(3), 1 + b.rng.below(kLay), 1 + b.rng.below(15));
    for (int g = 0; g < 4; ++g)
      for (int t = 0; t < kTen; ++t)
        if (g < b.jobs[t].ngroups) b.send_group(t, g, b.make_h(100.0 + b.rng.below(30000)));
    b.valid_pct = 100;
    b.ldl_ready_pct = 5 + b.rng.below(90);
    b.drain("random round " + std::to_string(round));
  }

  // SETTINGS COMMITTED DURING THE BUILD
  // New settings appear every five cycles from the cycle after the job starts, also when row 0 comes
  // in the start cycle. Every group must carry the settings of its job's start.
  for (int round = 0; round < 3; ++round) {
    for (int t = 0; t < kTen; ++t) {
      b.start_job(t, 3, 1 + b.rng.below(kLay), 0xF);
      b.jobs[t].kind = (round == 0) ? mtr::KIND_ZF : b.rng.below(4);
    }
    for (int g = 0; g < 3; ++g)
      for (int t = 0; t < kTen; ++t) b.send_group(t, g, b.make_h(200.0 + b.rng.below(20000)));
    b.valid_pct = 100;
    b.ldl_ready_pct = 30;
    b.step();
    b.churn = true;
    b.drain("settings churn " + std::to_string(round));
    b.churn = false;
  }

  budget_from_job(b);

  if (b.errors == 0) {
    std::printf("PASS mtr_gram %" PRIu64 " cycles\n", b.cycle);
    return 0;
  }
  std::printf("FAIL mtr_gram %d errors\n", b.errors);
  return 1;
}
