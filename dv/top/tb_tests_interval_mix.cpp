#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kSym = 11400;
constexpr int kAdmmPrbs = 264;  // 66 groups of 4 PRBs
constexpr int kAdmmIter = 6;
constexpr int kMmsePrbs = 273;
constexpr int kBatchVectors = 48;  // a batch of four PRBs
constexpr uint32_t kAdmmCost = 8016;  // 66 x (48 + 72) + 96
constexpr uint32_t kMmseCost = 3303;  // 68 x 48 + 39
constexpr double kFeedRate = 255.0 / 256.0;

template <typename... Args>
std::string say(const char* format, Args... args) {
  char buf[512];
  std::snprintf(buf, sizeof(buf), format, args...);
  return buf;
}

// RESULT OF ONE RUN
struct JobResult {
  bool received = false;
  LlrPacket packet;
  std::vector<mtr::Beat> model;  // the model's packet
  int64_t after = -1;            // last LLR after the strobe of the job's symbol
};

struct MixRun {
  JobResult job[2];
  int batches = 0;            // ADMM batches of tenant 0
  int64_t median_gap = 0;     // between the starts of two batches
  int64_t mean_gap = 0;
  int64_t widest_gap = 0;
  int64_t median_wait = 0;    // from a batch start to its first tile op
};

template <typename T>
T median_of(std::vector<T> v) {
  if (v.empty()) return T(0);
  std::sort(v.begin(), v.end());
  return v[v.size() / 2];
}

// Tenant 0 runs its ADMM carrier in symbol 0 of the next slot, and with busy tenant 1 its MMSE
// carrier as well. Both tenants are enabled with the same settings in either case, so that only
// the MMSE load differs.
MixRun run_mix(Env& env, bool busy) {
  const std::string what = busy ? "together" : "alone";
  MixRun out;
  Multi m(env);
  const mtr::Sizes& sz = m.b.sz;

  // Reservations from the model's job costs
  mtr::TenantCfg carrier;
  carrier.nprb = kMmsePrbs;
  carrier.bundle = mtr::BUN_4;
  mtr::Desc like;
  like.type = mtr::JOB_UL;
  like.layers = kLay;
  like.nprb = kAdmmPrbs;
  like.kind = mtr::KIND_ADMM;
  like.iter = kAdmmIter;
  const uint32_t admm_cost = mtr::job_cost(sz, like, carrier);
  like.nprb = kMmsePrbs;
  like.kind = mtr::KIND_MMSE;
  like.iter = 1;
  const uint32_t mmse_cost = mtr::job_cost(sz, like, carrier);
  if (admm_cost != kAdmmCost || mmse_cost != kMmseCost) {
    env.fail(say("the model costs the ADMM job %u and the MMSE job %u, the case is built on %u and %u", admm_cost, mmse_cost,
                 kAdmmCost, kMmseCost));
  }
  const int rsv[2] = {int(admm_cost), kSym - int(admm_cost)};

  // Highest RATE that passes the share check of each tenant
  const int quanta[2] = {mtr::turn_quantum(rsv[0]), mtr::turn_quantum(rsv[1])};
  int rate[2];
  for (int t = 0; t < 2; ++t) {
    const int factor = 2 * quanta[t] < mtr::batch_hold(sz) ? 2 : 1;
    rate[t] = std::min(255, 256 * quanta[t] / ((quanta[0] + quanta[1]) * factor));
  }

  m.bring_up(0x3, kSym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.bundle = carrier.bundle;
    c.rsv = uint16_t(rsv[t]);
    c.rate = rate[t];
    c.ul_deadline = uint16_t(kSym - 1);
  });
  env.watchdog_cycles = 4 * uint64_t(kSym);
  const int s1 = (env.slot() + 1) & 0xFF;

  // Banks
  // Tenant 0 draws from its own generator first, so its bank and vectors are the same in both runs.
  mtr::Rng rng0(env.seed * 0x9E3779B97F4A7C15ull + 1);
  mtr::Rng rng1(env.seed * 0x9E3779B97F4A7C15ull + 2);
  std::vector<EstJob> est;
  est.push_back(m.make_est(0, s1, kLay, 0xF, 0, kAdmmPrbs, rng0, mtr::KIND_ADMM));
  if (busy) est.push_back(m.make_est(1, s1, kLay, 0xF, 0, kMmsePrbs, rng1));
  for (size_t t = 0; t < est.size(); ++t) m.start_est(int(t), est[t], true);
  if (busy) {
    m.finish_est({{0, &est[0]}, {1, &est[1]}}, 400000);
  } else {
    m.finish_est({{0, &est[0]}}, 400000);
  }

  // Jobs
  std::vector<Stream> jobs;
  jobs.reserve(2);
  jobs.push_back(m.make_ul(0, est[0], s1, 0, 0, kAdmmPrbs, mtr::MOD_QAM256, rng0, kAdmmIter));
  if (busy) jobs.push_back(m.make_ul(1, est[1], s1, 0, 0, kMmsePrbs, mtr::MOD_QAM256, rng1));
  mtr::AdmitState st[2];
  for (Stream& s : jobs) {
    s.name = what + " " + s.name;
    const uint32_t cost = mtr::job_cost(sz, s.job.desc, m.b.cfg[s.tenant]);
    env.note(s.name + say(": cost %u, RSV %d, RATE %d", cost, rsv[s.tenant], rate[s.tenant]));
    if (!push_against_model(m, st[s.tenant], s, s.name)) env.fatal(s.name + ": refused");
  }

  // Vectors of each tenant at 255/256 per cycle from the strobe, below its ring size
  uint64_t strobe = 0, next = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0) strobe = cycle;
    if (slot == s1 && symbol == 1) next = cycle;
  };
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  std::vector<Feeder> feeds(jobs.size(), Feeder(m));
  for (size_t k = 0; k < jobs.size(); ++k) feeds[k].add(&jobs[k]);
  bool armed = false;
  const uint64_t end = env.cycle() + uint64_t(4) * uint64_t(kSym);
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (!armed && strobe != 0) {
      for (size_t k = 0; k < jobs.size(); ++k) {
        const int t = jobs[k].tenant;
        feeds[k].set_target(t, m.b.cfg[t].aing_size - 16, strobe);
        feeds[k].set_rate(t, kFeedRate);
      }
      armed = true;
    }
    for (Feeder& f : feeds) f.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  stop_logs();
  for (const Stream& s : jobs) {
    m.b.check_completions(s.tenant, 20000);
    check_clean(m, s.tenant);
  }

  // Last LLR of each job against the next strobe
  if (next == 0) next = strobe + uint64_t(kSym);
  for (const Stream& s : jobs) {
    JobResult& r = out.job[s.tenant];
    r.model = s.job.expected.beats;
    const LlrPacket* p = m.packet_of(s.tenant, size_t(s.order));
    if (p == nullptr || strobe == 0) {
      env.note("MEASURE " + env.test_name + " " + s.name + ": no packet");
      env.fail(s.name + ": no packet, or no strobe of its symbol");
      continue;
    }
    r.received = true;
    r.packet = *p;
    r.after = int64_t(p->last_cycle) - int64_t(strobe);
    env.note("MEASURE " + env.test_name + " " + s.name +
             say(": %d PRBs, status %d, %zu of %zu vectors accepted, last LLR %lld cycles after its strobe (next strobe "
                 "%lld after it)",
                 s.job.desc.nprb, p->status, s.accepted.size(), s.job.y.size(), (long long)r.after,
                 (long long)(next - strobe)));
    if (p->status != mtr::ST_OK) env.fail(s.name + say(": ended with status %d, not OK", p->status));
    if (p->last_cycle >= next) {
      env.fail(s.name + say(": last LLR %lld cycles after its strobe, %lld past the next strobe", (long long)r.after,
                            (long long)(p->last_cycle - next + 1)));
    }
  }

  // Spacing of tenant 0's ADMM batches
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& text : problems) env.fail(what + ": drain probe: " + text);
  std::vector<int64_t> gaps, waits;
  uint64_t previous = 0;
  for (const AdmmBatch& b : batches) {
    if (b.tenant != 0) continue;
    ++out.batches;
    if (previous) gaps.push_back(int64_t(b.start - previous));
    if (b.first_tile) waits.push_back(int64_t(b.first_tile) - int64_t(b.start));
    previous = b.start;
  }
  out.median_gap = median_of(gaps);
  out.median_wait = median_of(waits);
  for (int64_t g : gaps) {
    out.mean_gap += g;
    out.widest_gap = std::max(out.widest_gap, g);
  }
  if (!gaps.empty()) out.mean_gap /= int64_t(gaps.size());
  const uint32_t charge = mtr::batch_cost(sz, mtr::KIND_ADMM, kBatchVectors, kAdmmIter);
  env.note("MEASURE " + env.test_name +
           say(" %s: tenant 0 ran %d ADMM batches, starts %lld cycles apart at the median, %lld on average and %lld at "
               "most, against a charge of %u per batch; first tile op %lld cycles after the start at the median",
               what.c_str(), out.batches, (long long)out.median_gap, (long long)out.mean_gap, (long long)out.widest_gap,
               charge, (long long)out.median_wait));
  return out;
}

// ADMM CARRIER BESIDE AN MMSE CARRIER AT SYM_CYCLES 11,400
// Tenant 0 runs an ADMM job of 264 PRBs on 4-PRB groups at K = 6, whose cost of 8,016 is its RSV,
// and tenant 1 an MMSE job of 273 PRBs with the rest of the interval, 3,384. Both jobs are for
// one symbol with the deadline one cycle before the next strobe, and each tenant's vectors come
// at 255/256 per cycle from that strobe. The ADMM job runs first alone and then beside the MMSE
// job, each run from reset with the same strobe timing. In both runs every job must be admitted
// as the model admits it, end OK with the model's packet and have its last LLR before the next
// strobe, and tenant 0's packet must be the same in both.
void test_interval_admm_mmse(Env& env) {
  if (!kFullSize) env.fatal("the case needs the full-size coefficient memory and array");
  const MixRun alone = run_mix(env, false);
  const MixRun together = run_mix(env, true);

  if (alone.job[0].model != together.job[0].model) env.fatal("tenant 0's stimulus differs between the two runs");
  const JobResult& a = alone.job[0];
  const JobResult& b = together.job[0];
  if (a.received && b.received) {
    bool same = a.packet.beats.size() == b.packet.beats.size() && a.packet.status == b.packet.status;
    for (size_t k = 0; same && k < a.packet.beats.size(); ++k) {
      const LlrBeat& x = a.packet.beats[k];
      const LlrBeat& y = b.packet.beats[k];
      same = x.last == y.last && x.dest == y.dest && x.user == y.user && std::equal(x.data, x.data + kBeatWords, y.data);
    }
    if (!same) {
      env.fail(say("tenant 0's packet beside the MMSE carrier (%zu beats, status %d) differs from its packet alone "
                   "(%zu beats, status %d)",
                   b.packet.beats.size(), b.packet.status, a.packet.beats.size(), a.packet.status));
    }
  }
  env.note("MEASURE " + env.test_name +
           say(": tenant 0 last LLR %lld cycles after its strobe alone and %lld beside the MMSE carrier, whose last LLR "
               "comes %lld after it; interval %d",
               (long long)a.after, (long long)b.after, (long long)together.job[1].after, kSym));
}

}  // namespace

const std::vector<TestCase>& interval_mix_tests() {
  static const std::vector<TestCase> tests = {
      {"interval_admm_mmse", test_interval_admm_mmse},
  };
  return tests;
}

}  // namespace tb
