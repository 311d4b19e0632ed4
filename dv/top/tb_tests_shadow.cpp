#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kSym = 3000;
constexpr int kHold = 1000000;  // keeps the next strobe away until the test moves it

template <typename... Args>
std::string say(const char* format, Args... args) {
  char buf[512];
  std::snprintf(buf, sizeof(buf), format, args...);
  return buf;
}

// Expected packet, when the model leaves one, and entry of a job with the given outcome.
void expect_outcome(Multi& m, const Stream& s, const std::vector<mtr::Beat>& beats, int status, const std::string& what) {
  if (!beats.empty()) {
    ExpectedPacket e;
    e.name = s.name + ", " + what;
    e.beats = beats;
    e.layers = s.job.desc.layers;
    e.bits = mtr::mod_bits(s.job.desc.mod);
    e.x = s.job.expected.x;
    m.b.expected[s.tenant].push_back(e);
  }
  m.b.expect_completion(s.tenant, mtr::completion_entry(s.job.desc.tag, status, mtr::JOB_UL, 0), s.name + ", " + what);
}

// Expected outcome of an open UL job whose tenant is soft reset before any beat of it was presented.
void expect_reset(Multi& m, Stream& s) {
  m.track(&s);
  mtr::ResetPacket p;
  p.beats = s.job.expected.beats;
  const mtr::ResetOutcome out = mtr::ul_soft_reset(m.b.sz, s.tenant, {p});
  expect_outcome(m, s, out.packets[0], out.status[0], "soft reset");
  if (out.status[0] != mtr::ST_RESET) m.env.fail(s.name + ": the model's soft reset does not end the open job with RESET");
}

// Probe cycles relative to from, -1 when the event did not come.
int64_t first_prefetch(int tenant, uint64_t from) {
  for (const ArrayEvent& e : array_log().events) {
    if (e.cycle >= from && e.pf_tenant == tenant) return int64_t(e.cycle - from);
  }
  return -1;
}

int64_t prefetch_done_after(int64_t accept, uint64_t from) {
  if (accept < 0) return -1;
  for (const ArrayEvent& e : array_log().events) {
    if (e.cycle > from + uint64_t(accept) && e.pf_kind >= 0) return int64_t(e.cycle - from);
  }
  return -1;
}

int64_t first_full_op(int tenant, uint64_t from) {
  for (const ArrayEvent& e : array_log().events) {
    if (e.cycle >= from && e.op_tenant == tenant) return int64_t(e.cycle - from);
  }
  return -1;
}

int64_t first_reset(int tenant, uint64_t from) {
  for (const DrainEvent& e : drain_log().events) {
    if (e.cycle >= from && e.kind == kDrainReset && e.tenant == tenant) return int64_t(e.cycle - from);
  }
  return -1;
}

// Moves to the planned write start, steps the write of TEN_RST bit t and returns its pready after
// from, or -1 when the write could not start at the planned cycle.
int64_t reset_write(Env& env, int t, uint64_t from, int64_t write_at) {
  if (int64_t(env.cycle() - from) != write_at) {
    env.fail(say("the TEN_RST write of tenant %d was planned %lld cycles after the start, the harness is at %lld", t,
                 (long long)write_at, (long long)(env.cycle() - from)));
    return -1;
  }
  const ApbResult w = env.apb(true, kHostTenRst, 1u << t);
  return int64_t(w.done_cycle - from);
}

// The TEN_RST pulse of a tenant in the probes' cycles, from the write start: latency to pready and
// the cycles from pready to the pulse that the probes see.
struct ResetTiming {
  int64_t latency = -1;
  int64_t skew = 0;
};

// Measures the timing on a tenant with no live job.
ResetTiming measure_reset(Env& env, int t) {
  ResetTiming r;
  const uint64_t from = env.cycle();
  const ApbResult w = env.apb(true, kHostTenRst, 1u << t);
  env.step(4);
  r.latency = int64_t(w.done_cycle - from);
  const int64_t pulse = first_reset(t, from);
  if (pulse < 0) {
    env.fail(say("no csr_ten_rst pulse of tenant %d seen after its TEN_RST write", t));
    return r;
  }
  r.skew = pulse - r.latency;
  return r;
}

// TILE SHADOW SETS
// Three ADMM tenants on 4-PRB groups. S's batch of 12 vectors iterates at
// K = 8, which keeps the array free between its tile ops for 96 cycles.
// W's batch of 12 vectors at K = 1 is chosen behind S's first op, starts
// during S's iterations and then waits for its first tile op until S's last
// one. L's batch of 12 vectors is chosen behind W's first op, so its ADMM
// record is prefetched while S's set is active and W's set is loaded. W's
// vectors are sent from S's prefetch accept and L's from W's, so every run
// repeats the same cycles from rst_n. After the first phase the tenant that
// a run resets gets a new bank two slots on, and S, the other waiting tenant
// and it each run one more job of that slot. S and the kept tenant run 16 PRBs at
// K = 2, four 48-vector batches each, sent together at half a vector per
// cycle each, so their batches follow one another with the ring full. The
// start of a batch after a 48-vector batch must then follow it by no more
// than the batch charge max(v, SPAN) + t(v) at the median, which a lost tile
// set (one left for both tenants) would exceed.
constexpr int kS = 0;
constexpr int kW = 1;
constexpr int kL = 2;
constexpr int kCarrier = 16;
constexpr int kFirstPhase = 800;  // cycles of the first phase after the start

struct ShadowPlan {
  int reset_tenant = kL;
  int64_t reset_at = -1;  // csr_ten_rst after the start, -1 for the reference run, reset after the phase
  ResetTiming timing;
};

struct ShadowRun {
  int64_t s_accept = -1;
  int64_t w_start = -1;
  int64_t w_tile = -1;     // W's first tile op
  int64_t l_accept = -1;
  int64_t l_done = -1;
  int64_t l_start = -1;
  int64_t l_tile = -1;     // L's first tile op
  int64_t s_last_tile = -1;
  int64_t pulse = -1;      // csr_ten_rst of the reset tenant
  int drops = 0;           // sch_ap_pf_drop pulses of the first phase
  ResetTiming timing;
  int gaps = 0;
  int64_t median = -1;
  int64_t widest = -1;
  uint32_t charge = 0;
};

ShadowRun shadow_run(Env& env, const ShadowPlan& plan) {
  const int R = plan.reset_tenant;
  const int kept = R == kL ? kW : kL;
  const bool reference = plan.reset_at < 0;
  ShadowRun r;
  Multi m(env);
  m.several_per_symbol = true;
  m.bring_up(0x7, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = kCarrier;
    c.bundle = mtr::BUN_4;
    c.rate = 32;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 131 + 7);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s3 = (s1 + 2) & 0xFF;

  // Banks of the first slot
  std::vector<EstJob> est;
  est.reserve(3);
  for (int t = 0; t < 3; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, kCarrier, rng, mtr::KIND_ADMM));
  for (int t = 0; t < 3; ++t) m.start_est(t, est[size_t(t)], true);
  m.finish_est({{kS, &est[0]}, {kW, &est[1]}, {kL, &est[2]}}, 400000);

  // First phase
  std::vector<Stream> jobs;
  jobs.reserve(3);
  jobs.push_back(m.make_ul(kS, est[0], s1, kSymsPerSlot - 1, 0, 1, mtr::MOD_QAM16, rng, 8));
  jobs.push_back(m.make_ul(kW, est[1], s1, kSymsPerSlot - 1, 4, 1, mtr::MOD_QAM64, rng, 1));
  jobs.push_back(m.make_ul(kL, est[2], s1, kSymsPerSlot - 1, 8, 1, mtr::MOD_QAM16, rng, 1));
  for (Stream& s : jobs) {
    if (!reference && s.tenant == R) {
      expect_reset(m, s);
      m.b.push_ok(s.tenant, s.job.desc);
    } else {
      expect_and_push(m, s);
    }
  }
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  env.step(64);
  start_logs(env);
  const uint64_t start = env.cycle();
  m.schedule(jobs[kS], start + 16, 1.0);
  const int64_t write_at = reference ? -1 : plan.reset_at - plan.timing.skew - plan.timing.latency;
  bool w_sent = false;
  bool l_sent = false;
  size_t seen = 0;
  while (env.cycle() < start + kFirstPhase && env.fail_count() <= env.max_failures) {
    if (write_at >= 0 && r.pulse < 0 && int64_t(env.cycle() - start) >= write_at) {
      r.pulse = reset_write(env, R, start, write_at);
      if (r.pulse < 0) return r;
    }
    env.step();
    m.b.check_packets();
    const std::vector<ArrayEvent>& ev = array_log().events;
    for (; seen < ev.size(); ++seen) {
      if (!w_sent && ev[seen].pf_tenant == kS) {
        m.schedule(jobs[kW], ev[seen].cycle + 2, 1.0);
        w_sent = true;
      } else if (w_sent && !l_sent && ev[seen].pf_tenant == kW) {
        m.schedule(jobs[kL], ev[seen].cycle + 2, 1.0);
        l_sent = true;
      }
    }
  }
  run_to_end(m, 20000);
  if (reference) {
    env.step(32);
    r.timing = measure_reset(env, R);
  }
  env.step(32);
  r.pulse = first_reset(R, start);

  // Cycles of the first phase
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> first = admm_batches(drain_log(), mtr::tiles(m.b.sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe, first phase: " + text);
  for (const AdmmBatch& b : first) {
    if (b.tenant == kW && r.w_start < 0) {
      r.w_start = int64_t(b.start - start);
      if (b.first_tile) r.w_tile = int64_t(b.first_tile - start);
    }
    if (b.tenant == kL && r.l_start < 0) {
      r.l_start = int64_t(b.start - start);
      if (b.first_tile) r.l_tile = int64_t(b.first_tile - start);
    }
    if (b.tenant == kS && r.s_last_tile < 0 && b.last_tile) r.s_last_tile = int64_t(b.last_tile - start);
  }
  for (const ArrayEvent& e : array_log().events) r.drops += e.pf_drop ? 1 : 0;
  r.s_accept = first_prefetch(kS, start);
  r.l_accept = first_prefetch(kL, start);
  r.l_done = prefetch_done_after(r.l_accept, start);
  for (int t = 0; t < 3; ++t) m.b.check_completions(t, 20000);

  // New bank of the reset tenant, then one more job of every tenant. The EST deadline of the next
  // slot has passed in the last symbol of this one, so the bank and the jobs are of the slot after.
  m.banks[R].reset();
  EstJob again = m.make_est(R, s3, kLay, 0xF, 0, 4, rng, mtr::KIND_ADMM);
  m.start_est(R, again, true);
  m.finish_est({{R, &again}}, 400000);
  std::vector<Stream> later;
  later.reserve(3);
  later.push_back(m.make_ul(kS, est[0], s3, 0, 0, kCarrier, mtr::MOD_QAM256, rng, 2));
  later.push_back(m.make_ul(kept, est[size_t(kept)], s3, 0, 0, kCarrier, mtr::MOD_QAM256, rng, 2));
  later.push_back(m.make_ul(R, again, s3, 0, 0, 4, mtr::MOD_QAM64, rng, 3));
  for (Stream& s : later) expect_and_push(m, s);
  env.advance_to(s3, 0);
  env.strobe_in(kHold);
  env.step(64);
  start_logs(env);
  const uint64_t from = env.cycle() + 16;
  m.schedule(later[0], from, 0.5);
  m.schedule(later[1], from + 1, 0.5);
  m.schedule(later[2], from + 2 * later[0].job.y.size() + 8, 1.0);
  run_to_end(m, 40000);
  for (int t = 0; t < 3; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t, t == R && !reference ? std::vector<int>{mtr::ST_RESET} : std::vector<int>{});
  }

  // Spacing of the batches of the two loaded tenants
  problems.clear();
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(m.b.sz), &problems);
  stop_logs();
  for (const std::string& text : problems) env.fail("drain probe, later jobs: " + text);
  std::vector<int64_t> gaps;
  for (size_t k = 1; k < batches.size(); ++k) {
    const AdmmBatch& a = batches[k - 1];
    const AdmmBatch& b = batches[k];
    if (a.nvec != 48 || a.tenant == R || b.tenant == R || !a.start || !b.start) continue;
    gaps.push_back(int64_t(b.start) - int64_t(a.start));
  }
  r.charge = mtr::batch_cost(m.b.sz, mtr::KIND_ADMM, 48, 2);
  std::sort(gaps.begin(), gaps.end());
  r.gaps = int(gaps.size());
  if (!gaps.empty()) {
    r.median = gaps[gaps.size() / 2];
    r.widest = gaps.back();
  }
  env.ant.on_accept = nullptr;
  env.expecting = nullptr;
  return r;
}

// Checks of every run: the later spacing, and the run's cycles against the reference.
void check_shadow_run(Env& env, const std::string& what, const ShadowRun& run, const ShadowRun& ref, int64_t planned) {
  if (run.gaps < 4) {
    env.fail(what + say(": %d batch starts after a 48-vector batch of the later jobs, at least 4 expected", run.gaps));
  } else if (run.median > int64_t(run.charge)) {
    env.fail(what + say(": the later batches start %lld cycles after a 48-vector batch at the median (%lld at most), "
                        "above the batch charge of %u",
                        (long long)run.median, (long long)run.widest, run.charge));
  }
  if (planned < 0) return;
  if (run.pulse != planned) {
    env.fail(what + say(": csr_ten_rst %lld cycles after the start, planned %lld", (long long)run.pulse, (long long)planned));
  }
  if (run.l_accept != ref.l_accept || run.w_start != ref.w_start) {
    env.fail(what + say(": L's prefetch accept at %lld and W's start at %lld, the reference run had %lld and %lld",
                        (long long)run.l_accept, (long long)run.w_start, (long long)ref.l_accept, (long long)ref.w_start));
  }
}

std::string shadow_cycles(const ShadowRun& r) {
  return say("S's prefetch accept %lld, W's start %lld, L's prefetch accept %lld and done %lld, L's start %lld, "
             "S's last tile op %lld, W's first tile op %lld",
             (long long)r.s_accept, (long long)r.w_start, (long long)r.l_accept, (long long)r.l_done, (long long)r.l_start,
             (long long)r.s_last_tile, (long long)r.w_tile);
}

// SOFT RESET OF L ACROSS ITS ADMM PREFETCH
// A (W) waits for its first tile op while B's (L's) record is prefetched. A
// first run without a reset in the first phase gives the cycles. B is then
// soft reset with its csr_ten_rst in every cycle from its prefetch accept to
// two cycles after its ap_sch_pf_done, one run each. In every run A's and
// S's LLRs must be the model's, B's job must end RESET with no packet, and
// the later jobs must end OK with their spacing.
void test_review_pf_drop_sweep(Env& env) {
  ShadowPlan plan;
  plan.reset_tenant = kL;
  const ShadowRun ref = shadow_run(env, plan);
  env.note("reference run: " + shadow_cycles(ref));
  env.note(say("reference run: later batches %lld cycles apart at the median, %lld at most, charge %u",
               (long long)ref.median, (long long)ref.widest, ref.charge));
  check_shadow_run(env, "reference run", ref, ref, -1);
  if (ref.l_accept < 0 || ref.l_done < 0 || ref.timing.latency < 0) {
    env.fail("the reference run gave no prefetch of B or no TEN_RST timing");
    return;
  }
  const bool reached = ref.w_start >= 0 && ref.w_start < ref.l_accept && ref.w_tile > ref.l_done + 2;
  if (!reached) {
    env.fail("the case is not reached: B's record is not prefetched while A's started batch waits for its first tile op (" +
             shadow_cycles(ref) + ")");
  }
  plan.timing = ref.timing;
  int runs = 0;
  for (int64_t at = ref.l_accept; at <= ref.l_done + 2 && env.fail_count() <= env.max_failures; ++at) {
    plan.reset_at = at;
    const ShadowRun run = shadow_run(env, plan);
    ++runs;
    const std::string what = say("B reset %lld cycles after its prefetch accept", (long long)(at - ref.l_accept));
    check_shadow_run(env, what, run, ref, at);
    env.note(what + say(": %d sch_ap_pf_drop, B's start %lld, later batches %lld cycles apart at the median, %lld at most",
                        run.drops, (long long)run.l_start, (long long)run.median, (long long)run.widest));
  }
  env.note("MEASURE " + env.test_name +
           say(": %d runs, B reset from its prefetch accept to %lld cycles after it (ap_sch_pf_done at %lld), A %s", runs,
               (long long)(ref.l_done + 2 - ref.l_accept), (long long)(ref.l_done - ref.l_accept),
               reached ? "waiting for its first tile op throughout" : "not waiting"));
}

// SOFT RESET OF T WITH U'S YOUNGER BATCH STARTED
// T (W) waits for its first tile op behind S's iterations and U's (L's)
// younger batch has started. T is soft reset with its csr_ten_rst at 24
// cycles spread from U's start to the cycle before T's first tile op in
// the reference run. T's dummy first tile op must take T's set, so U's and
// S's LLRs must be the model's, T's job must end RESET with no packet, and
// the later jobs of S, U and T must end OK with their spacing.
void test_review_dummy_order(Env& env) {
  ShadowPlan plan;
  plan.reset_tenant = kW;
  const ShadowRun ref = shadow_run(env, plan);
  env.note("reference run: " + shadow_cycles(ref));
  env.note(say("reference run: later batches %lld cycles apart at the median, %lld at most, charge %u",
               (long long)ref.median, (long long)ref.widest, ref.charge));
  check_shadow_run(env, "reference run", ref, ref, -1);
  if (ref.l_start < 0 || ref.w_tile < 0 || ref.timing.latency < 0) {
    env.fail("the reference run gave no start of U, no first tile op of T or no TEN_RST timing");
    return;
  }
  const bool reached = ref.w_start >= 0 && ref.w_start < ref.l_start && ref.l_start < ref.w_tile;
  if (!reached) {
    env.fail("the case is not reached: U's batch does not start while T's started batch waits for its first tile op (" +
             shadow_cycles(ref) + ")");
  }
  // Without the case the runs still reset T while it waits, from the cycle after its start.
  const int64_t first = reached ? ref.l_start : std::min(ref.w_start + 1, ref.w_tile - 1);
  const int64_t last = ref.w_tile - 1;
  plan.timing = ref.timing;
  constexpr int kPoints = 24;
  int64_t previous = -1;
  int runs = 0;
  for (int k = 0; k < kPoints && env.fail_count() <= env.max_failures; ++k) {
    const int64_t at = first + (last - first) * k / (kPoints - 1);
    if (at == previous) continue;
    previous = at;
    plan.reset_at = at;
    const ShadowRun run = shadow_run(env, plan);
    ++runs;
    const std::string what = say("T reset %lld cycles after the start (U's start %+lld)", (long long)at,
                                 (long long)(at - ref.l_start));
    check_shadow_run(env, what, run, ref, at);
    env.note(what + say(": T's first tile op %lld and U's %lld cycles after the start, later batches %lld cycles apart at "
                        "the median, %lld at most",
                        (long long)run.w_tile, (long long)run.l_tile, (long long)run.median, (long long)run.widest));
  }
  env.note("MEASURE " + env.test_name +
           say(": %d runs, T reset from %lld to %lld cycles after the start, U's start at %lld and T's first tile op "
               "at %lld in the reference run, U %s",
               runs, (long long)first, (long long)last, (long long)ref.l_start, (long long)ref.w_tile,
               reached ? "started and waiting" : "not started"));
}

// SOFT RESET OF A DL TENANT JUST AFTER ITS PREFETCH ACCEPT
// X's MMSE batch of 12 vectors is chosen first. Y's DL batch of 12 vectors
// has its last layer vector sent from X's prefetch accept plus a delay, so
// it is chosen behind X's first op, while X's demapper parameters wait for
// that op. The delay moves Y's accept over every cycle from the earliest
// one to the last before X's first op reaches the demapper. For each delay
// a first run without a reset in the phase gives the cycles, and Y is then
// soft reset with its csr_ten_rst 0 to 10 cycles after its prefetch accept,
// one run each. X's LLRs must be the model's in every run, and Y's job must
// end RESET with no DL entry.
constexpr int kX = 0;
constexpr int kY = 1;

struct DropRun {
  int64_t x_accept = -1;
  int64_t x_first = -1;
  int64_t y_accept = -1;
  int64_t y_done = -1;
  int64_t pulse = -1;
  ResetTiming timing;
};

DropRun drop_run(Env& env, int delay, int64_t reset_at, const ResetTiming& timing) {
  const bool reference = reset_at < 0;
  DropRun r;
  Multi m(env);
  m.noise_std = 300.0;
  m.bring_up(0x3, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = 8;
    c.bundle = mtr::BUN_4;
    c.ul_deadline = uint16_t(2 * kSym);
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  env.dl.stall_prob = 0.0;
  mtr::Rng rng(env.seed * 149 + 3);
  const int n = (env.slot() + 1) & 0xFF;
  const int n1 = (n + 1) & 0xFF;
  EstJob mmse = m.make_est(kX, n, kLay, 0xF, 0, 4, rng);
  EstJob zf = m.make_est(kY, n1, kLay, 0xF, 0, 4, rng, mtr::KIND_ZF);
  m.start_est(kX, mmse, true);
  m.start_est(kY, zf, true);
  m.finish_est({{kX, &mmse}, {kY, &zf}}, 100000);

  Stream x = m.make_ul(kX, mmse, n, kSymsPerSlot - 1, 0, 1, mtr::MOD_QAM64, rng);
  DlStream y = make_dl(m, kY, zf, n1, 0, 0, 1, kLay, rng);
  expect_and_push(m, x);
  if (reference) {
    expect_and_push(m, y);
  } else {
    mtr::DlResetPacket p;
    p.beats = y.job.expected.beats;
    const mtr::DlResetOutcome out = mtr::dl_soft_reset(m.b.sz, {p});
    if (!out.packets[0].empty() || out.status[0] != mtr::ST_RESET) {
      env.fail("the model's soft reset leaves a DL packet or another status for a job with no entry");
    }
    y.jid = m.b.admitted[kY] % 16;
    m.b.expect_completion(kY, mtr::completion_entry(y.job.desc.tag, out.status[0], mtr::JOB_DL, 0), y.name + ", soft reset");
    m.b.push_ok(kY, y.job.desc);
  }
  const size_t dl_logged = m.b.dl_log[kY].size();

  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  env.step(64);
  start_logs(env);
  const uint64_t start = env.cycle();
  m.schedule(x, start + 16, 1.0);
  const size_t last = y.job.s.size() - 1;
  m.b.schedule_dl(kY, y.job, start + 16, 1.0, last);
  const int64_t write_at = reference ? -1 : reset_at - timing.skew - timing.latency;
  bool y_sent = false;
  size_t seen = 0;
  while (env.cycle() < start + kFirstPhase && env.fail_count() <= env.max_failures) {
    if (write_at >= 0 && r.pulse < 0 && int64_t(env.cycle() - start) >= write_at) {
      r.pulse = reset_write(env, kY, start, write_at);
      if (r.pulse < 0) return r;
    }
    env.step();
    m.b.check_packets();
    const std::vector<ArrayEvent>& ev = array_log().events;
    for (; seen < ev.size() && !y_sent; ++seen) {
      if (ev[seen].pf_tenant != kX) continue;
      LayVector v;
      v.tenant = kY;
      v.slot = y.job.desc.slot;
      v.symbol = y.job.desc.sym;
      v.sos = last == 0;
      v.last = true;
      for (int l = 0; l < kLay; ++l) {
        v.lay[l].i = int16_t(y.job.s[last][size_t(l)].re);
        v.lay[l].q = int16_t(y.job.s[last][size_t(l)].im);
      }
      env.lay.push_at(v, ev[seen].cycle + 1 + uint64_t(delay));
      y_sent = true;
    }
  }
  run_to_end(m, 20000);
  env.step(300);
  m.b.check_packets();
  if (reference) {
    env.step(32);
    r.timing = measure_reset(env, kY);
  }
  env.step(32);
  r.pulse = first_reset(kY, start);
  r.x_accept = first_prefetch(kX, start);
  r.x_first = first_full_op(kX, start);
  r.y_accept = first_prefetch(kY, start);
  r.y_done = prefetch_done_after(r.y_accept, start);
  stop_logs();
  m.b.check_completions(kX, 20000);
  m.b.check_completions(kY, 20000);
  if (!reference && m.b.dl_log[kY].size() != dl_logged) {
    env.fail(say("tenant Y sent %zu DL packets after a soft reset before any of its entries", m.b.dl_log[kY].size() - dl_logged));
  }
  check_clean(m, kX);
  check_clean(m, kY, reference ? std::vector<int>{} : std::vector<int>{mtr::ST_RESET});
  env.ant.on_accept = nullptr;
  env.expecting = nullptr;
  return r;
}

void test_review_dl_drop(Env& env) {
  // X's first op reaches the demapper 9 cycles after its issue (detection, timing from the op issue).
  constexpr int64_t kOpToDemap = 9;
  constexpr int kMaxDelay = 64;
  ResetTiming timing;
  int64_t previous = -1;
  int runs = 0;
  int accepts = 0;
  int64_t earliest = -1;
  int64_t latest = -1;
  int delay = 0;
  while (delay <= kMaxDelay && env.fail_count() <= env.max_failures) {
    const DropRun ref = drop_run(env, delay, -1, timing);
    if (delay == 0) timing = ref.timing;
    const std::string tag = say("delay %d", delay);
    env.note(tag + say(", reference run: X's prefetch accept %lld and first op %lld, Y's prefetch accept %lld and done %lld",
                       (long long)ref.x_accept, (long long)ref.x_first, (long long)ref.y_accept, (long long)ref.y_done));
    if (ref.y_accept < 0 || ref.x_first < 0 || timing.latency < 0) {
      env.fail(tag + ": the reference run gave no prefetch of Y, no op of X or no TEN_RST timing");
      return;
    }
    if (ref.y_accept >= ref.x_first + kOpToDemap) break;
    if (ref.y_accept != previous) {
      previous = ref.y_accept;
      if (ref.x_accept >= ref.y_accept || ref.x_first >= ref.y_accept) env.fail(tag + ": Y's prefetch is accepted before X's first op");
      ++accepts;
      if (earliest < 0) earliest = ref.y_accept - ref.x_first;
      latest = ref.y_accept - ref.x_first;
      for (int64_t k = 0; k <= 10 && env.fail_count() <= env.max_failures; ++k) {
        const int64_t at = ref.y_accept + k;
        const DropRun run = drop_run(env, delay, at, timing);
        ++runs;
        const std::string what = tag + say(", Y reset %lld cycles after its prefetch accept", (long long)k);
        if (run.pulse != at) {
          env.fail(what + say(": csr_ten_rst %lld cycles after the start, planned %lld", (long long)run.pulse, (long long)at));
        }
        if (run.y_accept != ref.y_accept || run.x_first != ref.x_first) {
          env.fail(what + say(": Y's prefetch accept at %lld and X's first op at %lld, the reference run had %lld and %lld",
                              (long long)run.y_accept, (long long)run.x_first, (long long)ref.y_accept, (long long)ref.x_first));
        }
      }
    }

    // Delays that leave the last layer vector well ahead of X's first op do not move Y's accept.
    delay = delay == 0 ? std::max(1, int(ref.x_first - ref.x_accept) - 4) : delay + 1;
  }
  if (accepts == 0) env.fail("the case is not reached: no Y prefetch accept between X's first op and its result at the demapper");
  env.note("MEASURE " + env.test_name +
           say(": %d runs, Y's prefetch accept %lld to %lld cycles after X's first op (%d positions), Y reset 0 to 10 "
               "cycles after its accept",
               runs, (long long)earliest, (long long)latest, accepts));
}

}  // namespace

const std::vector<TestCase>& shadow_tests() {
  static const std::vector<TestCase> tests = {
      {"review_pf_drop_sweep", test_review_pf_drop_sweep},
      {"review_dummy_order", test_review_dummy_order},
      {"review_dl_drop", test_review_dl_drop},
  };
  return tests;
}

}  // namespace tb
