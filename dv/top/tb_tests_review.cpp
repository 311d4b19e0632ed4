#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_flow.h"
#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

using mtr::MOD_QAM16;
using mtr::MOD_QAM256;
using mtr::MOD_QAM64;
using mtr::MOD_QPSK;

std::string fmt(const char* f, double a, double b = 0, double c = 0, double d = 0) {
  char buf[256];
  std::snprintf(buf, sizeof(buf), f, a, b, c, d);
  return buf;
}

// Last LLR of each group of jobs after the first subcarrier of any of them.
int group_latency(Multi& m, const std::vector<std::vector<const Stream*>>& groups, const std::string& what,
                  double target) {
  int missed = 0;
  for (size_t k = 0; k < groups.size(); ++k) {
    uint64_t first = ~0ull;
    uint64_t last = 0;
    bool complete = true;
    for (const Stream* s : groups[k]) {
      const LlrPacket* p = m.packet_of(s->tenant, size_t(s->order));
      if (s->accepted.empty() || p == nullptr) {
        complete = false;
        continue;
      }
      first = std::min(first, s->accepted.front());
      last = std::max(last, p->last_cycle);
    }
    if (!complete) {
      m.env.fail(what + " " + std::to_string(k) + " incomplete");
      ++missed;
      continue;
    }
    const double latency = double(last - first);
    m.env.note("MEASURE " + m.env.test_name + " " + what + fmt(" %.0f: last LLR %.0f cycles after the first subcarrier (target %.0f)",
                                                               double(k), latency, target));
    if (latency > target) ++missed;
  }
  return missed;
}

// The corner labels of 256-QAM, largest |I| and |Q|.
std::vector<unsigned> corner_labels(double* peak_out) {
  double peak = 0;
  for (unsigned label = 0; label < 256; ++label) peak = std::max(peak, std::abs(mtr::qam_point(MOD_QAM256, label).real()));
  std::vector<unsigned> corners;
  for (unsigned label = 0; label < 256; ++label) {
    mtr::CDouble p = mtr::qam_point(MOD_QAM256, label);
    if (std::abs(std::abs(p.real()) - peak) < 1e-9 && std::abs(std::abs(p.imag()) - peak) < 1e-9) corners.push_back(label);
  }
  *peak_out = peak;
  return corners;
}

// LAYER AND BUNDLE CHANGE AT A SLOT BOUNDARY, OTHER TENANT STREAMING
// Tenant A runs 16 layers on 4-PRB bundles in slot 1 and 6 layers on 2-PRB
// bundles in slot 2. Its jobs sit in the last two symbols of slot 1 and the
// first two of slot 2, while B streams one job per symbol over the boundary
// on its slot 1 bank.
void test_slot_reconfig(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 3000;
  const int a_prbs = 20, b_prbs = 16;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == A ? a_prbs : b_prbs;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 20 * sym;
  mtr::Rng rng_a(env.seed * 7 + 1), rng_b(env.seed * 7 + 2);
  const int s0 = env.slot();
  const int s1 = (s0 + 1) & 0xFF, s2 = (s0 + 2) & 0xFF;

  EstJob a1 = m.make_est(A, s1, kLay, 0xF, 0, a_prbs, rng_a);
  EstJob b1 = m.make_est(B, s1, kLay / 2, 0xF, 0, b_prbs, rng_b);
  m.start_est(A, a1, true);
  m.start_est(B, b1, true);
  m.finish_est({{A, &a1}, {B, &b1}}, 200000);

  // Jobs of the old configuration, pushed before the commit
  std::vector<Stream> jobs;
  jobs.reserve(16);
  Cues cues;
  for (int k = 0; k < 6; ++k) {
    const int slot = k < 3 ? s1 : s2;
    const int symbol = k < 3 ? 11 + k : k - 3;
    const int prb0 = int(rng_b.below(4));
    jobs.push_back(m.make_ul(B, b1, slot, symbol, prb0, b_prbs - prb0 - int(rng_b.below(3)), k % 4, rng_b));
    cues.ul(jobs.back(), slot, symbol, 20, 0.35);
  }
  for (int k = 12; k < 14; ++k) {
    jobs.push_back(m.make_ul(A, a1, s1, k, 0, a_prbs, (k + 1) % 4, rng_a));
    cues.ul(jobs.back(), s1, k, 24, 0.4);
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  m.b.cfg[A].bundle = mtr::BUN_2;
  m.b.write_config(A);

  // Slot 1: new bank of A and its jobs of slot 2
  env.advance_to(s1, 0);
  env.strobe_in(sym);
  if (env.read(tenant_reg(A, kCommit)) & 1) env.fail("tenant A commit pending in slot 1");
  const int new_layers = kLay == 16 ? 6 : 3;
  EstJob a2 = m.make_est(A, s2, new_layers, 0xF, 0, a_prbs, rng_a);
  m.start_est(A, a2, true);
  m.await_est(A, 100000);
  for (int k = 0; k < 2; ++k) {
    const int prb0 = 1 + k;
    jobs.push_back(m.make_ul(A, a2, s2, k, prb0, a_prbs - prb0 - 2 * k, k == 0 ? MOD_QAM256 : MOD_QAM16, rng_a));
    cues.ul(jobs.back(), s2, k, 24, 0.4);
    expect_and_push(m, jobs.back());
  }
  env.note("tenant A: " + std::to_string(kLay) + " layers on 4-PRB bundles in slot " + std::to_string(s1) + ", " +
           std::to_string(new_layers) + " layers on 2-PRB bundles in slot " + std::to_string(s2));

  cues.arm(m);
  env.advance_to(s1, 10);
  env.strobe_in(100);
  run_to_end(m, uint64_t(10) * sym);
  env.on_strobe = nullptr;
  for (int t : {A, B}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
}

// ONE LAYER ON ONE ANTENNA GROUP, EVERY GROUP AND MODULATION
void test_one_layer_group(Env& env) {
  Flow f(env, 1);
  f.noise_std = 300;
  f.bring_up(8, mtr::BUN_4, [](mtr::TenantCfg& c) { c.llr_scale = 0x0100; });
  for (int group = 0; group < 4; ++group) {
    EstJob e = f.est(1, 1u << group, 0, 8, layer_scale(1));
    f.ul_round(e, {{0, 8, MOD_QPSK, 0}, {1, 3, MOD_QAM16, 1}, {2, 6, MOD_QAM64, 2}, {0, 8, MOD_QAM256, 3}});
  }
  if (f.counter(kCntDrop) != 0) env.fail("CNT_DROP not zero");
}

// FULL-SCALE INPUT AT THE 256-QAM CORNER POINTS, OTHER TENANT LOADED
// Tenant A's first group has estimates at the rails. One job has every sample
// at the rails, the other the corner points scaled to full scale. Tenant B
// streams 16 layers of 256-QAM at the same time.
void test_fullscale_loaded(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 6000;
  const int a_prbs = 8, b_prbs = kFullSize ? 96 : 24;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == A ? a_prbs : b_prbs;
    c.llr_scale = t == A ? 0x0010 : 0x0040;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 10 * sym;
  mtr::Rng rng_a(env.seed * 5 + 1), rng_b(env.seed * 5 + 2);
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob ea = m.make_est(A, s1, kLay, 0xF, 0, a_prbs, rng_a, mtr::KIND_MMSE, [&](EstJob& j) {
    for (mtr::CInt& c : j.h[0]) {
      c.re = (rng_a.next() & 1) ? 32767 : -32768;
      c.im = (rng_a.next() & 1) ? 32767 : -32768;
    }
  });
  EstJob eb = m.make_est(B, s1, kLay, 0xF, 0, b_prbs, rng_b);
  m.start_est(A, ea, true);
  m.start_est(B, eb, true);
  m.finish_est({{A, &ea}, {B, &eb}}, 200000);

  double peak = 0;
  std::vector<unsigned> corners = corner_labels(&peak);
  if (corners.size() != 4) env.fail("expected four 256-QAM corner labels, model gives " + std::to_string(corners.size()));
  std::vector<Stream> jobs;
  jobs.reserve(8);
  Cues cues;
  const int bundle = m.b.cfg[A].prbs_per_group();
  for (int n = 0; n < 2; ++n) {
    jobs.push_back(m.make_ul(A, ea, s1, n, 0, a_prbs, MOD_QAM256, rng_a));
    UlJob& j = jobs.back().job;
    for (size_t v = 0; v < j.y.size(); ++v) {
      const int g = int(v) / (12 * bundle);
      for (int a = 0; a < kAnt; ++a) {
        mtr::CDouble acc = 0;
        for (int l = 0; l < kLay; ++l) {
          const mtr::CInt& c = ea.h[size_t(g)][size_t(a * kLay + l)];
          acc += mtr::CDouble(double(c.re), double(c.im)) * mtr::qam_point(MOD_QAM256, corners[(v + size_t(l)) % corners.size()]);
        }
        if (n == 0) {
          j.y[v][size_t(a)].re = acc.real() >= 0 ? 32767 : -32768;
          j.y[v][size_t(a)].im = acc.imag() >= 0 ? 32767 : -32768;
        } else {
          const double gain = g == 0 ? 32767.0 / (32768.0 * kLay * peak * 1.5) : 1.0;
          j.y[v][size_t(a)].re = mtr::saturate(std::llround(acc.real() * gain), 16);
          j.y[v][size_t(a)].im = mtr::saturate(std::llround(acc.imag() * gain), 16);
        }
      }
    }
    j.expected = mtr::ul_job(m.b.sz, j.desc, m.b.cfg[A], ea.bank, j.y, A, mtr::ST_OK);
    cues.ul(jobs.back(), s1, n, 40, 0.3);
  }
  for (int n = 0; n < 2; ++n) {
    jobs.push_back(m.make_ul(B, eb, s1, n, 0, b_prbs, MOD_QAM256, rng_b));
    cues.ul(jobs.back(), s1, n, 16, 0.6);
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  cues.arm(m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(100);
  run_to_end(m, uint64_t(6) * sym);
  env.on_strobe = nullptr;
  for (int t : {A, B}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
}

// ARRIVAL PROFILES, TWO 100 MHZ CARRIERS
// Each symbol uses one profile: even spacing, independent random bursts at one
// vector per cycle, the same bursts on both carriers, and carrier B half a
// symbol behind A. Every profile averages 0.385 vectors per cycle per carrier.
// The last profile is reported per carrier (profile 3 and 4 in the output).
std::vector<uint64_t> burst_profile(mtr::Rng& rng, size_t n, uint64_t start) {
  std::vector<uint64_t> at;
  uint64_t cycle = start;
  while (at.size() < n) {
    const size_t burst = std::min(n - at.size(), size_t(12 + rng.below(469)));
    for (size_t k = 0; k < burst; ++k) at.push_back(cycle++);
    cycle += uint64_t(double(burst) / 0.385) - burst;
  }
  return at;
}

void test_arrival_profiles(Env& env) {
  Multi m(env);
  const int sym = 11400;
  const int profiles = 4;
  m.bring_up(0x3, sym, [&](int, mtr::TenantCfg& c) {
    c.rsv = 5700;
    c.rate = 128;  // the most that two tenants of equal RSV pass the share check with
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < 2; ++t) rng.emplace_back(env.seed * 1000003ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, 273, rng[size_t(t)]));
  for (int t = 0; t < 2; ++t) m.start_est(t, est[size_t(t)], true);
  m.finish_est({{0, &est[0]}, {1, &est[1]}}, 200000);

  std::vector<Stream> jobs;
  jobs.reserve(size_t(2 * profiles));
  for (int k = 0; k < profiles; ++k) {
    for (int t = 0; t < 2; ++t) jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, 273, MOD_QAM256, rng[size_t(t)]));
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  env.sink.stall_prob = 0.10;
  mtr::Rng burst_rng(env.seed + 17);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s1 || symbol >= profiles) return;
    const size_t n = jobs[0].job.y.size();
    std::vector<uint64_t> shared = burst_profile(burst_rng, n, cycle + 16);
    for (int t = 0; t < 2; ++t) {
      const Stream& s = jobs[size_t(2 * symbol + t)];
      switch (symbol) {
        case 0: m.schedule(s, cycle + 16 + uint64_t(t), 0.385); break;
        case 1: m.schedule_at(s, burst_profile(burst_rng, n, cycle + 16 + uint64_t(300 * t))); break;
        case 2: m.schedule_at(s, shared); break;
        default: m.schedule(s, cycle + 16 + uint64_t(t) * 3000, 0.385); break;
      }
    }
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(profiles + 3) * sym);
  env.on_strobe = nullptr;
  for (int t = 0; t < 2; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  // The staggered carriers start their symbols 3,000 cycles apart, so each is timed from its own first subcarrier.
  std::vector<std::vector<const Stream*>> groups;
  for (int k = 0; k < profiles - 1; ++k) groups.push_back({&jobs[size_t(2 * k)], &jobs[size_t(2 * k + 1)]});
  for (int t = 0; t < 2; ++t) groups.push_back({&jobs[size_t(2 * (profiles - 1) + t)]});
  const int missed = group_latency(m, groups, "profile", 11400);
  if (missed) env.fail(std::to_string(missed) + " of " + std::to_string(groups.size()) + " symbols missed 11,400 cycles");
}

// FOUR 50 MHZ TENANTS WITH INTERLEAVED ARRIVALS
// 133 PRBs each at 16 layers. With admm set, tenant 3 runs ADMM at K = 8.
// A quarter of the layout memory holds two ADMM banks of five groups, so the
// layout build runs 20 PRBs per tenant.
void run_four_tenants(Env& env, bool admm) {
  Multi m(env);
  const int sym = 11400;
  const int prbs = kFullSize ? 133 : 20;
  const int symbols = 2;
  const int admm_tenant = 3;
  // RATE covers the arrivals, and RSV passes the share check, with the ADMM tenant at its
  // job cost. Rings are the smallest the host page takes, and the rest goes by rate.
  const double arrival = kFullSize ? 0.19 : 0.0625;
  const std::vector<int> rates(size_t(kTen), int(std::ceil(arrival * 256.0)));
  std::vector<int> rsv(size_t(kTen), admm ? 2100 : 2850);
  if (admm) {
    mtr::TenantCfg cfg;
    mtr::Desc d;
    d.nprb = prbs;
    d.kind = mtr::KIND_ADMM;
    d.iter = 8;
    rsv[admm_tenant] = int(mtr::job_cost(m.b.sz, d, cfg));
  }
  fit_shares(m.b.sz, rsv, rates, 0xF);
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0xF, -1);
  m.bring_up(0xF, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = prbs;
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.aing_base = c.ling_base = 0;
    for (int u = 0; u < t; ++u) c.aing_base += rings.entries[size_t(u)];
    c.ling_base = c.aing_base;
    c.aing_size = c.ling_size = rings.entries[size_t(t)];
    // An ADMM bank of 34 groups needs 34 x 31 words, more than a quarter of cmem holds twice.
    const int cmem[kTen + 1] = {0, 2000, 4000, 6000, 8192};
    if (kFullSize && t < kTen) {
      c.cmem_base = cmem[t];
      c.cmem_limit = cmem[t + 1];
    }
    c.rate = rates[size_t(t)];
    c.kinds = 0xF;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < kTen; ++t) rng.emplace_back(env.seed * 7919ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < kTen; ++t) {
    const int kind = admm && t == admm_tenant ? mtr::KIND_ADMM : mtr::KIND_MMSE;
    est.push_back(m.make_est(t, s1, kLay, 0xF, 0, prbs, rng[size_t(t)], kind));
  }
  for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
  std::vector<std::pair<int, EstJob*>> done;
  for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
  m.finish_est(done, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(size_t(kTen * symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) {
      const int iter = admm && t == admm_tenant ? 8 : 1;
      jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, prbs, (t + k) % 4, rng[size_t(t)], iter));
      cues.ul(jobs.back(), s1, k, uint64_t(16 + 7 * t), arrival);
    }
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  env.sink.stall_prob = 0.10;
  cues.arm(m);
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * sym);
  env.on_strobe = nullptr;
  for (int t = 0; t < kTen; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  std::vector<std::vector<const Stream*>> groups(static_cast<size_t>(symbols));
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) groups[size_t(k)].push_back(&jobs[size_t(kTen * k + t)]);
  }
  const int missed = group_latency(m, groups, "symbol", 11400);
  if (missed) env.fail(std::to_string(missed) + " symbols missed 11,400 cycles");
  if (admm) {
    const uint32_t iterations = env.read(tenant_reg(admm_tenant, kCntAdmmIter));
    const uint32_t want = uint32_t(symbols) * 8u * uint32_t(mtr::job_batch_list(jobs[admm_tenant].job.desc, m.b.cfg[admm_tenant]).size());
    if (iterations != want) env.fail("CNT_ADMM_ITER " + std::to_string(iterations) + ", expected " + std::to_string(want));
    for (int k = 0; k < symbols; ++k) {
      const Stream& s = jobs[size_t(kTen * k + admm_tenant)];
      const LlrPacket* p = m.packet_of(admm_tenant, size_t(s.order));
      if (p) check_box(m, s, est[admm_tenant], *p);
    }
    // The ADMM tenant's ring peak against its bound with drain turns, the others printed
    std::vector<mtr::Desc> descs;
    for (int t = 0; t < kTen; ++t) descs.push_back(jobs[size_t(t)].job.desc);
    check_drain_ring_peaks(env, m.b, rings, 0xF, 1u << admm_tenant, descs);
  }
}

void test_four_tenants(Env& env) { run_four_tenants(env, false); }
void test_four_tenants_admm(Env& env) { run_four_tenants(env, true); }

// BATCH WAITS AGAINST THE RESERVED-SHARE BOUND WITH DEFICIT CLASSES
// Tenant 0 delivers the vectors of symbol 0 only in interval 1, together with
// those of symbol 1, at one vector per cycle. Interval 1 then holds twice its
// reservation of ready work, and about half of it can only run in the slack
// class. Tenants 1 to 3 stay well inside their reservations, and every batch
// of theirs must leave llr_m within the model's bound for reserved work.
void test_reserved_wait(Env& env) {
  Multi m(env);
  const int sym = 6000;
  const int symbols = 3;
  const int a_jobs = 4;
  // A bank of a quarter of the layout memory holds eight groups. Tenant 0
  // keeps its reservation near the vectors of one interval at either size.
  const int a_prbs = kFullSize ? 48 : 32, b_prbs = 24;
  // Tenants 1 to 3 arrive at RATE 26. Tenant 0 declares the RATE that its RSV passes the
  // share check with and bursts far above it, which only its own ring sees.
  const int a_rsv = kFullSize ? 2400 : 1600;
  const std::vector<int> rates = {kFullSize ? 100 : 70, 26, 26, 26};
  const std::vector<int> rsv = {a_rsv, 1200, 1200, 1200};
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0xF, -1);
  m.bring_up(0xF, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == 0 ? a_prbs : b_prbs;
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = rates[size_t(t)];
    c.aing_base = 0;
    for (int u = 0; u < t; ++u) c.aing_base += rings.entries[size_t(u)];
    c.ling_base = c.aing_base;
    c.aing_size = c.ling_size = rings.entries[size_t(t)];
    c.ul_deadline = uint16_t(3 * sym);
  });
  env.watchdog_cycles = 10 * sym;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < kTen; ++t) rng.emplace_back(env.seed * 104729ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < kTen; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, t == 0 ? a_prbs : b_prbs, rng[size_t(t)]));
  for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
  std::vector<std::pair<int, EstJob*>> done;
  for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
  m.finish_est(done, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(size_t(symbols * (a_jobs + kTen)));
  for (int k = 0; k < symbols; ++k) {
    for (int n = 0; n < a_jobs; ++n) jobs.push_back(m.make_ul(0, est[0], s1, k, 0, a_prbs, (n + k) % 4, rng[0]));
    for (int t = 1; t < kTen; ++t) jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, b_prbs, (t + k) % 4, rng[size_t(t)]));
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  ChoiceLog& log = choice_log();
  log.env = &env;
  log.choices.clear();
  std::vector<uint64_t> strobes;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    strobes.push_back(cycle);
    if (slot != s1 || symbol >= symbols) return;
    const size_t base = size_t(symbol * (a_jobs + kTen - 1));
    uint64_t at = cycle + 16;
    for (int k = symbol == 1 ? 0 : symbol; k <= symbol && symbol > 0; ++k) {
      for (int n = 0; n < a_jobs; ++n) at = m.schedule(jobs[size_t(k * (a_jobs + kTen - 1) + n)], at, 1.0) + 1;
    }
    for (int t = 1; t < kTen; ++t) m.schedule(jobs[base + size_t(a_jobs + t - 1)], cycle + 16 + uint64_t(t), rates[size_t(t)] / 256.0);
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 4) * sym);
  env.on_strobe = nullptr;
  for (int t = 0; t < kTen; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }

  mtr::LatencyAllowance allow[kTen];
  int worst[kTen] = {1 << 30, 1 << 30, 1 << 30, 1 << 30};
  for (int t = 0; t < kTen; ++t) {
    allow[t].wait = first_op_allowance(m.b, 0xF, t);
    allow[t].beat_cycles = uint32_t(kTen);
  }
  for (const Stream& s : jobs) {
    if (s.tenant == 0) continue;
    const LlrPacket* p = m.packet_of(s.tenant, size_t(s.order));
    if (!p) continue;
    worst[s.tenant] = std::min(worst[s.tenant], m.check_latency(s, *p, allow[s.tenant], "reserved"));
  }
  for (int t = 1; t < kTen; ++t) {
    env.note(fmt("MEASURE reserved_wait tenant %.0f: smallest margin to the reserved-share bound %.0f cycles (bound %.0f after the batch is ready)",
                 t, worst[t], double(allow[t].wait)));
  }

  // Class of every batch, as the scheduler checker reports each choice. The
  // cost must be the model's batch cost of the tenant's next batch, the
  // deficit must follow the charges since the last strobe, and the class
  // must be reserved exactly when the deficit covers the cost. Tenants 1 to 3
  // stay inside their reservations, so every batch of theirs is reserved.
  log.env = nullptr;
  std::vector<std::vector<uint32_t>> costs(kTen);
  for (const Stream& s : jobs) {
    for (const mtr::Batch& b : mtr::job_batch_list(s.job.desc, m.b.cfg[s.tenant]))
      costs[size_t(s.tenant)].push_back(mtr::batch_cost(m.b.sz, mtr::KIND_MMSE, b.nvec, 1));
  }
  std::vector<size_t> next(kTen, 0);
  std::vector<int> deficit(kTen, 0), reserved(kTen, 0), slack(kTen, 0);
  for (int t = 0; t < kTen; ++t) deficit[size_t(t)] = m.b.cfg[t].rsv;
  size_t strobe = 0;
  int wrong = 0;
  for (const Choice& c : log.choices) {
    while (strobe < strobes.size() && strobes[strobe] < c.cycle) {
      for (int t = 0; t < kTen; ++t) deficit[size_t(t)] = m.b.cfg[t].rsv;
      ++strobe;
    }
    const size_t t = size_t(c.tenant);
    if (t >= size_t(kTen) || next[t] >= costs[t].size()) {
      env.fail(fmt("choice at cycle %.0f for tenant %.0f with no batch left", double(c.cycle), double(c.tenant)));
      break;
    }
    const int want_cost = int(costs[t][next[t]++]);
    const bool want_class = deficit[t] >= want_cost;
    if (c.cost != want_cost || c.deficit_before != deficit[t] || c.reserved != want_class || (t > 0 && !c.reserved)) {
      if (++wrong <= 10) {
        env.fail(fmt("choice at cycle %.0f, tenant %.0f: cost %.0f deficit %.0f", double(c.cycle), double(t), c.cost,
                     c.deficit_before) +
                 (c.reserved ? " reserved" : " slack") + fmt(", expected cost %.0f deficit %.0f", want_cost, deficit[t]));
      }
    }
    if (c.reserved) {
      deficit[t] -= c.cost;
      ++reserved[t];
    } else {
      ++slack[t];
    }
    // A strobe in the cycle of the choice drops its charge.
    if (strobe < strobes.size() && strobes[strobe] == c.cycle) deficit[t] = m.b.cfg[c.tenant].rsv;
  }
  for (int t = 0; t < kTen; ++t) {
    if (next[size_t(t)] != costs[size_t(t)].size()) {
      env.fail(fmt("tenant %.0f: %.0f choices reported for %.0f batches", t, double(next[size_t(t)]),
                   double(costs[size_t(t)].size())));
    }
    env.note(fmt("MEASURE reserved_wait tenant %.0f: %.0f batches reserved, %.0f slack", t, reserved[size_t(t)],
                 slack[size_t(t)]));
  }
  if (reserved[0] == 0 || slack[0] == 0) env.fail("tenant 0 did not run in both classes");
}

// ADMM AT K = 5 BESIDE MMSE, BOTH 100 MHZ
// B runs alone, then beside A. B must never overflow and must match B alone.
// B's RSV is the least that passes the share check beside A, and A's job
// covers as many 4-PRB groups as the rest of the symbol admits.
struct TenantRun {
  std::vector<std::vector<uint32_t>> packets;
  std::vector<uint32_t> entries;
};

TenantRun run_k5(Env& env, bool with_a) {
  const int A = 0, B = 1;
  const int sym = 11400;
  const int symbols = 2;
  // Two ADMM banks of 69 groups need 2 x 69 x 31 words. The same share of the
  // layout memory holds two banks of 11 groups.
  const int prbs = kFullSize ? 273 : 44;
  Multi m(env);
  const int split = m.b.sz.cmem_depth() * 17 / 32;
  int rsv_b = 3900;
  for (int round = 0; round < 8; ++round) rsv_b = std::max(rsv_b, mtr::share_rsv_min(m.b.sz, 100, mtr::turn_quantum(sym - rsv_b)));
  const int rsv_a = sym - rsv_b;
  int a_prbs = prbs;
  auto a_cost = [&](int nprb) {
    mtr::Desc d;
    d.nprb = nprb;
    d.kind = mtr::KIND_ADMM;
    d.iter = 5;
    return int(mtr::job_cost(m.b.sz, d, mtr::TenantCfg{}));
  };
  while (a_prbs > 4 && a_cost(a_prbs) > rsv_a) a_prbs = (a_prbs - 1) / 4 * 4;
  m.bring_up(with_a ? 0x3u : 0x2u, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = prbs;
    c.rsv = uint16_t(t == A ? rsv_a : rsv_b);
    c.rate = 100;
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = t == A ? 0 : split;
    c.cmem_limit = t == A ? split : m.b.sz.cmem_depth();
    c.aing_base = 1024 * t;
    c.aing_size = 1024;
    c.ling_base = 1024 * t;
    c.ling_size = 1024;
    c.egr_base = 2048 * t;
    c.egr_size = 2048;
  });
  env.note("RSV " + std::to_string(rsv_a) + " and " + std::to_string(rsv_b) + ", A's jobs over " + std::to_string(a_prbs) +
           " PRBs at a cost of " + std::to_string(a_cost(a_prbs)));
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 3 + 1), rng_b(env.seed * 3 + 2);
  EstJob ea = m.make_est(A, s1, kLay, 0xF, 0, prbs, rng_a, mtr::KIND_ADMM);
  EstJob eb = m.make_est(B, s1, kLay, 0xF, 0, prbs, rng_b);
  if (with_a) m.start_est(A, ea, true);
  m.start_est(B, eb, true);
  if (with_a) m.finish_est({{A, &ea}, {B, &eb}}, 400000);
  else m.finish_est({{B, &eb}}, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(2 * symbols);
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    if (with_a) {
      jobs.push_back(m.make_ul(A, ea, s1, k, 0, a_prbs, (k + 2) % 4, rng_a, 5));
      cues.ul(jobs.back(), s1, k, 16, 0.385);
    }
    jobs.push_back(m.make_ul(B, eb, s1, k, 0, prbs, MOD_QAM256, rng_b));
    cues.ul(jobs.back(), s1, k, 17, 0.385);
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  env.sink.stall_prob = 0.10;
  cues.arm(m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * sym);
  env.on_strobe = nullptr;
  TenantRun run;
  for (int t : {A, B}) {
    if (t == A && !with_a) continue;
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  for (const LlrPacket& p : m.b.received_log[B]) {
    std::vector<uint32_t> words;
    for (const LlrBeat& beat : p.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
    words.push_back(uint32_t(p.status));
    run.packets.push_back(words);
  }
  if (with_a) {
    for (const Stream& s : jobs) {
      if (s.tenant != A) continue;
      const LlrPacket* p = m.packet_of(A, size_t(s.order));
      if (p) check_box(m, s, ea, *p);
    }
  }
  return run;
}

void test_admm_k5_mmse(Env& env) {
  TenantRun alone = run_k5(env, false);
  TenantRun shared = run_k5(env, true);
  if (alone.packets != shared.packets) {
    env.fail("tenant B output beside ADMM tenant A differs from B alone (" + std::to_string(shared.packets.size()) +
             " packets, " + std::to_string(alone.packets.size()) + " alone)");
  }
}

// 2-PRB BUNDLES AT K = 8
// A job one batch of 24 vectors larger than the reservation holds is refused.
// The largest job that fits is admitted with its deadline at the next strobe,
// and must end OK with its last LLR inside its interval.
void test_admm_bundle2_k8(Env& env) {
  Multi m(env);
  const int sym = 11400;
  const uint32_t batch = mtr::batch_cost(m.b.sz, mtr::KIND_ADMM, 24, 8);
  // A bank of the layout memory holds fewer ADMM groups than one symbol can
  // run, so there the reservation is cut to the batches of a full bank.
  const int bank_groups = m.b.sz.cmem_depth() / 2 / (m.b.sz.rec_words() + mtr::side_words(m.b.sz));
  const int rsv = kFullSize ? sym : std::min(sym, bank_groups * int(batch));
  m.bring_up(0x1, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.bundle = mtr::BUN_2;
    c.rsv = uint16_t(rsv);
    c.fbud = 200;
    c.rate = 128;
    c.ul_deadline = uint16_t(sym - 1);
  });
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng(env.seed * 11 + 1);
  // The largest job whose cost, drain term included, fits the reservation.
  int fit_prbs = 2 * int(uint32_t(rsv) / batch);
  for (;;) {
    mtr::Desc probe;
    probe.type = mtr::JOB_UL, probe.prb0 = 0, probe.nprb = fit_prbs, probe.kind = mtr::KIND_ADMM, probe.iter = 8;
    if (fit_prbs <= 2 || mtr::job_cost(m.b.sz, probe, m.b.cfg[0]) <= uint32_t(rsv)) break;
    fit_prbs -= 2;
  }

  // The job one batch larger than the reservation holds
  mtr::Desc big;
  big.type = mtr::JOB_UL;
  big.tag = 0xB1;
  big.slot = s1;
  big.sym = 1;
  big.prb0 = 0;
  big.nprb = fit_prbs + 2;
  big.mask = 0xF;
  big.layers = kLay;
  big.kind = mtr::KIND_ADMM;
  big.mod = MOD_QAM64;
  big.iter = 8;
  const uint32_t big_cost = mtr::job_cost(m.b.sz, big, m.b.cfg[0]);
  env.note(fmt("%.0f batches at K = 8 cost %.0f cycles, %.0f batches (%.0f PRBs) fit in %.0f", big.nprb / 2, big_cost,
               fit_prbs / 2, fit_prbs) + fmt(" of %.0f", rsv));
  if (big_cost <= uint32_t(rsv)) env.fail("the job past the reservation costs only " + std::to_string(big_cost));
  ApbResult r = m.b.push(0, big);
  if (!r.slverr) env.fail("ADMM job of " + std::to_string(big.nprb / 2) + " batches at K = 8 admitted at a cost of " + std::to_string(big_cost));
  std::vector<uint32_t> log = m.b.read_error_log(0);
  const uint32_t want = mtr::error_entry(kElPush, mtr::VE_ADMIT, big.tag, mtr::JOB_UL);
  if (log.empty() || log[0] != want) {
    env.fail("error log after the refused push: " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " +
             hex32(want));
  }

  EstJob est = m.make_est(0, s1, kLay, 0xF, 0, fit_prbs, rng, mtr::KIND_ADMM);
  m.start_est(0, est, true);
  m.finish_est({{0, &est}}, 400000);
  std::vector<Stream> jobs;
  jobs.reserve(1);
  jobs.push_back(m.make_ul(0, est, s1, 0, 0, fit_prbs, MOD_QAM64, rng, 8));
  env.note(fmt("job of %.0f PRBs costs %.0f", fit_prbs, mtr::job_cost(m.b.sz, jobs[0].job.desc, m.b.cfg[0])));
  expect_and_push(m, jobs[0]);
  Cues cues;
  cues.ul(jobs[0], s1, 0, 16, 0.385);
  uint64_t strobe = 0;
  cues.arm(m);
  auto armed = env.on_strobe;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0) strobe = cycle;
    armed(slot, symbol, cycle);
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(4) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(0, 20000);
  check_clean(m, 0);
  const LlrPacket* p = m.packet_of(0, 0);
  if (!p || !strobe || jobs[0].accepted.empty()) {
    env.fail("no packet of the admitted job, or no strobe of its symbol");
    return;
  }
  env.note(fmt("MEASURE admm_bundle2_k8: last LLR %.0f cycles after the target strobe, %.0f after the last vector (interval %.0f)",
               double(p->last_cycle - strobe), double(p->last_cycle - jobs[0].accepted.back()), sym));
  if (p->status != mtr::ST_OK || p->last_cycle - strobe >= uint64_t(sym)) {
    env.fail(fmt("the admitted job ends with status %.0f and its last LLR %.0f cycles after its strobe, not inside its interval of %.0f",
                 p->status, double(p->last_cycle - strobe), sym));
  }
  check_box(m, jobs[0], est, *p);
}

// ADMM AT K = 1, 3 AND 8 FOR EVERY MODULATION
void test_admm_iters(Env& env) {
  Multi m(env);
  const int sym = 4000;
  const int prbs = 8;
  m.bring_up(0x1, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = prbs;
    c.llr_scale = 0x0040;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 20 * sym;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng(env.seed * 13 + 1);
  EstJob est = m.make_est(0, s1, kLay / 2, 0xF, 0, prbs, rng, mtr::KIND_ADMM);
  m.start_est(0, est, true);
  m.finish_est({{0, &est}}, 200000);
  for (const mtr::Record& r : est.bank.records) {
    if (mtr::header_unpack(m.b.sz, r.words[0]).kind != mtr::KIND_ADMM) env.fail("model builds a non-ADMM record in an ADMM bank");
  }

  const int iters[] = {1, 3, 8};
  std::vector<Stream> jobs;
  jobs.reserve(12);
  Cues cues;
  uint32_t want_iter = 0;
  for (int n = 0; n < 12; ++n) {
    const int iter = iters[n / 4];
    const int prb0 = int(rng.below(3));
    jobs.push_back(m.make_ul(0, est, s1, n, prb0, prbs - prb0 - int(rng.below(2)), n % 4, rng, iter));
    want_iter += uint32_t(iter) * uint32_t(mtr::job_batch_list(jobs.back().job.desc, m.b.cfg[0]).size());
    cues.ul(jobs.back(), s1, n, 16, 0.5);
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  cues.arm(m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(100);
  run_to_end(m, uint64_t(16) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(0, 20000);
  check_clean(m, 0);
  for (const Stream& s : jobs) {
    const LlrPacket* p = m.packet_of(0, size_t(s.order));
    if (p) check_box(m, s, est, *p);
  }
  const uint32_t iterations = env.read(tenant_reg(0, kCntAdmmIter));
  if (iterations != want_iter) env.fail("CNT_ADMM_ITER " + std::to_string(iterations) + ", expected " + std::to_string(want_iter));
}

// ADMM AT K = 3 BESIDE AN MMSE CARRIER, BOTH 100 MHZ, 10% BACKPRESSURE
void test_admm_mmse_mix(Env& env) {
  Multi m(env);
  const int sym = 11400;
  const int symbols = 3;
  mtr::Desc carrier;
  carrier.nprb = 273;
  carrier.kind = mtr::KIND_ADMM;
  carrier.iter = 3;
  const int admm_rsv = int(mtr::job_cost(m.b.sz, carrier, mtr::TenantCfg{}));
  carrier.kind = mtr::KIND_MMSE;
  const int mmse_cost = int(mtr::job_cost(m.b.sz, carrier, mtr::TenantCfg{}));
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    // The ADMM carrier takes its cost with the drain term, and the MMSE carrier the least RSV that
    // passes the share check beside it.
    c.rsv = uint16_t(t == 0 ? admm_rsv : std::max(mmse_cost, mtr::share_rsv_min(m.b.sz, 100, mtr::turn_quantum(admm_rsv))));
    c.rate = 100;
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = t == 0 ? 0 : 4352;
    c.cmem_limit = t == 0 ? 4352 : 8192;
  });
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < 2; ++t) rng.emplace_back(env.seed * 31337ull + uint64_t(t));
  std::vector<EstJob> est;
  est.push_back(m.make_est(0, s1, kLay, 0xF, 0, 273, rng[0], mtr::KIND_ADMM));
  est.push_back(m.make_est(1, s1, kLay, 0xF, 0, 273, rng[1]));
  for (int t = 0; t < 2; ++t) m.start_est(t, est[size_t(t)], true);
  m.finish_est({{0, &est[0]}, {1, &est[1]}}, 400000);
  std::vector<Stream> jobs;
  jobs.reserve(2 * symbols);
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < 2; ++t) {
      jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, 273, MOD_QAM256, rng[size_t(t)], t == 0 ? 3 : 1));
      cues.ul(jobs.back(), s1, k, uint64_t(16 + t), 0.385);
    }
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  env.sink.stall_prob = 0.10;
  cues.arm(m);
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * sym);
  env.on_strobe = nullptr;
  for (int t = 0; t < 2; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  std::vector<std::vector<const Stream*>> groups(static_cast<size_t>(symbols));
  for (int k = 0; k < symbols; ++k) groups[size_t(k)] = {&jobs[size_t(2 * k)], &jobs[size_t(2 * k + 1)]};
  const int missed = group_latency(m, groups, "symbol", 11400);
  if (missed) env.fail(std::to_string(missed) + " of " + std::to_string(symbols) + " symbols missed 11,400 cycles");
  for (int k = 0; k < symbols; ++k) {
    const Stream& s = jobs[size_t(2 * k)];
    const LlrPacket* p = m.packet_of(0, size_t(s.order));
    if (p) check_box(m, s, est[0], *p);
  }
  // The ADMM carrier's ring peak against its bound with drain turns, the MMSE carrier's printed
  check_drain_ring_peaks(env, m.b, rings_of(m.b, 0x3), 0x3, 0x1, {jobs[0].job.desc, jobs[1].job.desc});
}

// AUTO ON WELL- AND ILL-CONDITIONED GROUPS, BUDGET LIMITING THE ADMM GROUPS
// Groups 1, 3, 4 and 6 of eight carry two identical users, so their smallest
// pivot is about rho. The threshold lies far above rho and far below the
// pivots of the Rayleigh groups, and the budget of two leaves the other ill
// groups as MMSE.
void test_admm_auto(Env& env) {
  Multi m(env);
  const int sym = 4000;
  const int prbs = 32;
  const int budget = 2;
  const std::vector<int> twins = {1, 3, 4, 6};
  m.bring_up(0x1, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = prbs;
    c.admm_budget = budget;
    c.auto_thr = 20 * c.rho;
    c.llr_scale = 0x0040;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 20 * sym;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng(env.seed * 17 + 1);
  EstJob est = m.make_est(0, s1, 4, 0xF, 0, prbs, rng, mtr::KIND_AUTO, [&](EstJob& j) {
    for (int g : twins) j.h[size_t(g)] = m.b.identical_users(j.h[size_t(g)], 0, 1);
  });
  const int groups = int(est.bank.records.size());
  int model_admm = 0;
  for (bool a : est.bank.admm) model_admm += a ? 1 : 0;
  const int want_admm = std::min(int(twins.size()), budget);
  if (model_admm != want_admm) {
    env.fail("model builds " + std::to_string(model_admm) + " of " + std::to_string(groups) + " AUTO groups as ADMM, expected " +
             std::to_string(want_admm) + " (ill groups within the budget)");
  }
  m.start_est(0, est, true);
  m.finish_est({{0, &est}}, 200000);
  const uint32_t auto_admm = env.read(tenant_reg(0, kCntAutoAdmm)) + env.read(tenant_reg(0, kCntAutoAdmm + 8));
  const uint32_t auto_mmse = env.read(tenant_reg(0, kCntAutoMmse)) + env.read(tenant_reg(0, kCntAutoMmse + 8));
  env.note(fmt("AUTO groups built: %.0f ADMM, %.0f MMSE", auto_admm, auto_mmse));
  if (auto_admm != uint32_t(want_admm) || auto_mmse != uint32_t(groups - want_admm)) {
    env.fail(fmt("CNT_AUTO_ADMM %.0f and CNT_AUTO_MMSE %.0f, expected %.0f and %.0f", auto_admm, auto_mmse, want_admm,
                 groups - want_admm));
  }

  std::vector<Stream> jobs;
  jobs.reserve(3);
  Cues cues;
  for (int k = 0; k < 3; ++k) {
    jobs.push_back(m.make_ul(0, est, s1, k, 0, prbs, k + 1, rng, 3));
    cues.ul(jobs.back(), s1, k, 16, 0.5);
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  cues.arm(m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(100);
  run_to_end(m, uint64_t(8) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(0, 20000);
  check_clean(m, 0);
  for (const Stream& s : jobs) {
    const LlrPacket* p = m.packet_of(0, size_t(s.order));
    if (p) check_box(m, s, est, *p);
  }
}

// TWO 100 MHZ ADMM CARRIERS AT K = 3 REFUSED AT PUSH
// Whatever the split of SYM_CYCLES, the second carrier's job is refused with VE_ADMIT.
void test_admm_two_refused(Env& env) {
  // Each split starts from reset, because a tenant with an admitted job keeps its host
  // registers locked. A tenant without reservation declares no rate, to pass the share check.
  Multi m(env);
  const int sym = 11400;
  const int splits[][2] = {{5800, 5600}, {5700, 5700}, {5600, 5800}, {11400, 0}};
  for (int n = 0; n < 4; ++n) {
    m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
      c.kinds = 0xF;
      c.rsv = uint16_t(splits[n][t]);
      c.rate = splits[n][t] == 0 ? 0 : 100;
    });
    const mtr::HostCfg host = m.b.host;
    mtr::AdmitState st[2];
    int admitted = 0;
    for (int t = 0; t < 2; ++t) {
      st[t].slot = env.slot();
      st[t].sym = env.symbol();
      mtr::Desc d;
      d.type = mtr::JOB_UL;
      d.tag = 0x40 + 2 * n + t;
      d.slot = (env.slot() + 1) & 0xFF;
      d.sym = n;
      d.prb0 = 0;
      d.nprb = 273;
      d.mask = 0xF;
      d.layers = kLay;
      d.kind = mtr::KIND_ADMM;
      d.mod = MOD_QAM256;
      d.iter = 3;
      const int want = mtr::validate_push(m.b.sz, d, m.b.cfg[t], host, st[t]);
      ApbResult r = m.b.push(t, d);
      admitted += r.slverr ? 0 : 1;
      if (r.slverr != (want != mtr::VE_NONE)) {
        env.fail(fmt("split %.0f/%.0f tenant %.0f: push ", splits[n][0], splits[n][1], t) +
                 (r.slverr ? "refused" : "admitted") + ", the model gives code " + std::to_string(want));
      }
      if (r.slverr) {
        std::vector<uint32_t> log = m.b.read_error_log(t);
        const uint32_t entry = mtr::error_entry(kElPush, mtr::VE_ADMIT, d.tag, mtr::JOB_UL);
        if (std::find(log.begin(), log.end(), entry) == log.end()) {
          env.fail(fmt("split %.0f/%.0f tenant %.0f: no VE_ADMIT entry in the error log", splits[n][0], splits[n][1], t));
        }
      }
    }
    env.note(fmt("split %.0f/%.0f: %.0f of two ADMM carriers admitted", splits[n][0], splits[n][1], admitted));
    if (admitted > 1) env.fail("two ADMM carriers at K = 3 admitted in one interval");
  }
}

}  // namespace

const std::vector<TestCase>& review_tests() {
  static const std::vector<TestCase> tests = {
      {"slot_reconfig", test_slot_reconfig},
      {"one_layer_group", test_one_layer_group},
      {"fullscale_loaded", test_fullscale_loaded},
      {"arrival_profiles", test_arrival_profiles},
      {"four_tenants", test_four_tenants},
      {"four_tenants_admm", test_four_tenants_admm},
      {"reserved_wait", test_reserved_wait},
      {"admm_k5_mmse", test_admm_k5_mmse},
      {"admm_bundle2_k8", test_admm_bundle2_k8},
      {"admm_iters", test_admm_iters},
      {"admm_mmse_mix", test_admm_mmse_mix},
      {"admm_auto", test_admm_auto},
      {"admm_two_refused", test_admm_two_refused},
  };
  return tests;
}

}  // namespace tb
