#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>

#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

template <typename... Args>
std::string say(const char* format, Args... args) {
  char buf[512];
  std::snprintf(buf, sizeof(buf), format, args...);
  return buf;
}

// Cmem partitions of the tenants of mask, each holding two banks of its EST job, one after the other.
void cmem_partitions(Multi& m, unsigned mask, const mtr::Desc est[kTen]) {
  int base = 0;
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    const int words = mtr::bank_words(m.b.sz, est[t], m.b.cfg[t]);
    m.b.cfg[t].cmem_base = base;
    m.b.cfg[t].cmem_limit = base + 2 * words;
    base += 2 * words;
  }
  if (base > m.b.sz.cmem_depth())
    m.env.fatal(say("the banks of the test need %d cmem words, more than the %d of the build", base, m.b.sz.cmem_depth()));
}

// Prints the model's admission charge of every interval of tenant t.
void print_admission(Env& env, const std::string& who, const mtr::AdmitState& st, int rsv) {
  for (const auto& c : st.charge) {
    env.note("MEASURE " + env.test_name + say(": %s admitted %u cycles in interval %lld of its RSV %d", who.c_str(), c.second,
                                              (long long)c.first, rsv));
  }
}

// Pushes a job after the model's admission has accepted it, which fails the test otherwise.
void push_admitted(Multi& m, Stream& s, mtr::AdmitState& st) {
  const int code = mtr::validate_push(m.b.sz, s.job.desc, m.b.cfg[s.tenant], m.b.host, st);
  if (code != mtr::VE_NONE) m.env.fatal(s.name + say(": the model refuses the job with code %d", code));
  expect_and_push(m, s);
}

// AUTO TENANT BESIDE A LONG MMSE BACKLOG
// Tenant A runs AUTO at K = 8 with every group built as ADMM, one 4-PRB job
// per symbol, so that each job is one ADMM batch whose drain ends the job.
// Tenant B runs MMSE jobs that its reservation admits in every interval and
// declares the rate that the share check allows beside A. B's ring is filled
// behind held llr_m credits, and B's vectors then arrive at that rate, so
// B's batches run back to back for longer than A's drain bound. A's jobs
// come while B is back to back. Every ADMM batch of A must drain within the
// drain bound, every job of both tenants must match the model with no abort,
// and A's ring peak must stay within its bound.
struct AutoDrainPlan {
  int sym = 11400;
  int a_rsv = 1900;
  int b_rsv = 9500;
  int a_rate = 8;
  int b_prbs = 0;
  int b_jobs_per_symbol = 0;
  int b_symbols = 2;
  int a_jobs = 3;
  int a_iter = 8;
  int a_spacing = 1500;  // cycles between A's jobs
  int prefill = 1400;    // B's antenna ring level before A starts
  int a_ring = 420;
};

AutoDrainPlan auto_drain_plan() {
  AutoDrainPlan p;
  p.b_prbs = kFullSize ? 263 : 112;
  p.b_jobs_per_symbol = kFullSize ? 3 : 7;
  return p;
}

void test_arb_auto_drain(Env& env) {
  const mtr::Sizes sz = build_sizes();
  const AutoDrainPlan p = auto_drain_plan();
  const int A = 0, B = 1;
  const unsigned mask = (1u << A) | (1u << B);
  Multi m(env);
  m.several_per_symbol = true;

  // B declares the most that the share check allows beside A's quantum
  const int q_a = mtr::turn_quantum(p.a_rsv), q_b = mtr::turn_quantum(p.b_rsv);
  const int b_rate = 256 * q_b / (q_a + q_b);
  const int b_vectors = 12 * p.b_prbs * p.b_jobs_per_symbol;
  const double b_per_cycle = double(b_vectors) / p.sym;
  if (b_per_cycle * 256.0 > b_rate) env.fatal(say("B's jobs need %d vectors per symbol, more than its RATE %d allows", b_vectors, b_rate));

  mtr::Desc est_desc[kTen];
  est_desc[A].type = est_desc[B].type = mtr::JOB_EST;
  est_desc[A].nprb = 4;
  est_desc[A].kind = mtr::KIND_AUTO;
  est_desc[A].layers = est_desc[B].layers = kLay;
  est_desc[B].nprb = p.b_prbs;
  est_desc[B].kind = mtr::KIND_MMSE;
  const int floor[kTen] = {p.a_ring, sz.aing_depth() - p.a_ring, 0, 0};
  bring_up_checked(m, mask, p.sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.ul_deadline = uint16_t(std::min(2 * p.sym, 65535));
    if (t == A) {
      c.nprb = 4;
      c.rsv = uint16_t(p.a_rsv);
      c.rate = p.a_rate;
      c.admm_budget = 1;
      c.auto_thr = 0x7FFFFFFF;
    } else {
      c.nprb = p.b_prbs;
      c.rsv = uint16_t(p.b_rsv);
      c.rate = b_rate;
      // a small egress partition fills while B's credits are held, so B's ring can fill behind it
      c.egr_size = 128;
    }
    if (t == B) cmem_partitions(m, mask, est_desc);
  }, floor);
  const std::vector<int> quanta = quanta_of(m.b, mask);
  env.note(say("symbol %d cycles; A: AUTO K = %d, one 4-PRB job per symbol, RSV %d, RATE %d, rings of %d at %d", p.sym, p.a_iter,
               p.a_rsv, p.a_rate, m.b.cfg[A].aing_size, m.b.cfg[A].aing_base));
  env.note(say("B: MMSE, %d jobs of %d PRBs per symbol (%d vectors, %.3f per cycle), RSV %d, RATE %d, rings of %d at %d",
               p.b_jobs_per_symbol, p.b_prbs, b_vectors, b_per_cycle, p.b_rsv, b_rate, m.b.cfg[B].aing_size,
               m.b.cfg[B].aing_base));
  env.note(say("host page: TEN_EN 0x%x, ring sizes read back %u and %u", env.read(kHostTenEn),
               env.read(host_tenant_reg(A, kHostAingSize)), env.read(host_tenant_reg(B, kHostAingSize))));

  env.watchdog_cycles = 4 * uint64_t(p.sym);
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 977 + 1), rng_b(env.seed * 977 + 2);
  EstJob ea = m.make_est(A, s1, kLay, 0xF, 0, 4, rng_a, mtr::KIND_AUTO);
  EstJob eb = m.make_est(B, s1, kLay, 0xF, 0, p.b_prbs, rng_b, mtr::KIND_MMSE);
  m.start_est(A, ea, true);
  m.start_est(B, eb, true);
  m.finish_est({{A, &ea}, {B, &eb}}, 400000);
  for (bool admm : ea.bank.admm) {
    if (!admm) env.fatal("A's AUTO bank has a group built as MMSE, the test needs ADMM groups only");
  }

  std::vector<Stream> jobs;
  jobs.reserve(size_t(p.a_jobs + p.b_symbols * p.b_jobs_per_symbol));
  for (int k = 0; k < p.b_symbols; ++k) {
    for (int n = 0; n < p.b_jobs_per_symbol; ++n)
      jobs.push_back(m.make_ul(B, eb, s1, k, 0, p.b_prbs, mtr::MOD_QPSK, rng_b));
  }
  for (int k = 0; k < p.a_jobs; ++k) jobs.push_back(m.make_ul(A, ea, s1, k, 0, 4, k % 4, rng_a, p.a_iter));
  mtr::AdmitState admit[kTen];
  for (mtr::AdmitState& a : admit) {
    a.slot = env.slot();
    a.sym = env.symbol();
  }
  Feeder feed(m);
  for (Stream& j : jobs) {
    push_admitted(m, j, admit[j.tenant]);
    if (j.tenant == B) feed.add(&j);
  }

  print_admission(env, "B", admit[B], p.b_rsv);
  print_admission(env, "A", admit[A], p.a_rsv);

  // B fills its ring behind held credits from the strobe of symbol 0, then runs at its rate. A's
  // jobs follow the release a_spacing apart.
  uint64_t ref = 0, from = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0 && ref == 0) ref = cycle;
  };
  start_logs(env);
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  const uint64_t end = env.cycle() + uint64_t(p.b_symbols + p.a_jobs + 4) * uint64_t(p.sym);
  const int b_ring = m.b.cfg[B].aing_size;
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (ref != 0 && from == 0 && env.cycle() == ref + 16) {
      env.sink.hold_credits[B] = true;
      feed.set_target(B, p.prefill, env.cycle());
    }
    if (ref != 0 && from == 0 && ring_levels().level[B][0] >= p.prefill - 16) {
      env.sink.hold_credits[B] = false;
      from = env.cycle();
      feed.set_target(B, b_ring - 64, from);
      feed.set_rate(B, b_per_cycle);
      for (int k = 0; k < p.a_jobs; ++k) feed.add(&jobs[size_t(p.b_symbols * p.b_jobs_per_symbol + k)], from + 16 + uint64_t(k * p.a_spacing));
      feed.set_target(A, m.b.cfg[A].aing_size - 16, from);
    }
    feed.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  stop_logs();
  if (from == 0) env.fatal("B's ring did not fill behind its held credits");
  for (int t : {A, B}) {
    m.b.check_completions(t, 40000);
    check_clean(m, t);
  }

  // B back to back, that is no three idle array cycles in a row, for longer than A's drain bound
  const uint64_t bound = drain_wait_allowance(sz, quanta, size_t(A), 48);
  uint64_t first_busy = 0, last_busy = 0, idle_from = 0;
  for (const ArrayEvent& e : array_log().events) {
    if (e.cycle < from || !(e.op_tenant >= 0 || e.tile)) continue;
    if (first_busy == 0) first_busy = last_busy = e.cycle;
    if (e.cycle > last_busy + 3) {
      idle_from = last_busy + 1;
      break;
    }
    last_busy = e.cycle;
  }
  const uint64_t back_to_back = (idle_from ? idle_from : last_busy) - first_busy;
  env.note("MEASURE " + env.test_name + say(": the array busy for %llu cycles from cycle %llu, after the release of B's credits, A's drain bound %llu",
                                            (unsigned long long)back_to_back, (unsigned long long)first_busy, (unsigned long long)bound));
  if (back_to_back <= bound) env.fail("B's backlog ran out before A's drain bound, the test cannot show a drain wait");

  // A's drain waits, one ADMM batch per job
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& s : problems) env.fail("drain probe: " + s);
  const DrainWaits w = check_drain_waits(env, "A beside B's backlog", batches, A, quanta);
  if (w.batches != p.a_jobs) env.fail(say("A drained %d ADMM batches, its %d jobs have one each", w.batches, p.a_jobs));
  for (const AdmmBatch& b : batches) {
    if (b.tenant == A && b.last_out != 0)
      env.note(say("A's batch of job %d: last tile op %llu, last final vector %llu, demapped %llu", b.jid,
                   (unsigned long long)b.last_tile, (unsigned long long)b.last_final, (unsigned long long)b.last_out));
  }

  // Ring peaks: A's against its bound with its own load, B's filled behind its own held credits
  MixRings rings;
  rings.quanta = quanta;
  for (int t = 0; t < kTen; ++t) {
    const bool on = (mask >> t) & 1;
    int sum_q = 0;
    for (int q : quanta) sum_q += q;
    rings.need.push_back(on ? mtr::ring_need(sz, m.b.cfg[t].rate, quanta[size_t(t)], sum_q, 2) : 0);
    rings.entries.push_back(on ? m.b.cfg[t].aing_size : 0);
  }
  std::vector<int> rates;
  for (int t = 0; t < kTen; ++t) rates.push_back(m.b.cfg[t].rate);
  std::vector<mtr::OwnLoad> own(kTen);
  own[A] = mtr::own_load(sz, jobs.back().job.desc, m.b.cfg[A]);
  report_ring_peaks(env, sz, rings, rates, 1u << A, 1u << A, 0, own);
  env.note("MEASURE " + env.test_name + say(": B antenna ring peak %d of a partition of %d, filled to %d behind held credits",
                                            ring_levels().peak[B][0], b_ring, p.prefill));
}

}  // namespace

const std::vector<TestCase>& drain_tests() {
  static const std::vector<TestCase> tests = {
      {"arb_auto_drain", test_arb_auto_drain},
  };
  return tests;
}

}  // namespace tb
